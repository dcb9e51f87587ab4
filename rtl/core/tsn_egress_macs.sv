module tsn_egress_macs #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned WireW = 16,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NQ = tsn_pkg::num_queues(Cfg),
    localparam int unsigned NC = tsn_pkg::num_sources(Cfg),
    localparam int unsigned CtxIdxW = $clog2(NC),
    localparam int unsigned BeatCountW = tsn_egress_pkg::BeatCountW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // port state, registered by the scheduler
    input logic [NP-1:0]      down,
    input logic [NP-1:0]      clear,
    input logic [NP-1:0]      active,
    input logic [NP-1:0]      can_withdraw,
    input logic [NP-1:0][1:0] started,
    input logic [NP-1:0][7:0] gate,
    input logic [NP-1:0][1:0] fits,

    // dequeue and frame information
    input logic                          deq_load,
    input logic [           CtxIdxW-1:0] deq_ctx,
    input logic                          frame_valid,
    input logic [           CtxIdxW-1:0] frame_ctx,
    input logic                          frame_flush,
    input logic [   tsn_pkg::ClassW-1:0] frame_class,
    input logic [tsn_pkg::FrameLenW-1:0] frame_length,
    input logic [        BeatCountW-1:0] frame_beats,
    input logic [             WireW-1:0] frame_wire,
    input logic [             WireW-1:0] frame_frag,

    // editor, transmitters and copies
    input logic                                             tx_valid,
    input logic                [tsn_pkg::ContextW-1:0]      tx_context,
    input logic                                             tx_sof,
    input logic                                             fin_valid,
    input logic                [tsn_pkg::ContextW-1:0]      fin_context,
    input logic                                             fin_sof_written,
    input logic                [               NP-1:0][1:0] tx_report_valid,
    input tsn_pkg::tx_report_e [               NP-1:0][1:0] tx_report,
    input logic                                             requeue_valid,
    input logic                                             requeue_ready,
    input logic                [  tsn_pkg::QueueW-1:0]      requeue_queue,
    input logic                [               NC-1:0]      copy_holding,
    input logic                [               NC-1:0]      ctx_idle,

    // permits, withdrawals and resumes to the MACs
    output logic [NP-1:0][1:0] tx_permit,
    output logic [NP-1:0][1:0] tx_withdraw,
    output logic [NP-1:0][1:0] tx_resume,

    // head frame of each MAC, for the permit timing
    output logic [NP-1:0][1:0]                         head_waiting,
    output logic [NP-1:0][1:0]                         head_ready,
    output logic [NP-1:0][1:0][   tsn_pkg::ClassW-1:0] pending_class,
    output logic [NP-1:0][1:0][tsn_pkg::FrameLenW-1:0] pending_length,
    output logic [NP-1:0][1:0]                         permit_issue,

    // dequeue selection
    output logic [NP-1:0][1:0]            blocked,
    output logic [NP-1:0][1:0][WireW-1:0] estimate,
    output logic [NP-1:0]                 deq_busy,
    output logic [NP-1:0][1:0]            holdoff,
    output logic [NQ-1:0]                 queue_back,
    output logic [NC-1:0]                 ctx_recover,
    output logic [NP-1:0]                 pre_sending
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned CtxW = ContextW;
  localparam int unsigned AheadW = 4;
  localparam int unsigned ResumeWaitW = 4;

  // beats the transmit MAC waits for before it starts a frame, from the depth of its TX FIFO
  typedef logic [NP-1:0][BeatCountW-1:0] start_beats_t;

  function automatic start_beats_t start_table();
    start_beats_t beats;
    for (int unsigned port = 0; port < NP; port++) begin
      beats[port] = BeatCountW'(tx_start_beats((port < Cfg.num_xg || port >= NL) ? 16 : 8));
    end
    return beats;
  endfunction

  localparam start_beats_t StartBeats = start_table();

  logic [NP-1:0][1:0] pending_q, pending_d;
  logic [NP-1:0][1:0] pending_sof_q, pending_sof_d;
  logic [NP-1:0][1:0][ClassW-1:0] pending_class_q, pending_class_d;
  logic [NP-1:0][1:0][FrameLenW-1:0] pending_length_q, pending_length_d;
  logic [NP-1:0][1:0][BeatCountW-1:0] pending_beats_q, pending_beats_d;
  logic [NP-1:0][1:0][BeatCountW-1:0] written_q, written_d;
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
  logic [NP-1:0][1:0][WireW-1:0] est_q, est_d;
  logic [NP-1:0][1:0][WireW-1:0] est_add_q, est_add_d;
  logic [NP-1:0] deq_busy_q, deq_busy_d;
  logic [NP-1:0][1:0] holdoff_q, holdoff_d;

  int unsigned frame_port;
  int unsigned frame_mac;

  assign frame_port = ctx_port(32'(frame_ctx));
  assign frame_mac  = ctx_mac(32'(frame_ctx));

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

  // next state
  logic [PortW-1:0] fin_port;
  logic fin_mac;

  always_comb begin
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

    for (int unsigned p = 0; p < NP; p++) begin
      if (holdoff_q[p] != '0) begin
        holdoff_d[p] = holdoff_q[p] - 2'd1;
      end
    end

    // dequeue issued
    if (deq_load) begin
      deq_busy_d[ctx_port(32'(deq_ctx))] = 1'b1;
    end

    // frame ready to read
    if (frame_valid) begin
      deq_busy_d[frame_port] = 1'b0;
      holdoff_d[frame_port]  = 2'd2;
      if (!frame_flush) begin
        pending_d[frame_port][frame_mac] = 1'b1;
        pending_sof_d[frame_port][frame_mac] = 1'b0;
        pending_class_d[frame_port][frame_mac] = frame_class;
        pending_length_d[frame_port][frame_mac] = frame_length;
        pending_beats_d[frame_port][frame_mac] = frame_beats;
        pending_wire_d[frame_port][frame_mac] = frame_wire;
        window_d[frame_port][frame_mac] = 1'b0;
        est_add_d[frame_port][frame_mac] = frame_wire;
        if (frame_mac == 0) begin
          est_add_d[frame_port][1] = frame_wire;
        end else if (active[frame_port] && frame_wire > frame_frag) begin
          est_add_d[frame_port][0] = frame_frag;
        end else begin
          est_add_d[frame_port][0] = frame_wire;
        end
      end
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
    fin_port = fin_context[CtxW-1:1];
    fin_mac  = fin_context[0];
    if (fin_valid && !fin_sof_written && (32'(fin_context) < NC) &&
        pending_q[fin_port][fin_mac] && !pending_sof_q[fin_port][fin_mac]) begin
      pending_d[fin_port][fin_mac] = 1'b0;
    end
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        if (started[p][m] && tokens_d[p][m] != '0) begin
          tokens_d[p][m] = tokens_d[p][m] - 2'd1;
        end
        if (pending_q[p][m] && pending_sof_q[p][m] && (tokens_q[p][m] == '0) && !down[p] &&
            !clear[p] && !withdraw_out_q[p][m] && !recover_q[p][m] && fits[p][m] && start_allowed(
                gate[p][pending_class_q[p][m]]
            )) begin
          permit_d[p][m]  = 1'b1;
          pending_d[p][m] = 1'b0;
          tokens_d[p][m]  = tokens_d[p][m] + 2'd1;
        end

        // withdrawal: the window of the frame waiting for its permit has closed. It waits for
        // the permits already sent to be used, so the MAC applies it to this frame, and no
        // permit follows until the MAC reports the frame withdrawn.
        if (pending_q[p][m] && gate[p][pending_class_q[p][m]]) begin
          window_d[p][m] = 1'b1;
        end
        if (can_withdraw[p] && pending_q[p][m] && pending_sof_q[p][m] && window_q[p][m] &&
            !gate[p][pending_class_q[p][m]] && (tokens_q[p][m] == '0) &&
            !withdraw_out_q[p][m] && !back_q[p][m] && !recover_q[p][m] && !down[p] &&
            !clear[p]) begin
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
        if (p < NL && recover_q[p][m] && !copy_holding[2*p+m] && ctx_idle[2*p+m] &&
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
            requeue_queue == QueueW'({PortW'(p), back_class_q[p][m]})) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
    end else begin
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
      tx_permit[NL][1] <= 1'b0;
      tx_withdraw[NL] <= '0;
      tx_resume[NL] <= '0;
    end
  end

  // New frames wait until the resume pulse has reached the MAC, which would otherwise withdraw
  // them as well. The wait of 15 cycles exceeds the pulse crossing into the slowest port clock.
  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        blocked[p][m] = pending_q[p][m] || recover_q[p][m] || resume_wait_q[p][m] != '0;
        head_waiting[p][m] = pending_q[p][m] && pending_sof_q[p][m];
        head_ready[p][m] = (written_q[p][m] >= pending_beats_q[p][m]) ||
            (written_q[p][m] >= StartBeats[p]);
      end
    end
    for (int unsigned c = 0; c < NC; c++) begin
      ctx_recover[c] = recover_q[ctx_port(c)][ctx_mac(c)];
    end
  end

  // a queue whose withdrawn copy has not yet returned to its head is not dequeued, so that no
  // copy behind it leaves first
  always_comb begin
    queue_back = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        if (back_q[p][m]) begin
          queue_back[p*NumClasses+32'(back_class_q[p][m])] = 1'b1;
        end
      end
    end
  end

  assign pending_class = pending_class_q;
  assign pending_length = pending_length_q;
  assign permit_issue = permit_d;
  assign estimate = est_q;
  assign deq_busy = deq_busy_q;
  assign holdoff = holdoff_q;

  // Preemptable frames started and not yet reported. A report counts while a permitted frame is
  // unreported, because only a started frame is reported then. The count is a difference, so a
  // report that overtakes its start in the crossings leaves it nonzero only until the start.
  localparam int unsigned SendingW = 3;

  logic [NP-1:0][SendingW-1:0] sending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (p >= NL || down[p] || (recover_q[p][1] && !recover_d[p][1])) begin
          sending_q[p] <= '0;
        end else begin
          sending_q[p] <= sending_q[p] + SendingW'(started[p][1]) -
              SendingW'(tx_report_valid[p][1] && ahead_q[p][1] != '0);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      pre_sending[p] = sending_q[p] != '0;
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_check
    for (genvar m = 0; m < 2; m++) begin : g_mac
      assert property (@(posedge clk) disable iff (!rst_n) !(permit_d[p][m] && withdraw_d[p][m]));
      assert property (@(posedge clk) disable iff (!rst_n)
                       withdraw_d[p][m] |-> tokens_q[p][m] == '0 && !withdraw_out_q[p][m]);

      // what the closed-gate proof of the permit unit takes from the scheduler
      assert property (@(posedge clk) disable iff (!rst_n)
                       permit_d[p][m] |-> gate[p][pending_class_q[p][m]]);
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
