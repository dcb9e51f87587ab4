module tsn_bufmgr_queue #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NumQueues = tsn_pkg::num_queues(Cfg),
    localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg)
) (
    input  logic                                                clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    // post-reset walk
    input  logic                                                walk,
    input  logic                                                walk_cell_we,
    input  logic                  [ tsn_pkg::CellIdW-1:0]       walk_cell,
    input  logic                                                walk_copy_we,
    input  logic                  [ tsn_pkg::CopyIdW-1:0]       walk_copy,
    // enqueue stage
    input  logic                                                enq_valid,
    output logic                                                enq_ready,
    input  tsn_pkg::frame_desc_t                                enq_desc,
    input  logic                                                admitted_valid,
    input  logic                  [tsn_pkg::MaxPorts-1:0]       admitted_mask,
    input  logic                  [ tsn_pkg::CellIdW-1:0]       admitted_head,
    output logic                                                admitted_pop,
    output logic                                                ret_valid,
    input  logic                                                ret_ready,
    output logic                  [  tsn_pkg::QueueW-1:0]       ret_queue,
    output logic                  [                  3:0]       ret_cells,
    output logic                                                link_done,
    output logic                                                drop_valid,
    input  logic                                                drop_ready,
    output logic                                                enq_drop,
    // dequeue
    output logic                  [        NumQueues-1:0]       queue_nonempty,
    input  logic                                                deq_valid,
    output logic                                                deq_ready,
    input  tsn_pkg::deq_req_t                                   deq_req,
    output logic                                                deq_rsp_valid,
    output tsn_pkg::deq_rsp_t                                   deq_rsp,
    input  logic                                                copy_done_valid,
    input  tsn_pkg::copy_done_t                                 copy_done,
    input  logic                                                requeue_valid,
    output logic                                                requeue_ready,
    input  tsn_pkg::release_req_t                               requeue_req,
    output logic                  [   tsn_pkg::CopyIdW:0]       free_copies,
    // table reads
    input  logic                  [                 15:0]       tbl_index,
    output logic                  [ tsn_pkg::CopyIdW-1:0]       tbl_head,
    output logic                  [ tsn_pkg::CopyIdW-1:0]       tbl_tail,
    output logic                  [   tsn_pkg::CopyIdW:0]       tbl_count,
    // scrub: frame record, copy descriptor, free copy FIFO, queue state
    input  logic                  [                  3:0]       scrub_valid,
    output logic                  [                  3:0]       scrub_ready,
    input  logic                  [                 15:0]       scrub_index,
    output logic                  [                  3:0]       scrub_done,
    output logic                  [                  3:0]       scrub_cancel,
    // errors: frame record, copy head, copy next, free copy FIFO, queue head, tail, count;
    // the index is the word or the queue
    output logic                  [                  6:0]       err_single,
    output logic                  [                  6:0]       err_double,
    output logic                  [                  6:0][15:0] err_index
);

  import tsn_pkg::*;

  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned NumCopies = Cfg.num_copies;
  localparam int unsigned CellW = $clog2(NumCells);
  localparam int unsigned CopyW = $clog2(NumCopies);
  localparam int unsigned CountW = CopyW + 1;
  localparam int unsigned RecW = $bits(frame_rec_t);
  localparam int unsigned QueueIdxW = $clog2(NumQueues);
  localparam int unsigned PtrCheckW = (CopyW < 3) ? CopyW + 2 : $clog2(
      CopyW + $clog2(CopyW) + 1
  ) + 1;
  localparam int unsigned PtrCodeW = CopyW + PtrCheckW;
  localparam int unsigned CountCheckW = (CountW < 3) ? CountW + 2 : $clog2(
      CountW + $clog2(CountW) + 1
  ) + 1;
  localparam int unsigned CountCodeW = CountW + CountCheckW;
  localparam int unsigned ErrRec = 0;
  localparam int unsigned ErrCopyHead = 1;
  localparam int unsigned ErrCopyNext = 2;
  localparam int unsigned ErrCopyFree = 3;
  localparam int unsigned ErrHead = 4;
  localparam int unsigned ErrTail = 5;
  localparam int unsigned ErrCount = 6;
  localparam int unsigned ScrubRec = 0;
  localparam int unsigned ScrubCopy = 1;
  localparam int unsigned ScrubFree = 2;
  localparam int unsigned ScrubState = 3;

  // queue state, one codeword per field
  logic [NumQueues-1:0][PtrCodeW-1:0] head_code_q;
  logic [NumQueues-1:0][PtrCodeW-1:0] tail_code_q;
  logic [NumQueues-1:0][CountCodeW-1:0] count_code_q;
  logic [NumQueues-1:0] nonempty_q;

  // copy descriptor pool
  logic copy_avail;
  logic [CopyW-1:0] copy_id;
  logic copy_take;
  logic done_valid_q;
  logic [CopyW-1:0] done_copy_q;
  logic [CountW-1:0] pool_free;
  logic [CopyW-1:0] pool_err_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= copy_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    done_copy_q <= copy_done.copy[CopyW-1:0];
  end

  tsn_bufmgr_pool #(
      .Depth   (NumCopies),
      .Prefetch(4)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .avail_valid (copy_avail),
      .avail_id    (copy_id),
      .take        (copy_take),
      .walk_we     (walk_copy_we),
      .walk_addr   (walk_copy[CopyW-1:0]),
      .push_valid  (done_valid_q),
      .push_id     (done_copy_q),
      .free_count  (pool_free),
      .scrub_valid (scrub_valid[ScrubFree]),
      .scrub_ready (scrub_ready[ScrubFree]),
      .scrub_addr  (scrub_index[CopyW-1:0]),
      .scrub_done  (scrub_done[ScrubFree]),
      .scrub_cancel(scrub_cancel[ScrubFree]),
      .err_single  (err_single[ErrCopyFree]),
      .err_double  (err_double[ErrCopyFree]),
      .err_addr    (pool_err_addr)
  );

  assign free_copies = (CopyIdW + 1)'(pool_free);

  // enqueue stage
  logic enq_busy_q;
  logic drop_pending_q;
  logic [MaxPorts-1:0] remaining_q;
  logic [MaxPorts-1:0] keep_q;
  logic [ClassW-1:0] enq_class_q;
  logic [3:0] enq_cells_q;
  logic [CellW-1:0] enq_head_q;
  logic [PortW-1:0] step_port;
  logic [QueueW-1:0] step_queue;
  logic step_link;
  logic step_go;
  logic step_last;
  logic enq_accept;
  logic deq_blocks;
  logic drop_block;

  always_comb begin
    step_port = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (remaining_q[p]) begin
        step_port = PortW'(p);
      end
    end
  end

  assign step_queue = QueueW'({step_port, enq_class_q});
  assign step_link = keep_q[step_port];
  assign drop_block = drop_pending_q && !drop_ready;
  assign step_go = enq_busy_q && !drop_block &&
      (step_link ? (copy_avail && !deq_blocks) : ret_ready);
  assign step_last = step_go && ((remaining_q & ~(MaxPorts'(1) << step_port)) == '0);
  assign enq_ready = !walk && (!enq_busy_q || step_last);
  assign enq_accept = enq_valid && enq_ready;
  assign admitted_pop = enq_accept;

  assign copy_take = step_go && step_link;
  assign link_done = copy_take;
  assign ret_valid = enq_busy_q && !step_link && !drop_block;
  assign ret_queue = step_queue;
  assign ret_cells = enq_cells_q;
  assign drop_valid = enq_busy_q && drop_pending_q;
  assign enq_drop = drop_valid && drop_ready;

  // The queue of the next step is also kept one-hot, so that its state words are selected
  // without a decoder on the way to the copy link RAM.
  logic [MaxPorts-1:0] remaining_next;
  logic [ClassW-1:0] class_next;
  logic [PortW-1:0] port_next;
  logic [NumQueues-1:0] step_select_q;

  always_comb begin
    remaining_next = remaining_q;
    class_next = enq_class_q;
    if (enq_accept) begin
      remaining_next = admitted_mask;
      class_next = enq_desc.tclass;
    end else if (step_go) begin
      remaining_next = remaining_q & ~(MaxPorts'(1) << step_port);
    end

    port_next = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (remaining_next[p]) begin
        port_next = PortW'(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_busy_q <= 1'b0;
      drop_pending_q <= 1'b0;
      remaining_q <= '0;
      enq_class_q <= '0;
      step_select_q <= NumQueues'(1);
    end else begin
      step_select_q <= NumQueues'(1) << {port_next, class_next};
      if (enq_accept) begin
        enq_busy_q <= 1'b1;
        drop_pending_q <= enq_desc.admit_mask == '0;
        remaining_q <= admitted_mask;
        enq_class_q <= enq_desc.tclass;
      end else begin
        if (step_last) begin
          enq_busy_q <= 1'b0;
        end
        if (drop_valid && drop_ready) begin
          drop_pending_q <= 1'b0;
        end
        if (step_go) begin
          remaining_q <= remaining_q & ~(MaxPorts'(1) << step_port);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enq_accept) begin
      keep_q <= enq_desc.admit_mask;
      enq_cells_q <= enq_desc.num_cells;
      enq_head_q <= enq_desc.cells[0][CellW-1:0];
    end
  end

  // frame record, written when the frame is accepted
  frame_rec_t rec;
  logic [3:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      keep_count += 4'(enq_desc.admit_mask[p]);
    end
  end

  always_comb begin
    rec = '0;
    rec.length = enq_desc.length;
    rec.num_cells = enq_desc.num_cells;
    rec.in_port = enq_desc.in_port;
    rec.ts = enq_desc.ts;
    rec.ts_valid = enq_desc.ts_valid;
    rec.stream_valid = enq_desc.stream_valid;
    rec.stream = enq_desc.stream;
    rec.seq = enq_desc.parse.seq;
    rec.copy_count = keep_count;
    rec.tag_in = enq_desc.parse.vlan_valid;
    rec.vid = enq_desc.vid;
    rec.pcp = enq_desc.pcp;
    rec.untag_mask = enq_desc.untag_mask;
    rec.rtag_in = enq_desc.parse.rtag_valid;
    rec.rtag_offset = enq_desc.parse.rtag_offset;
    rec.rtag_strip_mask = enq_desc.rtag_strip_mask;
    rec.rtag_insert_mask = enq_desc.rtag_insert_mask;
    rec.ts_req = enq_desc.host_ts_req;
  end

  logic rec_re;
  logic [CellW-1:0] rec_raddr;
  logic rec_rd_valid;
  logic [RecW-1:0] rec_rdata;
  logic rec_we;
  logic [CellW-1:0] rec_waddr;
  logic rec_scrub_re;
  logic [CellW-1:0] rec_scrub_raddr;
  logic [CellW-1:0] rec_scrub_word;
  logic rec_scrub_we;
  logic [CellW-1:0] rec_scrub_waddr;
  logic [RecW-1:0] rec_scrub_wdata;
  logic rec_double;

  assign rec_we = enq_accept && (enq_desc.admit_mask != '0);
  assign rec_waddr = enq_desc.cells[0][CellW-1:0];

  tsn_ram_1r1w #(
      .Depth(NumCells),
      .Width(RecW),
      .Ecc  (1'b1)
  ) u_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (rec_we || walk_cell_we || rec_scrub_we),
      .waddr     (walk_cell_we ? walk_cell[CellW-1:0] : (rec_we ? rec_waddr : rec_scrub_waddr)),
      .wdata     (walk_cell_we ? '0 : (rec_we ? rec : rec_scrub_wdata)),
      .inject    (2'b00),
      .re        (rec_re || rec_scrub_re),
      .raddr     (rec_re ? rec_raddr : rec_scrub_raddr),
      .rd_valid  (rec_rd_valid),
      .rdata     (rec_rdata),
      .err_single(err_single[ErrRec]),
      .err_double(rec_double)
  );

  assign err_double[ErrRec] = rec_double;

  logic [CellW-1:0] rec_raddr_q;
  logic [CellW-1:0] rec_err_addr;

  always_ff @(posedge clk) begin
    if (rec_re || rec_scrub_re) begin
      rec_raddr_q <= rec_re ? rec_raddr : rec_scrub_raddr;
    end
    rec_err_addr <= rec_raddr_q;
  end

  tsn_bufmgr_scrub #(
      .AddrW(CellW),
      .Width(RecW)
  ) u_rec_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (scrub_valid[ScrubRec]),
      .req_ready   (scrub_ready[ScrubRec]),
      .req_addr    (scrub_index[CellW-1:0]),
      .done        (scrub_done[ScrubRec]),
      .cancel      (scrub_cancel[ScrubRec]),
      .read_free   (!rec_re && !walk),
      .re          (rec_scrub_re),
      .raddr       (rec_scrub_raddr),
      .rdata       (rec_rdata),
      .rdata_double(rec_double),
      .addr        (rec_scrub_word),
      .written     (rec_we && rec_waddr == rec_scrub_word),
      .write_free  (!rec_we && !walk_cell_we),
      .we          (rec_scrub_we),
      .waddr       (rec_scrub_waddr),
      .wdata       (rec_scrub_wdata)
  );

  // queue state read ports: enqueue (tail, count) and dequeue (head, count)
  logic [CopyW-1:0] enq_tail;
  logic [CountW-1:0] enq_count;
  logic [CopyW-1:0] deq_head;
  logic [CountW-1:0] deq_count;
  logic [3:0] state_single;
  logic [3:0] state_double;
  logic [QueueW-1:0] deq_queue;

  assign deq_queue = deq_req.queue;

  // return of a copy to the head of its queue
  logic [QueueW-1:0] rq_queue;
  logic [CopyW-1:0] rq_copy;
  logic [CopyW-1:0] rq_head;
  logic [CountW-1:0] rq_count;
  logic [1:0] rq_single;
  logic [1:0] rq_double;
  logic requeue_fire;

  assign rq_queue = requeue_req.queue;
  assign rq_copy  = requeue_req.copy[CopyW-1:0];

  tsn_secded_dec #(
      .DataW(CopyW)
  ) u_rq_head_dec (
      .code      (head_code_q[rq_queue]),
      .data      (rq_head),
      .single_err(rq_single[0]),
      .double_err(rq_double[0])
  );

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_rq_count_dec (
      .code      (count_code_q[rq_queue]),
      .data      (rq_count),
      .single_err(rq_single[1]),
      .double_err(rq_double[1])
  );

  logic [  PtrCodeW-1:0] step_tail_code;
  logic [CountCodeW-1:0] step_count_code;

  always_comb begin
    step_tail_code  = '0;
    step_count_code = '0;
    for (int q = 0; q < NumQueues; q++) begin
      step_tail_code |= tail_code_q[q] & {PtrCodeW{step_select_q[q]}};
      step_count_code |= count_code_q[q] & {CountCodeW{step_select_q[q]}};
    end
  end

  tsn_secded_dec #(
      .DataW(CopyW)
  ) u_tail_dec (
      .code      (step_tail_code),
      .data      (enq_tail),
      .single_err(state_single[0]),
      .double_err(state_double[0])
  );

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_enq_count_dec (
      .code      (step_count_code),
      .data      (enq_count),
      .single_err(state_single[1]),
      .double_err(state_double[1])
  );

  tsn_secded_dec #(
      .DataW(CopyW)
  ) u_head_dec (
      .code      (head_code_q[deq_queue]),
      .data      (deq_head),
      .single_err(state_single[2]),
      .double_err(state_double[2])
  );

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_deq_count_dec (
      .code      (count_code_q[deq_queue]),
      .data      (deq_count),
      .single_err(state_single[3]),
      .double_err(state_double[3])
  );

  // dequeue pipeline: state read, copy RAMs, frame record
  logic deq_fire;
  logic d1_valid_q;
  logic d2_valid_q;
  logic d3_valid_q;
  logic d4_valid_q;
  logic [QueueW-1:0] d1_queue_q;
  logic [QueueW-1:0] d2_queue_q;
  logic [CopyW-1:0] d1_copy_q;
  logic [CopyW-1:0] d2_copy_q;
  logic [CopyW-1:0] d3_copy_q;
  logic [CopyW-1:0] d4_copy_q;
  logic d1_next_q;
  logic d2_next_q;
  logic [CellW-1:0] d3_cell_q;
  logic [CellW-1:0] d4_cell_q;
  logic enq_link;

  // an enqueue and a dequeue never work on one queue within the dequeue's
  // two-cycle head read, so neither needs a bypass of the other
  assign enq_link = copy_take;
  assign deq_blocks = (d1_valid_q && (d1_queue_q == step_queue)) ||
      (d2_valid_q && (d2_queue_q == step_queue));
  assign deq_ready = !walk && !(enq_busy_q && step_link && (step_queue == deq_queue)) &&
      !(d1_valid_q && (d1_queue_q == deq_queue)) && !(d2_valid_q && (d2_queue_q == deq_queue)) &&
      !(requeue_fire && (rq_queue == deq_queue));
  assign deq_fire = deq_valid && deq_ready;

  // a return shares the next pointer RAM write port with the enqueue link, and waits out a
  // dequeue of its queue whose head read is still in flight
  assign requeue_ready = !walk && !copy_take && !(d1_valid_q && (d1_queue_q == rq_queue)) &&
      !(d2_valid_q && (d2_queue_q == rq_queue));
  assign requeue_fire = requeue_valid && requeue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
      d4_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= deq_fire;
      d2_valid_q <= d1_valid_q;
      d3_valid_q <= d2_valid_q;
      d4_valid_q <= d3_valid_q;
    end
  end

  // copy descriptor RAMs: frame head cell and next copy on the queue
  logic copy_head_rd_valid;
  logic [CellW-1:0] copy_head_cell;
  logic copy_next_rd_valid;
  logic [CopyW-1:0] copy_next;
  logic copy_next_single;
  logic copy_next_double;
  logic copy_head_double;
  logic copy_next_we;
  logic copy_scrub_re;
  logic [CopyW-1:0] copy_scrub_raddr;
  logic [CopyW-1:0] copy_scrub_word;
  logic copy_scrub_we;
  logic [CopyW-1:0] copy_scrub_waddr;
  logic [CellW+CopyW-1:0] copy_scrub_wdata;

  logic [CopyW-1:0] copy_next_waddr;
  logic [CopyW-1:0] copy_next_wdata;

  logic enq_next_we;
  logic rq_next_we;

  // a return and an enqueue link never write in one cycle
  assign enq_next_we = enq_link && (enq_count != '0);
  assign rq_next_we = requeue_fire && (rq_count != '0);
  assign copy_next_we = enq_next_we || rq_next_we;
  assign copy_next_waddr = walk_copy_we ? walk_copy[CopyW-1:0] : (enq_next_we ? enq_tail :
      (rq_next_we ? rq_copy : copy_scrub_waddr));
  assign copy_next_wdata = walk_copy_we ? '0 : (enq_next_we ? copy_id :
      (rq_next_we ? rq_head : copy_scrub_wdata[CopyW-1:0]));

  tsn_ram_1r1w #(
      .Depth(NumCopies),
      .Width(CellW),
      .Ecc  (1'b1)
  ) u_copy_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (enq_link || walk_copy_we || copy_scrub_we),
      .waddr     (walk_copy_we ? walk_copy[CopyW-1:0] : (enq_link ? copy_id : copy_scrub_waddr)),
      .wdata     (walk_copy_we ? '0 : (enq_link ? enq_head_q : copy_scrub_wdata[CopyW+:CellW])),
      .inject    (2'b00),
      .re        (deq_fire || copy_scrub_re),
      .raddr     (deq_fire ? deq_head : copy_scrub_raddr),
      .rd_valid  (copy_head_rd_valid),
      .rdata     (copy_head_cell),
      .err_single(err_single[ErrCopyHead]),
      .err_double(copy_head_double)
  );

  assign err_double[ErrCopyHead] = copy_head_double;

  tsn_ram_1r1w #(
      .Depth(NumCopies),
      .Width(CopyW),
      .Ecc  (1'b1)
  ) u_copy_next (
      .clk(clk),
      .rst_n(rst_n),
      .we(copy_next_we || walk_copy_we || copy_scrub_we),
      .waddr(copy_next_waddr),
      .wdata(copy_next_wdata),
      .inject(2'b00),
      .re(deq_fire || copy_scrub_re),
      .raddr(deq_fire ? deq_head : copy_scrub_raddr),
      .rd_valid(copy_next_rd_valid),
      .rdata(copy_next),
      .err_single(copy_next_single),
      .err_double(copy_next_double)
  );

  // Both words of a descriptor are scrubbed together and written back together, so a write to
  // either of them drops the write-back of both.
  tsn_bufmgr_scrub #(
      .AddrW(CopyW),
      .Width(CellW + CopyW)
  ) u_copy_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(scrub_valid[ScrubCopy]),
      .req_ready(scrub_ready[ScrubCopy]),
      .req_addr(scrub_index[CopyW-1:0]),
      .done(scrub_done[ScrubCopy]),
      .cancel(scrub_cancel[ScrubCopy]),
      .read_free(!deq_fire && !walk),
      .re(copy_scrub_re),
      .raddr(copy_scrub_raddr),
      .rdata({copy_head_cell, copy_next}),
      .rdata_double(copy_head_double || copy_next_double),
      .addr(copy_scrub_word),
      .written     ((enq_link && copy_id == copy_scrub_word) ||
                    (enq_next_we && enq_tail == copy_scrub_word) ||
                    (rq_next_we && rq_copy == copy_scrub_word)),
      .write_free(!enq_link && !walk_copy_we && !requeue_fire),
      .we(copy_scrub_we),
      .waddr(copy_scrub_waddr),
      .wdata(copy_scrub_wdata)
  );

  // The next word of the last copy on a queue is read and not used. Its errors are reported
  // all the same.
  assign err_single[ErrCopyNext] = copy_next_single;
  assign err_double[ErrCopyNext] = copy_next_double;

  // both copy RAMs read the same word
  logic [CopyW-1:0] copy_raddr_q;
  logic [CopyW-1:0] copy_err_addr;

  always_ff @(posedge clk) begin
    if (deq_fire || copy_scrub_re) begin
      copy_raddr_q <= deq_fire ? deq_head : copy_scrub_raddr;
    end
    copy_err_addr <= copy_raddr_q;
  end

  always_ff @(posedge clk) begin
    d1_queue_q <= deq_queue;
    d1_copy_q  <= deq_head;
    d1_next_q  <= deq_count > CountW'(1);
    d2_queue_q <= d1_queue_q;
    d2_copy_q  <= d1_copy_q;
    d2_next_q  <= d1_next_q;
    d3_copy_q  <= d2_copy_q;
    d3_cell_q  <= copy_head_cell;
    d4_copy_q  <= d3_copy_q;
    d4_cell_q  <= d3_cell_q;
  end

  assign rec_re = d2_valid_q;
  assign rec_raddr = copy_head_cell;

  assign deq_rsp_valid = d4_valid_q;
  assign deq_rsp = '{
          copy: CopyIdW'(d4_copy_q),
          head_cell: CellIdW'(d4_cell_q),
          frame: rec_rdata
      };

  // queue state write ports
  logic [  PtrCodeW-1:0] enq_tail_code;
  logic [  PtrCodeW-1:0] enq_head_code;
  logic [  PtrCodeW-1:0] deq_head_code;
  logic [CountCodeW-1:0] enq_count_code;
  logic [CountCodeW-1:0] deq_count_code;
  logic [  PtrCodeW-1:0] rq_head_code;
  logic [CountCodeW-1:0] rq_count_code;

  tsn_secded_enc #(
      .DataW(CopyW)
  ) u_rq_head_enc (
      .data(rq_copy),
      .code(rq_head_code)
  );

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_rq_count_enc (
      .data(rq_count + CountW'(1)),
      .code(rq_count_code)
  );

  tsn_secded_enc #(
      .DataW(CopyW)
  ) u_enq_tail_enc (
      .data(copy_id),
      .code(enq_tail_code)
  );

  assign enq_head_code = enq_tail_code;

  tsn_secded_enc #(
      .DataW(CopyW)
  ) u_deq_head_enc (
      .data(copy_next),
      .code(deq_head_code)
  );

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_enq_count_enc (
      .data(enq_count + CountW'(1)),
      .code(enq_count_code)
  );

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_deq_count_enc (
      .data(deq_count - CountW'(1)),
      .code(deq_count_code)
  );

  // queue state scrub, read and written back in one cycle
  logic state_scrub;
  logic state_written;
  logic state_scrub_we;
  logic [QueueW-1:0] scrub_queue;
  logic [CopyW-1:0] scrub_head;
  logic [CopyW-1:0] scrub_tail;
  logic [CountW-1:0] scrub_count;
  logic [2:0] scrub_single;
  logic [2:0] scrub_double;
  logic [PtrCodeW-1:0] scrub_head_code;
  logic [PtrCodeW-1:0] scrub_tail_code;
  logic [CountCodeW-1:0] scrub_count_code;

  assign scrub_queue = scrub_index[QueueW-1:0];
  assign scrub_ready[ScrubState] = !walk;
  assign state_scrub = scrub_valid[ScrubState] && !walk;

  tsn_secded_dec #(
      .DataW(CopyW)
  ) u_scrub_head_dec (
      .code      (head_code_q[scrub_queue]),
      .data      (scrub_head),
      .single_err(scrub_single[0]),
      .double_err(scrub_double[0])
  );

  tsn_secded_dec #(
      .DataW(CopyW)
  ) u_scrub_tail_dec (
      .code      (tail_code_q[scrub_queue]),
      .data      (scrub_tail),
      .single_err(scrub_single[1]),
      .double_err(scrub_double[1])
  );

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_scrub_count_dec (
      .code      (count_code_q[scrub_queue]),
      .data      (scrub_count),
      .single_err(scrub_single[2]),
      .double_err(scrub_double[2])
  );

  tsn_secded_enc #(
      .DataW(CopyW)
  ) u_scrub_head_enc (
      .data(scrub_head),
      .code(scrub_head_code)
  );

  tsn_secded_enc #(
      .DataW(CopyW)
  ) u_scrub_tail_enc (
      .data(scrub_tail),
      .code(scrub_tail_code)
  );

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_scrub_count_enc (
      .data(scrub_count),
      .code(scrub_count_code)
  );

  // Every write of the queue state below must be listed here, because the scrub drops its
  // write-back when the queue is written in the same cycle.
  assign state_written = (deq_fire && deq_queue == scrub_queue) ||
      (d2_valid_q && d2_next_q && d2_queue_q == scrub_queue) ||
      (enq_link && step_queue == scrub_queue) || (requeue_fire && rq_queue == scrub_queue);
  assign state_scrub_we = state_scrub && !state_written && scrub_double == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_done[ScrubState]   <= 1'b0;
      scrub_cancel[ScrubState] <= 1'b0;
    end else begin
      scrub_done[ScrubState]   <= state_scrub;
      scrub_cancel[ScrubState] <= state_scrub && state_written;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_code_q  <= '0;
      tail_code_q  <= '0;
      count_code_q <= '0;
      nonempty_q   <= '0;
    end else begin
      if (state_scrub_we) begin
        head_code_q[scrub_queue]  <= scrub_head_code;
        tail_code_q[scrub_queue]  <= scrub_tail_code;
        count_code_q[scrub_queue] <= scrub_count_code;
      end
      if (deq_fire) begin
        count_code_q[deq_queue] <= deq_count_code;
        nonempty_q[deq_queue[QueueIdxW-1:0]] <= deq_count > CountW'(1);
      end
      if (d2_valid_q && d2_next_q) begin
        head_code_q[d2_queue_q] <= deq_head_code;
      end
      if (enq_link) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (step_select_q[q]) begin
            count_code_q[q] <= enq_count_code;
            tail_code_q[q]  <= enq_tail_code;
            if (enq_count == '0) begin
              head_code_q[q] <= enq_head_code;
            end
          end
        end
        nonempty_q[step_queue[QueueIdxW-1:0]] <= 1'b1;
      end
      if (requeue_fire) begin
        head_code_q[rq_queue] <= rq_head_code;
        count_code_q[rq_queue] <= rq_count_code;
        nonempty_q[rq_queue[QueueIdxW-1:0]] <= 1'b1;
        if (rq_count == '0) begin
          tail_code_q[rq_queue] <= rq_head_code;
        end
      end
    end
  end

  assign queue_nonempty = nonempty_q;

  // errors of the words actually used
  assign err_single[ErrTail] = (enq_link && state_single[0]) || (state_scrub && scrub_single[1]);
  assign err_double[ErrTail] = (enq_link && state_double[0]) || (state_scrub && scrub_double[1]);
  assign err_single[ErrHead] = (deq_fire && state_single[2]) || (requeue_fire && rq_single[0]) ||
      (state_scrub && scrub_single[0]);
  assign err_double[ErrHead] = (deq_fire && state_double[2]) || (requeue_fire && rq_double[0]) ||
      (state_scrub && scrub_double[0]);
  assign err_single[ErrCount] = (enq_link && state_single[1]) || (deq_fire && state_single[3]) ||
      (requeue_fire && rq_single[1]) || (state_scrub && scrub_single[2]);
  assign err_double[ErrCount] = (enq_link && state_double[1]) || (deq_fire && state_double[3]) ||
      (requeue_fire && rq_double[1]) || (state_scrub && scrub_double[2]);

  // the queue of the read that erred, the datapath before the scrub
  logic [QueueW-1:0] tail_err_queue;
  logic [QueueW-1:0] head_err_queue;
  logic [QueueW-1:0] count_err_queue;

  always_comb begin
    tail_err_queue = scrub_queue;
    if (enq_link && (state_single[0] || state_double[0])) begin
      tail_err_queue = step_queue;
    end

    head_err_queue = scrub_queue;
    if (deq_fire && (state_single[2] || state_double[2])) begin
      head_err_queue = deq_queue;
    end else if (requeue_fire && (rq_single[0] || rq_double[0])) begin
      head_err_queue = rq_queue;
    end

    count_err_queue = scrub_queue;
    if (enq_link && (state_single[1] || state_double[1])) begin
      count_err_queue = step_queue;
    end else if (deq_fire && (state_single[3] || state_double[3])) begin
      count_err_queue = deq_queue;
    end else if (requeue_fire && (rq_single[1] || rq_double[1])) begin
      count_err_queue = rq_queue;
    end
  end

  assign err_index[ErrRec] = 16'(rec_err_addr);
  assign err_index[ErrCopyHead] = 16'(copy_err_addr);
  assign err_index[ErrCopyNext] = 16'(copy_err_addr);
  assign err_index[ErrCopyFree] = 16'(pool_err_addr);
  assign err_index[ErrHead] = 16'(head_err_queue);
  assign err_index[ErrTail] = 16'(tail_err_queue);
  assign err_index[ErrCount] = 16'(count_err_queue);

  // table reads
  logic [2:0] tbl_single;
  logic [2:0] tbl_double;
  logic [CopyW-1:0] tbl_head_raw;
  logic [CopyW-1:0] tbl_tail_raw;
  logic [CountW-1:0] tbl_count_raw;

  tsn_secded_dec #(
      .DataW(CopyW)
  ) u_tbl_head_dec (
      .code      (head_code_q[tbl_index[QueueW-1:0]]),
      .data      (tbl_head_raw),
      .single_err(tbl_single[0]),
      .double_err(tbl_double[0])
  );

  tsn_secded_dec #(
      .DataW(CopyW)
  ) u_tbl_tail_dec (
      .code      (tail_code_q[tbl_index[QueueW-1:0]]),
      .data      (tbl_tail_raw),
      .single_err(tbl_single[1]),
      .double_err(tbl_double[1])
  );

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_tbl_count_dec (
      .code      (count_code_q[tbl_index[QueueW-1:0]]),
      .data      (tbl_count_raw),
      .single_err(tbl_single[2]),
      .double_err(tbl_double[2])
  );

  assign tbl_head  = CopyIdW'(tbl_head_raw);
  assign tbl_tail  = CopyIdW'(tbl_tail_raw);
  assign tbl_count = (CopyIdW + 1)'(tbl_count_raw);

  // checks
  logic unused;
  assign unused = ^{tbl_single, tbl_double, tbl_index, copy_head_rd_valid, copy_next_rd_valid,
                    rec_rd_valid, copy_done.queue, copy_done.num_cells, copy_done.copy,
                    admitted_head, enq_desc, walk_cell, walk_copy, requeue_req.head_cell,
                    requeue_req.num_cells, requeue_req.copy_count, scrub_index};

  initial begin
    assert ((1 << CopyW) == NumCopies && (1 << CellW) == NumCells);
  end

  assert property (@(posedge clk) disable iff (!rst_n) enq_accept |-> admitted_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   step_select_q == NumQueues'(1) << step_queue);
  assert property (@(posedge clk) disable iff (!rst_n)
                   walk |-> !enq_busy_q && !d1_valid_q && !done_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   enq_accept |-> (enq_desc.admit_mask & ~admitted_mask) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   enq_accept |-> enq_desc.cells[0] == admitted_head);
  assert property (@(posedge clk) disable iff (!rst_n)
                   deq_valid |-> deq_queue < QueueW'(NumQueues));
  assert property (@(posedge clk) disable iff (!rst_n) deq_fire |-> nonempty_q[deq_queue[QueueIdxW-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   deq_fire && !state_double[3] |-> deq_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   enq_link && !state_double[1] |-> (enq_count == '0) == !nonempty_q[step_queue[QueueIdxW-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   requeue_valid |-> rq_queue < QueueW'(NumQueues));
  assert property (@(posedge clk) disable iff (!rst_n)
                   requeue_fire && !rq_double[1] |-> (rq_count == '0) == !nonempty_q[rq_queue[QueueIdxW-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   requeue_valid && !requeue_ready |=> requeue_valid && $stable(
      requeue_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid_q |-> copy_head_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) d4_valid_q |-> rec_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) copy_take |-> copy_avail);
  assert property (@(posedge clk) disable iff (!rst_n)
                   enq_valid && !enq_ready |=> enq_valid && $stable(
      enq_desc
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   deq_valid && !deq_ready |=> deq_valid && $stable(
      deq_req
  ));


`ifndef SYNTHESIS
  // free map of copy descriptors for simulation
  logic shadow_free_q[NumCopies];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumCopies; i++) begin
        shadow_free_q[i] <= 1'b1;
      end
    end else begin
      if (copy_take) begin
        shadow_free_q[copy_id] <= 1'b0;
      end
      if (done_valid_q) begin
        shadow_free_q[done_copy_q] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) copy_take |-> shadow_free_q[copy_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid_q |-> !shadow_free_q[done_copy_q]);
  assert property (@(posedge clk) disable iff (!rst_n) requeue_fire |-> !shadow_free_q[rq_copy]);
`endif

endmodule
