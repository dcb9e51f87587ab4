module tsn_bufmgr_drop #(
    parameter tsn_pkg::cfg_t Cfg   = tsn_pkg::CfgDefault,
    parameter int unsigned   Depth = 4
) (
    input  logic                                                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    // frames dropped at admission
    input  logic                                                    adm_valid,
    output logic                                                    adm_ready,
    input  logic [                       3:0]                       adm_num_cells,
    input  logic [tsn_pkg::MaxFrameCells-1:0][tsn_pkg::CellIdW-1:0] adm_cells,
    // frames with every copy removed before enqueue
    input  logic                                                    enq_valid,
    output logic                                                    enq_ready,
    input  logic [                       3:0]                       enq_num_cells,
    input  logic [tsn_pkg::MaxFrameCells-1:0][tsn_pkg::CellIdW-1:0] enq_cells,
    // one cell per cycle toward the free FIFO
    output logic                                                    push_valid,
    input  logic                                                    push_ready,
    output logic [      tsn_pkg::CellIdW-1:0]                       push_cell,
    output logic                                                    empty
);

  import tsn_pkg::*;

  localparam int unsigned PtrW = $clog2(Depth);

  typedef struct packed {
    logic [3:0] num_cells;
    logic [MaxFrameCells-1:0][CellIdW-1:0] cells;
  } drop_entry_t;

  drop_entry_t [Depth-1:0] entry_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] count_q;
  logic [3:0] walk_q;

  logic full;
  logic write;
  logic pop;
  drop_entry_t head;

  // The enqueue stage has priority. A frame cut at its first cell has no cell to return.
  assign full = count_q == (PtrW + 1)'(Depth);
  assign enq_ready = !full;
  assign adm_ready = !full && !enq_valid;
  assign write = (enq_valid && enq_ready) || (adm_valid && adm_ready && adm_num_cells != '0);

  always_ff @(posedge clk) begin
    if (write) begin
      entry_q[wr_ptr_q] <= enq_valid ?
      '{num_cells: enq_num_cells, cells: enq_cells}
      :
      '{num_cells: adm_num_cells, cells: adm_cells};
    end
  end

  // walker
  assign head = entry_q[rd_ptr_q];
  assign push_valid = count_q != '0;
  assign push_cell = head.cells[walk_q];
  assign pop = push_valid && push_ready && (walk_q + 4'd1 == head.num_cells);
  assign empty = count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      walk_q   <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        walk_q   <= '0;
      end else if (push_valid && push_ready) begin
        walk_q <= walk_q + 4'd1;
      end
      count_q <= count_q + (PtrW + 1)'(write) - (PtrW + 1)'(pop);
    end
  end

  // checks
  initial begin
    assert ((1 << PtrW) == Depth);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   adm_valid && adm_ready |-> adm_num_cells <= 4'(MaxFrameCells));
  assert property (@(posedge clk) disable iff (!rst_n)
                   enq_valid && enq_ready |-> enq_num_cells != '0 &&
                   enq_num_cells <= 4'(MaxFrameCells));
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> walk_q < head.num_cells);

  logic unused;
  assign unused = ^Cfg;

endmodule
