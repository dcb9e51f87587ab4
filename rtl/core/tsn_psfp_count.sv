module tsn_psfp_count #(
    parameter  int unsigned Filters  = 256,
    localparam int unsigned FilterW  = $clog2(Filters),
    localparam int unsigned Counters = 6,
    localparam int unsigned CountW   = 32
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic       walk,
    input logic [9:0] walk_index,

    input logic                inc_valid,
    input logic [ FilterW-1:0] inc_filter,
    input logic [Counters-1:0] inc_mask,

    input  logic                            tbl_valid,
    input  logic                            tbl_clear,
    input  logic [ FilterW-1:0]             tbl_index,
    output logic                            tbl_done,
    output logic                            tbl_error,
    output logic [Counters-1:0][CountW-1:0] tbl_rdata,

    input  logic               scrub_valid,
    output logic               scrub_ready,
    input  logic [FilterW-1:0] scrub_filter,
    output logic               scrub_done,

    output tsn_pkg::fault_t fault
);

  import tsn_pkg::FaultCorrected;
  import tsn_pkg::FaultUncorrectable;
  import tsn_pkg::UnitPsfp;

  typedef logic [Counters-1:0][CountW-1:0] counts_t;

  typedef struct packed {
    logic valid;
    logic scrub;
    logic table_op;
    logic clear;
    logic [FilterW-1:0] filter;
    logic [Counters-1:0] mask;
  } op_t;

  typedef struct packed {
    logic valid;
    logic [FilterW-1:0] filter;
    counts_t counts;
  } wb_t;

  // issue, frames first
  logic table_issue;
  logic table_sent_q;
  op_t  op0;
  op_t  op1;
  op_t  op2;

  assign table_issue = tbl_valid && !table_sent_q && !inc_valid && !walk;

  // a scrub adds nothing and writes back what it read, in a slot left by frames and tables
  assign scrub_ready = !inc_valid && !walk && !table_issue;

  always_comb begin
    op0 = '0;
    if (inc_valid) begin
      op0.valid  = 1'b1;
      op0.filter = inc_filter;
      op0.mask   = inc_mask;
    end else if (table_issue) begin
      op0.valid = 1'b1;
      op0.table_op = 1'b1;
      op0.clear = tbl_clear;
      op0.filter = tbl_index;
    end else if (scrub_valid && scrub_ready) begin
      op0.valid  = 1'b1;
      op0.scrub  = 1'b1;
      op0.filter = scrub_filter;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1 <= '0;
      op2 <= '0;
    end else begin
      op1 <= op0;
      op2 <= op1;
    end
  end

  // counter RAM
  wb_t wb_q;
  wb_t hist1_q;
  wb_t hist2_q;
  logic rd_valid;
  counts_t rdata;
  logic single;
  logic double;

  tsn_ram_1r1w #(
      .Depth(Filters),
      .Width(Counters * CountW),
      .Ecc  (1'b1)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        ((walk && 32'(walk_index) < Filters) || (!walk && wb_q.valid)),
      .waddr     (walk ? walk_index[FilterW-1:0] : wb_q.filter),
      .wdata     (walk ? '0 : wb_q.counts),
      .inject    (2'b00),
      .re        (op0.valid),
      .raddr     (op0.filter),
      .rd_valid  (rd_valid),
      .rdata     (rdata),
      .err_single(single),
      .err_double(double)
  );

  // newest write backs replace the RAM word, as in the meters
  counts_t current;
  logic forwarded;

  always_comb begin
    current   = rdata;
    forwarded = 1'b1;
    if (wb_q.valid && wb_q.filter == op2.filter) begin
      current = wb_q.counts;
    end else if (hist1_q.valid && hist1_q.filter == op2.filter) begin
      current = hist1_q.counts;
    end else if (hist2_q.valid && hist2_q.filter == op2.filter) begin
      current = hist2_q.counts;
    end else begin
      forwarded = 1'b0;
    end
  end

  // count, a word that cannot be read restarts from zero
  counts_t next_counts;
  logic bad;

  always_comb begin
    bad = double && !forwarded;
    next_counts = bad ? '0 : current;
    for (int c = 0; c < Counters; c++) begin
      if (op2.mask[c]) begin
        next_counts[c] = next_counts[c] + 1'b1;
      end
    end
    if (op2.clear) begin
      next_counts = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_q <= '0;
      hist1_q <= '0;
      hist2_q <= '0;
      table_sent_q <= 1'b0;
      scrub_done <= 1'b0;
      tbl_done <= 1'b0;
      tbl_error <= 1'b0;
      tbl_rdata <= '0;
      fault <= '0;
    end else begin
      wb_q.valid <= op2.valid;
      wb_q.filter <= op2.filter;
      wb_q.counts <= next_counts;
      hist1_q <= wb_q;
      hist2_q <= hist1_q;

      if (!tbl_valid) begin
        table_sent_q <= 1'b0;
      end else if (table_issue) begin
        table_sent_q <= 1'b1;
      end
      scrub_done <= op2.valid && op2.scrub;
      tbl_done   <= op2.valid && op2.table_op;
      tbl_error  <= op2.valid && op2.table_op && bad;
      if (op2.valid && op2.table_op) begin
        tbl_rdata <= bad ? '0 : current;
      end

      fault <= '0;
      fault.unit <= UnitPsfp;
      if (op2.valid && !forwarded && (single || double)) begin
        fault.valid <= 1'b1;
        fault.fault_class <= double ? FaultUncorrectable : FaultCorrected;
        fault.index <= {4'h2, 4'h0, 8'(op2.filter)};
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) op0.valid |-> ##2 rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) inc_valid |-> !walk);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_done |-> !table_issue);

endmodule
