module tsn_fwd_scrub #(
    parameter int unsigned IndexW = 12
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // scrub read of one word, its data two cycles later
    input logic              read,
    input logic [IndexW-1:0] read_index,
    input logic              rd_single,
    input logic              rd_double,

    // every other write of the RAM
    input logic              write_valid,
    input logic [IndexW-1:0] write_index,

    output logic              fix_valid,
    output logic [IndexW-1:0] fix_index,
    output logic              done,
    output logic              cancelled
);

  logic [2:1] read_q;
  logic [IndexW-1:0] index_q;
  logic written_q;
  logic write_hit;
  logic wanted;

  assign write_hit = read_q != '0 && write_valid && write_index == index_q;
  assign wanted = read_q[2] && rd_single && !rd_double && !written_q && !write_hit;
  assign fix_valid = wanted && !write_valid;
  assign fix_index = index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      index_q <= '0;
      written_q <= 1'b0;
      done <= 1'b0;
      cancelled <= 1'b0;
    end else begin
      read_q <= {read_q[1], read};
      done <= read_q[2];
      cancelled <= (read_q[2] && (written_q || write_hit)) || (wanted && !fix_valid);
      if (read) begin
        index_q   <= read_index;
        written_q <= write_valid && write_index == read_index;
      end else begin
        written_q <= written_q || write_hit;
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) read |-> read_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid |-> !write_valid);

endmodule
