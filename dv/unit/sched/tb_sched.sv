module tb_sched;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgFull;
  localparam int NP = num_ports(Cfg);
  localparam int NQ = num_queues(Cfg);
  localparam int NumXg = Cfg.num_xg;
  localparam real CycleNs = 1.876;
  localparam int WatchdogCycles = 3_000_000;
  localparam int FastPort = 0;
  localparam int SlowPort = NumXg;

  // values the specification gives for the guard band and the hold
  localparam int HeadBytes = 8;
  localparam int MarginReset = 16;
  localparam int LeadReset = 160;
  localparam int StageFast = 15;
  localparam int StageSlow = 2;
  localparam int SlackFast = 640;
  localparam int SlackSlow = 64;
  localparam int FragBytes = 148;
  localparam int ExpressLagFast = 30;
  localparam int ExpressLagSlow = 4;

  // queue-head test of copies too long for their windows
  localparam int OpenLossNs = 19;
  localparam int SduOverhead = 16;
  localparam int ResumeBytes = 24;
  localparam int HostPort = NP - 1;
  localparam int NoLimit = 1 << 30;

  int errors;
  int cycle;

  task automatic fail(input string msg);
    $display("FAIL %s at cycle %0d", msg, cycle);
    errors++;
    if (errors > 20) $finish;
  endtask

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #938 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // design under test
  logic [NP-1:0][7:0] gate;
  logic [NP-1:0][7:0][15:0] gate_left;
  logic [NP-1:0][7:0][15:0] gate_opens;
  logic [NP-1:0] gate_hold;
  logic [NP-1:0][7:0] preempt;
  logic [NP-1:0] active;
  logic [NP-1:0][7:0] margin;
  logic [NP-1:0][9:0] hold_lead;
  logic [NP-1:0][1:0] pending;
  logic [NP-1:0][1:0][ClassW-1:0] pending_class;
  logic [NP-1:0][1:0][FrameLenW-1:0] pending_length;
  logic [NP-1:0][1:0] pending_ready;
  logic [NP-1:0][1:0] started;
  logic [NP-1:0][1:0] granted;
  logic [NP-1:0][1:0] fits;
  logic [NP-1:0][7:0] opens_soon;
  logic [NP-1:0] hold;
  logic [NQ-1:0] nonempty;
  logic [NP-1:0][1:0] shaper_enable;
  logic [NP-1:0][1:0][ClassW-1:0] shaper_class;
  logic [NP-1:0][1:0][19:0] idle_slope;
  logic [NP-1:0][1:0][19:0] send_slope;
  logic [NP-1:0][1:0][15:0] hi_credit;
  logic [NP-1:0][1:0][15:0] lo_credit;
  logic [NP-1:0][1:0][33:0] credit;
  logic [NP-1:0][7:0] shaper_ok;
  logic sent_valid;
  logic [PortW-1:0] sent_port;
  logic [ClassW-1:0] sent_class;
  logic [15:0] sent_wire;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  logic [NP-1:0] pre_open;
  logic [NP-1:0][7:0] gate_mii;
  logic [NP-1:0] pre_sending;

  tsn_egress_permit #(
      .Cfg(Cfg)
  ) u_permit (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate          (gate),
      .gate_mii      (gate_mii),
      .gate_left     (gate_left),
      .gate_opens    (gate_opens),
      .gate_hold     (gate_hold),
      .preempt       (preempt),
      .active        (active),
      .pre_sending   (pre_sending),
      .margin        (margin),
      .hold_lead     (hold_lead),
      .pending       (pending),
      .pending_class (pending_class),
      .pending_length(pending_length),
      .pending_ready (pending_ready),
      .started       (started),
      .granted       (granted),
      .revoke        ('0),
      .fits          (fits),
      .opens_soon    (opens_soon),
      .hold          (hold),
      .pre_open      (pre_open)
  );

  tsn_egress_shaper #(
      .Cfg(Cfg)
  ) u_shaper (
      .clk         (clk),
      .rst_n       (rst_n),
      .nonempty    (nonempty),
      .gate        (gate),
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
      .credit      (credit),
      .shaper_ok   (shaper_ok)
  );

  tsn_egress_sched_cfg #(
      .Cfg(Cfg)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp),
      .shaper_enable(shaper_enable),
      .shaper_class (shaper_class),
      .idle_slope   (idle_slope),
      .send_slope   (send_slope),
      .hi_credit    (hi_credit),
      .lo_credit    (lo_credit),
      .credit       (credit),
      .margin       (margin),
      .hold_lead    (hold_lead),
      .max_sdu      (max_sdu)
  );

  // copies judged at the queue head
  tsn_gate_pkg::gate_window_t [NP-1:0] window;
  logic [NP-1:0][7:0][15:0] max_sdu;
  logic judge_valid;
  logic [$clog2(num_sources(Cfg))-1:0] judge_ctx;
  logic [ClassW-1:0] judge_class;
  logic [FrameLenW-1:0] judge_length;
  logic too_long;

  tsn_egress_overrun #(
      .Cfg(Cfg)
  ) u_overrun (
      .clk         (clk),
      .rst_n       (rst_n),
      .window      (window),
      .max_sdu     (max_sdu),
      .margin      (margin),
      .hold_lead   (hold_lead),
      .preempt     (preempt),
      .active      (active),
      .judge_valid (judge_valid),
      .judge_ctx   (judge_ctx),
      .judge_class (judge_class),
      .judge_length(judge_length),
      .too_long    (too_long)
  );

  // dequeue selection, MAC state and copy list of the scheduler
  localparam int NC = num_sources(Cfg);
  localparam int CtxIdxW = $clog2(NC);
  localparam int DeqLatency = 3;
  localparam int ReportDelay = 10;
  localparam int ListPort = FastPort;
  localparam int ListMac = 1;
  localparam int ListClass = 3;
  localparam int ListWire = 100;

  logic [NQ-1:0] deq_nonempty;
  logic [NP-1:0][7:0] deq_gate;
  logic [NP-1:0][7:0] deq_preempt;
  logic deq_valid;
  deq_req_t deq_request;
  logic deq_rsp_valid;
  logic deq_load;
  logic [CtxIdxW-1:0] deq_load_ctx;
  logic deq_load_flush;
  logic [ClassW-1:0] deq_load_class;
  logic deq_head_valid;
  logic [CtxIdxW-1:0] deq_head_ctx;
  logic [NC-1:0] ctx_reading;
  logic [NC-1:0] ctx_idle;
  logic [NC-1:0] ctx_recover;
  logic [NC-1:0] copy_room;
  logic [NC-1:0] copy_holding;
  logic [NP-1:0][1:0] mac_blocked;
  logic [NP-1:0][1:0][15:0] mac_estimate;
  logic [NP-1:0] mac_deq_busy;
  logic [NP-1:0][1:0] mac_holdoff;
  logic [NQ-1:0] queue_back;
  logic [NP-1:0][1:0] mac_started;
  logic [NP-1:0][1:0] mac_fits;
  logic [NP-1:0][1:0] mac_permit;
  logic [NP-1:0][1:0] mac_withdraw;
  logic [NP-1:0][1:0] mac_resume;
  logic [NP-1:0][1:0] mac_head_waiting;
  logic [NP-1:0][1:0] mac_head_ready;
  logic [NP-1:0][1:0][ClassW-1:0] mac_pending_class;
  logic [NP-1:0][1:0][FrameLenW-1:0] mac_pending_length;
  logic [NP-1:0][1:0] mac_permit_issue;
  logic [NP-1:0] mac_pre_sending;
  logic frame_valid;
  logic [CtxIdxW-1:0] frame_ctx;
  logic [ClassW-1:0] frame_class;
  logic [CopyIdW-1:0] frame_copy;
  logic data_valid;
  logic [CtxIdxW-1:0] data_ctx;
  logic read_done_valid;
  logic [CtxIdxW-1:0] read_done_ctx;
  logic fin_valid;
  logic [CtxIdxW-1:0] fin_ctx;
  logic [NP-1:0][1:0] report_valid;
  tx_report_e [NP-1:0][1:0] report;
  logic release_valid;
  release_req_t release_req;
  logic requeue_valid;
  release_req_t requeue_req;

  assign ctx_idle = ~ctx_reading;

  tsn_egress_select #(
      .Cfg(Cfg)
  ) u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .nonempty     (deq_nonempty),
      .gate         (deq_gate),
      .shaper       ('1),
      .preempt      (deq_preempt),
      .down         ('0),
      .pending      (mac_blocked),
      .estimate     (mac_estimate),
      .busy         (mac_deq_busy),
      .holdoff      (mac_holdoff),
      .idle         (ctx_idle & copy_room),
      .flush_due    ('0),
      .recover      (ctx_recover),
      .deq_valid    (deq_valid),
      .deq_ready    (1'b1),
      .deq_req      (deq_request),
      .deq_rsp_valid(deq_rsp_valid),
      .load         (deq_load),
      .load_ctx     (deq_load_ctx),
      .load_flush   (deq_load_flush),
      .load_class   (deq_load_class),
      .head_valid   (deq_head_valid),
      .head_ctx     (deq_head_ctx)
  );

  tsn_egress_macs #(
      .Cfg(Cfg)
  ) u_macs (
      .clk            (clk),
      .rst_n          (rst_n),
      .down           ('0),
      .clear          ('0),
      .active         ('0),
      .can_withdraw   ({1'b0, {(NP - 1) {1'b1}}}),
      .started        (mac_started),
      .gate           (deq_gate),
      .fits           (mac_fits),
      .deq_load       (deq_load),
      .deq_ctx        (deq_load_ctx),
      .frame_valid    (frame_valid),
      .frame_ctx      (frame_ctx),
      .frame_flush    (1'b0),
      .frame_class    (frame_class),
      .frame_length   (FrameLenW'(200)),
      .frame_beats    ('1),
      .frame_wire     (16'(ListWire)),
      .frame_frag     (16'(ListWire)),
      .tx_valid       (fin_valid),
      .tx_context     (ContextW'(fin_ctx)),
      .tx_sof         (1'b1),
      .fin_valid      (fin_valid),
      .fin_context    (ContextW'(fin_ctx)),
      .fin_sof_written(1'b1),
      .tx_report_valid(report_valid),
      .tx_report      (report),
      .requeue_valid  (requeue_valid),
      .requeue_ready  (1'b1),
      .requeue_queue  (requeue_req.queue),
      .copy_holding   (copy_holding),
      .ctx_idle       (ctx_idle),
      .tx_permit      (mac_permit),
      .tx_withdraw    (mac_withdraw),
      .tx_resume      (mac_resume),
      .head_waiting   (mac_head_waiting),
      .head_ready     (mac_head_ready),
      .pending_class  (mac_pending_class),
      .pending_length (mac_pending_length),
      .permit_issue   (mac_permit_issue),
      .blocked        (mac_blocked),
      .estimate       (mac_estimate),
      .deq_busy       (mac_deq_busy),
      .holdoff        (mac_holdoff),
      .queue_back     (queue_back),
      .ctx_recover    (ctx_recover),
      .pre_sending    (mac_pre_sending)
  );

  tsn_egress_copies #(
      .Cfg(Cfg)
  ) u_copies (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (frame_valid),
      .load_ctx       (frame_ctx),
      .load_copy      (frame_copy),
      .load_class     (frame_class),
      .load_head      ('0),
      .load_cells     (4'd1),
      .load_copies    (4'd1),
      .data_valid     (data_valid),
      .data_ctx       (data_ctx),
      .read_done_valid(read_done_valid),
      .read_done_ctx  (read_done_ctx),
      .fin_valid      (fin_valid),
      .fin_ctx        (fin_ctx),
      .fin_sof_written(1'b1),
      .sof_valid      (fin_valid),
      .sof_ctx        (fin_ctx),
      .report_valid   (report_valid),
      .report         (report),
      .lost           ('0),
      .release_valid  (release_valid),
      .release_ready  (1'b1),
      .release_req    (release_req),
      .requeue_valid  (requeue_valid),
      .requeue_ready  (1'b1),
      .requeue_req    (requeue_req),
      .recover        (ctx_recover),
      .idle           (ctx_idle),
      .room           (copy_room),
      .holding        (copy_holding)
  );

  // Queue model of the buffer manager. A dequeue is served ahead of a return to the same queue in
  // one cycle, as the buffer manager does while an enqueue holds the next pointer write port.
  int queue_copies[NQ][$];
  int released[$];
  bit mac_recovering;
  bit abandon_armed;

  task automatic report_pulse(input tx_report_e kind);
    @(negedge clk);
    report_valid[ListPort][ListMac] = 1'b1;
    report[ListPort][ListMac] = kind;
    @(negedge clk);
    report_valid[ListPort][ListMac] = 1'b0;
  endtask

  // dequeue response, read, editor and TX FIFO write of one copy
  task automatic copy_flow(input int queue, input int copy);
    int port;
    int target;
    port   = queue / 8;
    target = 2 * port + int'(deq_preempt[port][queue%8]);
    // dequeue response
    repeat (DeqLatency) @(negedge clk);
    deq_rsp_valid = 1'b1;
    if (!deq_head_valid || int'(deq_head_ctx) != target) begin
      fail($sformatf("dequeue response of copy %0d not for context %0d", copy, target));
    end
    @(negedge clk);
    deq_rsp_valid = 1'b0;

    // frame record and cell read
    frame_valid = 1'b1;
    frame_ctx = CtxIdxW'(target);
    frame_class = ClassW'(queue % 8);
    frame_copy = CopyIdW'(copy);
    @(negedge clk);
    frame_valid = 1'b0;
    data_valid = 1'b1;
    data_ctx = CtxIdxW'(target);
    @(negedge clk);
    data_valid = 1'b0;
    read_done_valid = 1'b1;
    read_done_ctx = CtxIdxW'(target);
    @(negedge clk);
    read_done_valid = 1'b0;
    ctx_reading[target] = 1'b0;

    // editor finished, first beat in the TX FIFO
    @(negedge clk);
    fin_valid = 1'b1;
    fin_ctx   = CtxIdxW'(target);
    @(negedge clk);
    fin_valid = 1'b0;

    // the MAC withdraws every frame written while it recovers
    if (mac_recovering && target == 2 * ListPort + ListMac) begin
      repeat (3) @(negedge clk);
      report_pulse(ReportWithdrawn);
    end
  endtask

  task automatic mac_send();
    bit abandon;
    abandon = abandon_armed;
    repeat (2) @(negedge clk);
    mac_started[ListPort][ListMac] = 1'b1;
    @(negedge clk);
    mac_started[ListPort][ListMac] = 1'b0;
    if (!abandon) begin
      repeat (ReportDelay) @(negedge clk);
      report_pulse(ReportSent);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (deq_valid) begin
        int queue;
        int copy;
        queue = int'(deq_request.queue);
        if (queue_copies[queue].size() == 0) begin
          fail($sformatf("dequeue from empty queue %0d", queue));
        end else begin
          copy = queue_copies[queue].pop_front();
          fork
            copy_flow(queue, copy);
          join_none
        end
      end
      if (requeue_valid) begin
        int queue;
        int copy;
        queue = int'(requeue_req.queue);
        copy  = int'(requeue_req.copy);
        if (queue_copies[queue].size() != 0 && copy > queue_copies[queue][0]) begin
          fail($sformatf("copy %0d returned ahead of copy %0d in queue %0d", copy,
                         queue_copies[queue][0], queue));
        end
        queue_copies[queue].push_front(copy);
      end
      if (release_valid) begin
        released.push_back(int'(release_req.copy));
      end
      if (deq_load) begin
        ctx_reading[deq_load_ctx] <= 1'b1;
      end
      if (mac_permit[ListPort][ListMac]) begin
        fork
          mac_send();
        join_none
      end
      if (mac_resume[ListPort][ListMac]) begin
        mac_recovering = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      deq_nonempty[q] = queue_copies[q].size() != 0 && !queue_back[q];
    end
  end

  // gate windows in ns of testbench time, one per class; manual leaves the gate inputs alone
  real open_ns [NP][8];
  real close_ns[NP][8];
  bit  manual;

  function automatic real now_ns();
    return real'(cycle) * CycleNs;
  endfunction

  function automatic logic [15:0] clip_ns(input real ns);
    if (ns >= 65535.0) return 16'hFFFF;
    if (ns <= 0.0) return 16'h0;
    return 16'($floor(ns));
  endfunction

  always @(negedge clk) begin
    if (!manual) begin
      for (int p = 0; p < NP; p++) begin
        for (int k = 0; k < 8; k++) begin
          real t;
          t = now_ns();
          gate[p][k] = (t >= open_ns[p][k]) && (t < close_ns[p][k]);
          gate_left[p][k] = gate[p][k] ? clip_ns(close_ns[p][k] - t) : 16'h0;
          gate_opens[p][k] = (t < open_ns[p][k]) ?
              clip_ns(open_ns[p][k] - t) : (gate[p][k] ? 16'h0 : 16'hFFFF);
        end
      end
    end
  end

  function automatic bit fast_port(input int p);
    return p < NumXg;
  endfunction

  // byte times on the wire_cycles per ns
  function automatic real byte_rate(input int p);
    return fast_port(p) ? 1.25 : 0.125;
  endfunction

  class test_set;

    task automatic step(input int n = 1);
      repeat (n) @(negedge clk);
      #2;
    endtask

    task automatic tbl_access(input bit write, input int table_sel, input int index,
                              input logic [127:0] wdata, output logic [127:0] rdata);
      @(negedge clk);
      #2;
      tbl_req = '0;
      tbl_req.valid = 1'b1;
      tbl_req.write = write;
      tbl_req.table_sel = 4'(table_sel);
      tbl_req.index = 16'(index);
      tbl_req.wdata = wdata;
      @(negedge clk);
      #2;
      tbl_req = '0;
      if (!tbl_rsp.valid || tbl_rsp.error)
        fail($sformatf("table access %0d/%0d", table_sel, index));
      rdata = tbl_rsp.rdata;
    endtask

    task automatic set_port(input int p, input int margin_bytes, input int lead_bytes);
      logic [127:0] d;
      d = '0;
      d[7:0] = 8'(margin_bytes);
      d[25:16] = 10'(lead_bytes);
      tbl_access(1, 2, p, d, d);
    endtask

    task automatic set_shaper(input int p, input int s, input bit en, input int k, input int idle,
                              input int send, input int hi, input int lo);
      logic [127:0] d;
      d = '0;
      d[0] = en;
      d[3:1] = 3'(k);
      d[23:4] = 20'(idle);
      d[43:24] = 20'(send);
      d[59:44] = 16'(hi);
      d[75:60] = 16'(lo);
      tbl_access(1, 1, 2 * p + s, d, d);
    endtask

    task automatic read_credit(input int p, input int s, output real bytes);
      logic [127:0] d;
      logic signed [33:0] c;
      tbl_access(0, 1, 2 * p + s, '0, d);
      c = d[127:94];
      bytes = real'(c) / 65536.0;
    endtask

    task automatic quiet();
      manual = 1'b0;
      for (int p = 0; p < NP; p++) begin
        for (int k = 0; k < 8; k++) begin
          open_ns[p][k]  = 0.0;
          close_ns[p][k] = 1.0e12;
        end
      end
      pending = '0;
      pending_ready = '1;
      started = '0;
      granted = '0;
      active = '0;
      preempt = '0;
      gate_hold = '0;
      step(1);
    endtask

    function automatic int need_bytes(input int p, input int len, input int margin_bytes,
                                      input bit ready);
      int n;
      n = len + HeadBytes + margin_bytes + (fast_port(p) ? StageFast : StageSlow);
      if (!ready) n += fast_port(p) ? SlackFast : SlackSlow;
      return n;
    endfunction

    // smallest time left, in whole ns, whose byte time covers n bytes
    function automatic int ns_for(input int p, input int n);
      if (fast_port(p)) return (4 * n + 4) / 5;
      return 8 * n;
    endfunction

    // a head frame is offered with a fixed time left; fits must settle to the expected value
    task automatic offer(input int p, input int m, input int k, input int len, input bit ready,
                         input int left, input bit expect_fit, input string what);
      int seen;
      manual = 1'b1;
      gate[p] = '1;
      gate_left[p][k] = 16'(left);
      pending[p][m] = 1'b1;
      pending_class[p][m] = 3'(k);
      pending_length[p][m] = 11'(len);
      pending_ready[p][m] = ready;
      step(10);
      seen = 0;
      for (int i = 0; i < 20; i++) begin
        seen += fits[p][m];
        step(1);
      end
      if (expect_fit && seen != 20) fail($sformatf("%s: no permit with %0d ns left", what, left));
      if (!expect_fit && seen != 0) fail($sformatf("%s: permit with %0d ns left", what, left));
      pending[p][m] = 1'b0;
      step(4);
    endtask

    // just fits and just misses, at 10G and 1G, with and without the first cells written
    task automatic test_guard_band();
      int lengths[4] = '{64, 65, 1000, 1522};
      quiet();
      set_port(SlowPort, 40, LeadReset);
      foreach (lengths[i]) begin
        for (int r = 0; r < 2; r++) begin
          int n;
          int left;
          n = need_bytes(FastPort, lengths[i], MarginReset, r == 1);
          left = ns_for(FastPort, n);
          offer(FastPort, 0, 7, lengths[i], r == 1, left, 1, $sformatf("10G %0d fits", lengths[i]));
          offer(FastPort, 0, 7, lengths[i], r == 1, left - 1, 0, $sformatf(
                "10G %0d misses", lengths[i]));
          n = need_bytes(SlowPort, lengths[i], 40, r == 1);
          left = ns_for(SlowPort, n);
          offer(SlowPort, 1, 3, lengths[i], r == 1, left, 1, $sformatf("1G %0d fits", lengths[i]));
          offer(SlowPort, 1, 3, lengths[i], r == 1, left - 1, 0, $sformatf(
                "1G %0d misses", lengths[i]));
        end
      end
      set_port(SlowPort, MarginReset, LeadReset);
      $display("guard band: %0d boundary cases checked", 32);
    endtask

    // an express frame waits only for the next fragment boundary of a preemptable frame
    task automatic test_express_estimate();
      int n;
      int left;
      for (int a = 0; a < 2; a++) begin
        quiet();
        active[FastPort] = 1'(a);
        preempt[FastPort][1] = 1'b1;
        pending[FastPort][1] = 1'b1;
        pending_class[FastPort][1] = 3'd1;
        pending_length[FastPort][1] = 11'd1522;
        step(8);
        if (!fits[FastPort][1]) fail("long preemptable frame without permit");
        granted[FastPort][1] = 1'b1;
        step(1);
        granted[FastPort][1] = 1'b0;
        pending[FastPort][1] = 1'b0;
        step(2);
        started[FastPort][1] = 1'b1;
        step(1);
        started[FastPort][1] = 1'b0;
        n = FragBytes + need_bytes(FastPort, 64, MarginReset, 1);
        left = ns_for(FastPort, n);
        offer(FastPort, 0, 7, 64, 1, left, a == 1,
              a == 1 ? "express behind fragment" : "express behind whole frame");
      end
      quiet();
      $display("express estimate: fragment bound checked with and without active preemption");
    endtask

    // hold rises a lead ahead of an express window and falls once it is open
    task automatic test_hold();
      int leads[2] = '{LeadReset, 400};
      int ports[2] = '{FastPort, SlowPort};
      foreach (ports[i]) begin
        foreach (leads[j]) begin
          int  p;
          real lead_ns;
          real rise;
          p = ports[i];
          quiet();
          set_port(p, MarginReset, leads[j]);
          // the lead counts back from the first express byte, which comes the lag after the open
          lead_ns = real'(leads[j] - (fast_port(p) ? ExpressLagFast : ExpressLagSlow)) / byte_rate(p);
          preempt[p] = 8'h7F;
          active[p] = 1'b1;
          open_ns[p][7] = now_ns() + lead_ns + 2000.0;
          close_ns[p][7] = open_ns[p][7] + 500.0;
          rise = -1.0;
          while (now_ns() < open_ns[p][7] + 50.0) begin
            step(1);
            if (hold[p] && rise < 0.0) rise = open_ns[p][7] - now_ns();
          end
          // three core cycles of pipeline after the time is seen
          if (rise > lead_ns + (fast_port(
                  p
              ) ? 1.0 : 9.0) || rise < lead_ns - 4.0 * CycleNs - 2.0) begin
            fail($sformatf(
                 "hold port %0d lead %0d rose %.1f ns ahead, expected %.1f",
                 p,
                 leads[j],
                 rise,
                 lead_ns
                 ));
          end
          if (hold[p]) fail("hold still asserted in the express window");
          // no hold without active preemption
          active[p] = 1'b0;
          open_ns[p][7] = now_ns() + 1000.0;
          close_ns[p][7] = open_ns[p][7] + 500.0;
          while (now_ns() < open_ns[p][7] + 50.0) begin
            step(1);
            if (hold[p]) fail("hold without active preemption");
          end
          $display("hold port %0d lead %0d bytes: asserted %.1f ns ahead of the window", p,
                   leads[j], rise);
        end
        set_port(ports[i], MarginReset, LeadReset);
      end

      // the gate engine's request passes straight through
      quiet();
      gate_hold[SlowPort] = 1'b1;
      step(2);
      if (!hold[SlowPort]) fail("set-and-hold request not passed");
      gate_hold[SlowPort] = 1'b0;
      step(2);
      if (hold[SlowPort]) fail("set-and-hold release not passed");
      $display("hold: set-and-hold request passed through");
    endtask

    // hold before the preemptable class in transmission closes, only if its remainder would cross
    // the gate of the preemptable class in transmission, one cycle behind the states sent to the
    // MAC, and open while no preemptable frame is in transmission
    // longest egress length kept by one usable time, from the rule of the specification; below
    // zero when no copy is kept, NoLimit when the time sets no limit
    function automatic int keep_length(input int p, input int usable, input int margin_bytes,
                                       input int extra);
      int t;
      int b;
      if (usable == 0 || usable == 65535) return NoLimit;
      t = (usable > OpenLossNs) ? usable - OpenLossNs : 0;
      b = (p >= NumXg && p < HostPort) ? t / 8 : t + t / 4;
      return b - HeadBytes - margin_bytes - ((p >= NumXg && p < HostPort) ? StageSlow : StageFast)
          - extra;
    endfunction

    function automatic bit model_too_long(input int p, input int k, input int len,
                                          input int margin_bytes, input int lead_bytes,
                                          input int sdu);
      bit pre_on;
      bit oper_fail;
      bit admin_fail;
      int keep;
      pre_on = preempt[p][k] && active[p];
      keep = keep_length(p, window[p].oper.usable[k], margin_bytes, 0);
      oper_fail = len > keep;
      keep = keep_length(p, window[p].oper.preempt[k], margin_bytes, lead_bytes + ResumeBytes);
      oper_fail |= pre_on && len > keep;
      keep = keep_length(p, window[p].admin.usable[k], margin_bytes, 0);
      admin_fail = len > keep;
      keep = keep_length(p, window[p].admin.preempt[k], margin_bytes, lead_bytes + ResumeBytes);
      admin_fail |= pre_on && len > keep;
      if (sdu != 0 && len - SduOverhead > sdu) return 1'b1;
      if (!window[p].oper.valid) return 1'b0;
      if (window[p].pending) return oper_fail && window[p].admin.valid && admin_fail;
      return oper_fail;
    endfunction

    task automatic judge(input int p, input int k, input int len, output bit verdict);
      @(negedge clk);
      #2;
      judge_valid = 1'b1;
      judge_ctx = 2 * p;
      judge_class = 3'(k);
      judge_length = 11'(len);
      @(negedge clk);
      #2;
      judge_valid = 1'b0;
      verdict = too_long;
    endtask

    // random windows, lists, margins and maximum SDUs against the model, then the boundary of
    // the rule against the permit unit itself
    task automatic test_too_long();
      int checks;
      int discards;
      int sdu[NP][8];
      int margins[NP];
      int leads[NP];
      int ports[3];
      logic [127:0] d;
      quiet();
      ports = '{FastPort, SlowPort, HostPort};

      // maximum SDU entries read back whole, an index past the ports is refused
      for (int p = 0; p < NP; p++) begin
        d = '0;
        for (int k = 0; k < 8; k++) begin
          sdu[p][k] = ($urandom % 3 == 0) ? 0 : 46 + $urandom % 1500;
          d[16*k+:16] = 16'(sdu[p][k]);
        end
        tbl_access(1, 3, p, d, d);
        tbl_access(0, 3, p, '0, d);
        for (int k = 0; k < 8; k++) begin
          if (d[16*k+:16] != 16'(sdu[p][k])) fail($sformatf("maximum SDU %0d/%0d read back", p, k));
        end
      end
      @(negedge clk);
      #2;
      tbl_req = '0;
      tbl_req.valid = 1'b1;
      tbl_req.table_sel = 4'd3;
      tbl_req.index = 16'(NP);
      @(negedge clk);
      #2;
      tbl_req = '0;
      if (!tbl_rsp.valid || !tbl_rsp.error) fail("maximum SDU index past the ports answered");

      checks = 0;
      discards = 0;
      for (int round = 0; round < 300; round++) begin
        foreach (ports[i]) begin
          int p;
          p = ports[i];
          margins[p] = 8 + $urandom % 40;
          leads[p] = 100 + $urandom % 300;
          set_port(p, margins[p], leads[p]);
          window[p].pending = $urandom % 3 == 0;
          window[p].oper.valid = $urandom % 5 != 0;
          window[p].admin.valid = $urandom % 4 != 0;
          preempt[p] = 8'($urandom);
          active[p] = $urandom % 2;
          for (int k = 0; k < 8; k++) begin
            int pick;
            pick = $urandom % 8;
            window[p].oper.usable[k] = (pick == 0) ? 16'd0 : (pick == 1) ? 16'hffff :
                16'(64 + $urandom % ((p >= NumXg && p < HostPort) ? 16_000 : 1_600));
            pick = $urandom % 8;
            window[p].admin.usable[k] = (pick == 0) ? 16'd0 : (pick == 1) ? 16'hffff :
                16'(64 + $urandom % ((p >= NumXg && p < HostPort) ? 16_000 : 1_600));
            window[p].oper.preempt[k] = 16'(64 + $urandom % 16_000);
            window[p].admin.preempt[k] = 16'(64 + $urandom % 16_000);
          end
        end
        step(6);
        for (int n = 0; n < 24; n++) begin
          int p;
          int k;
          int len;
          bit verdict;
          p = ports[$urandom % 3];
          k = $urandom % 8;
          len = 64 + $urandom % 1_473;
          judge(p, k, len, verdict);
          checks++;
          discards += verdict;
          if (verdict != model_too_long(p, k, len, margins[p], leads[p], sdu[p][k])) begin
            fail($sformatf("port %0d class %0d length %0d judged %0d, usable %0d/%0d", p, k, len,
                           verdict, window[p].oper.usable[k], window[p].admin.usable[k]));
          end
        end
      end

      // the longest copy kept gets its permit when the gate opens with nothing ahead, and one
      // byte more does not, with the time left that the gate unit shows at the window start
      for (int p = 0; p < NP; p++) begin
        tbl_access(1, 3, p, '0, d);
        set_port(p, MarginReset, LeadReset);
      end
      window = '0;
      active = '0;
      foreach (ports[i]) begin
        int p;
        p = ports[i];
        if (p == HostPort) continue;
        for (int k = 0; k < 4; k++) begin
          int usable;
          int keep;
          bit verdict;
          usable = (p < NumXg) ? 200 + 300 * k : 1_000 + 4_000 * k;
          window[p].oper.valid = 1'b1;
          window[p].oper.usable[2] = 16'(usable);
          step(6);
          keep = keep_length(p, usable, MarginReset, 0);
          if (keep >= 64) begin
            judge(p, 2, keep, verdict);
            if (verdict) fail($sformatf("port %0d usable %0d: length %0d discarded", p, usable, keep));
            offer(p, 0, 2, keep, 1'b1, usable - OpenLossNs, 1'b1, $sformatf(
                  "port %0d usable %0d longest kept", p, usable));
          end
          judge(p, 2, keep + 1, verdict);
          if (!verdict) fail($sformatf("port %0d usable %0d: length %0d kept", p, usable, keep + 1));
          offer(p, 0, 2, keep + 1, 1'b1, usable - OpenLossNs, 1'b0, $sformatf(
                "port %0d usable %0d shortest discarded", p, usable));
          checks += 2;
        end
      end
      window = '0;
      quiet();
      $display("too long: %0d copies judged, %0d discarded by the model and the design", checks,
               discards);
    endtask

    task automatic test_pre_open();
      int checks = 0;
      for (int p = 0; p < NP - 1; p++) begin
        quiet();
        gate_mii = '0;
        pre_sending = '0;
        step(2);
        if (pre_open != '1) fail("gate of a preemptable frame shown while none is sent");
        pending[p][1] = 1'b1;
        pending_class[p][1] = 3'(p % 8);
        pending_length[p][1] = 11'd300;
        step(8);
        if (!fits[p][1]) fail($sformatf("port %0d preemptable frame without permit", p));
        granted[p][1] = 1'b1;
        step(1);
        granted[p][1] = 1'b0;
        pending[p][1] = 1'b0;
        started[p][1] = 1'b1;
        step(1);
        started[p][1] = 1'b0;
        pre_sending[p] = 1'b1;
        for (int i = 0; i < 40; i++) begin
          logic [7:0] states;
          logic expect_open;
          states = 8'($urandom);
          gate_mii[p] = states;
          expect_open = states[p%8];
          if (pre_open[p] == expect_open && i > 0 && states[p%8] != gate_mii_last[p%8])
            fail($sformatf("port %0d gate state sent without its lag", p));
          step(1);
          if (pre_open[p] != expect_open)
            fail($sformatf("port %0d gate of class %0d sent as %0d", p, p % 8, pre_open[p]));
          if ((pre_open | NP'(1 << p)) != {NP{1'b1}}) fail("gate of another port's frame sent");
          gate_mii_last = states;
          checks++;
        end
        pre_sending[p] = 1'b0;
        gate_mii[p] = '0;
        step(1);
        if (!pre_open[p]) fail($sformatf("port %0d gate sent after its frame ended", p));
      end
      gate_mii = '1;
      $display("gate of the preemptable frame: %0d states checked", checks);
    endtask

    logic [7:0] gate_mii_last;

    task automatic test_hold_close();
      for (int c = 0; c < 2; c++) begin
        real close;
        bit  seen;
        quiet();
        preempt[FastPort] = 8'h0F;
        active[FastPort] = 1'b1;
        close = now_ns() + 1600.0;
        close_ns[FastPort][2] = close;
        pending[FastPort][1] = 1'b1;
        pending_class[FastPort][1] = 3'd2;
        pending_length[FastPort][1] = (c == 0) ? 11'd1500 : 11'd200;
        step(8);
        if (!fits[FastPort][1]) fail("preemptable frame without permit");
        granted[FastPort][1] = 1'b1;
        step(1);
        granted[FastPort][1] = 1'b0;
        pending[FastPort][1] = 1'b0;
        started[FastPort][1] = 1'b1;
        step(1);
        started[FastPort][1] = 1'b0;
        // an express frame pushes the long one past its close
        if (c == 0) begin
          pending[FastPort][0] = 1'b1;
          pending_class[FastPort][0] = 3'd7;
          pending_length[FastPort][0] = 11'd1000;
          step(8);
          if (!fits[FastPort][0]) fail("express frame without permit");
          granted[FastPort][0] = 1'b1;
          step(1);
          granted[FastPort][0] = 1'b0;
          pending[FastPort][0] = 1'b0;
          started[FastPort][0] = 1'b1;
          step(1);
          started[FastPort][0] = 1'b0;
        end
        seen = 0;
        while (now_ns() < close) begin
          step(1);
          if (hold[FastPort]) begin
            real left_bytes;
            left_bytes = (close - now_ns()) * 1.25;
            if (!seen && left_bytes > real'(LeadReset) + 10.0) begin
              fail($sformatf("close hold %.1f bytes ahead", left_bytes));
            end
            seen = 1;
          end
        end
        if (c == 0 && !seen) fail("no hold ahead of the close of a pushed back preemptable frame");
        if (c == 1 && seen) fail("hold ahead of the close for a frame that ends before it");
      end
      quiet();
      $display("hold before close: pushed back remainder held, short frame left alone");
    endtask

    // random windows for two classes on one MAC: every frame that starts must end in its window
    task automatic test_windows(input int p);
      int frames;
      int shortest;
      real mac_free;
      real period_start;
      int outstanding;
      int start_delay[$];
      int start_len[$];
      int start_class[$];
      int wait_cycles;
      int start_due;
      bit withdrawn;
      quiet();
      frames = 0;
      shortest = 100000;
      mac_free = 0.0;
      outstanding = 0;
      start_due = -1;
      withdrawn = 0;

      // Start from closed gates. The gates were open with no close in sight, and a gate engine
      // never brings an announced close nearer than the time it has promised.
      close_ns[p][6] = 0.0;
      close_ns[p][7] = 0.0;
      step(10);
      period_start = now_ns();
      for (int w = 0; w < 20; w++) begin
        real split;
        real period;
        period = fast_port(p) ? 4000.0 : 20000.0;
        split = period * (0.1 + 0.8 * real'($urandom_range(1000)) / 1000.0);
        open_ns[p][7] = period_start;
        close_ns[p][7] = period_start + split;
        open_ns[p][6] = period_start + split;
        close_ns[p][6] = period_start + period;
        while (now_ns() < period_start + period) begin
          // a new head frame, read slowly now and then
          if (!pending[p][0] && start_due < 0 && outstanding == 0 && !withdrawn) begin
            pending[p][0] = 1'b1;
            pending_class[p][0] = 3'($urandom_range(7, 6));
            pending_length[p][0] = 11'($urandom_range(1522, 64));
            pending_ready[p][0] = ($urandom_range(3) != 0);
            wait_cycles = 0;
          end
          withdrawn = 0;
          #1;
          granted[p][0] = pending[p][0] && fits[p][0] && gate[p][pending_class[p][0]];
          if (granted[p][0]) begin
            real start;
            real data;
            start = now_ns() + CycleNs;
            data  = pending_ready[p][0] ? start : start + real'($urandom_range(500));
            if (data > start) start = data;
            if (mac_free > start) start = mac_free;
            if (start < open_ns[p][pending_class[p][0]] ||
                start + real'(HeadBytes + 32'(pending_length[p][0])) / byte_rate(
                    p
                ) > close_ns[p][pending_class[p][0]]) begin
              fail($sformatf(
                   "port %0d class %0d frame of %0d bytes leaves its window",
                   p,
                   pending_class[p][0],
                   pending_length[p][0]
                   ));
            end
            mac_free = start + real'(HeadBytes + 12 + 32'(pending_length[p][0])) / byte_rate(p);
            // the start event reaches the core a few cycles late
            start_due = int'($ceil((start - now_ns()) / CycleNs)) + 4;
            outstanding = 1;
            frames++;
            if (32'(pending_length[p][0]) < shortest) shortest = 32'(pending_length[p][0]);
          end
          step(1);
          granted[p][0] = 1'b0;
          started[p][0] = 1'b0;
          if (outstanding != 0) pending[p][0] = 1'b0;
          if (start_due == 0) begin
            started[p][0] = 1'b1;
            outstanding   = 0;
          end
          if (start_due >= 0) start_due--;
          if (pending[p][0]) begin
            wait_cycles++;
            // The frame's own window has passed, so the core would withdraw it. The head stays
            // empty for a cycle, as it does in the scheduler.
            if (!gate[p][pending_class[p][0]] &&
                now_ns() > close_ns[p][pending_class[p][0]] - 1.0) begin
              pending[p][0] = 1'b0;
              withdrawn = 1;
            end
          end
        end
        period_start = period_start + period;
      end
      step(1);
      started = '0;
      if (frames < 20) fail($sformatf("port %0d: only %0d frames in 20 periods", p, frames));
      $display("windows port %0d: %0d frames started inside their windows", p, frames);
    endtask

    // credit-based shaper against a model with real arithmetic, one class saturated
    task automatic test_shaper_rate(input int p, input int s, input int k, input real share,
                                    input int cycles);
      real rate;
      real idle;
      real sendslope;
      real model_credit;
      int model_busy;
      int model_frames;
      real model_bytes;
      int dut_busy;
      int dut_frames;
      real dut_bytes;
      int lengths[$];
      int next_len;
      int model_len;
      quiet();
      rate = byte_rate(p) * CycleNs;
      idle = share * rate;
      sendslope = idle - rate;
      set_shaper(p, s, 1, k, int'(idle * 65536.0), int'(sendslope * 65536.0), 30000, -30000);
      nonempty = '0;
      nonempty[p*8+k] = 1'b1;
      step(4);
      model_credit = 0.0;
      model_busy = 0;
      model_frames = 0;
      model_bytes = 0.0;
      dut_busy = 0;
      dut_frames = 0;
      dut_bytes = 0.0;
      for (int i = 0; i < 4000; i++) lengths.push_back($urandom_range(1522, 64));
      next_len  = 0;
      model_len = 0;
      for (int c = 0; c < cycles; c++) begin
        int wire_cycles;
        // design: a frame is selected when the class is eligible and the MAC is free
        sent_valid = 1'b0;
        if (dut_busy == 0 && shaper_ok[p][k]) begin
          wire_cycles = int'($ceil(real'(lengths[next_len] + 20) / rate));
          sent_valid = 1'b1;
          sent_port = 4'(p);
          sent_class = 3'(k);
          sent_wire = 16'(wire_cycles);
          dut_busy = wire_cycles;
          dut_bytes += real'(lengths[next_len] + 20);
          dut_frames++;
          next_len++;
        end else if (dut_busy != 0) begin
          dut_busy--;
        end

        // model: the same frames, with credit in real numbers
        if (model_busy == 0 && model_credit >= 0.0) begin
          wire_cycles = int'($ceil(real'(lengths[model_len] + 20) / rate));
          model_busy  = wire_cycles;
          model_bytes += real'(lengths[model_len] + 20);
          model_frames++;
          model_len++;
        end
        if (model_busy > 0) begin
          model_credit += sendslope;
          model_busy--;
        end else begin
          model_credit += idle;
        end
        step(1);
      end
      sent_valid = 1'b0;
      begin
        real dut_share;
        real model_share;
        real frame_share;
        dut_share   = dut_bytes / (real'(cycles) * rate);
        model_share = model_bytes / (real'(cycles) * rate);
        // one maximum frame either way at the end of the run
        frame_share = 1542.0 / (real'(cycles) * rate);
        if (dut_bytes > model_bytes + 2.0 * 1542.0 || dut_bytes < model_bytes - 2.0 * 1542.0) begin
          fail($sformatf("shaper port %0d share %.4f, model %.4f", p, dut_share, model_share));
        end
        if (model_share > share + 0.01 + frame_share || model_share < share - 0.01 - frame_share)
        begin
          fail($sformatf("model share %.4f against idle slope share %.4f", model_share, share));
        end
        $display(
            "shaper port %0d class %0d: share %.4f, model %.4f, idle slope %.4f (%0d/%0d frames)",
            p, k, dut_share, model_share, share, dut_frames, model_frames);
      end
      nonempty = '0;
      set_shaper(p, s, 0, k, 0, 0, 0, 0);
    endtask

    // credit bounds, freeze while the gate is closed, reset once the queue empties
    task automatic test_shaper_credit();
      real rate;
      real idle;
      real c0;
      real c1;
      int  p;
      p = SlowPort;
      quiet();
      rate = byte_rate(p) * CycleNs;
      idle = 0.3 * rate;

      // a long frame of the shaper's old class still on the wire must not count for the new one
      set_shaper(p, 1, 1, 2, int'(idle * 65536.0), int'((idle - rate) * 65536.0), 500, 16'hFC18);
      sent_valid = 1'b1;
      sent_port  = 4'(p);
      sent_class = 3'd2;
      sent_wire  = 16'(int'($ceil(1542.0 / rate)));
      step(1);
      sent_valid = 1'b0;
      step(10);
      set_shaper(p, 1, 0, 2, 0, 0, 0, 0);

      set_shaper(p, 1, 1, 4, int'(idle * 65536.0), int'((idle - rate) * 65536.0), 500, 16'hFC18);
      nonempty = '0;
      nonempty[p*8+4] = 1'b1;
      // waiting behind other traffic: credit climbs to hi credit and stops
      step(int'(600.0 / idle) + 100);
      read_credit(p, 1, c0);
      if (c0 != 500.0) fail($sformatf("credit %.3f, expected hi credit 500", c0));
      if (!shaper_ok[p][4]) fail("class not eligible with positive credit");
      // three long frames: credit falls by the send slope and stops at lo credit
      sent_valid = 1'b1;
      sent_port  = 4'(p);
      sent_class = 3'd4;
      sent_wire  = 16'(int'($ceil(3.0 * 1542.0 / rate)));
      step(1);
      sent_valid = 1'b0;
      step(int'($ceil(3.0 * 1542.0 / rate)) - 100);
      read_credit(p, 1, c0);
      if (c0 != -1000.0) fail($sformatf("credit %.3f, expected lo credit -1000", c0));
      if (shaper_ok[p][4]) fail("class eligible with negative credit");
      // gate closed: frozen
      manual = 1'b1;
      gate[p][4] = 1'b0;
      step(200);
      read_credit(p, 1, c0);
      step(2000);
      read_credit(p, 1, c1);
      if (c1 != c0) fail($sformatf("credit moved from %.3f to %.3f with the gate closed", c0, c1));
      gate[p][4] = 1'b1;
      step(2000);
      read_credit(p, 1, c1);
      if (c1 < c0 + idle * 1990.0 || c1 > c0 + idle * 2020.0) begin
        fail($sformatf("credit %.3f after reopening, expected about %.3f", c1, c0 + idle * 2006.0));
      end
      // queue empty with positive credit: reset
      step(int'(1200.0 / idle));
      nonempty[p*8+4] = 1'b0;
      step(5);
      read_credit(p, 1, c1);
      if (c1 != 0.0) fail($sformatf("credit %.3f with the queue empty", c1));
      set_shaper(p, 1, 0, 4, 0, 0, 0, 0);
      manual = 1'b0;
      $display("shaper credit: hi and lo bounds, freeze and reset checked");
    endtask


    // A permitted copy is abandoned while a second copy of its class waits behind it, and the
    // class gate reopens in the cycle of the abandon report. The copies must leave in order.
    task automatic test_abandon_reopen();
      int queue;
      int waited;
      queue = ListPort * 8 + ListClass;
      deq_gate = '1;
      deq_preempt = '0;
      deq_preempt[ListPort][ListClass] = 1'b1;
      released.delete();
      abandon_armed = 1'b1;
      queue_copies[queue].push_back(1);
      waited = 0;
      while (!mac_permit[ListPort][ListMac] && waited < 200) begin
        step(1);
        waited++;
      end
      if (waited == 200) fail("abandon reopen: no permit for the first copy");

      // gate closes behind the permitted copy
      deq_gate[ListPort][ListClass] = 1'b0;
      queue_copies[queue].push_back(2);
      step(2 * ListWire);
      if (queue_copies[queue].size() != 1) fail("abandon reopen: second copy left a closed gate");

      // abandon report and reopened gate in one cycle
      deq_gate[ListPort][ListClass] = 1'b1;
      mac_recovering = 1'b1;
      abandon_armed = 1'b0;
      report_valid[ListPort][ListMac] = 1'b1;
      report[ListPort][ListMac] = ReportWithdrawn;
      step(1);
      report_valid[ListPort][ListMac] = 1'b0;

      waited = 0;
      while (released.size() < 2 && waited < 2000) begin
        step(1);
        waited++;
      end
      step(20);
      if (released.size() != 2 || released[0] != 1 || released[1] != 2) begin
        fail($sformatf("abandon reopen: copies released %p, expected 1 then 2", released));
      end
      if (queue_copies[queue].size() != 0 || ctx_recover != '0 || copy_holding != '0) begin
        fail("abandon reopen: copies left queued, held or in recovery");
      end
      deq_preempt = '0;
      $display("abandon reopen: copies released %p", released);
    endtask


    // A copy waiting for its permit is withdrawn at the close with a second copy of its class
    // queued, and the gate reopens in the cycle of the withdrawn report.
    task automatic test_withdraw_reopen();
      int queue;
      int waited;
      queue = ListPort * 8 + ListClass;
      deq_gate = '1;
      deq_preempt = '0;
      deq_preempt[ListPort][ListClass] = 1'b1;
      mac_fits[ListPort][ListMac] = 1'b0;
      released.delete();
      queue_copies[queue].push_back(3);
      queue_copies[queue].push_back(4);
      step(40);
      if (queue_copies[queue].size() != 1 || !mac_head_waiting[ListPort][ListMac]) begin
        fail("withdraw reopen: first copy not waiting for its permit");
      end

      // close, withdrawal, then the report with the gate open again
      deq_gate[ListPort][ListClass] = 1'b0;
      waited = 0;
      while (!mac_withdraw[ListPort][ListMac] && waited < 50) begin
        step(1);
        waited++;
      end
      if (waited == 50) fail("withdraw reopen: no withdrawal at the close");
      step(5);
      deq_gate[ListPort][ListClass] = 1'b1;
      mac_fits[ListPort][ListMac] = 1'b1;
      report_valid[ListPort][ListMac] = 1'b1;
      report[ListPort][ListMac] = ReportWithdrawn;
      step(1);
      report_valid[ListPort][ListMac] = 1'b0;

      waited = 0;
      while (released.size() < 2 && waited < 2000) begin
        step(1);
        waited++;
      end
      step(20);
      if (released.size() != 2 || released[0] != 3 || released[1] != 4) begin
        fail($sformatf("withdraw reopen: copies released %p, expected 3 then 4", released));
      end
      if (queue_copies[queue].size() != 0 || copy_holding != '0) begin
        fail("withdraw reopen: copies left queued or held");
      end
      deq_preempt = '0;
      $display("withdraw reopen: copies released %p", released);
    endtask

  endclass

  initial begin
    test_set t;
    errors = 0;
    cycle = 0;
    manual = 1'b0;
    rst_n = 1'b0;
    gate = '1;
    gate_left = '1;
    gate_opens = '1;
    gate_hold = '0;
    preempt = '0;
    active = '0;
    gate_mii = '1;
    pre_sending = '0;
    pending = '0;
    pending_class = '0;
    pending_length = '0;
    pending_ready = '1;
    started = '0;
    granted = '0;
    nonempty = '0;
    sent_valid = 1'b0;
    sent_port = '0;
    sent_class = '0;
    sent_wire = '0;
    tbl_req = '0;
    window = '0;
    judge_valid = 1'b0;
    judge_ctx = '0;
    judge_class = '0;
    judge_length = '0;
    deq_gate = '0;
    deq_preempt = '0;
    deq_nonempty = '0;
    deq_rsp_valid = 1'b0;
    ctx_reading = '0;
    mac_started = '0;
    mac_fits = '1;
    frame_valid = 1'b0;
    frame_ctx = '0;
    frame_class = '0;
    frame_copy = '0;
    data_valid = 1'b0;
    data_ctx = '0;
    read_done_valid = 1'b0;
    read_done_ctx = '0;
    fin_valid = 1'b0;
    fin_ctx = '0;
    report_valid = '0;
    report = tx_report_e'('0);
    mac_recovering = 1'b0;
    abandon_armed = 1'b0;
    for (int p = 0; p < NP; p++) begin
      for (int k = 0; k < 8; k++) begin
        open_ns[p][k]  = 0.0;
        close_ns[p][k] = 1.0e12;
      end
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    t = new();
    t.test_guard_band();
    t.test_express_estimate();
    t.test_hold();
    t.test_hold_close();
    t.test_windows(FastPort);
    t.test_windows(SlowPort);
    t.test_shaper_rate(FastPort, 0, 5, 0.25, 300_000);
    t.test_shaper_rate(SlowPort, 1, 2, 0.5, 400_000);
    t.test_shaper_credit();
    t.test_pre_open();
    t.test_too_long();
    t.test_abandon_reopen();
    t.test_withdraw_reopen();
    if (errors == 0) $display("PASS tb_sched");
    else $display("FAIL tb_sched: %0d errors", errors);
    $finish;
  end

endmodule
