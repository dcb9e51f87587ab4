module tsn_egress_sched_cfg #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned SlopeW = 20,
    localparam int unsigned BoundW = 16,
    localparam int unsigned CreditW = 34,
    localparam int unsigned MarginW = 8,
    localparam int unsigned LeadW = 10,
    localparam int unsigned SduW = 16
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // selects 1 to 3 only, the caller routes the rest
    input  req_t tbl_req,
    output rsp_t tbl_rsp,

    output logic [NP-1:0][        1:0]                      shaper_enable,
    output logic [NP-1:0][        1:0][tsn_pkg::ClassW-1:0] shaper_class,
    output logic [NP-1:0][        1:0][         SlopeW-1:0] idle_slope,
    output logic [NP-1:0][        1:0][         SlopeW-1:0] send_slope,
    output logic [NP-1:0][        1:0][         BoundW-1:0] hi_credit,
    output logic [NP-1:0][        1:0][         BoundW-1:0] lo_credit,
    input  logic [NP-1:0][        1:0][        CreditW-1:0] credit,
    output logic [NP-1:0][MarginW-1:0]                      margin,
    output logic [NP-1:0][  LeadW-1:0]                      hold_lead,
    output logic [NP-1:0][        7:0][           SduW-1:0] max_sdu
);

  import tsn_pkg::*;

  localparam logic [3:0] SelShaper = 4'd1;
  localparam logic [3:0] SelPort = 4'd2;
  localparam logic [3:0] SelSdu = 4'd3;
  localparam logic [MarginW-1:0] MarginReset = MarginW'(16);
  localparam logic [LeadW-1:0] LeadReset = LeadW'(160);

  typedef struct packed {
    logic [CreditW-1:0] credit;
    logic [17:0] unused;
    logic [BoundW-1:0] lo_credit;
    logic [BoundW-1:0] hi_credit;
    logic [SlopeW-1:0] send_slope;
    logic [SlopeW-1:0] idle_slope;
    logic [ClassW-1:0] shaped_class;
    logic enable;
  } shaper_entry_t;

  typedef struct packed {
    logic [127-LeadW-8-MarginW:0] unused;
    logic [LeadW-1:0] hold_lead;
    logic [7:0] reserved;
    logic [MarginW-1:0] margin;
  } port_entry_t;

  logic shaper_hit;
  logic port_hit;
  logic sdu_hit;
  logic [PortW-1:0] shaper_port;
  logic shaper_index;
  logic [PortW-1:0] entry_port;
  // the credit and reserved fields of a write are ignored
  // verilator lint_off UNUSEDSIGNAL
  shaper_entry_t shaper_wr;
  port_entry_t port_wr;
  // verilator lint_on UNUSEDSIGNAL

  assign shaper_hit = (tbl_req.table_sel == SelShaper) && (tbl_req.index < 16'(2 * NP));
  assign port_hit = (tbl_req.table_sel == SelPort) && (tbl_req.index < 16'(NP));
  assign sdu_hit = (tbl_req.table_sel == SelSdu) && (tbl_req.index < 16'(NP));
  assign shaper_port = tbl_req.index[PortW:1];
  assign shaper_index = tbl_req.index[0];
  assign entry_port = tbl_req.index[PortW-1:0];
  assign shaper_wr = shaper_entry_t'(tbl_req.wdata);
  assign port_wr = port_entry_t'(tbl_req.wdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shaper_enable <= '0;
      shaper_class <= '0;
      idle_slope <= '0;
      send_slope <= '0;
      hi_credit <= '0;
      lo_credit <= '0;
      margin <= '{default: MarginReset};
      hold_lead <= '{default: LeadReset};
      max_sdu <= '0;
    end else if (tbl_req.valid && tbl_req.write) begin
      if (shaper_hit) begin
        shaper_enable[shaper_port][shaper_index] <= shaper_wr.enable;
        shaper_class[shaper_port][shaper_index] <= shaper_wr.shaped_class;
        idle_slope[shaper_port][shaper_index] <= shaper_wr.idle_slope;
        send_slope[shaper_port][shaper_index] <= shaper_wr.send_slope;
        hi_credit[shaper_port][shaper_index] <= shaper_wr.hi_credit;
        lo_credit[shaper_port][shaper_index] <= shaper_wr.lo_credit;
      end
      if (port_hit) begin
        margin[entry_port] <= port_wr.margin;
        hold_lead[entry_port] <= port_wr.hold_lead;
      end
      if (sdu_hit) begin
        max_sdu[entry_port] <= tbl_req.wdata;
      end
    end
  end

  // reads
  shaper_entry_t shaper_rd;
  port_entry_t   port_rd;

  always_comb begin
    shaper_rd = '0;
    shaper_rd.enable = shaper_enable[shaper_port][shaper_index];
    shaper_rd.shaped_class = shaper_class[shaper_port][shaper_index];
    shaper_rd.idle_slope = idle_slope[shaper_port][shaper_index];
    shaper_rd.send_slope = send_slope[shaper_port][shaper_index];
    shaper_rd.hi_credit = hi_credit[shaper_port][shaper_index];
    shaper_rd.lo_credit = lo_credit[shaper_port][shaper_index];
    shaper_rd.credit = credit[shaper_port][shaper_index];
    port_rd = '0;
    port_rd.margin = margin[entry_port];
    port_rd.hold_lead = hold_lead[entry_port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (tbl_req.valid) begin
        tbl_rsp.valid <= 1'b1;
        if (!shaper_hit && !port_hit && !sdu_hit) begin
          tbl_rsp.error <= 1'b1;
        end else if (!tbl_req.write && sdu_hit) begin
          tbl_rsp.rdata <= max_sdu[entry_port];
        end else if (!tbl_req.write) begin
          tbl_rsp.rdata <= shaper_hit ? 128'(shaper_rd) : 128'(port_rd);
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |=> tbl_rsp.valid);

endmodule
