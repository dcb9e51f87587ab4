module tsn_bufmgr_cells #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NumCellRams = 7
) (
    input  logic                                          clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                          rst_n,
    // verilator lint_on SYNCASYNCNET
    // post-reset walk
    input  logic                                          walk,
    input  logic                                          walk_we,
    input  logic                  [ tsn_pkg::CellIdW-1:0] walk_cell,
    // cell writes
    output logic                                          alloc_valid,
    output logic                  [ tsn_pkg::CellIdW-1:0] alloc_cell,
    input  logic                                          cell_wr_valid,
    output logic                                          cell_wr_ready,
    input  logic                  [tsn_pkg::CellBits-1:0] cell_wr_data,
    input  logic                                          cell_wr_link_valid,
    input  logic                  [ tsn_pkg::CellIdW-1:0] cell_wr_link_prev,
    // cell reads
    input  logic                                          rd_valid,
    output logic                                          rd_ready,
    input  tsn_pkg::cell_rd_req_t                         rd_req,
    output logic                                          rd_rsp_valid,
    output tsn_pkg::cell_rd_rsp_t                         rd_rsp,
    // release requests and the copies they return
    input  logic                                          release_valid,
    output logic                                          release_ready,
    input  tsn_pkg::release_req_t                         release_req,
    output logic                                          done_valid,
    output tsn_pkg::copy_done_t                           done,
    // cells of dropped frames
    input  logic                                          drop_push_valid,
    output logic                                          drop_push_ready,
    input  logic                  [ tsn_pkg::CellIdW-1:0] drop_push_cell,
    // counts and RAM errors (banks 0 to 3, link, release count, free FIFO)
    output logic                  [   tsn_pkg::CellIdW:0] free_cells,
    output logic                  [   tsn_pkg::CellIdW:0] owned_cells,
    output logic                  [      NumCellRams-1:0] err_single,
    output logic                  [      NumCellRams-1:0] err_double
);

  import tsn_pkg::*;

  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned AddrW = $clog2(NumCells);
  localparam int unsigned CountW = AddrW + 1;
  localparam int unsigned NumBanks = CellBits / BeatBits;
  localparam int unsigned RamLink = NumBanks;
  localparam int unsigned RamCount = NumBanks + 1;
  localparam int unsigned RamFree = NumBanks + 2;
  localparam logic WriteSlot = 1'b0;
  localparam logic ReadSlot = 1'b1;

  typedef struct packed {
    logic [ContextW-1:0] context_id;
    logic [AddrW-1:0] cell_id;
    logic discard;
    logic last;
  } read_stage_t;

  // slot phase
  logic phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= WriteSlot;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  // free cell pool
  logic pool_valid;
  logic [AddrW-1:0] pool_cell;
  logic wr_fire;
  logic push_valid;
  logic [AddrW-1:0] push_cell;
  logic [CountW-1:0] pool_free;
  logic [AddrW-1:0] walk_addr;

  assign walk_addr = walk_cell[AddrW-1:0];

  tsn_bufmgr_pool #(
      .Depth   (NumCells),
      .Prefetch(4)
  ) u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .avail_valid(pool_valid),
      .avail_id   (pool_cell),
      .take       (wr_fire),
      .walk_we    (walk_we),
      .walk_addr  (walk_addr),
      .push_valid (push_valid),
      .push_id    (push_cell),
      .free_count (pool_free),
      .err_single (err_single[RamFree]),
      .err_double (err_double[RamFree])
  );

  assign alloc_valid = pool_valid && !walk;
  assign alloc_cell = CellIdW'(pool_cell);
  assign cell_wr_ready = (phase_q == WriteSlot) && alloc_valid;
  assign wr_fire = cell_wr_valid && cell_wr_ready;
  assign rd_ready = (phase_q == ReadSlot) && !walk;

  logic rd_fire;
  logic [AddrW-1:0] rd_cell;

  assign rd_fire = rd_valid && rd_ready;
  assign rd_cell = rd_req.cell_id[AddrW-1:0];

  // data banks, beat k in bank k
  logic bank_en;
  logic [AddrW-1:0] bank_addr;
  logic [NumBanks-1:0] bank_rd_valid;
  logic [NumBanks-1:0][BeatBits-1:0] bank_rdata;
  logic [NumBanks-1:0][AddrW-1:0] bank_err_addr;

  assign bank_en   = wr_fire || walk_we || (rd_fire && !rd_req.discard);
  assign bank_addr = walk_we ? walk_addr : (wr_fire ? pool_cell : rd_cell);

  for (genvar k = 0; k < NumBanks; k++) begin : g_bank
    tsn_ram_sp #(
        .Depth(NumCells),
        .Width(BeatBits),
        .Ecc  (1'b1)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .en        (bank_en),
        .we        (wr_fire || walk_we),
        .addr      (bank_addr),
        .wdata     (walk_we ? '0 : cell_wr_data[k*BeatBits+:BeatBits]),
        .inject    (2'b00),
        .rd_valid  (bank_rd_valid[k]),
        .rdata     (bank_rdata[k]),
        .err_single(err_single[k]),
        .err_double(err_double[k]),
        .err_addr  (bank_err_addr[k])
    );
  end

  // link RAM, written as cells are written, read by cell reads in the read slots and by the
  // release walk in the write slots
  logic link_rd_valid;
  logic [AddrW-1:0] link_next;
  logic link_single;
  logic link_double;
  logic release_link_re;
  logic [AddrW-1:0] release_link_addr;
  logic release_link_check;

  tsn_ram_1r1w #(
      .Depth(NumCells),
      .Width(AddrW),
      .Ecc  (1'b1)
  ) u_link (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        ((wr_fire && cell_wr_link_valid) || walk_we),
      .waddr     (walk_we ? walk_addr : cell_wr_link_prev[AddrW-1:0]),
      .wdata     (walk_we ? '0 : pool_cell),
      .inject    (2'b00),
      .re        (rd_fire || release_link_re),
      .raddr     (rd_fire ? rd_cell : release_link_addr),
      .rd_valid  (link_rd_valid),
      .rdata     (link_next),
      .err_single(link_single),
      .err_double(link_double)
  );

  // read pipeline: issue, RAM, response
  read_stage_t stage1_q;
  read_stage_t stage2_q;
  logic stage1_valid_q;
  logic stage2_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= rd_fire;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    stage1_q <= '{
        context_id: rd_req.context_id,
        cell_id: rd_cell,
        discard: rd_req.discard,
        last: rd_req.last
    };
    stage2_q <= stage1_q;
  end

  // release walk
  logic release_free_valid;
  logic [AddrW-1:0] release_free_cell;
  logic count_single;
  logic count_double;

  tsn_bufmgr_release #(
      .Cfg(Cfg)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_slot (phase_q == WriteSlot),
      .walk         (walk),
      .walk_we      (walk_we),
      .walk_addr    (walk_addr),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_req  (release_req),
      .link_re      (release_link_re),
      .link_raddr   (release_link_addr),
      .link_rdata   (link_next),
      .link_check   (release_link_check),
      .free_valid   (release_free_valid),
      .free_cell    (release_free_cell),
      .done_valid   (done_valid),
      .done         (done),
      .err_single   (count_single),
      .err_double   (count_double)
  );

  // free FIFO push: a freed cell has the port, dropped cells take the rest
  assign drop_push_ready = !release_free_valid;
  assign push_valid = release_free_valid || drop_push_valid;
  assign push_cell = release_free_valid ? release_free_cell : drop_push_cell[AddrW-1:0];

  // read response, fixed latency of two cycles
  logic [NumBanks-1:0] bank_double;

  assign bank_double = err_double[NumBanks-1:0];
  assign rd_rsp_valid = stage2_valid_q;
  assign rd_rsp = '{
          context_id: stage2_q.context_id,
          data: bank_rdata,
          next_cell: CellIdW'(link_next),
          uncorrectable: (!stage2_q.discard && (|bank_double)) || (!stage2_q.last && link_double),
          discard: stage2_q.discard,
          last: stage2_q.last
      };

  // the link of a last cell is never written, so its errors are not reported
  logic link_checked;

  assign link_checked = (stage2_valid_q && !stage2_q.last) || release_link_check;
  assign err_single[RamLink] = link_single && link_checked;
  assign err_double[RamLink] = link_double && link_checked;
  assign err_single[RamCount] = count_single;
  assign err_double[RamCount] = count_double;

  // owned cells
  logic [CountW-1:0] owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_q + CountW'(wr_fire) - CountW'(push_valid);
    end
  end

  assign free_cells  = (CellIdW + 1)'(pool_free);
  assign owned_cells = (CellIdW + 1)'(owned_q);

  // checks
  logic unused;
  assign unused = ^{bank_rd_valid, link_rd_valid, bank_err_addr, cell_wr_link_prev,
                    drop_push_cell, walk_cell, rd_req.copy_count};

  assert property (@(posedge clk) disable iff (!rst_n) walk_we |-> walk && phase_q == WriteSlot);
  assert property (@(posedge clk) disable iff (!rst_n) walk |-> !push_valid && !stage1_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) CountW'(pool_free) + owned_q ==
                   CountW'(NumCells));
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> alloc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> owned_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid_q |-> phase_q == ReadSlot);
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid_q |-> link_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_fire && release_link_re));
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage2_valid_q && !stage2_q.discard |-> &bank_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid && !cell_wr_ready |=> alloc_valid && $stable(
      alloc_cell
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   cell_wr_valid && !cell_wr_ready |=> cell_wr_valid);

`ifndef SYNTHESIS
  // free map for simulation: no double free, no allocation of an owned cell
  logic shadow_free_q[NumCells];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumCells; i++) begin
        shadow_free_q[i] <= 1'b1;
      end
    end else begin
      if (wr_fire) begin
        shadow_free_q[pool_cell] <= 1'b0;
      end
      if (push_valid) begin
        shadow_free_q[push_cell] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> shadow_free_q[pool_cell]);
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !shadow_free_q[push_cell]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage2_valid_q |-> !shadow_free_q[stage2_q.cell_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_link_re |-> !shadow_free_q[release_link_addr]);
`endif

endmodule
