module tsn_gate_add
  import tsn_gate_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  gtime_t                 time_in,
    input  logic   [IntervalW-1:0] offset,
    output gtime_t                 sum,
    output logic                   ready
);

  gtime_sum_t partial_q;
  logic [1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (clear) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    partial_q <= time_add_start(time_in, offset);
    sum       <= time_add_finish(partial_q);
  end

  assign ready = settled_q[1];

  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !$isunknown(sum));

endmodule
