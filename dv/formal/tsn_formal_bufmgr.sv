// The environment writes one frame at a time and offers it to admission when it ends, and the
// next frame may be written while it waits. An admitted frame waits in one register, where copies
// can be removed as FRER does, and up to Held dequeued copies are held, each released or returned
// to its queue once. Every choice is a free input, and every request is held until it is taken.
module tsn_formal_bufmgr #(
    parameter int unsigned MaxCells = tsn_pkg::MaxFrameCells,
    parameter int unsigned Held = 2,
    // scrub requests pull the data banks into the model through the error flags of their scrub
    parameter bit Scrub = 1'b0,
    localparam tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NumQueues = tsn_pkg::num_queues(Cfg),
    localparam int unsigned CellW = $clog2(Cfg.num_cells),
    localparam int unsigned HeldW = $clog2(Held)
) (
    input logic clk,
    input logic rst_n,

    input tsn_pkg::csr_cfg_t csr_cfg,

    input logic                                        wr_go,
    input logic                                        end_go,
    input logic                  [                2:0] end_drop,
    input logic                  [tsn_pkg::ClassW-1:0] end_class,
    input logic                  [       NumPorts-1:0] end_ports,
    input logic                  [ tsn_pkg::PortW-1:0] end_in_port,
    input logic                                        out_ready,
    input logic                  [       NumPorts-1:0] keep_ports,
    input logic                                        deq_go,
    input logic                  [tsn_pkg::QueueW-1:0] deq_queue,
    input logic                                        rd_go,
    input tsn_pkg::cell_rd_req_t                       rd_pick,
    input logic                                        release_go,
    input logic                  [          HeldW-1:0] release_pick,
    input logic                                        requeue_go,
    input logic                  [          HeldW-1:0] requeue_pick,
    input logic                                        scrub_go,
    input logic                  [                2:0] scrub_table,
    input logic                  [               15:0] scrub_index
);

  import tsn_pkg::*;

  typedef enum logic [1:0] {
    SlotEmpty,
    SlotHeld,
    SlotRelease,
    SlotRequeue
  } slot_e;

  typedef enum logic [1:0] {
    ScrubIdle,
    ScrubAsk,
    ScrubWait
  } scrub_e;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  tsn_formal_assume u_reset (
      .en(1'b1),
      .ok(rst_n == !init_q)
  );

  // buffer manager
  logic alloc_valid;
  logic [CellIdW-1:0] alloc_cell;
  logic cell_wr_valid;
  logic cell_wr_ready;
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
  logic release_valid;
  logic release_ready;
  release_req_t release_req;
  logic requeue_valid;
  logic requeue_ready;
  release_req_t requeue_req;
  scrub_req_t scrub_req;
  scrub_rsp_t scrub_rsp;

  // outputs that no property reads
  // verilator lint_off UNUSEDSIGNAL
  logic rd_rsp_valid;
  cell_rd_rsp_t rd_rsp;
  logic [CellIdW:0] free_cells;
  logic [CopyIdW:0] free_copies;
  logic cells_full;
  tbl_rsp_t tbl_rsp;
  fault_t fault;
  logic init_done;
  logic [NumPorts-1:0] admission_drop;
  // verilator lint_on UNUSEDSIGNAL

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
      .cell_wr_data      ('0),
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
      .free_copies       (free_copies),
      .cells_full        (cells_full),
      .tbl_req           ('0),
      .tbl_rsp           (tbl_rsp),
      .fault             (fault),
      .init_done         (init_done),
      .admission_drop    (admission_drop),
      .scrub_req         (scrub_req),
      .scrub_rsp         (scrub_rsp)
  );

  // cell writer
  logic wr_wait_q;
  logic [3:0] wr_count_q;
  logic [MaxFrameCells-1:0][CellW-1:0] wr_cells_q;
  logic [CellW-1:0] wr_last_q;
  logic wr_fire;
  logic ending;

  assign cell_wr_valid = wr_wait_q || (wr_go && 32'(wr_count_q) < MaxCells);
  assign cell_wr_link_valid = wr_count_q != '0;
  assign cell_wr_link_prev = CellIdW'(wr_last_q);
  assign wr_fire = cell_wr_valid && cell_wr_ready;

  // a frame cut at its first cell has no cell and is always dropped
  assign ending = end_go && !cell_wr_valid && !adm_valid &&
      (wr_count_q != '0 || end_drop != 3'(DropNone));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_wait_q  <= 1'b0;
      wr_count_q <= '0;
      wr_cells_q <= '0;
      wr_last_q  <= '0;
    end else begin
      wr_wait_q <= cell_wr_valid && !cell_wr_ready;
      if (wr_fire) begin
        wr_cells_q[wr_count_q] <= alloc_cell[CellW-1:0];
        wr_last_q <= alloc_cell[CellW-1:0];
        wr_count_q <= wr_count_q + 4'd1;
      end else if (ending) begin
        wr_cells_q <= '0;
        wr_count_q <= '0;
      end
    end
  end

  // frame offered to admission
  logic [3:0] adm_count_q;
  logic [MaxFrameCells-1:0][CellW-1:0] adm_cells_q;
  logic [2:0] adm_drop_q;
  logic [ClassW-1:0] adm_class_q;
  logic [NumPorts-1:0] adm_ports_q;
  logic [PortW-1:0] adm_in_port_q;
  logic adm_valid_q;

  assign adm_valid = adm_valid_q;

  always_comb begin
    adm_desc = '0;
    adm_desc.in_port = adm_in_port_q;
    adm_desc.num_cells = adm_count_q;
    for (int unsigned i = 0; i < MaxFrameCells; i++) begin
      adm_desc.cells[i] = CellIdW'(adm_cells_q[i]);
    end
    adm_desc.drop = drop_e'(adm_drop_q);
    adm_desc.tclass = adm_class_q;
    adm_desc.port_mask = MaxPorts'(adm_ports_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_valid_q <= 1'b0;
      adm_count_q <= '0;
      adm_cells_q <= '0;
      adm_drop_q <= '0;
      adm_class_q <= '0;
      adm_ports_q <= '0;
      adm_in_port_q <= '0;
    end else if (ending) begin
      adm_valid_q <= 1'b1;
      adm_count_q <= wr_count_q;
      adm_cells_q <= wr_cells_q;
      adm_drop_q <= end_drop;
      adm_class_q <= end_class;
      adm_ports_q <= end_ports;
      adm_in_port_q <= end_in_port;
    end else if (adm_ready) begin
      adm_valid_q <= 1'b0;
    end
  end

  // admitted frame on its way to enqueue
  logic mid_valid_q;
  logic [3:0] mid_count_q;
  logic [MaxFrameCells-1:0][CellW-1:0] mid_cells_q;
  logic [ClassW-1:0] mid_class_q;
  logic [NumPorts-1:0] mid_admit_q;

  assign adm_out_ready = out_ready && !mid_valid_q;
  assign enq_valid = mid_valid_q;

  always_comb begin
    enq_desc = '0;
    enq_desc.num_cells = mid_count_q;
    for (int unsigned i = 0; i < MaxFrameCells; i++) begin
      enq_desc.cells[i] = CellIdW'(mid_cells_q[i]);
    end
    enq_desc.tclass = mid_class_q;
    enq_desc.admit_mask = MaxPorts'(mid_admit_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
      mid_count_q <= '0;
      mid_cells_q <= '0;
      mid_class_q <= '0;
      mid_admit_q <= '0;
    end else if (adm_out_valid && adm_out_ready) begin
      mid_valid_q <= 1'b1;
      mid_count_q <= adm_out_desc.num_cells;
      for (int unsigned i = 0; i < MaxFrameCells; i++) begin
        mid_cells_q[i] <= adm_out_desc.cells[i][CellW-1:0];
      end
      mid_class_q <= adm_out_desc.tclass;
      mid_admit_q <= adm_out_desc.admit_mask[NumPorts-1:0] & keep_ports;
    end else if (enq_ready) begin
      mid_valid_q <= 1'b0;
    end
  end

  // dequeue, with the queue of every response still to come
  slot_e [Held-1:0] slot_q;
  release_req_t [Held-1:0] slot_req_q;
  logic deq_wait_q;
  logic [QueueW-1:0] deq_queue_q;
  logic [HeldW:0] inflight_q;
  logic [Held-1:0][QueueW-1:0] inflight_queue_q;
  logic [HeldW+1:0] busy_slots;
  logic deq_fire;
  logic deq_open;

  always_comb begin
    busy_slots = (HeldW + 2)'(inflight_q);
    for (int unsigned s = 0; s < Held; s++) begin
      busy_slots += (HeldW + 2)'(slot_q[s] != SlotEmpty);
    end
  end

  assign deq_open = deq_go && 32'(busy_slots) < Held && 32'(deq_queue) < NumQueues &&
      queue_nonempty[deq_queue[$clog2(
      NumQueues
  )-1:0]];
  assign deq_valid = deq_wait_q || deq_open;
  assign deq_req.queue = deq_wait_q ? deq_queue_q : deq_queue;
  assign deq_fire = deq_valid && deq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_wait_q <= 1'b0;
      deq_queue_q <= '0;
      inflight_q <= '0;
      inflight_queue_q <= '0;
    end else begin
      deq_wait_q  <= deq_valid && !deq_ready;
      deq_queue_q <= deq_req.queue;
      inflight_q  <= inflight_q + (HeldW + 1)'(deq_fire) - (HeldW + 1)'(deq_rsp_valid);
      for (int unsigned i = 0; i < Held; i++) begin
        if (deq_rsp_valid && i + 1 < Held) begin
          inflight_queue_q[i] <= inflight_queue_q[i+1];
        end
        if (deq_fire && 32'(inflight_q) - 32'(deq_rsp_valid) == i) begin
          inflight_queue_q[i] <= deq_req.queue;
        end
      end
    end
  end

  // held copies, each released or returned once
  logic [HeldW-1:0] fill_slot;
  logic [HeldW-1:0] release_slot;
  logic [HeldW-1:0] requeue_slot;
  logic releasing;
  logic requeueing;

  always_comb begin
    fill_slot = '0;
    release_slot = '0;
    requeue_slot = '0;
    releasing = 1'b0;
    requeueing = 1'b0;
    for (int s = Held - 1; s >= 0; s--) begin
      if (slot_q[s] == SlotEmpty) begin
        fill_slot = HeldW'(s);
      end
      if (slot_q[s] == SlotRelease) begin
        release_slot = HeldW'(s);
        releasing = 1'b1;
      end
      if (slot_q[s] == SlotRequeue) begin
        requeue_slot = HeldW'(s);
        requeueing   = 1'b1;
      end
    end
  end

  assign release_valid = releasing;
  assign release_req   = slot_req_q[release_slot];
  assign requeue_valid = requeueing;
  assign requeue_req   = slot_req_q[requeue_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '{default: SlotEmpty};
      slot_req_q <= '0;
    end else begin
      if (release_valid && release_ready) begin
        slot_q[release_slot] <= SlotEmpty;
      end
      if (requeue_valid && requeue_ready) begin
        slot_q[requeue_slot] <= SlotEmpty;
      end
      if (release_go && !releasing && slot_q[release_pick] == SlotHeld) begin
        slot_q[release_pick] <= SlotRelease;
      end else if (requeue_go && !requeueing && slot_q[requeue_pick] == SlotHeld) begin
        slot_q[requeue_pick] <= SlotRequeue;
      end
      if (deq_rsp_valid) begin
        slot_q[fill_slot] <= SlotHeld;
        slot_req_q[fill_slot] <= '{
            copy: deq_rsp.copy,
            queue: inflight_queue_q[0],
            head_cell: deq_rsp.head_cell,
            num_cells: deq_rsp.frame.num_cells,
            copy_count: deq_rsp.frame.copy_count
        };
      end
    end
  end

  // cell reads of any cell, held until taken
  logic rd_wait_q;
  cell_rd_req_t rd_req_q;

  assign rd_valid = rd_wait_q || rd_go;
  assign rd_req   = rd_wait_q ? rd_req_q : rd_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= 1'b0;
      rd_req_q  <= '0;
    end else begin
      rd_wait_q <= rd_valid && !rd_ready;
      rd_req_q  <= rd_req;
    end
  end

  // one scrub request at a time, held until taken, the next one after its done
  scrub_e scrub_q;
  logic [2:0] scrub_table_q;
  logic [15:0] scrub_index_q;

  assign scrub_req.valid = Scrub && scrub_q == ScrubAsk;
  assign scrub_req.table_sel = {1'b0, scrub_table_q};
  assign scrub_req.index = scrub_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= ScrubIdle;
      scrub_table_q <= '0;
      scrub_index_q <= '0;
    end else begin
      case (scrub_q)
        ScrubIdle: begin
          if (Scrub && scrub_go) begin
            scrub_q <= ScrubAsk;
            scrub_table_q <= scrub_table;
            scrub_index_q <= scrub_index;
          end
        end
        ScrubAsk: begin
          if (scrub_rsp.ready) begin
            scrub_q <= ScrubWait;
          end
        end
        default: begin
          if (scrub_rsp.done) begin
            scrub_q <= ScrubIdle;
          end
        end
      endcase
    end
  end

endmodule
