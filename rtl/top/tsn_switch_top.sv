module tsn_switch_top
  import tsn_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_core,
    input logic rst_core_n,

    // 10G ports
    input  logic [Cfg.num_xg-1:0]       xg_rx_clk,
    input  logic [Cfg.num_xg-1:0]       xg_rx_rst_n,
    input  logic [Cfg.num_xg-1:0][63:0] xgmii_rxd,
    input  logic [Cfg.num_xg-1:0][ 7:0] xgmii_rxc,
    input  logic [Cfg.num_xg-1:0]       xg_tx_clk,
    input  logic [Cfg.num_xg-1:0]       xg_tx_rst_n,
    output logic [Cfg.num_xg-1:0][63:0] xgmii_txd,
    output logic [Cfg.num_xg-1:0][ 7:0] xgmii_txc,
    input  logic [Cfg.num_xg-1:0]       xg_link_up,

    // 1G ports
    input  logic [Cfg.num_g-1:0]      g_rx_clk,
    input  logic [Cfg.num_g-1:0]      g_rx_rst_n,
    input  logic [Cfg.num_g-1:0][7:0] gmii_rxd,
    input  logic [Cfg.num_g-1:0]      gmii_rx_dv,
    input  logic [Cfg.num_g-1:0]      gmii_rx_er,
    input  logic [Cfg.num_g-1:0]      g_tx_clk,
    input  logic [Cfg.num_g-1:0]      g_tx_rst_n,
    output logic [Cfg.num_g-1:0][7:0] gmii_txd,
    output logic [Cfg.num_g-1:0]      gmii_tx_en,
    output logic [Cfg.num_g-1:0]      gmii_tx_er,
    input  logic [Cfg.num_g-1:0]      g_link_up,

    // host port, into the switch
    input  logic                          host_rx_tvalid,
    output logic                          host_rx_tready,
    input  logic          [ BeatBits-1:0] host_rx_tdata,
    input  logic          [BeatBytes-1:0] host_rx_tkeep,
    input  logic                          host_rx_tlast,
    input  host_rx_user_t                 host_rx_tuser,

    // host port, out of the switch
    output logic                          host_tx_tvalid,
    input  logic                          host_tx_tready,
    output logic          [ BeatBits-1:0] host_tx_tdata,
    output logic          [BeatBytes-1:0] host_tx_tkeep,
    output logic                          host_tx_tlast,
    output host_tx_user_t                 host_tx_tuser,

    // AXI4-Lite
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // safety island
    input  logic                                  wdg_service,
    input  logic       [     NumFaultClasses-1:0] fault_ack,
    output logic       [     NumFaultClasses-1:0] fault_line,
    output logic                                  fault_rec_valid,
    input  logic                                  fault_rec_ready,
    output fault_rec_t                            fault_rec,
    output logic       [Cfg.num_xg+Cfg.num_g-1:0] port_isolated
);

  localparam int unsigned NumLine = line_ports(Cfg);
  localparam int unsigned NumPorts = num_ports(Cfg);
  localparam int unsigned NumQueues = num_queues(Cfg);
  localparam int unsigned HostPort = host_port(Cfg);
  localparam int unsigned HostContext = 2 * NumLine;
  localparam int unsigned NumHostEvents = 11;

  // core reset
  logic rst_n;

  tsn_rst_sync u_core_rst_sync (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .rst_n_o(rst_n)
  );

  // port side, core view
  logic          [ NumLine-1:0]                   rx_cell_valid;
  logic          [ NumLine-1:0]                   rx_cell_ready;
  rx_cell_t      [ NumLine-1:0]                   rx_cell;
  logic          [ NumLine-1:0]                   rx_ts_valid;
  logic          [ NumLine-1:0]                   rx_ts_ready;
  ts_event_t     [ NumLine-1:0]                   rx_ts_event;
  logic          [ NumLine-1:0]                   rx_cut;
  logic          [ NumLine-1:0]                   rx_in_reset;
  logic          [ NumLine-1:0]                   rx_cross_error;
  logic          [ NumLine-1:0][15:0]             rx_reset_cells;
  logic          [ NumLine-1:0][15:0]             rx_reset_frames;
  logic          [ NumLine-1:0][31:0]             rx_reset_counts;
  logic          [ NumLine-1:0][ 1:0]             tx_valid;
  logic          [ NumLine-1:0][ 1:0]             tx_ready;
  tx_beat_t      [ NumLine-1:0]                   tx_beat;
  logic          [ NumLine-1:0][ 1:0][       4:0] tx_space;
  logic          [ NumLine-1:0][ 1:0]             tx_permit;
  logic          [ NumLine-1:0][ 1:0][ClassW-1:0] tx_permit_class;
  logic          [ NumLine-1:0][ 1:0]             tx_withdraw;
  logic          [ NumLine-1:0][ 1:0]             tx_resume;
  logic          [ NumLine-1:0][ 1:0]             tx_started;
  logic          [ NumLine-1:0][ 1:0]             tx_report_valid;
  tx_report_e    [ NumLine-1:0][ 1:0]             tx_report;
  logic          [ NumLine-1:0][ 1:0]             tx_lost;
  logic          [ NumLine-1:0]                   tx_sfd_valid;
  ts_event_t     [ NumLine-1:0]                   tx_sfd_event;
  logic          [ NumLine-1:0]                   tx_underrun;
  logic          [ NumLine-1:0]                   tx_in_reset;
  logic          [ NumLine-1:0]                   link_up_async;
  logic          [ NumLine-1:0]                   link_up;
  logic          [MaxPorts-1:0]                   port_up;
  mm_cfg_t       [ NumLine-1:0]                   mm_cfg;
  verify_state_e [ NumLine-1:0]                   mm_state;
  logic          [ NumLine-1:0]                   mm_active;
  mm_events_t    [ NumLine-1:0]                   mm_events;
  logic          [ NumLine-1:0]                   merge_mismatch;
  logic          [ NumLine-1:0][ 7:0]             line_class_preempt;
  logic          [NumPorts-1:0][ 7:0]             class_preempt;
  logic          [NumPorts-1:0]                   preempt_active;
  logic          [NumPorts-1:0]                   pre_open;
  logic          [NumPorts-1:0]                   hold;
  logic          [MaxPorts-1:0]                   port_ready;
  logic          [NumPorts-1:0]                   sched_port_flush;

  assign link_up_async = {g_link_up, xg_link_up};

  // gate states
  logic [NumPorts-1:0][7:0] gate_open;
  logic [NumPorts-1:0] gate_hold;
  logic [NumPorts-1:0][7:0][tsn_gate_pkg::GateLeftW-1:0] gate_left;
  logic [NumPorts-1:0][7:0][tsn_gate_pkg::GateLeftW-1:0] gate_until_open;
  tsn_gate_pkg::gate_window_t [NumPorts-1:0] gate_window;
  logic [tsn_gate_pkg::NumStreamGates-1:0] stream_gate_open;
  logic [tsn_gate_pkg::NumStreamGates-1:0][3:0] stream_gate_ipv;

  for (genvar port = 0; port < NumLine; port++) begin : g_reset_counts
    assign rx_reset_counts[port] = {rx_reset_frames[port], rx_reset_cells[port]};
  end

  for (genvar port = 0; port < Cfg.num_xg; port++) begin : g_xg
    tsn_port_xg u_port (
        .clk_rx         (xg_rx_clk[port]),
        .rst_rx_n       (xg_rx_rst_n[port]),
        .xgmii_rxd      (xgmii_rxd[port]),
        .xgmii_rxc      (xgmii_rxc[port]),
        .clk_tx         (xg_tx_clk[port]),
        .rst_tx_n       (xg_tx_rst_n[port]),
        .xgmii_txd      (xgmii_txd[port]),
        .xgmii_txc      (xgmii_txc[port]),
        .clk_core       (clk_core),
        .rst_core_n     (rst_n),
        .rx_cell_valid  (rx_cell_valid[port]),
        .rx_cell_ready  (rx_cell_ready[port]),
        .rx_cell        (rx_cell[port]),
        .rx_ts_valid    (rx_ts_valid[port]),
        .rx_ts_ready    (rx_ts_ready[port]),
        .rx_ts_event    (rx_ts_event[port]),
        .rx_cut         (rx_cut[port]),
        .rx_in_reset    (rx_in_reset[port]),
        .rx_cross_error (rx_cross_error[port]),
        .rx_reset_cells (rx_reset_cells[port]),
        .rx_reset_frames(rx_reset_frames[port]),
        .tx_valid       (tx_valid[port]),
        .tx_ready       (tx_ready[port]),
        .tx_beat        (tx_beat[port]),
        .tx_space       (tx_space[port]),
        .tx_permit      (tx_permit[port]),
        .tx_permit_class(tx_permit_class[port]),
        .tx_withdraw    (tx_withdraw[port]),
        .tx_resume      (tx_resume[port]),
        .tx_started     (tx_started[port]),
        .tx_report_valid(tx_report_valid[port]),
        .tx_report      (tx_report[port]),
        .tx_lost        (tx_lost[port]),
        .tx_sfd_valid   (tx_sfd_valid[port]),
        .tx_sfd_event   (tx_sfd_event[port]),
        .tx_underrun    (tx_underrun[port]),
        .tx_in_reset    (tx_in_reset[port]),
        .gate_open      (gate_open[port]),
        .hold           (hold[port]),
        .pre_open       (pre_open[port]),
        .mm_cfg         (mm_cfg[port]),
        .mm_state       (mm_state[port]),
        .mm_active      (mm_active[port]),
        .mm_events      (mm_events[port]),
        .link_up        (xg_link_up[port])
    );
  end

  for (genvar index = 0; index < Cfg.num_g; index++) begin : g_g
    localparam int unsigned Port = Cfg.num_xg + index;

    tsn_port_g u_port (
        .clk_rx         (g_rx_clk[index]),
        .rst_rx_n       (g_rx_rst_n[index]),
        .gmii_rxd       (gmii_rxd[index]),
        .gmii_rx_dv     (gmii_rx_dv[index]),
        .gmii_rx_er     (gmii_rx_er[index]),
        .clk_tx         (g_tx_clk[index]),
        .rst_tx_n       (g_tx_rst_n[index]),
        .gmii_txd       (gmii_txd[index]),
        .gmii_tx_en     (gmii_tx_en[index]),
        .gmii_tx_er     (gmii_tx_er[index]),
        .clk_core       (clk_core),
        .rst_core_n     (rst_n),
        .rx_cell_valid  (rx_cell_valid[Port]),
        .rx_cell_ready  (rx_cell_ready[Port]),
        .rx_cell        (rx_cell[Port]),
        .rx_ts_valid    (rx_ts_valid[Port]),
        .rx_ts_ready    (rx_ts_ready[Port]),
        .rx_ts_event    (rx_ts_event[Port]),
        .rx_cut         (rx_cut[Port]),
        .rx_in_reset    (rx_in_reset[Port]),
        .rx_cross_error (rx_cross_error[Port]),
        .rx_reset_cells (rx_reset_cells[Port]),
        .rx_reset_frames(rx_reset_frames[Port]),
        .tx_valid       (tx_valid[Port]),
        .tx_ready       (tx_ready[Port]),
        .tx_beat        (tx_beat[Port]),
        .tx_space       (tx_space[Port]),
        .tx_permit      (tx_permit[Port]),
        .tx_permit_class(tx_permit_class[Port]),
        .tx_withdraw    (tx_withdraw[Port]),
        .tx_resume      (tx_resume[Port]),
        .tx_started     (tx_started[Port]),
        .tx_report_valid(tx_report_valid[Port]),
        .tx_report      (tx_report[Port]),
        .tx_lost        (tx_lost[Port]),
        .tx_sfd_valid   (tx_sfd_valid[Port]),
        .tx_sfd_event   (tx_sfd_event[Port]),
        .tx_underrun    (tx_underrun[Port]),
        .tx_in_reset    (tx_in_reset[Port]),
        .gate_open      (gate_open[Port]),
        .hold           (hold[Port]),
        .pre_open       (pre_open[Port]),
        .mm_cfg         (mm_cfg[Port]),
        .mm_state       (mm_state[Port]),
        .mm_active      (mm_active[Port]),
        .mm_events      (mm_events[Port]),
        .link_up        (g_link_up[index])
    );
  end

  // link state in the core
  tsn_sync #(
      .Width(NumLine)
  ) u_link_sync (
      .clk  (clk_core),
      .rst_n(rst_n),
      .d    (link_up_async),
      .q    (link_up)
  );

  // forwarding waits for the scheduler to release what was queued before a port went down
  always_comb begin
    port_up = '0;
    port_ready = '0;
    for (int port = 0; port < NumLine; port++) begin
      port_up[port] = link_up[port] && !tx_in_reset[port];
      port_ready[port] = port_up[port] && !sched_port_flush[port];
    end
    port_up[HostPort] = 1'b1;
    port_ready[HostPort] = !sched_port_flush[HostPort];
  end

  // configuration, tables and faults
  csr_cfg_t                                                                   csr_cfg;
  tbl_req_t                   [    NumTblPorts-1:0]                           tbl_req;
  tbl_rsp_t                   [    NumTblPorts-1:0]                           tbl_rsp;
  fault_t                     [NumFaultSources-1:0]                           fault;
  logic                                                                       stream_id_init_done;
  logic                                                                       fwd_init_done;
  logic                                                                       psfp_init_done;
  logic                                                                       bufmgr_init_done;
  logic                                                                       frer_init_done;
  logic                       [           PtpW-1:0]                           ptp_now;
  logic                                                                       step_announce;
  logic                                                                       gate_init_done;
  scrub_req_t                 [ NumScrubOwners-1:0]                           scrub_req;
  scrub_rsp_t                 [ NumScrubOwners-1:0]                           scrub_rsp;
  logic                                                                       fail_safe;
  logic                       [ (1 << StreamW)-1:0]                           fail_safe_mark;
  logic                                                                       fail_safe_drop;
  logic                       [       NumPorts-1:0]                           stats_underrun;
  logic                       [                3:0][NumPorts-1:0]             stats_late_drop;
  logic                       [       NumPorts-1:0]                           vlan_drop;
  logic                       [       NumPorts-1:0]                           fail_safe_port_drop;
  logic                       [       NumPorts-1:0]                           admission_drop;

  // timestamp lookup
  logic                                                                       ts_query_valid;
  logic                       [          PortW-1:0]                           ts_query_port;
  logic                                                                       ts_query_preempt;
  logic                       [           TagW-1:0]                           ts_query_tag;
  logic                                                                       ts_result_valid;
  logic                                                                       ts_result_found;
  logic                       [           PtpW-1:0]                           ts_result;

  // cell writes
  logic                                                                       alloc_valid;
  logic                       [        CellIdW-1:0]                           alloc_cell;
  logic                                                                       cells_full;
  logic                                                                       cell_wr_valid;
  logic                                                                       cell_wr_ready;
  logic                       [       CellBits-1:0]                           cell_wr_data;
  logic                                                                       cell_wr_link_valid;
  logic                       [        CellIdW-1:0]                           cell_wr_link_prev;

  // frame pipeline
  logic                                                                       arb_valid;
  logic                                                                       arb_ready;
  frame_desc_t                                                                arb_desc;
  logic                                                                       sid_valid;
  logic                                                                       sid_ready;
  frame_desc_t                                                                sid_desc;
  logic                                                                       psfp_valid;
  logic                                                                       psfp_ready;
  frame_desc_t                                                                psfp_desc;
  logic                                                                       fwd_valid;
  logic                                                                       fwd_ready;
  frame_desc_t                                                                fwd_desc;
  logic                                                                       adm_valid;
  logic                                                                       adm_ready;
  frame_desc_t                                                                adm_desc;
  logic                                                                       repl_re;
  logic                       [        StreamW-1:0]                           repl_stream;
  logic                       [       MaxPorts-1:0]                           repl_ports;
  logic                                                                       enq_valid;
  logic                                                                       enq_ready;
  frame_desc_t                                                                enq_desc;

  // egress
  logic                       [      NumQueues-1:0]                           queue_nonempty;
  logic                                                                       deq_valid;
  logic                                                                       deq_ready;
  deq_req_t                                                                   deq_req;
  logic                                                                       deq_rsp_valid;
  deq_rsp_t                                                                   deq_rsp;
  logic                                                                       rd_valid;
  logic                                                                       rd_ready;
  cell_rd_req_t                                                               rd_req;
  logic                                                                       rd_rsp_valid;
  cell_rd_rsp_t                                                               rd_rsp;
  logic                                                                       release_valid;
  logic                                                                       release_ready;
  release_req_t                                                               release_req;
  logic                                                                       requeue_valid;
  logic                                                                       requeue_ready;
  release_req_t                                                               requeue_req;
  logic                       [          CellIdW:0]                           free_cells;
  logic                       [          CopyIdW:0]                           free_copies;
  logic                                                                       edit_valid;
  tsn_egress_pkg::edit_desc_t                                                 edit_desc;
  logic                                                                       edit_credit;
  logic                                                                       edit_fin_valid;
  tsn_egress_pkg::edit_fin_t                                                  edit_fin;
  logic                                                                       editor_tx_valid;
  logic                       [       ContextW-1:0]                           editor_tx_context;
  tx_beat_t                                                                   editor_tx_beat;
  logic                       [       NumPorts-1:0][         1:0][       4:0] sched_tx_space;
  logic                       [       NumPorts-1:0][         1:0]             sched_tx_started;
  logic                       [       NumPorts-1:0]                           sched_line_start;
  logic                       [       NumPorts-1:0][         1:0]             sched_tx_report_valid;
  logic                       [       NumPorts-1:0][         1:0]             sched_tx_lost;
  tx_report_e                 [       NumPorts-1:0][         1:0]             sched_tx_report;
  logic                       [       NumPorts-1:0][         1:0]             sched_tx_permit;
  logic                       [       NumPorts-1:0][         1:0][ClassW-1:0] sched_tx_permit_class;
  logic                       [       NumPorts-1:0][         1:0]             sched_tx_withdraw;
  logic                       [       NumPorts-1:0][         1:0]             sched_tx_resume;
  logic                       [       NumPorts-1:0]                           sched_tx_underrun;
  logic                       [       NumPorts-1:0]                           sched_tx_clear;
  logic                       [       NumPorts-1:0][         1:0]             sent_frames;
  logic                       [       NumPorts-1:0][ FrameLenW:0]             sent_bytes;

  // host port
  logic                                                                       host_cell_valid;
  logic                                                                       host_cell_ready;
  rx_cell_t                                                                   host_cell;
  host_rx_user_t                                                              host_user;
  logic                       [           PtpW-1:0]                           host_ts;
  logic                                                                       host_tx_valid;
  tx_beat_t                                                                   host_tx_beat;
  logic                       [                4:0]                           host_tx_space;
  logic                                                                       host_tx_started;
  logic                                                                       host_info_valid;
  host_tx_user_t                                                              host_info;
  logic                       [  NumHostEvents-1:0]                           host_events;
  logic                       [           TagW-1:0]                           beat_tag;

  // registers
  tsn_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk(clk_core),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .csr_cfg(csr_cfg),
      .tbl_req(tbl_req),
      .tbl_rsp(tbl_rsp),
      .init_done     (stream_id_init_done && psfp_init_done && fwd_init_done && bufmgr_init_done &&
                      frer_init_done && gate_init_done),
      .fault(fault[UnitCsr]),
      .scrub_req(scrub_req[ScrubCsr]),
      .scrub_rsp(scrub_rsp[ScrubCsr])
  );

  // time
  tsn_time #(
      .Cfg(Cfg)
  ) u_time (
      .clk             (clk_core),
      .rst_n           (rst_n),
      .csr_cfg         (csr_cfg),
      .ptp_now         (ptp_now),
      .step_announce   (step_announce),
      .rx_ts_valid     (rx_ts_valid),
      .rx_ts_ready     (rx_ts_ready),
      .rx_ts_event     (rx_ts_event),
      .ts_query_valid  (ts_query_valid),
      .ts_query_port   (ts_query_port),
      .ts_query_preempt(ts_query_preempt),
      .ts_query_tag    (ts_query_tag),
      .ts_result_valid (ts_result_valid),
      .ts_result_found (ts_result_found),
      .ts_result       (ts_result),
      .tx_sfd_valid    (tx_sfd_valid),
      .tx_sfd_event    (tx_sfd_event),
      .tbl_req         (tbl_req[TblTime]),
      .tbl_rsp         (tbl_rsp[TblTime]),
      .fault           (fault[UnitTime]),
      .scrub_req       (scrub_req[ScrubTime]),
      .scrub_rsp       (scrub_rsp[ScrubTime])
  );

  // gate control lists
  fault_t [NumGateReports-1:0] gate_fault;

  assign fault[UnitGate] = gate_fault[0];
  assign fault[SourceGateUpper] = gate_fault[1];

  tsn_gate #(
      .Cfg(Cfg)
  ) u_gate (
      .clk             (clk_core),
      .rst_n           (rst_n),
      .csr_cfg         (csr_cfg),
      .ptp_now         (ptp_now),
      .step_announce   (step_announce),
      .gate_open       (gate_open),
      .gate_next       (),
      .gate_hold       (gate_hold),
      .gate_left       (gate_left),
      .gate_until_open (gate_until_open),
      .gate_window     (gate_window),
      .stream_gate_open(stream_gate_open),
      .stream_gate_ipv (stream_gate_ipv),
      .tbl_req         (tbl_req[TblGate]),
      .tbl_rsp         (tbl_rsp[TblGate]),
      .fault           (gate_fault),
      .init_done       (gate_init_done),
      .scrub_req       (scrub_req[ScrubGate]),
      .scrub_rsp       (scrub_rsp[ScrubGate])
  );

  // ingress
  tsn_ingress_arb #(
      .Cfg(Cfg)
  ) u_ingress_arb (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .init_done         (bufmgr_init_done),
      .csr_cfg           (csr_cfg),
      .rx_cell_valid     (rx_cell_valid),
      .rx_cell_ready     (rx_cell_ready),
      .rx_cell           (rx_cell),
      .rx_in_reset       (rx_in_reset),
      .rx_reset_counts   (rx_reset_counts),
      .host_cell_valid   (host_cell_valid),
      .host_cell_ready   (host_cell_ready),
      .host_cell         (host_cell),
      .host_user         (host_user),
      .host_ts           (host_ts),
      .ts_query_valid    (ts_query_valid),
      .ts_query_port     (ts_query_port),
      .ts_query_preempt  (ts_query_preempt),
      .ts_query_tag      (ts_query_tag),
      .ts_result_valid   (ts_result_valid),
      .ts_result_found   (ts_result_found),
      .ts_result         (ts_result),
      .alloc_valid       (alloc_valid),
      .alloc_cell        (alloc_cell),
      .cells_full        (cells_full),
      .cell_wr_valid     (cell_wr_valid),
      .cell_wr_ready     (cell_wr_ready),
      .cell_wr_data      (cell_wr_data),
      .cell_wr_link_valid(cell_wr_link_valid),
      .cell_wr_link_prev (cell_wr_link_prev),
      .out_valid         (arb_valid),
      .out_ready         (arb_ready),
      .out_desc          (arb_desc),
      .tbl_req           (tbl_req[TblArb]),
      .tbl_rsp           (tbl_rsp[TblArb]),
      .fault             (fault[UnitArb]),
      .scrub_req         (scrub_req[ScrubArb]),
      .scrub_rsp         (scrub_rsp[ScrubArb])
  );

  tsn_stream_id #(
      .Cfg(Cfg)
  ) u_stream_id (
      .clk      (clk_core),
      .rst_n    (rst_n),
      .in_valid (arb_valid),
      .in_ready (arb_ready),
      .in_desc  (arb_desc),
      .out_valid(sid_valid),
      .out_ready(sid_ready),
      .out_desc (sid_desc),
      .tbl_req  (tbl_req[TblStreamId]),
      .tbl_rsp  (tbl_rsp[TblStreamId]),
      .fault    (fault[UnitStreamId]),
      .init_done(stream_id_init_done),
      .scrub_req(scrub_req[ScrubStream]),
      .scrub_rsp(scrub_rsp[ScrubStream])
  );

  tsn_psfp #(
      .Cfg(Cfg)
  ) u_psfp (
      .clk             (clk_core),
      .rst_n           (rst_n),
      .in_valid        (sid_valid),
      .in_ready        (sid_ready),
      .in_desc         (sid_desc),
      .out_valid       (psfp_valid),
      .out_ready       (psfp_ready),
      .out_desc        (psfp_desc),
      .csr_cfg         (csr_cfg),
      .stream_gate_open(stream_gate_open),
      .stream_gate_ipv (stream_gate_ipv),
      .rx_cut          (rx_cut),
      .port_isolated   (port_isolated),
      .tbl_req         (tbl_req[TblPsfp]),
      .tbl_rsp         (tbl_rsp[TblPsfp]),
      .fault           (fault[UnitPsfp]),
      .init_done       (psfp_init_done),
      .scrub_req       (scrub_req[ScrubPsfp]),
      .scrub_rsp       (scrub_rsp[ScrubPsfp])
  );

  tsn_fwd #(
      .Cfg(Cfg)
  ) u_fwd (
      .clk                (clk_core),
      .rst_n              (rst_n),
      .in_valid           (psfp_valid),
      .in_ready           (psfp_ready),
      .in_desc            (psfp_desc),
      .out_valid          (fwd_valid),
      .out_ready          (fwd_ready),
      .out_desc           (fwd_desc),
      .csr_cfg            (csr_cfg),
      .port_up            (port_ready),
      .repl_re            (repl_re),
      .repl_stream        (repl_stream),
      .repl_ports         (repl_ports),
      .tbl_req            (tbl_req[TblFwd]),
      .tbl_rsp            (tbl_rsp[TblFwd]),
      .fault              (fault[UnitFwd]),
      .init_done          (fwd_init_done),
      .fail_safe          (fail_safe),
      .fail_safe_mark     (fail_safe_mark),
      .fail_safe_drop     (fail_safe_drop),
      .scrub_req          (scrub_req[ScrubFwd]),
      .scrub_rsp          (scrub_rsp[ScrubFwd]),
      .vlan_drop          (vlan_drop),
      .fail_safe_port_drop(fail_safe_port_drop)
  );

  // buffer, with recovery between admission and enqueue
  tsn_bufmgr #(
      .Cfg(Cfg)
  ) u_bufmgr (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .csr_cfg           (csr_cfg),
      .alloc_valid       (alloc_valid),
      .alloc_cell        (alloc_cell),
      .cell_wr_valid     (cell_wr_valid),
      .cell_wr_ready     (cell_wr_ready),
      .cell_wr_data      (cell_wr_data),
      .cell_wr_link_valid(cell_wr_link_valid),
      .cell_wr_link_prev (cell_wr_link_prev),
      .adm_valid         (fwd_valid),
      .adm_ready         (fwd_ready),
      .adm_desc          (fwd_desc),
      .adm_out_valid     (adm_valid),
      .adm_out_ready     (adm_ready),
      .adm_out_desc      (adm_desc),
      .enq_valid         (enq_valid),
      .enq_ready         (enq_ready),
      .enq_desc          (enq_desc),
      .queue_nonempty    (queue_nonempty),
      .deq_valid         (deq_valid),
      .deq_ready         (deq_ready),
      .deq_req           (deq_req),
      .deq_rsp_valid     (deq_rsp_valid),
      .deq_rsp           (deq_rsp),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd_req            (rd_req),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp            (rd_rsp),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req),
      .requeue_valid     (requeue_valid),
      .requeue_ready     (requeue_ready),
      .requeue_req       (requeue_req),
      .free_cells        (free_cells),
      .free_copies       (free_copies),
      .cells_full        (cells_full),
      .tbl_req           (tbl_req[TblBufmgr]),
      .tbl_rsp           (tbl_rsp[TblBufmgr]),
      .fault             (fault[UnitBufmgr]),
      .init_done         (bufmgr_init_done),
      .admission_drop    (admission_drop),
      .scrub_req         (scrub_req[ScrubBufmgr]),
      .scrub_rsp         (scrub_rsp[ScrubBufmgr])
  );

  tsn_frer #(
      .Cfg(Cfg)
  ) u_frer (
      .clk        (clk_core),
      .rst_n      (rst_n),
      .in_valid   (adm_valid),
      .in_ready   (adm_ready),
      .in_desc    (adm_desc),
      .out_valid  (enq_valid),
      .out_ready  (enq_ready),
      .out_desc   (enq_desc),
      .repl_re    (repl_re),
      .repl_stream(repl_stream),
      .repl_ports (repl_ports),
      .ptp_now    (ptp_now),
      .tbl_req    (tbl_req[TblFrer]),
      .tbl_rsp    (tbl_rsp[TblFrer]),
      .fault      (fault[UnitFrer]),
      .init_done  (frer_init_done),
      .scrub_req  (scrub_req[ScrubFrer]),
      .scrub_rsp  (scrub_rsp[ScrubFrer])
  );

  // egress
  always_comb begin
    sched_tx_space        = '0;
    sched_tx_started      = '0;
    sched_line_start      = '0;
    sched_tx_report_valid = '0;
    sched_tx_lost         = '0;
    sched_tx_report       = '{default: '{default: ReportSent}};
    sched_tx_underrun     = '0;
    sched_tx_clear        = '1;
    for (int port = 0; port < NumLine; port++) begin
      sched_tx_space[port]        = tx_space[port];
      sched_tx_started[port]      = tx_started[port];
      sched_line_start[port]      = tx_sfd_valid[port];
      sched_tx_report_valid[port] = tx_report_valid[port];
      sched_tx_lost[port]         = tx_lost[port];
      sched_tx_report[port]       = tx_report[port];
      sched_tx_underrun[port]     = tx_underrun[port];
      sched_tx_clear[port]        = tx_in_reset[port];
    end
    sched_tx_space[HostPort][0]   = host_tx_space;
    sched_tx_started[HostPort][0] = host_tx_started;
    sched_line_start[HostPort]    = host_tx_started;
    sched_tx_clear[HostPort]      = 1'b0;
  end

  tsn_egress_sched #(
      .Cfg(Cfg)
  ) u_egress_sched (
      .clk            (clk_core),
      .rst_n          (rst_n),
      .csr_cfg        (csr_cfg),
      .queue_nonempty (queue_nonempty),
      .deq_valid      (deq_valid),
      .deq_ready      (deq_ready),
      .deq_req        (deq_req),
      .deq_rsp_valid  (deq_rsp_valid),
      .deq_rsp        (deq_rsp),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_req         (rd_req),
      .rd_rsp_valid   (rd_rsp_valid),
      .rd_rsp         (rd_rsp),
      .release_valid  (release_valid),
      .release_ready  (release_ready),
      .release_req    (release_req),
      .requeue_valid  (requeue_valid),
      .requeue_ready  (requeue_ready),
      .requeue_req    (requeue_req),
      .tx_space       (sched_tx_space),
      .tx_started     (sched_tx_started),
      .tx_line_start  (sched_line_start),
      .tx_report_valid(sched_tx_report_valid),
      .tx_report      (sched_tx_report),
      .tx_lost        (sched_tx_lost),
      .tx_permit      (sched_tx_permit),
      .tx_permit_class(sched_tx_permit_class),
      .tx_withdraw    (sched_tx_withdraw),
      .tx_resume      (sched_tx_resume),
      .tx_can_withdraw(NumPorts'((1 << NumLine) - 1)),
      .tx_underrun    (sched_tx_underrun),
      .tx_clear       (sched_tx_clear),
      .port_up        (port_up[NumPorts-1:0]),
      .port_flush     (sched_port_flush),
      .gate_open      (gate_open),
      .gate_left      (gate_left),
      .gate_opens     (gate_until_open),
      .gate_window    (gate_window),
      .gate_hold      (gate_hold),
      .class_preempt  (class_preempt),
      .preempt_active (preempt_active),
      .hold           (hold),
      .pre_open       (pre_open),
      .sent_frames    (sent_frames),
      .sent_bytes     (sent_bytes),
      .edit_valid     (edit_valid),
      .edit_desc      (edit_desc),
      .edit_credit    (edit_credit),
      .edit_fin_valid (edit_fin_valid),
      .edit_fin       (edit_fin),
      .tx_valid       (editor_tx_valid),
      .tx_context     (editor_tx_context),
      .tx_sof         (editor_tx_beat.sof && !editor_tx_beat.err),
      .tx_eof         (editor_tx_beat.eof),
      .tx_err         (editor_tx_beat.err),
      .tx_last        (editor_tx_beat.last_byte),
      .tbl_req        (tbl_req[TblSched]),
      .tbl_rsp        (tbl_rsp[TblSched]),
      .fault          (fault[UnitSched])
  );

  tsn_egress_editor #(
      .Cfg(Cfg)
  ) u_egress_editor (
      .clk           (clk_core),
      .rst_n         (rst_n),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp        (rd_rsp),
      .edit_valid    (edit_valid),
      .edit_desc     (edit_desc),
      .edit_credit   (edit_credit),
      .edit_fin_valid(edit_fin_valid),
      .edit_fin      (edit_fin),
      .tx_valid      (editor_tx_valid),
      .tx_context    (editor_tx_context),
      .tx_beat       (editor_tx_beat),
      .fault         (fault[UnitEditor]),
      .scrub_req     (scrub_req[ScrubEditor]),
      .scrub_rsp     (scrub_rsp[ScrubEditor])
  );

  // editor beats to the TX FIFO of their context
  always_comb begin
    for (int port = 0; port < NumLine; port++) begin
      tx_beat[port]         = editor_tx_beat;
      tx_beat[port].tag     = beat_tag;
      tx_valid[port]        = '0;
      tx_permit[port]       = sched_tx_permit[port];
      tx_permit_class[port] = sched_tx_permit_class[port];
      tx_withdraw[port]     = sched_tx_withdraw[port];
      tx_resume[port]       = sched_tx_resume[port];
      if (editor_tx_valid && editor_tx_context[ContextW-1:1] == PortW'(port)) begin
        tx_valid[port][editor_tx_context[0]] = 1'b1;
      end
    end
  end

  // host port adapters
  tsn_host_rx u_host_rx (
      .clk(clk_core),
      .rst_n(rst_n),
      .enable    (stream_id_init_done && psfp_init_done && fwd_init_done && bufmgr_init_done &&
                  frer_init_done),
      .ptp_now(ptp_now),
      .s_tvalid(host_rx_tvalid),
      .s_tready(host_rx_tready),
      .s_tdata(host_rx_tdata),
      .s_tkeep(host_rx_tkeep),
      .s_tlast(host_rx_tlast),
      .s_tuser(host_rx_tuser),
      .out_valid(host_cell_valid),
      .out_ready(host_cell_ready),
      .out_cell(host_cell),
      .out_user(host_user),
      .out_ts(host_ts),
      .ev_frame(host_events[0]),
      .ev_runt(host_events[1]),
      .ev_cut(host_events[2]),
      .ev_resync(host_events[3]),
      .ev_stall(host_events[4])
  );

  tsn_host_info u_host_info (
      .clk          (clk_core),
      .rst_n        (rst_n),
      .deq_fire     (deq_valid && deq_ready),
      .deq_host     (32'(deq_req.queue) >= HostPort * NumClasses),
      .deq_rsp_valid(deq_rsp_valid),
      .deq_port     (deq_rsp.frame.in_port),
      .deq_ts       (deq_rsp.frame.ts),
      .info_valid   (host_info_valid),
      .info         (host_info)
  );

  assign host_tx_valid = editor_tx_valid && 32'(editor_tx_context) == HostContext;
  assign host_tx_beat  = editor_tx_beat;

  tsn_host_tx u_host_tx (
      .clk(clk_core),
      .rst_n(rst_n),
      .in_valid(host_tx_valid),
      .in_beat(host_tx_beat),
      .space(host_tx_space),
      .permit(sched_tx_permit[HostPort][0]),
      .started(host_tx_started),
      .info_valid(host_info_valid),
      .info(host_info),
      .info_unused (edit_fin_valid && !edit_fin.sof_written &&
                    32'(edit_fin.context_id) == HostContext),
      .m_tvalid(host_tx_tvalid),
      .m_tready(host_tx_tready),
      .m_tdata(host_tx_tdata),
      .m_tkeep(host_tx_tkeep),
      .m_tlast(host_tx_tlast),
      .m_tuser(host_tx_tuser),
      .ev_frame(host_events[5]),
      .ev_error(host_events[6]),
      .ev_stall(host_events[7]),
      .ev_info_lost(host_events[8])
  );

  assign host_events[9]  = host_rx_tvalid && host_rx_tready && host_rx_tlast;
  assign host_events[10] = host_tx_tvalid && host_tx_tready;

  tsn_host_ts #(
      .Cfg      (Cfg),
      .NumEvents(NumHostEvents)
  ) u_host_ts (
      .clk         (clk_core),
      .rst_n       (rst_n),
      .ptp_now     (ptp_now),
      .beat_valid  (editor_tx_valid),
      .beat_context(editor_tx_context),
      .beat_sof    (editor_tx_beat.sof),
      .beat_eof    (editor_tx_beat.eof),
      .beat_err    (editor_tx_beat.err),
      .beat_ts_req (editor_tx_beat.ts_req),
      .beat_tag    (beat_tag),
      .tx_in_reset (tx_in_reset),
      .tx_sfd_valid(tx_sfd_valid),
      .tx_sfd_event(tx_sfd_event),
      .events      (host_events),
      .tbl_req     (tbl_req[TblHost]),
      .tbl_rsp     (tbl_rsp[TblHost]),
      .fault       (fault[UnitHost]),
      .scrub_req   (scrub_req[ScrubHost]),
      .scrub_rsp   (scrub_rsp[ScrubHost])
  );

  // MAC merge configuration, status and counters; the host port has no MAC merge
  tsn_mm_regs #(
      .Cfg(Cfg)
  ) u_mm_regs (
      .clk          (clk_core),
      .rst_n        (rst_n),
      .tbl_req      (tbl_req[TblMerge]),
      .tbl_rsp      (tbl_rsp[TblMerge]),
      .mm_cfg       (mm_cfg),
      .class_preempt(line_class_preempt),
      .mm_state     (mm_state),
      .mm_active    (mm_active),
      .mm_events    (mm_events),
      .fault        (fault[UnitMerge])
  );

  always_comb begin
    class_preempt  = '0;
    preempt_active = '0;
    for (int port = 0; port < NumLine; port++) begin
      class_preempt[port]  = line_class_preempt[port];
      preempt_active[port] = mm_active[port];
      merge_mismatch[port] = mm_events[port].tmr_mismatch;
    end
  end

  // safety
  tsn_port_fault #(
      .Cfg(Cfg)
  ) u_port_fault (
      .clk           (clk_core),
      .rst_n         (rst_n),
      .link_up       (link_up),
      .queue_nonempty(queue_nonempty),
      .rx_cross_error(rx_cross_error),
      .merge_mismatch(merge_mismatch),
      .fault         (fault[UnitPort])
  );

  always_comb begin
    stats_underrun = '0;
    stats_underrun[NumLine-1:0] = tx_underrun;
  end

  // drops after the arbiter, counted against the ingress port
  always_comb begin
    stats_late_drop[0] = vlan_drop;
    stats_late_drop[1] = admission_drop;
    for (int port = 0; port < NumPorts; port++) begin
      stats_late_drop[2][port] = enq_valid && enq_ready && enq_desc.drop == DropFrer &&
          enq_desc.in_port == PortW'(port);
    end
    stats_late_drop[3] = fail_safe_port_drop;
  end

  tsn_safety #(
      .Cfg(Cfg)
  ) u_safety (
      .clk           (clk_core),
      .rst_n         (rst_n),
      .fault_in      (fault),
      .ptp_now       (ptp_now),
      .fault_ack     (fault_ack),
      .fault_line    (fault_line),
      .rec_valid     (fault_rec_valid),
      .rec_ready     (fault_rec_ready),
      .rec           (fault_rec),
      .wdg_service   (wdg_service),
      .tbl_req       (tbl_req[TblSafety]),
      .tbl_rsp       (tbl_rsp[TblSafety]),
      .fault_out     (fault[UnitSafety]),
      .fail_safe     (fail_safe),
      .fail_safe_mark(fail_safe_mark),
      .fail_safe_drop(fail_safe_drop),
      .deq_fire      (deq_valid && deq_ready),
      .deq_queue     (deq_req.queue),
      .deq_rsp_valid (deq_rsp_valid),
      .deq_ts        (deq_rsp.frame.ts),
      .deq_ts_valid  (deq_rsp.frame.ts_valid),
      .rx_valid      (arb_valid && arb_ready),
      .rx_port       (arb_desc.in_port),
      .rx_length     (arb_desc.length),
      .rx_drop       (arb_desc.drop),
      .tx_frames     (sent_frames),
      .tx_bytes      (sent_bytes),
      .tx_underrun   (stats_underrun),
      .late_drop     (stats_late_drop),
      .stats_tbl_req (tbl_req[TblStats]),
      .stats_tbl_rsp (tbl_rsp[TblStats]),
      .scrub_req     (scrub_req),
      .scrub_rsp     (scrub_rsp)
  );

  // The safety unit scrubs its residence thresholds inside, so that owner answers nothing here.
  localparam logic [NumScrubOwners-1:0] ScrubPorts = NumScrubOwners'(~(1 << ScrubSafety));

  for (genvar owner = 0; owner < NumScrubOwners; owner++) begin : g_scrub_tie
    if (!ScrubPorts[owner]) begin : g_open
      logic unused_req;
      assign unused_req = ^scrub_req[owner];
      assign scrub_rsp[owner] = '0;
    end
  end

  // table ports without tables answer every request with an error
  localparam logic [NumTblPorts-1:0] NoTablePorts = (NumTblPorts)'(
      (1 << TblEditor) | (1 << 14) | (1 << 15));

  for (genvar port = 0; port < NumTblPorts; port++) begin : g_no_table
    if (NoTablePorts[port]) begin : g_error
      always_ff @(posedge clk_core or negedge rst_n) begin
        if (!rst_n) begin
          tbl_rsp[port] <= '0;
        end else begin
          tbl_rsp[port].valid <= tbl_req[port].valid;
          tbl_rsp[port].error <= tbl_req[port].valid;
          tbl_rsp[port].rdata <= '0;
        end
      end
    end
  end

  // checks
  // Beats already on their way when a transmit reset blocks the crossing are refused and lost,
  // which is the intent, because the port flushes the copy they belong to.
  for (genvar port = 0; port < NumLine; port++) begin : g_tx_check
    assert property (@(posedge clk_core) disable iff (!rst_n)
        (tx_valid[port] & ~tx_ready[port]) != '0 |-> tx_in_reset[port])
    else $error("beat written to a full TX FIFO of port %0d", port);
  end

  assert property (@(posedge clk_core) disable iff (!rst_n)
      free_cells <= (CellIdW + 1)'(Cfg.num_cells) && free_copies <= (CopyIdW + 1)'(Cfg.num_copies))
  else $error("free counts above capacity");

endmodule
