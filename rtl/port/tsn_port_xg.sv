module tsn_port_xg (
    input  logic                            clk_core,
    input  logic                            rst_core_n,
    // receive
    output logic                            rx_cell_valid,
    input  logic                            rx_cell_ready,
    output tsn_pkg::rx_cell_t               rx_cell,
    output logic                            rx_ts_valid,
    input  logic                            rx_ts_ready,
    output tsn_pkg::ts_event_t              rx_ts_event,
    output logic                            rx_cut,
    output logic                            rx_in_reset,
    output logic                            rx_cross_error,
    output logic                [15:0]      rx_reset_cells,
    output logic                [15:0]      rx_reset_frames,
    // transmit
    input  logic                [ 1:0]      tx_valid,
    output logic                [ 1:0]      tx_ready,
    input  tsn_pkg::tx_beat_t               tx_beat,
    output logic                [ 1:0][4:0] tx_space,
    input  logic                [ 1:0]      tx_permit,
    input  logic                [ 1:0]      tx_withdraw = '0,
    input  logic                [ 1:0]      tx_resume = '0,
    output logic                [ 1:0]      tx_started,
    output logic                [ 1:0]      tx_report_valid,
    output tsn_pkg::tx_report_e [ 1:0]      tx_report,
    output logic                [ 1:0]      tx_lost,
    output logic                            tx_sfd_valid,
    output tsn_pkg::ts_event_t              tx_sfd_event,
    output logic                            tx_underrun,
    output logic                            tx_in_reset,
    input  logic                [ 7:0]      gate_open,
    input  logic                            hold,
    input  logic                            preempt_enable,
    // phy
    input  logic                            clk_rx,
    input  logic                            rst_rx_n,
    input  logic                [63:0]      xgmii_rxd,
    input  logic                [ 7:0]      xgmii_rxc,
    input  logic                            clk_tx,
    input  logic                            rst_tx_n,
    output logic                [63:0]      xgmii_txd,
    output logic                [ 7:0]      xgmii_txc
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

  tsn_xgmii_rx u_decoder (
      .clk       (clk_rx),
      .rst_n     (rst_rx_sync_n),
      .xgmii_rxd (xgmii_rxd),
      .xgmii_rxc (xgmii_rxc),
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

  tsn_mm_rx u_mm_rx (
      .clk       (clk_rx),
      .rst_n     (rst_rx_sync_n),
      .word_valid(word_valid),
      .word_data (word_data),
      .word_last (word_last),
      .word_sof  (word_sof),
      .word_eof  (word_eof),
      .word_err  (word_err),
      .word_code (word_code),
      .sfd_valid (sfd_valid),
      .sfd_lane  (sfd_lane),
      .sfd_code  (sfd_code),
      .exp_valid (stream_valid[0]),
      .exp_data  (stream_data[0]),
      .exp_last  (stream_last[0]),
      .exp_sof   (stream_sof[0]),
      .exp_eof   (stream_eof[0]),
      .exp_status(stream_status[0]),
      .pre_valid (stream_valid[1]),
      .pre_data  (stream_data[1]),
      .pre_last  (stream_last[1]),
      .pre_sof   (stream_sof[1]),
      .pre_eof   (stream_eof[1]),
      .pre_status(stream_status[1]),
      .ts_valid  (ts_valid),
      .ts_preempt(ts_preempt),
      .ts_lane   (ts_lane),
      .cut       (cut)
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
  logic                                                line_preempt;
  logic                                                tx_sfd_line;
  logic                                                tx_sfd_preempt;
  logic [                  2:0]                        tx_sfd_lane;

  tsn_tx_mac #(
      .Depth(16)
  ) u_tx_mac (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_beat        (tx_beat),
      .tx_space       (tx_space),
      .tx_permit      (tx_permit),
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
      .preempt_enable (preempt_enable),
      .clk_tx         (clk_tx),
      .rst_tx_n       (rst_tx_sync_n),
      // raised by the MAC merge once it abandons a held remainder
      .tx_abandon     (1'b0),
      .out_valid      (frame_valid),
      .out_ready      (frame_ready),
      .out_data       (frame_data),
      .out_last       (frame_last),
      .out_sof        (frame_sof),
      .out_eof        (frame_eof),
      .out_err        (frame_err),
      .sfd_valid      (tx_sfd_line),
      .sfd_preempt    (tx_sfd_preempt),
      .sfd_lane       (tx_sfd_lane)
  );

  tsn_mm_tx u_mm_tx (
      .clk        (clk_tx),
      .rst_n      (rst_tx_sync_n),
      .in_valid   (frame_valid),
      .in_ready   (frame_ready),
      .in_data    (frame_data),
      .in_last    (frame_last),
      .in_sof     (frame_sof),
      .in_eof     (frame_eof),
      .in_err     (frame_err),
      .out_valid  (line_valid),
      .out_ready  (line_ready),
      .out_data   (line_data),
      .out_last   (line_last),
      .out_sof    (line_sof),
      .out_eof    (line_eof),
      .out_err    (line_err),
      .out_preempt(line_preempt)
  );

  tsn_xgmii_tx u_encoder (
      .clk        (clk_tx),
      .rst_n      (rst_tx_sync_n),
      .in_valid   (line_valid),
      .in_ready   (line_ready),
      .in_data    (line_data),
      .in_last    (line_last),
      .in_sof     (line_sof),
      .in_eof     (line_eof),
      .in_err     (line_err),
      .in_preempt (line_preempt),
      .xgmii_txd  (xgmii_txd),
      .xgmii_txc  (xgmii_txc),
      .sfd_valid  (tx_sfd_line),
      .sfd_preempt(tx_sfd_preempt),
      .sfd_lane   (tx_sfd_lane)
  );

endmodule
