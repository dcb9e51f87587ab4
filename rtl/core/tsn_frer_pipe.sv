module tsn_frer_pipe
  import tsn_frer_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic op_valid,
    output logic op_ready,
    input  op_t  op,

    // configuration writes from the table port
    input logic                  cfg_we,
    input logic      [InstW-1:0] cfg_waddr,
    input inst_cfg_t             cfg_wdata,
    input logic      [      1:0] cfg_inject,

    // one result per operation, five cycles after issue
    output logic        done_valid,
    output op_t         done_op,
    output logic        done_pass,
    output logic        done_error,
    output inst_cfg_t   done_cfg,
    output inst_state_t done_state,
    output inst_count_t done_count,
    output logic        done_scrub_cancel,

    output tsn_pkg::fault_t [2:0] fault_events,
    output logic                  init_done
);

  import tsn_pkg::fault_t;
  import tsn_pkg::FaultCorrected;
  import tsn_pkg::FaultUncorrectable;
  import tsn_pkg::FaultStream;
  import tsn_pkg::UnitFrer;

  localparam int unsigned ComputeA = 2;
  localparam int unsigned ComputeB = 4;
  localparam int unsigned Commit = 5;
  localparam int unsigned Window = 5;
  localparam int unsigned CountWindow = Window + 1;
  localparam int unsigned Depth = Commit + CountWindow;

  typedef struct packed {
    op_t op;
    logic poisoned;
    logic failed;
    logic ram_double;
    inst_cfg_t cfg;
    inst_state_t ram_state;
    inst_count_t ram_count;
    inst_state_t state_a;
    outcome_t outcome_a;
    inst_state_t state_b;
    outcome_t outcome_b;
    logic written;
    inst_count_t count;
    logic cfg_fix;
    logic cfg_written;
  } stage_t;

  logic [Depth:1] valid_q;
  stage_t stage_q[1:Depth];

  // post-reset walk
  logic walk_busy;
  logic [InstW-1:0] walk_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy  <= 1'b1;
      walk_index <= '0;
      init_done  <= 1'b0;
    end else begin
      if (walk_busy) begin
        walk_index <= walk_index + 1'b1;
        if (walk_index == InstW'(NumInstances - 1)) walk_busy <= 1'b0;
      end
      init_done <= !walk_busy;
    end
  end

  // issue, with the reset after a failed commit ahead of everything
  logic fail_now;
  logic [InstW-1:0] fail_instance;
  logic issue_valid;
  op_t issue_op;

  assign fail_now = valid_q[Commit] && stage_q[Commit].failed;
  assign fail_instance = stage_q[Commit].op.entry;
  assign op_ready = init_done && !fail_now;

  always_comb begin
    issue_op = op;
    issue_valid = op_valid && op_ready;
    if (fail_now) begin
      issue_op = '0;
      issue_op.kind = OpReset;
      issue_op.entry = fail_instance;
      issue_valid = 1'b1;
    end
  end

  // state, configuration and counter RAMs
  inst_state_t state_rdata;
  inst_cfg_t cfg_rdata;
  inst_count_t count_rdata;
  logic [2:0] rd_valid;
  logic [2:0] rd_single;
  logic [2:0] rd_double;
  logic state_we;
  logic count_we;
  inst_state_t state_wdata;
  inst_count_t count_wdata;
  inst_state_t state_idle;

  always_comb begin
    state_idle = '0;
    state_idle.take_any = 1'b1;
  end

  tsn_ram_1r1w #(
      .Depth(NumInstances),
      .Width($bits(inst_state_t)),
      .Ecc  (1'b1)
  ) u_state_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (walk_busy || state_we),
      .waddr     (walk_busy ? walk_index : stage_q[Commit].op.entry),
      .wdata     (walk_busy ? state_idle : state_wdata),
      .inject    (2'b00),
      .re        (issue_valid),
      .raddr     (issue_op.entry),
      .rd_valid  (rd_valid[0]),
      .rdata     (state_rdata),
      .err_single(rd_single[0]),
      .err_double(rd_double[0])
  );

  // a scrub writes a corrected configuration word back at its commit
  logic cfg_fix_we;

  tsn_ram_1r1w #(
      .Depth(NumInstances),
      .Width($bits(inst_cfg_t)),
      .Ecc  (1'b1)
  ) u_cfg_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (walk_busy || cfg_we || cfg_fix_we),
      .waddr     (walk_busy ? walk_index : (cfg_we ? cfg_waddr : stage_q[Commit].op.entry)),
      .wdata     (walk_busy ? '0 : (cfg_we ? cfg_wdata : stage_q[Commit].cfg)),
      .inject    ((walk_busy || !cfg_we) ? 2'b00 : cfg_inject),
      .re        (issue_valid),
      .raddr     (issue_op.entry),
      .rd_valid  (rd_valid[1]),
      .rdata     (cfg_rdata),
      .err_single(rd_single[1]),
      .err_double(rd_double[1])
  );

  // The counter word is written a cycle after its commit, because its check bits do not fit
  // behind the adders, and the counters forward from one stage more than the state.
  logic count_we_q;
  logic [InstW-1:0] count_waddr_q;
  inst_count_t count_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_we_q <= 1'b0;
    end else begin
      count_we_q <= walk_busy || count_we;
    end
  end

  always_ff @(posedge clk) begin
    count_waddr_q <= walk_busy ? walk_index : stage_q[Commit].op.entry;
    count_wdata_q <= walk_busy ? '0 : count_wdata;
  end

  tsn_ram_1r1w #(
      .Depth(NumInstances),
      .Width($bits(inst_count_t)),
      .Ecc  (1'b1)
  ) u_count_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (count_we_q),
      .waddr     (count_waddr_q),
      .wdata     (count_wdata_q),
      .inject    (2'b00),
      .re        (issue_valid),
      .raddr     (issue_op.entry),
      .rd_valid  (rd_valid[2]),
      .rdata     (count_rdata),
      .err_single(rd_single[2]),
      .err_double(rd_double[2])
  );

  // Forwarding matches are found a cycle ahead, from the stage before each compute stage, and
  // every copy compares on its own. The counters take only results that were written.
  logic   commit_ok;
  // only the fields of the commit stage are used here
  // verilator lint_off UNUSEDSIGNAL
  stage_t commit;
  // verilator lint_on UNUSEDSIGNAL

  assign commit = stage_q[Commit];
  assign commit_ok = valid_q[Commit] && !commit.failed && !commit.poisoned;

  logic [Window:1] match_a_q;
  logic [Window:1] match_b_q;
  logic [CountWindow:1] match_count_q;
  logic [CountWindow:1] written_next;

  always_comb begin
    for (int age = 1; age <= CountWindow; age++) begin
      written_next[age] = valid_q[Commit-1+age] && stage_q[Commit-1+age].written;
    end
    written_next[1] = commit_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_a_q <= '0;
      match_b_q <= '0;
      match_count_q <= '0;
    end else begin
      for (int age = 1; age <= Window; age++) begin
        match_a_q[age] <= valid_q[ComputeA-1+age] &&
            stage_q[ComputeA-1+age].op.entry == stage_q[ComputeA-1].op.entry;
        match_b_q[age] <= valid_q[ComputeB-1+age] &&
            stage_q[ComputeB-1+age].op.entry == stage_q[ComputeB-1].op.entry;
      end
      for (int age = 1; age <= CountWindow; age++) begin
        match_count_q[age] <= written_next[age] &&
            stage_q[Commit-1+age].op.entry == stage_q[Commit-1].op.entry;
      end
    end
  end

  // copy A: youngest own result on the same entry, else the RAM word
  inst_state_t base_a;
  inst_state_t next_a;
  outcome_t outcome_a;

  always_comb begin
    base_a = state_rdata;
    for (int age = Window; age >= 1; age--) begin
      if (match_a_q[age]) begin
        base_a = stage_q[ComputeA+age].state_a;
      end
    end
  end

  tsn_frer_recover u_copy_a (
      .kind     (stage_q[ComputeA].op.kind),
      .has_seq  (stage_q[ComputeA].op.has_seq),
      .seq      (stage_q[ComputeA].op.seq),
      .cfg      (cfg_rdata),
      .state_in (base_a),
      .state_out(next_a),
      .outcome  (outcome_a)
  );

  // copy B, two cycles behind, forwarding only from its own results
  inst_state_t base_b;
  inst_state_t next_b;
  outcome_t outcome_b;
  logic poisoned_b;
  logic disagree;

  always_comb begin
    base_b = stage_q[ComputeB].ram_state;
    for (int age = Window; age >= 1; age--) begin
      if (match_b_q[age]) begin
        base_b = stage_q[ComputeB+age].state_b;
      end
    end
  end

  tsn_frer_recover u_copy_b (
      .kind     (stage_q[ComputeB].op.kind),
      .has_seq  (stage_q[ComputeB].op.has_seq),
      .seq      (stage_q[ComputeB].op.seq),
      .cfg      (stage_q[ComputeB].cfg),
      .state_in (base_b),
      .state_out(next_b),
      .outcome  (outcome_b)
  );

  assign poisoned_b = stage_q[ComputeB].poisoned ||
      (fail_now && stage_q[ComputeB].op.entry == fail_instance);
  assign disagree = next_b != stage_q[ComputeB].state_a || outcome_b != stage_q[ComputeB].outcome_a;

  // counters and latent-error state after the agreed result
  inst_count_t count_base;
  inst_count_t count_next;
  logic latent_fault;

  always_comb begin
    count_base = commit.ram_count;
    for (int age = CountWindow; age >= 1; age--) begin
      if (match_count_q[age]) begin
        count_base = stage_q[Commit+age].count;
      end
    end
  end

  always_comb begin
    logic signed [34:0] spread_over;
    logic signed [34:0] spread_under;
    count_next   = count_base;
    latent_fault = 1'b0;
    spread_over  = '0;
    spread_under = '0;

    unique case (commit.op.kind)
      OpFrame: begin
        if (commit.cfg.enable) begin
          count_next.count[CountPassed] += CountW'(commit.outcome_b.passed);
          count_next.count[CountDiscarded] += CountW'(commit.outcome_b.discarded);
          count_next.count[CountOutOfOrder] += CountW'(commit.outcome_b.out_of_order);
          count_next.count[CountRogue] += CountW'(commit.outcome_b.rogue);
          count_next.count[CountLost] += CountW'(count_ones(commit.outcome_b.lost));
          count_next.count[CountTagless] += CountW'(commit.outcome_b.tagless);
          if (commit.cfg.latent_enable) begin
            if (commit.outcome_b.passed) begin
              count_next.latent_diff += 32'(commit.cfg.latent_paths) - 32'd1;
            end
            if (commit.outcome_b.discarded) begin
              count_next.latent_diff -= 32'd1;
            end
          end
        end
      end

      OpTimer: begin
        count_next.count[CountResets] += CountW'(commit.outcome_b.reset);
        if (commit.cfg.enable && commit.cfg.latent_enable) begin
          if (commit.cfg.latent_period_msec != '0) begin
            if (count_base.period_left > MsecW'(1)) begin
              count_next.period_left = count_base.period_left - 1'b1;
            end else begin
              count_next.period_left = commit.cfg.latent_period_msec;
              // |diff - base| > limit, tested on both signs at once to avoid a negation
              spread_over = 35'($signed(count_base.latent_diff)) -
                  35'($signed(count_base.latent_base)) - 35'(commit.cfg.latent_difference) - 35'sd1;
              spread_under = 35'($signed(count_base.latent_diff)) -
                  35'($signed(count_base.latent_base)) + 35'(commit.cfg.latent_difference);
              latent_fault = spread_over >= 0 || spread_under < 0;
            end
          end
          if (commit.cfg.latent_reset_msec != '0) begin
            if (count_base.reset_left > MsecW'(1)) begin
              count_next.reset_left = count_base.reset_left - 1'b1;
            end else begin
              count_next.reset_left  = commit.cfg.latent_reset_msec;
              count_next.latent_base = count_base.latent_diff;
              count_next.count[CountLatentResets] += CountW'(1);
            end
          end
        end
      end

      OpReset: begin
        count_next.latent_base = count_base.latent_diff;
        count_next.period_left = commit.cfg.latent_period_msec;
        count_next.reset_left  = commit.cfg.latent_reset_msec;
      end

      OpClear: begin
        if (commit.op.clear[0]) count_next.count[3:0] = '0;
        if (commit.op.clear[1]) count_next.count[7:4] = '0;
      end

      default: begin
      end
    endcase
  end

  // scrubs are reads that no table request made
  logic commit_scrub;
  logic cfg_fix_wanted;

  assign commit_scrub = valid_q[Commit] && commit.op.kind == OpRead && !commit.op.table_op;
  assign cfg_fix_wanted = commit_scrub && commit.cfg_fix;
  assign cfg_fix_we = cfg_fix_wanted && !commit.cfg_written && !cfg_we && !walk_busy;
  assign done_scrub_cancel = !commit_ok || (cfg_fix_wanted && !cfg_fix_we);

  assign state_we = commit_ok;
  assign state_wdata = commit.state_b;
  assign count_we = commit_ok;
  assign count_wdata = count_next;

  // pipeline registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_q[1].op <= issue_op;
    stage_q[1].poisoned <= 1'b0;
    stage_q[1].failed <= 1'b0;
    stage_q[1].written <= 1'b0;
    stage_q[1].cfg_fix <= 1'b0;
    stage_q[1].cfg_written <= cfg_we && cfg_waddr == issue_op.entry;
    for (int age = 2; age <= Depth; age++) begin
      stage_q[age] <= stage_q[age-1];
      stage_q[age].cfg_written <= stage_q[age-1].cfg_written ||
          (cfg_we && cfg_waddr == stage_q[age-1].op.entry);
    end

    // operations already issued on an entry that failed take no part any more
    for (int age = 1; age < ComputeB; age++) begin
      if (fail_now && stage_q[age].op.entry == fail_instance) begin
        stage_q[age+1].poisoned <= 1'b1;
      end
    end

    stage_q[ComputeA+1].cfg <= cfg_rdata;
    stage_q[ComputeA+1].cfg_fix <= rd_single[1] && !rd_double[1];
    stage_q[ComputeA+1].ram_state <= state_rdata;
    stage_q[ComputeA+1].ram_count <= rd_double[2] ? '0 : count_rdata;
    stage_q[ComputeA+1].ram_double <= rd_double[0] || rd_double[1];
    stage_q[ComputeA+1].state_a <= next_a;
    stage_q[ComputeA+1].outcome_a <= outcome_a;

    stage_q[ComputeB+1].state_b <= next_b;
    stage_q[ComputeB+1].outcome_b <= outcome_b;
    stage_q[ComputeB+1].poisoned <= poisoned_b;
    // a reset does not use the word it read, so an uncorrectable word cannot fail it
    stage_q[ComputeB+1].failed <= !poisoned_b && (disagree ||
        (stage_q[ComputeB].ram_double && stage_q[ComputeB].op.kind != OpReset));

    stage_q[Commit+1].written <= commit_ok;
    stage_q[Commit+1].count <= count_next;
  end

  // results
  assign done_valid = valid_q[Commit] && commit.op.kind != OpTimer;
  assign done_op = commit.op;
  assign done_pass = commit_ok && commit.outcome_b.pass;
  assign done_error = !commit_ok;
  assign done_cfg = commit.cfg;
  assign done_state = commit.state_b;
  assign done_count = count_next;

  // faults: RAM errors, disagreement of the copies, latent errors
  logic [InstW-1:0] read_instance;

  assign read_instance = stage_q[ComputeA].op.entry;

  always_comb begin
    fault_events = '0;
    fault_events[0].valid = rd_valid[0] && (|rd_single || |rd_double);
    fault_events[0].fault_class = |rd_double ? FaultUncorrectable : FaultCorrected;
    fault_events[0].unit = UnitFrer;
    fault_events[0].index = {2'd1, 4'(rd_double | rd_single), read_instance};
    fault_events[1].valid = valid_q[Commit] && commit.failed;
    fault_events[1].fault_class = FaultStream;
    fault_events[1].unit = UnitFrer;
    fault_events[1].index = {6'd0, commit.op.entry};
    fault_events[2].valid = commit_ok && latent_fault;
    fault_events[2].fault_class = FaultStream;
    fault_events[2].unit = UnitFrer;
    fault_events[2].index = {6'd0, commit.op.entry};
  end

  assert property (@(posedge clk) disable iff (!rst_n) op_valid && !init_done |-> !op_ready);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[ComputeA] == rd_valid[0] && rd_valid[0] == rd_valid[1] &&
      rd_valid[1] == rd_valid[2]);

  assert property (@(posedge clk) disable iff (!rst_n) fail_now |-> issue_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[Commit] && commit.failed |-> !commit.poisoned);

  assert property (@(posedge clk) disable iff (!rst_n) cfg_fix_we |-> !cfg_we && !walk_busy);

  for (genvar age = 1; age <= Window; age++) begin : g_match_check
    assert property (@(posedge clk) disable iff (!rst_n)
        match_a_q[age] == (valid_q[ComputeA+age] &&
        stage_q[ComputeA+age].op.entry == stage_q[ComputeA].op.entry));
    assert property (@(posedge clk) disable iff (!rst_n)
        match_b_q[age] == (valid_q[ComputeB+age] &&
        stage_q[ComputeB+age].op.entry == stage_q[ComputeB].op.entry));
  end

  for (genvar age = 1; age <= CountWindow; age++) begin : g_count_match_check
    assert property (@(posedge clk) disable iff (!rst_n)
        match_count_q[age] == (valid_q[Commit+age] && stage_q[Commit+age].written &&
        stage_q[Commit+age].op.entry == commit.op.entry));
  end

endmodule
