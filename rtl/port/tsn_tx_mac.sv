module tsn_tx_mac #(
    parameter int unsigned Depth = 16
) (
    // core domain
    input  logic                                                                 clk_core,
    input  logic                                                                 rst_core_n,
    input  logic                [                    1:0]                        tx_valid,
    output logic                [                    1:0]                        tx_ready,
    input  tsn_pkg::tx_beat_t                                                    tx_beat,
    output logic                [                    1:0][                  4:0] tx_space,
    input  logic                [                    1:0]                        tx_permit,
    // class of the latest permit of each FIFO, held by the core until the next one
    input  logic                [                    1:0][  tsn_pkg::ClassW-1:0] tx_permit_class,
    input  logic                [                    1:0]                        tx_withdraw,
    input  logic                [                    1:0]                        tx_resume,
    output logic                [                    1:0]                        tx_started,
    output logic                [                    1:0]                        tx_report_valid,
    output tsn_pkg::tx_report_e [                    1:0]                        tx_report,
    output logic                [                    1:0]                        tx_lost,
    output logic                                                                 tx_sfd_valid,
    output tsn_pkg::ts_event_t                                                   tx_sfd_event,
    output logic                                                                 tx_underrun,
    output logic                                                                 tx_in_reset,
    input  logic                [tsn_pkg::NumClasses-1:0]                        gate_open,
    input  logic                                                                 hold,
    input  logic                                                                 pre_open,
    // port transmit domain, reset already synchronized
    input  logic                                                                 clk_tx,
    input  logic                                                                 rst_tx_n,
    input  logic                                                                 link_up,
    input  logic                                                                 merge_active,
    output logic                                                                 hold_tx,
    output logic                                                                 pre_open_tx,
    output logic                                                                 express_permit,
    // the MAC merge abandons the held remainder of the preemptable frame
    input  logic                                                                 tx_abandon,
    // the MAC merge dropped or abandoned a started frame before its preamble left, per FIFO
    input  logic                [                    1:0]                        tx_unsent = '0,
    output logic                [                    1:0]                        out_valid,
    input  logic                [                    1:0]                        out_ready,
    output logic                [                    1:0][tsn_pkg::WordBits-1:0] out_data,
    output logic                [                    1:0][                  2:0] out_last,
    output logic                [                    1:0]                        out_sof,
    output logic                [                    1:0]                        out_eof,
    output logic                [                    1:0]                        out_err,
    input  logic                                                                 sfd_valid,
    input  logic                                                                 sfd_preempt,
    input  logic                [                    2:0]                        sfd_lane
);

  localparam int unsigned NumFifos = 2;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned StartBeats = tsn_pkg::tx_start_beats(Depth);
  localparam int unsigned BeatWords = tsn_pkg::BeatBits / tsn_pkg::WordBits;
  localparam int unsigned WordIdxW = $clog2(BeatWords);
  localparam int unsigned LenW = 6;
  localparam int unsigned TokenW = 4;
  localparam int unsigned OwedW = 3;
  localparam int unsigned TsDepth = 4;
  localparam int unsigned SyncW = tsn_pkg::NumClasses + 2;
  localparam int unsigned OwedFlushW = 2;
  localparam int unsigned ReportDepth = 8;

  // core reset as seen here, a synchronous clear from the beat crossings' handshake
  logic [NumFifos-1:0] beat_blocked;
  logic [NumFifos-1:0] beat_wr_blocked;
  logic crossing_reset;

  assign crossing_reset = |beat_blocked;

  // gate states, hold and the gate of the preemptable frame in transmission
  logic [SyncW-1:0] control_tx;
  logic [tsn_pkg::NumClasses-1:0] gate_tx;

  tsn_sync #(
      .Width (SyncW),
      .Stages(2)
  ) u_control_sync (
      .clk  (clk_tx),
      .rst_n(rst_tx_n),
      .d    ({pre_open, hold, gate_open}),
      .q    (control_tx)
  );

  assign pre_open_tx = control_tx[SyncW-1];
  assign hold_tx = control_tx[SyncW-2];
  assign gate_tx = control_tx[tsn_pkg::NumClasses-1:0];

  logic [NumFifos-1:0] started_tx;
  logic [NumFifos-1:0] underrun_tx;
  logic [NumFifos-1:0] first_word_tx;
  logic [NumFifos-1:0][tsn_pkg::TagW-1:0] first_tag_tx;

  for (genvar f = 0; f < NumFifos; f++) begin : g_fifo
    // core side: beats, plus the length of every frame whose end is written
    logic data_ready;
    logic [AddrW:0] data_space;
    logic ends_ready;
    logic marker_in;
    logic data_in;
    logic marker_pending_q;
    logic marker_push;
    logic marker_merge;
    logic data_ready_all;
    logic flush_src;
    logic push;
    tsn_pkg::tx_beat_t push_beat;
    logic beat_blocked_core;
    logic report_ready;
    logic [LenW-1:0] beat_count_q;
    logic [LenW-1:0] frame_beats;
    logic [LenW-1:0] push_beats;

    // a flush marker is taken at once and written when the fifo has room, which the transmit
    // side makes by discarding; the space reads zero meanwhile so that no beat overtakes it
    assign marker_in = tx_valid[f] && tx_beat.sof && tx_beat.eof && tx_beat.err;
    assign data_in = tx_valid[f] && !marker_in;
    assign marker_push = marker_pending_q && data_ready && ends_ready && !tx_in_reset;
    assign marker_merge = marker_pending_q && !marker_push;
    // a marker that arrives during a transmit reset is dropped, so its flush request must not
    // cross either, or the transmit side would wait for a marker that never comes
    assign flush_src = marker_in && !marker_merge && !tx_in_reset;
    assign data_ready_all = data_ready && ends_ready && !marker_pending_q;

    assign tx_ready[f] = marker_in || data_ready_all;
    assign push = (data_in && data_ready_all) || marker_push;
    assign tx_space[f] = marker_pending_q ? '0 : 5'(data_space);
    assign frame_beats = tx_beat.sof ? LenW'(1) : beat_count_q + LenW'(1);
    assign push_beats = marker_push ? LenW'(1) : frame_beats;

    always_comb begin
      push_beat = tx_beat;
      if (marker_push) begin
        push_beat = '0;
        push_beat.sof = 1'b1;
        push_beat.eof = 1'b1;
        push_beat.err = 1'b1;
      end
    end

    always_ff @(posedge clk_core or negedge rst_core_n) begin
      if (!rst_core_n) begin
        beat_count_q <= '0;
      end else if (push && !marker_push) begin
        beat_count_q <= tx_beat.eof ? '0 : frame_beats;
      end
    end

    always_ff @(posedge clk_core or negedge rst_core_n) begin
      if (!rst_core_n) begin
        marker_pending_q <= 1'b0;
      end else if (tx_in_reset) begin
        marker_pending_q <= 1'b0;
      end else begin
        marker_pending_q <= marker_in || marker_merge;
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // ts_req is served by the egress sfd event of every frame, which returns the tag
    tsn_pkg::tx_beat_t head;
    // verilator lint_on UNUSEDSIGNAL
    logic head_valid;
    logic head_pop;
    logic [AddrW:0] head_count;
    logic [LenW-1:0] ends_beats;
    logic ends_valid;
    logic ends_pop;

    tsn_cdc_fifo_status #(
        .T(tsn_pkg::tx_beat_t),
        .Depth(Depth)
    ) u_beat_fifo (
        .wr_clk    (clk_core),
        .wr_rst_n  (rst_core_n),
        .wr_valid  (push),
        .wr_ready  (data_ready),
        .wr_data   (push_beat),
        .wr_space  (data_space),
        .wr_blocked(beat_blocked_core),
        // verilator lint_off PINCONNECTEMPTY
        // the block covers every use of a transmit reset on the core side
        .wr_far_rst(),
        // verilator lint_on PINCONNECTEMPTY
        .rd_clk    (clk_tx),
        .rd_rst_n  (rst_tx_n),
        .rd_valid  (head_valid),
        .rd_ready  (head_pop),
        .rd_data   (head),
        .rd_count  (head_count),
        .rd_blocked(beat_blocked[f]),
        // verilator lint_off PINCONNECTEMPTY
        // beats discarded by a core reset are not counted on the transmit side
        .rd_flush  (),
        .rd_flushed()
        // verilator lint_on PINCONNECTEMPTY
    );

    tsn_cdc_fifo #(
        .T(logic [LenW-1:0]),
        .Depth(Depth)
    ) u_ends_fifo (
        .wr_clk  (clk_core),
        .wr_rst_n(rst_core_n),
        .wr_valid(push && push_beat.eof),
        .wr_ready(ends_ready),
        .wr_data (push_beats),
        // verilator lint_off PINCONNECTEMPTY
        // fill level not needed on this side
        .wr_space(),
        // verilator lint_on PINCONNECTEMPTY
        .rd_clk  (clk_tx),
        .rd_rst_n(rst_tx_n),
        .rd_valid(ends_valid),
        .rd_ready(ends_pop),
        .rd_data (ends_beats),
        // verilator lint_off PINCONNECTEMPTY
        // fill level not needed on this side
        .rd_count()
        // verilator lint_on PINCONNECTEMPTY
    );

    // flush requests, counted against the markers popped; a marker can be seen before its
    // request, which leaves the count at all ones until the request arrives, and such a late
    // request must not cancel the permits of frames behind the marker
    logic flush_tx;
    logic [OwedFlushW-1:0] flush_owed_q;
    logic flushing;
    logic marker_pop;

    tsn_pulse_sync u_flush_sync (
        .clk_src  (clk_core),
        .rst_src_n(rst_core_n),
        .pulse_src(flush_src),
        .clk_dst  (clk_tx),
        .rst_dst_n(rst_tx_n),
        .pulse_dst(flush_tx)
    );

    assign flushing = flush_owed_q == OwedFlushW'(1) || flush_owed_q == OwedFlushW'(2);

    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        flush_owed_q <= '0;
      end else if (crossing_reset) begin
        flush_owed_q <= '0;
      end else begin
        flush_owed_q <= flush_owed_q + OwedFlushW'(flush_tx) - OwedFlushW'(marker_pop);
      end
    end

    // After an abandon every frame that reaches the head is withdrawn and every permit is dropped,
    // until the core has taken back all copies of the FIFO and resumes it.
    logic resume_tx;
    logic abandon_now;
    logic refuse;
    logic recover_q;

    tsn_pulse_sync u_resume_sync (
        .clk_src  (clk_core),
        .rst_src_n(rst_core_n),
        .pulse_src(tx_resume[f]),
        .clk_dst  (clk_tx),
        .rst_dst_n(rst_tx_n),
        .pulse_dst(resume_tx)
    );

    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        recover_q <= 1'b0;
      end else if (crossing_reset || (flush_tx && flush_owed_q != '1) || resume_tx) begin
        recover_q <= 1'b0;
      end else if (abandon_now || refuse) begin
        recover_q <= 1'b1;
      end
    end

    // start tokens
    logic permit_tx;
    logic [TokenW-1:0] tokens_q;
    logic [tsn_pkg::ClassW-1:0] permit_class_q;
    logic take;

    tsn_pulse_sync u_permit_sync (
        .clk_src  (clk_core),
        .rst_src_n(rst_core_n),
        .pulse_src(tx_permit[f]),
        .clk_dst  (clk_tx),
        .rst_dst_n(rst_tx_n),
        .pulse_dst(permit_tx)
    );

    if (f == 0) begin : g_express
      assign express_permit = tokens_q != '0;
    end

    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        tokens_q <= '0;
      end else if (crossing_reset) begin
        tokens_q <= '0;
      end else if (flush_tx && flush_owed_q != '1) begin
        tokens_q <= TokenW'(permit_tx);
      end else if (recover_q || abandon_now || refuse) begin
        tokens_q <= '0;
      end else begin
        tokens_q <= tokens_q + TokenW'(permit_tx) - TokenW'(take);
      end
    end

    // The core holds the class from the permit on, so it is stable when the pulse arrives.
    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        permit_class_q <= '0;
      end else if (permit_tx) begin
        permit_class_q <= tx_permit_class[f];
      end
    end

    // withdrawal of the next frame to reach the head, sent only once every permit is used
    logic withdraw_tx;
    logic withdraw_q;
    logic withdraw_first;

    tsn_pulse_sync u_withdraw_sync (
        .clk_src  (clk_core),
        .rst_src_n(rst_core_n),
        .pulse_src(tx_withdraw[f]),
        .clk_dst  (clk_tx),
        .rst_dst_n(rst_tx_n),
        .pulse_dst(withdraw_tx)
    );

    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        withdraw_q <= 1'b0;
      end else if (crossing_reset || (flush_tx && flush_owed_q != '1) || resume_tx) begin
        withdraw_q <= 1'b0;
      end else if (withdraw_tx) begin
        withdraw_q <= 1'b1;
      end else if (withdraw_first) begin
        withdraw_q <= 1'b0;
      end
    end

    // frame ends popped with their beat, taken from the ends FIFO when it shows them
    logic [OwedW-1:0] owed_q;
    logic pop_end;

    assign ends_pop = ends_valid && owed_q != '0;

    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        owed_q <= '0;
      end else if (crossing_reset) begin
        owed_q <= '0;
      end else begin
        owed_q <= owed_q + OwedW'(pop_end) - OwedW'(ends_pop);
      end
    end

    // word serializer
    typedef enum logic [1:0] {
      StIdle,
      StSend,
      StDiscard
    } state_e;

    state_e state_q;
    logic [WordIdxW-1:0] word_q;
    logic [31:0] crc_q;

    logic whole_frame;
    logic head_marker;
    logic ready_to_start;
    logic discard_first;
    logic [WordIdxW-1:0] beat_last_word;
    logic word_is_last;
    logic abort;
    logic transfer;
    logic [31:0] crc_next;
    logic [3:0] crc_count;
    logic [tsn_pkg::WordBits-1:0] word;

    assign whole_frame = ends_valid && owed_q == '0 && LenW'(head_count) >= ends_beats;
    assign head_marker = head.sof && head.eof && head.err;
    assign ready_to_start = !crossing_reset && !flushing && !recover_q && report_ready &&
        tokens_q != '0 && head_valid &&
        head.sof && !head_marker && (head_count >= (AddrW + 1)'(StartBeats) || whole_frame);
    assign discard_first = state_q == StIdle && ready_to_start && head.err;
    // A permitted frame whose gate is closed here is not started, as after a clock step that
    // closes the gates between the permit and the start. It is withdrawn, and the MAC recovers as
    // after an abandon, because the core holds the frame as permitted.
    assign refuse = state_q == StIdle && ready_to_start && !head.err && !gate_tx[permit_class_q];
    assign withdraw_first = state_q == StIdle && (withdraw_q || recover_q) && !crossing_reset &&
        !flushing &&
        report_ready && head_valid && head.sof && !head_marker && tokens_q == '0;
    assign beat_last_word = head.eof ? head.last_byte[4:3] : WordIdxW'(BeatWords - 1);
    assign word_is_last = word_q == beat_last_word;
    // An abandon is carried out also while a core reset clears the crossings, because the MAC
    // merge has then let the frame go and would never take its abort word.
    assign abandon_now = (f == 1) && tx_abandon && state_q == StSend;
    assign abort = state_q == StSend && !abandon_now && (!head_valid || head.err || flushing);
    assign word = head.data[tsn_pkg::WordBits*word_q+:tsn_pkg::WordBits];
    assign transfer = out_valid[f] && out_ready[f];
    assign take = discard_first || refuse || (state_q == StIdle && transfer);

    always_comb begin
      out_valid[f] = 1'b0;
      out_data[f]  = word;
      out_last[f]  = head.eof && word_is_last ? head.last_byte[2:0] : 3'd7;
      out_sof[f]   = state_q == StIdle;
      out_eof[f]   = head.eof && word_is_last;
      out_err[f]   = 1'b0;
      unique case (state_q)
        StIdle:  out_valid[f] = ready_to_start && !head.err && !refuse;
        StSend:  out_valid[f] = !abandon_now;
        default: out_valid[f] = 1'b0;
      endcase
      // aborted frame: the bytes sent so far are followed by their crc uncomplemented
      if (abort) begin
        out_data[f] = {{(tsn_pkg::WordBits - 32) {1'b0}}, crc_q};
        out_last[f] = 3'd3;
        out_eof[f]  = 1'b1;
        out_err[f]  = 1'b1;
      end
    end

    assign crc_count = out_eof[f] ? {1'b0, out_last[f]} + 4'd1 : 4'd8;

    tsn_crc32_64 u_crc (
        .crc_i(state_q == StIdle ? '1 : crc_q),
        .data (word),
        .count(crc_count),
        .crc_o(crc_next)
    );

    // pops: a beat leaves after its last word, or unsent in a discard
    logic discard_pop;
    logic idle_pop;

    // beats of a frame whose start the port never saw are dropped, so a core that keeps writing
    // across a transmit reset cannot block the FIFO; a flush drops everything up to its marker
    assign idle_pop = state_q == StIdle && !crossing_reset && head_valid &&
        (!head.sof || head_marker || flushing) && (report_ready || !head.sof || head_marker);
    assign discard_pop = (state_q == StDiscard && head_valid && !head.sof) || idle_pop;
    assign marker_pop = idle_pop && head_marker;
    // A frame cut in its first beat leaves that beat at the head, where the discard would take
    // its start for the next frame and report the frame again, so the cut pops it.
    logic cut_first;

    assign cut_first = ((transfer && abort) || abandon_now) && head_valid && head.sof;
    assign head_pop = (transfer && !abort && word_is_last) || cut_first || discard_first ||
        withdraw_first || refuse || discard_pop;
    assign pop_end = head_pop && head.eof;

    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        state_q <= StIdle;
        word_q  <= '0;
        crc_q   <= '1;
      end else begin
        unique case (state_q)
          StIdle: begin
            if (discard_first || withdraw_first || refuse) begin
              state_q <= head.eof ? StIdle : StDiscard;
            end else if (transfer) begin
              state_q <= out_eof[f] ? StIdle : StSend;
              word_q  <= word_is_last ? '0 : word_q + 1'b1;
              crc_q   <= crc_next;
            end
          end
          StSend: begin
            if (abandon_now) begin
              state_q <= StDiscard;
              word_q  <= '0;
            end else if (transfer) begin
              if (abort) begin
                state_q <= StDiscard;
                word_q  <= '0;
              end else begin
                state_q <= out_eof[f] ? StIdle : StSend;
                word_q  <= word_is_last ? '0 : word_q + 1'b1;
                crc_q   <= crc_next;
              end
            end
          end
          StDiscard: begin
            if (head_valid && (head.sof || head.eof)) begin
              state_q <= StIdle;
            end
          end
          default: state_q <= StIdle;
        endcase
      end
    end

    // A frame in progress when a crossing block begins is not reported, also when its abort word
    // leaves only after the block has ended, because the MAC merge layer still holds the words
    // before it. The core counts it lost with the cleared FIFO.
    logic block_cut_q;

    always_ff @(posedge clk_tx or negedge rst_tx_n) begin
      if (!rst_tx_n) begin
        block_cut_q <= 1'b0;
      end else if (crossing_reset && state_q != StIdle) begin
        block_cut_q <= 1'b1;
      end else if (state_q == StIdle) begin
        block_cut_q <= 1'b0;
      end
    end

    // frame end reports, one for every frame start that leaves the FIFO
    logic report_push;
    tsn_pkg::tx_report_e report_kind;
    logic report_valid_core;
    logic report_blocked_core;
    tsn_pkg::tx_report_e report_core;

    always_comb begin
      report_push = 1'b0;
      report_kind = tsn_pkg::ReportSent;
      if (abandon_now) begin
        report_push = 1'b1;
        report_kind = tsn_pkg::ReportWithdrawn;
      end else if (transfer && abort) begin
        report_push = 1'b1;
        report_kind = tsn_pkg::ReportAborted;
      end else if (transfer && out_eof[f]) begin
        report_push = 1'b1;
      end else if (discard_first || (idle_pop && head.sof && !head_marker)) begin
        report_push = 1'b1;
        report_kind = tsn_pkg::ReportDiscarded;
      end else if (withdraw_first || refuse) begin
        report_push = 1'b1;
        report_kind = tsn_pkg::ReportWithdrawn;
      end
    end

    tsn_cdc_fifo_status #(
        .T(tsn_pkg::tx_report_e),
        .Depth(ReportDepth)
    ) u_report_fifo (
        .wr_clk    (clk_tx),
        .wr_rst_n  (rst_tx_n),
        .wr_valid  (report_push && report_ready && !crossing_reset && !block_cut_q),
        .wr_ready  (report_ready),
        .wr_data   (report_kind),
        // verilator lint_off PINCONNECTEMPTY
        // a start waits for room, so the fill level is not needed
        .wr_space  (),
        .wr_blocked(),
        .wr_far_rst(),
        // verilator lint_on PINCONNECTEMPTY
        .rd_clk    (clk_core),
        .rd_rst_n  (rst_core_n),
        .rd_valid  (report_valid_core),
        .rd_ready  (1'b1),
        .rd_data   (report_core),
        // verilator lint_off PINCONNECTEMPTY
        // reports are taken as they arrive
        .rd_count  (),
        // verilator lint_on PINCONNECTEMPTY
        .rd_blocked(report_blocked_core),
        // verilator lint_off PINCONNECTEMPTY
        // reports lost in a clear belong to frames that tx_lost already covers
        .rd_flush  (),
        .rd_flushed()
        // verilator lint_on PINCONNECTEMPTY
    );

    // A frame cut while the crossings are cleared is not reported, because the core counts every
    // frame of the cleared FIFO as lost.

    // Reports are dropped while either crossing is being cleared, because a report that
    // arrives then belongs to a frame the core already counts as lost.
    assign tx_report_valid[f] = report_valid_core && !report_blocked_core && !beat_blocked_core;
    assign tx_report[f] = report_core;
    assign tx_lost[f] = beat_blocked_core;
    assign beat_wr_blocked[f] = beat_blocked_core;

    assign started_tx[f] = take;

    assign first_word_tx[f] = state_q == StIdle && transfer;
    assign first_tag_tx[f] = head.tag;

    assign underrun_tx[f] = transfer && abort && !head_valid && !flushing;

    tsn_pulse_sync u_started_sync (
        .clk_src  (clk_tx),
        .rst_src_n(rst_tx_n),
        .pulse_src(started_tx[f]),
        .clk_dst  (clk_core),
        .rst_dst_n(rst_core_n),
        .pulse_dst(tx_started[f])
    );

    // assertions
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     permit_tx |-> tokens_q != '1);
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     pop_end |-> owed_q != '1);
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n) state_q == StIdle |-> word_q == '0);
    // A started frame keeps its word offered until the MAC merge takes it. The first word of a
    // frame is taken back at a flush or a closed gate, which the MAC merge allows because it
    // keeps nothing of an offer before the transfer.
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     state_q != StIdle && out_valid[f] && !out_ready[f] |=>
                     out_valid[f] || abandon_now);
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     state_q == StIdle && out_valid[f] && !out_ready[f] |=>
                     out_valid[f] || flushing || refuse);
    assert property (@(posedge clk_core) disable iff (!rst_core_n || tx_in_reset)
                     tx_valid[f] && !tx_ready[f] |=> tx_valid[f] && $stable(
        tx_beat
    ));
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     flush_tx |-> flush_owed_q != OwedFlushW'(2));
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     report_push |-> report_ready);
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     withdraw_tx |-> !withdraw_q && tokens_q == '0);
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     permit_tx |-> !withdraw_q);
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n || crossing_reset)
                     abandon_now |-> report_ready);
    if (f == 1) begin : g_abandon_taken
      assert property (@(posedge clk_tx) disable iff (!rst_tx_n)
                       tx_abandon && state_q == StSend |=> state_q == StDiscard);
    end
    // a frame starts only with a permit and with the gate of its class open
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n)
                     state_q == StIdle && transfer |-> tokens_q != '0);
    assert property (@(posedge clk_tx) disable iff (!rst_tx_n)
                     state_q == StIdle && transfer |-> gate_tx[permit_class_q]);
  end

  // underrun counts
  tsn_pulse_sync u_underrun_sync (
      .clk_src  (clk_tx),
      .rst_src_n(rst_tx_n),
      .pulse_src(|underrun_tx),
      .clk_dst  (clk_core),
      .rst_dst_n(rst_core_n),
      .pulse_dst(tx_underrun)
  );

  // egress sfd events, with the FIFO and tag of the frame they belong to
  tsn_pkg::ts_event_t sfd_event;
  logic sfd_ready;

  tsn_tx_tags #(
      .Depth(4)
  ) u_tags (
      .clk         (clk_tx),
      .rst_n       (rst_tx_n),
      .link_up     (link_up),
      .merge_active(merge_active),
      .start       (first_word_tx),
      .start_tag   (first_tag_tx),
      .unsent      (tx_unsent),
      .sfd_valid   (sfd_valid),
      .sfd_preempt (sfd_preempt),
      .event_fifo  (sfd_event.preempt),
      .event_tag   (sfd_event.tag)
  );

  assign sfd_event.lane = sfd_lane;

  tsn_cdc_fifo #(
      .T(tsn_pkg::ts_event_t),
      .Depth(TsDepth)
  ) u_sfd_fifo (
      .wr_clk  (clk_tx),
      .wr_rst_n(rst_tx_n),
      .wr_valid(sfd_valid && sfd_ready),
      .wr_ready(sfd_ready),
      .wr_data (sfd_event),
      // verilator lint_off PINCONNECTEMPTY
      // fill level not needed on this side
      .wr_space(),
      // verilator lint_on PINCONNECTEMPTY
      .rd_clk  (clk_core),
      .rd_rst_n(rst_core_n),
      .rd_valid(tx_sfd_valid),
      .rd_ready(1'b1),
      .rd_data (tx_sfd_event),
      // verilator lint_off PINCONNECTEMPTY
      // fill level not needed on this side
      .rd_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  logic in_reset_q;

  always_ff @(posedge clk_tx or negedge rst_tx_n) begin
    if (!rst_tx_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  logic reset_status;

  tsn_sync #(
      .Width (1),
      .Stages(2)
  ) u_reset_status (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (in_reset_q),
      .q    (reset_status)
  );

  // A reset pulse shorter than a transmit clock period shows in the status for one transmit cycle
  // only, while the crossing stays blocked until its handshake is complete. The status covers
  // both, so the core never writes into a blocked crossing while it believes the port is up.
  assign tx_in_reset = reset_status || (|beat_wr_blocked);

  // assertions
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(tx_valid[0] && tx_valid[1]));
  assert property (@(posedge clk_tx) disable iff (!rst_tx_n) !(out_valid[0] && out_ready[0] && out_valid[1] && out_ready[1]));

endmodule
