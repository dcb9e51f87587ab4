module tsn_bufmgr_adm #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned MaskDepth = 16,
    localparam int unsigned NumQueues = tsn_pkg::num_queues(Cfg),
    localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg)
) (
    input  logic                                                 clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                 walk,
    // verilator lint_off UNUSEDSIGNAL
    // only the admission limits of the configuration are used here
    input  tsn_pkg::csr_cfg_t                                    csr_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // admission stage
    input  logic                                                 adm_valid,
    output logic                                                 adm_ready,
    input  tsn_pkg::frame_desc_t                                 adm_desc,
    output logic                                                 adm_out_valid,
    input  logic                                                 adm_out_ready,
    output tsn_pkg::frame_desc_t                                 adm_out_desc,
    input  logic                 [     tsn_pkg::CellIdW:0]       owned_cells,
    input  logic                 [     tsn_pkg::CopyIdW:0]       free_copies,
    // dropped frames toward the free FIFO
    output logic                                                 drop_valid,
    input  logic                                                 drop_ready,
    output tsn_pkg::frame_desc_t                                 drop_desc,
    // admitted masks in frame order, for the enqueue stage
    output logic                                                 admitted_valid,
    output logic                 [  tsn_pkg::MaxPorts-1:0]       admitted_mask,
    output logic                 [   tsn_pkg::CellIdW-1:0]       admitted_head,
    input  logic                                                 admitted_pop,
    // reservations and cell counts coming back
    input  logic                                                 copy_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the copy number goes to the copy pool, not here
    input  tsn_pkg::copy_done_t                                  copy_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                 ret_valid,
    output logic                                                 ret_ready,
    input  logic                 [    tsn_pkg::QueueW-1:0]       ret_queue,
    input  logic                 [                    3:0]       ret_cells,
    input  logic                                                 link_done,
    input  logic                                                 enq_drop,
    input  logic                                                 enq_drop_frer,
    // table reads
    input  logic                 [                   15:0]       tbl_index,
    output logic                 [tsn_pkg::CellCountW-1:0]       tbl_queue_cells,
    output logic                 [tsn_pkg::CellCountW-1:0]       tbl_port_cells,
    output logic                 [                   31:0]       tbl_drop_count,
    output logic                 [     tsn_pkg::CopyIdW:0]       reserved,
    // scrub of the cell count of one queue, and of one port below the port count
    input  logic                                                 scrub_valid,
    input  logic                 [    tsn_pkg::QueueW-1:0]       scrub_queue,
    output logic                                                 scrub_cancel,
    // errors: queue cell counts, port cell counts, each with its queue or port
    output logic                 [                    1:0]       err_single,
    output logic                 [                    1:0]       err_double,
    output logic                 [                    1:0][15:0] err_index
);

  import tsn_pkg::*;

  localparam int unsigned CountW = CellCountW;
  localparam int unsigned CheckW = (CountW < 3) ? CountW + 2 : $clog2(
      CountW + $clog2(CountW) + 1
  ) + 1;
  localparam int unsigned CodeW = CountW + CheckW;
  localparam int unsigned ReserveW = CopyIdW + 1;
  localparam int unsigned NumReasons = 8;
  localparam int unsigned ReasonNoDest = 0;
  localparam int unsigned ReasonRecovery = 5;
  localparam int unsigned ReasonAllRemoved = 7;
  localparam int unsigned MaskPtrW = $clog2(MaskDepth);
  localparam logic [CodeW-1:0] ZeroCode = '0;

  // stage registers: s1 reads the counts, s2 decides, s3 commits
  frame_desc_t s1_q;
  frame_desc_t s2_q;
  frame_desc_t s3_q;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic [NumPorts-1:0] s2_cand_q;
  logic s2_total_ok_q;
  logic signed [ReserveW+1:0] s2_avail_q;
  logic [NumPorts-1:0] s3_admit_q;
  logic [ReserveW-1:0] s3_admit_count_q;
  logic s3_drop_q;
  logic s1_move;
  logic s2_move;
  logic s3_fire;

  // counts: one codeword per queue and per port
  logic [NumQueues-1:0][CodeW-1:0] queue_code_q;
  logic [NumPorts-1:0][CodeW-1:0] port_code_q;
  logic [ReserveW-1:0] reserved_q;

  // return port: copy_done first, registered
  logic done_valid_q;
  logic [QueueW-1:0] done_queue_q;
  logic [3:0] done_cells_q;
  logic back_valid;
  logic [QueueW-1:0] back_queue;
  logic [3:0] back_cells;
  logic [PortW-1:0] back_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= copy_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    done_queue_q <= copy_done.queue;
    done_cells_q <= copy_done.num_cells;
  end

  assign ret_ready  = !done_valid_q;
  assign back_valid = done_valid_q || ret_valid;
  assign back_queue = done_valid_q ? done_queue_q : ret_queue;
  assign back_cells = done_valid_q ? done_cells_q : ret_cells;
  assign back_port  = PortW'(back_queue >> ClassW);

  // per port: read the count of the s1 class, update the s3 class at commit
  logic [NumPorts-1:0][CountW-1:0] read_count;
  logic [NumPorts-1:0] read_single;
  logic [NumPorts-1:0] read_double;
  logic [NumPorts-1:0][CountW-1:0] queue_count;
  logic [NumPorts-1:0][CountW-1:0] port_count;
  logic [NumPorts-1:0][CountW-1:0] queue_next;
  logic [NumPorts-1:0][CountW-1:0] port_next;
  logic [NumPorts-1:0][CodeW-1:0] queue_next_code;
  logic [NumPorts-1:0][CodeW-1:0] port_next_code;
  logic [NumPorts-1:0] queue_single;
  logic [NumPorts-1:0] queue_double;
  logic [NumPorts-1:0] port_single;
  logic [NumPorts-1:0] port_double;
  logic [NumPorts-1:0] commit;
  logic [NumPorts-1:0] back_here;
  logic [NumPorts-1:0] port_back;
  logic [NumPorts-1:0] cand;
  logic [NumPorts-1:0] queue_pending;
  logic [NumPorts-1:0] port_pending;
  logic [NumPorts-1:0][CountW+1:0] queue_room;
  logic [NumPorts-1:0][CountW+1:0] port_room;
  logic [NumPorts-1:0][CountW+1:0] queue_need;
  logic [NumPorts-1:0][CountW+1:0] port_need;
  logic [CountW:0] frame_cells;
  logic signed [CountW+1:0] queue_limit;
  logic signed [CountW+1:0] port_limit;
  logic signed [CountW+1:0] queue_limit_less;
  logic signed [CountW+1:0] port_limit_less;

  assign frame_cells = (CountW + 1)'(s1_q.num_cells);

  // The frame in s3 commits in the cycle s1 reads the counts, so s1 checks against a limit
  // lowered by its cells on every port it was admitted to. The lowered limits and the select
  // come from registers to keep them off the decoder path.
  assign queue_limit = $signed((CountW + 2)'(csr_cfg.queue_cell_limit));
  assign port_limit = $signed((CountW + 2)'(csr_cfg.port_cell_limit));
  assign queue_limit_less = queue_limit - $signed((CountW + 2)'(s3_q.num_cells));
  assign port_limit_less = port_limit - $signed((CountW + 2)'(s3_q.num_cells));

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    localparam int unsigned Base = p * NumClasses;

    tsn_secded_dec #(
        .DataW(CountW)
    ) u_read_dec (
        .code      (queue_code_q[Base+int'(s1_q.tclass)]),
        .data      (read_count[p]),
        .single_err(read_single[p]),
        .double_err(read_double[p])
    );

    tsn_secded_dec #(
        .DataW(CountW)
    ) u_queue_dec (
        .code      (queue_code_q[Base+int'(s3_q.tclass)]),
        .data      (queue_count[p]),
        .single_err(queue_single[p]),
        .double_err(queue_double[p])
    );

    tsn_secded_dec #(
        .DataW(CountW)
    ) u_port_dec (
        .code      (port_code_q[p]),
        .data      (port_count[p]),
        .single_err(port_single[p]),
        .double_err(port_double[p])
    );

    assign port_pending[p] = s3_valid_q && s3_admit_q[p];
    assign queue_pending[p] = port_pending[p] && (s3_q.tclass == s1_q.tclass);
    assign queue_room[p] = queue_pending[p] ? queue_limit_less : queue_limit;
    assign port_room[p] = port_pending[p] ? port_limit_less : port_limit;

    assign queue_need[p] = (CountW + 2)'(read_count[p]) + (CountW + 2)'(frame_cells);
    assign port_need[p] = (CountW + 2)'(port_count[p]) + (CountW + 2)'(frame_cells);
    assign cand[p] = s1_q.port_mask[p] && $signed(
        queue_need[p]
    ) <= $signed(
        queue_room[p]
    ) && $signed(
        port_need[p]
    ) <= $signed(
        port_room[p]
    );

    assign commit[p] = s3_fire && s3_admit_q[p];
    assign back_here[p] = back_valid && (back_queue == QueueW'(Base + int'(s3_q.tclass)));
    assign port_back[p] = back_valid && (back_port == PortW'(p));

    assign queue_next[p] = queue_count[p] + CountW'(s3_q.num_cells) -
        (back_here[p] ? CountW'(back_cells) : '0);
    assign port_next[p] = port_count[p] + (commit[p] ? CountW'(s3_q.num_cells) : '0) -
        (port_back[p] ? CountW'(back_cells) : '0);

    tsn_secded_enc #(
        .DataW(CountW)
    ) u_queue_enc (
        .data(queue_next[p]),
        .code(queue_next_code[p])
    );

    tsn_secded_enc #(
        .DataW(CountW)
    ) u_port_enc (
        .data(port_next[p]),
        .code(port_next_code[p])
    );
  end

  // return unit for a queue no commit touches
  logic [CountW-1:0] back_count;
  logic [CountW-1:0] back_next;
  logic [CodeW-1:0] back_code;
  logic back_single;
  logic back_double;
  logic back_merged;

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_back_dec (
      .code      (queue_code_q[back_queue]),
      .data      (back_count),
      .single_err(back_single),
      .double_err(back_double)
  );

  assign back_next = back_count - CountW'(back_cells);

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_back_enc (
      .data(back_next),
      .code(back_code)
  );

  assign back_merged = |(commit & back_here);

  // count scrub, read and written back in one cycle unless the datapath writes the same count
  logic scrub_port_valid;
  logic [PortW-1:0] scrub_port;
  logic [CountW-1:0] scrub_queue_count;
  logic [CountW-1:0] scrub_port_count;
  logic [CodeW-1:0] scrub_queue_code;
  logic [CodeW-1:0] scrub_port_code;
  logic scrub_queue_single;
  logic scrub_queue_double;
  logic scrub_port_single;
  logic scrub_port_double;
  logic scrub_queue_written;
  logic scrub_port_written;

  assign scrub_port = PortW'(scrub_queue);
  assign scrub_port_valid = scrub_valid && 32'(scrub_queue) < NumPorts;

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_scrub_queue_dec (
      .code      (queue_code_q[scrub_queue]),
      .data      (scrub_queue_count),
      .single_err(scrub_queue_single),
      .double_err(scrub_queue_double)
  );

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_scrub_port_dec (
      .code      (port_code_q[scrub_port]),
      .data      (scrub_port_count),
      .single_err(scrub_port_single),
      .double_err(scrub_port_double)
  );

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_scrub_queue_enc (
      .data(scrub_queue_count),
      .code(scrub_queue_code)
  );

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_scrub_port_enc (
      .data(scrub_port_count),
      .code(scrub_port_code)
  );

  always_comb begin
    scrub_queue_written = back_valid && !back_merged && back_queue == scrub_queue;
    scrub_port_written  = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (commit[p] && QueueW'(p * NumClasses + int'(s3_q.tclass)) == scrub_queue) begin
        scrub_queue_written = 1'b1;
      end
      if ((commit[p] || port_back[p]) && PortW'(p) == scrub_port) begin
        scrub_port_written = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_cancel <= 1'b0;
    end else begin
      scrub_cancel <= (scrub_valid && scrub_queue_written) ||
          (scrub_port_valid && scrub_port_written);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        queue_code_q[q] <= ZeroCode;
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        port_code_q[p] <= ZeroCode;
      end
    end else begin
      if (scrub_valid && !scrub_queue_written && !scrub_queue_double) begin
        queue_code_q[scrub_queue] <= scrub_queue_code;
      end
      if (scrub_port_valid && !scrub_port_written && !scrub_port_double) begin
        port_code_q[scrub_port] <= scrub_port_code;
      end
      if (back_valid && !back_merged) begin
        queue_code_q[back_queue] <= back_code;
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (commit[p]) begin
          queue_code_q[p*NumClasses+int'(s3_q.tclass)] <= queue_next_code[p];
        end
        if (commit[p] || port_back[p]) begin
          port_code_q[p] <= port_next_code[p];
        end
      end
    end
  end

  // codeword of zero
  logic [CodeW-1:0] zero_code;

  tsn_secded_enc #(
      .DataW(CountW)
  ) u_zero_enc (
      .data('0),
      .code(zero_code)
  );

  // stage 1
  logic total_ok;
  logic signed [ReserveW+1:0] avail;
  logic [ReserveW-1:0] pending_copies;

  // s1 moves only when the frame in s3 leaves in the same cycle, so the bypass above and the
  // reservation below see every earlier frame.
  assign adm_ready = !s1_valid_q && !walk;
  assign s1_move = s1_valid_q && !s2_valid_q && (!s3_valid_q || s3_fire);
  assign s2_move = s2_valid_q && !s3_valid_q;
  assign total_ok = owned_cells <= (CellIdW + 1)'(csr_cfg.total_cell_limit);
  assign pending_copies = s3_valid_q ? s3_admit_count_q : '0;
  assign avail = $signed(
      {2'b00, free_copies}
  ) - $signed(
      {2'b00, reserved_q}
  ) - $signed(
      {1'b0, csr_cfg.copy_reserve}
  ) - $signed(
      {2'b00, pending_copies}
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      if (adm_valid && adm_ready) begin
        s1_valid_q <= 1'b1;
      end else if (s1_move) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_move) begin
        s2_valid_q <= 1'b1;
      end else if (s2_move) begin
        s2_valid_q <= 1'b0;
      end
      if (s2_move) begin
        s3_valid_q <= 1'b1;
      end else if (s3_fire) begin
        s3_valid_q <= 1'b0;
      end
    end
  end

  // stage 2: decision
  logic [$clog2(NumPorts+1)-1:0] cand_count;
  logic signed [ReserveW+1:0] cand_wide;
  logic admit_frame;
  logic [NumPorts-1:0] admitted;

  always_comb begin
    cand_count = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      cand_count += $bits(cand_count)'(s2_cand_q[p]);
    end
  end

  assign cand_wide = (ReserveW + 2)'(cand_count);
  assign admit_frame = s2_total_ok_q && cand_wide <= s2_avail_q && s2_q.drop == DropNone;
  assign admitted = admit_frame ? s2_cand_q : '0;

  always_ff @(posedge clk) begin
    if (adm_valid && adm_ready) begin
      s1_q <= adm_desc;
    end
    if (s1_move) begin
      s2_q <= s1_q;
      s2_cand_q <= cand;
      s2_total_ok_q <= total_ok;
      s2_avail_q <= avail;
    end
    if (s2_move) begin
      s3_q <= s2_q;
      s3_admit_q <= admitted;
      s3_admit_count_q <= admit_frame ? ReserveW'(cand_count) : '0;
      s3_drop_q <= (s2_q.drop != DropNone) || (admitted == '0);
    end
  end

  // stage 3: output and commit
  logic mask_full;
  logic [2:0] reason;

  always_comb begin
    if (s3_q.drop != DropNone) begin
      reason = s3_q.drop;
    end else if (s3_q.port_mask[NumPorts-1:0] == '0) begin
      reason = 3'(ReasonNoDest);
    end else begin
      reason = DropAdmission;
    end
  end

  assign adm_out_valid = s3_valid_q && !s3_drop_q && !mask_full;
  assign drop_valid = s3_valid_q && s3_drop_q;
  assign s3_fire = (adm_out_valid && adm_out_ready) || (drop_valid && drop_ready);

  always_comb begin
    adm_out_desc = s3_q;
    adm_out_desc.admit_mask = MaxPorts'(s3_admit_q);
  end

  assign drop_desc = s3_q;

  // reservations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ((adm_out_valid && adm_out_ready) ? s3_admit_count_q : '0) -
          ReserveW'(link_done) - ReserveW'(ret_valid && ret_ready);
    end
  end

  assign reserved = reserved_q;

  // admitted masks in frame order
  logic [MaskDepth-1:0][MaxPorts-1:0] mask_q;
  logic [MaskDepth-1:0][CellIdW-1:0] head_q;
  logic [MaskPtrW-1:0] mask_wr_q;
  logic [MaskPtrW-1:0] mask_rd_q;
  logic [MaskPtrW:0] mask_count_q;
  logic mask_push;

  assign mask_full = mask_count_q == (MaskPtrW + 1)'(MaskDepth);
  assign mask_push = adm_out_valid && adm_out_ready;

  always_ff @(posedge clk) begin
    if (mask_push) begin
      mask_q[mask_wr_q] <= MaxPorts'(s3_admit_q);
      head_q[mask_wr_q] <= s3_q.cells[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_wr_q <= '0;
      mask_rd_q <= '0;
      mask_count_q <= '0;
    end else begin
      if (mask_push) begin
        mask_wr_q <= mask_wr_q + 1'b1;
      end
      if (admitted_pop) begin
        mask_rd_q <= mask_rd_q + 1'b1;
      end
      mask_count_q <= mask_count_q + (MaskPtrW + 1)'(mask_push) - (MaskPtrW + 1)'(admitted_pop);
    end
  end

  assign admitted_valid = mask_count_q != '0;
  assign admitted_mask  = mask_q[mask_rd_q];
  assign admitted_head  = head_q[mask_rd_q];

  // drop counters by reason
  logic [NumReasons-1:0][31:0] drop_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else begin
      if (drop_valid && drop_ready) begin
        drop_count_q[reason] <= drop_count_q[reason] + 32'd1;
      end
      if (enq_drop && enq_drop_frer) begin
        drop_count_q[ReasonRecovery] <= drop_count_q[ReasonRecovery] + 32'd1;
      end else if (enq_drop) begin
        drop_count_q[ReasonAllRemoved] <= drop_count_q[ReasonAllRemoved] + 32'd1;
      end
    end
  end

  // table reads
  logic tbl_queue_single;
  logic tbl_queue_double;
  logic tbl_port_single;
  logic tbl_port_double;

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_tbl_queue_dec (
      .code      (queue_code_q[tbl_index[QueueW-1:0]]),
      .data      (tbl_queue_cells),
      .single_err(tbl_queue_single),
      .double_err(tbl_queue_double)
  );

  tsn_secded_dec #(
      .DataW(CountW)
  ) u_tbl_port_dec (
      .code      (port_code_q[tbl_index[PortW-1:0]]),
      .data      (tbl_port_cells),
      .single_err(tbl_port_single),
      .double_err(tbl_port_double)
  );

  assign tbl_drop_count = drop_count_q[tbl_index[2:0]];

  // errors of the words used by the datapath
  logic [NumPorts-1:0] read_used;

  assign read_used = s1_move ? s1_q.port_mask[NumPorts-1:0] : '0;
  assign err_single[0] = |(queue_single & commit) || |(read_single & read_used) ||
      (back_valid && back_single) || (scrub_valid && scrub_queue_single);
  assign err_double[0] = |(queue_double & commit) || |(read_double & read_used) ||
      (back_valid && back_double) || (scrub_valid && scrub_queue_double);
  assign err_single[1] = |(port_single & (commit | read_used | port_back)) ||
      (scrub_port_valid && scrub_port_single);
  assign err_double[1] = |(port_double & (commit | read_used | port_back)) ||
      (scrub_port_valid && scrub_port_double);

  // the lowest port that erred names the count, the datapath before the scrub
  logic [NumPorts-1:0] commit_err;
  logic [NumPorts-1:0] read_err;
  logic [NumPorts-1:0] port_err;
  logic [QueueW-1:0] queue_err_queue;
  logic [PortW-1:0] port_err_port;

  assign commit_err = (queue_single | queue_double) & commit;
  assign read_err   = (read_single | read_double) & read_used;
  assign port_err   = (port_single | port_double) & (commit | read_used | port_back);

  always_comb begin
    queue_err_queue = scrub_queue;
    if (back_valid && (back_single || back_double)) begin
      queue_err_queue = back_queue;
    end
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (read_err[p]) begin
        queue_err_queue = QueueW'(p * NumClasses + int'(s1_q.tclass));
      end
    end
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (commit_err[p]) begin
        queue_err_queue = QueueW'(p * NumClasses + int'(s3_q.tclass));
      end
    end

    port_err_port = scrub_port;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (port_err[p]) begin
        port_err_port = PortW'(p);
      end
    end
  end

  assign err_index[0] = 16'(queue_err_queue);
  assign err_index[1] = 16'(port_err_port);

  // checks
  logic unused;
  assign unused = ^{zero_code, tbl_queue_single, tbl_queue_double, tbl_port_single,
                    tbl_port_double, tbl_index, s3_q.port_mask};

  initial begin
    assert ((1 << MaskPtrW) == MaskDepth);
  end

  assert property (@(posedge clk) disable iff (!rst_n) zero_code == ZeroCode);
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= ReserveW'(free_copies));
  assert property (@(posedge clk) disable iff (!rst_n)
                   adm_out_valid && !adm_out_ready |=> adm_out_valid && $stable(
      adm_out_desc
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_valid && !drop_ready |=> drop_valid && $stable(
      drop_desc
  ));
  assert property (@(posedge clk) disable iff (!rst_n) admitted_pop |-> admitted_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   back_valid && !back_merged && !back_double |-> back_count >= CountW'(back_cells));
  assert property (@(posedge clk) disable iff (!rst_n) !(link_done && ret_valid && ret_ready));
  assert property (@(posedge clk) disable iff (!rst_n)
                   adm_valid && !adm_ready |=> adm_valid && $stable(
      adm_desc
  ));

endmodule
