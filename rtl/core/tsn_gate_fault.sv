module tsn_gate_fault #(
    parameter int unsigned NumLists = 77,
    parameter int unsigned NumReports = 2,
    localparam int unsigned ListW = $clog2(NumLists),
    localparam int unsigned GroupLists = (NumLists + NumReports - 1) / NumReports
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

    output tsn_pkg::fault_t [NumReports-1:0] fault
);

  import tsn_pkg::*;

  // One flag per list holds a ram error until it is reported, and a later error of the same
  // list joins it, so no error is lost however many lists read in one cycle. Every output
  // reports its own group of lists in turn, and a disagreement goes out first on output 0.
  logic [NumLists-1:0] pend_q;
  logic [NumLists-1:0] double_q;
  logic [NumLists-1:0] taken;
  logic [NumReports-1:0] any;

  for (genvar g = 0; g < NumReports; g++) begin : g_report
    localparam int unsigned First = g * GroupLists;
    localparam int unsigned Count = (First + GroupLists <= NumLists) ? GroupLists :
        NumLists - First;

    logic drain;
    logic [Count-1:0] grant;
    logic [ListW-1:0] grant_list;
    fault_t report_q;

    assign fault[g] = report_q;
    assign drain = (g != 0) || !differ_start;
    assign taken[First+:Count] = drain ? grant : '0;

    tsn_ingress_rr #(
        .Width(Count)
    ) u_rr (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (pend_q[First+:Count]),
        .advance(drain),
        .grant  (grant),
        .any    (any[g])
    );

    always_comb begin
      grant_list = '0;
      for (int l = 0; l < Count; l++) begin
        if (grant[l]) begin
          grant_list = grant_list | ListW'(First + l);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_q <= '0;
      end else begin
        report_q      <= '0;
        report_q.unit <= UnitGate;
        if (g == 0 && differ_start) begin
          report_q.valid       <= 1'b1;
          report_q.fault_class <= FaultTiming;
          report_q.index       <= 16'(differ_list);
        end else if (any[g]) begin
          report_q.valid <= 1'b1;
          report_q.fault_class <= ((grant & double_q[First+:Count]) != '0) ? FaultUncorrectable :
              FaultCorrected;
          report_q.index <= 16'(grant_list);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= '0;
      double_q <= '0;
    end else begin
      for (int l = 0; l < NumLists; l++) begin
        if (ram_single[l] || ram_double[l]) begin
          pend_q[l]   <= 1'b1;
          double_q[l] <= (double_q[l] && !taken[l]) || ram_double[l];
        end else if (taken[l]) begin
          pend_q[l]   <= 1'b0;
          double_q[l] <= 1'b0;
        end
      end
    end
  end

  for (genvar g = 0; g < NumReports; g++) begin : g_assert
    localparam int unsigned First = g * GroupLists;
    localparam int unsigned Count = (First + GroupLists <= NumLists) ? GroupLists :
        NumLists - First;
    assert property (@(posedge clk) disable iff (!rst_n)
                     (ram_single[First+:Count] | ram_double[First+:Count]) != '0 |=> any[g]);
  end

endmodule
