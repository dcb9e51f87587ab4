module tsn_egress_sched #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NQ = tsn_pkg::num_queues(Cfg),
    localparam int unsigned GateLeftW = 16
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // only vlan_aware is read here
    // verilator lint_off UNUSEDSIGNAL
    input tsn_pkg::csr_cfg_t csr_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // buffer manager
    input  logic                  [NQ-1:0] queue_nonempty,
    output logic                           deq_valid,
    input  logic                           deq_ready,
    output tsn_pkg::deq_req_t              deq_req,
    input  logic                           deq_rsp_valid,
    // frame fields the egress does not use (timestamp, stream, sequence) arrive here too
    // verilator lint_off UNUSEDSIGNAL
    input  tsn_pkg::deq_rsp_t              deq_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           rd_valid,
    input  logic                           rd_ready,
    output tsn_pkg::cell_rd_req_t          rd_req,
    input  logic                           rd_rsp_valid,
    // the cell data goes to the editor, only the link and context are read here
    // verilator lint_off UNUSEDSIGNAL
    input  tsn_pkg::cell_rd_rsp_t          rd_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           release_valid,
    input  logic                           release_ready,
    output tsn_pkg::release_req_t          release_req,
    output logic                           requeue_valid,
    input  logic                           requeue_ready,
    output tsn_pkg::release_req_t          requeue_req,

    // ports
    input  logic                [NP-1:0][1:0][                4:0] tx_space,
    input  logic                [NP-1:0][1:0]                      tx_started,
    // a frame left on the line (SFD or SMD-S); the host port gives its own starts here
    input  logic                [NP-1:0]                           tx_line_start,
    input  logic                [NP-1:0][1:0]                      tx_report_valid,
    input  tsn_pkg::tx_report_e [NP-1:0][1:0]                      tx_report,
    input  logic                [NP-1:0][1:0]                      tx_lost,
    output logic                [NP-1:0][1:0]                      tx_permit,
    output logic                [NP-1:0][1:0][tsn_pkg::ClassW-1:0] tx_permit_class,
    output logic                [NP-1:0][1:0]                      tx_withdraw,
    output logic                [NP-1:0][1:0]                      tx_resume,
    // transmitters that take withdrawals; the host port has none
    input  logic                [NP-1:0]                           tx_can_withdraw,
    input  logic                [NP-1:0]                           tx_underrun,
    input  logic                [NP-1:0]                           tx_clear,
    input  logic                [NP-1:0]                           port_up,
    output logic                [NP-1:0]                           port_flush,

    // gate engine, shapers and preemption control
    input  logic                       [NP-1:0][7:0]                gate_open,
    input  logic                       [NP-1:0][7:0][GateLeftW-1:0] gate_left,
    input  logic                       [NP-1:0][7:0][GateLeftW-1:0] gate_opens,
    input  logic                       [NP-1:0]                     gate_hold,
    input  tsn_gate_pkg::gate_window_t [NP-1:0]                     gate_window,
    input  logic                       [NP-1:0][7:0]                class_preempt,
    input  logic                       [NP-1:0]                     preempt_active,
    output logic                       [NP-1:0]                     hold,
    output logic                       [NP-1:0]                     pre_open,

    // frames and bytes sent per port, for the statistics
    output logic [NP-1:0][                 1:0] sent_frames,
    output logic [NP-1:0][tsn_pkg::FrameLenW:0] sent_bytes,

    // editor
    output logic                                               edit_valid,
    output tsn_egress_pkg::edit_desc_t                         edit_desc,
    input  logic                                               edit_credit,
    input  logic                                               edit_fin_valid,
    input  tsn_egress_pkg::edit_fin_t                          edit_fin,
    input  logic                                               tx_valid,
    input  logic                       [tsn_pkg::ContextW-1:0] tx_context,
    // first beat of a frame; a flush marker is not one
    input  logic                                               tx_sof,
    input  logic                                               tx_eof,
    input  logic                                               tx_err,
    input  logic                       [                  4:0] tx_last,

    input  req_t            tbl_req,
    output rsp_t            tbl_rsp,
    output tsn_pkg::fault_t fault
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NC = num_sources(Cfg);
  localparam int unsigned CtxIdxW = $clog2(NC);
  localparam int unsigned WireW = 16;
  localparam int unsigned LeadCycles = 512;
  localparam int unsigned MarginW = 8;
  localparam int unsigned LeadW = 10;
  localparam int unsigned SlopeW = 20;
  localparam int unsigned BoundW = 16;
  localparam int unsigned ShaperCreditW = 34;

  // input registers
  logic [NQ-1:0] nonempty_q;
  logic [NP-1:0][1:0][4:0] space_q;
  logic [NP-1:0][1:0] started_q;
  logic [NP-1:0] line_start_q;
  logic [NP-1:0] underrun_q;
  logic [NP-1:0] clear_q;
  logic [NP-1:0] up_q;
  logic [NP-1:0][7:0] gate_q;
  logic [NP-1:0][7:0] preempt_q;
  logic [NP-1:0] active_q;
  logic [NP-1:0] can_withdraw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      space_q <= '0;
      started_q <= '0;
      line_start_q <= '0;
      underrun_q <= '0;
      clear_q <= '0;
      up_q <= '0;
      gate_q <= '0;
      preempt_q <= '0;
      active_q <= '0;
      can_withdraw_q <= '0;
    end else begin
      nonempty_q <= queue_nonempty;
      space_q <= tx_space;
      started_q <= tx_started;
      line_start_q <= tx_line_start;
      underrun_q <= tx_underrun;
      clear_q <= tx_clear;
      up_q <= port_up;
      gate_q <= gate_open;
      preempt_q <= class_preempt;
      active_q <= preempt_active;
      can_withdraw_q <= tx_can_withdraw;
      can_withdraw_q[NL] <= 1'b0;
      // the host has no preemptable MAC
      preempt_q[NL] <= '0;
      active_q[NL] <= 1'b0;
    end
  end

  // a port stays down after a transmit reset or link loss until every copy queued for it is
  // released, because a short reset leaves no time to walk its queues
  logic [NP-1:0] drain_q;
  logic [NP-1:0] down;
  logic [NP-1:0] down_q;
  logic [NP-1:0] clear_last_q;
  logic [NP-1:0] flush_event;

  assign down = ~up_q | drain_q;
  assign port_flush = drain_q;

  // every fifo of the port gets a flush marker after link loss and at both ends of a transmit
  // reset. The marker at the start closes the frame the editor holds open, so its copy and the
  // copies behind it are released while the reset is held, and the MAC drops it. The marker at
  // the end discards beats read before the reset that reach the fifo after it.
  assign flush_event = (down & ~down_q) | (clear_q ^ clear_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_q <= '1;
      clear_last_q <= '0;
    end else begin
      down_q <= down;
      clear_last_q <= clear_q;
    end
  end


  // context and MAC state
  logic [NC-1:0] ctx_read_idle;
  logic [NC-1:0] ctx_active;
  logic [NC-1:0] flush_q;
  logic [NC-1:0] flush_due_q;
  logic [NC-1:0] outst_q;
  logic [NC-1:0] known_q;
  logic [NC-1:0] deq_flush_q;
  logic [NC-1:0][ClassW-1:0] class_q;
  logic [NC-1:0][CellIdW-1:0] cell_q;
  logic [NC-1:0][3:0] cells_q;
  logic [NC-1:0][3:0] issued_q;
  logic [NC-1:0][3:0] copies_q;
  logic [NC-1:0][BeatCountW-1:0] ctx_out_beats;
  logic [NC-1:0][BeatCountW-1:0] resv_q;
  logic [NC-1:0][InflightW-1:0] inflight_q;
  logic credit_any;
  logic [NC-1:0] ctx_recover;
  logic [NP-1:0] pre_sending;
  logic [NP-1:0][1:0] fits;
  logic [NP-1:0][1:0] mac_blocked;
  logic [NP-1:0][1:0][WireW-1:0] est_q;
  logic [NP-1:0] deq_busy_q;
  logic [NP-1:0][1:0] holdoff_q;
  logic [NQ-1:0] queue_back;

  // dequeue selection
  logic [NP-1:0][7:0] opens_soon;
  logic [NP-1:0][7:0] shaper_own;
  logic deq_load;
  logic [CtxIdxW-1:0] deq_grant_idx;
  logic deq_load_flush;
  logic [ClassW-1:0] deq_load_class;
  logic deq_head_valid;
  logic [CtxIdxW-1:0] deq_head;
  logic [NC-1:0] ctx_idle;
  logic [NC-1:0] copy_room;
  logic [NC-1:0] copy_holding;
  logic [NQ-1:0] select_nonempty;

  assign ctx_idle = ctx_read_idle & copy_room;
  assign select_nonempty = nonempty_q & ~queue_back;

  tsn_egress_select #(
      .Cfg       (Cfg),
      .WireW     (WireW),
      .LeadCycles(LeadCycles)
  ) u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .nonempty     (select_nonempty),
      .gate         (gate_q | opens_soon),
      .shaper       (shaper_own),
      .preempt      (preempt_q),
      .down         (down),
      .pending      (mac_blocked),
      .estimate     (est_q),
      .busy         (deq_busy_q),
      .holdoff      (holdoff_q),
      .idle         (ctx_idle),
      .flush_due    (flush_due_q),
      .recover      (ctx_recover),
      .deq_valid    (deq_valid),
      .deq_ready    (deq_ready),
      .deq_req      (deq_req),
      .deq_rsp_valid(deq_rsp_valid),
      .load         (deq_load),
      .load_ctx     (deq_grant_idx),
      .load_flush   (deq_load_flush),
      .load_class   (deq_load_class),
      .head_valid   (deq_head_valid),
      .head_ctx     (deq_head)
  );

  // dequeue response: edit rule, lengths and wire time
  logic d1_valid_q;
  logic [CtxIdxW-1:0] d1_ctx_q;
  logic d4_valid;
  logic [CtxIdxW-1:0] d4_ctx;
  logic [FrameLenW-1:0] d4_out_len;
  logic d5_valid_q;
  logic [CtxIdxW-1:0] d5_ctx_q;
  deq_rsp_t d5_rsp_q;
  edit_desc_t d5_desc_q;
  logic [FrameLenW-1:0] d5_out_len_q;
  logic [WireW-1:0] d5_wire_q;
  logic [WireW-1:0] d5_frag_q;

  tsn_egress_frame_info #(
      .Cfg(Cfg)
  ) u_info (
      .clk         (clk),
      .rst_n       (rst_n),
      .vlan_aware  (csr_cfg.vlan_aware),
      .in_valid    (deq_rsp_valid && deq_head_valid),
      .in_ctx      (deq_head),
      .in_rsp      (deq_rsp),
      .info_valid  (d1_valid_q),
      .info_ctx    (d1_ctx_q),
      .early_valid (d4_valid),
      .early_ctx   (d4_ctx),
      .early_length(d4_out_len),
      .out_valid   (d5_valid_q),
      .out_ctx     (d5_ctx_q),
      .out_rsp     (d5_rsp_q),
      .out_desc    (d5_desc_q),
      .out_length  (d5_out_len_q),
      .out_wire    (d5_wire_q),
      .out_frag    (d5_frag_q)
  );

  // a copy too long for its class is discarded at the queue head like a flushed one
  logic d5_flush;
  logic d5_down;
  logic d5_too_long;
  logic [PortW-1:0] d5_port;
  logic [NP-1:0][MarginW-1:0] permit_margin;
  logic [NP-1:0][LeadW-1:0] hold_lead;
  logic [NP-1:0][7:0][15:0] max_sdu;

  tsn_egress_overrun #(
      .Cfg    (Cfg),
      .MarginW(MarginW),
      .LeadW  (LeadW)
  ) u_overrun (
      .clk         (clk),
      .rst_n       (rst_n),
      .window      (gate_window),
      .max_sdu     (max_sdu),
      .margin      (permit_margin),
      .hold_lead   (hold_lead),
      .preempt     (preempt_q),
      .active      (active_q),
      .judge_valid (d4_valid),
      .judge_ctx   (d4_ctx),
      .judge_class (class_q[d4_ctx]),
      .judge_length(d4_out_len),
      .too_long    (d5_too_long)
  );

  assign d5_port  = PortW'(ctx_port(32'(d5_ctx_q)));
  assign d5_down  = deq_flush_q[d5_ctx_q] || down[ctx_port(32'(d5_ctx_q))];
  assign d5_flush = d5_down || d5_too_long;

  // read slot arbitration
  logic rd_load;
  logic [CtxIdxW-1:0] rd_grant_idx;
  logic load_discard;
  logic [2:0] load_resv;

  tsn_egress_read_arb #(
      .Cfg(Cfg)
  ) u_read_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (ctx_active),
      .flush       (flush_q),
      .outst       (outst_q),
      .known       (known_q),
      .issued      (issued_q),
      .cells       (cells_q),
      .copies      (copies_q),
      .cell_id     (cell_q),
      .out_beats   (ctx_out_beats),
      .resv        (resv_q),
      .inflight    (inflight_q),
      .space       (space_q),
      .credit_any  (credit_any),
      .rd_valid    (rd_valid),
      .rd_ready    (rd_ready),
      .rd_req      (rd_req),
      .load        (rd_load),
      .load_ctx    (rd_grant_idx),
      .load_discard(load_discard),
      .load_resv   (load_resv)
  );

  // read contexts and editor records
  logic rsp_ok;
  logic [CtxIdxW-1:0] rsp_ctx;
  logic rsp_edit;
  logic rsp_done;
  logic inflight_err;

  tsn_egress_contexts #(
      .Cfg(Cfg)
  ) u_contexts (
      .clk         (clk),
      .rst_n       (rst_n),
      .deq_load    (deq_load),
      .deq_ctx     (deq_grant_idx),
      .deq_flush   (deq_load_flush),
      .deq_class   (deq_load_class),
      .info_valid  (d1_valid_q),
      .info_ctx    (d1_ctx_q),
      .frame_valid (d5_valid_q),
      .frame_ctx   (d5_ctx_q),
      .frame_flush (d5_flush),
      .frame_head  (d5_rsp_q.head_cell),
      .frame_cells (d5_rsp_q.frame.num_cells),
      .frame_copies(d5_rsp_q.frame.copy_count),
      .frame_desc  (d5_desc_q),
      .down        (down),
      .flush_event (flush_event),
      .rd_load     (rd_load),
      .rd_ctx      (rd_grant_idx),
      .rd_discard  (load_discard),
      .rd_resv     (load_resv),
      .rsp_valid   (rd_rsp_valid),
      .rsp_context (rd_rsp.context_id),
      .rsp_next    (rd_rsp.next_cell),
      .tx_valid    (tx_valid),
      .tx_context  (tx_context),
      .fin_valid   (edit_fin_valid),
      .fin_context (edit_fin.context_id),
      .fin_refund  (edit_fin.refund),
      .edit_credit (edit_credit),
      .edit_valid  (edit_valid),
      .edit_desc   (edit_desc),
      .idle        (ctx_read_idle),
      .active      (ctx_active),
      .flush       (flush_q),
      .flush_due   (flush_due_q),
      .outst       (outst_q),
      .known       (known_q),
      .deq_flushed (deq_flush_q),
      .ctx_class   (class_q),
      .cell_id     (cell_q),
      .cells       (cells_q),
      .issued      (issued_q),
      .copies      (copies_q),
      .out_beats   (ctx_out_beats),
      .resv        (resv_q),
      .inflight    (inflight_q),
      .credit_any  (credit_any),
      .rsp_ok      (rsp_ok),
      .rsp_ctx     (rsp_ctx),
      .rsp_edit    (rsp_edit),
      .rsp_done    (rsp_done),
      .inflight_err(inflight_err)
  );

  // copies held until their MAC reports them, one release request each
  tsn_egress_copies #(
      .Cfg(Cfg)
  ) u_copies (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (d5_valid_q),
      .load_ctx       (d5_ctx_q),
      .load_copy      (d5_rsp_q.copy),
      .load_class     (class_q[d5_ctx_q]),
      .load_head      (d5_rsp_q.head_cell),
      .load_cells     (d5_rsp_q.frame.num_cells),
      .load_copies    (d5_rsp_q.frame.copy_count),
      .data_valid     (rsp_edit),
      .data_ctx       (rsp_ctx),
      .read_done_valid(rsp_done),
      .read_done_ctx  (rsp_ctx),
      .fin_valid      (edit_fin_valid && (32'(edit_fin.context_id) < NC)),
      .fin_ctx        (CtxIdxW'(edit_fin.context_id)),
      .fin_sof_written(edit_fin.sof_written),
      .sof_valid      (tx_valid && tx_sof && (32'(tx_context) < NC)),
      .sof_ctx        (CtxIdxW'(tx_context)),
      .report_valid   (tx_report_valid),
      .report         (tx_report),
      .lost           (tx_lost),
      .release_valid  (release_valid),
      .release_ready  (release_ready),
      .release_req    (release_req),
      .requeue_valid  (requeue_valid),
      .requeue_ready  (requeue_ready),
      .requeue_req    (requeue_req),
      .recover        (ctx_recover),
      .idle           (ctx_read_idle),
      .room           (copy_room),
      .holding        (copy_holding)
  );

  // permits, withdrawals and wire estimates per MAC
  logic [NP-1:0][1:0] head_waiting;
  logic [NP-1:0][1:0] head_ready;
  logic [NP-1:0][1:0][ClassW-1:0] pending_class_q;
  logic [NP-1:0][1:0][FrameLenW-1:0] pending_length_q;
  logic [NP-1:0][1:0] permit_issue;

  tsn_egress_macs #(
      .Cfg  (Cfg),
      .WireW(WireW)
  ) u_macs (
      .clk            (clk),
      .rst_n          (rst_n),
      .down           (down),
      .clear          (clear_q),
      .active         (active_q),
      .can_withdraw   (can_withdraw_q),
      .started        (started_q),
      .gate           (gate_q),
      .fits           (fits),
      .deq_load       (deq_load),
      .deq_ctx        (deq_grant_idx),
      .frame_valid    (d5_valid_q),
      .frame_ctx      (d5_ctx_q),
      .frame_flush    (d5_flush),
      .frame_class    (class_q[d5_ctx_q]),
      .frame_length   (d5_out_len_q),
      .frame_beats    (d5_desc_q.out_beats),
      .frame_wire     (d5_wire_q),
      .frame_frag     (d5_frag_q),
      .tx_valid       (tx_valid),
      .tx_context     (tx_context),
      .tx_sof         (tx_sof),
      .fin_valid      (edit_fin_valid),
      .fin_context    (edit_fin.context_id),
      .fin_sof_written(edit_fin.sof_written),
      .tx_report_valid(tx_report_valid),
      .tx_report      (tx_report),
      .requeue_valid  (requeue_valid),
      .requeue_ready  (requeue_ready),
      .requeue_queue  (requeue_req.queue),
      .copy_holding   (copy_holding),
      .ctx_idle       (ctx_read_idle),
      .tx_permit      (tx_permit),
      .tx_withdraw    (tx_withdraw),
      .tx_resume      (tx_resume),
      .head_waiting   (head_waiting),
      .head_ready     (head_ready),
      .pending_class  (pending_class_q),
      .pending_length (pending_length_q),
      .permit_issue   (permit_issue),
      .blocked        (mac_blocked),
      .estimate       (est_q),
      .deq_busy       (deq_busy_q),
      .holdoff        (holdoff_q),
      .queue_back     (queue_back),
      .ctx_recover    (ctx_recover),
      .pre_sending    (pre_sending)
  );

  // class of each permit, held until the MAC's next permit, so the MAC can check its gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_permit_class <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          if (permit_issue[p][m]) begin
            tx_permit_class[p][m] <= pending_class_q[p][m];
          end
        end
      end
    end
  end

  // port drain: set while down, cleared once the port is up with nothing queued or in flight
  logic [NP-1:0] drain_busy;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      drain_busy[p] = (nonempty_q[p*NumClasses+:NumClasses] != '0) || deq_busy_q[p];
      for (int unsigned c = 2 * p; c < 2 * p + 2 && c < NC; c++) begin
        drain_busy[p] = drain_busy[p] || !ctx_read_idle[c] || flush_due_q[c] ||
            (inflight_q[c] != '0) || copy_holding[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (!up_q[p] || clear_q[p]) begin
          drain_q[p] <= 1'b1;
        end else if (!drain_busy[p]) begin
          drain_q[p] <= 1'b0;
        end
      end
    end
  end

  // guard band, permit timing and hold

  // a flush or the end of a recovery drops the unused permits of the fifo
  logic [NP-1:0][1:0] revoke;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      revoke[p] = tx_resume[p] | {2{down[p]}};
    end
  end

  tsn_egress_permit #(
      .Cfg      (Cfg),
      .GateLeftW(GateLeftW)
  ) u_permit (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate          (gate_q),
      .gate_mii      (gate_open),
      .gate_left     (gate_left),
      .gate_opens    (gate_opens),
      .gate_hold     (gate_hold),
      .preempt       (preempt_q),
      .active        (active_q),
      .pre_sending   (pre_sending),
      .margin        (permit_margin),
      .hold_lead     (hold_lead),
      .pending       (head_waiting),
      .pending_class (pending_class_q),
      .pending_length(pending_length_q),
      .pending_ready (head_ready),
      .started       (started_q),
      .granted       (permit_issue),
      .revoke        (revoke),
      .fits          (fits),
      .opens_soon    (opens_soon),
      .hold          (hold),
      .pre_open      (pre_open)
  );

  // selection events for the shapers
  logic sent_valid;
  logic [PortW-1:0] sent_port;
  logic [ClassW-1:0] sent_class;
  logic [WireW-1:0] sent_wire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= 1'b0;
      sent_port  <= '0;
      sent_class <= '0;
      sent_wire  <= '0;
    end else begin
      sent_valid <= d5_valid_q && !d5_flush;
      sent_port  <= d5_port;
      sent_class <= class_q[d5_ctx_q];
      sent_wire  <= d5_wire_q;
    end
  end

  // frames sent, from the reports of the MACs
  tsn_egress_sent #(
      .Cfg(Cfg)
  ) u_sent (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (tx_valid),
      .beat_context(tx_context),
      .beat_sof    (tx_sof),
      .beat_eof    (tx_eof),
      .beat_err    (tx_err),
      .beat_last   (tx_last),
      .report_valid(tx_report_valid),
      .report      (tx_report),
      .lost        (tx_lost),
      .frames      (sent_frames),
      .bytes       (sent_bytes)
  );

  logic [NP-1:0][1:0] shaper_enable;
  logic [NP-1:0][1:0][ClassW-1:0] shaper_class;
  logic [NP-1:0][1:0][SlopeW-1:0] idle_slope;
  logic [NP-1:0][1:0][SlopeW-1:0] send_slope;
  logic [NP-1:0][1:0][BoundW-1:0] hi_credit;
  logic [NP-1:0][1:0][BoundW-1:0] lo_credit;
  logic [NP-1:0][1:0][ShaperCreditW-1:0] shaper_credit;

  tsn_egress_shaper #(
      .Cfg  (Cfg),
      .WireW(WireW)
  ) u_shaper (
      .clk         (clk),
      .rst_n       (rst_n),
      .nonempty    (nonempty_q),
      .gate        (gate_q),
      .enable      (shaper_enable),
      .shaped_class(shaper_class),
      .idle_slope  (idle_slope),
      .send_slope  (send_slope),
      .hi_credit   (hi_credit),
      .lo_credit   (lo_credit),
      .sent_valid  (sent_valid),
      .sent_port   (sent_port),
      .sent_class  (sent_class),
      .sent_wire   (sent_wire),
      .credit      (shaper_credit),
      .shaper_ok   (shaper_own)
  );

  // table port: counters at select 0, shapers and port timing above
  req_t counter_req;
  req_t cfg_req;
  rsp_t counter_rsp;
  rsp_t cfg_rsp;

  always_comb begin
    counter_req = tbl_req;
    cfg_req = tbl_req;
    counter_req.valid = tbl_req.valid && (tbl_req.table_sel == 4'd0);
    cfg_req.valid = tbl_req.valid && (tbl_req.table_sel != 4'd0);
  end

  assign tbl_rsp = counter_rsp | cfg_rsp;

  tsn_egress_sched_cfg #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req      (cfg_req),
      .tbl_rsp      (cfg_rsp),
      .shaper_enable(shaper_enable),
      .shaper_class (shaper_class),
      .idle_slope   (idle_slope),
      .send_slope   (send_slope),
      .hi_credit    (hi_credit),
      .lo_credit    (lo_credit),
      .credit       (shaper_credit),
      .margin       (permit_margin),
      .hold_lead    (hold_lead),
      .max_sdu      (max_sdu)
  );

  // per port counters
  // A preemptable frame is reported started when the MAC merge takes its first word, and it can
  // still be abandoned before its first byte, so the frame count follows the line instead.
  logic [PortW-1:0] fin_port;
  logic [NP-1:0][1:0] line_started;

  assign fin_port = edit_fin.context_id[ContextW-1:1];

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      line_started[p] = {1'b0, line_start_q[p]};
    end
  end

  tsn_pkg::fault_t counter_fault;
  logic counter_fault_taken;

  tsn_egress_counters #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .started      (line_started),
      .underrun     (underrun_q),
      .drop_valid   (edit_fin_valid && edit_fin.drop),
      .drop_port    (fin_port),
      .overrun_valid(d5_valid_q && d5_too_long && !d5_down),
      .overrun_port (d5_port),
      .tbl_req      (counter_req),
      .tbl_rsp      (counter_rsp),
      .fault        (counter_fault),
      .fault_taken  (counter_fault_taken)
  );

  // faults: a response nobody waits for, or more beats returned than reserved, counter parity
  // last
  // The counter fault waits in a register of its own, so that the counter RAM is told that its
  // fault was taken from flip-flops alone and not from this cycle's response checks.
  tsn_pkg::fault_t counter_hold_q;
  logic counter_hold_sent;

  assign counter_fault_taken = counter_fault.valid && !counter_hold_q.valid;
  assign counter_hold_sent = counter_hold_q.valid && !(rd_rsp_valid && !rsp_ok) &&
      !(deq_rsp_valid && !deq_head_valid) && !inflight_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_hold_q <= '0;
    end else if (counter_fault_taken) begin
      counter_hold_q <= counter_fault;
    end else if (counter_hold_sent) begin
      counter_hold_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault <= '0;
    end else begin
      fault <= '0;
      fault.fault_class <= FaultUncorrectable;
      fault.unit <= UnitSched;
      if (rd_rsp_valid && !rsp_ok) begin
        fault.valid <= 1'b1;
        fault.index <= {8'h01, 3'b0, rd_rsp.context_id};
      end else if (deq_rsp_valid && !deq_head_valid) begin
        fault.valid <= 1'b1;
        fault.index <= 16'h0200;
      end else if (inflight_err) begin
        fault.valid <= 1'b1;
        fault.index <= 16'h0300;
      end else if (counter_hold_q.valid) begin
        fault <= counter_hold_q;
      end
    end
  end

  // The buffer manager can serve a dequeue and a return of one queue in either order, so the
  // two never wait for the same queue at once outside a flush.
  logic [PortW-1:0] deq_port;
  logic [2**PortW-1:0] down_by_port;

  assign deq_port = deq_req.queue[QueueW-1:ClassW];
  assign down_by_port = (2 ** PortW)'(down);

  assert property (@(posedge clk) disable iff (!rst_n)
                   deq_valid && requeue_valid && 32'(deq_port) < NP && !down_by_port[deq_port] |->
                   deq_req.queue != requeue_req.queue);

endmodule
