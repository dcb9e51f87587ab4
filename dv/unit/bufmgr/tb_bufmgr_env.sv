module tb_bufmgr_env #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgFormal,
    parameter int unsigned Seed = 1,
    parameter int unsigned RandomFrames = 400,
    parameter int unsigned MaxCells = 4,
    parameter string Name = "formal"
) (
    output logic done,
    output int   errors
);

  import tsn_pkg::*;

  localparam int unsigned NumQueues = num_queues(Cfg);
  localparam int unsigned NumPorts = num_ports(Cfg);
  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned NumCopies = Cfg.num_copies;
  localparam int unsigned ReturnDelay = 48;
  localparam int unsigned Watchdog = 400000;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  csr_cfg_t csr_cfg;
  logic alloc_valid;
  logic [CellIdW-1:0] alloc_cell;
  logic cell_wr_valid;
  logic cell_wr_ready;
  logic [CellBits-1:0] cell_wr_data;
  logic cell_wr_link_valid;
  logic [CellIdW-1:0] cell_wr_link_prev;
  logic adm_valid;
  logic adm_ready;
  frame_desc_t adm_desc;
  logic adm_out_valid;
  logic adm_out_ready;
  frame_desc_t adm_out_desc;
  logic enq_valid;
  logic enq_ready;
  frame_desc_t enq_desc;
  logic [NumQueues-1:0] queue_nonempty;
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
  logic [CellIdW:0] free_cells;
  logic cells_full;
  logic [CopyIdW:0] free_copies;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  fault_t fault;
  logic init_done;
  scrub_req_t scrub_req;
  scrub_rsp_t scrub_rsp;

  tsn_bufmgr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_cfg           (csr_cfg),
      .alloc_valid       (alloc_valid),
      .alloc_cell        (alloc_cell),
      .cell_wr_valid     (cell_wr_valid),
      .cell_wr_ready     (cell_wr_ready),
      .cell_wr_data      (cell_wr_data),
      .cell_wr_link_valid(cell_wr_link_valid),
      .cell_wr_link_prev (cell_wr_link_prev),
      .adm_valid         (adm_valid),
      .adm_ready         (adm_ready),
      .adm_desc          (adm_desc),
      .adm_out_valid     (adm_out_valid),
      .adm_out_ready     (adm_out_ready),
      .adm_out_desc      (adm_out_desc),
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
      .cells_full        (cells_full),
      .free_copies       (free_copies),
      .tbl_req           (tbl_req),
      .tbl_rsp           (tbl_rsp),
      .fault             (fault),
      .init_done         (init_done),
      .scrub_req         (scrub_req),
      .scrub_rsp         (scrub_rsp)
  );

  // reference model state
  typedef struct {
    int id;
    int ncells;
    int cells[MaxFrameCells];
    int port_mask;
    int tclass;
    drop_e drop;
    int clear_mask;
    frame_desc_t desc;
    int admitted;
    int kept;
    int copy_count;
  } frame_t;

  typedef struct {
    int ncells;
    int port_mask;
    int tclass;
    drop_e drop;
    int clear_mask;
  } spec_t;

  typedef struct {
    int frame;
    int ncells;
    int queue;
    int copy_id;
    int pos;
    int cell_id;
    bit discard;
  } copy_t;

  typedef struct {
    int start;
    int cons_q[MaxPorts];
    int cons_p[MaxPorts];
    int perm_q[MaxPorts];
    int perm_p[MaxPorts];
    int owned_lo;
    int owned_hi;
    int avail_lo;
    int avail_hi;
  } window_t;

  typedef struct {
    int due;
    int queue;
    int cells;
    int reserved;
  } late_t;

  frame_t frames[int];
  int next_frame_id;
  bit cell_owned[int];
  logic [CellBits-1:0] cell_data[int];
  int cell_link[int];
  int cell_releases[int];
  int cell_frame[int];
  int model_owned;
  int surely_owned;
  int surely_copies;
  bit copy_busy[int];
  int queue_model[NumQueues][$];
  int pending_deq[NumQueues];
  // admission accounting: perm applies returns at once, cons applies them late
  int perm_queue[NumQueues];
  int cons_queue[NumQueues];
  int perm_port[NumPorts];
  int cons_port[NumPorts];
  int perm_reserved;
  int cons_reserved;
  late_t late[$];
  int drop_tally[8];

  // knobs
  spec_t spec_queue[$];
  int random_left;
  bit egress_on;
  bit read_batch;
  bit deq_any_class;
  int flush_pct;
  int clear_pct;
  int adm_gap;
  int adm_out_stall_pct;
  int wr_gap_pct;
  int max_in_flight;
  bit serial_ingress;

  // expected RAM errors
  int expect_fault_index;
  fault_class_e expect_fault_class;
  int faults_seen;
  bit expect_uncorrectable;

  // coverage
  int cov_bypass;
  int cov_same_queue_block;
  int cov_backpressure_adm;
  int cov_flush;
  int cov_cleared;
  int cov_all_cleared;
  int cov_adm_drop;
  int cov_multicast;
  int cov_early_read;
  int cov_same_cell_release;
  int cov_realloc_in_walk;
  int cov_releases;
  int cov_release_wait;
  int cov_drop_held;
  int release_delay;
  int release_stall_pct;
  int last_release_cycle;
  int last_release_cell;
  int walk_cells[int];
  bit release_taken;
  bit requeue_taken;
  int requeue_pct;
  int cov_requeue;
  int cov_requeue_busy;
  int cov_requeue_empty;
  // copy descriptor a returned copy must come back with, by queue and frame
  int returned_copy[string];
  int adm_fires;
  int adm_last_cycle;
  int adm_paired;
  int enq_fires;
  int rate_cycles;
  int rate_frames;
  int max_adm_wait;
  bit mid_fixed;
  int cycle;
  string phase_name;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s %s cycle %0d: %s", Name, phase_name, cycle, msg);
    end
  endtask

  function automatic int popcount(input int mask);
    int n = 0;
    for (int p = 0; p < NumPorts; p++) begin
      n += (mask >> p) & 1;
    end
    return n;
  endfunction

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // ingress: one frame at a time, cells written in the write slots
  frame_t ingress_frame;
  bit ingress_busy;
  bit wr_taken;
  int ingress_pos;
  int frames_in_flight;
  frame_t adm_wait[$];
  frame_t adm_pipe[$];
  window_t win[$];
  int adm_gap_left;
  int enq_cycle[int];

  frame_t mid_queue[$];
  int mid_due[$];
  frame_t enq_frame;
  bit enq_busy;

  // egress: a context per port holds up to three dequeued copies
  copy_t ctx_copies[NumPorts][$];
  bit ctx_reading[NumPorts];
  int deq_fifo[$];
  int deq_port_q;
  bit deq_busy;
  int rd_ctx;
  bit rd_busy;
  copy_t rd_expect[int];
  copy_t release_wait[$];
  int release_due[$];
  int last_read_cell;
  int last_read_cycle;

  function automatic frame_desc_t make_desc(ref frame_t f);
    frame_desc_t d;
    d = '0;
    d.source = SourceW'($urandom);
    d.in_port = PortW'($urandom % NumPorts);
    d.num_cells = 4'(f.ncells);
    d.length = FrameLenW'((f.ncells - 1) * CellBytes + rnd(f.ncells == 1 ? 64 : 1, CellBytes));
    for (int i = 0; i < f.ncells; i++) begin
      d.cells[i] = CellIdW'(f.cells[i]);
    end
    d.ts = {$urandom, $urandom, 16'($urandom)};
    d.ts_valid = 1'b1;
    d.host_ts_req = 1'($urandom);
    d.drop = f.drop;
    d.parse.vlan_valid = 1'($urandom);
    d.parse.rtag_valid = 1'($urandom);
    d.parse.rtag_offset = 7'($urandom);
    d.parse.seq = SeqW'($urandom);
    d.stream_valid = 1'($urandom);
    d.stream = StreamW'($urandom);
    d.vid = VidW'($urandom);
    d.pcp = 3'($urandom);
    d.tclass = ClassW'(f.tclass);
    d.port_mask = MaxPorts'(f.port_mask);
    d.untag_mask = MaxPorts'($urandom);
    d.rtag_strip_mask = MaxPorts'($urandom);
    d.admit_mask = MaxPorts'($urandom);
    return d;
  endfunction

  function automatic frame_rec_t expect_rec(ref frame_t f);
    frame_rec_t r;
    r = '0;
    r.length = f.desc.length;
    r.num_cells = f.desc.num_cells;
    r.in_port = f.desc.in_port;
    r.ts = f.desc.ts;
    r.ts_valid = f.desc.ts_valid;
    r.stream_valid = f.desc.stream_valid;
    r.stream = f.desc.stream;
    r.seq = f.desc.parse.seq;
    r.copy_count = 4'(f.copy_count);
    r.tag_in = f.desc.parse.vlan_valid;
    r.vid = f.desc.vid;
    r.pcp = f.desc.pcp;
    r.untag_mask = f.desc.untag_mask;
    r.rtag_in = f.desc.parse.rtag_valid;
    r.rtag_offset = f.desc.parse.rtag_offset;
    r.rtag_strip_mask = f.desc.rtag_strip_mask;
    r.ts_req = f.desc.host_ts_req;
    return r;
  endfunction

  task automatic start_frame();
    spec_t  s;
    frame_t f;
    if (spec_queue.size() != 0) begin
      s = spec_queue.pop_front();
    end else begin
      s.ncells = rnd(1, MaxCells);
      s.port_mask = int'($urandom) & ((1 << NumPorts) - 1);
      if ($urandom % 4 == 0) begin
        s.port_mask = 1 << rnd(0, NumPorts - 1);
      end
      if ($urandom % 16 == 0) begin
        s.port_mask = 0;
      end
      s.tclass = rnd(0, NumClasses - 1);
      s.drop = ($urandom % 12 == 0) ? drop_e'(rnd(1, 6)) : DropNone;
      s.clear_mask = ($urandom % 100 < clear_pct) ? int'($urandom) : 0;
      random_left--;
    end
    f = '{default: 0, drop: DropNone, desc: '0};
    f.id = next_frame_id++;
    f.ncells = s.ncells;
    f.port_mask = s.port_mask;
    f.tclass = s.tclass;
    f.drop = s.drop;
    f.clear_mask = s.clear_mask;
    ingress_frame = f;
    ingress_busy = 1'b1;
    ingress_pos = 0;
    frames_in_flight++;
  endtask

  // cons bounds only move up at commits; perm bounds only move down at returns
  task automatic window_update();
    int owned;
    int avail;
    owned = NumCells - int'(free_cells);
    for (int i = 0; i < adm_pipe.size(); i++) begin
      for (int p = 0; p < NumPorts; p++) begin
        int q = p * NumClasses + adm_pipe[i].tclass;
        if (cons_queue[q] > win[i].cons_q[p]) win[i].cons_q[p] = cons_queue[q];
        if (cons_port[p] > win[i].cons_p[p]) win[i].cons_p[p] = cons_port[p];
        if (perm_queue[q] < win[i].perm_q[p]) win[i].perm_q[p] = perm_queue[q];
        if (perm_port[p] < win[i].perm_p[p]) win[i].perm_p[p] = perm_port[p];
      end
      if (owned < win[i].owned_lo) win[i].owned_lo = owned;
      if (owned > win[i].owned_hi) win[i].owned_hi = owned;
      avail = int'(free_copies) - cons_reserved;
      if (avail < win[i].avail_lo) win[i].avail_lo = avail;
      avail = int'(free_copies) - perm_reserved;
      if (avail > win[i].avail_hi) win[i].avail_hi = avail;
    end
  endtask

  // admission rule with the window bounds: sure is what must pass, maybe what may pass
  task automatic admission_bounds(input int i, output int sure, output int maybe,
                                  output bit frame_sure, output bit frame_maybe);
    frame_t f;
    int n;
    f = adm_pipe[i];
    n = f.ncells;
    sure = 0;
    maybe = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if ((f.port_mask >> p) & 1) begin
        if (win[i].cons_q[p] + n <= int'(csr_cfg.queue_cell_limit) &&
            win[i].cons_p[p] + n <= int'(csr_cfg.port_cell_limit)) begin
          sure |= 1 << p;
        end
        if (win[i].perm_q[p] + n <= int'(csr_cfg.queue_cell_limit) &&
            win[i].perm_p[p] + n <= int'(csr_cfg.port_cell_limit)) begin
          maybe |= 1 << p;
        end
      end
    end
    frame_sure = f.drop == DropNone && win[i].owned_hi <= int'(csr_cfg.total_cell_limit) &&
        popcount(maybe) + int'(csr_cfg.copy_reserve) <= win[i].avail_lo;
    frame_maybe = f.drop == DropNone && win[i].owned_lo <= int'(csr_cfg.total_cell_limit) &&
        popcount(sure) + int'(csr_cfg.copy_reserve) <= win[i].avail_hi;
  endtask

  task automatic adm_pop_front();
    void'(adm_pipe.pop_front());
    void'(win.pop_front());
  endtask

  task automatic frame_dropped(input frame_t f);
    int reason;
    if (f.drop != DropNone) reason = int'(f.drop);
    else if (f.port_mask == 0) reason = 0;
    else begin
      reason = int'(DropAdmission);
      cov_adm_drop++;
    end
    drop_tally[reason]++;
    for (int i = 0; i < f.ncells; i++) begin
      cell_owned[f.cells[i]] = 1'b0;
      model_owned--;
    end
    frames.delete(f.id);
    frames_in_flight--;
  endtask

  // a frame that left admission silently was dropped
  task automatic check_dropped_front();
    int sure;
    int maybe;
    bit frame_sure;
    bit frame_maybe;
    admission_bounds(0, sure, maybe, frame_sure, frame_maybe);
    if (frame_sure && sure != 0) begin
      fail($sformatf("frame %0d dropped although ports %0h must pass", adm_pipe[0].id, sure));
    end
    frame_dropped(adm_pipe[0]);
    adm_pop_front();
  endtask

  task automatic on_adm_out();
    frame_t f;
    int sure;
    int maybe;
    bit frame_sure;
    bit frame_maybe;
    int mask;
    while (adm_pipe.size() != 0 && adm_out_desc.cells[0] != CellIdW'(adm_pipe[0].cells[0])) begin
      check_dropped_front();
    end
    if (adm_pipe.size() == 0) begin
      fail("admission output without a frame");
      return;
    end
    admission_bounds(0, sure, maybe, frame_sure, frame_maybe);
    f = adm_pipe[0];
    mask = int'(adm_out_desc.admit_mask);
    if ((mask & ~maybe) != 0 || !frame_maybe) begin
      fail($sformatf("frame %0d admitted %0h beyond the limits (may %0h)", f.id, mask, maybe));
    end
    if (frame_sure && (sure & ~mask) != 0) begin
      fail($sformatf("frame %0d admitted %0h, must admit %0h", f.id, mask, sure));
    end
    if (mask == 0) fail("admitted frame with an empty mask");
    begin
      frame_desc_t seen = adm_out_desc;
      seen.admit_mask = f.desc.admit_mask;
      if (seen != f.desc) fail("admission changed the descriptor");
    end
    f.admitted = mask;
    for (int p = 0; p < NumPorts; p++) begin
      if ((mask >> p) & 1) begin
        int q = p * NumClasses + f.tclass;
        perm_queue[q] += f.ncells;
        cons_queue[q] += f.ncells;
        perm_port[p] += f.ncells;
        cons_port[p] += f.ncells;
      end
    end
    perm_reserved += popcount(mask);
    cons_reserved += popcount(mask);
    if (popcount(mask) > 1) cov_multicast++;
    frames[f.id] = f;
    adm_pop_front();
    mid_queue.push_back(f);
    mid_due.push_back(mid_fixed ? cycle + 1 : cycle + rnd(1, 12));
  endtask

  task automatic on_enq(input frame_t f);
    int kept;
    int cleared;
    kept = int'(enq_desc.admit_mask);
    f.kept = kept;
    f.copy_count = popcount(kept);
    cleared = f.admitted & ~kept;
    if (cleared != 0) cov_cleared++;
    for (int p = 0; p < NumPorts; p++) begin
      if ((cleared >> p) & 1) begin
        int q = p * NumClasses + f.tclass;
        perm_queue[q] -= f.ncells;
        perm_port[p] -= f.ncells;
        late.push_back('{due: cycle + ReturnDelay, queue: q, cells: f.ncells, reserved: 0});
      end
      if ((kept >> p) & 1) begin
        queue_model[p*NumClasses+f.tclass].push_back(f.id);
      end
    end
    perm_reserved -= popcount(f.admitted);
    late.push_back('{due: cycle + ReturnDelay, queue: -1, cells: 0,
                   reserved: popcount(f.admitted)});
    if (kept == 0) begin
      cov_all_cleared++;
      drop_tally[7]++;
      for (int i = 0; i < f.ncells; i++) begin
        cell_owned[f.cells[i]] = 1'b0;
        model_owned--;
      end
      frames.delete(f.id);
      frames_in_flight--;
    end else begin
      frames[f.id] = f;
      for (int i = 0; i < f.ncells; i++) begin
        cell_releases[f.cells[i]] = 0;
      end
      surely_owned += f.ncells;
    end
  endtask

  task automatic apply_late();
    while (late.size() != 0 && late[0].due <= cycle) begin
      late_t l = late.pop_front();
      if (l.queue >= 0) begin
        cons_queue[l.queue] -= l.cells;
        cons_port[l.queue/NumClasses] -= l.cells;
      end
      cons_reserved -= l.reserved;
    end
  endtask

  // main cycle: responses, drivers, then transfers decided after the DUT settles
  task automatic step();
    logic [CellBits-1:0] data;
    int cand[$];

    cycle++;
    apply_late();
    window_update();

    // registered responses
    if (rd_rsp_valid) begin
      if (!rd_expect.exists(cycle)) begin
        fail("read response without a request");
      end else begin
        copy_t c = rd_expect[cycle];
        rd_expect.delete(cycle);
        if (int'(rd_rsp.context_id) != 2 * (c.queue / NumClasses)) fail("read context");
        if (rd_rsp.discard != c.discard) fail("read discard flag");
        if (rd_rsp.uncorrectable != (expect_uncorrectable && !c.discard)) begin
          fail("uncorrectable flag");
        end
        if (!c.discard && !expect_uncorrectable && rd_rsp.data != cell_data[c.cell_id]) begin
          fail($sformatf("cell %0d data mismatch", c.cell_id));
        end
        if (c.pos + 1 < c.ncells) begin
          if (int'(rd_rsp.next_cell) != cell_link[c.cell_id]) fail("next cell mismatch");
          if (rd_rsp.last) fail("last flag");
        end else if (!rd_rsp.last) begin
          fail("last flag missing");
        end
      end
    end else if (rd_expect.exists(cycle)) begin
      fail("read response missing at the fixed latency");
      rd_expect.delete(cycle);
    end

    if (deq_rsp_valid) begin
      if (deq_fifo.size() == 0) begin
        fail("dequeue response without a request");
      end else begin
        int q = deq_fifo.pop_front();
        int p = q / NumClasses;
        int fid = queue_model[q].pop_front();
        frame_t f = frames[fid];
        copy_t c;
        pending_deq[q]--;
        if (int'(deq_rsp.head_cell) != f.cells[0]) begin
          fail($sformatf(
               "queue %0d order: head cell %0d, expected %0d", q, deq_rsp.head_cell, f.cells[0]));
        end
        if (deq_rsp.frame != expect_rec(f)) fail($sformatf("frame record of frame %0d", fid));
        if (returned_copy.exists($sformatf("%0d/%0d", q, fid))) begin
          if (int'(deq_rsp.copy) != returned_copy[$sformatf("%0d/%0d", q, fid)]) begin
            fail($sformatf("queue %0d frame %0d came back with copy %0d, returned as %0d", q, fid,
                           deq_rsp.copy, returned_copy[$sformatf("%0d/%0d", q, fid)]));
          end
          returned_copy.delete($sformatf("%0d/%0d", q, fid));
        end
        if (copy_busy.exists(int'(deq_rsp.copy))) fail("copy descriptor handed out twice");
        copy_busy[int'(deq_rsp.copy)] = 1'b1;
        surely_copies++;
        c.frame = fid;
        c.ncells = f.ncells;
        c.queue = q;
        c.copy_id = int'(deq_rsp.copy);
        c.pos = 0;
        c.cell_id = f.cells[0];
        c.discard = ($urandom % 100) < flush_pct;
        if (c.discard) cov_flush++;
        ctx_copies[p].push_back(c);
      end
    end

    // ingress
    if (!ingress_busy && (spec_queue.size() != 0 || random_left > 0) &&
        frames_in_flight < max_in_flight &&
        !(serial_ingress && (adm_wait.size() != 0 || adm_pipe.size() != 0 ||
                             mid_queue.size() != 0 || enq_busy))) begin
      start_frame();
    end
    // a cell offered stays offered until it is taken
    if (wr_taken) begin
      cell_wr_valid = 1'b0;
      cell_wr_link_valid = 1'b0;
      wr_taken = 1'b0;
    end
    if (!cell_wr_valid && ingress_busy && ($urandom % 100) >= wr_gap_pct) begin
      for (int w = 0; w < CellBits / 32; w++) data[w*32+:32] = $urandom;
      cell_wr_valid = 1'b1;
      cell_wr_data = data;
      cell_wr_link_valid = ingress_pos != 0;
      cell_wr_link_prev = ingress_pos != 0 ? CellIdW'(ingress_frame.cells[ingress_pos-1]) : '0;
    end

    // admission input
    adm_valid = 1'b0;
    if (adm_gap_left > 0) adm_gap_left--;
    if (adm_wait.size() != 0 && adm_gap_left == 0) begin
      adm_valid = 1'b1;
      adm_desc  = adm_wait[0].desc;
    end
    adm_out_ready = ($urandom % 100) >= adm_out_stall_pct;

    // enqueue input
    enq_valid = 1'b0;
    if (!enq_busy && mid_queue.size() != 0 && mid_due[0] <= cycle) begin
      enq_frame = mid_queue.pop_front();
      void'(mid_due.pop_front());
      enq_busy = 1'b1;
      enq_frame.desc.admit_mask = MaxPorts'(enq_frame.admitted & ~enq_frame.clear_mask);
    end
    if (enq_busy) begin
      enq_valid = 1'b1;
      enq_desc  = enq_frame.desc;
    end

    // dequeue: a port with room picks a queue that has a linked copy
    if (!deq_busy && egress_on) begin
      cand.delete();
      for (int p = 0; p < NumPorts; p++) begin
        if (ctx_copies[p].size() + deq_pending_port(p) < 3) cand.push_back(p);
      end
      cand.shuffle();
      foreach (cand[i]) begin
        int p = cand[i];
        for (int c = NumClasses - 1; c >= 0; c--) begin
          int q = p * NumClasses + c;
          if (!deq_busy && queue_nonempty[q] && queue_model[q].size() > pending_deq[q] &&
              !(requeue_valid && int'(requeue_req.queue) == q) &&
              (deq_any_class || $urandom % 2 == 0)) begin
            deq_busy   = 1'b1;
            deq_port_q = q;
          end
        end
      end
    end
    deq_valid = deq_busy;
    deq_req.queue = QueueW'(deq_port_q);

    // reads: one context per read slot; in batch mode a frame's copies line up first
    if (!rd_busy && egress_on) begin
      cand.delete();
      for (int p = 0; p < NumPorts; p++) begin
        if (ctx_copies[p].size() != 0 && !ctx_reading[p]) cand.push_back(p);
      end
      if (read_batch && (deq_busy || deq_fifo.size() != 0)) begin
        cand.delete();
      end
      if (cand.size() != 0) begin
        cand.shuffle();
        if (read_batch) begin
          foreach (cand[i]) begin
            if (ctx_copies[cand[i]][0].cell_id == last_read_cell) begin
              cand[0] = cand[i];
            end
          end
        end
        rd_ctx  = cand[0];
        rd_busy = 1'b1;
      end
    end
    rd_valid = rd_busy;
    if (rd_busy) begin
      copy_t c = ctx_copies[rd_ctx][0];
      rd_req.context_id = ContextW'(2 * rd_ctx);
      rd_req.cell_id = CellIdW'(c.cell_id);
      rd_req.copy_count = 4'(frames[c.frame].copy_count);
      rd_req.discard = c.discard;
      rd_req.last = c.pos + 1 == frames[c.frame].ncells;
    end

    // release requests, held until taken; a copy whose queue has no dequeue under way may be
    // returned to the head of its queue instead, as the scheduler does for a withdrawn frame
    if (release_taken) begin
      release_valid = 1'b0;
      release_taken = 1'b0;
    end
    if (requeue_taken) begin
      requeue_valid = 1'b0;
      requeue_taken = 1'b0;
    end
    if (!release_valid && !requeue_valid && release_wait.size() != 0 &&
        release_due[0] <= cycle && ($urandom % 100) >= release_stall_pct &&
        ($urandom % 100) < requeue_pct && pending_deq[release_wait[0].queue] == 0 &&
        !(deq_busy && deq_port_q == release_wait[0].queue)) begin
      copy_t c = release_wait[0];
      requeue_valid = 1'b1;
      requeue_req.copy = CopyIdW'(c.copy_id);
      requeue_req.queue = QueueW'(c.queue);
      requeue_req.head_cell = CellIdW'(frames[c.frame].cells[0]);
      requeue_req.num_cells = 4'(c.ncells);
      requeue_req.copy_count = 4'(frames[c.frame].copy_count);
    end
    if (!release_valid && !requeue_valid && release_wait.size() != 0 &&
        release_due[0] <= cycle && ($urandom % 100) >= release_stall_pct) begin
      copy_t c = release_wait[0];
      release_valid = 1'b1;
      release_req.copy = CopyIdW'(c.copy_id);
      release_req.queue = QueueW'(c.queue);
      release_req.head_cell = CellIdW'(frames[c.frame].cells[0]);
      release_req.num_cells = 4'(c.ncells);
      release_req.copy_count = 4'(frames[c.frame].copy_count);
    end

    // transfers
    #1;
    if (cell_wr_valid && cell_wr_ready) begin
      int c = int'(alloc_cell);
      // a cell of a frame still in admission coming back means that frame was dropped
      for (int i = 0; i < adm_pipe.size(); i++) begin
        for (int k = 0; k < adm_pipe[i].ncells; k++) begin
          if (adm_pipe[i].cells[k] == c) begin
            repeat (i + 1) check_dropped_front();
            i = adm_pipe.size();
            break;
          end
        end
      end
      if (!alloc_valid) fail("write accepted without a free cell");
      if (walk_cells.exists(c)) cov_realloc_in_walk++;
      if (cell_owned.exists(c) && cell_owned[c]) begin
        fail($sformatf(
             "cell %0d allocated twice (frame %0d, in model %0d, reads %0d)",
             c,
             cell_frame[c],
             frames.exists(
                 cell_frame[c]
             ),
             cell_releases.exists(
                 c
             ) ? cell_releases[c] : -1
             ));
      end
      if (c >= NumCells) fail("cell number out of range");
      cell_owned[c] = 1'b1;
      model_owned++;
      cell_data[c] = cell_wr_data;
      if (ingress_pos != 0) cell_link[ingress_frame.cells[ingress_pos-1]] = c;
      ingress_frame.cells[ingress_pos] = c;
      cell_frame[c] = ingress_frame.id;
      ingress_pos++;
      wr_taken = 1'b1;
      if (ingress_pos == ingress_frame.ncells) begin
        ingress_frame.desc = make_desc(ingress_frame);
        adm_wait.push_back(ingress_frame);
        ingress_busy = 1'b0;
      end
    end

    if (phase_name == "rate" && adm_wait.size() > max_adm_wait) max_adm_wait = adm_wait.size();
    if (adm_valid && adm_ready) begin
      frame_t  f = adm_wait.pop_front();
      window_t w;
      adm_fires++;
      if (cycle - adm_last_cycle == 2) adm_paired++;
      adm_last_cycle = cycle;
      w.start = cycle;
      for (int p = 0; p < MaxPorts; p++) begin
        w.cons_q[p] = -1;
        w.cons_p[p] = -1;
        w.perm_q[p] = 1 << 30;
        w.perm_p[p] = 1 << 30;
      end
      w.owned_lo = 1 << 30;
      w.owned_hi = -1;
      w.avail_lo = 1 << 30;
      w.avail_hi = -(1 << 30);
      adm_pipe.push_back(f);
      win.push_back(w);
      window_update();
      adm_gap_left = adm_gap;
    end else if (adm_valid) begin
      cov_backpressure_adm++;
    end

    if (adm_out_valid && adm_out_ready) begin
      on_adm_out();
    end

    if (enq_valid && enq_ready) begin
      enq_fires++;
      enq_cycle[enq_frame.id] = cycle;
      on_enq(enq_frame);
      enq_busy = 1'b0;
    end

    if (requeue_valid && requeue_ready) begin
      copy_t c = release_wait.pop_front();
      void'(release_due.pop_front());
      requeue_taken = 1'b1;
      if (queue_model[c.queue].size() == 0) cov_requeue_empty++;
      queue_model[c.queue].push_front(c.frame);
      returned_copy[$sformatf("%0d/%0d", c.queue, c.frame)] = c.copy_id;
      copy_busy.delete(c.copy_id);
      surely_copies--;
      cov_requeue++;
    end else if (requeue_valid) begin
      cov_requeue_busy++;
    end

    if (release_valid && release_ready) begin
      copy_t  c = release_wait.pop_front();
      frame_t f = frames[c.frame];
      int q = c.queue;
      void'(release_due.pop_front());
      release_taken = 1'b1;
      for (int i = 0; i < f.ncells; i++) begin
        int cell_id = f.cells[i];
        if (!cell_owned.exists(cell_id) || !cell_owned[cell_id]) begin
          fail($sformatf("release of free cell_id %0d", cell_id));
        end
        cell_releases[cell_id]++;
        if (cell_releases[cell_id] > f.copy_count) fail("more releases than copies");
        // the walk frees the cell_id in one of the next slots, so it counts as free from here
        if (cell_releases[cell_id] == f.copy_count) begin
          cell_owned[cell_id] = 1'b0;
          model_owned--;
          surely_owned--;
          walk_cells[cell_id] = cycle;
        end
      end
      if (cycle - last_release_cycle <= 2 * f.ncells + 2 && last_release_cell == f.cells[0]) begin
        cov_same_cell_release++;
      end
      last_release_cycle = cycle;
      last_release_cell = f.cells[0];
      copy_busy.delete(c.copy_id);
      surely_copies--;
      perm_queue[q] -= f.ncells;
      perm_port[q/NumClasses] -= f.ncells;
      late.push_back('{due: cycle + ReturnDelay, queue: q, cells: f.ncells, reserved: 0});
      retire_copy(c.frame);
      cov_releases++;
    end else if (release_valid) begin
      cov_release_wait++;
    end
    foreach (walk_cells[k]) begin
      if (walk_cells[k] + 2 * MaxFrameCells + 8 < cycle) walk_cells.delete(k);
    end
    if (u_dut.u_cells.u_release.execute && u_dut.u_cells.u_release.bypass) cov_bypass++;
    if (u_dut.u_cells.drop_push_valid && !u_dut.u_cells.drop_push_ready) cov_drop_held++;

    if (deq_valid && deq_ready) begin
      deq_fifo.push_back(deq_port_q);
      pending_deq[deq_port_q]++;
      deq_busy = 1'b0;
    end else if (deq_valid) begin
      cov_same_queue_block++;
    end

    if (rd_valid && rd_ready) begin
      copy_t  c = ctx_copies[rd_ctx][0];
      frame_t f = frames[c.frame];
      if (!cell_owned.exists(c.cell_id) || !cell_owned[c.cell_id]) begin
        fail($sformatf("read of free cell %0d", c.cell_id));
      end
      last_read_cell  = c.cell_id;
      last_read_cycle = cycle;
      if (c.pos == 0 && cell_releases[c.cell_id] == 0 &&
          cycle <= enq_cycle[c.frame] + popcount(f.kept) + 1) begin
        cov_early_read++;
      end
      rd_expect[cycle+2] = c;
      ctx_reading[rd_ctx] = 1'b1;
      rd_busy = 1'b0;
      // the context moves on once the response is back
      if (c.pos + 1 == f.ncells) begin
        void'(ctx_copies[rd_ctx].pop_front());
        // released once the last response is back, as the scheduler does
        release_wait.push_back(c);
        release_due.push_back(cycle + 3 + (release_delay > 0 ? $urandom % release_delay : 0));
      end else begin
        ctx_copies[rd_ctx][0].pos++;
        ctx_copies[rd_ctx][0].cell_id = cell_link[c.cell_id];
      end
    end

    // read contexts wait for their response before the next read
    for (int p = 0; p < NumPorts; p++) begin
      bit waiting = 1'b0;
      foreach (rd_expect[k]) begin
        if (int'(rd_expect[k].queue / NumClasses) == p) waiting = 1'b1;
      end
      ctx_reading[p] = waiting;
    end

    // a frame that never left admission was dropped
    if (adm_pipe.size() != 0 && adm_wait.size() == 0 && !adm_valid && !adm_out_valid &&
        cycle - win[$].start > 100) begin
      while (adm_pipe.size() != 0) check_dropped_front();
    end

    // every-cycle checks
    if (int'(NumCells) - int'(free_cells) < surely_owned) begin
      fail($sformatf("free cells %0d but %0d cells are surely owned", free_cells, surely_owned));
    end
    if (int'(free_copies) > int'(NumCopies) - surely_copies) begin
      fail("free copies above the copies in use");
    end
    if (fault.valid) begin
      if (int'(fault.index) == expect_fault_index && fault.fault_class == expect_fault_class &&
          fault.unit == UnitBufmgr) begin
        faults_seen++;
      end else begin
        fail($sformatf("fault class %0d with index %0d", fault.fault_class, fault.index));
      end
    end
  endtask

  function automatic int deq_pending_port(input int p);
    int n = 0;
    foreach (deq_fifo[i]) begin
      if (deq_fifo[i] / NumClasses == p) n++;
    end
    if (deq_busy && deq_port_q / NumClasses == p) n++;
    return n;
  endfunction

  int copies_left[int];

  task automatic retire_copy(input int fid);
    if (!copies_left.exists(fid)) copies_left[fid] = frames[fid].copy_count;
    copies_left[fid]--;
    if (copies_left[fid] == 0) begin
      copies_left.delete(fid);
      frames.delete(fid);
      frames_in_flight--;
    end
  endtask

  // the cycle machine runs in one process; the sequence only waits
  bit running;

  always @(negedge clk) begin
    if (running) step();
  end

  localparam int unsigned CellW = $clog2(NumCells);
  localparam int unsigned CopyW = $clog2(NumCopies);
  localparam int unsigned WalkLen = (NumCopies > 2 * NumCells) ? NumCopies : 2 * NumCells;

  int scrub_bad[string];
  int scrub_words[string];

  // The sequence and its helpers are methods of a class because Verilator inlines module
  // tasks and functions into their caller, which made the sequence one coroutine of tens of
  // thousands of lines per instance.
  class test_set;

    // table read, one request at a time
    task automatic tbl_read(input int table_sel, input int index, output logic [127:0] data,
                            output bit error);
      @(negedge clk);
      #2;
      tbl_req = '0;
      tbl_req.valid = 1'b1;
      tbl_req.table_sel = 4'(table_sel);
      tbl_req.index = 16'(index);
      @(negedge clk);
      #2;
      tbl_req = '0;
      if (!tbl_rsp.valid) fail("table response missing");
      data  = tbl_rsp.rdata;
      error = tbl_rsp.error;
    endtask

    task automatic run_cycles(input int n);
      repeat (n) @(negedge clk);
    endtask

    function automatic bit idle();
      bit busy = ingress_busy || adm_wait.size() != 0 || adm_pipe.size() != 0 ||
          mid_queue.size() != 0 || enq_busy || deq_busy || rd_busy || deq_fifo.size() != 0 ||
          rd_expect.size() != 0 || release_wait.size() != 0 || (release_valid && !release_taken) ||
          (requeue_valid && !requeue_taken) || spec_queue.size() != 0 ||
          random_left > 0;
      for (int p = 0; p < NumPorts; p++) busy |= ctx_copies[p].size() != 0;
      if (egress_on) begin
        for (int q = 0; q < NumQueues; q++) busy |= queue_model[q].size() != 0;
      end
      return !busy;
    endfunction

    // run until everything sent has left, then settle
    task automatic drain(input bit expect_empty);
      int guard = 0;
      while (!idle()) begin
        run_cycles(1);
        guard++;
        if (guard > Watchdog) begin
          fail("drain did not finish");
          return;
        end
      end
      run_cycles(ReturnDelay + 8);
      if (expect_empty) check_empty();
    endtask

    task automatic check_empty();
      logic [127:0] data;
      bit error;
      if (int'(free_cells) != NumCells - model_owned) begin
        fail($sformatf("free cells %0d, model %0d", free_cells, NumCells - model_owned));
      end
      if (model_owned != 0) fail($sformatf("model still owns %0d cells", model_owned));
      if (int'(free_copies) != NumCopies) fail($sformatf("free copies %0d", free_copies));
      tbl_read(0, 0, data, error);
      if (error || data[15:0] != 16'(NumCells) || data[31:16] != 16'(NumCopies) ||
          data[47:32] != 0 || data[63:48] != 0 || !data[64]) begin
        fail($sformatf("status table %h", data[64:0]));
      end
      for (int q = 0; q < NumQueues; q++) begin
        tbl_read(1, q, data, error);
        if (error || data[47:32] != 0 || data[63:48] != 0 || data[64]) begin
          fail($sformatf("queue %0d table %h", q, data[64:0]));
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        tbl_read(3, p, data, error);
        if (error || data[15:0] != 0) fail($sformatf("port %0d cells %0d", p, data[15:0]));
      end
      for (int r = 0; r < 8; r++) begin
        tbl_read(2, r, data, error);
        if (error || int'(data[31:0]) != drop_tally[r]) begin
          fail($sformatf("drop counter %0d is %0d, expected %0d", r, data[31:0], drop_tally[r]));
        end
      end
      tbl_read(1, NumQueues, data, error);
      if (!error) fail("table index past the queues accepted");
      tbl_read(9, 0, data, error);
      if (!error) fail("unknown table accepted");
    endtask

    task automatic set_limits(input int queue_limit, input int port_limit, input int total_limit,
                              input int reserve);
      csr_cfg.queue_cell_limit = CellCountW'(queue_limit);
      csr_cfg.port_cell_limit = CellCountW'(port_limit);
      csr_cfg.total_cell_limit = CellCountW'(total_limit);
      csr_cfg.copy_reserve = (CopyIdW + 1)'(reserve);
    endtask

    task automatic defaults();
      egress_on = 1'b1;
      read_batch = 1'b0;
      deq_any_class = 1'b1;
      flush_pct = 10;
      clear_pct = 15;
      adm_gap = 0;
      adm_out_stall_pct = 20;
      wr_gap_pct = 10;
      max_in_flight = 1 << 20;
      serial_ingress = 1'b0;
      release_delay = 24;
      release_stall_pct = 10;
      requeue_pct = 0;
      set_limits(NumCells, NumCells, NumCells, 0);
    endtask

    function automatic spec_t spec(input int ncells, input int mask, input int tclass,
                                   input drop_e drop, input int clear_mask);
      return
      '{ncells: ncells, port_mask: mask, tclass: tclass, drop: drop, clear_mask: clear_mask}
      ;
    endfunction

    // stored words against the code rule (Hsiao columns of odd weight three and up, lightest
    // first, then by value), one codeword per 64 data bits, check bits above the data
    function automatic int check_width(input int data_w);
      if (data_w < 3) return data_w + 2;
      return $clog2(data_w + $clog2(data_w) + 1) + 1;
    endfunction

    function automatic bit codeword_ok(input logic [1023:0] code, input int data_w);
      int check_w;
      int column;
      logic [15:0] syndrome;
      check_w = check_width(data_w);
      column = 0;
      syndrome = '0;
      for (int i = 0; i < check_w; i++) syndrome[i] = code[data_w+i];
      for (int i = 0; i < data_w + check_w; i++) begin
        if ($isunknown(code[i])) return 1'b0;
      end
      for (int weight = 3; weight <= check_w; weight += 2) begin
        for (int v = 0; v < (1 << check_w); v++) begin
          if ($countones(v) == weight && column < data_w) begin
            if (code[column]) syndrome ^= 16'(v);
            column++;
          end
        end
      end
      return syndrome == '0;
    endfunction

    function automatic bit stored_ok(input logic [1023:0] raw, input int width);
      int offset;
      int data_w;
      offset = 0;
      for (int left = width; left > 0; left -= 64) begin
        data_w = (left > 64) ? 64 : left;
        if (!codeword_ok(raw >> offset, data_w)) return 1'b0;
        offset += data_w + check_width(data_w);
      end
      return 1'b1;
    endfunction

    task automatic scrub_count(input string ram, input bit good);
      if (!scrub_words.exists(ram)) begin
        scrub_words[ram] = 0;
        scrub_bad[ram]   = 0;
      end
      scrub_words[ram]++;
      if (!good) scrub_bad[ram]++;
    endtask

    // every word of every protected RAM and state register, read behind the DUT's ports
    task automatic scrub_pass();
      logic [1023:0] raw;
      scrub_bad.delete();
      scrub_words.delete();
      for (int i = 0; i < NumCells; i++) begin
        u_dut.u_cells.g_bank[0].u_bank.read_stored_word(i, raw);
        scrub_count("bank 0", stored_ok(raw, BeatBits));
        u_dut.u_cells.g_bank[1].u_bank.read_stored_word(i, raw);
        scrub_count("bank 1", stored_ok(raw, BeatBits));
        u_dut.u_cells.g_bank[2].u_bank.read_stored_word(i, raw);
        scrub_count("bank 2", stored_ok(raw, BeatBits));
        u_dut.u_cells.g_bank[3].u_bank.read_stored_word(i, raw);
        scrub_count("bank 3", stored_ok(raw, BeatBits));
        u_dut.u_cells.u_link.read_stored_word(i, raw);
        scrub_count("cell link", stored_ok(raw, CellW));
        u_dut.u_cells.u_release.u_count.read_stored_word(i, raw);
        scrub_count("release count", stored_ok(raw, 4));
        u_dut.u_cells.u_pool.u_fifo.read_stored_word(i, raw);
        scrub_count("free cell FIFO", stored_ok(raw, CellW));
        u_dut.u_queue.u_rec.read_stored_word(i, raw);
        scrub_count("frame descriptor", stored_ok(raw, $bits(frame_rec_t)));
      end
      for (int i = 0; i < NumCopies; i++) begin
        u_dut.u_queue.u_copy_head.read_stored_word(i, raw);
        scrub_count("copy head", stored_ok(raw, CellW));
        u_dut.u_queue.u_copy_next.read_stored_word(i, raw);
        scrub_count("copy next", stored_ok(raw, CopyW));
        u_dut.u_queue.u_pool.u_fifo.read_stored_word(i, raw);
        scrub_count("free copy FIFO", stored_ok(raw, CopyW));
      end
      for (int q = 0; q < NumQueues; q++) begin
        scrub_count("queue head", codeword_ok(u_dut.u_queue.head_code_q[q], CopyW));
        scrub_count("queue tail", codeword_ok(u_dut.u_queue.tail_code_q[q], CopyW));
        scrub_count("queue count", codeword_ok(u_dut.u_queue.count_code_q[q], CopyW + 1));
        scrub_count("queue cells", codeword_ok(u_dut.u_adm.queue_code_q[q], CellCountW));
      end
      for (int p = 0; p < NumPorts; p++) begin
        scrub_count("port cells", codeword_ok(u_dut.u_adm.port_code_q[p], CellCountW));
      end
    endtask

    // directed: post-reset walk from random RAM contents, then a full scrub pass
    task automatic walk_case();
      int walk_cycles;
      string rams[$];
      phase_name = "walk";
      scrub_pass();
      rams = '{"bank 0", "bank 1", "bank 2", "bank 3", "cell link", "release count",
               "free cell FIFO", "frame descriptor", "copy head", "copy next", "free copy FIFO"};
      // the case means nothing unless the arrays start with bad check bits
      foreach (rams[i]) begin
        if (2 * scrub_bad[rams[i]] < scrub_words[rams[i]]) begin
          fail($sformatf("%s starts with %0d of %0d words bad, not random", rams[i],
                         scrub_bad[rams[i]], scrub_words[rams[i]]));
        end
      end
      rst_n = 1'b1;
      walk_cycles = 0;
      while (!init_done) begin
        @(posedge clk);
        #1;
        walk_cycles++;
        if (!init_done && (alloc_valid || cell_wr_ready || rd_ready || adm_ready || deq_ready ||
            queue_nonempty != '0)) begin
          fail("a port is open during the walk");
        end
        if (fault.valid) fail("fault during the walk");
        if (walk_cycles > 2 * WalkLen) begin
          fail("walk did not end");
          break;
        end
      end
      if (walk_cycles < 2 * NumCells || walk_cycles > WalkLen + 2) begin
        fail($sformatf("walk took %0d cycles for %0d cells and %0d copies", walk_cycles, NumCells,
                       NumCopies));
      end
      scrub_pass();
      foreach (scrub_words[ram]) begin
        if (scrub_bad[ram] != 0) begin
          fail($sformatf("%s: %0d of %0d words bad after the walk", ram, scrub_bad[ram],
                         scrub_words[ram]));
        end
      end
      if (scrub_words.size() != 16) fail("scrub pass missed a RAM");
      $display("%s: walk of %0d cycles, %0d RAMs and state arrays clean", Name, walk_cycles,
               scrub_words.size());
    endtask

    task automatic drain_until_enqueued();
      int guard = 0;
      while (spec_queue.size() != 0 || ingress_busy || adm_wait.size() != 0 ||
             adm_pipe.size() != 0 || mid_queue.size() != 0 || enq_busy) begin
        run_cycles(1);
        guard++;
        if (guard > Watchdog) begin
          fail("enqueue did not finish");
          return;
        end
      end
    endtask

    task automatic check_queue_cells(input int q, input int cells);
      logic [127:0] data;
      bit error;
      tbl_read(1, q, data, error);
      if (error || int'(data[63:48]) != cells) begin
        fail($sformatf("queue %0d holds %0d cells, expected %0d", q, data[63:48], cells));
      end
    endtask

    task automatic bypass();
      // directed: copies of one-cell frames released back to back, so that a step finds the
      // count of the same cell still being written by the step before it
      phase_name = "bypass";
      read_batch = 1'b1;
      release_delay = 0;
      release_stall_pct = 0;
      egress_on = 1'b0;
      spec_queue.push_back(spec(1, 3, 0, DropNone, 0));
      spec_queue.push_back(spec(1, 7, 5, DropNone, 0));
      spec_queue.push_back(spec(2, 5, 2, DropNone, 0));
      drain_until_enqueued();
      egress_on = 1'b1;
      drain(1'b1);
      if (cov_bypass < 2) fail("back-to-back releases of one cell not produced");
      defaults();
    endtask

    task automatic release_walks();
      // directed: one-cell broadcast frames back to back, then multi-cell multicast frames
      // whose copies release the same cells in consecutive slots while new frames take the
      // cells the walks free
      int bypass_before = cov_bypass;
      int same_before = cov_same_cell_release;
      phase_name = "release walks";
      release_delay = 0;
      release_stall_pct = 0;
      flush_pct = 0;
      read_batch = 1'b1;
      for (int i = 0; i < 24; i++) begin
        spec_queue.push_back(spec(1, (1 << NumPorts) - 1, i % NumClasses, DropNone, 0));
      end
      drain(1'b1);
      read_batch = 1'b0;
      for (int i = 0; i < 40; i++) begin
        spec_queue.push_back(spec(1 + i % MaxCells, 3 + (i % 5) * 4, i % NumClasses, DropNone, 0));
      end
      drain(1'b1);
      if (cov_bypass - bypass_before < 8) fail("too few bypassed release steps");
      if (cov_same_cell_release - same_before < 8) fail("too few consecutive releases of a frame");
      defaults();
    endtask

    task automatic early_read();
      // directed: a copy dequeued and read while the other copies are still being linked
      phase_name = "early read";
      read_batch = 1'b0;
      for (int i = 0; i < 6; i++) spec_queue.push_back(spec(1, (1 << NumPorts) - 1, 1, DropNone, 0));
      drain(1'b1);
    endtask

    task automatic cleared();
      // directed: admitted copies removed before enqueue
      phase_name = "cleared";
      spec_queue.push_back(spec(2, 3, 3, DropNone, 1));
      spec_queue.push_back(spec(1, 6, 3, DropNone, 6));
      spec_queue.push_back(spec(3, 1, 4, DropNone, 1));
      drain(1'b1);
      if (cov_cleared < 3 || cov_all_cleared < 2) fail("cleared copies not produced");
    endtask

    task automatic limits();
      // directed: drops by reason with exact limits, egress stopped
      phase_name = "limits";
      egress_on = 1'b0;
      adm_gap = 30;
      set_limits(3, 4, NumCells, 0);
      spec_queue.push_back(spec(2, 1, 0, DropNone, 0));
      spec_queue.push_back(spec(2, 1, 0, DropNone, 0));
      spec_queue.push_back(spec(1, 1, 0, DropNone, 0));
      spec_queue.push_back(spec(1, 1, 1, DropNone, 0));
      spec_queue.push_back(spec(1, 1, 2, DropNone, 0));
      spec_queue.push_back(spec(1, 0, 2, DropNone, 0));
      spec_queue.push_back(spec(1, 2, 2, DropFilter, 0));
      spec_queue.push_back(spec(1, 2, 2, DropRxError, 0));
      drain_until_enqueued();
      run_cycles(ReturnDelay + 8);
      check_queue_cells(0, 3);
      check_queue_cells(1, 1);
      check_queue_cells(2, 0);
      egress_on = 1'b1;
      drain(1'b1);
      set_limits(NumCells, NumCells, 3, 0);
      serial_ingress = 1'b1;
      egress_on = 1'b0;
      spec_queue.push_back(spec(2, 1, 0, DropNone, 0));
      spec_queue.push_back(spec(1, 2, 0, DropNone, 0));
      spec_queue.push_back(spec(1, 2, 1, DropNone, 0));
      drain_until_enqueued();
      run_cycles(ReturnDelay + 8);
      check_queue_cells(0, 2);
      check_queue_cells(NumClasses, 1);
      check_queue_cells(NumClasses + 1, 0);
      egress_on = 1'b1;
      drain(1'b1);
      set_limits(NumCells, NumCells, NumCells, NumCopies - 3);
      egress_on = 1'b0;
      spec_queue.push_back(spec(1, 3, 0, DropNone, 0));
      spec_queue.push_back(spec(1, 3, 1, DropNone, 0));
      spec_queue.push_back(spec(1, 1, 2, DropNone, 0));
      drain_until_enqueued();
      run_cycles(ReturnDelay + 8);
      check_queue_cells(0, 1);
      check_queue_cells(NumClasses, 1);
      check_queue_cells(1, 0);
      check_queue_cells(2, 1);
      egress_on = 1'b1;
      drain(1'b1);
      defaults();

      // The same limits with the frames back to back and no output stalls, so that every frame
      // is checked while the one before it commits.
      egress_on = 1'b0;
      adm_gap = 0;
      wr_gap_pct = 0;
      adm_out_stall_pct = 0;
      set_limits(3, 4, NumCells, 0);
      begin
        int paired_before;
        paired_before = adm_paired;
        spec_queue.push_back(spec(2, 1, 0, DropNone, 0));
        spec_queue.push_back(spec(1, 1, 0, DropNone, 0));
        spec_queue.push_back(spec(1, 1, 0, DropNone, 0));
        spec_queue.push_back(spec(1, 1, 1, DropNone, 0));
        spec_queue.push_back(spec(1, 1, 2, DropNone, 0));
        spec_queue.push_back(spec(1, 1, 1, DropNone, 0));
        drain_until_enqueued();
        if (adm_paired - paired_before < 4) begin
          fail($sformatf("only %0d frames followed the one before by two cycles",
                         adm_paired - paired_before));
        end
      end
      run_cycles(ReturnDelay + 8);
      check_queue_cells(0, 3);
      check_queue_cells(1, 1);
      check_queue_cells(2, 0);
      egress_on = 1'b1;
      drain(1'b1);
      defaults();
    endtask

    task automatic rate();
      // directed: back-to-back single-cell frames of one or two copies at the write rate
      phase_name = "rate";
      wr_gap_pct = 0;
      adm_out_stall_pct = 0;
      flush_pct = 0;
      mid_fixed = 1'b1;
      egress_on = 1'b0;
      begin
        int frames_sent;
        int drops_before;
        int first;
        int adm_first;
        int enq_first;
        frames_sent = (NumCells * 3 / 4 < 64) ? NumCells * 3 / 4 : 64;
        drops_before = drop_tally[int'(DropAdmission)];
        first = cycle;
        adm_first = adm_fires;
        enq_first = enq_fires;
        for (int i = 0; i < frames_sent; i++) begin
          spec_queue.push_back(
              spec(1, (i % 3 == 0) ? 1 : ((i % 3 == 1) ? 3 : 6), i % NumClasses, DropNone, 0));
        end
        drain_until_enqueued();
        rate_cycles = cycle - first;
        rate_frames = frames_sent;
        if (adm_fires - adm_first != frames_sent || enq_fires - enq_first != frames_sent ||
            drop_tally[int'(DropAdmission)] != drops_before) begin
          fail($sformatf(
               "rate frames lost: %0d admitted, %0d enqueued, %0d dropped",
               adm_fires - adm_first,
               enq_fires - enq_first,
               drop_tally[int'(DropAdmission)] - drops_before
               ));
        end
        if (rate_cycles > 2 * frames_sent + 40) begin
          fail($sformatf(
               "%0d frames took %0d cycles through admission and enqueue", frames_sent, rate_cycles));
        end
        if (max_adm_wait > 1) fail($sformatf("admission backlog of %0d frames", max_adm_wait));
      end
      mid_fixed = 1'b0;
      egress_on = 1'b1;
      drain(1'b1);
      defaults();
    endtask

    task automatic random_traffic();
      // random traffic
      phase_name  = "random";
      random_left = RandomFrames;
      drain(1'b1);
    endtask

    // random traffic in which a third of the copies go back to the head of their queue once
    // read, then come back with their own copy descriptor in their place; the free counts and
    // the queue and port cell counts must still return to their idle values
    task automatic requeue();
      int returned_before = cov_requeue;
      phase_name  = "requeue";
      requeue_pct = 35;
      random_left = RandomFrames / 2;
      drain(1'b1);
      requeue_pct = 0;
      if (cov_requeue - returned_before < 20) fail("too few copies returned to their queue");
    endtask

    task automatic tight();
      // random traffic against tight limits and a slow egress
      phase_name = "tight";
      set_limits(NumCells / 4, NumCells / 2, NumCells * 3 / 4, NumCopies / 4);
      clear_pct = 30;
      flush_pct = 25;
      deq_any_class = 1'b0;
      random_left = RandomFrames;
      drain(1'b1);
    endtask
  endclass

  test_set tests;

  // The random start value of an array is one word repeated in every entry, so an unlucky seed
  // leaves a whole RAM with good check bits. Each word is filled on its own before the walk, from
  // a xorshift generator that leaves the sequence of $urandom untouched.
  int unsigned fill_state = Seed;

  function automatic logic [1023:0] random_word();
    logic [1023:0] word;
    for (int i = 0; i < 32; i++) begin
      fill_state ^= fill_state << 13;
      fill_state ^= fill_state >> 17;
      fill_state ^= fill_state << 5;
      word[32*i+:32] = fill_state;
    end
    return word;
  endfunction

  task automatic randomize_rams();
    for (int i = 0; i < NumCells; i++) begin
      u_dut.u_cells.g_bank[0].u_bank.write_stored_word(i, random_word());
      u_dut.u_cells.g_bank[1].u_bank.write_stored_word(i, random_word());
      u_dut.u_cells.g_bank[2].u_bank.write_stored_word(i, random_word());
      u_dut.u_cells.g_bank[3].u_bank.write_stored_word(i, random_word());
      u_dut.u_cells.u_link.write_stored_word(i, random_word());
      u_dut.u_cells.u_release.u_count.write_stored_word(i, random_word());
      u_dut.u_cells.u_pool.u_fifo.write_stored_word(i, random_word());
      u_dut.u_queue.u_rec.write_stored_word(i, random_word());
    end
    for (int i = 0; i < NumCopies; i++) begin
      u_dut.u_queue.u_copy_head.write_stored_word(i, random_word());
      u_dut.u_queue.u_copy_next.write_stored_word(i, random_word());
      u_dut.u_queue.u_pool.u_fifo.write_stored_word(i, random_word());
    end
  endtask

  // blocking writes into DUT state are refused inside a class method
  task automatic ecc_case(input int ram, input bit double_error);
    int fid;
    int c;
    egress_on = 1'b0;
    spec_queue.push_back(tests.spec(1, 1, 0, DropNone, 0));
    tests.drain_until_enqueued();
    tests.run_cycles(4);
    fid = queue_model[0][$];
    c   = frames[fid].cells[0];
    @(negedge clk);
    #2;
    case (ram)
      0: begin
        u_dut.u_cells.g_bank[0].u_bank.flip_stored_bit(c, 3);
        if (double_error) begin
          u_dut.u_cells.g_bank[0].u_bank.flip_stored_bit(c, 4);
        end
      end
      5: u_dut.u_cells.u_release.u_count.flip_stored_bit(c, 1);
      default: u_dut.u_queue.count_code_q[0][0] = ~u_dut.u_queue.count_code_q[0][0];
    endcase
    // the record names the word: the cell for the bank and the release count, the queue for
    // the queue count
    expect_fault_index = (ram == 0 || ram == 5) ? c : 0;
    expect_fault_class = double_error ? FaultUncorrectable : FaultCorrected;
    expect_uncorrectable = double_error;
    faults_seen = 0;
    egress_on = 1'b1;
    tests.drain(1'b1);
    if (faults_seen != 1) begin
      fail($sformatf("RAM %0d error reported %0d times", ram, faults_seen));
    end
    expect_fault_index   = -1;
    expect_uncorrectable = 1'b0;
  endtask

  // scrub port: tables by table_sel, each fault naming the word scrubbed
  localparam int NumScrubTables = 8;
  localparam int ScrubQueueState = 7;

  int scrub_answers[NumScrubTables];
  int scrub_cancels[NumScrubTables];
  bit scrub_run;
  bit scrub_busy;
  bit scrub_fire_seen;
  bit scrub_done_seen;
  bit scrub_cancel_seen;

  always @(posedge clk) begin
    scrub_fire_seen = scrub_req.valid && scrub_rsp.ready;
    scrub_done_seen = scrub_rsp.done;
    scrub_cancel_seen = scrub_rsp.cancelled;
  end

  function automatic int scrub_entries(input int t);
    case (t)
      5, 6: return NumCopies;
      ScrubQueueState: return NumQueues;
      default: return NumCells;
    endcase
  endfunction

  // one request, held until taken, and its answer
  task automatic scrub_request(input int t, input int index, output bit cancelled);
    int guard = 0;
    @(negedge clk);
    #2;
    scrub_req = '{valid: 1'b1, table_sel: 4'(t), index: 16'(index)};
    do begin
      @(negedge clk);
      guard++;
    end while (!scrub_fire_seen && guard < 10_000);
    #2;
    scrub_req = '0;
    while (!scrub_done_seen && guard < 10_000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 10_000) fail($sformatf("scrub of table %0d index %0d not answered", t, index));
    cancelled = scrub_cancel_seen;
    scrub_answers[t]++;
    if (cancelled) scrub_cancels[t]++;
  endtask

  // the word that the datapath is about to write or has just read, or now and then any word
  function automatic int scrub_hot_index(input int t);
    int n = scrub_entries(t);
    if ($urandom % 4 == 0) return int'($urandom % n);
    case (t)
      0: return int'(alloc_cell) % n;
      1: return int'(cell_wr_link_prev) % n;
      2: return int'(u_dut.u_cells.u_release.issue_step.cell_id) % n;
      3: return int'(u_dut.u_cells.u_pool.wr_ptr_q) % n;
      4: return (mid_queue.size() != 0 && $urandom % 2 == 0) ? mid_queue[0].cells[0] % n :
             int'(enq_desc.cells[0]) % n;
      5: return int'(u_dut.u_queue.copy_id) % n;
      6: return int'(u_dut.u_queue.u_pool.wr_ptr_q) % n;
      default: return deq_valid ? int'(deq_req.queue) % n : int'(u_dut.u_queue.step_queue) % n;
    endcase
  endfunction

  task automatic scrub_background();
    bit cancelled;
    int t = 0;
    scrub_busy = 1'b1;
    while (scrub_run) begin
      scrub_request(t, scrub_hot_index(t), cancelled);
      t = (t + 1) % NumScrubTables;
    end
    scrub_busy = 1'b0;
  endtask

  // Scrubs aimed at the words that traffic writes next. A write-back that is not dropped after
  // such a write puts back an older link, count, pointer or cell, which the scoreboard sees.
  task automatic scrub_race_case();
    phase_name = "scrub race";
    for (int t = 0; t < NumScrubTables; t++) begin
      scrub_answers[t] = 0;
      scrub_cancels[t] = 0;
    end
    scrub_run = 1'b1;
    fork
      scrub_background();
    join_none
    tests.random_traffic();
    scrub_run = 1'b0;
    wait (!scrub_busy);
    tests.drain(1'b1);
    for (int t = 0; t < NumScrubTables; t++) begin
      $display("%s: scrub table %0d: %0d answers, %0d cancelled", Name, t, scrub_answers[t],
               scrub_cancels[t]);
      if (scrub_cancels[t] == 0) fail($sformatf("no scrub of table %0d met a write", t));
    end
    tests.scrub_pass();
    foreach (scrub_bad[ram]) begin
      if (scrub_bad[ram] != 0) fail($sformatf("%0d bad words in %s", scrub_bad[ram], ram));
    end
  endtask

  // flips bit b (and b + 1 for a double error) of the word a scrub of table t will read; the
  // queue state word flipped is the head, the copy descriptor word the next pointer
  task automatic scrub_flip(input int t, input int index, input int b);
    case (t)
      0: u_dut.u_cells.g_bank[2].u_bank.flip_stored_bit(index, b);
      1: u_dut.u_cells.u_link.flip_stored_bit(index, b);
      2: u_dut.u_cells.u_release.u_count.flip_stored_bit(index, b);
      3: u_dut.u_cells.u_pool.u_fifo.flip_stored_bit(index, b);
      4: u_dut.u_queue.u_rec.flip_stored_bit(index, b);
      5: u_dut.u_queue.u_copy_next.flip_stored_bit(index, b);
      6: u_dut.u_queue.u_pool.u_fifo.flip_stored_bit(index, b);
      default: u_dut.u_queue.head_code_q[index][b] = ~u_dut.u_queue.head_code_q[index][b];
    endcase
  endtask

  // An idle switch: a single error is reported once and written back corrected, a double
  // error is reported once and left in place, and neither answer is cancelled.
  task automatic scrub_correct_case();
    bit cancelled;
    int index;
    phase_name = "scrub correct";
    for (int t = 0; t < NumScrubTables; t++) begin
      for (int e = 1; e <= 2; e++) begin
        index = int'($urandom % scrub_entries(t));
        @(negedge clk);
        #2;
        scrub_flip(t, index, 1);
        if (e == 2) scrub_flip(t, index, 2);
        expect_fault_index = index;
        expect_fault_class = (e == 2) ? FaultUncorrectable : FaultCorrected;
        faults_seen = 0;
        scrub_request(t, index, cancelled);
        tests.run_cycles(8);
        if (faults_seen != 1) begin
          fail($sformatf("table %0d index %0d: %0d-bit error reported %0d times", t, index, e,
                         faults_seen));
        end
        if (cancelled) fail($sformatf("table %0d index %0d: write-back cancelled when idle", t, index));
        faults_seen = 0;
        scrub_request(t, index, cancelled);
        tests.run_cycles(8);
        if (faults_seen != e - 1) begin
          fail($sformatf("table %0d index %0d: %0d reports on the second scrub of a %0d-bit error",
                         t, index, faults_seen, e));
        end
        expect_fault_index = -1;
        if (e == 2) begin
          @(negedge clk);
          #2;
          scrub_flip(t, index, 1);
          scrub_flip(t, index, 2);
        end
      end
    end
    tests.run_cycles(4);
  endtask

  // test sequence
  initial begin
    void'($urandom(Seed));
    done = 1'b0;
    errors = 0;
    cycle = 0;
    next_frame_id = 0;
    model_owned = 0;
    surely_owned = 0;
    surely_copies = 0;
    random_left = 0;
    csr_cfg = '0;
    tbl_req = '0;
    scrub_req = '0;
    scrub_run = 1'b0;
    scrub_busy = 1'b0;
    cell_wr_valid = 1'b0;
    cell_wr_data = '0;
    cell_wr_link_valid = 1'b0;
    cell_wr_link_prev = '0;
    adm_valid = 1'b0;
    adm_desc = '0;
    adm_out_ready = 1'b0;
    enq_valid = 1'b0;
    enq_desc = '0;
    deq_valid = 1'b0;
    deq_req = '0;
    rd_valid = 1'b0;
    rd_req = '0;
    release_valid = 1'b0;
    release_taken = 1'b0;
    requeue_valid = 1'b0;
    requeue_taken = 1'b0;
    requeue_req = '0;
    cov_requeue = 0;
    cov_requeue_busy = 0;
    cov_requeue_empty = 0;
    release_req = '0;
    cov_same_cell_release = 0;
    cov_realloc_in_walk = 0;
    cov_releases = 0;
    cov_release_wait = 0;
    cov_drop_held = 0;
    last_release_cycle = -100;
    last_release_cell = -1;
    adm_fires = 0;
    adm_last_cycle = -10;
    adm_paired = 0;
    enq_fires = 0;
    max_adm_wait = 0;
    mid_fixed = 1'b0;
    rate_cycles = 0;
    cov_bypass = 0;
    cov_same_queue_block = 0;
    cov_backpressure_adm = 0;
    cov_flush = 0;
    cov_cleared = 0;
    cov_all_cleared = 0;
    cov_adm_drop = 0;
    cov_multicast = 0;
    cov_early_read = 0;
    perm_reserved = 0;
    cons_reserved = 0;
    ingress_busy = 1'b0;
    wr_taken = 1'b0;
    enq_busy = 1'b0;
    deq_busy = 1'b0;
    rd_busy = 1'b0;
    frames_in_flight = 0;
    adm_gap_left = 0;
    running = 1'b0;
    for (int r = 0; r < 8; r++) drop_tally[r] = 0;
    for (int q = 0; q < NumQueues; q++) begin
      perm_queue[q] = 0;
      cons_queue[q] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      perm_port[p]   = 0;
      cons_port[p]   = 0;
      ctx_reading[p] = 1'b0;
    end
    last_read_cell = -1;
    expect_fault_index = -1;
    expect_fault_class = FaultCorrected;
    expect_uncorrectable = 1'b0;
    last_read_cycle = -10;
    for (int q = 0; q < NumQueues; q++) pending_deq[q] = 0;
    tests = new();
    tests.defaults();
    repeat (5) @(negedge clk);
    randomize_rams();
    tests.walk_case();
    @(negedge clk);
    running = 1'b1;
    tests.bypass();
    tests.release_walks();
    tests.early_read();
    tests.cleared();
    tests.limits();

    // directed: single and double errors in a data bank, the read count RAM and the queue
    // state, each reported once on its next use
    phase_name = "ecc";
    flush_pct  = 0;
    ecc_case(0, 0);
    ecc_case(0, 1);
    ecc_case(5, 0);
    ecc_case(13, 0);
    tests.defaults();

    tests.rate();
    tests.random_traffic();
    tests.requeue();
    tests.tight();
    tests.defaults();
    scrub_correct_case();
    scrub_race_case();

    $display("%s: cycles %0d frames %0d multicast %0d bypass %0d early reads %0d flushed %0d",
             Name, cycle, next_frame_id, cov_multicast, cov_bypass, cov_early_read, cov_flush);
    $display("%s: %0d single-cell frames through admission and enqueue in %0d cycles", Name,
             rate_frames, rate_cycles);
    $display("%s: cleared %0d all cleared %0d admission drops %0d adm stalls %0d deq stalls %0d",
             Name, cov_cleared, cov_all_cleared, cov_adm_drop, cov_backpressure_adm,
             cov_same_queue_block);
    $display("%s: releases %0d same-frame releases %0d freed cells taken again in a walk %0d drop pushes held %0d",
             Name, cov_releases, cov_same_cell_release, cov_realloc_in_walk, cov_drop_held);
    $display("%s: returned to the queue head %0d, into an empty queue %0d, held back %0d", Name,
             cov_requeue, cov_requeue_empty, cov_requeue_busy);
    if (cov_adm_drop == 0 || cov_flush == 0 || cov_multicast == 0 || cov_realloc_in_walk == 0 ||
        cov_drop_held == 0 || cov_requeue_empty == 0 || cov_requeue_busy == 0) begin
      fail("coverage hole");
    end
    running = 1'b0;
    done = 1'b1;
  end

  // watchdog
  initial begin
    repeat (Watchdog * 4) @(posedge clk);
    if (!done) begin
      fail("watchdog");
      done = 1'b1;
    end
  end

endmodule
