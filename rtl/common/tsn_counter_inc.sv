module tsn_counter_inc #(
    parameter int unsigned AmountW = 1,
    parameter int unsigned IncW = 8
) (
    input  logic               clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic               rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic               add,
    input  logic [AmountW-1:0] amount,
    input  logic               take,
    output logic [   IncW-1:0] value,
    output logic               parity
);

  localparam int unsigned SumW = ((IncW > AmountW) ? IncW : AmountW) + 1;

  logic [SumW-1:0] base;
  logic [SumW-1:0] sum;

  // a visit takes the value, and the events of its cycle start the next one
  assign base = take ? '0 : SumW'(value);
  assign sum  = base + (add ? SumW'(amount) : '0);

  // The parity of the sum carries any mismatch of the held value and its parity, so that an
  // upset between two visits stays visible. A visit checks the value it takes and starts afresh.
  logic keep_parity;

  assign keep_parity = !take && (parity ^ (^value));

  // a plain always block, so that the testbench backdoor may flip a stored bit as well
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value  <= '0;
      parity <= 1'b0;
    end else begin
      value  <= sum[IncW-1:0];
      parity <= keep_parity ^ (^sum[IncW-1:0]);
    end
  end

`ifndef SYNTHESIS
  // testbench backdoor that flips one bit of the value and leaves the parity
  // verilator lint_off MULTIDRIVEN
  // verilator lint_off UNUSEDSIGNAL
  task automatic flip_bit(input int unsigned bit_index);
    value[bit_index] = ~value[bit_index];
  endtask
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on MULTIDRIVEN
`endif

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) sum[SumW-1:IncW] == '0);

endmodule
