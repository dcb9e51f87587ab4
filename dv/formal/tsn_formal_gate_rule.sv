// Closed-gate rule of the start permits, written from the guard band and permit timing of the
// specification in a time base of its own, with no term taken from the permit unit.
module tsn_formal_gate_rule #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned GateLeftW = 16,
    parameter int unsigned RunW = 22,
    parameter int unsigned StageW = GateLeftW + 2,
    parameter int unsigned RiseW = 4,
    parameter int unsigned LeadW = 10,
    // checked line port, or every line port when past the last
    parameter int unsigned OnlyPort = tsn_pkg::num_ports(Cfg),
    // groups of properties a proof asserts and assumes: state, parts of the express estimate,
    // estimate of each MAC, fall, read stage, sum stage, fits stage, rule, hold state
    parameter logic [9:0] Prove = '1,
    parameter logic [9:0] Assume = '0,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg)
) (
    input logic clk,
    input logic rst_n,

    // inputs of the permit unit
    input logic [NP-1:0][      7:0]                         gate,
    input logic [NP-1:0][      7:0][         GateLeftW-1:0] gate_left,
    input logic [NP-1:0][      7:0][         GateLeftW-1:0] gate_opens,
    input logic [NP-1:0]                                    gate_hold,
    input logic [NP-1:0][      7:0]                         preempt,
    input logic [NP-1:0][LeadW-1:0]                         hold_lead,
    input logic [NP-1:0]                                    active,
    input logic [NP-1:0][      1:0]                         pending,
    input logic [NP-1:0][      1:0][   tsn_pkg::ClassW-1:0] pending_class,
    input logic [NP-1:0][      1:0][tsn_pkg::FrameLenW-1:0] pending_length,
    input logic [NP-1:0][      1:0]                         pending_ready,
    input logic [NP-1:0][      1:0]                         started,
    input logic [NP-1:0][      1:0]                         granted,
    input logic [NP-1:0][      1:0]                         revoke,

    // state of the permit unit, read only by the invariants that close the induction
    input logic [NP-1:0][      1:0][              RunW-1:0] run,
    input logic [NP-1:0][ RunW-1:0]                         line,
    input logic [NP-1:0][      1:0][tsn_pkg::FrameLenW-1:0] granted_length,
    input logic [NP-1:0][      1:0]                         owed,
    input logic [NP-1:0][RiseW-1:0]                         rise,
    input logic [NP-1:0]                                    cut_ok,
    input logic [NP-1:0][      7:0][         GateLeftW-1:0] left_ns,
    input logic [NP-1:0][      7:0][            StageW-1:0] left,
    input logic [NP-1:0][      1:0]                         pending_last,
    input logic [NP-1:0]                                    active_last,
    input logic [NP-1:0][      1:0][                   1:0] settle,
    input logic [NP-1:0][      1:0][            StageW-1:0] ahead_next,
    input logic [NP-1:0][      1:0][            StageW-1:0] need_next,
    input logic [NP-1:0][      1:0][            StageW-1:0] ahead_stage,
    input logic [NP-1:0][      1:0][            StageW-1:0] need_stage,
    input logic [NP-1:0][      1:0][            StageW-1:0] total_stage,
    input logic [NP-1:0][      1:0][            StageW-1:0] window_stage,
    input logic [NP-1:0][      1:0]                         fits_stage,
    input logic [NP-1:0][      7:0]                         gate_first,
    input logic [NP-1:0][      7:0]                         gate_delayed,
    input logic [NP-1:0][      7:0][         GateLeftW-1:0] opens_ns,
    input logic [NP-1:0][      7:0][            StageW-1:0] opens_stage,
    input logic [NP-1:0][LeadW-1:0]                         express_lead,
    input logic [NP-1:0][      4:0]                         linger,
    input logic [NP-1:0]                                    window_owed,
    input logic [NP-1:0][      5:0]                         stall
);

  import tsn_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NumXg = Cfg.num_xg;
  localparam int unsigned TimeW = 27;
  localparam int unsigned WideW = TimeW + 4;

  // One tick is 25 ps at 10G and 125 ps at 1G, so that a byte time and the shortest core cycle
  // are whole numbers of ticks.
  localparam int unsigned TickPsFast = 25;
  localparam int unsigned TickPsSlow = 125;
  localparam int unsigned BytePsFast = 800;
  localparam int unsigned BytePsSlow = 8000;
  localparam int unsigned CyclePs = 1875;

  // The wire drains by the shortest core cycle and a promise ages by a cycle longer than that of
  // 533 MHz (1.9 ns at 10G, 2.0 ns at 1G), so both errors shorten the time that is left.
  localparam int unsigned AgeTicksFast = 76;
  localparam int unsigned AgeTicksSlow = 16;

  localparam int unsigned HeadBytes = 8;
  localparam int unsigned GapBytes = 12;
  localparam int unsigned ResumeBytes = 24;
  localparam int unsigned FragBytes = 148;
  localparam int unsigned TailBytes = 80;
  localparam int unsigned FillFast = 96;
  localparam int unsigned FillSlow = 16;
  localparam int unsigned ReadSlackFast = 640;
  localparam int unsigned ReadSlackSlow = 64;
  localparam int unsigned RemainMaxBytes = 16383;
  localparam int unsigned RiseCycles = 8;
  localparam int unsigned StageFast = 15;
  localparam int unsigned StageSlow = 2;
  localparam int unsigned ExpressLagFast = 30;
  localparam int unsigned ExpressLagSlow = 4;
  localparam int unsigned LingerCycles = 16;
  localparam int unsigned ReleaseCycles = 32;
  localparam int unsigned AheadMax = 1 << (RunW - 8);
  localparam int unsigned NeedMax = 2 * ((1 << FrameLenW) - 1) + HeadBytes + GapBytes +
      ResumeBytes + HeadBytes + 255 + StageFast + ReadSlackFast;

  function automatic logic [TimeW-1:0] ticks(input int unsigned bytes, input int unsigned port);
    return TimeW'(bytes) * TimeW'(port < NumXg ? BytePsFast / TickPsFast : BytePsSlow / TickPsSlow);
  endfunction

  function automatic logic [TimeW-1:0] max2(input logic [TimeW-1:0] a, input logic [TimeW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [TimeW-1:0] min2(input logic [TimeW-1:0] a, input logic [TimeW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  for (genvar p = 0; p < NL; p++) begin : g_port
    if (OnlyPort >= NL || p == OnlyPort) begin : g_checked
      localparam int unsigned TickPs = (p < NumXg) ? TickPsFast : TickPsSlow;
      localparam logic [TimeW-1:0] Drain = TimeW'(CyclePs / TickPs);
      localparam logic [TimeW-1:0] Age = TimeW'((p < NumXg) ? AgeTicksFast : AgeTicksSlow);
      localparam logic [TimeW-1:0] TicksPerNs = TimeW'(1000 / TickPs);
      // the unit counts 1/256 byte times, 8 to a tick at 10G and 4 at 1G
      localparam int unsigned RunShift = (p < NumXg) ? 3 : 2;
      localparam int unsigned ReadSlack = (p < NumXg) ? ReadSlackFast : ReadSlackSlow;
      localparam int unsigned Stage = (p < NumXg) ? StageFast : StageSlow;
      localparam int unsigned Fill = (p < NumXg) ? FillFast : FillSlow;

      // promised open time of each class, at the MAC, for a permit leaving the core now
      logic [7:0][TimeW-1:0] promise_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          promise_q <= '0;
        end else begin
          for (int unsigned k = 0; k < 8; k++) begin
            promise_q[k] <= max2((promise_q[k] > Age) ? promise_q[k] - Age : '0,
                                 TimeW'(gate_left[p][k]) * TicksPerNs);
          end
        end
      end

      // permits not yet used, with the lengths they were given for
      logic [1:0] owed_q;
      logic [1:0][FrameLenW-1:0] length_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q   <= '0;
          length_q <= '0;
        end else begin
          for (int unsigned m = 0; m < 2; m++) begin
            if (granted[p][m]) begin
              owed_q[m]   <= 1'b1;
              length_q[m] <= pending_length[p][m];
            end else if (started[p][m] || revoke[p][m]) begin
              owed_q[m] <= 1'b0;
            end
          end
        end
      end

      // Hold ahead of an express window. The time to open is taken three cycles ahead of the
      // hold it asserts, and the gate state with it.
      logic [7:0] gate_first_q;
      logic [7:0] gate_second_q;
      logic [7:0][GateLeftW-1:0] opens_first_q;
      logic [7:0][StageW-1:0] opens_second_q;
      logic [LeadW-1:0] lead_q;
      logic window_lead;
      logic [4:0] after_lead_q;
      logic window_permit_q;
      logic held;
      logic [5:0] frozen_q;

      always_comb begin
        window_lead = 1'b0;
        for (int unsigned k = 0; k < 8; k++) begin
          if (!preempt[p][k] && !gate_second_q[k] && opens_second_q[k] <= StageW'(lead_q)) begin
            window_lead = 1'b1;
          end
        end
        held = gate_hold[p] || (active[p] && (window_lead || (after_lead_q != '0 && pending[p][0]) ||
            window_permit_q));
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gate_first_q <= '0;
          gate_second_q <= '0;
          opens_first_q <= '1;
          opens_second_q <= '1;
          lead_q <= '0;
          after_lead_q <= '0;
          window_permit_q <= 1'b0;
          frozen_q <= '0;
        end else begin
          gate_first_q  <= gate[p];
          gate_second_q <= gate_first_q;
          opens_first_q <= gate_opens[p];
          for (int unsigned k = 0; k < 8; k++) begin
            opens_second_q[k] <= (p < NumXg) ?
                StageW'(opens_first_q[k]) + StageW'(opens_first_q[k] >> 2) :
                StageW'(opens_first_q[k] >> 3);
          end
          begin
            logic [LeadW-1:0] lag;
            lag = LeadW'((p < NumXg) ? ExpressLagFast : ExpressLagSlow);
            lead_q <= (hold_lead[p] > lag) ? hold_lead[p] - lag : '0;
          end

          if (window_lead) begin
            after_lead_q <= 5'(LingerCycles);
          end else if (after_lead_q != '0) begin
            after_lead_q <= after_lead_q - 5'(1);
          end

          if (granted[p][0] && (window_lead || after_lead_q != '0)) begin
            window_permit_q <= 1'b1;
          end else if (started[p][0] || revoke[p][0]) begin
            window_permit_q <= 1'b0;
          end

          if (held) begin
            frozen_q <= 6'(ReleaseCycles);
          end else if (frozen_q != '0) begin
            frozen_q <= frozen_q - 6'(1);
          end
        end
      end

      // Wire time left of the frame each MAC started last, gap included, and of every frame
      // started on the line. A start event comes when the MAC merge takes the first word, so an
      // express frame can wait for the tail of the packer and encoder, and a preemptable frame
      // for the whole line and the fill of the look-ahead buffer.
      logic [1:0][TimeW-1:0] wire_q;
      logic [1:0][TimeW-1:0] wire_d;
      logic [TimeW-1:0] line_q;
      logic [TimeW-1:0] line_d;

      always_comb begin
        logic [TimeW-1:0] line_left;
        for (int unsigned m = 0; m < 2; m++) begin
          wire_d[m] = (wire_q[m] > Drain) ? wire_q[m] - Drain : '0;
        end
        line_left = (line_q > Drain) ? line_q - Drain : '0;

        // a held preemptable frame does not move until the release has reached the MAC merge
        if (frozen_q != '0) begin
          wire_d[1] = wire_q[1];
          line_left = line_q;
        end
        line_d = line_left;

        // an express start pushes the preemptable frame back by its own wire time and one resume
        if (started[p][0]) begin
          wire_d[0] = min2(line_left, ticks(TailBytes, p)) +
              ticks(int'(length_q[0]) + HeadBytes + GapBytes, p);
          line_d = min2(line_left + ticks(int'(length_q[0]) + HeadBytes + GapBytes, p) +
                            ((wire_q[1] != '0) ? ticks(ResumeBytes, p) : '0),
                        ticks(RemainMaxBytes, p));
          if (wire_q[1] != '0) begin
            wire_d[1] = min2(
              wire_d[1] + ticks(
                int'(length_q[0]) + HeadBytes + GapBytes + ResumeBytes, p
              ),
              ticks(
                RemainMaxBytes, p)
            );
          end
        end

        if (started[p][1]) begin
          wire_d[1] = min2(max2(line_d, ticks(Fill, p)) +
                               ticks(int'(length_q[1]) + HeadBytes + GapBytes, p),
                           ticks(RemainMaxBytes, p));
          line_d = wire_d[1];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wire_q <= '0;
          line_q <= '0;
        end else begin
          wire_q <= wire_d;
          line_q <= line_d;
        end
      end

      // fragment limit
      logic [RiseW-1:0] rise_q;
      logic rise_done;
      logic cut_q;
      logic limit;

      assign rise_done = rise_q == RiseW'(RiseCycles);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rise_q <= '0;
          cut_q  <= 1'b0;
        end else begin
          if (!active[p]) begin
            rise_q <= '0;
          end else if (!rise_done) begin
            rise_q <= rise_q + RiseW'(1);
          end
          if (started[p][1]) begin
            cut_q <= active[p] && rise_done;
          end
        end
      end

      assign limit = active[p] && rise_done && (cut_q || wire_q[1] == '0);

      // Latest end at the MAC of a frame permitted now. Sending every frame whole is always an
      // upper bound, so under the fragment limit the smaller of the two starts is taken.
      logic [1:0][TimeW-1:0] queued;
      logic [1:0][TimeW-1:0] start;
      logic [TimeW-1:0] cut_start;
      logic [1:0][TimeW-1:0] frame_time;
      logic [1:0][TimeW-1:0] frame_end;
      logic [1:0][TimeW-1:0] promised;
      logic [1:0] rule_open;
      logic [1:0] rule_end;

      always_comb begin
        for (int unsigned m = 0; m < 2; m++) begin
          queued[m] = '0;
          if (granted[p][1-m]) begin
            queued[m] = ticks(int'(pending_length[p][1-m]) + HeadBytes + GapBytes, p);
          end else if (owed_q[1-m]) begin
            queued[m] = ticks(int'(length_q[1-m]) + HeadBytes + GapBytes, p);
          end
        end

        begin
          logic [TimeW-1:0] whole;
          whole = max2(wire_q[0], wire_q[1]) + queued[0];
          cut_start = max2(
            wire_q[0],
            (queued[0] != '0) ? ticks(
              FragBytes, p
            ) : min2(
              wire_q[1], ticks(FragBytes, p))
          );
          start[0] = limit ? min2(whole, cut_start) : whole;
          start[1] = max2(max2(wire_q[0], wire_q[1]), active[p] ? ticks(Fill, p) : '0) +
              queued[1] + ((queued[1] != '0) ? ticks(ResumeBytes, p) : '0);
        end

        for (int unsigned m = 0; m < 2; m++) begin
          frame_time[m] = ticks(int'(pending_length[p][m]) + HeadBytes, p) +
              (pending_ready[p][m] ? '0 : ticks(ReadSlack, p));
          frame_end[m] = start[m] + frame_time[m];
          promised[m] = promise_q[pending_class[p][m]];
          rule_open[m] = !granted[p][m] || promised[m] > Age;
          rule_end[m] = !granted[p][m] || frame_end[m] + Age <= promised[m];
        end
      end

      // State of the unit against the model. Its remaining times cover the wire and its sampled
      // times left stay within the promises they were taken from.
      logic [1:0] run_covered;
      logic line_covered;
      logic [1:0] permit_same;
      logic limit_same;
      logic hold_same;
      logic [7:0] left_covered;

      always_comb begin
        for (int unsigned m = 0; m < 2; m++) begin
          run_covered[m] = (WideW'(wire_q[m]) << RunShift) <= WideW'(run[p][m]);
          permit_same[m] = owed_q[m] == owed[p][m] && length_q[m] == granted_length[p][m];
        end
        line_covered = (WideW'(line_q) << RunShift) <= WideW'(line[p]);
        limit_same = rise_q == rise[p] && cut_q == cut_ok[p];
        hold_same = gate_first_q == gate_first[p] && gate_second_q == gate_delayed[p] &&
            opens_first_q == opens_ns[p] && opens_second_q == opens_stage[p] &&
            lead_q == express_lead[p] && after_lead_q == linger[p] &&
            window_permit_q == window_owed[p] && frozen_q == stall[p];
        for (int unsigned k = 0; k < 8; k++) begin
          left_covered[k] = TimeW'(left_ns[p][k]) * TicksPerNs <= promise_q[k] + Age &&
              ticks(int'(left[p][k]), p) <= promise_q[k] + 2 * Age;
        end
      end

      // The express estimate of the unit splits into its latest start and its narrow terms, with
      // the other MAC's permit in the latter unless the unit applies the fragment limit.
      logic limit_unit;
      logic [1:0] express_part;

      always_comb begin
        limit_unit = active[p] && rise[p] == RiseW'(RiseCycles) && (cut_ok[p] || run[p][1] == '0);
        express_part[0] = granted[p][1] || ticks(int'(ahead_next[p][0]), p) >=
            (limit_unit ? cut_start : max2(wire_q[0], wire_q[1]));
        express_part[1] = !pending[p][0] || granted[p][1] || ticks(int'(need_next[p][0]), p) >=
            frame_time[0] + ticks(Stage, p) + (limit_unit ? '0 : queued[0]);
      end

      // Stages of the guard band. While no start, permit, new head or status change has come
      // since a stage took its inputs, it still covers the latest end of the waiting frame plus
      // the stage term, and its time left stays within the promise aged by the cycles since.
      logic [1:0] quiet;
      logic [1:0][TimeW-1:0] frame_end_q;
      logic [1:0] stage_above;
      logic [1:0] end_falls;
      logic [1:0] stage_bounded;
      logic [1:0] stage_read;
      logic [1:0] stage_sum;
      logic [1:0] stage_fits;

      always_comb begin
        for (int unsigned m = 0; m < 2; m++) begin
          logic [TimeW-1:0] latest;
          quiet[m] = pending[p][m] && pending_last[p][m] && !granted[p][1-m] &&
              active[p] == active_last[p];
          latest = frame_end[m] + ticks(Stage, p);
          stage_above[m] = !pending[p][m] || granted[p][1-m] ||
              ticks(int'(ahead_next[p][m]) + int'(need_next[p][m]), p) >= latest;
          end_falls[m] = !quiet[m] || settle[p][m] > 2'd2 || frame_end[m] <= frame_end_q[m];
          stage_bounded[m] = ahead_stage[p][m] <= StageW'(AheadMax) &&
              need_stage[p][m] <= StageW'(NeedMax);
          stage_read[m] = !quiet[m] || settle[p][m] > 2'd2 ||
              ticks(int'(ahead_stage[p][m]) + int'(need_stage[p][m]), p) >= latest;
          stage_sum[m] = !quiet[m] || settle[p][m] > 2'd1 ||
              (ticks(int'(total_stage[p][m]), p) >= latest &&
               ticks(int'(window_stage[p][m]), p) <= promised[m] + 3 * Age);
          stage_fits[m] = !quiet[m] || settle[p][m] != '0 || !fits_stage[p][m] ||
              latest <= promised[m] + 4 * Age;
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
      logic [9:0][9:0] group;

      always_comb begin
        group = '1;
        group[0][0] = limit_same && line_covered;
        group[0][9:2] = left_covered;
        group[9][0] = hold_same;
        for (int unsigned m = 0; m < 2; m++) begin
          group[0][1]   = group[0][1] && run_covered[m] && permit_same[m] && stage_bounded[m];
          group[1][m]   = express_part[m];
          group[2+m][0] = stage_above[m];
          group[4][m]   = end_falls[m];
          group[5][m]   = stage_read[m];
          group[6][m]   = stage_sum[m];
          group[7][m]   = stage_fits[m];
          group[8][m]   = rule_open[m] && rule_end[m];
        end
      end

      always_comb begin
        if (rst_n) begin
          for (int unsigned g = 0; g < 10; g++) begin
            if (Prove[g]) begin
              assert (group[g] == '1);
            end else if (Assume[g]) begin
              assume (group[g] == '1);
            end
          end
        end
      end
`else
      assert property (@(posedge clk) disable iff (!rst_n) limit_same);
      assert property (@(posedge clk) disable iff (!rst_n) hold_same);
      assert property (@(posedge clk) disable iff (!rst_n) line_covered);
      for (genvar k = 0; k < 8; k++) begin : g_class
        assert property (@(posedge clk) disable iff (!rst_n) left_covered[k]);
      end
      for (genvar m = 0; m < 2; m++) begin : g_mac
        assert property (@(posedge clk) disable iff (!rst_n) run_covered[m]);
        assert property (@(posedge clk) disable iff (!rst_n) permit_same[m]);
        assert property (@(posedge clk) disable iff (!rst_n) stage_bounded[m]);
        assert property (@(posedge clk) disable iff (!rst_n) express_part[m]);
        assert property (@(posedge clk) disable iff (!rst_n) stage_above[m]);
        assert property (@(posedge clk) disable iff (!rst_n) end_falls[m]);
        assert property (@(posedge clk) disable iff (!rst_n) stage_read[m]);
        assert property (@(posedge clk) disable iff (!rst_n) stage_sum[m]);
        assert property (@(posedge clk) disable iff (!rst_n) stage_fits[m]);
        assert property (@(posedge clk) disable iff (!rst_n) rule_open[m]);
        assert property (@(posedge clk) disable iff (!rst_n) rule_end[m]);
      end
`endif
    end
  end

endmodule
