module tsn_rx_mac (
    // port receive domain, reset already synchronized
    input  logic                                              clk_rx,
    input  logic                                              rst_rx_n,
    input  logic                [ 1:0]                        in_valid,
    input  logic                [ 1:0][tsn_pkg::WordBits-1:0] in_data,
    input  logic                [ 1:0][                  2:0] in_last,
    input  logic                [ 1:0]                        in_sof,
    input  logic                [ 1:0]                        in_eof,
    input  tsn_pkg::rx_status_e [ 1:0]                        in_status,
    input  logic                                              ts_valid,
    input  logic                                              ts_preempt,
    input  logic                [ 2:0]                        ts_lane,
    input  logic                                              cut,
    // core domain
    input  logic                                              clk_core,
    input  logic                                              rst_core_n,
    output logic                                              rx_cell_valid,
    input  logic                                              rx_cell_ready,
    output tsn_pkg::rx_cell_t                                 rx_cell,
    output logic                                              rx_ts_valid,
    input  logic                                              rx_ts_ready,
    output tsn_pkg::ts_event_t                                rx_ts_event,
    output logic                                              rx_cut,
    output logic                                              rx_in_reset,
    output logic                                              rx_cross_error,
    output logic                [15:0]                        rx_reset_cells,
    output logic                [15:0]                        rx_reset_frames
);

  localparam int unsigned NumStreams = 2;
  localparam int unsigned CellWords = tsn_pkg::CellBits / tsn_pkg::WordBits;
  localparam int unsigned WordIdxW = $clog2(CellWords);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned SpaceW = $clog2(FifoDepth) + 1;
  localparam int unsigned TsDepth = 4;

  localparam int unsigned OpenStages = 3;

  // A core reset reaches this side only through the cell crossing, as its blocked state and as
  // the hold of the core reset, both of which rise and fall at receive clock edges.
  logic crossing_reset;
  logic core_hold;

  // frame tags, one counter per stream
  logic [NumStreams-1:0][tsn_pkg::TagW-1:0] tag_count_q;
  logic [NumStreams-1:0][tsn_pkg::TagW-1:0] last_tag_q;
  logic [NumStreams-1:0][tsn_pkg::TagW-1:0] sof_tag;

  always_ff @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      tag_count_q <= '0;
      last_tag_q  <= '0;
    end else if (ts_valid) begin
      tag_count_q[ts_preempt] <= tag_count_q[ts_preempt] + 1'b1;
      last_tag_q[ts_preempt]  <= tag_count_q[ts_preempt];
    end
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      sof_tag[s] = ts_valid && ts_preempt == 1'(s) ? tag_count_q[s] : last_tag_q[s];
    end
  end

  // cell assembly per stream; a complete cell is offered to the write stage for one cycle
  logic [NumStreams-1:0][WordIdxW-1:0] word_idx_q;
  logic [NumStreams-1:0] cell_sof_q;
  logic [NumStreams-1:0][tsn_pkg::TagW-1:0] frame_tag_q;
  logic [NumStreams-1:0][CellWords-1:0][tsn_pkg::WordBits-1:0] assembly_q;

  // frames cut by a core reset, judged by their SFD event
  logic [NumStreams-1:0] start_pend_q;
  logic [NumStreams-1:0] start_cut_q;
  logic [NumStreams-1:0] frame_cut_q;
  logic [NumStreams-1:0] pend_cut_q;

  logic [NumStreams-1:0] pend_q;
  logic [NumStreams-1:0] pend_sof_q;
  logic [NumStreams-1:0] pend_eof_q;
  logic [NumStreams-1:0][6:0] pend_last_q;
  logic [NumStreams-1:0][tsn_pkg::TagW-1:0] pend_tag_q;
  tsn_pkg::rx_status_e [NumStreams-1:0] pend_status_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic [WordIdxW-1:0] idx;
    logic complete;
    logic sfd_here;
    logic frame_start;
    logic start_cut;

    assign idx = in_sof[s] ? '0 : word_idx_q[s];
    assign complete = in_eof[s] || idx == WordIdxW'(CellWords - 1);

    // A frame whose SFD event comes during the hold, or that is still open when the hold starts,
    // is cut whole. Its first cell can be complete only after the crossing is open again, so the
    // blocked crossing alone would let it through.
    assign sfd_here = ts_valid && ts_preempt == 1'(s);
    assign frame_start = in_valid[s] && in_sof[s];
    assign start_cut = core_hold || (start_pend_q[s] && start_cut_q[s] && !sfd_here);

    always_ff @(posedge clk_rx or negedge rst_rx_n) begin
      if (!rst_rx_n) begin
        start_pend_q[s] <= 1'b0;
        start_cut_q[s]  <= 1'b0;
        frame_cut_q[s]  <= 1'b0;
      end else begin
        if (frame_start) begin
          start_pend_q[s] <= 1'b0;
        end else if (sfd_here) begin
          start_pend_q[s] <= 1'b1;
        end

        if (sfd_here) begin
          start_cut_q[s] <= core_hold;
        end else if (core_hold) begin
          start_cut_q[s] <= 1'b1;
        end

        if (frame_start) begin
          frame_cut_q[s] <= start_cut;
        end else if (core_hold) begin
          frame_cut_q[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_rx or negedge rst_rx_n) begin
      if (!rst_rx_n) begin
        word_idx_q[s] <= '0;
        cell_sof_q[s] <= 1'b0;
        frame_tag_q[s] <= '0;
        pend_q[s] <= 1'b0;
        pend_sof_q[s] <= 1'b0;
        pend_eof_q[s] <= 1'b0;
        pend_last_q[s] <= '0;
        pend_tag_q[s] <= '0;
        pend_cut_q[s] <= 1'b0;
        pend_status_q[s] <= tsn_pkg::RxOk;
      end else begin
        pend_q[s] <= in_valid[s] && complete;
        if (in_valid[s]) begin
          word_idx_q[s] <= complete ? '0 : idx + 1'b1;
          cell_sof_q[s] <= (in_sof[s] || cell_sof_q[s]) && !complete;
          if (in_sof[s]) begin
            frame_tag_q[s] <= sof_tag[s];
          end
          pend_sof_q[s] <= in_sof[s] || cell_sof_q[s];
          pend_eof_q[s] <= in_eof[s];
          pend_last_q[s] <= {idx, in_eof[s] ? in_last[s] : 3'd7};
          pend_tag_q[s] <= in_sof[s] ? sof_tag[s] : frame_tag_q[s];
          pend_cut_q[s] <= in_sof[s] ? start_cut : frame_cut_q[s] || core_hold;
          pend_status_q[s] <= in_status[s];
        end
      end
    end

    always_ff @(posedge clk_rx) begin
      if (in_valid[s]) begin
        assembly_q[s][idx] <= in_data[s];
      end
    end
  end

  // write stage
  // A stream with cells of an unfinished frame in the FIFO owns one reserved entry, so its end
  // cell (or an abort cell) always fits. A cell that would eat into another stream's reserve is
  // not written and the rest of its frame is dropped.
  logic wr_valid;
  logic wr_ready;
  logic [SpaceW-1:0] wr_space;
  logic wr_blocked;
  logic wr_far_rst;
  tsn_pkg::rx_cell_t wr_cell;

  assign crossing_reset = wr_blocked;
  assign core_hold = wr_far_rst;

  logic [NumStreams-1:0] open_q;
  logic [NumStreams-1:0] drop_q;

  logic sel;
  logic pend_any;
  logic keep;
  logic [SpaceW-1:0] need;
  logic fits;
  logic write_cell;
  logic write_abort;

  assign sel = !pend_q[0];
  assign pend_any = |pend_q;
  assign keep = !pend_cut_q[sel] && (!drop_q[sel] || pend_sof_q[sel]);
  assign need = SpaceW'(1) + SpaceW'(!pend_eof_q[sel]) + SpaceW'(open_q[!sel]);
  assign fits = wr_ready && wr_space >= need;
  assign write_cell = !crossing_reset && pend_any && keep && fits;
  assign write_abort = !crossing_reset && pend_any && keep && !fits && open_q[sel] && wr_ready;
  assign wr_valid = write_cell || write_abort;

  always_ff @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      open_q <= '0;
      drop_q <= '1;
    end else if (crossing_reset) begin
      open_q <= '0;
      drop_q <= '1;
    end else if (pend_any && keep) begin
      if (fits) begin
        open_q[sel] <= !pend_eof_q[sel];
        drop_q[sel] <= 1'b0;
      end else begin
        open_q[sel] <= 1'b0;
        drop_q[sel] <= 1'b1;
      end
    end
  end

  always_comb begin
    wr_cell.data = assembly_q[sel];
    wr_cell.last_byte = pend_last_q[sel];
    wr_cell.sof = pend_sof_q[sel];
    wr_cell.eof = pend_eof_q[sel];
    wr_cell.preempt = sel;
    wr_cell.tag = pend_tag_q[sel];
    wr_cell.status = pend_status_q[sel];
    if (write_abort) begin
      wr_cell.last_byte = '1;
      wr_cell.sof = 1'b0;
      wr_cell.eof = 1'b1;
      wr_cell.status = tsn_pkg::RxPhyErr;
    end
  end

  logic cell_flush;
  logic [SpaceW-1:0] cell_flushed;
  logic [SpaceW-1:0] cell_count;

  tsn_cdc_fifo_status #(
      .T(tsn_pkg::rx_cell_t),
      .Depth(FifoDepth)
  ) u_cell_fifo (
      .wr_clk    (clk_rx),
      .wr_rst_n  (rst_rx_n),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_cell),
      .wr_space  (wr_space),
      .wr_blocked(wr_blocked),
      .wr_far_rst(wr_far_rst),
      .rd_clk    (clk_core),
      .rd_rst_n  (rst_core_n),
      .rd_valid  (rx_cell_valid),
      .rd_ready  (rx_cell_ready),
      .rd_data   (rx_cell),
      .rd_count  (cell_count),
      .rd_blocked(rx_in_reset),
      .rd_flush  (cell_flush),
      .rd_flushed(cell_flushed)
  );

  // timestamp events
  tsn_pkg::ts_event_t ts_event;
  logic ts_ready;
  logic [$clog2(TsDepth):0] ts_count;

  assign ts_event.preempt = ts_preempt;
  assign ts_event.lane = ts_lane;
  assign ts_event.tag = tag_count_q[ts_preempt];

  tsn_cdc_fifo #(
      .T(tsn_pkg::ts_event_t),
      .Depth(TsDepth)
  ) u_ts_fifo (
      .wr_clk  (clk_rx),
      .wr_rst_n(rst_rx_n),
      .wr_valid(ts_valid && ts_ready),
      .wr_ready(ts_ready),
      .wr_data (ts_event),
      // verilator lint_off PINCONNECTEMPTY
      // fill level not needed on this side
      .wr_space(),
      // verilator lint_on PINCONNECTEMPTY
      .rd_clk  (clk_core),
      .rd_rst_n(rst_core_n),
      .rd_valid(rx_ts_valid),
      .rd_ready(rx_ts_ready),
      .rd_data (rx_ts_event),
      .rd_count(ts_count)
  );

  // crossing errors
  // A fill level above the depth is never seen outside a reset block, so it can only come from an
  // upset in a pointer or its synchronizer.
  logic cross_error_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      cross_error_q <= 1'b0;
    end else begin
      cross_error_q <= cell_count > SpaceW'(FifoDepth) || 32'(ts_count) > TsDepth;
    end
  end

  assign rx_cross_error = cross_error_q;

  // cut events and reset status
  tsn_pulse_sync u_cut_sync (
      .clk_src  (clk_rx),
      .rst_src_n(rst_rx_n),
      .pulse_src(cut),
      .clk_dst  (clk_core),
      .rst_dst_n(rst_core_n),
      .pulse_dst(rx_cut)
  );

  // frames open at the MAC
  // A frame is open from its first word until its end cell has passed the write stage. The tallies
  // of frame starts and ends have no reset, so that a frame started just before a receive reset
  // still reaches the core. A core reset clears them, and the core works with differences only.
  logic [NumStreams-1:0] track_q;
  logic [NumStreams-1:0][1:0] started_q;
  logic [NumStreams-1:0][1:0] ended_q;
  logic [NumStreams-1:0] start_event;
  logic [NumStreams-1:0] end_event;

  function automatic logic [1:0] gray_step(input logic [1:0] gray);
    logic [1:0] bin;
    bin = {gray[1], gray[1] ^ gray[0]} + 2'd1;
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [1:0] gray_value(input logic [1:0] gray);
    return {gray[1], gray[1] ^ gray[0]};
  endfunction

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      start_event[s] = in_valid[s] && in_sof[s] && !core_hold;
      end_event[s]   = pend_q[s] && pend_eof_q[s] && track_q[s];
    end
  end

  always_ff @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      track_q <= '0;
    end else if (core_hold) begin
      track_q <= '0;
    end else begin
      track_q <= (track_q & ~end_event) | start_event;
    end
  end

  always_ff @(posedge clk_rx) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (core_hold) begin
        started_q[s] <= '0;
        ended_q[s]   <= '0;
      end else begin
        if (start_event[s]) begin
          started_q[s] <= gray_step(started_q[s]);
        end
        if (end_event[s]) begin
          ended_q[s] <= gray_step(ended_q[s]);
        end
      end
    end
  end

  logic [NumStreams-1:0][1:0] started_core;
  logic [NumStreams-1:0][1:0] ended_core;

  tsn_sync #(
      .Width (4 * NumStreams),
      .Stages(OpenStages)
  ) u_tally_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    ({started_q, ended_q}),
      .q    ({started_core, ended_core})
  );

  // receive reset discards
  // The crossing reports its flush once the tallies have settled, so the open frames are taken
  // in the same cycle. Before the first handshake after a core reset the tallies are not known.
  logic synced_q;
  logic [NumStreams-1:0][1:0] base_q;
  logic [NumStreams-1:0][1:0] open_now;
  logic [15:0] reset_cells_q;
  logic [15:0] reset_frames_q;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      open_now[s] = gray_value(started_core[s]) - gray_value(ended_core[s]) - base_q[s];
    end
  end

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      synced_q       <= 1'b0;
      base_q         <= '0;
      reset_cells_q  <= '0;
      reset_frames_q <= '0;
    end else begin
      if (!rx_in_reset) begin
        synced_q <= 1'b1;
      end
      if (cell_flush && synced_q) begin
        reset_cells_q  <= reset_cells_q + 16'(cell_flushed);
        reset_frames_q <= reset_frames_q + 16'(open_now[0]) + 16'(open_now[1]);
        for (int s = 0; s < NumStreams; s++) begin
          base_q[s] <= base_q[s] + open_now[s];
        end
      end
    end
  end

  assign rx_reset_cells  = reset_cells_q;
  assign rx_reset_frames = reset_frames_q;

  // frame state of each input stream, for the assertions only
  logic [NumStreams-1:0] in_open_q;

  always_ff @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      in_open_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (in_valid[s]) begin
          in_open_q[s] <= !in_eof[s];
        end
      end
    end
  end

  // assertions
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n) !(in_valid[0] && in_valid[1]));
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_check
    assert property (@(posedge clk_rx) disable iff (!rst_rx_n) in_valid[s] |-> in_sof[s] != in_open_q[s]);
  end
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n) !(pend_q[0] && pend_q[1]));
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n || crossing_reset)
                   wr_ready |-> wr_space >= SpaceW'(open_q[0]) + SpaceW'(open_q[1]));
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n || crossing_reset)
                   pend_any && keep && open_q[sel] && pend_eof_q[sel] |-> fits);
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
                   rx_cell_valid |-> rx_cell.eof || rx_cell.last_byte == 7'h7F);
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n) crossing_reset |-> !wr_valid);
  assert property (@(posedge clk_core) disable iff (!rst_core_n) rx_in_reset |-> !rx_cell_valid);
  assert property (@(posedge clk_core) disable iff (!rst_core_n) cell_flush |=> !cell_flush);
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
                   cell_flush && synced_q |-> open_now[0] <= 2'd1 && open_now[1] <= 2'd1);

endmodule
