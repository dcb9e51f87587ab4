module tsn_egress_counters #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [            NP-1:0][1:0] started,
    input logic [            NP-1:0]      underrun,
    input logic                           drop_valid,
    input logic [tsn_pkg::PortW-1:0]      drop_port,
    input logic                           overrun_valid,
    input logic [tsn_pkg::PortW-1:0]      overrun_port,

    // writes clear a port's counters whatever the data
    // verilator lint_off UNUSEDSIGNAL
    input  req_t            tbl_req,
    // verilator lint_on UNUSEDSIGNAL
    output rsp_t            tbl_rsp,
    output tsn_pkg::fault_t fault,
    input  logic            fault_taken
);

  import tsn_pkg::*;

  localparam int unsigned CountW = 32;
  localparam int unsigned AddrW = $clog2(NP);

  // one RAM word per port, lanes in the order of the table entry
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneFrames = 0;
  localparam int unsigned LaneUnderruns = 1;
  localparam int unsigned LaneDrops = 2;
  localparam int unsigned LaneOverruns = 3;
  localparam logic [Lanes-1:0][7:0] LaneW = {Lanes{8'(CountW)}};
  localparam int unsigned DataW = Lanes * CountW;
  localparam int unsigned AmountW = 2;

  // events by port and lane
  logic [NP-1:0][Lanes-1:0] bump;
  logic [NP-1:0][Lanes-1:0][AmountW-1:0] amount;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      bump[p][LaneFrames] = started[p] != '0;
      amount[p][LaneFrames] = AmountW'(started[p][0]) + AmountW'(started[p][1]);
      bump[p][LaneUnderruns] = underrun[p];
      amount[p][LaneUnderruns] = AmountW'(1);
      bump[p][LaneDrops] = drop_valid && drop_port == PortW'(p);
      amount[p][LaneDrops] = AmountW'(1);
      bump[p][LaneOverruns] = overrun_valid && overrun_port == PortW'(p);
      amount[p][LaneOverruns] = AmountW'(1);
    end
  end

  // The visit interval is NP cycles. A port starts at most two frames a cycle and has at most
  // one underrun, drop or overrun a cycle.
  typedef logic [NP*Lanes-1:0][4:0] widths_t;

  function automatic widths_t inc_widths();
    widths_t widths;
    for (int unsigned counter = 0; counter < NP * Lanes; counter++) begin
      if (counter % Lanes == LaneFrames) begin
        widths[counter] = 5'($clog2(2 * NP + 1));
      end else begin
        widths[counter] = 5'($clog2(NP + 1));
      end
    end
    return widths;
  endfunction

  logic tbl_hit;
  logic acc_done;
  logic acc_error;
  logic [DataW-1:0] acc_rdata;

  assign tbl_hit = tbl_req.valid && (tbl_req.table_sel == 4'd0) && (tbl_req.index < 16'(NP));

  tsn_counter_ram #(
      .Words    (NP),
      .Lanes    (Lanes),
      .LaneW    (LaneW),
      .IncW     (inc_widths()),
      .FaultUnit(UnitSched),
      .FaultBase(16'h0400),
      .AmountW  (AmountW)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .add        (bump),
      .amount     (amount),
      .acc_valid  (tbl_hit),
      .acc_write  (tbl_req.write),
      .acc_addr   (tbl_req.index[AddrW-1:0]),
      .acc_wdata  ('0),
      .acc_inject (2'b00),
      .acc_done   (acc_done),
      .acc_error  (acc_error),
      .acc_rdata  (acc_rdata),
      .fault      (fault),
      .fault_taken(fault_taken)
  );

  // a request outside the table is answered at once, a port's counters at its visit
  logic miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= tbl_req.valid && !tbl_hit;
    end
  end

  always_comb begin
    tbl_rsp = '0;
    tbl_rsp.valid = miss_q || acc_done;
    tbl_rsp.error = miss_q || acc_error;
    tbl_rsp.rdata = $bits(tbl_rsp.rdata)'(acc_rdata);
  end

  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid && !tbl_hit |=> tbl_rsp.valid);

endmodule
