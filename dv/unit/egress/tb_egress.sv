module tb_egress;

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam cfg_t Cfg = CfgFull;
  localparam int NP = num_ports(Cfg);
  localparam int NQ = num_queues(Cfg);
  localparam int NC = num_sources(Cfg);
  localparam int NL = line_ports(Cfg);
  localparam int HostCtx = 2 * NL;
  localparam int ReadLatency = 4;
  localparam int WatchdogCycles = 400_000;
  // start thresholds of the MACs: two cells, four beats in the 8-beat 1G fifos
  function automatic int start_beats(input int c);
    return (c / 2 >= Cfg.num_xg && c / 2 < NL) ? 4 : 8;
  endfunction

  int errors;
  int cycle;

  task automatic fail(input string msg);
    $display("FAIL %s at cycle %0d", msg, cycle);
    errors++;
    if (errors > 20) $finish;
  endtask

  // clock and reset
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
  csr_cfg_t csr_cfg;
  logic [NQ-1:0] queue_nonempty;
  logic deq_valid;
  logic deq_ready;
  deq_req_t deq_req;
  logic deq_rsp_valid;
  deq_rsp_t deq_rsp;
  logic rd_valid;
  logic rd_ready;
  cell_rd_req_t rd_req;
  logic rd_rsp_valid;
  cell_rd_rsp_t rd_rsp;
  logic release_valid;
  logic release_ready;
  release_req_t release_req;
  logic requeue_valid;
  logic requeue_ready;
  release_req_t requeue_req;
  logic [NP-1:0][1:0][4:0] tx_space;
  logic [NP-1:0][1:0] tx_started;
  logic [NP-1:0] tx_line_start;
  logic [NP-1:0][1:0] tx_report_valid;
  tx_report_e [NP-1:0][1:0] tx_report;
  logic [NP-1:0][1:0] tx_lost;
  logic [NP-1:0][1:0] tx_permit;
  logic [NP-1:0][1:0] tx_withdraw;
  logic [NP-1:0][1:0] tx_resume;
  logic [NP-1:0] tx_underrun;
  logic [NP-1:0] tx_clear;
  logic [NP-1:0] port_up;
  logic [NP-1:0][7:0] gate_open;
  logic [NP-1:0][7:0][15:0] gate_left;
  logic [NP-1:0][7:0][15:0] gate_opens;
  logic [NP-1:0] gate_hold;
  logic [NP-1:0][7:0] class_preempt;
  logic [NP-1:0] preempt_active;
  logic [NP-1:0] hold;
  logic [NP-1:0] pre_open;
  logic [NP-1:0][1:0] sent_frames;
  logic [NP-1:0][FrameLenW:0] sent_bytes;
  logic edit_valid;
  edit_desc_t edit_desc;
  logic edit_credit;
  logic edit_fin_valid;
  edit_fin_t edit_fin;
  logic tx_valid;
  logic [ContextW-1:0] tx_context;
  tx_beat_t tx_beat;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  fault_t sched_fault;
  fault_t edit_fault;
  scrub_req_t edit_scrub_req;
  scrub_rsp_t edit_scrub_rsp;

  tsn_egress_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk            (clk),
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
      .tx_space       (tx_space),
      .tx_started     (tx_started),
      .tx_line_start  (tx_line_start),
      .tx_report_valid(tx_report_valid),
      .tx_report      (tx_report),
      .tx_lost        (tx_lost),
      .tx_permit      (tx_permit),
      .tx_withdraw    (tx_withdraw),
      .tx_resume      (tx_resume),
      .tx_can_withdraw('0),
      .tx_underrun    (tx_underrun),
      .tx_clear       (tx_clear),
      .port_up        (port_up),
      .gate_open      (gate_open),
      .gate_left      (gate_left),
      .gate_opens     (gate_opens),
      .gate_window    ('0),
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
      .tx_valid       (tx_valid),
      .tx_context     (tx_context),
      .tx_sof         (tx_beat.sof && !tx_beat.err),
      .tx_eof         (tx_beat.eof),
      .tx_err         (tx_beat.err),
      .tx_last        (tx_beat.last_byte),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp),
      .fault          (sched_fault)
  );

  tsn_egress_editor #(
      .Cfg(Cfg)
  ) u_editor (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp        (rd_rsp),
      .edit_valid    (edit_valid),
      .edit_desc     (edit_desc),
      .edit_credit   (edit_credit),
      .edit_fin_valid(edit_fin_valid),
      .edit_fin      (edit_fin),
      .tx_valid      (tx_valid),
      .tx_context    (tx_context),
      .tx_beat       (tx_beat),
      .fault         (edit_fault),
      .scrub_req     (edit_scrub_req),
      .scrub_rsp     (edit_scrub_rsp)
  );

  // reference crc, one bit at a time
  function automatic logic [31:0] crc_bytes(input byte unsigned bytes[$], input int count);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < 8; b++) begin
        if (crc[0] ^ bytes[i][b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  function automatic bit fcs_good(input byte unsigned bytes[$]);
    logic [31:0] fcs;
    int n;
    n = bytes.size();
    if (n < 4) return 0;
    fcs = ~crc_bytes(bytes, n - 4);
    return bytes[n-4] == fcs[7:0] && bytes[n-3] == fcs[15:8] && bytes[n-2] == fcs[23:16] &&
        bytes[n-1] == fcs[31:24];
  endfunction

  // frames in the buffer model
  typedef enum int {
    OutOk,
    OutErr,
    OutNone,
    OutMaybe,
    OutUpset
  } outcome_e;

  class frame_c;
    int id;
    byte unsigned bytes[$];
    frame_rec_t rec;
    int cells[$];
    int bad_cell;
    bit bad_fcs;
    bit upset;
  endclass

  class copy_c;
    int copy;
    int queue;
    int port;
    frame_c frame;
    int reads;
    bit discarded;
    bit in_mac;
    bit mac_done;
    int gen;
    byte unsigned want_bytes[$];
    outcome_e outcome;
  endclass

  logic [CellBits-1:0] mem_data[int];
  int mem_next[int];
  bit mem_bad[int];
  int mem_reads[int];
  int mem_copies[int];
  int free_pool[$];
  copy_c queues[NQ][$];
  copy_c ctx_copies[NC][$];
  copy_c ctx_held[NC][$];
  int mem_released[int];
  copy_c ctx_expect[NC][$];
  int next_copy;
  int next_frame;
  int copies_done;
  int copies_made;
  int copies_flushed;
  int copies_returned;
  int sent_log[NQ][$];

  // egress rule of the model, written from the byte layout of the frame
  function automatic void model_edit(input frame_c f, input int port, output byte unsigned out[$]);
    bit insert;
    bit vstrip;
    bit rstrip;
    bit rinsert;
    int len;
    int roff;
    int rtag_at;
    logic [31:0] fcs;
    len = f.bytes.size();
    roff = f.rec.rtag_offset;
    insert = csr_cfg.vlan_aware && !f.rec.tag_in && !f.rec.untag_mask[port];
    vstrip = csr_cfg.vlan_aware && f.rec.tag_in && f.rec.untag_mask[port];
    rstrip = f.rec.rtag_in && f.rec.rtag_strip_mask[port] && roff >= 12 && roff <= 26;
    rinsert = !f.rec.rtag_in && f.rec.rtag_insert_mask[port];
    rtag_at = (insert || (f.rec.tag_in && !vstrip)) ? 16 : 12;
    out = {};
    if (!insert && !vstrip && !rstrip && !rinsert) begin
      out = f.bytes;
      return;
    end
    for (int i = 0; i < 12; i++) out.push_back(f.bytes[i]);
    if (insert) begin
      out.push_back(8'h81);
      out.push_back(8'h00);
      out.push_back({f.rec.pcp, 1'b0, f.rec.vid[11:8]});
      out.push_back(f.rec.vid[7:0]);
    end
    for (int i = 12; i < len - 4; i++) begin
      if (rinsert && out.size() == rtag_at) begin
        out.push_back(8'hF1);
        out.push_back(8'hC1);
        out.push_back(8'h00);
        out.push_back(8'h00);
        out.push_back(f.rec.seq[15:8]);
        out.push_back(f.rec.seq[7:0]);
      end
      if (vstrip && i >= 12 && i < 16) continue;
      if (rstrip && i >= roff && i < roff + 6) continue;
      out.push_back(f.bytes[i]);
    end
    while (out.size() < 60) out.push_back(8'h00);
    fcs = ~crc_bytes(out, out.size());
    for (int b = 0; b < 4; b++) out.push_back(fcs[8*b+:8]);
  endfunction

  // build a frame, store its cells and queue one copy per destination
  task automatic send(input int len, input bit is_tagged, input int rtag_off, input int ports[$],
                      input int tclass, input logic [MaxPorts-1:0] untag,
                      input logic [MaxPorts-1:0] rstrip, input int bad_cell = -1,
                      input bit bad_fcs = 0, input bit upset = 0,
                      input logic [MaxPorts-1:0] rinsert = '0);
    frame_c f;
    logic [31:0] fcs;
    int ncells;
    f = new();
    f.id = next_frame++;
    for (int i = 0; i < len - 4; i++) f.bytes.push_back(8'($urandom));
    f.rec = '0;
    f.rec.vid = 12'($urandom_range(1, 4094));
    f.rec.pcp = 3'($urandom);
    if (is_tagged) begin
      f.bytes[12] = 8'h81;
      f.bytes[13] = 8'h00;
      f.bytes[14] = {f.rec.pcp, 1'b0, f.rec.vid[11:8]};
      f.bytes[15] = f.rec.vid[7:0];
    end
    if (rtag_off >= 0) begin
      f.bytes[rtag_off]   = 8'hF1;
      f.bytes[rtag_off+1] = 8'hC1;
    end
    fcs = ~crc_bytes(f.bytes, len - 4);
    if (bad_fcs) fcs[5] = ~fcs[5];
    for (int b = 0; b < 4; b++) f.bytes.push_back(fcs[8*b+:8]);
    ncells = (len + 127) / 128;
    f.rec.length = FrameLenW'(len);
    f.rec.num_cells = 4'(ncells);
    f.rec.copy_count = 4'(ports.size());
    f.rec.tag_in = is_tagged;
    f.rec.untag_mask = untag;
    f.rec.rtag_in = (rtag_off >= 0);
    f.rec.rtag_offset = (rtag_off >= 0) ? 7'(rtag_off) : 7'd0;
    f.rec.rtag_strip_mask = rstrip;
    f.rec.rtag_insert_mask = rinsert;
    f.rec.seq = 16'($urandom);
    f.rec.ts_req = 1'($urandom);
    f.bad_cell = bad_cell;
    f.bad_fcs = bad_fcs;
    f.upset = upset;
    for (int k = 0; k < ncells; k++) begin
      int id;
      logic [CellBits-1:0] data;
      id   = free_pool.pop_front();
      data = '0;
      for (int j = 0; j < 128 && 128 * k + j < len; j++) data[8*j+:8] = f.bytes[128*k+j];
      mem_data[id] = data;
      mem_bad[id] = (k == bad_cell);
      mem_reads[id] = 0;
      mem_copies[id] = ports.size();
      f.cells.push_back(id);
    end
    for (int k = 0; k < ncells; k++) mem_next[f.cells[k]] = (k + 1 < ncells) ? f.cells[k+1] : 0;
    foreach (ports[i]) begin
      copy_c c;
      c = new();
      c.copy = next_copy++;
      c.port = ports[i];
      c.queue = ports[i] * 8 + tclass;
      c.frame = f;
      model_edit(f, ports[i], c.want_bytes);
      if (bad_cell == 0) c.outcome = OutNone;
      else if (bad_cell > 0 || bad_fcs) c.outcome = OutErr;
      else if (upset) c.outcome = OutUpset;
      else c.outcome = OutOk;
      queues[c.queue].push_back(c);
      copies_made++;
    end
  endtask

  // buffer manager model
  typedef struct {
    int due;
    deq_rsp_t rsp;
  } deq_pending_t;
  typedef struct {
    int due;
    cell_rd_rsp_t rsp;
  } rd_pending_t;

  deq_pending_t deq_pending[$];
  rd_pending_t rd_pending[$];
  int deq_order[$];
  int expect_drops[NP];
  int reads_granted[NC];
  bit deq_ready_random;
  int maybe_port = -1;
  int maybe_other = -1;
  int grant_log[$];
  bit log_grants;

  function automatic int queue_ctx(input int queue);
    int p;
    p = queue / 8;
    return 2 * p;
  endfunction

  task automatic buffer_step();
    // dequeue
    deq_ready = deq_ready_random ? 1'($urandom_range(0, 3) != 0) : 1'b1;
    if (deq_valid && deq_ready) begin
      int q;
      copy_c c;
      deq_pending_t pend;
      q = deq_req.queue;
      deq_order.push_back(q);
      if (queues[q].size() == 0) begin
        fail($sformatf("dequeue of empty queue %0d", q));
      end else begin
        c = queues[q].pop_front();
        if (!port_up[c.port] || c.port == maybe_port || c.port == maybe_other) begin
          c.outcome = OutMaybe;
        end
        c.gen = port_gen[c.port];
        ctx_copies[queue_ctx(q)].push_back(c);
        ctx_expect[queue_ctx(q)].push_back(c);
        pend.rsp = '0;
        pend.rsp.copy = CopyIdW'(c.copy);
        pend.rsp.head_cell = CellIdW'(c.frame.cells[0]);
        pend.rsp.frame = c.frame.rec;
        pend.due = cycle + $urandom_range(2, 6);
        if (deq_pending.size() > 0 && deq_pending[$].due >= pend.due) begin
          pend.due = deq_pending[$].due + 1;
        end
        deq_pending.push_back(pend);
      end
    end
    for (int q = 0; q < NQ; q++) queue_nonempty[q] = (queues[q].size() != 0);
    deq_rsp_valid = 1'b0;
    deq_rsp = '0;
    if (deq_pending.size() > 0 && deq_pending[0].due <= cycle) begin
      deq_pending_t pend;
      pend = deq_pending.pop_front();
      deq_rsp_valid = 1'b1;
      deq_rsp = pend.rsp;
    end

    // cell_id reads: slots on odd cycles
    rd_ready = (cycle % 2 == 1) && ($urandom_range(0, 9) != 0);
    if (rd_valid && rd_ready) begin
      int ctx;
      copy_c c;
      rd_pending_t pend;
      ctx = rd_req.context_id;
      reads_granted[ctx]++;
      if (log_grants && !rd_req.discard) grant_log.push_back(ctx);
      if (ctx_copies[ctx].size() == 0) begin
        fail($sformatf("read by context %0d without a copy", ctx));
      end else begin
        int cell_id;
        c = ctx_copies[ctx][0];
        cell_id = c.frame.cells[c.reads];
        if (rd_req.cell_id != CellIdW'(cell_id)) begin
          fail($sformatf("context %0d read cell_id %0d, expected %0d", ctx, rd_req.cell_id, cell_id
               ));
        end
        if (rd_req.last != (c.reads + 1 == c.frame.cells.size())) fail("read last flag");
        if (rd_req.copy_count != c.frame.rec.copy_count) fail("read copy count");
        if (!mem_data.exists(cell_id)) fail($sformatf("read of freed cell_id %0d", cell_id));
        if (rd_req.discard) c.discarded = 1;
        c.reads++;
        if (c.reads == c.frame.cells.size()) begin
          void'(ctx_copies[ctx].pop_front());
          ctx_held[ctx].push_back(c);
        end
        pend.rsp = '0;
        pend.rsp.context_id = rd_req.context_id;
        pend.rsp.data = rd_req.discard ? {32{$urandom}} : mem_data[cell_id];
        pend.rsp.next_cell = CellIdW'(mem_next[cell_id]);
        pend.rsp.uncorrectable = mem_bad[cell_id];
        pend.rsp.discard = rd_req.discard;
        pend.rsp.last = rd_req.last;
        pend.due = cycle + ReadLatency;
        rd_pending.push_back(pend);
        mem_reads[cell_id]++;
      end
    end
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    if (rd_pending.size() > 0 && rd_pending[0].due <= cycle) begin
      rd_pending_t pend;
      pend = rd_pending.pop_front();
      rd_rsp_valid = 1'b1;
      rd_rsp = pend.rsp;
    end

    // no MAC here takes a withdrawal at a gate close
    if (tx_withdraw != '0) fail("withdrawal without a MAC that takes it");

    // copies back to the head of their queue, newest first after an abandon
    requeue_ready = cycle % 4 != 1;
    if (requeue_valid && requeue_ready) begin
      int ctx;
      ctx = queue_ctx(requeue_req.queue);
      if (ctx_held[ctx].size() == 0 || CopyIdW'(ctx_held[ctx][$].copy) != requeue_req.copy) begin
        fail($sformatf("context %0d returned copy %0d, which is not the newest it holds", ctx,
                       requeue_req.copy));
      end else begin
        copy_c c;
        c = ctx_held[ctx].pop_back();
        if (!c.mac_done) fail($sformatf("copy %0d returned before its MAC reported it", c.copy));
        if (requeue_req.queue != QueueW'(c.queue) || requeue_req.head_cell != CellIdW'(c.frame.cells[0]))
          fail($sformatf("copy %0d returned with the wrong queue or head cell", c.copy));
        c.reads = 0;
        c.discarded = 0;
        c.in_mac = 0;
        c.mac_done = 0;
        queues[c.queue].push_front(c);
        copies_returned++;
      end
    end

    // release requests, in the order each context took its copies
    release_ready = 1'($urandom_range(0, 3) != 0);
    if (release_valid && release_ready) begin
      int ctx;
      ctx = queue_ctx(release_req.queue);
      if (ctx_held[ctx].size() == 0) begin
        fail("release without a copy read");
      end else begin
        copy_c c;
        if (abandons[ctx] != 0 && CopyIdW'(ctx_held[ctx][0].copy) != release_req.copy &&
            CopyIdW'(ctx_held[ctx][$].copy) == release_req.copy) begin
          c = ctx_held[ctx].pop_back();
        end else begin
          c = ctx_held[ctx].pop_front();
        end
        if (release_req.copy != CopyIdW'(c.copy) || release_req.queue != QueueW'(c.queue) ||
            release_req.num_cells != c.frame.rec.num_cells ||
            release_req.copy_count != c.frame.rec.copy_count ||
            release_req.head_cell != CellIdW'(c.frame.cells[0]) ||
            c.reads != c.frame.cells.size()) begin
          fail($sformatf("release of copy %0d queue %0d cell %0d cells %0d count %0d, expected copy %0d queue %0d cell %0d cells %0d count %0d reads %0d",
                         release_req.copy, release_req.queue, release_req.head_cell,
                         release_req.num_cells, release_req.copy_count, c.copy, c.queue,
                         c.frame.cells[0], c.frame.rec.num_cells, c.frame.rec.copy_count, c.reads));
        end
        if (c.in_mac && c.gen == port_gen[c.port]) begin
          fail($sformatf("context %0d released copy %0d before its MAC was done with it", ctx,
                         c.copy));
        end
        copies_done++;
        if (c.discarded) begin
          if (c.reads == 0 || c.frame.cells.size() == 0) fail("flushed copy without reads");
          copies_flushed++;
        end
        foreach (c.frame.cells[i]) begin
          int cell_id = c.frame.cells[i];
          mem_released[cell_id]++;
          if (mem_released[cell_id] == mem_copies[cell_id]) begin
            mem_data.delete(cell_id);
            mem_next.delete(cell_id);
            mem_bad.delete(cell_id);
            mem_reads.delete(cell_id);
            mem_copies.delete(cell_id);
            mem_released.delete(cell_id);
            free_pool.push_back(cell_id);
          end
        end
      end
    end
  endtask

  // transmit fifos and MACs
  tx_beat_t fifo[NC][$];
  int cap[NC];
  int period[NC];
  int timer[NC];
  bit busy[NC];
  bit skip[NC];
  int tokens[NC];
  int sof_written[NC];
  int permits[NC];
  int starts[NC];
  int line_starts_owed[NP];
  int underruns[NP];
  bit allow_underrun[NP];
  int beats_written[NC];
  byte unsigned capture[NC][$];
  bit capture_open[NC];
  bit capture_ts[NC];
  int frames_ok;
  int frames_err;
  bit mac_hold[NC];
  int port_gen[NP];
  int markers[NC];
  int mac_cuts[NP];
  bit marker_open[NC];
  bit port_up_q[NP];
  bit tx_clear_q[NP];
  tx_report_e report_queue[NC][$];
  int report_bytes[NC][$];
  int report_count[4];
  int mac_bytes[NC];
  int want_sent_frames[NP];
  longint want_sent_bytes[NP];
  int got_sent_frames[NP];
  longint got_sent_bytes[NP];
  bit abandon_armed[NC];
  bit recovering[NC];
  int abandons[NC];
  int withdrawn[NC];

  function automatic int port_of(input int c);
    return c / 2;
  endfunction

  // the MAC model ends frames in the order their starts were written
  task automatic mark_start(input int c);
    foreach (ctx_held[c][i]) begin
      if (!ctx_held[c][i].in_mac && !ctx_held[c][i].mac_done) begin
        ctx_held[c][i].in_mac = 1;
        return;
      end
    end
    foreach (ctx_copies[c][i]) begin
      if (!ctx_copies[c][i].in_mac && !ctx_copies[c][i].mac_done) begin
        ctx_copies[c][i].in_mac = 1;
        return;
      end
    end
    fail($sformatf("context %0d start without a copy", c));
  endtask

  task automatic frame_ended(input int c, input tx_report_e kind, input int bytes = 0);
    report_queue[c].push_back(kind);
    report_bytes[c].push_back(bytes);
    report_count[kind]++;
    foreach (ctx_held[c][i]) begin
      if (ctx_held[c][i].in_mac) begin
        ctx_held[c][i].in_mac   = 0;
        ctx_held[c][i].mac_done = 1;
        if (kind == ReportSent) sent_log[ctx_held[c][i].queue].push_back(ctx_held[c][i].copy);
        return;
      end
    end
    foreach (ctx_copies[c][i]) begin
      if (ctx_copies[c][i].in_mac) begin
        ctx_copies[c][i].in_mac   = 0;
        ctx_copies[c][i].mac_done = 1;
        if (kind == ReportSent) sent_log[ctx_copies[c][i].queue].push_back(ctx_copies[c][i].copy);
        return;
      end
    end
    fail($sformatf("context %0d frame end without a copy", c));
  endtask

  function automatic int fifo_starts(input int c);
    int n = 0;
    foreach (fifo[c][i]) if (fifo[c][i].sof) n++;
    return n;
  endfunction

  function automatic bit fifo_has_eof(input int c);
    foreach (fifo[c][i]) if (fifo[c][i].eof) return 1;
    return 0;
  endfunction

  task automatic check_frame(input int c, input byte unsigned got[$], input bit err, input bit ts);
    copy_c e;
    bit done;
    done = 0;
    while (!done) begin
      if (ctx_expect[c].size() == 0) begin
        fail($sformatf("context %0d sent an unexpected frame of %0d bytes", c, got.size()));
        return;
      end
      e = ctx_expect[c][0];
      if (e.outcome == OutNone) begin
        void'(ctx_expect[c].pop_front());
        continue;
      end
      if (e.outcome == OutMaybe) begin
        bit match;
        match = 1;
        if (!err && got != e.want_bytes) match = 0;
        if (err) begin
          for (int i = 0; i < got.size() - 32 && i < e.want_bytes.size(); i++) begin
            if (got[i] != e.want_bytes[i]) match = 0;
          end
        end
        void'(ctx_expect[c].pop_front());
        if (match) done = 1;
        continue;
      end
      void'(ctx_expect[c].pop_front());
      done = 1;
    end
    if (e.outcome == OutMaybe) begin
      if (err) frames_err++;
      else frames_ok++;
      return;
    end
    if (ts != e.frame.rec.ts_req) fail($sformatf("context %0d timestamp request", c));
    case (e.outcome)
      OutOk: begin
        if (err) fail($sformatf("context %0d frame %0d marked bad", c, e.frame.id));
        else if (got != e.want_bytes) begin
          int first;
          int last;
          first = -1;
          last  = -1;
          foreach (got[i]) begin
            if (i < e.want_bytes.size() && got[i] != e.want_bytes[i]) begin
              if (first < 0) first = i;
              last = i;
            end
          end
          fail($sformatf(
               "context %0d frame %0d bytes differ (%0d/%0d bytes, in %0d..%0d)",
               c,
               e.frame.id,
               got.size(),
               e.want_bytes.size(),
               first,
               last
               ));
        end else if (!fcs_good(got)) begin
          fail($sformatf("context %0d frame %0d bad fcs", c, e.frame.id));
        end
        frames_ok++;
      end
      OutErr: begin
        if (!err) fail($sformatf("context %0d frame %0d not marked bad", c, e.frame.id));
        for (int i = 0; i < got.size() - 32 && i < e.want_bytes.size(); i++) begin
          if (got[i] != e.want_bytes[i]) begin
            fail($sformatf("context %0d frame %0d prefix differs at %0d", c, e.frame.id, i));
            break;
          end
        end
        frames_err++;
      end
      OutUpset: begin
        int diffs;
        diffs = 0;
        if (err) fail("upset frame marked bad");
        if (got.size() != e.want_bytes.size()) fail("upset frame length");
        else begin
          foreach (got[i]) if (got[i] != e.want_bytes[i]) diffs++;
          if (diffs != 1) fail($sformatf("upset frame differs in %0d bytes", diffs));
          if (fcs_good(got)) fail("upset frame left with a good fcs");
          for (int i = got.size() - 4; i < got.size(); i++) begin
            if (got[i] != e.want_bytes[i]) fail("upset frame fcs not computed from the buffer");
          end
        end
        frames_ok++;
      end
      default: fail("unexpected outcome");
    endcase
  endtask

  task automatic tx_step();
    tx_started  = '0;
    // a port sends at most one start delimiter a cycle, so starts of both FIFOs in one cycle
    // reach the line one after the other
    for (int p = 0; p < NP; p++) begin
      tx_line_start[p] = line_starts_owed[p] != 0;
      if (line_starts_owed[p] != 0) line_starts_owed[p]--;
    end
    tx_underrun = '0;
    tx_report_valid = '0;
    tx_report = '{default: '{default: ReportSent}};
    tx_lost = '0;

    // a link loss or the start of a transmit reset begins a new generation of copies; a
    // transmit reset empties the fifo and cuts the frame on the wire
    for (int p = 0; p < NP; p++) begin
      if ((port_up_q[p] && !port_up[p]) || (!tx_clear_q[p] && tx_clear[p])) port_gen[p]++;
      if (tx_clear[p]) begin
        for (int c = 2 * p; c < 2 * p + 2 && c < NC; c++) begin
          tx_lost[p][c%2] = 1'b1;
          report_queue[c] = {};
          report_bytes[c] = {};
          foreach (ctx_held[c][i]) begin
            if (ctx_held[c][i].in_mac) ctx_held[c][i].mac_done = 1;
            ctx_held[c][i].in_mac = 0;
          end
          foreach (ctx_copies[c][i]) begin
            if (ctx_copies[c][i].in_mac) ctx_copies[c][i].mac_done = 1;
            ctx_copies[c][i].in_mac = 0;
          end
          fifo[c] = {};
          if (busy[c]) mac_cuts[p]++;
          busy[c] = 0;
          skip[c] = 0;
          tokens[c] = 0;
          sof_written[c] = permits[c];
        end
      end
      if (port_up[p] && !tx_clear[p]) begin
        for (int c = 2 * p; c < 2 * p + 2 && c < NC; c++) marker_open[c] = 0;
      end
      port_up_q[p]  = port_up[p];
      tx_clear_q[p] = tx_clear[p];
    end

    // flush marker: the MAC drops what its fifo holds and cuts the frame on the wire; no copy
    // read before the link loss or reset may be written after it
    if (tx_valid && tx_beat.sof && tx_beat.eof && tx_beat.err) begin
      int c;
      int p;
      c = tx_context;
      p = port_of(c);
      markers[c]++;
      // the first beat of the frame being sent stays at the head until its period has passed
      if (c != HostCtx) begin
        if (busy[c]) frame_ended(c, ReportAborted);
        repeat (fifo_starts(c) - int'(busy[c] && fifo[c].size() > 0 && fifo[c][0].sof)) begin
          frame_ended(c, ReportDiscarded);
        end
      end
      fifo[c] = {};
      if (busy[c]) mac_cuts[p]++;
      busy[c] = 0;
      skip[c] = 0;
      tokens[c] = 0;
      sof_written[c] = permits[c];
      capture_open[c] = 0;
      while (ctx_expect[c].size() != 0 && ctx_expect[c][0].gen < port_gen[p]) begin
        void'(ctx_expect[c].pop_front());
      end
      if (!port_up[p] || tx_clear[p]) marker_open[c] = 1;
    end else if (tx_valid && tx_clear[port_of(tx_context)]) begin
      // the fifo takes nothing while its transmit side is in reset
    end else if (tx_valid) begin
      int c;
      c = tx_context;
      if (marker_open[c]) fail($sformatf("context %0d beat written after its flush marker", c));
      beats_written[c]++;
      if (fifo[c].size() >= cap[c]) fail($sformatf("tx fifo %0d overflow", c));
      fifo[c].push_back(tx_beat);
      if (tx_beat.sof) begin
        if (capture_open[c]) fail($sformatf("context %0d start inside a frame", c));
        if (tx_beat.err) fail($sformatf("context %0d first beat marked bad", c));
        capture_open[c] = 1;
        capture[c] = {};
        capture_ts[c] = tx_beat.ts_req;
        sof_written[c]++;
        if (c != HostCtx) mark_start(c);
      end else if (!capture_open[c]) begin
        fail($sformatf("context %0d beat outside a frame", c));
      end
      if (tx_beat.eof) begin
        for (int j = 0; j <= tx_beat.last_byte; j++) capture[c].push_back(tx_beat.data[8*j+:8]);
        check_frame(c, capture[c], tx_beat.err, capture_ts[c]);
        capture_open[c] = 0;
      end else begin
        for (int j = 0; j < 32; j++) capture[c].push_back(tx_beat.data[8*j+:8]);
      end
    end

    // permits: one per frame, only for a frame already in the fifo, at most one frame waiting
    for (int c = 0; c < NC; c++) begin
      int p;
      p = port_of(c);
      // a MAC that recovers from an abandon drops its permits
      if (tx_permit[p][c%2]) begin
        if (tokens[c] != 0) fail($sformatf("context %0d second permit outstanding", c));
        permits[c]++;
        if (!recovering[c]) tokens[c]++;
        if (permits[c] > sof_written[c]) fail($sformatf("context %0d permit ahead of frame", c));
      end
      if (tx_resume[p][c%2]) begin
        bit held;
        held = 0;
        foreach (ctx_held[c][i]) if (!ctx_held[c][i].mac_done) held = 1;
        if (!recovering[c]) fail($sformatf("context %0d resumed without an abandon", c));
        if (held || ctx_copies[c].size() != 0 || fifo[c].size() != 0 || skip[c]) begin
          fail($sformatf("context %0d resumed while it still holds frames", c));
        end
        recovering[c] = 0;
        tokens[c] = 0;
        sof_written[c] = permits[c];
      end
      if (!recovering[c] && sof_written[c] - permits[c] > 1) begin
        fail($sformatf("context %0d two frames unpermitted", c));
      end
    end

    // MACs
    for (int c = 0; c < NC; c++) begin
      int p;
      p = port_of(c);
      while (skip[c] && fifo[c].size() > 0) begin
        tx_beat_t b;
        b = fifo[c].pop_front();
        if (b.eof) skip[c] = 0;
      end

      // abandon in mid-frame, then withdrawal of every frame that reaches the head
      if (busy[c] && abandon_armed[c] && fifo[c].size() > 0 && !fifo[c][0].eof) begin
        frame_ended(c, ReportWithdrawn);
        abandon_armed[c] = 0;
        abandons[c]++;
        recovering[c] = 1;
        busy[c] = 0;
        skip[c] = 1;
        tokens[c] = 0;
      end else if (recovering[c] && !busy[c] && !skip[c] && fifo[c].size() > 0) begin
        if (!fifo[c][0].sof) fail($sformatf("context %0d fifo head is not a start", c));
        frame_ended(c, ReportWithdrawn);
        withdrawn[c]++;
        skip[c] = 1;
      end

      if (!busy[c] && !skip[c] && !recovering[c] && !mac_hold[c] && tokens[c] > 0 &&
          fifo[c].size() > 0 &&
          (fifo[c].size() >= start_beats(c) || fifo_has_eof(
              c
          ))) begin
        if (!fifo[c][0].sof) fail($sformatf("context %0d fifo head is not a start", c));
        tokens[c]--;
        busy[c]  = 1;
        timer[c] = 0;
        mac_bytes[c] = 0;
        starts[c]++;
        line_starts_owed[p]++;
        tx_started[p][c%2] = 1'b1;
      end else if (busy[c]) begin
        timer[c]++;
        if (timer[c] >= period[c]) begin
          timer[c] = 0;
          if (fifo[c].size() == 0 && c == HostCtx) begin
            // the host adapter is a stream and simply waits for the next beat
          end else if (fifo[c].size() == 0) begin
            if (!allow_underrun[p]) fail($sformatf("context %0d underrun", c));
            frame_ended(c, ReportAborted);
            underruns[p]++;
            tx_underrun[p] = 1'b1;
            busy[c] = 0;
            skip[c] = 1;
          end else begin
            tx_beat_t b;
            b = fifo[c].pop_front();
            mac_bytes[c] += b.eof ? int'(b.last_byte) + 1 : 32;
            if (b.eof) begin
              busy[c] = 0;
              if (c != HostCtx) begin
                frame_ended(c, b.err ? ReportAborted : ReportSent, mac_bytes[c]);
              end else if (!b.err) begin
                want_sent_frames[p]++;
                want_sent_bytes[p] += mac_bytes[c];
              end
            end
          end
        end
      end
    end

    for (int c = 0; c < NC; c++) begin
      tx_space[port_of(c)][c%2] = tx_clear[port_of(c)] ? 5'd0 : 5'(cap[c] - fifo[c].size());
    end

    // reports reach the core one a cycle per MAC
    for (int c = 0; c < NC; c++) begin
      if (report_queue[c].size() != 0 && $urandom_range(0, 3) != 0) begin
        int bytes;
        tx_report_valid[port_of(c)][c%2] = 1'b1;
        tx_report[port_of(c)][c%2] = report_queue[c].pop_front();
        bytes = report_bytes[c].pop_front();
        if (tx_report[port_of(c)][c%2] == ReportSent) begin
          want_sent_frames[port_of(c)]++;
          want_sent_bytes[port_of(c)] += bytes;
        end
      end
    end
  endtask

  // faults
  int faults_cell;
  int faults_fcs;
  int faults_output;
  int faults_other;

  task automatic fault_step();
    if (sched_fault.valid) begin
      fail($sformatf("scheduler fault %h", sched_fault.index));
    end
    if (edit_fault.valid) begin
      if (edit_fault.unit != UnitEditor || edit_fault.fault_class != FaultUncorrectable) begin
        faults_other++;
      end else begin
        case (edit_fault.index[15:8])
          8'h01:   faults_cell++;
          8'h02:   faults_fcs++;
          8'h03:   faults_output++;
          default: faults_other++;
        endcase
      end
    end
  endtask

  // upset in the shift register during a vlan tag or r-tag insertion
  bit upset_rtag;
  bit upset_armed;
  bit upset_done;
  logic [BeatBits-1:0] upset_value;

  task automatic upset_step();
    if (upset_armed && !upset_done && u_editor.c_valid_q && u_editor.c_ctl_q.emit &&
        u_editor.c_ctl_q.sof && (upset_rtag ? u_editor.c_ctl_q.pass.desc.rtag_insert :
        u_editor.c_ctl_q.pass.desc.insert)) begin
      upset_value = u_editor.shift_q;
      upset_value[8*20+3] = ~upset_value[8*20+3];
      force u_editor.shift_q = upset_value;
      upset_done = 1;
      #900;
      release u_editor.shift_q;
    end
  endtask

  // one process drives everything on the falling edge
  bit run;

  initial begin
    run = 0;
    @(posedge rst_n);
    run = 1;
  end

  always @(negedge clk) begin
    if (run) begin
      fault_step();
      buffer_step();
      tx_step();
      upset_step();
    end
  end

  // sent events of the statistics
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n) begin
        got_sent_frames[p] += sent_frames[p];
        got_sent_bytes[p] += sent_bytes[p];
      end
    end
  end

  // editor input RAM scrubs in the background: a waiting cell's beat is answered three cycles
  // after the request is taken, a free entry two cycles after
  bit scrub_on;
  int scrub_reads;
  int scrub_free;
  int scrub_pending;
  int scrub_take_cycle;

  initial begin
    edit_scrub_req = '0;
    scrub_on = 1'b0;
    scrub_reads = 0;
    scrub_free = 0;
    scrub_pending = 0;
  end

  always @(posedge clk) begin
    if (rst_n && edit_scrub_req.valid && edit_scrub_rsp.ready) begin
      scrub_pending = 1;
      scrub_take_cycle = cycle;
    end else if (rst_n && edit_scrub_rsp.done) begin
      if (scrub_pending == 0) fail("editor scrub answered with none taken");
      if (cycle - scrub_take_cycle == 3) scrub_reads++;
      else if (cycle - scrub_take_cycle == 2) scrub_free++;
      else fail($sformatf("editor scrub answered %0d cycles after it was taken",
                          cycle - scrub_take_cycle));
      scrub_pending = 0;
    end
  end

  always @(negedge clk) begin
    if (edit_scrub_req.valid && scrub_pending != 0) edit_scrub_req = '0;
    if (scrub_on && !edit_scrub_req.valid && scrub_pending == 0) begin
      edit_scrub_req.valid = 1'b1;
      edit_scrub_req.table_sel = 4'd0;
      edit_scrub_req.index = 16'($urandom_range(0, 4 * EditDepth - 1));
    end
  end

  // wait until every queued copy is done and every fifo has drained
  task automatic drain(input int limit = 100000);
    int start;
    start = cycle;
    while (1) begin
      bit idle;
      @(negedge clk);
      idle = (copies_done == copies_made);
      for (int c = 0; c < NC; c++) begin
        if (fifo[c].size() != 0 || busy[c] || capture_open[c]) idle = 0;
      end
      if (idle) begin
        repeat (40) @(negedge clk);
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf("drain timeout: %0d of %0d copies done", copies_done, copies_made));
        for (int c = 0; c < NC; c++) begin
          if (fifo[c].size() != 0 || busy[c] || capture_open[c] || ctx_copies[c].size() != 0) begin
            $display("  context %0d: fifo %0d busy %0d open %0d copies %0d tokens %0d st %0d", c,
                     fifo[c].size(), busy[c], capture_open[c], ctx_copies[c].size(), tokens[c],
                     u_sched.u_contexts.st_q[c]);
          end
        end
        for (int q = 0; q < NQ; q++) begin
          if (queues[q].size() != 0) begin
            $display("  queue %0d: %0d copies, pending %0d sof %0d est %0d busy %0d close %0d", q,
                     queues[q].size(), u_sched.u_macs.pending_q[q/8][0], u_sched.u_macs.pending_sof_q[q/8][0],
                     u_sched.est_q[q/8][0], u_sched.deq_busy_q[q/8], u_sched.flush_due_q[2*(q/8)]);
          end
        end
        break;
      end
    end
  endtask

  task automatic tbl_read(input int port, output logic [127:0] data);
    @(negedge clk);
    tbl_req = '0;
    tbl_req.valid = 1'b1;
    tbl_req.index = 16'(port);
    @(negedge clk);
    tbl_req = '0;
    while (!tbl_rsp.valid) @(negedge clk);
    data = tbl_rsp.rdata;
  endtask

  function automatic logic [MaxPorts-1:0] bit_of(input int p);
    return MaxPorts'(1) << p;
  endfunction

  // test sequence
  initial begin
    int all_line[$];
    logic [127:0] counters;
    int total_starts;
    int expected_cell_faults;
    int expected_fcs_faults;

    errors = 0;
    rst_n = 1'b0;
    csr_cfg = '0;
    csr_cfg.vlan_aware = 1'b1;
    tbl_req = '0;
    queue_nonempty = '0;
    deq_ready = 1'b0;
    deq_rsp_valid = 1'b0;
    deq_rsp = '0;
    rd_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    tx_space = '0;
    tx_started = '0;
    tx_line_start = '0;
    tx_report_valid = '0;
    tx_report = '{default: '{default: ReportSent}};
    tx_lost = '0;
    release_ready = 1'b0;
    tx_underrun = '0;
    requeue_ready = 1'b0;
    tx_clear = '0;
    port_up = '1;
    gate_open = '1;
    gate_left = '1;
    gate_opens = '1;
    gate_hold = '0;
    class_preempt = '0;
    preempt_active = '0;
    deq_ready_random = 1;
    for (int i = 0; i < 8192; i++) free_pool.push_back(i);
    for (int c = 0; c < NC; c++) begin
      int p;
      p = port_of(c);
      cap[c] = (p >= Cfg.num_xg && p < NL) ? 8 : 16;
      if (c % 2 == 1) cap[c] = 0;
      period[c] = (p >= Cfg.num_xg && p < NL) ? 130 : 13;
      tx_space[p][c%2] = 5'(cap[c]);
    end
    for (int p = 0; p < NL; p++) all_line.push_back(p);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    scrub_on = 1'b1;
    repeat (5) @(negedge clk);

    // edits: unedited, insert, remove, r-tag removal, both removed with padding
    for (int n = 0; n < 6; n++) begin
      int len;
      len = (n == 0) ? 64 : $urandom_range(64, 1522);
      send(len, 0, -1, '{0}, 1, bit_of(0), '0);
      send(len, 1, -1, '{1}, 2, '0, '0);
      send(len, 0, -1, '{2}, 3, '0, '0);
      send(len, 1, -1, '{3}, 4, bit_of(3), '0);
      send(len, 0, 12, '{4}, 5, bit_of(4), bit_of(4));
      send(len, 1, 16, '{5}, 6, '0, bit_of(5));
      send(len, 0, 12, '{6}, 0, '0, bit_of(6));
      send(len, 1, 16, '{9}, 7, bit_of(9), bit_of(9));
      send(len, 0, -1, '{NL}, 2, '0, '0);
    end
    for (int len = 64; len < 76; len++) begin
      send(len, 1, 16, '{7}, 3, bit_of(7), bit_of(7));
      send(len, 1, 20, '{8}, 3, bit_of(8), bit_of(8));
      send(len, 0, 12, '{10}, 3, bit_of(10), bit_of(10));
    end
    for (int len = 120; len < 136; len++) begin
      send(len, 0, -1, '{0}, 5, '0, '0);
      send(len, 1, 16, '{1}, 5, bit_of(1), bit_of(1));
    end
    // replicated frames with a different rule per port
    for (int n = 0; n < 8; n++) begin
      send($urandom_range(64, 1522), 1, 16, '{0, 3, 5, 9, NL}, 4, bit_of(3) | bit_of(9), bit_of(5
           ) | bit_of(9));
    end
    drain();
    $display("edits: %0d frames checked", frames_ok);

    // r-tag insertion after the vlan tag that leaves, and removal, at both length limits
    for (int n = 0; n < 4; n++) begin
      int len;
      int good_before;
      len = (n == 0) ? 64 : (n == 1) ? 1522 : $urandom_range(64, 1522);
      good_before = frames_ok;
      send(len, 0, -1, '{0}, 1, bit_of(0), '0, -1, 0, 0, bit_of(0));
      send(len, 0, -1, '{1}, 2, '0, '0, -1, 0, 0, bit_of(1));
      send(len, 1, -1, '{2}, 3, '0, '0, -1, 0, 0, bit_of(2));
      send(len, 1, -1, '{3}, 4, bit_of(3), '0, -1, 0, 0, bit_of(3));
      send(len, 0, 12, '{4}, 5, bit_of(4), bit_of(4));
      send(len, 1, 16, '{5}, 6, '0, bit_of(5));
      send(len, 1, 16, '{6}, 0, bit_of(6), bit_of(6));
      send(len, 1, 16, '{7}, 7, '0, '0, -1, 0, 0, bit_of(7));
      send(len, 0, -1, '{8, 9, 10, NL}, 2, bit_of(9), '0, -1, 0, 0, bit_of(8) | bit_of(9));
      drain();
      if (frames_ok - good_before != 12) begin
        fail($sformatf("r-tag edits of %0d bytes: %0d frames good", len, frames_ok - good_before));
      end
    end
    $display("r-tag edits: %0d frames checked", frames_ok);

    // insertions on the 1G ports at the lengths where the added bytes cross a beat or a cell
    begin
      int lengths[$];
      int good_before;
      for (int len = 118; len <= 130; len++) lengths.push_back(len);
      for (int len = 244; len <= 258; len++) lengths.push_back(len);
      for (int len = 372; len <= 386; len++) lengths.push_back(len);
      lengths.push_back(1512);
      lengths.push_back(1522);
      good_before = frames_ok;
      foreach (lengths[i]) begin
        for (int kind = 0; kind < 3; kind++) begin
          int p;
          p = Cfg.num_xg + (i + kind) % (NL - Cfg.num_xg);
          case (kind)
            0: send(lengths[i], 0, -1, '{p}, 1, '0, '0);
            1: send(lengths[i], 0, -1, '{p}, 1, bit_of(p), '0, -1, 0, 0, bit_of(p));
            default: send(lengths[i], 0, -1, '{p}, 1, '0, '0, -1, 0, 0, bit_of(p));
          endcase
        end
      end
      drain();
      if (frames_ok - good_before != 3 * lengths.size()) begin
        fail($sformatf("1G insertions: %0d of %0d frames good", frames_ok - good_before,
                       3 * lengths.size()));
      end
      $display("1G insertions: %0d frames checked", frames_ok - good_before);
    end

    // uncorrectable cells, a bad stored fcs and an upset in the shift register
    send(300, 0, -1, '{2}, 1, '0, '0, 0);
    send(700, 1, -1, '{2}, 1, '0, '0, 3);
    send(64, 0, -1, '{3}, 1, '0, '0, -1, 1);
    send(1000, 1, 16, '{4}, 1, bit_of(4), bit_of(4), -1, 1);
    send(200, 0, -1, '{5}, 1, '0, '0);
    send(500, 1, -1, '{7}, 1, '0, '0, -1, 1, 0, bit_of(7));
    expected_cell_faults = 2;
    expected_fcs_faults = 3;
    expect_drops[2] = 2;
    expect_drops[3] = 1;
    expect_drops[4] = 1;
    expect_drops[7] = 1;
    drain();
    upset_armed = 1;
    send(300, 0, -1, '{6}, 1, '0, '0, -1, 0, 1);
    drain();
    if (!upset_done) fail("upset never forced");
    upset_done = 0;
    upset_rtag = 1;
    send(300, 0, -1, '{6}, 1, bit_of(6), '0, -1, 0, 1, bit_of(6));
    drain();
    upset_armed = 0;
    if (!upset_done) fail("upset never forced into an r-tag insertion");
    if (faults_cell != expected_cell_faults) fail($sformatf("cell_id faults %0d", faults_cell));
    if (faults_fcs != expected_fcs_faults) fail($sformatf("fcs faults %0d", faults_fcs));
    if (faults_output != 2) fail($sformatf("output check faults %0d", faults_output));

    // strict priority: everything queued behind closed gates, then opened
    gate_open[11] = '0;
    for (int k = 0; k < 8; k++) begin
      send(200, 0, -1, '{11}, k, '0, '0);
      send(130, 0, -1, '{11}, k, '0, '0);
    end
    repeat (50) @(negedge clk);
    if (copies_done != copies_made - 16) fail("closed gates let a frame through");
    deq_order = {};
    gate_open[11] = '1;
    drain();
    if (deq_order.size() != 16) fail("priority dequeue count");
    for (int i = 0; i < deq_order.size(); i++) begin
      if (deq_order[i] != 11 * 8 + 7 - i / 2) begin
        fail($sformatf("priority order: dequeue %0d from queue %0d", i, deq_order[i]));
      end
    end

    // a slow MAC start: permits must wait for each start
    mac_hold[2*6] = 1;
    for (int n = 0; n < 6; n++) send($urandom_range(64, 300), 0, -1, '{6}, 0, '0, '0);
    repeat (600) @(negedge clk);
    if (permits[12] - starts[12] > 1) fail("permits ran ahead of starts");
    mac_hold[2*6] = 0;
    drain();


    // link down: the copy in progress is abandoned, every queued copy flushed and a flush marker
    // empties the fifo, once while the MAC sends the frame and once while the frame waits in the
    // fifo for its permit; then a transmit reset in mid-frame
    allow_underrun[2] = 1;
    maybe_port = 2;
    for (int round = 0; round < 4; round++) begin
      int flushed_before;
      int markers_before;
      int cuts_before;
      int starts_before;
      flushed_before = copies_flushed;
      markers_before = markers[4];
      cuts_before = mac_cuts[2] + underruns[2];
      mac_hold[4] = (round == 1);
      for (int n = 0; n < 12; n++) send($urandom_range(1100, 1522), 1, -1, '{2}, n % 8, '0, '0);
      while (!(u_sched.u_contexts.st_q[4] == 2'd3 && !u_sched.flush_q[4] && u_sched.issued_q[4] >= 3 &&
               u_sched.issued_q[4] + 2 < u_sched.cells_q[4] && (busy[4] || round == 1))) begin
        @(negedge clk);
      end
      starts_before = starts[4];
      port_up[2] = 1'b0;
      tx_clear[2] = (round >= 2);
      repeat (round == 2 ? 200 : 3000) @(negedge clk);

      // a transmit reset that is still held releases every copy of the port
      if (round == 3) begin
        for (int c = 4; c < 6; c++) begin
          if (ctx_copies[c].size() != 0 || ctx_held[c].size() != 0) begin
            fail($sformatf("context %0d holds %0d copies while its transmit reset is held", c,
                           ctx_copies[c].size() + ctx_held[c].size()));
          end
        end
      end
      tx_clear[2] = 1'b0;
      if (round == 2) repeat (2800) @(negedge clk);
      for (int k = 0; k < 8; k++) begin
        if (queues[16+k].size() != 0) fail("link down left copies queued");
      end
      if (markers[4] == markers_before) fail("no flush marker after the link loss or reset");
      if (starts[4] != starts_before) fail("frame started while the port was down");
      mac_hold[4] = 0;
      port_up[2]  = 1'b1;
      drain();
      $display("port down %0d: %0d copies flushed, %0d markers, %0d frames cut", round,
               copies_flushed - flushed_before, markers[4] - markers_before,
               mac_cuts[2] + underruns[2] - cuts_before);
      if (copies_flushed - flushed_before < 8) fail("link down flushed too few copies");
      if (round != 1 && mac_cuts[2] + underruns[2] == cuts_before) fail("frame on the wire not cut");
    end
    maybe_port = -1;
    for (int n = 0; n < 4; n++) send($urandom_range(64, 1522), 0, -1, '{2}, 3, '0, '0);
    drain();
    allow_underrun[2] = 0;

    // two ports lose their link a few cycles apart, so that the flush markers of the second meet
    // the cells of the first that return as discards; every context of both ports gets its marker
    allow_underrun[2] = 1;
    allow_underrun[3] = 1;
    maybe_port = 2;
    maybe_other = 3;
    for (int offset = 0; offset < 24; offset++) begin
      int markers_before[NC];
      markers_before = markers;
      for (int n = 0; n < 4; n++) begin
        send($urandom_range(1100, 1522), 1, -1, '{2}, n % 8, '0, '0);
        send($urandom_range(1100, 1522), 1, -1, '{3}, n % 8, '0, '0);
      end
      while (!(u_sched.u_contexts.st_q[4] == 2'd3 && !u_sched.flush_q[4] &&
               u_sched.issued_q[4] >= 1 && u_sched.issued_q[4] + 4 < u_sched.cells_q[4])) begin
        @(negedge clk);
      end
      port_up[2] = 1'b0;
      repeat (offset) @(negedge clk);
      port_up[3] = 1'b0;
      repeat (3000) @(negedge clk);
      for (int c = 4; c < 8; c++) begin
        if (markers[c] == markers_before[c]) begin
          fail($sformatf("context %0d got no flush marker at the link loss %0d cycles apart", c,
                         offset));
        end
      end
      port_up[2] = 1'b1;
      port_up[3] = 1'b1;
      drain();
    end
    maybe_port = -1;
    maybe_other = -1;
    allow_underrun[2] = 0;
    allow_underrun[3] = 0;

    // read slots after a common gate open: equal shares for the 10G ports, the host last
    repeat (2000) @(negedge clk);
    for (int p = 0; p < Cfg.num_xg; p++) gate_open[p] = '0;
    gate_open[NL] = '0;
    for (int n = 0; n < 3; n++) begin
      for (int p = 0; p < Cfg.num_xg; p++) send(1500, 0, -1, '{p}, 0, '0, '0);
      send(1500, 0, -1, '{NL}, 0, '0, '0);
    end
    repeat (100) @(negedge clk);
    grant_log  = {};
    log_grants = 1;
    for (int p = 0; p < Cfg.num_xg; p++) gate_open[p] = '1;
    gate_open[NL] = '1;
    while (grant_log.size() < 40) @(negedge clk);
    log_grants = 0;
    begin
      int share[NC];
      int line_grants;
      int host_grants;
      int lo;
      int hi;
      line_grants = 0;
      host_grants = 0;
      foreach (grant_log[i]) begin
        if (grant_log[i] == HostCtx) begin
          if (line_grants < 24) host_grants++;
        end else if (line_grants < 24) begin
          share[grant_log[i]]++;
          line_grants++;
        end
      end
      lo = 1 << 30;
      hi = 0;
      for (int p = 0; p < Cfg.num_xg; p++) begin
        if (share[2*p] < lo) lo = share[2*p];
        if (share[2*p] > hi) hi = share[2*p];
      end
      $display("read slots after the gate open: 10G %0d..%0d of 24, host %0d", lo, hi, host_grants);
      if (hi - lo > 1) fail("read slots unfair among equal contexts");
      if (host_grants > 2) fail("host context not last");
    end
    drain();

    // all ports at line rate with a greedy host: no underrun on a line port
    for (int p = 0; p < NL; p++) allow_underrun[p] = 0;
    for (int p = 0; p < Cfg.num_xg; p++) period[2*p] = 13;
    for (int p = Cfg.num_xg; p < NL; p++) period[2*p] = 130;
    for (int n = 0; n < 12; n++) begin
      for (int p = 0; p < NL; p++) begin
        if (p < Cfg.num_xg || n < 3) send($urandom_range(64, 1522), 0, -1, '{p}, 2, '0, '0);
      end
      send(1500, 0, -1, '{NL}, 0, '0, '0);
    end
    drain(300000);

    // abandon of a frame on the wire: it and every frame behind it return to their queues, and
    // each queue sends its frames whole and in their original order
    for (int round = 0; round < 3; round++) begin
      int returned_before;
      int withdrawn_before;
      returned_before = copies_returned;
      withdrawn_before = withdrawn[6];
      for (int k = 0; k < 8; k++) sent_log[3*8+k] = {};
      for (int n = 0; n < 6; n++) send(round == 0 ? 600 + 100 * n : 150 + 60 * n, 0, -1, '{3}, 2, '0, '0);
      send(300, 0, -1, '{3}, 5, '0, '0);
      send(200, 0, -1, '{3}, 2, '0, '0);
      repeat (20 + 200 * round) @(negedge clk);
      abandon_armed[6] = 1;
      drain();
      if (abandon_armed[6]) fail("no frame on the wire to abandon");
      abandon_armed[6] = 0;
      if (copies_returned - returned_before != 1 + withdrawn[6] - withdrawn_before) begin
        fail($sformatf("abandon returned %0d copies, %0d withdrawn behind the abandoned one",
                       copies_returned - returned_before, withdrawn[6] - withdrawn_before));
      end
      if (sent_log[3*8+2].size() != 7 || sent_log[3*8+5].size() != 1) begin
        fail($sformatf("after the abandon %0d and %0d frames sent, 7 and 1 expected",
                       sent_log[3*8+2].size(), sent_log[3*8+5].size()));
      end
      foreach (sent_log[3*8+2][i]) begin
        if (i > 0 && sent_log[3*8+2][i] < sent_log[3*8+2][i-1]) begin
          fail($sformatf("copy %0d sent after copy %0d of the same queue",
                         sent_log[3*8+2][i], sent_log[3*8+2][i-1]));
        end
      end
      $display("abandon %0d: %0d copies returned, %0d frames withdrawn behind the abandoned one",
               round, copies_returned - returned_before, withdrawn[6] - withdrawn_before);
    end
    if (withdrawn[6] == 0) fail("no frame was behind an abandoned one");

    // counters and buffer state
    total_starts = 0;
    for (int p = 0; p < NP; p++) begin
      int started;
      tbl_read(p, counters);
      started = starts[2*p] + ((2 * p + 1 < NC) ? starts[2*p+1] : 0);
      total_starts += started;
      if (counters[31:0] != 32'(started)) begin
        fail($sformatf("port %0d frames sent %0d, expected %0d", p, counters[31:0], started));
      end
      if (counters[63:32] != 32'(underruns[p])) fail($sformatf("port %0d underrun count", p));
      if (counters[95:64] != 32'(expect_drops[p])) begin
        fail($sformatf("port %0d drops %0d, expected %0d", p, counters[95:64], expect_drops[p]));
      end
    end
    repeat (10) @(negedge clk);
    for (int p = 0; p < NP; p++) begin
      if (got_sent_frames[p] != want_sent_frames[p] || got_sent_bytes[p] != want_sent_bytes[p]) begin
        fail($sformatf("port %0d sent events %0d frames %0d bytes, reports %0d frames %0d bytes", p,
                       got_sent_frames[p], got_sent_bytes[p], want_sent_frames[p],
                       want_sent_bytes[p]));
      end
    end
    if (mem_data.size() != 0) fail($sformatf("%0d cells never released", mem_data.size()));
    scrub_on = 1'b0;
    repeat (10) @(negedge clk);
    if (scrub_reads < 100 || scrub_free < 100)
      fail($sformatf("editor scrubs read %0d waiting beats and %0d free entries", scrub_reads,
                     scrub_free));

    // a free entry is not read, so a double error left in it is not reported
    u_editor.u_in.g_bank[1].u_bank.flip_stored_bit(2, 0);
    u_editor.u_in.g_bank[1].u_bank.flip_stored_bit(2, 1);
    scrub_free = 0;
    @(negedge clk);
    edit_scrub_req.valid = 1'b1;
    edit_scrub_req.table_sel = 4'd0;
    edit_scrub_req.index = 16'(2 * 4 + 1);
    repeat (8) @(negedge clk);
    if (scrub_free != 1) fail("scrub of a free editor entry read it");
    if (faults_other != 0) fail("unexpected fault events");
    for (int c = 0; c < NC; c++) begin
      foreach (ctx_expect[c][i]) begin
        if (ctx_expect[c][i].outcome != OutNone && ctx_expect[c][i].outcome != OutMaybe) begin
          fail($sformatf("context %0d frame %0d never sent", c, ctx_expect[c][i].frame.id));
        end
      end
    end

    if (errors == 0) begin
      $display("PASS tb_egress: %0d frames good, %0d ended bad, %0d copies, %0d starts", frames_ok,
               frames_err, copies_done, total_starts);
    end else begin
      $display("FAIL tb_egress: %0d errors", errors);
    end
    $finish;
  end

endmodule
