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
    input  logic                [NP-1:0][1:0][4:0] tx_space,
    input  logic                [NP-1:0][1:0]      tx_started,
    input  logic                [NP-1:0][1:0]      tx_report_valid,
    input  tsn_pkg::tx_report_e [NP-1:0][1:0]      tx_report,
    input  logic                [NP-1:0][1:0]      tx_lost,
    output logic                [NP-1:0][1:0]      tx_permit,
    output logic                [NP-1:0][1:0]      tx_withdraw,
    output logic                [NP-1:0][1:0]      tx_resume,
    // transmitters that take withdrawals; the host port has none
    input  logic                [NP-1:0]           tx_can_withdraw,
    input  logic                [NP-1:0]           tx_underrun,
    input  logic                [NP-1:0]           tx_clear,
    input  logic                [NP-1:0]           port_up,
    output logic                [NP-1:0]           port_flush,

    // gate engine, shapers and preemption control
    input  logic [                NP-1:0][7:0]                gate_open,
    input  logic [                NP-1:0][7:0][GateLeftW-1:0] gate_left,
    input  logic [                NP-1:0][7:0][GateLeftW-1:0] gate_opens,
    input  logic [                NP-1:0]                     gate_hold,
    input  logic [                NP-1:0][7:0]                class_preempt,
    input  logic [                NP-1:0]                     preempt_active,
    output logic [                NP-1:0]                     hold,
    output logic                                              sent_valid,
    output logic [    tsn_pkg::PortW-1:0]                     sent_port,
    output logic [   tsn_pkg::ClassW-1:0]                     sent_class,
    output logic [tsn_pkg::FrameLenW-1:0]                     sent_length,

    // editor
    output logic                                               edit_valid,
    output tsn_egress_pkg::edit_desc_t                         edit_desc,
    input  logic                                               edit_credit,
    input  logic                                               edit_fin_valid,
    input  tsn_egress_pkg::edit_fin_t                          edit_fin,
    input  logic                                               tx_valid,
    input  logic                       [tsn_pkg::ContextW-1:0] tx_context,
    input  logic                                               tx_sof,

    input  req_t            tbl_req,
    output rsp_t            tbl_rsp,
    output tsn_pkg::fault_t fault
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NC = num_sources(Cfg);
  localparam int unsigned CtxW = ContextW;
  localparam int unsigned CtxIdxW = $clog2(NC);
  localparam int unsigned WireW = 16;
  localparam int unsigned LeadCycles = 512;
  localparam int unsigned CreditW = $clog2(EditDepth + 1);
  localparam int unsigned WriteLag = 3;
  localparam int unsigned MarginW = 8;
  localparam int unsigned LeadW = 10;
  localparam int unsigned SlopeW = 20;
  localparam int unsigned BoundW = 16;
  localparam int unsigned ShaperCreditW = 34;
  localparam int unsigned AheadW = 4;
  localparam int unsigned ResumeWaitW = 4;

  // beats the transmit MAC waits for before it starts a frame, as in tsn_tx_mac
  function automatic int unsigned start_beats(input int unsigned port);
    return (port < Cfg.num_xg || port >= NL) ? 2 * CellBeats : 2 * CellBeats - 1;
  endfunction

  typedef enum logic [1:0] {
    CtxIdle,
    CtxDeq,
    CtxInfo,
    CtxActive
  } ctx_state_e;

  typedef enum logic {
    ReadData,
    ReadDiscard
  } read_kind_e;

  // input registers
  logic [NQ-1:0] nonempty_q;
  logic [NP-1:0][1:0][4:0] space_q;
  logic [NP-1:0][1:0] started_q;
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

  // context state
  ctx_state_e [NC-1:0] st_q, st_d;
  logic [NC-1:0] flush_q, flush_d;
  logic [NC-1:0] flush_due_q, flush_due_d;
  logic [NC-1:0] outst_q, outst_d;
  logic [NC-1:0] known_q, known_d;
  logic [NC-1:0] deq_flush_q, deq_flush_d;
  read_kind_e [NC-1:0] kind_q, kind_d;
  logic [NC-1:0][ClassW-1:0] class_q, class_d;
  logic [NC-1:0][CellIdW-1:0] cell_q, cell_d;
  logic [NC-1:0][3:0] cells_q, cells_d;
  logic [NC-1:0][3:0] issued_q, issued_d;
  logic [NC-1:0][3:0] copies_q, copies_d;
  edit_desc_t [NC-1:0] frame_q, frame_d;
  logic [NC-1:0][BeatCountW-1:0] resv_q, resv_d;
  logic [NC-1:0][2:0] last_resv_q, last_resv_d;
  logic [NC-1:0][InflightW-1:0] inflight_q, inflight_d;

  // per MAC state
  logic [NP-1:0][1:0] pending_q, pending_d;
  logic [NP-1:0][1:0] pending_sof_q, pending_sof_d;
  logic [NP-1:0][1:0][ClassW-1:0] pending_class_q, pending_class_d;
  logic [NP-1:0][1:0][FrameLenW-1:0] pending_length_q, pending_length_d;
  logic [NP-1:0][1:0][BeatCountW-1:0] pending_beats_q, pending_beats_d;
  logic [NP-1:0][1:0][BeatCountW-1:0] written_q, written_d;
  logic [NP-1:0][1:0] fits;
  logic [NP-1:0][1:0][1:0] tokens_q, tokens_d;
  logic [NP-1:0][1:0] permit_d;
  logic [NP-1:0][1:0] window_q, window_d;
  logic [NP-1:0][1:0] withdraw_d;
  logic [NP-1:0][1:0] withdraw_out_q, withdraw_out_d;
  logic [NP-1:0][1:0] back_q, back_d;
  logic [NP-1:0][1:0][ClassW-1:0] back_class_q, back_class_d;
  logic [NP-1:0][1:0][WireW-1:0] pending_wire_q, pending_wire_d;
  logic [NP-1:0][1:0][WireW-1:0] est_sub_q, est_sub_d;
  logic [NP-1:0][1:0][AheadW-1:0] ahead_q, ahead_d;
  logic [NP-1:0][1:0] recover_q, recover_d;
  logic [NP-1:0][1:0] resume_d;
  logic [NP-1:0][1:0][ResumeWaitW-1:0] resume_wait_q, resume_wait_d;
  logic [NP-1:0][1:0] mac_blocked;
  logic [NC-1:0] ctx_recover;
  logic [NC-1:0] ctx_read_idle;
  logic [NP-1:0][1:0][WireW-1:0] est_q, est_d;
  logic [NP-1:0][1:0][WireW-1:0] est_add_q, est_add_d;
  logic [NP-1:0] deq_busy_q, deq_busy_d;
  logic [NP-1:0][1:0] holdoff_q, holdoff_d;

  // editor credits
  logic [CreditW-1:0] credit_q, credit_d;

  // wire estimate per MAC: remaining cycles until the MAC is idle
  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        logic [WireW:0] sum;
        sum = {1'b0, est_q[p][m]} + {1'b0, est_add_q[p][m]};
        // a withdrawn frame gives back its wire time
        if (sum > {1'b0, est_sub_q[p][m]}) begin
          sum = sum - {1'b0, est_sub_q[p][m]};
        end else begin
          sum = '0;
        end
        if (sum[WireW]) begin
          est_d[p][m] = '1;
        end else if (sum[WireW-1:0] != '0) begin
          est_d[p][m] = sum[WireW-1:0] - WireW'(1);
        end else begin
          est_d[p][m] = '0;
        end
      end
    end
  end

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

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      ctx_idle[c] = (st_q[c] == CtxIdle) && copy_room[c];
    end
  end

  // a queue whose withdrawn copy has not yet returned to its head is not dequeued, so that no
  // copy behind it leaves first
  logic [NQ-1:0] queue_back;
  logic [NQ-1:0] select_nonempty;

  always_comb begin
    queue_back = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        if (back_q[p][m]) begin
          queue_back[p*NumClasses+32'(back_class_q[p][m])] = 1'b1;
        end
      end
    end
    select_nonempty = nonempty_q & ~queue_back;
  end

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
      .pending      (pending_q | mac_blocked),
      .estimate     (est_q),
      .busy         (deq_busy_q),
      .holdoff      (holdoff_q),
      .idle         (ctx_idle),
      .flush_due    (flush_due_q),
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
      .clk       (clk),
      .rst_n     (rst_n),
      .vlan_aware(csr_cfg.vlan_aware),
      .in_valid  (deq_rsp_valid && deq_head_valid),
      .in_ctx    (deq_head),
      .in_rsp    (deq_rsp),
      .info_valid(d1_valid_q),
      .info_ctx  (d1_ctx_q),
      .out_valid (d5_valid_q),
      .out_ctx   (d5_ctx_q),
      .out_rsp   (d5_rsp_q),
      .out_desc  (d5_desc_q),
      .out_length(d5_out_len_q),
      .out_wire  (d5_wire_q),
      .out_frag  (d5_frag_q)
  );

  logic d5_flush;
  int unsigned d5_port;
  int unsigned d5_mac;

  assign d5_port  = ctx_port(32'(d5_ctx_q));
  assign d5_mac   = ctx_mac(32'(d5_ctx_q));
  assign d5_flush = deq_flush_q[d5_ctx_q] || down[d5_port];

  // read slot arbitration
  logic rd_load;
  logic [CtxIdxW-1:0] rd_grant_idx;
  logic load_discard;
  logic [2:0] load_resv;
  logic [NC-1:0] ctx_active;
  logic [NC-1:0][BeatCountW-1:0] ctx_out_beats;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      ctx_active[c] = (st_q[c] == CtxActive);
      ctx_out_beats[c] = frame_q[c].out_beats;
    end
  end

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
      .credit_any  (credit_q != '0),
      .rd_valid    (rd_valid),
      .rd_ready    (rd_ready),
      .rd_req      (rd_req),
      .load        (rd_load),
      .load_ctx    (rd_grant_idx),
      .load_discard(load_discard),
      .load_resv   (load_resv)
  );

  // read responses: link to the next cell, record to the editor
  logic rsp_ok;
  logic [CtxIdxW-1:0] rsp_ctx;
  logic rsp_done;
  logic edit_valid_q;
  edit_desc_t edit_desc_q;

  assign rsp_ctx  = CtxIdxW'(rd_rsp.context_id);
  assign rsp_ok   = rd_rsp_valid && (32'(rd_rsp.context_id) < NC) && outst_q[rsp_ctx];
  assign rsp_done = rsp_ok && (issued_q[rsp_ctx] == cells_q[rsp_ctx]);

  // flush marker: an editor record without a cell, sent in a cycle without a returned cell once
  // the context has no read in flight; it needs no fifo room because the MAC holds it
  logic rsp_edit;
  logic mark_go;
  logic [CtxIdxW-1:0] mark_ctx;

  assign rsp_edit = rsp_ok && (kind_q[rsp_ctx] == ReadData);

  always_comb begin
    mark_go  = 1'b0;
    mark_ctx = '0;
    for (int c = NC - 1; c >= 0; c--) begin
      if (flush_due_q[c] && !outst_q[c]) begin
        mark_go  = 1'b1;
        mark_ctx = CtxIdxW'(c);
      end
    end
    // one credit stays back for a read slot granted on the same cycle
    if (rsp_edit || credit_q < CreditW'(2)) begin
      mark_go = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_valid_q <= 1'b0;
      edit_desc_q  <= '0;
    end else begin
      edit_valid_q <= rsp_edit || mark_go;
      if (mark_go) begin
        edit_desc_q <= '0;
        edit_desc_q.context_id <= CtxW'(mark_ctx);
        edit_desc_q.close <= 1'b1;
        edit_desc_q.resv <= 3'd1;
      end
      if (rsp_ok) begin
        edit_desc_q <= frame_q[rsp_ctx];
        edit_desc_q.context_id <= CtxW'(rsp_ctx);
        edit_desc_q.close <= 1'b0;
        edit_desc_q.cell_index <= issued_q[rsp_ctx] - 4'd1;
        edit_desc_q.last_cell <= (issued_q[rsp_ctx] == cells_q[rsp_ctx]);
        edit_desc_q.resv <= last_resv_q[rsp_ctx];
      end
    end
  end

  assign edit_valid = edit_valid_q;
  assign edit_desc  = edit_desc_q;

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

  // editor writes, seen in tx_space after a few cycles
  logic [WriteLag-1:0] wr_lag_valid_q;
  logic [WriteLag-1:0][CtxW-1:0] wr_lag_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_lag_valid_q <= '0;
      wr_lag_ctx_q   <= '0;
    end else begin
      wr_lag_valid_q <= {wr_lag_valid_q[WriteLag-2:0], tx_valid};
      wr_lag_ctx_q   <= {wr_lag_ctx_q[WriteLag-2:0], tx_context};
    end
  end

  // next state
  logic inflight_err;
  logic [PortW-1:0] fin_port;
  logic fin_mac;

  always_comb begin
    st_d = st_q;
    flush_d = flush_q;
    flush_due_d = flush_due_q;
    outst_d = outst_q;
    known_d = known_q;
    deq_flush_d = deq_flush_q;
    kind_d = kind_q;
    class_d = class_q;
    cell_d = cell_q;
    cells_d = cells_q;
    issued_d = issued_q;
    copies_d = copies_q;
    frame_d = frame_q;
    resv_d = resv_q;
    last_resv_d = last_resv_q;
    inflight_d = inflight_q;
    pending_d = pending_q;
    pending_sof_d = pending_sof_q;
    pending_class_d = pending_class_q;
    pending_length_d = pending_length_q;
    pending_beats_d = pending_beats_q;
    written_d = written_q;
    tokens_d = tokens_q;
    permit_d = '0;
    window_d = window_q;
    withdraw_d = '0;
    withdraw_out_d = withdraw_out_q;
    back_d = back_q;
    back_class_d = back_class_q;
    pending_wire_d = pending_wire_q;
    est_sub_d = '0;
    ahead_d = ahead_q;
    recover_d = recover_q;
    resume_d = '0;
    resume_wait_d = resume_wait_q;
    est_add_d = '0;
    deq_busy_d = deq_busy_q;
    holdoff_d = holdoff_q;
    credit_d = credit_q;
    inflight_err = 1'b0;

    for (int unsigned p = 0; p < NP; p++) begin
      if (holdoff_q[p] != '0) begin
        holdoff_d[p] = holdoff_q[p] - 2'd1;
      end
    end

    // dequeue issued
    if (deq_load) begin
      st_d[deq_grant_idx] = CtxDeq;
      deq_flush_d[deq_grant_idx] = deq_load_flush;
      class_d[deq_grant_idx] = deq_load_class;
      deq_busy_d[ctx_port(32'(deq_grant_idx))] = 1'b1;
    end

    // dequeue response handed to the length pipeline
    if (d1_valid_q) begin
      st_d[d1_ctx_q] = CtxInfo;
    end

    // frame ready to read
    if (d5_valid_q) begin
      st_d[d5_ctx_q] = CtxActive;
      flush_d[d5_ctx_q] = d5_flush;
      outst_d[d5_ctx_q] = 1'b0;
      known_d[d5_ctx_q] = 1'b1;
      cell_d[d5_ctx_q] = d5_rsp_q.head_cell;
      cells_d[d5_ctx_q] = d5_rsp_q.frame.num_cells;
      issued_d[d5_ctx_q] = '0;
      copies_d[d5_ctx_q] = d5_rsp_q.frame.copy_count;
      frame_d[d5_ctx_q] = d5_desc_q;
      resv_d[d5_ctx_q] = '0;
      deq_busy_d[d5_port] = 1'b0;
      holdoff_d[d5_port] = 2'd2;
      if (!d5_flush) begin
        pending_d[d5_port][d5_mac] = 1'b1;
        pending_sof_d[d5_port][d5_mac] = 1'b0;
        pending_class_d[d5_port][d5_mac] = class_q[d5_ctx_q];
        pending_length_d[d5_port][d5_mac] = d5_out_len_q;
        pending_beats_d[d5_port][d5_mac] = d5_desc_q.out_beats;
        pending_wire_d[d5_port][d5_mac] = d5_wire_q;
        window_d[d5_port][d5_mac] = 1'b0;
        est_add_d[d5_port][d5_mac] = d5_wire_q;
        if (d5_mac == 0) begin
          est_add_d[d5_port][1] = d5_wire_q;
        end else if (active_q[d5_port] && d5_wire_q > d5_frag_q) begin
          est_add_d[d5_port][0] = d5_frag_q;
        end else begin
          est_add_d[d5_port][0] = d5_wire_q;
        end
      end
    end

    // read issued
    if (rd_load) begin
      outst_d[rd_grant_idx] = 1'b1;
      known_d[rd_grant_idx] = 1'b0;
      issued_d[rd_grant_idx] = issued_q[rd_grant_idx] + 4'd1;
      kind_d[rd_grant_idx] = load_discard ? ReadDiscard : ReadData;
      last_resv_d[rd_grant_idx] = load_resv;
      if (!load_discard) begin
        resv_d[rd_grant_idx] = resv_q[rd_grant_idx] + BeatCountW'(load_resv);
      end
      inflight_d[rd_grant_idx] = inflight_q[rd_grant_idx] + InflightW'(load_resv);
    end

    // flush marker sent
    if (mark_go) begin
      flush_due_d[mark_ctx] = 1'b0;
      inflight_d[mark_ctx]  = inflight_d[mark_ctx] + InflightW'(1);
    end

    // read returned
    if (rsp_ok) begin
      outst_d[rsp_ctx] = 1'b0;
      known_d[rsp_ctx] = 1'b1;
      cell_d[rsp_ctx]  = rd_rsp.next_cell;
      if (rsp_done) begin
        st_d[rsp_ctx] = CtxIdle;
        known_d[rsp_ctx] = 1'b0;
      end
    end

    // link down: abandon the copy being read, a flush marker follows what the fifo holds
    for (int unsigned c = 0; c < NC; c++) begin
      if (down[ctx_port(
              c
          )] && (st_q[c] == CtxActive) && !flush_q[c] && (issued_d[c] < cells_q[c])) begin
        flush_d[c] = 1'b1;
      end
      if (flush_event[ctx_port(c)]) begin
        flush_due_d[c] = 1'b1;
      end
    end

    // beats written and refunds
    for (int unsigned c = 0; c < NC; c++) begin
      logic [InflightW-1:0] sub;
      sub = '0;
      if (wr_lag_valid_q[WriteLag-1] && (wr_lag_ctx_q[WriteLag-1] == CtxW'(c))) begin
        sub = sub + InflightW'(1);
      end
      if (edit_fin_valid && (edit_fin.context_id == CtxW'(c))) begin
        sub = sub + InflightW'(edit_fin.refund);
      end
      if (sub > inflight_d[c]) begin
        inflight_err  = 1'b1;
        inflight_d[c] = '0;
      end else begin
        inflight_d[c] = inflight_d[c] - sub;
      end
    end

    // editor credits
    if (rd_load && !load_discard) begin
      credit_d = credit_d - CreditW'(1);
    end
    if (mark_go) begin
      credit_d = credit_d - CreditW'(1);
    end
    if (edit_credit) begin
      credit_d = credit_d + CreditW'(1);
    end

    // shadow of the tx fifos and permits
    if (tx_valid && tx_sof && (32'(tx_context) < NC)) begin
      pending_sof_d[ctx_port(32'(tx_context))][ctx_mac(32'(tx_context))] = 1'b1;
    end

    // beats of the head frame written so far, for the start threshold of the MAC
    if (tx_valid && (32'(tx_context) < NC)) begin
      if (tx_sof) begin
        written_d[ctx_port(32'(tx_context))][ctx_mac(32'(tx_context))] = BeatCountW'(1);
      end else if (pending_sof_q[ctx_port(
              32'(tx_context)
          )][ctx_mac(
              32'(tx_context)
          )] && written_q[ctx_port(
              32'(tx_context)
          )][ctx_mac(
              32'(tx_context)
          )] != '1) begin
        written_d[ctx_port(32'(tx_context))][ctx_mac(32'(tx_context))] =
            written_q[ctx_port(32'(tx_context))][ctx_mac(32'(tx_context))] + BeatCountW'(1);
      end
    end
    fin_port = edit_fin.context_id[CtxW-1:1];
    fin_mac  = edit_fin.context_id[0];
    if (edit_fin_valid && !edit_fin.sof_written && (32'(edit_fin.context_id) < NC) &&
        pending_q[fin_port][fin_mac] && !pending_sof_q[fin_port][fin_mac]) begin
      pending_d[fin_port][fin_mac] = 1'b0;
    end
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        if (started_q[p][m] && tokens_d[p][m] != '0) begin
          tokens_d[p][m] = tokens_d[p][m] - 2'd1;
        end
        if (pending_q[p][m] && pending_sof_q[p][m] && (tokens_q[p][m] == '0) && !down[p] &&
            !clear_q[p] && !withdraw_out_q[p][m] && !recover_q[p][m] && fits[p][m] && start_allowed(
                gate_q[p][pending_class_q[p][m]]
            )) begin
          permit_d[p][m]  = 1'b1;
          pending_d[p][m] = 1'b0;
          tokens_d[p][m]  = tokens_d[p][m] + 2'd1;
        end

        // withdrawal: the window of the frame waiting for its permit has closed. It waits for
        // the permits already sent to be used, so the MAC applies it to this frame, and no
        // permit follows until the MAC reports the frame withdrawn.
        if (pending_q[p][m] && gate_q[p][pending_class_q[p][m]]) begin
          window_d[p][m] = 1'b1;
        end
        if (can_withdraw_q[p] && pending_q[p][m] && pending_sof_q[p][m] && window_q[p][m] &&
            !gate_q[p][pending_class_q[p][m]] && (tokens_q[p][m] == '0) &&
            !withdraw_out_q[p][m] && !back_q[p][m] && !recover_q[p][m] && !down[p] &&
            !clear_q[p]) begin
          withdraw_d[p][m] = 1'b1;
          pending_d[p][m] = 1'b0;
          withdraw_out_d[p][m] = 1'b1;
          back_d[p][m] = 1'b1;
          back_class_d[p][m] = pending_class_q[p][m];
          est_sub_d[p][m] = pending_wire_q[p][m];
        end

        // Reports arrive in FIFO order, so a withdrawn report while permitted frames are still
        // unreported belongs to a started frame, which the MAC merge abandoned.
        if (p < NL) begin
          ahead_d[p][m] = ahead_q[p][m] + AheadW'(permit_d[p][m]);
        end
        if (p < NL && tx_report_valid[p][m] && ahead_q[p][m] != '0) begin
          ahead_d[p][m] = ahead_d[p][m] - AheadW'(1);
        end
        if (p < NL && tx_report_valid[p][m] && tx_report[p][m] == ReportWithdrawn) begin
          if (ahead_q[p][m] != '0) begin
            recover_d[p][m] = 1'b1;
            pending_d[p][m] = 1'b0;
          end else begin
            withdraw_out_d[p][m] = 1'b0;
          end
        end

        // recovery ends once every copy of the context is back in its queue or released
        if (resume_wait_q[p][m] != '0) begin
          resume_wait_d[p][m] = resume_wait_q[p][m] - ResumeWaitW'(1);
        end
        if (p < NL && recover_q[p][m] && !copy_holding[2*p+m] && st_q[2*p+m] == CtxIdle &&
            !requeue_valid) begin
          recover_d[p][m] = 1'b0;
          resume_d[p][m] = 1'b1;
          resume_wait_d[p][m] = '1;
          tokens_d[p][m] = '0;
          ahead_d[p][m] = '0;
          pending_d[p][m] = 1'b0;
          withdraw_out_d[p][m] = 1'b0;
        end
        if (back_q[p][m] && requeue_valid && requeue_ready &&
            requeue_req.queue == QueueW'({PortW'(p), back_class_q[p][m]})) begin
          back_d[p][m] = 1'b0;
        end

        // the flush marker discards whatever the fifo holds, permitted or not
        if (down[p]) begin
          tokens_d[p][m] = '0;
          pending_d[p][m] = 1'b0;
          pending_sof_d[p][m] = 1'b0;
          withdraw_out_d[p][m] = 1'b0;
          back_d[p][m] = 1'b0;
          ahead_d[p][m] = '0;
          recover_d[p][m] = 1'b0;
        end
      end
    end
  end

  // New frames wait until the resume pulse has reached the MAC, which would otherwise withdraw
  // them as well. The wait of 15 cycles exceeds the pulse crossing into the slowest port clock.
  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        mac_blocked[p][m] = recover_q[p][m] || resume_wait_q[p][m] != '0;
      end
    end
    for (int unsigned c = 0; c < NC; c++) begin
      ctx_recover[c] = recover_q[ctx_port(c)][ctx_mac(c)];
      ctx_read_idle[c] = st_q[c] == CtxIdle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= '{default: CtxIdle};
      flush_q <= '0;
      flush_due_q <= '0;
      outst_q <= '0;
      known_q <= '0;
      deq_flush_q <= '0;
      kind_q <= '{default: ReadData};
      class_q <= '0;
      cell_q <= '0;
      cells_q <= '0;
      issued_q <= '0;
      copies_q <= '0;
      frame_q <= '0;
      resv_q <= '0;
      last_resv_q <= '0;
      inflight_q <= '0;
      pending_q <= '0;
      pending_sof_q <= '0;
      pending_class_q <= '0;
      pending_length_q <= '0;
      pending_beats_q <= '0;
      written_q <= '0;
      tokens_q <= '0;
      tx_permit <= '0;
      window_q <= '0;
      withdraw_out_q <= '0;
      back_q <= '0;
      back_class_q <= '0;
      pending_wire_q <= '0;
      est_sub_q <= '0;
      tx_withdraw <= '0;
      ahead_q <= '0;
      recover_q <= '0;
      resume_wait_q <= '0;
      tx_resume <= '0;
      est_q <= '0;
      est_add_q <= '0;
      deq_busy_q <= '0;
      holdoff_q <= '0;
      credit_q <= CreditW'(EditDepth);
    end else begin
      st_q <= st_d;
      flush_q <= flush_d;
      flush_due_q <= flush_due_d;
      outst_q <= outst_d;
      known_q <= known_d;
      deq_flush_q <= deq_flush_d;
      kind_q <= kind_d;
      class_q <= class_d;
      cell_q <= cell_d;
      cells_q <= cells_d;
      issued_q <= issued_d;
      copies_q <= copies_d;
      frame_q <= frame_d;
      resv_q <= resv_d;
      last_resv_q <= last_resv_d;
      inflight_q <= inflight_d;
      pending_q <= pending_d;
      pending_sof_q <= pending_sof_d;
      pending_class_q <= pending_class_d;
      pending_length_q <= pending_length_d;
      pending_beats_q <= pending_beats_d;
      written_q <= written_d;
      tokens_q <= tokens_d;
      tx_permit <= permit_d;
      window_q <= window_d;
      withdraw_out_q <= withdraw_out_d;
      back_q <= back_d;
      back_class_q <= back_class_d;
      pending_wire_q <= pending_wire_d;
      est_sub_q <= est_sub_d;
      tx_withdraw <= withdraw_d;
      ahead_q <= ahead_d;
      recover_q <= recover_d;
      resume_wait_q <= resume_wait_d;
      tx_resume <= resume_d;
      est_q <= est_d;
      est_add_q <= est_add_d;
      deq_busy_q <= deq_busy_d;
      holdoff_q <= holdoff_d;
      credit_q <= credit_d;
      tx_permit[NL][1] <= 1'b0;
      tx_withdraw[NL] <= '0;
      tx_resume[NL] <= '0;
    end
  end

  // port drain: set while down, cleared once the port is up with nothing queued or in flight
  logic [NP-1:0] drain_busy;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      drain_busy[p] = (nonempty_q[p*NumClasses+:NumClasses] != '0) || deq_busy_q[p];
      for (int unsigned c = 2 * p; c < 2 * p + 2 && c < NC; c++) begin
        drain_busy[p] = drain_busy[p] || (st_q[c] != CtxIdle) || flush_due_q[c] ||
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
  logic [NP-1:0][1:0] head_waiting;
  logic [NP-1:0][1:0] head_ready;
  logic [NP-1:0][1:0] permit_issue;
  logic [NP-1:0][MarginW-1:0] permit_margin;
  logic [NP-1:0][LeadW-1:0] hold_lead;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        head_waiting[p][m] = pending_q[p][m] && pending_sof_q[p][m];
        head_ready[p][m] = (written_q[p][m] >= pending_beats_q[p][m]) ||
            (written_q[p][m] >= BeatCountW'(start_beats(p)));
        permit_issue[p][m] = permit_d[p][m];
      end
    end
  end

  tsn_egress_permit #(
      .Cfg      (Cfg),
      .GateLeftW(GateLeftW)
  ) u_permit (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate          (gate_q),
      .gate_left     (gate_left),
      .gate_opens    (gate_opens),
      .gate_hold     (gate_hold),
      .preempt       (preempt_q),
      .active        (active_q),
      .margin        (permit_margin),
      .hold_lead     (hold_lead),
      .pending       (head_waiting),
      .pending_class (pending_class_q),
      .pending_length(pending_length_q),
      .pending_ready (head_ready),
      .started       (started_q),
      .granted       (permit_issue),
      .fits          (fits),
      .opens_soon    (opens_soon),
      .hold          (hold)
  );

  // selection events for the shapers
  logic [WireW-1:0] sent_wire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid  <= 1'b0;
      sent_port   <= '0;
      sent_class  <= '0;
      sent_length <= '0;
      sent_wire   <= '0;
    end else begin
      sent_valid  <= d5_valid_q && !d5_flush;
      sent_port   <= PortW'(d5_port);
      sent_class  <= class_q[d5_ctx_q];
      sent_length <= d5_out_len_q;
      sent_wire   <= d5_wire_q;
    end
  end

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
      .hold_lead    (hold_lead)
  );

  // per port counters
  tsn_egress_counters #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .started   (started_q),
      .underrun  (underrun_q),
      .drop_valid(edit_fin_valid && edit_fin.drop),
      .drop_port (fin_port),
      .tbl_req   (counter_req),
      .tbl_rsp   (counter_rsp)
  );

  // faults: a response nobody waits for, or more beats returned than reserved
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
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> rsp_ok);
  assert property (@(posedge clk) disable iff (!rst_n) !inflight_err);
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditW'(EditDepth));

  for (genvar p = 0; p < NP; p++) begin : g_check
    for (genvar m = 0; m < 2; m++) begin : g_mac
      assert property (@(posedge clk) disable iff (!rst_n) !(permit_d[p][m] && withdraw_d[p][m]));
      assert property (@(posedge clk) disable iff (!rst_n)
                       withdraw_d[p][m] |-> tokens_q[p][m] == '0 && !withdraw_out_q[p][m]);

      // what the closed-gate proof of the permit unit takes from the scheduler
      assert property (@(posedge clk) disable iff (!rst_n)
                       permit_d[p][m] |-> gate_q[p][pending_class_q[p][m]]);
      assert property (@(posedge clk) disable iff (!rst_n) permit_d[p][m] |-> tokens_q[p][m] == '0);
      assert property (@(posedge clk) disable iff (!rst_n) permit_d[p][m] |=> !head_waiting[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) head_waiting[p][m] && $past(
          head_waiting[p][m]
      ) |-> $stable(
          pending_class_q[p][m]
      ) && $stable(
          pending_length_q[p][m]
      ) && (head_ready[p][m] || !$past(
          head_ready[p][m]
      )));
      if (p < NL) begin : g_line
        assert property (@(posedge clk) disable iff (!rst_n)
                         tx_report_valid[p][m] && tx_report[p][m] == ReportWithdrawn &&
            ahead_q[p][m] == '0 |-> withdraw_out_q[p][m] || recover_q[p][m]);
      end
    end
  end

endmodule
