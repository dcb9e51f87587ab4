// Closed-gate rule at the line port MACs. The gate of a class is taken to stay open for as long as
// some earlier gate_left promised, aged by the real core cycle. A permitted frame must end at the
// MAC within that promise when it starts as late as the frames ahead of it, its preamble and its
// read path allow.
module tsn_egress_permit_check #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned GateLeftW = 16,
    parameter int unsigned RunW = 22,
    parameter int unsigned StageW = GateLeftW + 2,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input logic [NP-1:0][7:0][GateLeftW-1:0] gate_left,
    input logic [NP-1:0]                     active,

    input logic [NP-1:0][1:0][   tsn_pkg::ClassW-1:0] pending_class,
    input logic [NP-1:0][1:0][tsn_pkg::FrameLenW-1:0] pending_length,
    input logic [NP-1:0][1:0]                         pending_ready,
    input logic [NP-1:0][1:0]                         started,
    input logic [NP-1:0][1:0]                         granted,
    input logic [NP-1:0][1:0]                         revoke,

    // remaining wire time the permit unit keeps, and the lengths it took with its permits
    input logic [NP-1:0][1:0][              RunW-1:0] run,
    input logic [NP-1:0][1:0][tsn_pkg::FrameLenW-1:0] granted_length,
    input logic [NP-1:0][1:0]                         owed,

    // pipeline of the guard band, in byte times of the port
    input logic [NP-1:0][1:0]                pending,
    input logic [NP-1:0][1:0]                pending_last,
    input logic [NP-1:0]                     active_last,
    input logic [NP-1:0][1:0][          1:0] settle,
    input logic [NP-1:0][7:0][GateLeftW-1:0] left_ns,
    input logic [NP-1:0][7:0][   StageW-1:0] left,
    input logic [NP-1:0][1:0][   StageW-1:0] ahead_next,
    input logic [NP-1:0][1:0][   StageW-1:0] need_next,
    input logic [NP-1:0][1:0][   StageW-1:0] ahead_stage,
    input logic [NP-1:0][1:0][   StageW-1:0] need_stage,
    input logic [NP-1:0][1:0][   StageW-1:0] total_stage,
    input logic [NP-1:0][1:0][   StageW-1:0] window_stage,
    input logic [NP-1:0][1:0]                fits_stage
);

  import tsn_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NumXg = Cfg.num_xg;
  localparam int unsigned UnitW = (GateLeftW + 11 > RunW + 2) ? GateLeftW + 11 : RunW + 2;
  localparam int unsigned ByteW = UnitW - 8;

  // Time is counted in 1/256 byte times of the port. A promise ages by one core cycle of
  // 1.876 ns rounded up, and a frame on the wire drains by the 1.875 ns the estimate assumes, so
  // both errors shorten the time left.
  localparam int unsigned AgeFast = 601;
  localparam int unsigned AgeSlow = 61;
  localparam int unsigned DrainFast = 600;
  localparam int unsigned DrainSlow = 60;

  localparam int unsigned HeadBytes = 8;
  localparam int unsigned GapBytes = 12;
  localparam int unsigned ResumeBytes = 24;
  localparam int unsigned FragBytes = 148;
  localparam int unsigned ReadSlackFast = 640;
  localparam int unsigned ReadSlackSlow = 64;
  localparam int unsigned StageFast = 15;
  localparam int unsigned StageSlow = 2;
  localparam int unsigned FrameMax = (1 << FrameLenW) - 1;
  localparam int unsigned AheadMax = 1 << (RunW - 8);
  localparam int unsigned NeedMax = 2 * FrameMax + HeadBytes + GapBytes + ResumeBytes + HeadBytes +
      255 + StageFast + ReadSlackFast;

  function automatic logic [UnitW-1:0] to_units(input logic [ByteW-1:0] bytes);
    return UnitW'(bytes) << 8;
  endfunction

  // whole byte times in a time left, rounded down
  function automatic logic [UnitW-1:0] from_ns(input logic [GateLeftW-1:0] ns,
                                               input int unsigned port);
    if (port < NumXg) begin
      return to_units(ByteW'(ns) + ByteW'(ns >> 2));
    end
    return to_units(ByteW'(ns >> 3));
  endfunction

  function automatic logic [UnitW-1:0] age(input int unsigned port);
    return UnitW'(port < NumXg ? AgeFast : AgeSlow);
  endfunction

  function automatic logic [UnitW-1:0] drain(input int unsigned port);
    return UnitW'(port < NumXg ? DrainFast : DrainSlow);
  endfunction

  function automatic logic [ByteW-1:0] read_slack(input int unsigned port);
    return ByteW'(port < NumXg ? ReadSlackFast : ReadSlackSlow);
  endfunction

  function automatic logic [ByteW-1:0] stage(input int unsigned port);
    return ByteW'(port < NumXg ? StageFast : StageSlow);
  endfunction

  function automatic logic [UnitW-1:0] min2(input logic [UnitW-1:0] a, input logic [UnitW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [UnitW-1:0] max2(input logic [UnitW-1:0] a, input logic [UnitW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // promised open time of every class
  logic [NL-1:0][7:0][UnitW-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NL; p++) begin
        for (int unsigned k = 0; k < 8; k++) begin
          open_q[p][k] <= max2((open_q[p][k] > age(p)) ? open_q[p][k] - age(p) : '0,
                               from_ns(gate_left[p][k], p));
        end
      end
    end
  end

  // frames on the wire, from their start events
  logic [NL-1:0][1:0][UnitW-1:0] busy_q;
  logic [NL-1:0][1:0][UnitW-1:0] busy_d;
  logic [NL-1:0][1:0][FrameLenW-1:0] length_q;
  logic [NL-1:0][1:0] owed_q;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        busy_d[p][m] = (busy_q[p][m] > drain(p)) ? busy_q[p][m] - drain(p) : '0;
        if (started[p][m]) begin
          busy_d[p][m] = to_units(ByteW'(length_q[p][m]) + ByteW'(HeadBytes + GapBytes));
        end
        // An express frame that starts during a preemptable frame can delay its remainder, with
        // or without active preemption, since the MAC merge sees the status first. The estimate
        // may stop at 16,383 bytes, which is above the real remainder of a preemptable frame
        // with an express frame in front of it.
        if (m == 1 && started[p][0] && busy_q[p][1] != '0) begin
          busy_d[p][m] = min2(
            busy_d[p][m] + to_units(
              ByteW'(length_q[p][0]) + ByteW'(HeadBytes + GapBytes + ResumeBytes)
            ),
            (UnitW'(1) << RunW) - UnitW'(1)
          );
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= '0;
      length_q <= '0;
      owed_q   <= '0;
    end else begin
      busy_q <= busy_d;
      for (int unsigned p = 0; p < NL; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          if (granted[p][m]) begin
            length_q[p][m] <= pending_length[p][m];
            owed_q[p][m]   <= 1'b1;
          end else if (started[p][m] || revoke[p][m]) begin
            owed_q[p][m] <= 1'b0;
          end
        end
      end
    end
  end

  // Latest end of a frame permitted now, in whole byte times from the cycle its permit leaves the
  // core. A frame of the other MAC that is permitted and not yet started can go first, after the
  // frames on the wire. An express frame waits at most one fragment of a preemptable frame under
  // active preemption, and an express frame ahead of a preemptable frame in progress adds its
  // resume overhead.
  logic [NL-1:0][1:0][ByteW-1:0] frame_end;
  logic [NL-1:0][1:0][ByteW-1:0] window;
  logic [NL-1:0][1:0] fits_window;
  logic [NL-1:0][1:0] same_run;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        logic [UnitW-1:0] ahead;
        logic [UnitW-1:0] own;
        logic [UnitW-1:0] queued;
        logic [UnitW-1:0] open;
        queued = '0;
        if (granted[p][1-m]) begin
          queued = to_units(ByteW'(pending_length[p][1-m]) + ByteW'(HeadBytes + GapBytes));
        end else if (owed_q[p][1-m]) begin
          queued = to_units(ByteW'(length_q[p][1-m]) + ByteW'(HeadBytes + GapBytes));
        end
        own = busy_q[p][m];
        if (m == 1 && active[p] && own != '0 && queued != '0) begin
          own = own + to_units(ByteW'(ResumeBytes));
        end
        if (m == 0 && active[p]) begin
          ahead = max2(own, min2(busy_q[p][1] + queued, to_units(ByteW'(FragBytes))));
        end else begin
          ahead = max2(own, busy_q[p][1-m]) + queued;
        end
        frame_end[p][m] = ahead[UnitW-1:8] + ByteW'(ahead[7:0] != '0) +
            ByteW'(pending_length[p][m]) + ByteW'(HeadBytes) +
            (pending_ready[p][m] ? '0 : read_slack(p));
        open = (open_q[p][pending_class[p][m]] > age(p)) ? open_q[p][pending_class[p][m]] - age(p) :
            '0;
        window[p][m] = ByteW'(open >> 8);
        fits_window[p][m] = frame_end[p][m] <= window[p][m];
        same_run[p][m] = busy_q[p][m] == UnitW'(run[p][m]) &&
            length_q[p][m] == granted_length[p][m] && owed_q[p][m] == owed[p][m];
      end
    end
  end

  // Remaining times never wrap. The preemptable one falls by at most one drain outside its own
  // start and stays inside the unit's range, and the express one stays below one longest frame.
  logic [NL-1:0] run_bounded;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      run_bounded[p] = (started[p][1] || busy_d[p][1] + drain(p) >= busy_q[p][1]) && busy_d[p][1] <
          (UnitW'(1) << RunW) && busy_q[p][0] <= to_units(ByteW'(FrameMax + HeadBytes + GapBytes));
    end
  end

  // The guard band reads the frame and the times left a few cycles late. While no start event,
  // permit, head frame or status change has come since, its stages stay above the latest end
  // counted here, and each time left stays below the promise aged by the cycles it took.
  logic [NL-1:0][1:0][ByteW-1:0] frame_end_q;
  logic [NL-1:0][1:0] stage_bounded;
  logic [NL-1:0][1:0] stage_above;
  logic [NL-1:0][1:0] end_falls;
  logic [NL-1:0][7:0] left_promised;
  logic [NL-1:0][1:0] quiet;
  logic [NL-1:0][1:0] stage_read;
  logic [NL-1:0][1:0] stage_sum;
  logic [NL-1:0][1:0] stage_fits;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        left_promised[p][k] = open_q[p][k] <= from_ns('1, p) && open_q[p][k] >=
            from_ns(left_ns[p][k], p) && to_units(ByteW'(left[p][k])) <= open_q[p][k] + age(p);
      end
      for (int unsigned m = 0; m < 2; m++) begin
        stage_bounded[p][m] = ahead_stage[p][m] <= StageW'(AheadMax) &&
            need_stage[p][m] <= StageW'(NeedMax) &&
            total_stage[p][m] <= StageW'(AheadMax + NeedMax);
      end
      for (int unsigned m = 0; m < 2; m++) begin
        logic [ByteW-1:0] latest;
        logic [UnitW-1:0] promised;
        quiet[p][m] = pending[p][m] && pending_last[p][m] && !granted[p][1-m] &&
            active[p] == active_last[p];
        latest = frame_end[p][m] + stage(p);
        promised = open_q[p][pending_class[p][m]];
        stage_above[p][m] = !pending[p][m] || granted[p][1-m] ||
            ByteW'(ahead_next[p][m]) + ByteW'(need_next[p][m]) >= latest;
        end_falls[p][m] = !quiet[p][m] || settle[p][m] > 2'd2 || frame_end[p][m] <= frame_end_q[p][m];
        stage_read[p][m] = !quiet[p][m] || settle[p][m] > 2'd2 ||
            ByteW'(ahead_stage[p][m]) + ByteW'(need_stage[p][m]) >= latest;
        stage_sum[p][m] = !quiet[p][m] || settle[p][m] > 2'd1 ||
            (ByteW'(total_stage[p][m]) >= latest &&
             to_units(ByteW'(window_stage[p][m])) <= promised + 2 * age(p));
        stage_fits[p][m] = !quiet[p][m] || settle[p][m] != '0 || !fits_stage[p][m] ||
            to_units(latest) <= promised + 3 * age(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_end_q <= '0;
    end else begin
      frame_end_q <= frame_end;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      for (int unsigned p = 0; p < NL; p++) begin
        assert (run_bounded[p]);
        for (int unsigned k = 0; k < 8; k++) begin
          assert (left_promised[p][k]);
        end
        for (int unsigned m = 0; m < 2; m++) begin
          assert (same_run[p][m]);
          assert (stage_bounded[p][m]);
          assert (stage_above[p][m]);
          assert (end_falls[p][m]);
          assert (stage_read[p][m]);
          assert (stage_sum[p][m]);
          assert (stage_fits[p][m]);
          if (granted[p][m]) begin
            assert (fits_window[p][m]);
          end
        end
      end
    end
  end
`else
  for (genvar p = 0; p < NL; p++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) run_bounded[p]);
    for (genvar k = 0; k < 8; k++) begin : g_class
      assert property (@(posedge clk) disable iff (!rst_n) left_promised[p][k]);
    end
    for (genvar m = 0; m < 2; m++) begin : g_mac
      assert property (@(posedge clk) disable iff (!rst_n) same_run[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) stage_bounded[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) stage_above[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) end_falls[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) stage_read[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) stage_sum[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) stage_fits[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) granted[p][m] |-> fits_window[p][m]);
    end
  end
`endif

endmodule
