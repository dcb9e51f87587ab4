module tsn_port_g (
    input  logic                                               clk_core,
    input  logic                                               rst_core_n,
    // receive
    output logic                                               rx_cell_valid,
    input  logic                                               rx_cell_ready,
    output tsn_pkg::rx_cell_t                                  rx_cell,
    output logic                                               rx_ts_valid,
    input  logic                                               rx_ts_ready,
    output tsn_pkg::ts_event_t                                 rx_ts_event,
    output logic                                               rx_cut,
    output logic                                               rx_in_reset,
    output logic                                               rx_cross_error,
    output logic                   [15:0]                      rx_reset_cells,
    output logic                   [15:0]                      rx_reset_frames,
    // transmit
    input  logic                   [ 1:0]                      tx_valid,
    output logic                   [ 1:0]                      tx_ready,
    input  tsn_pkg::tx_beat_t                                  tx_beat,
    output logic                   [ 1:0][                4:0] tx_space,
    input  logic                   [ 1:0]                      tx_permit,
    input  logic                   [ 1:0][tsn_pkg::ClassW-1:0] tx_permit_class = '0,
    input  logic                   [ 1:0]                      tx_withdraw = '0,
    input  logic                   [ 1:0]                      tx_resume = '0,
    output logic                   [ 1:0]                      tx_started,
    output logic                   [ 1:0]                      tx_report_valid,
    output tsn_pkg::tx_report_e    [ 1:0]                      tx_report,
    output logic                   [ 1:0]                      tx_lost,
    output logic                                               tx_sfd_valid,
    output tsn_pkg::ts_event_t                                 tx_sfd_event,
    output logic                                               tx_underrun,
    output logic                                               tx_in_reset,
    input  logic                   [ 7:0]                      gate_open,
    input  logic                                               hold,
    input  logic                                               pre_open,
    input  tsn_pkg::mm_cfg_t                                   mm_cfg,
    output tsn_pkg::verify_state_e                             mm_state,
    output logic                                               mm_active,
    output tsn_pkg::mm_events_t                                mm_events,
    // asynchronous link state of the port
    input  logic                                               link_up,
    // phy
    input  logic                                               clk_rx,
    input  logic                                               rst_rx_n,
    input  logic                   [ 7:0]                      gmii_rxd,
    input  logic                                               gmii_rx_dv,
    input  logic                                               gmii_rx_er,
    input  logic                                               clk_tx,
    input  logic                                               rst_tx_n,
    output logic                   [ 7:0]                      gmii_txd,
    output logic                                               gmii_tx_en,
    output logic                                               gmii_tx_er
);

  // port resets
  logic rst_rx_sync_n;
  logic rst_tx_sync_n;

  tsn_rst_sync #(
      .Stages(2)
  ) u_rx_rst (
      .clk    (clk_rx),
      .rst_n  (rst_rx_n),
      .rst_n_o(rst_rx_sync_n)
  );

  tsn_rst_sync #(
      .Stages(2)
  ) u_tx_rst (
      .clk    (clk_tx),
      .rst_n  (rst_tx_n),
      .rst_n_o(rst_tx_sync_n)
  );

  // link state and MAC merge configuration in the port domains
  // The enable takes two stages more than the other fields, so a write that sets it together
  // with new fields reaches the transmitter after them.
  localparam int unsigned CfgFieldsW = $bits(tsn_pkg::mm_cfg_t) - 1;

  logic link_up_rx;
  logic link_up_tx;
  logic preempt_enable_tx;
  logic [CfgFieldsW-1:0] cfg_fields_tx;
  tsn_pkg::mm_cfg_t mm_cfg_tx;

  tsn_sync #(
      .Width (1),
      .Stages(2)
  ) u_link_rx_sync (
      .clk  (clk_rx),
      .rst_n(rst_rx_sync_n),
      .d    (link_up),
      .q    (link_up_rx)
  );

  tsn_sync #(
      .Width (1),
      .Stages(2)
  ) u_link_tx_sync (
      .clk  (clk_tx),
      .rst_n(rst_tx_sync_n),
      .d    (link_up),
      .q    (link_up_tx)
  );

  tsn_sync #(
      .Width (1),
      .Stages(4)
  ) u_enable_sync (
      .clk  (clk_tx),
      .rst_n(rst_tx_sync_n),
      .d    (mm_cfg.preempt_enable),
      .q    (preempt_enable_tx)
  );

  tsn_sync #(
      .Width (CfgFieldsW),
      .Stages(2)
  ) u_cfg_sync (
      .clk  (clk_tx),
      .rst_n(rst_tx_sync_n),
      .d    (CfgFieldsW'(mm_cfg)),
      .q    (cfg_fields_tx)
  );

  always_comb begin
    mm_cfg_tx = tsn_pkg::mm_cfg_t'({1'b0, cfg_fields_tx});
    mm_cfg_tx.preempt_enable = preempt_enable_tx;
  end

  // receive path
  logic                         word_valid;
  logic [tsn_pkg::WordBits-1:0] word_data;
  logic [                  2:0] word_last;
  logic                         word_sof;
  logic                         word_eof;
  logic                         word_err;
  logic [                  7:0] word_code;
  logic                         sfd_valid;
  logic [                  2:0] sfd_lane;
  logic [                  7:0] sfd_code;

  tsn_gmii_rx u_decoder (
      .clk       (clk_rx),
      .rst_n     (rst_rx_sync_n),
      .gmii_rxd  (gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .word_valid(word_valid),
      .word_data (word_data),
      .word_last (word_last),
      .word_sof  (word_sof),
      .word_eof  (word_eof),
      .word_err  (word_err),
      .word_code (word_code),
      .sfd_valid (sfd_valid),
      .sfd_lane  (sfd_lane),
      .sfd_code  (sfd_code)
  );

  logic                [1:0]                        stream_valid;
  logic                [1:0][tsn_pkg::WordBits-1:0] stream_data;
  logic                [1:0][                  2:0] stream_last;
  logic                [1:0]                        stream_sof;
  logic                [1:0]                        stream_eof;
  tsn_pkg::rx_status_e [1:0]                        stream_status;
  logic                                             ts_valid;
  logic                                             ts_preempt;
  logic                [2:0]                        ts_lane;
  logic                                             cut;

  logic                                             verify_received_rx;
  logic                                             respond_received_rx;
  logic                                             assembly_error_rx;
  logic                                             smd_error_rx;
  logic                                             reassembled_rx;
  logic                                             fragment_received_rx;
  logic                                             assembly_start_rx;
  logic                                             assembly_end_rx;

  tsn_mm_rx u_mm_rx (
      .clk              (clk_rx),
      .rst_n            (rst_rx_sync_n),
      .link_up          (link_up_rx),
      .word_valid       (word_valid),
      .word_data        (word_data),
      .word_last        (word_last),
      .word_sof         (word_sof),
      .word_eof         (word_eof),
      .word_err         (word_err),
      .word_code        (word_code),
      .sfd_valid        (sfd_valid),
      .sfd_lane         (sfd_lane),
      .sfd_code         (sfd_code),
      .exp_valid        (stream_valid[0]),
      .exp_data         (stream_data[0]),
      .exp_last         (stream_last[0]),
      .exp_sof          (stream_sof[0]),
      .exp_eof          (stream_eof[0]),
      .exp_status       (stream_status[0]),
      .pre_valid        (stream_valid[1]),
      .pre_data         (stream_data[1]),
      .pre_last         (stream_last[1]),
      .pre_sof          (stream_sof[1]),
      .pre_eof          (stream_eof[1]),
      .pre_status       (stream_status[1]),
      .ts_valid         (ts_valid),
      .ts_preempt       (ts_preempt),
      .ts_lane          (ts_lane),
      .cut              (cut),
      .verify_received  (verify_received_rx),
      .respond_received (respond_received_rx),
      .assembly_error   (assembly_error_rx),
      .smd_error        (smd_error_rx),
      .reassembled      (reassembled_rx),
      .fragment_received(fragment_received_rx),
      .assembly_start   (assembly_start_rx),
      .assembly_end     (assembly_end_rx)
  );

  tsn_rx_mac u_rx_mac (
      .clk_rx         (clk_rx),
      .rst_rx_n       (rst_rx_sync_n),
      .in_valid       (stream_valid),
      .in_data        (stream_data),
      .in_last        (stream_last),
      .in_sof         (stream_sof),
      .in_eof         (stream_eof),
      .in_status      (stream_status),
      .ts_valid       (ts_valid),
      .ts_preempt     (ts_preempt),
      .ts_lane        (ts_lane),
      .cut            (cut),
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .rx_cell_valid  (rx_cell_valid),
      .rx_cell_ready  (rx_cell_ready),
      .rx_cell        (rx_cell),
      .rx_ts_valid    (rx_ts_valid),
      .rx_ts_ready    (rx_ts_ready),
      .rx_ts_event    (rx_ts_event),
      .rx_cut         (rx_cut),
      .rx_in_reset    (rx_in_reset),
      .rx_cross_error (rx_cross_error),
      .rx_reset_cells (rx_reset_cells),
      .rx_reset_frames(rx_reset_frames)
  );

  // transmit path
  // The transmit MAC reports its own reset, and the status below adds the time until the core
  // side of its crossings is released, so the core sends no permit into a blocked crossing.
  logic tx_mac_in_reset;
  logic tx_crossing_reset;

  tsn_rst_status #(
      .Margin(8)
  ) u_tx_status (
      .clk_far  (clk_tx),
      .rst_far_n(rst_tx_sync_n),
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .in_reset (tx_crossing_reset)
  );

  assign tx_in_reset = tx_mac_in_reset || tx_crossing_reset;

  logic [                  1:0]                        frame_valid;
  logic [                  1:0]                        frame_ready;
  logic [                  1:0][tsn_pkg::WordBits-1:0] frame_data;
  logic [                  1:0][                  2:0] frame_last;
  logic [                  1:0]                        frame_sof;
  logic [                  1:0]                        frame_eof;
  logic [                  1:0]                        frame_err;
  logic                                                line_valid;
  logic                                                line_ready;
  logic [tsn_pkg::WordBits-1:0]                        line_data;
  logic [                  2:0]                        line_last;
  logic                                                line_sof;
  logic                                                line_eof;
  logic                                                line_err;
  logic                                                line_start;
  logic                                                line_fifo;
  logic                                                hold_tx;
  logic                                                pre_open_tx;
  logic                                                express_permit_tx;
  logic                                                abandon;
  logic [                  1:0]                        unsent_tx;
  logic [                  2:0]                        verify_state_tx;
  logic                                                active_tx;
  logic                                                fragment_sent_tx;
  logic                                                hold_rise_tx;
  logic                                                abandoned_tx;
  logic                                                tmr_mismatch_tx;
  logic                                                tx_sfd_line;
  logic                                                tx_sfd_fifo;
  logic [                  2:0]                        tx_sfd_lane;

  tsn_tx_mac #(
      .Depth(8)
  ) u_tx_mac (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_beat        (tx_beat),
      .tx_space       (tx_space),
      .tx_permit      (tx_permit),
      .tx_permit_class(tx_permit_class),
      .tx_withdraw    (tx_withdraw),
      .tx_resume      (tx_resume),
      .tx_started     (tx_started),
      .tx_report_valid(tx_report_valid),
      .tx_report      (tx_report),
      .tx_lost        (tx_lost),
      .tx_sfd_valid   (tx_sfd_valid),
      .tx_sfd_event   (tx_sfd_event),
      .tx_underrun    (tx_underrun),
      .tx_in_reset    (tx_mac_in_reset),
      .gate_open      (gate_open),
      .hold           (hold),
      .pre_open       (pre_open),
      .clk_tx         (clk_tx),
      .rst_tx_n       (rst_tx_sync_n),
      .link_up        (link_up_tx),
      .hold_tx        (hold_tx),
      .pre_open_tx    (pre_open_tx),
      .express_permit (express_permit_tx),
      .tx_abandon     (abandon),
      .tx_unsent      (unsent_tx),
      .out_valid      (frame_valid),
      .out_ready      (frame_ready),
      .out_data       (frame_data),
      .out_last       (frame_last),
      .out_sof        (frame_sof),
      .out_eof        (frame_eof),
      .out_err        (frame_err),
      .sfd_valid      (tx_sfd_line),
      .sfd_fifo       (tx_sfd_fifo),
      .sfd_lane       (tx_sfd_lane)
  );

  // verify handshake from the receive side
  logic verify_received_tx;
  logic respond_received_tx;

  tsn_pulse_sync u_verify_sync (
      .clk_src  (clk_rx),
      .rst_src_n(rst_rx_sync_n),
      .pulse_src(verify_received_rx),
      .clk_dst  (clk_tx),
      .rst_dst_n(rst_tx_sync_n),
      .pulse_dst(verify_received_tx)
  );

  tsn_pulse_sync u_respond_sync (
      .clk_src  (clk_rx),
      .rst_src_n(rst_rx_sync_n),
      .pulse_src(respond_received_rx),
      .clk_dst  (clk_tx),
      .rst_dst_n(rst_tx_sync_n),
      .pulse_dst(respond_received_tx)
  );

  tsn_mm_tx #(
      .CyclesPerMs(125000)
  ) u_mm_tx (
      .clk             (clk_tx),
      .rst_n           (rst_tx_sync_n),
      .preempt_enable  (mm_cfg_tx.preempt_enable),
      .verify_disable  (mm_cfg_tx.verify_disable),
      .verify_time     (mm_cfg_tx.verify_time),
      .add_frag_size   (mm_cfg_tx.add_frag_size),
      .link_up         (link_up_tx),
      .hold            (hold_tx),
      .pre_open        (pre_open_tx),
      .express_permit  (express_permit_tx),
      .verify_received (verify_received_tx),
      .respond_received(respond_received_tx),
      .in_valid        (frame_valid),
      .in_ready        (frame_ready),
      .in_data         (frame_data),
      .in_last         (frame_last),
      .in_sof          (frame_sof),
      .in_eof          (frame_eof),
      .in_err          (frame_err),
      .abandon         (abandon),
      .unsent          (unsent_tx),
      .out_valid       (line_valid),
      .out_ready       (line_ready),
      .out_data        (line_data),
      .out_last        (line_last),
      .out_sof         (line_sof),
      .out_eof         (line_eof),
      .out_err         (line_err),
      .out_start       (line_start),
      .out_fifo        (line_fifo),
      .verify_state    (verify_state_tx),
      .active          (active_tx),
      .frag_sent       (fragment_sent_tx),
      .hold_rise       (hold_rise_tx),
      .abandoned       (abandoned_tx),
      .tmr_mismatch    (tmr_mismatch_tx)
  );

  tsn_gmii_tx u_encoder (
      .clk       (clk_tx),
      .rst_n     (rst_tx_sync_n),
      .in_valid  (line_valid),
      .in_ready  (line_ready),
      .in_data   (line_data),
      .in_last   (line_last),
      .in_sof    (line_sof),
      .in_eof    (line_eof),
      .in_err    (line_err),
      .in_start  (line_start),
      .in_fifo   (line_fifo),
      .gmii_txd  (gmii_txd),
      .gmii_tx_en(gmii_tx_en),
      .gmii_tx_er(gmii_tx_er),
      .sfd_valid (tx_sfd_line),
      .sfd_fifo  (tx_sfd_fifo),
      .sfd_lane  (tx_sfd_lane)
  );

  // MAC merge status to the core
  // A state is taken only once two synchronized samples agree, so that the bits of one change
  // are never read half old and half new.
  logic [3:0] status_core;
  logic [2:0] state_last_q;

  tsn_sync #(
      .Width (4),
      .Stages(2)
  ) u_status_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    ({active_tx, verify_state_tx}),
      .q    (status_core)
  );

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      state_last_q <= '0;
      mm_state <= tsn_pkg::MmVerifyDisabled;
    end else begin
      state_last_q <= status_core[2:0];
      if (status_core[2:0] == state_last_q) begin
        mm_state <= tsn_pkg::verify_state_e'(state_last_q);
      end
    end
  end

  assign mm_active = status_core[3];

  // counter events to the core
  logic [3:0] rx_events;
  logic [3:0] tx_events;
  logic [3:0] rx_events_core;
  logic [3:0] tx_events_core;

  assign rx_events = {assembly_error_rx, smd_error_rx, reassembled_rx, fragment_received_rx};
  assign tx_events = {fragment_sent_tx, hold_rise_tx, abandoned_tx, tmr_mismatch_tx};

  for (genvar e = 0; e < 4; e++) begin : g_event_sync
    tsn_pulse_sync u_rx_event (
        .clk_src  (clk_rx),
        .rst_src_n(rst_rx_sync_n),
        .pulse_src(rx_events[e]),
        .clk_dst  (clk_core),
        .rst_dst_n(rst_core_n),
        .pulse_dst(rx_events_core[e])
    );

    tsn_pulse_sync u_tx_event (
        .clk_src  (clk_tx),
        .rst_src_n(rst_tx_sync_n),
        .pulse_src(tx_events[e]),
        .clk_dst  (clk_core),
        .rst_dst_n(rst_core_n),
        .pulse_dst(tx_events_core[e])
    );
  end

  // a receive reset clears the frame in assembly without a pulse, so its assembly error is
  // counted on the core side
  logic assembly_error_core;

  tsn_mm_rx_reset u_mm_rx_reset (
      .clk_rx           (clk_rx),
      .assembly_start   (assembly_start_rx),
      .assembly_end     (assembly_end_rx),
      .clk_core         (clk_core),
      .rst_core_n       (rst_core_n),
      .rx_in_reset      (rx_in_reset),
      .assembly_error_in(rx_events_core[3]),
      .assembly_error   (assembly_error_core)
  );

  assign mm_events = tsn_pkg::mm_events_t'({
    assembly_error_core, rx_events_core[2:0], tx_events_core
  });

endmodule
