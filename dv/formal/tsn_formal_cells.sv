// The cell block of the buffer manager with admission and the queues replaced by frame slots. A
// frame is written cell by cell and then either dropped, when its cells go back through the drop
// port, or given one to four copies, which are released in any order and interleaved with the
// copies of other frames. The post-reset walk is the one of tsn_bufmgr, cut to the cell RAMs.
module tsn_formal_cells #(
    parameter int unsigned MaxCells = tsn_pkg::MaxFrameCells,
    parameter int unsigned Frames = 3,
    parameter bit Scrub = 1'b0,
    parameter logic [11:0] Prove = '1,
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NumCells = Cfg.num_cells,
    localparam int unsigned CellW = $clog2(NumCells),
    localparam int unsigned WalkW = $clog2(2 * NumCells),
    localparam int unsigned FrameW = $clog2(Frames)
) (
    input logic clk,
    input logic rst_n,

    input logic              wr_go,
    input logic              end_go,
    input logic              end_drop,
    input logic [       1:0] end_copies,
    input logic              release_go,
    input logic [FrameW-1:0] release_pick,
    input logic              scrub_go,
    input logic [       1:0] scrub_table,
    input logic [ CellW-1:0] scrub_row
);

  import tsn_pkg::*;

  typedef struct packed {
    logic [3:0] num_cells;
    logic [MaxFrameCells-1:0][CellW-1:0] cells;
    logic [3:0] copies;
    logic [3:0] left;
  } frame_t;

