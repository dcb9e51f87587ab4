module tsn_gate_fault #(
    parameter int unsigned NumLists = 77,
    localparam int unsigned ListW = $clog2(NumLists)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                differ_start,
    input logic [   ListW-1:0] differ_list,
    input logic [NumLists-1:0] ram_single,
    input logic [NumLists-1:0] ram_double,

    output tsn_pkg::fault_t fault
);

  import tsn_pkg::*;

  // One flag per list holds a ram error until it is reported, and a later error of the same
  // list joins it, so no error is lost however many lists read in one cycle. A disagreement
  // goes out first, then the lists in turn.
  logic [NumLists-1:0] pend_q;
  logic [NumLists-1:0] double_q;
  logic drain;
  logic [NumLists-1:0] grant;
  logic any;
  logic [ListW-1:0] grant_list;

  assign drain = !differ_start;

  tsn_ingress_rr #(
      .Width(NumLists)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pend_q),
      .advance(drain),
      .grant  (grant),
      .any    (any)
  );

  always_comb begin
    grant_list = '0;
    for (int l = 0; l < NumLists; l++) begin
      if (grant[l]) begin
        grant_list = grant_list | ListW'(l);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= '0;
      double_q <= '0;
      fault    <= '0;
    end else begin
      fault      <= '0;
      fault.unit <= UnitGate;
      if (differ_start) begin
        fault.valid       <= 1'b1;
        fault.fault_class <= FaultTiming;
        fault.index       <= 16'(differ_list);
      end else if (any) begin
        fault.valid       <= 1'b1;
        fault.fault_class <= ((grant & double_q) != '0) ? FaultUncorrectable : FaultCorrected;
        fault.index       <= 16'(grant_list);
      end

      for (int l = 0; l < NumLists; l++) begin
        if (ram_single[l] || ram_double[l]) begin
          pend_q[l]   <= 1'b1;
          double_q[l] <= (double_q[l] && !(drain && grant[l])) || ram_double[l];
        end else if (drain && grant[l]) begin
          pend_q[l]   <= 1'b0;
          double_q[l] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (ram_single | ram_double) != '0 |=> any);

endmodule
