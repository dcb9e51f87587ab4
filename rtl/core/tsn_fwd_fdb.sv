module tsn_fwd_fdb #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned Sets = Cfg.fdb_sets,
    localparam int unsigned SetW = $clog2(Sets),
    localparam int unsigned Ways = 4,
    localparam int unsigned WayW = 2,
    localparam int unsigned EntryW = 72
) (
    input logic        clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic        rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic        age_enable,
    input logic [31:0] age_period,

    // frame operations, one per cycle: the destination lookup, then the learning update
    input logic                      frame_valid,
    input logic                      frame_learn,
    input logic                      frame_learn_ok,
    input logic [          SetW-1:0] frame_set,
    input logic [ tsn_pkg::MacW-1:0] frame_mac,
    input logic [ tsn_pkg::VidW-1:0] frame_vid,
    input logic [tsn_pkg::PortW-1:0] frame_port,

    // lookup result, five cycles after the lookup
    output logic              lookup_valid,
    output logic              lookup_hit,
    output logic [EntryW-1:0] lookup_entry,

    // table access by entry index (set * 4 + way)
    input  logic                 tbl_valid,
    output logic                 tbl_ready,
    input  logic                 tbl_write,
    input  logic [SetW+WayW-1:0] tbl_index,
    input  logic [   EntryW-1:0] tbl_wdata,
    input  logic [          1:0] tbl_inject,
    output logic                 tbl_done,
    output logic                 tbl_error,
    output logic [   EntryW-1:0] tbl_rdata,

    // scrub of one set, taken in a slot left by frames, table access and aging
    input  logic            scrub_valid,
    output logic            scrub_ready,
    input  logic [SetW-1:0] scrub_set,
    output logic            scrub_done,
    output logic            scrub_cancel,

    output logic                       init_done,
    output tsn_pkg::fault_t [Ways-1:0] fault
);

  import tsn_pkg::MacW;
  import tsn_pkg::VidW;
  import tsn_pkg::PortW;
  import tsn_pkg::fault_t;
  import tsn_pkg::FaultCorrected;
  import tsn_pkg::FaultUncorrectable;
  import tsn_pkg::UnitFwd;

  typedef tsn_pkg::fdb_entry_t entry_t;

  typedef enum logic [2:0] {
    OpNone   = 3'd0,
    OpLookup = 3'd1,
    OpLearn  = 3'd2,
    OpAge    = 3'd3,
    OpRead   = 3'd4,
    OpWrite  = 3'd5,
    OpScrub  = 3'd6
  } op_e;

  typedef struct packed {
    logic learn_ok;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic [MacW-1:0] mac;
    logic [VidW-1:0] vid;
    logic [PortW-1:0] port;
    entry_t wdata;
    logic [1:0] inject;
  } op_t;

  typedef struct packed {
    logic [SetW-1:0] set;
    entry_t [Ways-1:0] data;
    logic [Ways-1:0][1:0] inject;
  } write_t;

  localparam int unsigned Stages = 4;
  localparam int unsigned StageMerge = 1;
  localparam int unsigned StageMatch = 2;
  localparam int unsigned StageDecide = 3;

  function automatic logic reads_ram(op_e op);
    return op == OpLookup || op == OpLearn || op == OpAge || op == OpRead || op == OpScrub;
  endfunction

  function automatic logic [WayW-1:0] first_way(logic [Ways-1:0] mask);
    logic [WayW-1:0] way;
    way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (mask[w]) way = WayW'(w);
    end
    return way;
  endfunction

  // initialisation walk
  logic            init_busy;
  logic [SetW-1:0] init_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_set  <= '0;
    end else if (init_busy) begin
      init_set <= init_set + 1'b1;
      if (init_set == SetW'(Sets - 1)) init_busy <= 1'b0;
    end
  end

  assign init_done = !init_busy;

  // aging sweep timer
  logic [    31:0] period_last;
  logic [    31:0] age_count;
  logic            age_zero;
  logic            age_tick;
  logic            age_pending;
  logic [SetW-1:0] age_set;
  logic            age_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_last <= '0;
    end else begin
      period_last <= (age_period == '0) ? '0 : age_period - 1'b1;
    end
  end

  assign age_tick = init_done && age_enable && age_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count   <= '0;
      age_zero    <= 1'b1;
      age_pending <= 1'b0;
      age_set     <= '0;
    end else begin
      // The zero flag is kept apart so the tick does not wait for the borrow chain. The timer
      // restarts whenever aging is off, and a count above a lowered period is cut back to it,
      // so a new period never waits out the remainder of the old one.
      if (!(init_done && age_enable)) begin
        age_count <= '0;
        age_zero  <= 1'b1;
      end else if (age_zero || age_count > period_last) begin
        age_count <= period_last;
        age_zero  <= period_last == '0;
      end else begin
        age_count <= age_count - 1'b1;
        age_zero  <= age_count == 32'd1;
      end
      if (age_tick) begin
        age_pending <= 1'b1;
      end else if (age_issue) begin
        age_pending <= 1'b0;
      end
      if (age_issue) age_set <= age_set + 1'b1;
    end
  end

  // issue: frames first, then table access, then the aging visit
  op_e issue_op;
  op_t issue;

  assign tbl_ready   = init_done && !frame_valid;
  assign scrub_ready = init_done && !frame_valid && !tbl_valid && !age_pending;

  always_comb begin
    issue_op = OpNone;
    issue = '0;
    age_issue = 1'b0;
    if (frame_valid) begin
      issue_op = frame_learn ? OpLearn : OpLookup;
      issue.learn_ok = frame_learn_ok;
      issue.set = frame_set;
      issue.mac = frame_mac;
      issue.vid = frame_vid;
      issue.port = frame_port;
    end else if (init_done && tbl_valid) begin
      issue_op = tbl_write ? OpWrite : OpRead;
      issue.set = tbl_index[SetW+WayW-1:WayW];
      issue.way = tbl_index[WayW-1:0];
      issue.mac = tbl_wdata[MacW-1:0];
      issue.vid = tbl_wdata[MacW+:VidW];
      issue.wdata = tbl_wdata;
      issue.inject = tbl_inject;
    end else if (init_done && age_pending) begin
      age_issue = 1'b1;
      issue_op  = OpAge;
      issue.set = age_set;
    end else if (scrub_valid && scrub_ready) begin
      issue_op  = OpScrub;
      issue.set = scrub_set;
    end
  end

  // bucket RAMs, one per way
  logic [Ways-1:0] wr_we_q;
  logic [Ways-1:0] wr_we_d1;
  logic [Ways-1:0] wr_we_d2;
  logic [Ways-1:0] wr_we_next;
  write_t wr_q;
  write_t wr_d1;
  write_t wr_d2;
  entry_t [Ways-1:0] ram_rdata;
  logic [Ways-1:0] ram_rd_valid;
  logic [Ways-1:0] ram_single;
  logic [Ways-1:0] ram_double;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    tsn_ram_1r1w #(
        .Depth(Sets),
        .Width(EntryW),
        .Ecc  (1)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .we        (wr_we_q[w]),
        .waddr     (wr_q.set),
        .wdata     (wr_q.data[w]),
        .inject    (wr_q.inject[w]),
        .re        (reads_ram(issue_op)),
        .raddr     (issue.set),
        .rd_valid  (ram_rd_valid[w]),
        .rdata     (ram_rdata[w]),
        .err_single(ram_single[w]),
        .err_double(ram_double[w])
    );
  end

  // operation pipeline
  op_e [Stages-1:0] stage_op;
  op_t [Stages-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_op <= {Stages{OpNone}};
    end else begin
      stage_op <= {stage_op[Stages-2:0], issue_op};
    end
  end

  always_ff @(posedge clk) begin
    stage <= {stage[Stages-2:0], issue};
  end

  // Merge the writes the RAM read could not see. The read samples the array in its issue
  // cycle, so writes presented in that cycle and the two after it come from the history here.
  // The match stage takes the write of the operation two ahead, and the decide stage patches
  // in the write of the operation just ahead, which is only known as it commits.
  entry_t [Ways-1:0] merge_bucket;
  logic   [Ways-1:0] merge_bad;
  logic   [Ways-1:0] merge_written;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      merge_bucket[w] = ram_rdata[w];
      merge_bad[w] = ram_double[w];
      merge_written[w] = (wr_we_d2[w] && wr_d2.set == stage[StageMerge].set) ||
          (wr_we_d1[w] && wr_d1.set == stage[StageMerge].set) ||
          (wr_we_q[w] && wr_q.set == stage[StageMerge].set);
      if (wr_we_d2[w] && wr_d2.set == stage[StageMerge].set) begin
        merge_bucket[w] = wr_d2.data[w];
        merge_bad[w] = wr_d2.inject[w][1];
      end
      if (wr_we_d1[w] && wr_d1.set == stage[StageMerge].set) begin
        merge_bucket[w] = wr_d1.data[w];
        merge_bad[w] = wr_d1.inject[w][1];
      end
      if (wr_we_q[w] && wr_q.set == stage[StageMerge].set) begin
        merge_bucket[w] = wr_q.data[w];
        merge_bad[w] = wr_q.inject[w][1];
      end
    end
  end

  entry_t [Ways-1:0] match_ram_bucket;
  logic [Ways-1:0] match_ram_bad;
  logic [Ways-1:0] match_ram_written;
  logic match_ahead_same;

  always_ff @(posedge clk) begin
    match_ram_bucket <= merge_bucket;
    match_ram_bad <= merge_bad;
    match_ram_written <= merge_written;
    match_ahead_same <= stage[StageDecide].set == stage[StageMerge].set;
  end

  // match: key compare against the bucket and against the key the operation ahead may write
  logic   [SetW-1:0] match_set;
  logic   [MacW-1:0] match_mac;
  logic   [VidW-1:0] match_vid;
  entry_t [Ways-1:0] match_bucket;
  logic   [Ways-1:0] match_bad;
  logic   [Ways-1:0] match_written;
  logic   [Ways-1:0] match_key;

  assign match_set = stage[StageMatch].set;
  assign match_mac = stage[StageMatch].mac;
  assign match_vid = stage[StageMatch].vid;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      match_written[w] = match_ram_written[w] || (match_ahead_same && wr_we_q[w]);
      if (match_ahead_same && wr_we_q[w]) begin
        match_bucket[w] = wr_q.data[w];
        match_bad[w] = wr_q.inject[w][1];
      end else begin
        match_bucket[w] = match_ram_bucket[w];
        match_bad[w] = match_ram_bad[w];
      end
      match_key[w] = match_bucket[w].mac == match_mac && match_bucket[w].vid == match_vid;
    end
  end

  entry_t [Ways-1:0] decide_ram_bucket;
  logic [Ways-1:0] decide_ram_bad;
  logic [Ways-1:0] decide_ram_key;
  logic [Ways-1:0] decide_ram_written;
  logic decide_prev_same;
  logic decide_prev_key;
  logic decide_prev_age;

  always_ff @(posedge clk) begin
    decide_ram_bucket <= match_bucket;
    decide_ram_bad <= match_bad;
    decide_ram_key <= match_key;
    decide_ram_written <= match_written;
    decide_prev_same <= stage[StageDecide].set == match_set;
    decide_prev_key <= stage[StageDecide].mac == match_mac && stage[StageDecide].vid == match_vid;
    decide_prev_age <= stage_op[StageDecide] == OpAge;
  end

  // decide
  op_e decide_op;
  op_t decide;
  entry_t [Ways-1:0] bucket;
  logic [Ways-1:0] bad;
  logic [Ways-1:0] key;
  logic [Ways-1:0] live;
  logic [Ways-1:0] match;
  logic [Ways-1:0] free;
  logic [Ways-1:0] stale;
  logic [Ways-1:0] dynamic;
  logic [Ways-1:0] written;
  logic hit;
  logic [WayW-1:0] hit_way;
  logic [WayW-1:0] victim_way;
  logic victim_found;
  entry_t learned;
  write_t wr_next;

  assign decide_op = stage_op[StageDecide];
  assign decide = stage[StageDecide];

  // A way rewritten by the operation just ahead holds that operation's key, except after an
  // aging visit, which keeps or clears the key that this operation already compared.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      written[w] = decide_ram_written[w] || (decide_prev_same && wr_we_q[w]);
      if (decide_prev_same && wr_we_q[w]) begin
        bucket[w] = wr_q.data[w];
        bad[w] = wr_q.inject[w][1];
        key[w] = decide_prev_age ? decide_ram_key[w] : decide_prev_key;
      end else begin
        bucket[w] = decide_ram_bucket[w];
        bad[w] = decide_ram_bad[w];
        key[w] = decide_ram_key[w];
      end
      live[w] = bucket[w].valid && !bad[w];
      match[w] = live[w] && key[w];
      free[w] = !live[w];
      stale[w] = live[w] && !bucket[w].is_static && !bucket[w].age;
      dynamic[w] = live[w] && !bucket[w].is_static;
    end
  end

  assign hit = |match;
  assign hit_way = first_way(match);

  // replacement: a free way, else a dynamic way not refreshed since the last aging visit,
  // else any dynamic way, lowest way number first
  always_comb begin
    victim_found = 1'b1;
    if (|free) begin
      victim_way = first_way(free);
    end else if (|stale) begin
      victim_way = first_way(stale);
    end else if (|dynamic) begin
      victim_way = first_way(dynamic);
    end else begin
      victim_way   = '0;
      victim_found = 1'b0;
    end
  end

  always_comb begin
    learned = '0;
    learned.valid = 1'b1;
    learned.age = 1'b1;
    learned.dest = 8'(decide.port);
    learned.vid = decide.vid;
    learned.mac = decide.mac;
  end

  always_comb begin
    wr_next = '0;
    wr_we_next = '0;
    wr_next.set = decide.set;
    unique case (decide_op)
      OpLearn: begin
        if (decide.learn_ok) begin
          if (hit) begin
            wr_we_next[hit_way]   = !bucket[hit_way].is_static;
            wr_next.data[hit_way] = learned;
          end else begin
            wr_we_next[victim_way]   = victim_found;
            wr_next.data[victim_way] = learned;
          end
        end
      end
      OpAge: begin
        // every way is written back, which also scrubs corrected and uncorrectable words
        wr_we_next = '1;
        for (int w = 0; w < Ways; w++) begin
          if (live[w] && (bucket[w].is_static || bucket[w].age)) begin
            wr_next.data[w] = bucket[w];
            wr_next.data[w].age = 1'b0;
          end
        end
      end
      // A way written since the scrub read keeps its newer value and is scrubbed again on the
      // next pass. An uncorrectable way is left for software, which sees it reported.
      OpScrub: begin
        for (int w = 0; w < Ways; w++) begin
          wr_we_next[w]   = !written[w] && !bad[w];
          wr_next.data[w] = bucket[w];
        end
      end
      OpWrite: begin
        wr_we_next[decide.way] = 1'b1;
        wr_next.data[decide.way] = decide.wdata;
        wr_next.inject[decide.way] = decide.inject;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_we_q  <= '0;
      wr_we_d1 <= '0;
      wr_we_d2 <= '0;
    end else begin
      wr_we_q  <= init_busy ? '1 : wr_we_next;
      wr_we_d1 <= wr_we_q;
      wr_we_d2 <= wr_we_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_busy) begin
      wr_q <= '{set: init_set, data: '0, inject: '0};
    end else begin
      wr_q <= wr_next;
    end
    wr_d1 <= wr_q;
    wr_d2 <= wr_d1;
  end

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      tbl_done <= 1'b0;
      scrub_done <= 1'b0;
      scrub_cancel <= 1'b0;
    end else begin
      lookup_valid <= decide_op == OpLookup;
      tbl_done <= decide_op == OpRead || decide_op == OpWrite;
      scrub_done <= decide_op == OpScrub;
      scrub_cancel <= decide_op == OpScrub && written != '0;
    end
  end

  always_ff @(posedge clk) begin
    lookup_hit <= hit;
    lookup_entry <= bucket[hit_way];
    tbl_error <= decide_op == OpRead && bad[decide.way];
    tbl_rdata <= (decide_op == OpRead) ? bucket[decide.way] : '0;
  end

  // corrected and uncorrectable words, by entry index
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      fault[w].valid = ram_rd_valid[w] && (ram_single[w] || ram_double[w]);
      fault[w].fault_class = ram_double[w] ? FaultUncorrectable : FaultCorrected;
      fault[w].unit = UnitFwd;
      fault[w].index = 16'({stage[StageMerge].set, WayW'(w)});
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> init_done);

  assert property (@(posedge clk) disable iff (!rst_n) reads_ram(
      stage_op[StageMerge]
  ) |-> &ram_rd_valid);

  assert property (@(posedge clk) disable iff (!rst_n) !reads_ram(
      stage_op[StageMerge]
  ) |-> ram_rd_valid == '0);

  assert property (@(posedge clk) disable iff (!rst_n) wr_we_q != '0 && !$past(
      init_busy
  ) |-> $past(
      decide_op
  ) inside {OpLearn, OpAge, OpWrite, OpScrub});

  assert property (@(posedge clk) disable iff (!rst_n)
      age_issue |-> !frame_valid && !(tbl_valid && tbl_ready));

  assert property (@(posedge clk) disable iff (!rst_n) scrub_valid && !scrub_ready |=> scrub_valid);

endmodule
