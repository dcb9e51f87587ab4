module tsn_bufmgr_cells #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NumCellRams = 7
) (
    input  logic                                                clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    // post-reset walk
    input  logic                                                walk,
    input  logic                                                walk_we,
    input  logic                  [ tsn_pkg::CellIdW-1:0]       walk_cell,
    // cell writes
    output logic                                                alloc_valid,
    output logic                  [ tsn_pkg::CellIdW-1:0]       alloc_cell,
    input  logic                                                cell_wr_valid,
    output logic                                                cell_wr_ready,
    input  logic                  [tsn_pkg::CellBits-1:0]       cell_wr_data,
    input  logic                                                cell_wr_link_valid,
    input  logic                  [ tsn_pkg::CellIdW-1:0]       cell_wr_link_prev,
    // cell reads
    input  logic                                                rd_valid,
    output logic                                                rd_ready,
    input  tsn_pkg::cell_rd_req_t                               rd_req,
    output logic                                                rd_rsp_valid,
    output tsn_pkg::cell_rd_rsp_t                               rd_rsp,
    // release requests and the copies they return
    input  logic                                                release_valid,
    output logic                                                release_ready,
    input  tsn_pkg::release_req_t                               release_req,
    output logic                                                done_valid,
    output tsn_pkg::copy_done_t                                 done,
    // cells of dropped frames
    input  logic                                                drop_push_valid,
    output logic                                                drop_push_ready,
    input  logic                  [ tsn_pkg::CellIdW-1:0]       drop_push_cell,
    // scrub of one row: banks, link, release count, free FIFO
    input  logic                  [                  3:0]       scrub_valid,
    output logic                  [                  3:0]       scrub_ready,
    input  logic                  [ tsn_pkg::CellIdW-1:0]       scrub_index,
    output logic                  [                  3:0]       scrub_done,
    output logic                  [                  3:0]       scrub_cancel,
    // counts and RAM errors (banks 0 to 3, link, release count, free FIFO) with their words
    output logic                  [   tsn_pkg::CellIdW:0]       free_cells,
    output logic                  [   tsn_pkg::CellIdW:0]       owned_cells,
    output logic                                                cells_full,
    output logic                  [      NumCellRams-1:0]       err_single,
    output logic                  [      NumCellRams-1:0]       err_double,
    output logic                  [      NumCellRams-1:0][15:0] err_index
);

  import tsn_pkg::*;

  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned AddrW = $clog2(NumCells);
  localparam int unsigned CountW = AddrW + 1;
  localparam int unsigned NumBanks = CellBits / BeatBits;
  localparam int unsigned RamLink = NumBanks;
  localparam int unsigned RamCount = NumBanks + 1;
  localparam int unsigned RamFree = NumBanks + 2;
  localparam int unsigned ScrubBanks = 0;
  localparam int unsigned ScrubLink = 1;
  localparam int unsigned ScrubCount = 2;
  localparam int unsigned ScrubFree = 3;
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

  logic [AddrW-1:0] scrub_row;
  logic [AddrW-1:0] free_err_addr;

  assign scrub_row = scrub_index[AddrW-1:0];

  tsn_bufmgr_pool #(
      .Depth   (NumCells),
      .Prefetch(4)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .avail_valid (pool_valid),
      .avail_id    (pool_cell),
      .take        (wr_fire),
      .walk_we     (walk_we),
      .walk_addr   (walk_addr),
      .push_valid  (push_valid),
      .push_id     (push_cell),
      .free_count  (pool_free),
      .scrub_valid (scrub_valid[ScrubFree]),
      .scrub_ready (scrub_ready[ScrubFree]),
      .scrub_addr  (scrub_row),
      .scrub_done  (scrub_done[ScrubFree]),
      .scrub_cancel(scrub_cancel[ScrubFree]),
      .err_single  (err_single[RamFree]),
      .err_double  (err_double[RamFree]),
      .err_addr    (free_err_addr)
  );

  assign alloc_valid = pool_valid && !walk;
  assign alloc_cell = CellIdW'(pool_cell);
  assign cell_wr_ready = (phase_q == WriteSlot) && alloc_valid;
  assign wr_fire = cell_wr_valid && cell_wr_ready;

  // A read request is copied into one register per bank and one for the link RAM in the cycle
  // before its read slot, and the RAMs take the copies. The scheduler's request register alone
  // would drive the address pins of every macro. A request that first appears in a read slot
  // waits for the next one.
  logic rd_held_q;
  logic [NumBanks-1:0][AddrW-1:0] rd_bank_cell_q;
  logic [NumBanks-1:0] rd_bank_data_q;
  logic [AddrW-1:0] rd_link_cell_q;
  logic rd_data_q;
  logic rd_fire;
  logic rd_slot;

  assign rd_ready = (phase_q == ReadSlot) && !walk && rd_held_q;
  assign rd_fire  = rd_valid && rd_ready;
  assign rd_slot  = rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held_q <= 1'b0;
    end else begin
      rd_held_q <= rd_valid && !rd_fire;
    end
  end

  // keep stops Yosys from merging the copies back into one register
  (* keep *)
  always_ff @(posedge clk) begin
    rd_bank_cell_q <= {NumBanks{rd_req.cell_id[AddrW-1:0]}};
    rd_bank_data_q <= {NumBanks{!rd_req.discard}};
    rd_link_cell_q <= rd_req.cell_id[AddrW-1:0];
    rd_data_q <= !rd_req.discard;
  end

  // data banks, beat k in bank k
  logic [NumBanks-1:0] bank_en;
  logic [NumBanks-1:0][AddrW-1:0] bank_addr;
  logic [NumBanks-1:0] bank_read_slot;
  logic [NumBanks-1:0] bank_rd_valid;
  logic [NumBanks-1:0][BeatBits-1:0] bank_rdata;
  logic [NumBanks-1:0][AddrW-1:0] bank_err_addr;
  logic bank_read;
  logic bank_scrub_re;
  logic [AddrW-1:0] bank_scrub_raddr;
  logic [AddrW-1:0] bank_scrub_row;
  logic bank_scrub_we;
  logic [AddrW-1:0] bank_scrub_waddr;
  logic [CellBits-1:0] bank_scrub_wdata;

  logic [CellBits-1:0] bank_wdata;

  assign bank_read  = rd_slot && rd_data_q;
  assign bank_wdata = walk_we ? '0 : (wr_fire ? cell_wr_data : bank_scrub_wdata);

  always_comb begin
    for (int unsigned k = 0; k < NumBanks; k++) begin
      bank_read_slot[k] = rd_slot && rd_bank_data_q[k];
      bank_en[k] = wr_fire || walk_we || bank_read_slot[k] || bank_scrub_re || bank_scrub_we;
      if (walk_we) begin
        bank_addr[k] = walk_addr;
      end else if (wr_fire) begin
        bank_addr[k] = pool_cell;
      end else if (bank_scrub_we) begin
        bank_addr[k] = bank_scrub_waddr;
      end else if (bank_scrub_re) begin
        bank_addr[k] = bank_scrub_raddr;
      end else begin
        bank_addr[k] = rd_bank_cell_q[k];
      end
    end
  end

  // The banks read in odd and write in even cycles, so a scrubbed row waits one cycle for its
  // write slot.
  tsn_bufmgr_scrub #(
      .AddrW(AddrW),
      .Width(CellBits)
  ) u_bank_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (scrub_valid[ScrubBanks]),
      .req_ready   (scrub_ready[ScrubBanks]),
      .req_addr    (scrub_row),
      .done        (scrub_done[ScrubBanks]),
      .cancel      (scrub_cancel[ScrubBanks]),
      .read_free   (phase_q == ReadSlot && !walk && !bank_read),
      .re          (bank_scrub_re),
      .raddr       (bank_scrub_raddr),
      .rdata       (bank_rdata),
      .rdata_double(|err_double[NumBanks-1:0]),
      .addr        (bank_scrub_row),
      .written     (wr_fire && pool_cell == bank_scrub_row),
      .write_free  (phase_q == WriteSlot && !wr_fire && !walk_we),
      .we          (bank_scrub_we),
      .waddr       (bank_scrub_waddr),
      .wdata       (bank_scrub_wdata)
  );

  for (genvar k = 0; k < NumBanks; k++) begin : g_bank
    tsn_ram_sp #(
        .Depth(NumCells),
        .Width(BeatBits),
        .Ecc  (1'b1)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .en        (bank_en[k]),
        .we        (wr_fire || walk_we || bank_scrub_we),
        .addr      (bank_addr[k]),
        .wdata     (bank_wdata[k*BeatBits+:BeatBits]),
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
  logic link_we;
  logic link_scrub_re;
  logic [AddrW-1:0] link_scrub_raddr;
  logic [AddrW-1:0] link_scrub_row;
  logic link_scrub_we;
  logic [AddrW-1:0] link_scrub_waddr;
  logic [AddrW-1:0] link_scrub_wdata;

  logic [AddrW-1:0] link_waddr;
  logic [AddrW-1:0] link_wdata;
  logic [AddrW-1:0] link_raddr;

  assign link_we = wr_fire && cell_wr_link_valid;
  assign link_waddr = walk_we ? walk_addr : (link_we ? cell_wr_link_prev[AddrW-1:0] :
      link_scrub_waddr);
  assign link_wdata = walk_we ? '0 : (link_we ? pool_cell : link_scrub_wdata);
  assign link_raddr = rd_slot ? rd_link_cell_q : (release_link_re ? release_link_addr :
      link_scrub_raddr);

  // Cell reads can take every read slot and release walks every write slot. A link scrub that
  // has waited 16 cycles holds back the start of the next release walk to get its slot.
  logic [4:0] link_scrub_wait_q;
  logic release_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_scrub_wait_q <= '0;
    end else if (scrub_valid[ScrubLink] && !scrub_ready[ScrubLink]) begin
      if (!release_hold) begin
        link_scrub_wait_q <= link_scrub_wait_q + 1'b1;
      end
    end else begin
      link_scrub_wait_q <= '0;
    end
  end

  assign release_hold = link_scrub_wait_q[4];

  tsn_ram_1r1w #(
      .Depth(NumCells),
      .Width(AddrW),
      .Ecc  (1'b1)
  ) u_link (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (link_we || walk_we || link_scrub_we),
      .waddr     (link_waddr),
      .wdata     (link_wdata),
      .inject    (2'b00),
      .re        (rd_slot || release_link_re || link_scrub_re),
      .raddr     (link_raddr),
      .rd_valid  (link_rd_valid),
      .rdata     (link_next),
      .err_single(link_single),
      .err_double(link_double)
  );

  logic [AddrW-1:0] link_raddr_q;
  logic [AddrW-1:0] link_err_addr;

  always_ff @(posedge clk) begin
    if (rd_slot || release_link_re || link_scrub_re) begin
      link_raddr_q <= link_raddr;
    end
    link_err_addr <= link_raddr_q;
  end

  tsn_bufmgr_scrub #(
      .AddrW(AddrW),
      .Width(AddrW)
  ) u_link_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (scrub_valid[ScrubLink]),
      .req_ready   (scrub_ready[ScrubLink]),
      .req_addr    (scrub_row),
      .done        (scrub_done[ScrubLink]),
      .cancel      (scrub_cancel[ScrubLink]),
      .read_free   (!rd_slot && !release_link_re && !walk),
      .re          (link_scrub_re),
      .raddr       (link_scrub_raddr),
      .rdata       (link_next),
      .rdata_double(link_double),
      .addr        (link_scrub_row),
      .written     (link_we && cell_wr_link_prev[AddrW-1:0] == link_scrub_row),
      .write_free  (!link_we && !walk_we),
      .we          (link_scrub_we),
      .waddr       (link_scrub_waddr),
      .wdata       (link_scrub_wdata)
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
        cell_id: rd_link_cell_q,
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
  logic [AddrW-1:0] count_err_addr;

  tsn_bufmgr_release #(
      .Cfg(Cfg)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_slot (phase_q == WriteSlot),
      .hold         (release_hold),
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
      .scrub_valid  (scrub_valid[ScrubCount]),
      .scrub_ready  (scrub_ready[ScrubCount]),
      .scrub_addr   (scrub_row),
      .scrub_done   (scrub_done[ScrubCount]),
      .scrub_cancel (scrub_cancel[ScrubCount]),
      .err_single   (count_single),
      .err_double   (count_double),
      .err_addr     (count_err_addr)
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

  // Every link read reports its errors, also when the next cell is not used (last cell, scrub).
  // The post-reset walk gave every link word good check bits.
  assign err_single[RamLink] = link_single;
  assign err_double[RamLink] = link_double;
  assign err_single[RamCount] = count_single;
  assign err_double[RamCount] = count_double;

  always_comb begin
    for (int unsigned k = 0; k < NumBanks; k++) begin
      err_index[k] = 16'(bank_err_addr[k]);
    end
    err_index[RamLink]  = 16'(link_err_addr);
    err_index[RamCount] = 16'(count_err_addr);
    err_index[RamFree]  = 16'(free_err_addr);
  end

  // owned cells, and a registered flag for every cell owned
  logic [CountW-1:0] owned_q;
  logic [CountW-1:0] owned_next;
  logic full_q;

  assign owned_next = owned_q + CountW'(wr_fire) - CountW'(push_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      full_q  <= 1'b0;
    end else begin
      owned_q <= owned_next;
      full_q  <= owned_next == CountW'(NumCells);
    end
  end

  assign free_cells  = (CellIdW + 1)'(pool_free);
  assign owned_cells = (CellIdW + 1)'(owned_q);
  assign cells_full  = full_q;

  // checks
  logic unused;
  assign unused = ^{bank_rd_valid, link_rd_valid, cell_wr_link_prev,
                    drop_push_cell, walk_cell, rd_req.copy_count, release_link_check,
                    scrub_index};

  assert property (@(posedge clk) disable iff (!rst_n) walk_we |-> walk && phase_q == WriteSlot);
  assert property (@(posedge clk) disable iff (!rst_n) walk |-> !push_valid && !stage1_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) CountW'(pool_free) + owned_q ==
                   CountW'(NumCells));
  assert property (@(posedge clk) disable iff (!rst_n) cells_full == (pool_free == '0));
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> alloc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> owned_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid_q |-> phase_q == ReadSlot);
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid_q |-> link_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_fire && release_link_re));
  assert property (@(posedge clk) disable iff (!rst_n) bank_scrub_we |-> !wr_fire && !walk_we);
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
  assert property (@(posedge clk) disable iff (!rst_n) rd_slot |-> rd_fire);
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
