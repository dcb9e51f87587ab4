module tsn_psfp_meter #(
    parameter  int unsigned Meters = 256,
    localparam int unsigned MeterW = $clog2(Meters),
    localparam int unsigned CfgW   = 92,
    localparam int unsigned StateW = 65
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [8:0] step,
    input logic       walk,
    input logic [9:0] walk_index,

    input logic              req_valid,
    input logic [MeterW-1:0] req_meter,
    input logic [      10:0] req_bytes,
    input logic              req_yellow,

    output logic res_valid,
    output logic res_discard,

    input  logic              tbl_valid,
    input  logic              tbl_write,
    input  logic              tbl_state,
    input  logic [MeterW-1:0] tbl_index,
    input  logic [  CfgW-1:0] tbl_wdata,
    input  logic [       1:0] tbl_inject,
    output logic              tbl_done,
    output logic              tbl_error,
    output logic [     127:0] tbl_rdata,

    input  logic              scrub_valid,
    output logic              scrub_ready,
    input  logic [MeterW-1:0] scrub_meter,
    output logic              scrub_done,
    output logic              scrub_cancel,

    output tsn_pkg::fault_t fault
);

  import tsn_pkg::fault_t;
  import tsn_pkg::FaultCorrected;
  import tsn_pkg::FaultUncorrectable;
  import tsn_pkg::UnitPsfp;

  // tokens are bytes with 12 fraction bits
  localparam int unsigned FracW = 12;
  localparam int unsigned TokW = 32;
  localparam int unsigned SumW = 35;

  localparam logic [1:0] ColorGreen = 2'd0;
  localparam logic [1:0] ColorYellow = 2'd1;
  localparam logic [1:0] ColorRed = 2'd2;

  typedef enum logic [2:0] {
    OpFrame   = 3'd0,
    OpRefresh = 3'd1,
    OpRestart = 3'd2,
    OpClear   = 3'd3,
    OpRead    = 3'd4,
    OpScrub   = 3'd5
  } op_e;

  typedef struct packed {
    logic mark_enable;
    logic drop_yellow;
    logic color_aware;
    logic coupling;
    logic [19:0] ebs;
    logic [23:0] eir;
    logic [19:0] cbs;
    logic [23:0] cir;
  } meter_cfg_t;

  typedef struct packed {
    logic mark_red;
    logic [TokW-1:0] excess;
    logic [TokW-1:0] committed;
  } state_t;

  typedef struct packed {
    logic valid;
    op_e kind;
    logic [MeterW-1:0] meter;
    logic [10:0] bytes;
    logic yellow;
  } op_t;

  typedef struct packed {
    logic valid;
    logic [MeterW-1:0] meter;
    state_t state;
  } wb_t;

  // signed operands of the refresh, taken from the configuration ahead of the state
  typedef struct packed {
    logic signed [SumW-1:0] cir;
    logic signed [SumW-1:0] eir;
    logic signed [SumW-1:0] cbs;
    logic signed [SumW-1:0] ebs;
    logic signed [SumW-1:0] committed_room;
    logic signed [SumW-1:0] excess_room;
    logic signed [SumW-1:0] rates;
    logic signed [SumW-1:0] buckets;
  } derived_t;

  typedef struct packed {
    logic signed [SumW-1:0] cir;
    logic signed [SumW-1:0] eir;
    logic signed [SumW-1:0] cbs;
    logic signed [SumW-1:0] ebs;
    logic signed [SumW-1:0] committed_room;
    logic signed [SumW-1:0] excess_room;
    logic signed [SumW-1:0] spill;
    logic signed [SumW-1:0] spill_room;
  } bounds_t;

  // issue
  logic table_issue;
  logic table_sent_q;
  logic table_cfg_written_q;
  logic refresh_issue;
  op_t  op0;
  op_t  op1;
  op_t  op2;
  op_t  op3;
  op_t  op4;

  assign refresh_issue = !walk && step[0];
  assign table_issue = tbl_valid && !table_sent_q && !walk && !step[0] && !req_valid
      && !(tbl_write && !tbl_state && !table_cfg_written_q);

  // a scrub is an operation that writes back what it read, in a slot left by frames and tables
  assign scrub_ready = !walk && !step[0] && !req_valid && !table_issue;

  always_comb begin
    op0 = '0;
    if (refresh_issue) begin
      op0.valid = 1'b1;
      op0.kind  = OpRefresh;
      op0.meter = step[8:1];
    end else if (req_valid) begin
      op0.valid  = 1'b1;
      op0.kind   = OpFrame;
      op0.meter  = req_meter;
      op0.bytes  = req_bytes;
      op0.yellow = req_yellow;
    end else if (table_issue) begin
      op0.valid = 1'b1;
      op0.meter = tbl_index;
      if (!tbl_write) begin
        op0.kind = OpRead;
      end else if (tbl_state) begin
        op0.kind = tbl_wdata[0] ? OpClear : OpRead;
      end else begin
        op0.kind = OpRestart;
      end
    end else if (scrub_valid && scrub_ready) begin
      op0.valid = 1'b1;
      op0.kind  = OpScrub;
      op0.meter = scrub_meter;
    end
  end

  // configuration RAM
  logic cfg_we;
  logic [MeterW-1:0] cfg_waddr;
  meter_cfg_t cfg_wdata;
  logic cfg_rd_valid;
  meter_cfg_t cfg_rdata;
  logic cfg_single;
  logic cfg_double;

  logic cfg_port_we;
  logic cfg_fix;
  logic [2:1] cfg_we_q;

  // A corrected word is written back unless the port is taken or the word may have been written
  // after it was read. The next read reports a word that was not written back.
  assign cfg_port_we = (walk && 32'(walk_index) < Meters) ||
      (tbl_valid && tbl_write && !tbl_state && !table_cfg_written_q);
  assign cfg_fix = cfg_rd_valid && cfg_single && !cfg_double && !cfg_port_we && cfg_we_q == '0;
  assign cfg_we = cfg_port_we || cfg_fix;
  assign cfg_waddr = cfg_fix ? op2.meter : (walk ? walk_index[MeterW-1:0] : tbl_index);
  assign cfg_wdata = cfg_fix ? cfg_rdata : (walk ? '0 : meter_cfg_t'(tbl_wdata));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_we_q <= '0;
    end else begin
      cfg_we_q <= {cfg_we_q[1], cfg_port_we};
    end
  end

  tsn_ram_1r1w #(
      .Depth(Meters),
      .Width(CfgW),
      .Ecc  (1'b1)
  ) u_cfg_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (cfg_we),
      .waddr     (cfg_waddr),
      .wdata     (cfg_wdata),
      .inject    ((walk || cfg_fix) ? 2'b00 : tbl_inject),
      .re        (op0.valid),
      .raddr     (op0.meter),
      .rd_valid  (cfg_rd_valid),
      .rdata     (cfg_rdata),
      .err_single(cfg_single),
      .err_double(cfg_double)
  );

  // pipeline: configuration read, wait, state read, bounds, compute, write back
  derived_t derived3;
  bounds_t bounds4;
  meter_cfg_t cfg3;
  meter_cfg_t cfg4;
  logic cfg_bad3;
  logic cfg_bad4;
  logic cfg_fixed3;
  logic cfg_fixed4;
  logic cfg_skipped3;
  logic cfg_skipped4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1 <= '0;
      op2 <= '0;
      op3 <= '0;
      op4 <= '0;
    end else begin
      op1 <= op0;
      op2 <= op1;
      op3 <= op2;
      op4 <= op3;
    end
  end

  // derived operands, one add each
  derived_t derived;

  always_comb begin
    derived.cir = SumW'(cfg_rdata.cir);
    derived.eir = SumW'(cfg_rdata.eir);
    derived.cbs = SumW'({cfg_rdata.cbs, FracW'(0)});
    derived.ebs = SumW'({cfg_rdata.ebs, FracW'(0)});
    derived.committed_room = derived.cbs - derived.cir;
    derived.excess_room = derived.ebs - derived.eir;
    derived.rates = derived.cir + derived.eir;
    derived.buckets = derived.cbs + derived.ebs;
  end

  always_ff @(posedge clk) begin
    if (op2.valid) begin
      derived3 <= derived;
      cfg3 <= cfg_rdata;
      cfg_bad3 <= cfg_double;
      cfg_fixed3 <= cfg_single;
      cfg_skipped3 <= cfg_single && !cfg_double && !cfg_fix;
    end
    if (op3.valid) begin
      bounds4.cir <= derived3.cir;
      bounds4.eir <= derived3.eir;
      bounds4.cbs <= derived3.cbs;
      bounds4.ebs <= derived3.ebs;
      bounds4.committed_room <= derived3.committed_room;
      bounds4.excess_room <= derived3.excess_room;
      bounds4.spill <= derived3.rates - derived3.cbs;
      bounds4.spill_room <= derived3.rates + ~derived3.buckets;
      cfg4 <= cfg3;
      cfg_bad4 <= cfg_bad3;
      cfg_fixed4 <= cfg_fixed3;
      cfg_skipped4 <= cfg_skipped3;
    end
  end

  // state RAM
  wb_t wb_q;
  wb_t hist1_q;
  wb_t hist2_q;
  logic state_we;
  logic [MeterW-1:0] state_waddr;
  state_t state_wdata;
  logic state_rd_valid;
  state_t state_rdata;
  logic state_single;
  logic state_double;

  assign state_we = walk || wb_q.valid;
  assign state_waddr = walk ? walk_index[MeterW-1:0] : wb_q.meter;
  assign state_wdata = walk ? '0 : wb_q.state;

  tsn_ram_1r1w #(
      .Depth(Meters),
      .Width(StateW),
      .Ecc  (1'b1)
  ) u_state_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (state_we && (!walk || 32'(walk_index) < Meters)),
      .waddr     (state_waddr),
      .wdata     (state_wdata),
      .inject    (2'b00),
      .re        (op2.valid),
      .raddr     (op2.meter),
      .rd_valid  (state_rd_valid),
      .rdata     (state_rdata),
      .err_single(state_single),
      .err_double(state_double)
  );

  // The write back lands three cycles after the read of a later operation on the same meter
  // could have been issued, so the three newest write backs are forwarded in place of the RAM.
  // The meters are compared a cycle ahead, against the write backs they will meet.
  logic   wb_match_q;
  logic   hist1_match_q;
  logic   hist2_match_q;
  state_t current;
  logic   forwarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_match_q <= 1'b0;
      hist1_match_q <= 1'b0;
      hist2_match_q <= 1'b0;
    end else begin
      wb_match_q <= op4.valid && op4.meter == op3.meter;
      hist1_match_q <= wb_q.valid && wb_q.meter == op3.meter;
      hist2_match_q <= hist1_q.valid && hist1_q.meter == op3.meter;
    end
  end

  always_comb begin
    current   = state_rdata;
    forwarded = 1'b1;
    if (wb_match_q) begin
      current = wb_q.state;
    end else if (hist1_match_q) begin
      current = hist1_q.state;
    end else if (hist2_match_q) begin
      current = hist2_q.state;
    end else begin
      forwarded = 1'b0;
    end
  end

  // compute
  logic signed [SumW-1:0] committed;
  logic signed [SumW-1:0] excess;
  logic signed [SumW-1:0] frame_tokens;
  logic signed [SumW-1:0] committed_over;
  logic signed [SumW-1:0] excess_over;
  // a fill is kept only when it is below the bucket size, so its top bits are zero
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SumW-1:0] committed_fill;
  logic signed [SumW-1:0] excess_fill;
  logic signed [SumW-1:0] excess_spill;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [SumW-1:0] excess_spill_over;
  logic signed [SumW-1:0] committed_left;
  logic signed [SumW-1:0] excess_left;
  logic state_bad;
  state_t next_state;
  logic [1:0] color;
  logic discard;

  always_comb begin
    committed = SumW'(current.committed);
    excess = SumW'(current.excess);
    frame_tokens = SumW'({op4.bytes, FracW'(0)});

    // Each overflow is taken one below its value (x + ~room is x - room - 1, and the spill room
    // is stored one below), so that its sign bit alone tells a full bucket without a zero detect.
    committed_fill = committed + bounds4.cir;
    committed_over = committed + ~bounds4.committed_room;
    excess_fill = excess + bounds4.eir;
    excess_over = excess + ~bounds4.excess_room;
    excess_spill = excess + committed + bounds4.spill;
    excess_spill_over = excess + committed + bounds4.spill_room;
    committed_left = committed - frame_tokens;
    excess_left = excess - frame_tokens;

    state_bad = state_double && !forwarded;
    next_state = current;
    color = ColorRed;
    discard = 1'b0;

    unique case (op4.kind)
      OpRefresh: begin
        if (!cfg_bad4 && !state_bad) begin
          if (committed_over >= 0) begin
            next_state.committed = bounds4.cbs[TokW-1:0];
            if (!cfg4.coupling) begin
              next_state.excess = (excess_over >= 0) ? bounds4.ebs[TokW-1:0] : excess_fill[TokW-1:0];
            end else begin
              next_state.excess = (excess_spill_over >= 0) ? bounds4.ebs[TokW-1:0] :
                  excess_spill[TokW-1:0];
            end
          end else begin
            next_state.committed = committed_fill[TokW-1:0];
            next_state.excess = (excess_over >= 0) ? bounds4.ebs[TokW-1:0] : excess_fill[TokW-1:0];
          end
        end
      end
      OpFrame: begin
        if (cfg_bad4 || state_bad || current.mark_red) begin
          color = ColorRed;
        end else if (cfg4.color_aware && op4.yellow) begin
          color = (excess_left >= 0) ? ColorYellow : ColorRed;
        end else if (committed_left >= 0) begin
          color = ColorGreen;
        end else begin
          color = (excess_left >= 0) ? ColorYellow : ColorRed;
        end
        if (color == ColorGreen) begin
          next_state.committed = committed_left[TokW-1:0];
        end
        if (color == ColorYellow) begin
          next_state.excess = excess_left[TokW-1:0];
        end
        discard = color == ColorRed || (color == ColorYellow && cfg4.drop_yellow);
        if (discard && cfg4.mark_enable && !cfg_bad4) begin
          next_state.mark_red = 1'b1;
        end
      end
      OpRestart: begin
        next_state.committed = bounds4.cbs[TokW-1:0];
        next_state.excess = bounds4.ebs[TokW-1:0];
        next_state.mark_red = 1'b0;
      end
      OpClear: begin
        next_state.mark_red = 1'b0;
      end
      default: begin
      end
    endcase

    // an unreadable state restarts empty
    if (state_bad && op4.kind != OpRestart) begin
      next_state = '0;
    end
  end

  // the table reads the same state as the write back, without the refresh and frame arithmetic
  state_t table_state;

  always_comb begin
    table_state = current;
    if (op4.kind == OpRestart) begin
      table_state.committed = bounds4.cbs[TokW-1:0];
      table_state.excess = bounds4.ebs[TokW-1:0];
      table_state.mark_red = 1'b0;
    end else if (state_bad) begin
      table_state = '0;
    end else if (op4.kind == OpClear) begin
      table_state.mark_red = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_q <= '0;
      hist1_q <= '0;
      hist2_q <= '0;
      res_valid <= 1'b0;
      res_discard <= 1'b0;
    end else begin
      wb_q.valid <= op4.valid;
      wb_q.meter <= op4.meter;
      wb_q.state <= next_state;
      hist1_q <= wb_q;
      hist2_q <= hist1_q;
      res_valid <= op4.valid && op4.kind == OpFrame;
      res_discard <= discard;
    end
  end

  // table access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_sent_q <= 1'b0;
      table_cfg_written_q <= 1'b0;
      tbl_done <= 1'b0;
      tbl_error <= 1'b0;
      tbl_rdata <= '0;
    end else begin
      tbl_done  <= 1'b0;
      tbl_error <= 1'b0;
      // the request stays up until the cycle after the response
      if (!tbl_valid) begin
        table_sent_q <= 1'b0;
        table_cfg_written_q <= 1'b0;
      end else begin
        if (cfg_port_we && !walk) begin
          table_cfg_written_q <= 1'b1;
        end
        if (table_issue) begin
          table_sent_q <= 1'b1;
        end
      end
      // a write is stored whatever it injects, so only a read reports the word it found
      if (op4.valid && op4.kind != OpFrame && op4.kind != OpRefresh && op4.kind != OpScrub) begin
        tbl_done <= 1'b1;
        if (tbl_state) begin
          tbl_error <= state_bad && !tbl_write;
          tbl_rdata <= 128'(table_state);
        end else begin
          tbl_error <= cfg_bad4 && !tbl_write;
          tbl_rdata <= 128'(cfg4);
        end
      end
    end
  end

  // a configuration word left uncorrected cancels the scrub, the state is always written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_done   <= 1'b0;
      scrub_cancel <= 1'b0;
    end else begin
      scrub_done   <= op4.valid && op4.kind == OpScrub;
      scrub_cancel <= op4.valid && op4.kind == OpScrub && cfg_skipped4;
    end
  end

  // faults of the two RAMs, uncorrectable first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault <= '0;
    end else begin
      fault <= '0;
      fault.unit <= UnitPsfp;
      if (op4.valid && (state_bad || cfg_bad4)) begin
        fault.valid <= 1'b1;
        fault.fault_class <= FaultUncorrectable;
        fault.index <= {4'h5, 4'(state_bad), MeterW'(op4.meter)};
      end else if (op4.valid && ((state_single && !forwarded) || cfg_fixed4)) begin
        fault.valid <= 1'b1;
        fault.fault_class <= FaultCorrected;
        fault.index <= {4'h5, 4'(state_single && !forwarded), MeterW'(op4.meter)};
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !step[0] && !walk);
  assert property (@(posedge clk) disable iff (!rst_n) op2.valid |-> ##2 state_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) op0.valid |-> ##2 cfg_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(refresh_issue && req_valid));
  assert property (@(posedge clk) disable iff (!rst_n) op0.valid && op0.kind != OpRefresh |-> !step[0]);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_done |-> !table_issue);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_error |-> tbl_done);
  assert property (@(posedge clk) disable iff (!rst_n) scrub_valid && scrub_ready |-> !table_issue && !req_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      op4.valid && op4.kind inside {OpRestart, OpClear, OpRead} |-> table_state == next_state);
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_match_q == (wb_q.valid && wb_q.meter == op4.meter) &&
      hist1_match_q == (hist1_q.valid && hist1_q.meter == op4.meter) &&
      hist2_match_q == (hist2_q.valid && hist2_q.meter == op4.meter));

endmodule
