module tsn_csr_tmr #(
    parameter int unsigned Width = 8,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [Width-1:0] state_d,
    output logic [Width-1:0] state_q,
    output logic [      2:0] mismatch
);

  localparam int unsigned Copies = 3;

  // The copies are built differently (plain, inverted, loaded on change) so that synthesis
  // cannot merge them into one register.
  logic [Width-1:0] copy0_q;
  logic [Width-1:0] copy1_q;
  logic [Width-1:0] copy2_q;
  logic [Copies-1:0][Width-1:0] copy_value;

  // every copy reloads from the vote, so a single upset lasts one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy0_q <= ResetValue;
    end else begin
      copy0_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy1_q <= ~ResetValue;
    end else begin
      copy1_q <= ~state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy2_q <= ResetValue;
    end else if (copy2_q != state_d) begin
      copy2_q <= state_d;
    end
  end

  assign copy_value = {copy2_q, ~copy1_q, copy0_q};
  assign state_q = (copy_value[0] & copy_value[1]) | (copy_value[1] & copy_value[2]) |
      (copy_value[0] & copy_value[2]);

  always_comb begin
    for (int unsigned i = 0; i < Copies; i++) begin
      mismatch[i] = copy_value[i] != state_q;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(state_d));

endmodule
