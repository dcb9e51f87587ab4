// Cell conservation of the buffer manager, kept from the frames and copies seen at its ports and
// from the steps of its release walk. A frame is named by a tag that it keeps while it owns a cell,
// and not by its head cell, because the last copy frees the head cell first and the next frame can
// take it while the walk goes on along the rest of the frame.
module tsn_formal_bufmgr_check #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    // properties a proof asserts, in the order of the list below
    parameter logic [11:0] Prove = '1,
    localparam int unsigned NumCells = Cfg.num_cells,
    localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg),
    localparam int unsigned CellW = $clog2(NumCells),
    localparam int unsigned CountW = CellW + 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ecc_error,
    // cell writes
    input logic                                         wr_fire,
    input logic                  [tsn_pkg::CellIdW-1:0] wr_cell,
    input logic                                         wr_link_valid,
    input logic                  [tsn_pkg::CellIdW-1:0] wr_link_prev,
    // frames dropped by admission and frames enqueued
    input logic                                         adm_drop,
    input tsn_pkg::frame_desc_t                         adm_drop_desc,
    input logic                                         enq_fire,
    input tsn_pkg::frame_desc_t                         enq_desc,
    // copies
    input logic                                         deq_rsp_valid,
    input tsn_pkg::deq_rsp_t                            deq_rsp,
    input logic                                         release_fire,
    input tsn_pkg::release_req_t                        release_req,
    input logic                                         requeue_fire,
    input tsn_pkg::release_req_t                        requeue_req,
    // release steps, the free FIFO and the paths that return cells
    input logic                                         step,
    input logic                  [           CellW-1:0] step_cell,
    input logic                  [                 3:0] step_count,
    input logic                                         step_frees,
    input logic                                         push_valid,
    input logic                  [           CellW-1:0] push_cell,
    input logic                  [  tsn_pkg::CellIdW:0] free_cells,
    input logic                                         returns_idle
);

  // shadow of every cell
  logic [NumCells-1:0] owned_q;
  logic [NumCells-1:0][CellW-1:0] tag_q;
  logic [NumCells-1:0][3:0] steps_q;

  // shadow of every frame, by tag
  logic [NumCells-1:0][CountW-1:0] tag_cells_q;
  logic [NumCells-1:0] live_q;
  logic [NumCells-1:0][3:0] queued_q;
  logic [NumCells-1:0][3:0] held_q;
  logic [NumCells-1:0][3:0] copies_q;
  logic [NumCells-1:0][3:0] released_q;
  logic [NumCells-1:0][3:0] frame_cells_q;

  // An uncorrectable RAM error may lose cells by design, so the checks stop until the next reset.
  logic broken_q;
  logic broken;

  assign broken = broken_q || ecc_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broken_q <= 1'b0;
    end else if (ecc_error) begin
      broken_q <= 1'b1;
    end
  end

  // cells and tags of the events
  logic [CellW-1:0] wr_id;
  logic [CellW-1:0] new_tag;
  logic [CellW-1:0] wr_tag;
  logic adm_drop_cells;
  logic [CellW-1:0] adm_drop_tag;
  logic enq_cells;
  logic [CellW-1:0] enq_tag;
  logic [3:0] enq_copies;
  logic [CellW-1:0] deq_head;
  logic [CellW-1:0] deq_tag;
  logic [CellW-1:0] release_head;
  logic [CellW-1:0] release_tag;
  logic [CellW-1:0] requeue_head;
  logic [CellW-1:0] requeue_tag;
  logic [CellW-1:0] step_tag;
  logic [CellW-1:0] push_tag;
  logic [3:0] push_steps;

  assign wr_id = wr_cell[CellW-1:0];
  assign wr_tag = wr_link_valid ? tag_q[wr_link_prev[CellW-1:0]] : new_tag;
  assign adm_drop_cells = adm_drop && adm_drop_desc.num_cells != '0;
  assign adm_drop_tag = tag_q[adm_drop_desc.cells[0][CellW-1:0]];
  assign enq_cells = enq_fire && enq_desc.num_cells != '0;
  assign enq_tag = tag_q[enq_desc.cells[0][CellW-1:0]];
  assign deq_head = deq_rsp.head_cell[CellW-1:0];
  assign deq_tag = tag_q[deq_head];
  assign release_head = release_req.head_cell[CellW-1:0];
  assign release_tag = tag_q[release_head];
  assign requeue_head = requeue_req.head_cell[CellW-1:0];
  assign requeue_tag = tag_q[requeue_head];
  assign step_tag = tag_q[step_cell];
  assign push_tag = tag_q[push_cell];
  assign push_steps = steps_q[push_cell] + 4'(step && step_cell == push_cell);

  always_comb begin
    new_tag = '0;
    for (int t = NumCells - 1; t >= 0; t--) begin
      if (tag_cells_q[t] == '0) begin
        new_tag = CellW'(t);
      end
    end

    enq_copies = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      enq_copies += 4'(enq_desc.admit_mask[p]);
    end
  end

  // owned cells, and owned cells that no frame or copy holds
  logic [NumCells-1:0] referenced;
  logic [CountW-1:0] owned_count;
  logic stray;

  always_comb begin
    for (int unsigned t = 0; t < NumCells; t++) begin
      referenced[t] = live_q[t] || queued_q[t] != '0 || held_q[t] != '0;
    end

    owned_count = '0;
    stray = 1'b0;
    for (int unsigned c = 0; c < NumCells; c++) begin
      owned_count += CountW'(owned_q[c]);
      if (owned_q[c] && !referenced[tag_q[c]]) begin
        stray = 1'b1;
      end
    end
  end

  // cell shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      tag_q   <= '0;
      steps_q <= '0;
    end else begin
      if (step) begin
        steps_q[step_cell] <= steps_q[step_cell] + 4'd1;
      end
      if (push_valid) begin
        owned_q[push_cell] <= 1'b0;
      end
      if (wr_fire) begin
        owned_q[wr_id] <= 1'b1;
        tag_q[wr_id]   <= wr_tag;
        steps_q[wr_id] <= '0;
      end
    end
  end

  // frame shadow
  logic [NumCells-1:0] deq_hit;
  logic [NumCells-1:0] release_hit;
  logic [NumCells-1:0] requeue_hit;

  always_comb begin
    for (int unsigned t = 0; t < NumCells; t++) begin
      deq_hit[t] = deq_rsp_valid && deq_tag == CellW'(t);
      release_hit[t] = release_fire && release_tag == CellW'(t);
      requeue_hit[t] = requeue_fire && requeue_tag == CellW'(t);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_cells_q <= '0;
      live_q <= '0;
      queued_q <= '0;
      held_q <= '0;
      copies_q <= '0;
      released_q <= '0;
      frame_cells_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumCells; t++) begin
        tag_cells_q[t] <= tag_cells_q[t] + CountW'(wr_fire && wr_tag == CellW'(t)) -
            CountW'(push_valid && push_tag == CellW'(t));
        held_q[t] <= held_q[t] + 4'(deq_hit[t]) - 4'(release_hit[t]) - 4'(requeue_hit[t]);
        queued_q[t] <= queued_q[t] - 4'(deq_hit[t]) + 4'(requeue_hit[t]);
        released_q[t] <= released_q[t] + 4'(release_hit[t]);

        if (wr_fire && !wr_link_valid && new_tag == CellW'(t)) begin
          live_q[t] <= 1'b1;
          queued_q[t] <= '0;
          held_q[t] <= '0;
          copies_q[t] <= '0;
          released_q[t] <= '0;
          frame_cells_q[t] <= '0;
        end
        if (adm_drop_cells && adm_drop_tag == CellW'(t)) begin
          live_q[t] <= 1'b0;
        end
        if (enq_cells && enq_tag == CellW'(t)) begin
          live_q[t] <= 1'b0;
          queued_q[t] <= enq_copies;
          copies_q[t] <= enq_copies;
          frame_cells_q[t] <= enq_desc.num_cells;
        end
      end
    end
  end

  // properties
  logic alloc_free;
  logic push_owned;
  logic push_unheld;
  logic push_walked;
  logic step_owned;
  logic step_count_ok;
  logic step_frees_ok;
  logic deq_queued;
  logic release_held;
  logic requeue_held;
  logic total;
  logic settled;

  assign alloc_free = !wr_fire || !owned_q[wr_id];
  assign push_owned = !push_valid || owned_q[push_cell];
  assign push_unheld = !push_valid || !referenced[push_tag];
  assign push_walked = !push_valid || push_steps == copies_q[push_tag];
  assign step_owned = !step || (owned_q[step_cell] && released_q[step_tag] > steps_q[step_cell]);
  assign step_count_ok = !step || step_count == steps_q[step_cell];
  assign step_frees_ok = !step || step_frees == (steps_q[step_cell] + 4'd1 == copies_q[step_tag]);
  assign deq_queued = !deq_rsp_valid || (owned_q[deq_head] && queued_q[deq_tag] != '0 &&
      deq_rsp.frame.num_cells == frame_cells_q[deq_tag] &&
      deq_rsp.frame.copy_count == copies_q[deq_tag]);
  assign release_held = !release_fire || (owned_q[release_head] && held_q[release_tag] != '0);
  assign requeue_held = !requeue_fire || (owned_q[requeue_head] && held_q[requeue_tag] != '0);
  assign total = free_cells + (tsn_pkg::CellIdW + 1)'(owned_count) ==
      (tsn_pkg::CellIdW + 1)'(NumCells);
  assign settled = !returns_idle || !stray;

`ifdef FORMAL
  logic check;

  assign check = rst_n && !broken;

  tsn_formal_assert u_alloc_free (
      .en(check && Prove[0]),
      .ok(alloc_free)
  );
  tsn_formal_assert u_push_owned (
      .en(check && Prove[1]),
      .ok(push_owned)
  );
  tsn_formal_assert u_push_unheld (
      .en(check && Prove[2]),
      .ok(push_unheld)
  );
  tsn_formal_assert u_push_walked (
      .en(check && Prove[3]),
      .ok(push_walked)
  );
  tsn_formal_assert u_step_owned (
      .en(check && Prove[4]),
      .ok(step_owned)
  );
  tsn_formal_assert u_step_count (
      .en(check && Prove[5]),
      .ok(step_count_ok)
  );
  tsn_formal_assert u_step_frees (
      .en(check && Prove[6]),
      .ok(step_frees_ok)
  );
  tsn_formal_assert u_deq_queued (
      .en(check && Prove[7]),
      .ok(deq_queued)
  );
  tsn_formal_assert u_release_held (
      .en(check && Prove[8]),
      .ok(release_held)
  );
  tsn_formal_assert u_requeue_held (
      .en(check && Prove[9]),
      .ok(requeue_held)
  );
  tsn_formal_assert u_total (
      .en(check && Prove[10]),
      .ok(total)
  );
  tsn_formal_assert u_settled (
      .en(check && Prove[11]),
      .ok(settled)
  );
`else
  int unsigned checked_steps;
  int unsigned checked_pushes;
  int unsigned checked_copies;

  initial begin
    checked_steps  = 0;
    checked_pushes = 0;
    checked_copies = 0;
  end

  always @(posedge clk) begin
    if (rst_n && !broken) begin
      checked_steps  <= checked_steps + 32'(step);
      checked_pushes <= checked_pushes + 32'(push_valid);
      checked_copies <= checked_copies + 32'(deq_rsp_valid);
    end
  end

  final begin
    $display("%m: %0d release steps, %0d returned cells and %0d dequeued copies checked",
             checked_steps, checked_pushes, checked_copies);
  end

  alloc_free_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) alloc_free);
  push_owned_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) push_owned);
  push_unheld_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) push_unheld);
  push_walked_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) push_walked);
  step_owned_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) step_owned);
  step_count_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) step_count_ok);
  step_frees_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) step_frees_ok);
  deq_queued_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) deq_queued);
  release_held_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) release_held);
  requeue_held_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) requeue_held);
  total_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) total);
  settled_check :
  assert property (@(posedge clk) disable iff (!rst_n || broken) settled);
`endif

endmodule