`ifdef FORMAL
  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  tsn_formal_assume u_reset (
      .en(1'b1),
      .ok(rst_n == !init_q)
  );
`endif

  // post-reset walk, two cycles a cell
  logic walk_q;
  logic [WalkW-1:0] walk_index_q;
  logic walk_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b1;
      walk_index_q <= '0;
    end else if (walk_q) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (walk_index_q == WalkW'(2 * NumCells - 1)) begin
        walk_q <= 1'b0;
      end
    end
  end

  assign walk_we = walk_q && !walk_index_q[0];

  // cell block
  logic [CellIdW-1:0] alloc_cell;
  logic cell_wr_valid;
  logic cell_wr_ready;
  logic release_valid;
  logic release_ready;
  release_req_t release_req;
  logic drop_push_valid;
  logic drop_push_ready;
  logic [CellIdW-1:0] drop_push_cell;
  logic [3:0] scrub_valid;
  logic [3:0] scrub_ready;
  logic [3:0] scrub_done;
  logic [CellIdW:0] free_cells;

  // outputs that no property reads
  // verilator lint_off UNUSEDSIGNAL
  logic rd_ready;
  logic rd_rsp_valid;
  cell_rd_rsp_t rd_rsp;
  logic done_valid;
  copy_done_t done;
  logic [3:0] scrub_cancel;
  logic [CellIdW:0] owned_cells;
  logic cells_full;
  logic [6:0] err_single;
  logic [6:0] err_double;
  logic [6:0][15:0] err_index;
  logic alloc_valid;
  // verilator lint_on UNUSEDSIGNAL

  logic [1:0] scrub_q;
  logic [1:0] scrub_table_q;
  logic [CellW-1:0] scrub_row_q;
  logic wr_wait_q;
  logic [3:0] wr_count_q;
  logic [MaxFrameCells-1:0][CellW-1:0] wr_cells_q;
  logic [CellW-1:0] wr_last_q;

  tsn_bufmgr_cells #(
      .Cfg(Cfg)
  ) u_cells (
      .clk               (clk),
      .rst_n             (rst_n),
      .walk              (walk_q),
      .walk_we           (walk_we),
      .walk_cell         (CellIdW'(walk_index_q >> 1)),
      .alloc_valid       (alloc_valid),
      .alloc_cell        (alloc_cell),
      .cell_wr_valid     (cell_wr_valid),
      .cell_wr_ready     (cell_wr_ready),
      .cell_wr_data      ('0),
      .cell_wr_link_valid(wr_count_q != '0),
      .cell_wr_link_prev (CellIdW'(wr_last_q)),
      .rd_valid          (1'b0),
      .rd_ready          (rd_ready),
      .rd_req            ('0),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp            (rd_rsp),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req),
      .done_valid        (done_valid),
      .done              (done),
      .drop_push_valid   (drop_push_valid),
      .drop_push_ready   (drop_push_ready),
      .drop_push_cell    (drop_push_cell),
      .scrub_valid       (scrub_valid),
      .scrub_ready       (scrub_ready),
      .scrub_index       (CellIdW'(scrub_row_q)),
      .scrub_done        (scrub_done),
      .scrub_cancel      (scrub_cancel),
      .free_cells        (free_cells),
      .owned_cells       (owned_cells),
      .cells_full        (cells_full),
      .err_single        (err_single),
      .err_double        (err_double),
      .err_index         (err_index)
  );

  // cell writer
  logic wr_fire;
  logic ending;
  logic [FrameW-1:0] free_slot;
  logic slot_open;
  logic drop_busy;

  assign cell_wr_valid = wr_wait_q || (wr_go && 32'(wr_count_q) < MaxCells);
  assign wr_fire = cell_wr_valid && cell_wr_ready;
  assign ending = end_go && !cell_wr_valid && wr_count_q != '0 &&
      (end_drop ? !drop_busy : slot_open);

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

  // dropped frame, one cell a cycle toward the free FIFO
  frame_t drop_q;
  logic [3:0] drop_index_q;

  assign drop_busy = drop_q.num_cells != '0;
  assign drop_push_valid = drop_busy;
  assign drop_push_cell = CellIdW'(drop_q.cells[drop_index_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
      drop_index_q <= '0;
    end else if (ending && end_drop) begin
      drop_q <= '{num_cells: wr_count_q, cells: wr_cells_q, copies: '0, left: '0};
      drop_index_q <= '0;
    end else if (drop_push_valid && drop_push_ready) begin
      if (drop_index_q + 4'd1 == drop_q.num_cells) begin
        drop_q.num_cells <= '0;
      end
      drop_index_q <= drop_index_q + 4'd1;
    end
  end

  // frames with copies, each copy taken once and released
  frame_t [Frames-1:0] frame_q;
  logic rel_valid_q;
  release_req_t rel_req_q;
  logic take;
  frame_t picked;

  always_comb begin
    free_slot = '0;
    slot_open = 1'b0;
    for (int f = Frames - 1; f >= 0; f--) begin
      if (frame_q[f].left == '0) begin
        free_slot = FrameW'(f);
        slot_open = 1'b1;
      end
    end
  end

  assign picked = frame_q[release_pick];
  assign take = release_go && !rel_valid_q && 32'(release_pick) < Frames && picked.left != '0;
  assign release_valid = rel_valid_q;
  assign release_req = rel_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
      rel_valid_q <= 1'b0;
      rel_req_q <= '0;
    end else begin
      if (release_valid && release_ready) begin
        rel_valid_q <= 1'b0;
      end
      if (take) begin
        rel_valid_q <= 1'b1;
        rel_req_q <= '{
            copy: '0,
            queue: '0,
            head_cell: CellIdW'(picked.cells[0]),
            num_cells: picked.num_cells,
            copy_count: picked.copies
        };
        frame_q[release_pick].left <= picked.left - 4'd1;
      end
      if (ending && !end_drop) begin
        frame_q[free_slot] <= '{
            num_cells: wr_count_q,
            cells: wr_cells_q,
            copies: 4'(end_copies) + 4'd1,
            left: 4'(end_copies) + 4'd1
        };
      end
    end
  end

  // one scrub request at a time on the link, count or free FIFO RAM
  always_comb begin
    scrub_valid = '0;
    scrub_valid[scrub_table_q] = Scrub && scrub_q == 2'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= '0;
      scrub_table_q <= '0;
      scrub_row_q <= '0;
    end else begin
      case (scrub_q)
        2'd0: begin
          if (Scrub && scrub_go && scrub_table != 2'd0) begin
            scrub_q <= 2'd1;
            scrub_table_q <= scrub_table;
            scrub_row_q <= scrub_row;
          end
        end
        2'd1: begin
          if (scrub_ready[scrub_table_q]) begin
            scrub_q <= 2'd2;
          end
        end
        default: begin
          if (scrub_done[scrub_table_q]) begin
            scrub_q <= 2'd0;
          end
        end
      endcase
    end
  end

  // the frame events as the checker sees them at the buffer manager
  frame_desc_t end_desc;
  deq_rsp_t taken;

  always_comb begin
    end_desc = '0;
    end_desc.num_cells = wr_count_q;
    end_desc.cells[0] = CellIdW'(wr_cells_q[0]);
    end_desc.admit_mask = MaxPorts'((1 << (int'(end_copies) + 1)) - 1);

    taken = '0;
    taken.head_cell = CellIdW'(picked.cells[0]);
    taken.frame.num_cells = picked.num_cells;
    taken.frame.copy_count = picked.copies;
  end

  tsn_formal_bufmgr_check #(
      .Cfg  (Cfg),
      .Prove(Prove)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .ecc_error    (1'b0),
      .wr_fire      (wr_fire),
      .wr_cell      (alloc_cell),
      .wr_link_valid(wr_count_q != '0),
      .wr_link_prev (CellIdW'(wr_last_q)),
      .adm_drop     (ending && end_drop),
      .adm_drop_desc(end_desc),
      .enq_fire     (ending && !end_drop),
      .enq_desc     (end_desc),
      .deq_rsp_valid(take),
      .deq_rsp      (taken),
      .release_fire (release_valid && release_ready),
      .release_req  (release_req),
      .requeue_fire (1'b0),
      .requeue_req  ('0),
      .step         (u_cells.u_release.execute),
      .step_cell    (u_cells.u_release.step2_q.cell_id),
      .step_count   (u_cells.u_release.count_base),
      .step_frees   (u_cells.u_release.frees),
      .push_valid   (u_cells.push_valid),
      .push_cell    (u_cells.push_cell),
      .free_cells   (free_cells),
      .returns_idle (!drop_busy && !rel_valid_q && release_ready && !u_cells.u_release.busy_q)
  );

endmodule
