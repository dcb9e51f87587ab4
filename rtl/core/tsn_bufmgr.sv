module tsn_bufmgr #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NumQueues = tsn_pkg::num_queues(Cfg),
    localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg)
) (
    input  logic                                          clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  tsn_pkg::csr_cfg_t                             csr_cfg,
    // cell writes
    output logic                                          alloc_valid,
    output logic                  [ tsn_pkg::CellIdW-1:0] alloc_cell,
    input  logic                                          cell_wr_valid,
    output logic                                          cell_wr_ready,
    input  logic                  [tsn_pkg::CellBits-1:0] cell_wr_data,
    input  logic                                          cell_wr_link_valid,
    input  logic                  [ tsn_pkg::CellIdW-1:0] cell_wr_link_prev,
    // admission stage
    input  logic                                          adm_valid,
    output logic                                          adm_ready,
    input  tsn_pkg::frame_desc_t                          adm_desc,
    output logic                                          adm_out_valid,
    input  logic                                          adm_out_ready,
    output tsn_pkg::frame_desc_t                          adm_out_desc,
    // enqueue stage
    input  logic                                          enq_valid,
    output logic                                          enq_ready,
    input  tsn_pkg::frame_desc_t                          enq_desc,
    // egress
    output logic                  [        NumQueues-1:0] queue_nonempty,
    input  logic                                          deq_valid,
    output logic                                          deq_ready,
    input  tsn_pkg::deq_req_t                             deq_req,
    output logic                                          deq_rsp_valid,
    output tsn_pkg::deq_rsp_t                             deq_rsp,
    input  logic                                          rd_valid,
    output logic                                          rd_ready,
    input  tsn_pkg::cell_rd_req_t                         rd_req,
    output logic                                          rd_rsp_valid,
    output tsn_pkg::cell_rd_rsp_t                         rd_rsp,
    input  logic                                          release_valid,
    output logic                                          release_ready,
    input  tsn_pkg::release_req_t                         release_req,
    input  logic                                          requeue_valid,
    output logic                                          requeue_ready,
    input  tsn_pkg::release_req_t                         requeue_req,
    output logic                  [   tsn_pkg::CellIdW:0] free_cells,
    output logic                  [   tsn_pkg::CopyIdW:0] free_copies,
    output logic                                          cells_full,
    // tables and faults
    input  req_t                                          tbl_req,
    output rsp_t                                          tbl_rsp,
    output tsn_pkg::fault_t                               fault,
    output logic                                          init_done,
    // frames dropped by admission, by ingress port
    output logic                  [         NumPorts-1:0] admission_drop,
    // scrubbing
    input  tsn_pkg::scrub_req_t                           scrub_req,
    output tsn_pkg::scrub_rsp_t                           scrub_rsp
);

  import tsn_pkg::*;

  localparam int unsigned NumRams = 16;
  localparam int unsigned QueueIdxW = $clog2(NumQueues);
  localparam int unsigned NumCellRams = 7;
  localparam int unsigned QueueRamBase = 7;
  localparam int unsigned NumQueueRams = 7;
  localparam int unsigned AdmRamBase = 14;
  localparam logic [3:0] TblStatus = 4'd0;
  localparam logic [3:0] TblQueue = 4'd1;
  localparam logic [3:0] TblDrops = 4'd2;
  localparam logic [3:0] TblPort = 4'd3;
  localparam int unsigned NumScrubTables = 8;
  localparam int unsigned ScrubCellBase = 0;
  localparam int unsigned ScrubQueueBase = 4;
  localparam int unsigned ScrubState = 7;

  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned NumCopies = Cfg.num_copies;
  localparam int unsigned WalkLen = (NumCopies > 2 * NumCells) ? NumCopies : 2 * NumCells;
  localparam int unsigned WalkW = $clog2(WalkLen);

  logic [NumRams-1:0] err_single;
  logic [NumRams-1:0] err_double;
  logic [NumRams-1:0][15:0] err_index;
  logic [CellIdW:0] owned_cells;

  // post-reset walk
  // Every word of every RAM gets good check bits, used or not, because a scrub pass reads them
  // all. The cell RAMs are written in the write slots only, so the walk lasts two cycles a cell.
  logic walk_q;
  logic [WalkW-1:0] walk_index_q;
  logic walk_cell_we;
  logic walk_copy_we;
  logic [CellIdW-1:0] walk_cell;
  logic [CopyIdW-1:0] walk_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b1;
      walk_index_q <= '0;
    end else if (walk_q) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (walk_index_q == WalkW'(WalkLen - 1)) begin
        walk_q <= 1'b0;
      end
    end
  end

  assign walk_cell_we = walk_q && !walk_index_q[0] && 32'(walk_index_q) < 2 * NumCells;
  assign walk_copy_we = walk_q && 32'(walk_index_q) < NumCopies;
  assign walk_cell = CellIdW'(walk_index_q >> 1);
  assign walk_copy = CopyIdW'(walk_index_q);
  assign init_done = !walk_q;

  // scrub port: tables 0 to 3 are in the cell block, 4 to 7 in the queue block
  logic [NumScrubTables-1:0] scrub_valid;
  logic [NumScrubTables-1:0] scrub_ready;
  logic [NumScrubTables-1:0] scrub_done;
  logic [NumScrubTables-1:0] scrub_cancel;
  logic adm_scrub_cancel;

  always_comb begin
    for (int unsigned t = 0; t < NumScrubTables; t++) begin
      scrub_valid[t] = scrub_req.valid && !walk_q && scrub_req.table_sel == 4'(t);
    end
  end

  assign scrub_rsp.ready = !walk_q && scrub_req.table_sel < 4'(NumScrubTables) &&
      scrub_ready[scrub_req.table_sel[2:0]];
  assign scrub_rsp.done = scrub_done != '0;
  assign scrub_rsp.cancelled = scrub_cancel != '0 || (scrub_done[ScrubState] && adm_scrub_cancel);

  // cells, slots and the release walk
  logic copy_done_valid;
  copy_done_t copy_done;
  logic drop_push_valid;
  logic drop_push_ready;
  logic [CellIdW-1:0] drop_push_cell;

  tsn_bufmgr_cells #(
      .Cfg(Cfg)
  ) u_cells (
      .clk               (clk),
      .rst_n             (rst_n),
      .walk              (walk_q),
      .walk_we           (walk_cell_we),
      .walk_cell         (walk_cell),
      .alloc_valid       (alloc_valid),
      .alloc_cell        (alloc_cell),
      .cell_wr_valid     (cell_wr_valid),
      .cell_wr_ready     (cell_wr_ready),
      .cell_wr_data      (cell_wr_data),
      .cell_wr_link_valid(cell_wr_link_valid),
      .cell_wr_link_prev (cell_wr_link_prev),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd_req            (rd_req),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp            (rd_rsp),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req),
      .done_valid        (copy_done_valid),
      .done              (copy_done),
      .drop_push_valid   (drop_push_valid),
      .drop_push_ready   (drop_push_ready),
      .drop_push_cell    (drop_push_cell),
      .scrub_valid       (scrub_valid[ScrubCellBase+:4]),
      .scrub_ready       (scrub_ready[ScrubCellBase+:4]),
      .scrub_index       (CellIdW'(scrub_req.index)),
      .scrub_done        (scrub_done[ScrubCellBase+:4]),
      .scrub_cancel      (scrub_cancel[ScrubCellBase+:4]),
      .free_cells        (free_cells),
      .owned_cells       (owned_cells),
      .cells_full        (cells_full),
      .err_single        (err_single[NumCellRams-1:0]),
      .err_double        (err_double[NumCellRams-1:0]),
      .err_index         (err_index[NumCellRams-1:0])
  );

  // admission
  logic adm_drop_valid;
  logic adm_drop_ready;
  // verilator lint_off UNUSEDSIGNAL
  // only the cell list of a dropped frame is used
  frame_desc_t adm_drop_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic admitted_valid;
  logic [MaxPorts-1:0] admitted_mask;
  logic [CellIdW-1:0] admitted_head;
  logic admitted_pop;
  logic ret_valid;
  logic ret_ready;
  logic [QueueW-1:0] ret_queue;
  logic [3:0] ret_cells;
  logic link_done;
  logic enq_drop;
  logic enq_drop_frer_q;
  logic [15:0] tbl_index;
  logic [CellCountW-1:0] tbl_queue_cells;
  logic [CellCountW-1:0] tbl_port_cells;
  logic [31:0] tbl_drop_count;
  logic [CopyIdW:0] reserved;

  tsn_bufmgr_adm #(
      .Cfg(Cfg)
  ) u_adm (
      .clk            (clk),
      .rst_n          (rst_n),
      .walk           (walk_q),
      .csr_cfg        (csr_cfg),
      .adm_valid      (adm_valid),
      .adm_ready      (adm_ready),
      .adm_desc       (adm_desc),
      .adm_out_valid  (adm_out_valid),
      .adm_out_ready  (adm_out_ready),
      .adm_out_desc   (adm_out_desc),
      .owned_cells    (owned_cells),
      .free_copies    (free_copies),
      .drop_valid     (adm_drop_valid),
      .drop_ready     (adm_drop_ready),
      .drop_desc      (adm_drop_desc),
      .admitted_valid (admitted_valid),
      .admitted_mask  (admitted_mask),
      .admitted_head  (admitted_head),
      .admitted_pop   (admitted_pop),
      .copy_done_valid(copy_done_valid),
      .copy_done      (copy_done),
      .ret_valid      (ret_valid),
      .ret_ready      (ret_ready),
      .ret_queue      (ret_queue),
      .ret_cells      (ret_cells),
      .link_done      (link_done),
      .enq_drop       (enq_drop),
      .enq_drop_frer  (enq_drop_frer_q),
      .tbl_index      (tbl_index),
      .tbl_queue_cells(tbl_queue_cells),
      .tbl_port_cells (tbl_port_cells),
      .tbl_drop_count (tbl_drop_count),
      .reserved       (reserved),
      .scrub_valid    (scrub_valid[ScrubState]),
      .scrub_queue    (QueueW'(scrub_req.index)),
      .scrub_cancel   (adm_scrub_cancel),
      .err_single     (err_single[AdmRamBase+:2]),
      .err_double     (err_double[AdmRamBase+:2]),
      .err_index      (err_index[AdmRamBase+:2])
  );

  // The reason is not on the drop descriptor, so an admission drop is told from a frame dropped
  // earlier or without a destination as tsn_bufmgr_adm tells them apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_drop <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        admission_drop[port] <= adm_drop_valid && adm_drop_ready &&
            adm_drop_desc.drop == DropNone && adm_drop_desc.port_mask[NumPorts-1:0] != '0 &&
            adm_drop_desc.in_port == PortW'(port);
      end
    end
  end

  // enqueue, queues and dequeue
  logic enq_drop_valid;
  logic enq_drop_ready;
  logic [CopyIdW-1:0] tbl_head;
  logic [CopyIdW-1:0] tbl_tail;
  logic [CopyIdW:0] tbl_count;

  tsn_bufmgr_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .walk           (walk_q),
      .walk_cell_we   (walk_cell_we),
      .walk_cell      (walk_cell),
      .walk_copy_we   (walk_copy_we),
      .walk_copy      (walk_copy),
      .enq_valid      (enq_valid),
      .enq_ready      (enq_ready),
      .enq_desc       (enq_desc),
      .admitted_valid (admitted_valid),
      .admitted_mask  (admitted_mask),
      .admitted_head  (admitted_head),
      .admitted_pop   (admitted_pop),
      .ret_valid      (ret_valid),
      .ret_ready      (ret_ready),
      .ret_queue      (ret_queue),
      .ret_cells      (ret_cells),
      .link_done      (link_done),
      .drop_valid     (enq_drop_valid),
      .drop_ready     (enq_drop_ready),
      .enq_drop       (enq_drop),
      .queue_nonempty (queue_nonempty),
      .deq_valid      (deq_valid),
      .deq_ready      (deq_ready),
      .deq_req        (deq_req),
      .deq_rsp_valid  (deq_rsp_valid),
      .deq_rsp        (deq_rsp),
      .copy_done_valid(copy_done_valid),
      .copy_done      (copy_done),
      .requeue_valid  (requeue_valid),
      .requeue_ready  (requeue_ready),
      .requeue_req    (requeue_req),
      .free_copies    (free_copies),
      .tbl_index      (tbl_index),
      .tbl_head       (tbl_head),
      .tbl_tail       (tbl_tail),
      .tbl_count      (tbl_count),
      .scrub_valid    (scrub_valid[ScrubQueueBase+:4]),
      .scrub_ready    (scrub_ready[ScrubQueueBase+:4]),
      .scrub_index    (scrub_req.index),
      .scrub_done     (scrub_done[ScrubQueueBase+:4]),
      .scrub_cancel   (scrub_cancel[ScrubQueueBase+:4]),
      .err_single     (err_single[QueueRamBase+:NumQueueRams]),
      .err_double     (err_double[QueueRamBase+:NumQueueRams]),
      .err_index      (err_index[QueueRamBase+:NumQueueRams])
  );

  // the enqueue stage releases the cells of the frame it holds
  logic [3:0] enq_desc_cells_q;
  logic [MaxFrameCells-1:0][CellIdW-1:0] enq_cells_list_q;

  always_ff @(posedge clk) begin
    if (enq_valid && enq_ready) begin
      enq_drop_frer_q  <= enq_desc.drop == tsn_pkg::DropFrer;
      enq_desc_cells_q <= enq_desc.num_cells;
      enq_cells_list_q <= enq_desc.cells;
    end
  end

  // cells of dropped frames
  logic drop_empty;

  tsn_bufmgr_drop #(
      .Cfg(Cfg)
  ) u_drop (
      .clk          (clk),
      .rst_n        (rst_n),
      .adm_valid    (adm_drop_valid),
      .adm_ready    (adm_drop_ready),
      .adm_num_cells(adm_drop_desc.num_cells),
      .adm_cells    (adm_drop_desc.cells),
      .enq_valid    (enq_drop_valid),
      .enq_ready    (enq_drop_ready),
      .enq_num_cells(enq_desc_cells_q),
      .enq_cells    (enq_cells_list_q),
      .push_valid   (drop_push_valid),
      .push_ready   (drop_push_ready),
      .push_cell    (drop_push_cell),
      .empty        (drop_empty)
  );

  // Faults. Each RAM's error is registered with its word and kept per class until it leaves,
  // uncorrectable first, one a cycle. A second error of the same RAM and class that arrives
  // while the first waits is merged into it and keeps the first word.
  logic [NumRams-1:0] err_single_q;
  logic [NumRams-1:0] err_double_q;
  logic [NumRams-1:0][15:0] err_index_q;
  logic [NumRams-1:0] pend_single_q;
  logic [NumRams-1:0] pend_double_q;
  logic [NumRams-1:0][15:0] pend_single_index_q;
  logic [NumRams-1:0][15:0] pend_double_index_q;
  logic [NumRams-1:0] pick_single;
  logic [NumRams-1:0] pick_double;
  logic [NumRams-1:0] all_single;
  logic [NumRams-1:0] all_double;
  logic [NumRams-1:0][15:0] single_index;
  logic [NumRams-1:0][15:0] double_index;
  logic [15:0] pick_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_single_q <= '0;
      err_double_q <= '0;
    end else begin
      err_single_q <= err_single;
      err_double_q <= err_double;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NumRams; i++) begin
      if (err_single[i] || err_double[i]) begin
        err_index_q[i] <= err_index[i];
      end
    end
  end

  assign all_single  = pend_single_q | err_single_q;
  assign all_double  = pend_double_q | err_double_q;
  assign pick_double = all_double & (~all_double + 1'b1);
  assign pick_single = (all_double != '0) ? '0 : all_single & (~all_single + 1'b1);

  always_comb begin
    pick_index = '0;
    for (int unsigned i = 0; i < NumRams; i++) begin
      single_index[i] = pend_single_q[i] ? pend_single_index_q[i] : err_index_q[i];
      double_index[i] = pend_double_q[i] ? pend_double_index_q[i] : err_index_q[i];
      if (pick_double[i]) begin
        pick_index = double_index[i];
      end else if (pick_single[i]) begin
        pick_index = single_index[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_single_q <= '0;
      pend_double_q <= '0;
      pend_single_index_q <= '0;
      pend_double_index_q <= '0;
      fault <= '0;
    end else begin
      pend_single_q <= all_single & ~pick_single;
      pend_double_q <= all_double & ~pick_double;
      pend_single_index_q <= single_index;
      pend_double_index_q <= double_index;
      fault.valid <= (all_double | all_single) != '0;
      fault.fault_class <= (all_double != '0) ? FaultUncorrectable : FaultCorrected;
      fault.unit <= UnitBufmgr;
      fault.index <= pick_index;
    end
  end

  // table reads, one cycle
  logic tbl_error;
  logic [127:0] tbl_data;

  assign tbl_index = tbl_req.index;

  always_comb begin
    tbl_error = tbl_req.write;
    tbl_data  = '0;
    case (tbl_req.table_sel)
      TblStatus: begin
        tbl_data[15:0] = 16'(free_cells);
        tbl_data[31:16] = 16'(free_copies);
        tbl_data[47:32] = 16'(owned_cells);
        tbl_data[63:48] = 16'(reserved);
        tbl_data[64] = drop_empty;
      end
      TblQueue: begin
        tbl_error |= tbl_req.index >= 16'(NumQueues);
        tbl_data[15:0] = 16'(tbl_head);
        tbl_data[31:16] = 16'(tbl_tail);
        tbl_data[47:32] = 16'(tbl_count);
        tbl_data[63:48] = 16'(tbl_queue_cells);
        tbl_data[64] = queue_nonempty[tbl_req.index[QueueIdxW-1:0]];
      end
      TblDrops: begin
        tbl_error |= tbl_req.index >= 16'd8;
        tbl_data[31:0] = tbl_drop_count;
      end
      TblPort: begin
        tbl_error |= tbl_req.index >= 16'(num_ports(Cfg));
        tbl_data[15:0] = 16'(tbl_port_cells);
      end
      default: tbl_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp.valid <= tbl_req.valid;
      tbl_rsp.error <= tbl_req.valid && tbl_error;
      tbl_rsp.rdata <= tbl_req.valid && !tbl_error ? tbl_data : '0;
    end
  end

  // checks
  logic unused;
  assign unused = ^tbl_req.wdata;

  assert property (@(posedge clk) disable iff (!rst_n)
                   free_cells + owned_cells == (CellIdW + 1)'(Cfg.num_cells));
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= free_copies);
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |=> !rd_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   walk_q |-> !alloc_valid && !cell_wr_ready && !rd_ready && !adm_ready &&
                   !deq_ready && queue_nonempty == '0);
  assert property (@(posedge clk) disable iff (!rst_n) walk_q |-> !copy_done_valid);
  assert property (@(posedge clk) disable iff (!rst_n) walk_q |-> !release_valid);
  assert property (@(posedge clk) disable iff (!rst_n) walk_q |-> !scrub_rsp.ready);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(scrub_done));

endmodule
