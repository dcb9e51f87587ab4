module tsn_ingress_counters #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 upd_valid,
    input  logic            [          tsn_pkg::PortW-1:0]       upd_port,
    input  tsn_pkg::drop_e                                       upd_drop,
    input  logic            [      tsn_pkg::FrameLenW-1:0]       upd_length,
    input  logic            [tsn_pkg::line_ports(Cfg)-1:0][31:0] reset_counts,
    input  req_t                                                 tbl_req,
    output rsp_t                                                 tbl_rsp,
    output tsn_pkg::fault_t                                      fault,
    input  logic                                                 fault_taken
);

  import tsn_pkg::*;

  localparam int unsigned NP = num_ports(Cfg);
  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned AddrW = $clog2(NP);
  localparam logic [3:0] TableCounters = 4'd0;
  localparam logic [3:0] TableResets = 4'd1;

  // one RAM word per port, lanes in the order of the table entry
  localparam int unsigned Lanes = 6;
  localparam int unsigned LaneFrames = 0;
  localparam int unsigned LaneBytes = 1;
  localparam int unsigned LaneRxError = 2;
  localparam int unsigned LaneLength = 3;
  localparam int unsigned LaneFilter = 4;
  localparam int unsigned LaneAbort = 5;
  localparam logic [Lanes-1:0][7:0] LaneW = {8'd16, 8'd16, 8'd16, 8'd16, 8'd32, 8'd32};
  localparam int unsigned DataW = 128;

  // update register
  logic upd_valid_q;
  logic [NP-1:0] upd_port_q;
  drop_e upd_drop_q;
  logic [FrameLenW-1:0] upd_length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q  <= 1'b0;
      upd_port_q   <= '0;
      upd_drop_q   <= DropNone;
      upd_length_q <= '0;
    end else begin
      upd_valid_q <= upd_valid;
      for (int unsigned p = 0; p < NP; p++) begin
        upd_port_q[p] <= upd_valid && upd_port == PortW'(p);
      end
      upd_drop_q   <= upd_drop;
      upd_length_q <= upd_length;
    end
  end

  // events by port and lane
  logic [Lanes-1:0] lane_hit;
  logic [NP-1:0][Lanes-1:0] bump;
  logic [NP-1:0][Lanes-1:0][FrameLenW-1:0] amount;

  always_comb begin
    lane_hit = '0;
    unique case (upd_drop_q)
      DropNone: begin
        lane_hit[LaneFrames] = 1'b1;
        lane_hit[LaneBytes]  = 1'b1;
      end
      DropRxError: lane_hit[LaneRxError] = 1'b1;
      DropLength: lane_hit[LaneLength] = 1'b1;
      DropFilter: lane_hit[LaneFilter] = 1'b1;
      default: lane_hit[LaneAbort] = 1'b1;
    endcase
    for (int unsigned p = 0; p < NP; p++) begin
      bump[p] = (upd_valid_q && upd_port_q[p]) ? lane_hit : '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        amount[p][lane] = (lane == LaneBytes) ? upd_length_q : FrameLenW'(1);
      end
    end
  end

  // The visit interval is NP cycles, and a port takes at most one frame per cycle.
  typedef logic [NP*Lanes-1:0][4:0] widths_t;

  function automatic widths_t inc_widths();
    widths_t widths;
    for (int unsigned counter = 0; counter < NP * Lanes; counter++) begin
      if (counter % Lanes == LaneBytes) begin
        widths[counter] = 5'($clog2(NP * ((1 << FrameLenW) - 1) + 1));
      end else begin
        widths[counter] = 5'($clog2(NP + 1));
      end
    end
    return widths;
  endfunction

  logic counters_hit;
  logic acc_done;
  logic acc_error;
  logic [DataW-1:0] acc_rdata;

  assign counters_hit = tbl_req.valid && tbl_req.table_sel == TableCounters &&
      32'(tbl_req.index) < NP;

  tsn_counter_ram #(
      .Words    (NP),
      .Lanes    (Lanes),
      .LaneW    (LaneW),
      .IncW     (inc_widths()),
      .FaultUnit(UnitArb),
      .FaultBase(16'h0100),
      .AmountW  (FrameLenW)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .add        (bump),
      .amount     (amount),
      .acc_valid  (counters_hit),
      .acc_write  (tbl_req.write),
      .acc_addr   (tbl_req.index[AddrW-1:0]),
      .acc_wdata  (tbl_req.wdata[DataW-1:0]),
      .acc_inject (2'b00),
      .acc_done   (acc_done),
      .acc_error  (acc_error),
      .acc_rdata  (acc_rdata),
      .fault      (fault),
      .fault_taken(fault_taken)
  );

  // receive reset discards, kept in the ports and answered in the next cycle
  logic resets_hit;
  logic [31:0] resets_data;

  always_comb begin
    resets_hit  = !tbl_req.write && tbl_req.table_sel == TableResets && 32'(tbl_req.index) < NL;
    resets_data = '0;
    for (int unsigned p = 0; p < NL; p++) begin
      if (tbl_req.index == 16'(p)) begin
        resets_data = reset_counts[p];
      end
    end
  end

  logic other_valid_q;
  logic other_error_q;
  logic [31:0] other_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_valid_q <= 1'b0;
      other_error_q <= 1'b0;
      other_rdata_q <= '0;
    end else begin
      other_valid_q <= tbl_req.valid && !counters_hit;
      other_error_q <= !resets_hit;
      other_rdata_q <= resets_hit ? resets_data : '0;
    end
  end

  always_comb begin
    tbl_rsp = '0;
    tbl_rsp.valid = other_valid_q || acc_done;
    tbl_rsp.error = other_valid_q ? other_error_q : acc_error;
    tbl_rsp.rdata = other_valid_q ? $bits(tbl_rsp.rdata)'(other_rdata_q) : acc_rdata;
  end

  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> 32'(upd_port) < NP);
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_q |-> $onehot(upd_port_q));
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid && !counters_hit |=>
                   tbl_rsp.valid);

endmodule
