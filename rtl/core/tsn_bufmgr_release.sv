module tsn_bufmgr_release #(
    parameter  tsn_pkg::cfg_t Cfg   = tsn_pkg::CfgDefault,
    localparam int unsigned   AddrW = $clog2(Cfg.num_cells)
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                              release_slot,
    input  logic                              hold,
    // post-reset walk
    input  logic                              walk,
    input  logic                              walk_we,
    input  logic                  [AddrW-1:0] walk_addr,
    // requests from the scheduler
    input  logic                              release_valid,
    output logic                              release_ready,
    input  tsn_pkg::release_req_t             release_req,
    // link RAM read port in the release slots
    output logic                              link_re,
    output logic                  [AddrW-1:0] link_raddr,
    input  logic                  [AddrW-1:0] link_rdata,
    output logic                              link_check,
    // freed cells, which have the free FIFO write port
    output logic                              free_valid,
    output logic                  [AddrW-1:0] free_cell,
    // copy descriptor and queue counts back after the last step
    output logic                              done_valid,
    output tsn_pkg::copy_done_t               done,
    // scrub of one release count
    input  logic                              scrub_valid,
    output logic                              scrub_ready,
    input  logic                  [AddrW-1:0] scrub_addr,
    output logic                              scrub_done,
    output logic                              scrub_cancel,
    output logic                              err_single,
    output logic                              err_double,
    output logic                  [AddrW-1:0] err_addr
);

  import tsn_pkg::*;

  typedef struct packed {
    logic [AddrW-1:0] cell_id;
    logic last;
  } step_t;

  // request register
  logic req_valid_q;
  release_req_t req_q;
  logic start;

  assign release_ready = !req_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (release_valid && release_ready) begin
      req_valid_q <= 1'b1;
    end else if (start) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid && release_ready) begin
      req_q <= release_req;
    end
  end

  // walk state, kept from the first step to the last
  logic busy_q;
  logic [3:0] left_q;
  logic [3:0] copies_q;
  copy_done_t copy_q;

  // steps: issue in a release slot, execute in the next one
  logic step1_valid_q;
  logic step2_valid_q;
  step_t step1_q;
  step_t step2_q;
  logic execute;
  logic execute_last;
  logic issue;
  step_t issue_step;

  assign execute = step2_valid_q;
  assign execute_last = step2_valid_q && step2_q.last;
  assign start = release_slot && req_valid_q && !walk && !hold && (!busy_q || execute_last);
  assign issue = start || (execute && !step2_q.last);

  always_comb begin
    issue_step.cell_id = start ? req_q.head_cell[AddrW-1:0] : link_rdata;
    issue_step.last = start ? req_q.num_cells == 4'd1 : left_q == 4'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step1_valid_q <= 1'b0;
      step2_valid_q <= 1'b0;
    end else begin
      step1_valid_q <= issue;
      step2_valid_q <= step1_valid_q;
      if (start) begin
        busy_q <= 1'b1;
      end else if (execute_last) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    step1_q <= issue_step;
    step2_q <= step1_q;
    if (start) begin
      left_q   <= req_q.num_cells - 4'd1;
      copies_q <= req_q.copy_count;
      copy_q   <= '{copy: req_q.copy, queue: req_q.queue, num_cells: req_q.num_cells};
    end else if (issue) begin
      left_q <= left_q - 4'd1;
    end
  end

  assign link_re = issue;
  assign link_raddr = issue_step.cell_id;
  assign link_check = execute && !step2_q.last;

  // release count RAM: the walk writes it in the release slots, allocation never does
  logic count_rd_valid;
  logic [3:0] count_rdata;
  logic count_we;
  logic [AddrW-1:0] count_waddr;
  logic [3:0] count_wdata;
  logic [3:0] count_base;
  logic [3:0] count_next;
  logic frees;
  logic scrub_re;
  logic [AddrW-1:0] scrub_raddr;
  logic [AddrW-1:0] scrub_word;
  logic scrub_we;
  logic [AddrW-1:0] scrub_waddr;
  logic [3:0] scrub_wdata;

  tsn_ram_1r1w #(
      .Depth(Cfg.num_cells),
      .Width(4),
      .Ecc  (1'b1)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (count_we || scrub_we),
      .waddr     (count_we ? count_waddr : scrub_waddr),
      .wdata     (count_we ? count_wdata : scrub_wdata),
      .inject    (2'b00),
      .re        (issue || scrub_re),
      .raddr     (issue ? issue_step.cell_id : scrub_raddr),
      .rd_valid  (count_rd_valid),
      .rdata     (count_rdata),
      .err_single(err_single),
      .err_double(err_double)
  );

  // word of the read that the error flags belong to
  logic [AddrW-1:0] count_raddr_q;

  always_ff @(posedge clk) begin
    if (issue || scrub_re) begin
      count_raddr_q <= issue ? issue_step.cell_id : scrub_raddr;
    end
    err_addr <= count_raddr_q;
  end

  // The count of a step issued in the slot where the previous step wrote the same cell was read
  // before that write, so it is taken from the previous step instead. Two copies of a one-cell
  // frame released back to back do this.
  logic prev_valid_q;
  logic [AddrW-1:0] prev_cell_q;
  logic [3:0] prev_count_q;
  logic bypass;

  assign bypass = prev_valid_q && prev_cell_q == step2_q.cell_id;
  assign count_base = bypass ? prev_count_q : count_rdata;
  assign count_next = count_base + 4'd1;
  assign frees = execute && count_next == copies_q;

  assign count_we = execute || walk_we;
  assign count_waddr = walk_we ? walk_addr : step2_q.cell_id;
  assign count_wdata = (execute && !frees) ? count_next : 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (release_slot) begin
      prev_valid_q <= execute;
    end
  end

  always_ff @(posedge clk) begin
    if (execute) begin
      prev_cell_q  <= step2_q.cell_id;
      prev_count_q <= count_wdata;
    end
  end

  // A scrub read between the read and the write of a release step sees the write as newer and
  // drops its write-back, so the count never goes back.
  tsn_bufmgr_scrub #(
      .AddrW(AddrW),
      .Width(4)
  ) u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (scrub_valid),
      .req_ready   (scrub_ready),
      .req_addr    (scrub_addr),
      .done        (scrub_done),
      .cancel      (scrub_cancel),
      .read_free   (!issue && !walk),
      .re          (scrub_re),
      .raddr       (scrub_raddr),
      .rdata       (count_rdata),
      .rdata_double(err_double),
      .addr        (scrub_word),
      .written     (count_we && count_waddr == scrub_word),
      .write_free  (!count_we),
      .we          (scrub_we),
      .waddr       (scrub_waddr),
      .wdata       (scrub_wdata)
  );

  assign free_valid = frees;
  assign free_cell  = step2_q.cell_id;

  // last step done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= execute_last;
      if (execute_last) begin
        done <= copy_q;
      end
    end
  end

  // checks
  logic unused;
  assign unused = count_rd_valid;

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> release_slot);
  assert property (@(posedge clk) disable iff (!rst_n) execute |-> release_slot && busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) walk_we |-> !execute);
  assert property (@(posedge clk) disable iff (!rst_n) walk |-> !busy_q && !req_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> release_req.num_cells != '0 && release_req.copy_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   execute && !err_double |-> count_next <= copies_q);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !issue || !execute ||
                   step2_q.last);
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid && !release_ready |=> release_valid && $stable(
      release_req
  ));

endmodule
