module tsn_egress_permit #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned GateLeftW = 16,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned MarginW = 8,
    localparam int unsigned LeadW = 10
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // gate engine, registered by the caller except for the times
    input logic [NP-1:0][7:0]                gate,
    // gate states as sent to the MACs
    input logic [NP-1:0][7:0]                gate_mii,
    input logic [NP-1:0][7:0][GateLeftW-1:0] gate_left,
    input logic [NP-1:0][7:0][GateLeftW-1:0] gate_opens,
    input logic [NP-1:0]                     gate_hold,
    input logic [NP-1:0][7:0]                preempt,
    input logic [NP-1:0]                     active,
    input logic [NP-1:0]                     pre_sending,

    // configuration per port, in byte times
    input logic [NP-1:0][MarginW-1:0] margin,
    input logic [NP-1:0][  LeadW-1:0] hold_lead,

    // head of each tx fifo shadow
    input logic [NP-1:0][1:0]                         pending,
    input logic [NP-1:0][1:0][   tsn_pkg::ClassW-1:0] pending_class,
    input logic [NP-1:0][1:0][tsn_pkg::FrameLenW-1:0] pending_length,
    input logic [NP-1:0][1:0]                         pending_ready,
    input logic [NP-1:0][1:0]                         started,
    input logic [NP-1:0][1:0]                         granted,

    // unused permits dropped by a flush or the end of a recovery, so no start follows
    input logic [NP-1:0][1:0] revoke,

    output logic [NP-1:0][1:0] fits,
    output logic [NP-1:0][7:0] opens_soon,
    output logic [NP-1:0]      hold,
    output logic [NP-1:0]      pre_open
);

  import tsn_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NumXg = Cfg.num_xg;
  localparam int unsigned ByteW = GateLeftW + 2;
  localparam int unsigned FracW = 8;
  localparam int unsigned RunW = 14 + FracW;
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = 2;
  localparam logic [RunW-1:0] RunMax = '1;

  // cycles of active preemption before a preemptable frame counts as one fragment, longer than a
  // start event takes beyond the status to reach the core
  localparam int unsigned RiseCycles = 8;
  localparam int unsigned RiseW = 4;

  // byte times per core cycle with 8 fraction bits, rounded down so that a remaining time is
  // never underestimated
  localparam logic [RunW-1:0] RateFast = RunW'(600);
  localparam logic [RunW-1:0] RateSlow = RunW'(60);
  localparam logic [RunW-1:0] RateHost = RunW'(32 << FracW);

  // preamble and start delimiter ahead of the frame, plus the gap behind it
  localparam int unsigned HeadBytes = 8;
  localparam int unsigned GapBytes = 12;

  // a resumed fragment adds its own preamble, fragment count, mcrc and gap
  localparam int unsigned ResumeBytes = 24;

  // express frames wait for the next fragment boundary of a preemptable frame
  localparam int unsigned FragBytes = 148;

  // The MAC merge takes the first word of a frame while the words ahead of it are still in its
  // packer and encoder, and it starts a preemptable frame under active preemption only once its
  // look-ahead buffer has filled. Both delays follow the start event, in byte times.
  localparam int unsigned TailBytes = 80;
  localparam int unsigned FillFast = 96;
  localparam int unsigned FillSlow = 16;

  // the check sees gate_left about six core cycles before the permit reaches the crossing
  localparam int unsigned StageFast = 15;
  localparam int unsigned StageSlow = 2;

  // start delay of a frame whose first two cells are not yet written
  localparam int unsigned ReadSlackFast = 640;
  localparam int unsigned ReadSlackSlow = 64;

  localparam int unsigned SelectLeadNs = 1024;

  // cycles that hold outlasts an express window's lead while its frame waits for the permit,
  // longer than the permit takes after the gate opens
  localparam int unsigned LingerCycles = 16;
  localparam int unsigned LingerW = 5;

  // cycles that a release of hold takes to reach the MAC merge, rounded up
  localparam int unsigned ReleaseCycles = 32;
  localparam int unsigned ReleaseW = 6;

  // permit delay from the open of an express window to its first byte at the MII, less the
  // delay of hold to the MAC merge, in byte times
  localparam int unsigned ExpressLagFast = 30;
  localparam int unsigned ExpressLagSlow = 4;

  function automatic logic [ByteW-1:0] to_bytes(input logic [GateLeftW-1:0] ns,
                                                input int unsigned port);
    if (port < NumXg || port >= NL) begin
      return ByteW'(ns) + ByteW'(ns >> 2);
    end
    return ByteW'(ns >> 3);
  endfunction

  function automatic logic [RunW-1:0] rate_of(input int unsigned port);
    if (port >= NL) begin
      return RateHost;
    end
    return (port < NumXg) ? RateFast : RateSlow;
  endfunction

  function automatic logic [RunW-1:0] fill_of(input int unsigned port);
    return RunW'((port < NumXg || port >= NL) ? FillFast : FillSlow) << FracW;
  endfunction

  // time left and time to open in byte times
  logic [NP-1:0][7:0][GateLeftW-1:0] left_ns_q;
  logic [NP-1:0][7:0][GateLeftW-1:0] opens_ns_q;
  logic [NP-1:0][7:0][ByteW-1:0] left_q;
  logic [NP-1:0][7:0][ByteW-1:0] opens_q;
  logic [NP-1:0][7:0] gate_ns_q;
  logic [NP-1:0][7:0] gate_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_ns_q <= '0;
      opens_ns_q <= '1;
      left_q <= '0;
      opens_q <= '1;
      opens_soon <= '0;
      gate_ns_q <= '0;
      gate_bytes_q <= '0;
    end else begin
      left_ns_q <= gate_left;
      opens_ns_q <= gate_opens;
      gate_ns_q <= gate;
      gate_bytes_q <= gate_ns_q;
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned k = 0; k < 8; k++) begin
          left_q[p][k] <= to_bytes(left_ns_q[p][k], p);
          opens_q[p][k] <= to_bytes(opens_ns_q[p][k], p);
          opens_soon[p][k] <= (opens_ns_q[p][k] <= GateLeftW'(SelectLeadNs));
        end
      end
    end
  end

  logic [NP-1:0][ReleaseW-1:0] stall_q;

  // frames on the wire: remaining byte times until each MAC may start again, and until the line
  // is free of every frame whose start event has come
  logic [NP-1:0][1:0][RunW-1:0] run_q;
  logic [NP-1:0][RunW-1:0] line_q;
  logic [NP-1:0][1:0][FrameLenW-1:0] granted_length_q;
  logic [NP-1:0][ClassW-1:0] granted_class_q;
  logic [NP-1:0][ClassW-1:0] sending_class_q;
  logic [NP-1:0][1:0][RunW-1:0] run_d;
  logic [NP-1:0][RunW-1:0] line_d;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      logic [1:0][RunW-1:0] frame_time;
      logic [RunW-1:0] line_left;
      logic [RunW-1:0] tail;
      logic [RunW-1:0] ahead;
      logic [RunW:0] sum;
      for (int unsigned m = 0; m < 2; m++) begin
        frame_time[m] = (RunW'(granted_length_q[p][m]) + RunW'(HeadBytes + GapBytes)) << FracW;
        run_d[p][m] = (run_q[p][m] > rate_of(p)) ? run_q[p][m] - rate_of(p) : '0;
      end
      line_left = (line_q[p] > rate_of(p)) ? line_q[p] - rate_of(p) : '0;
      ahead = '0;
      sum = '0;

      // a held preemptable frame does not move
      if (stall_q[p] != '0) begin
        run_d[p][1] = run_q[p][1];
        line_left   = line_q[p];
      end
      line_d[p] = line_left;

      // An express frame leaves behind what the MAC merge has already passed on, at most the
      // tail of its packer and encoder. It pushes the rest of a preemptable frame back,
      // whatever the preemption status, because the status reaches the core later than the MAC
      // merge acts on it. Each push adds 24 bytes that the wire does not take, so the sums
      // saturate, and the ceiling is far above the real remainder of any preemptable frame.
      tail = (line_left > RunW'(TailBytes << FracW)) ? RunW'(TailBytes << FracW) : line_left;
      if (started[p][0]) begin
        run_d[p][0] = tail + frame_time[0];
        sum = {1'b0, line_left} + {1'b0, frame_time[0]} +
            ((run_q[p][1] != '0) ? (RunW + 1)'(ResumeBytes << FracW) : '0);
        line_d[p] = sum[RunW] ? RunMax : sum[RunW-1:0];
        if (run_q[p][1] != '0) begin
          sum = {1'b0, run_d[p][1]} + {1'b0, frame_time[0]} + (RunW + 1)'(ResumeBytes << FracW);
          run_d[p][1] = sum[RunW] ? RunMax : sum[RunW-1:0];
        end
      end

      // A preemptable frame follows everything on the line, and at least the fill of the
      // look-ahead buffer.
      if (started[p][1]) begin
        ahead = (line_d[p] > fill_of(p)) ? line_d[p] : fill_of(p);
        sum = {1'b0, ahead} + {1'b0, frame_time[1]};
        run_d[p][1] = sum[RunW] ? RunMax : sum[RunW-1:0];
        line_d[p] = run_d[p][1];
      end
    end
  end

  // preemption active long enough to count on, and whether the preemptable frame in
  // transmission started under it
  logic [NP-1:0] active_last_q;
  logic [NP-1:0][RiseW-1:0] rise_q;
  logic [NP-1:0] rise_done;
  logic [NP-1:0] cut_ok_q;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      rise_done[p] = rise_q[p] == RiseW'(RiseCycles);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_last_q <= '0;
      rise_q <= '0;
      cut_ok_q <= '0;
    end else begin
      active_last_q <= active;
      for (int unsigned p = 0; p < NP; p++) begin
        if (!active[p]) begin
          rise_q[p] <= '0;
        end else if (!rise_done[p]) begin
          rise_q[p] <= rise_q[p] + RiseW'(1);
        end
        if (started[p][1]) begin
          cut_ok_q[p] <= active[p] && rise_done[p];
        end
      end
    end
  end

  // permitted frames whose start has not been reported
  logic [NP-1:0][1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      line_q <= '0;
      owed_q <= '0;
      granted_length_q <= '0;
      granted_class_q <= '0;
      sending_class_q <= '0;
    end else begin
      run_q <= run_d;
      line_q <= line_d;
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          if (granted[p][m]) begin
            granted_length_q[p][m] <= pending_length[p][m];
            owed_q[p][m] <= 1'b1;
          end else if (started[p][m] || revoke[p][m]) begin
            owed_q[p][m] <= 1'b0;
          end
        end
        if (granted[p][1]) begin
          granted_class_q[p] <= pending_class[p][1];
        end
        if (started[p][1]) begin
          sending_class_q[p] <= granted_class_q[p];
        end
      end
    end
  end

  // guard band: latest start plus the frame and margin against the time left in its window
  logic [NP-1:0][1:0][ByteW-1:0] ahead_q;
  logic [NP-1:0][1:0][ByteW-1:0] need_q;
  logic [NP-1:0][1:0][ClassW-1:0] class_q;
  logic [NP-1:0][1:0][ByteW-1:0] total_q;
  logic [NP-1:0][1:0][ByteW-1:0] window_q;
  logic [NP-1:0][1:0] fits_q;

  logic [NP-1:0][1:0][ByteW-1:0] ahead_d;
  logic [NP-1:0][1:0][ByteW-1:0] need_d;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        logic [ RunW-1:0] own;
        logic [ RunW-1:0] other;
        logic [ByteW-1:0] queued;
        own = run_q[p][m];
        other = run_q[p][1-m];
        queued = '0;
        if (m == 0 && active[p] && rise_done[p] && (cut_ok_q[p] || run_q[p][1] == '0)) begin
          if (other > RunW'(FragBytes << FracW) || owed_q[p][1]) begin
            other = RunW'(FragBytes << FracW);
          end
        end else if (owed_q[p][1-m]) begin
          queued = ByteW'(granted_length_q[p][1-m]) + ByteW'(HeadBytes + GapBytes);
          if (m == 1) begin
            queued = queued + ByteW'(ResumeBytes);
          end
        end
        if (other > own) begin
          own = other;
        end
        if (m == 1 && active[p] && fill_of(p) > own) begin
          own = fill_of(p);
        end
        // round the fraction up
        ahead_d[p][m] = ByteW'(own >> FracW) + ByteW'(own[FracW-1:0] != '0);

        // the other frame permitted ahead goes in with the narrow terms
        need_d[p][m] = ByteW'(pending_length[p][m]) + ByteW'(HeadBytes) + ByteW'(margin[p]) +
            queued;
        if (p < NumXg || p >= NL) begin
          need_d[p][m] = need_d[p][m] + ByteW'(StageFast) +
              (pending_ready[p][m] ? '0 : ByteW'(ReadSlackFast));
        end else begin
          need_d[p][m] = need_d[p][m] + ByteW'(StageSlow) +
              (pending_ready[p][m] ? '0 : ByteW'(ReadSlackSlow));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q  <= '0;
      need_q   <= '0;
      class_q  <= '0;
      total_q  <= '0;
      window_q <= '0;
      fits_q   <= '0;
    end else begin
      ahead_q <= ahead_d;
      need_q  <= need_d;
      class_q <= pending_class;
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          total_q[p][m]  <= ahead_q[p][m] + need_q[p][m];
          window_q[p][m] <= left_q[p][class_q[p][m]];
          fits_q[p][m]   <= (total_q[p][m] <= window_q[p][m]);
        end
      end
    end
  end

  // the result is used only once it was computed from the current head and start events
  logic [NP-1:0][1:0] pending_q;
  logic [NP-1:0][1:0][SettleW-1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      for (int unsigned p = 0; p < NP; p++) begin
        settle_q[p] <= {2{SettleW'(SettleCycles)}};
      end
    end else begin
      pending_q <= pending;
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          if (started[p] != '0 || granted[p] != '0 || (pending[p][m] && !pending_q[p][m]) ||
              active[p] != active_last_q[p]) begin
            settle_q[p][m] <= SettleW'(SettleCycles);
          end else if (settle_q[p][m] != '0) begin
            settle_q[p][m] <= settle_q[p][m] - SettleW'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        fits[p][m] = fits_q[p][m] && (settle_q[p][m] == '0) && (started[p] == '0) &&
            !(pending[p][m] && !pending_q[p][m]) && (active[p] == active_last_q[p]);
      end

      // The express MAC wins when both could be permitted in one cycle, because neither result
      // counts the other permit yet.
      fits[p][1] = fits[p][1] && !(pending[p][0] && fits[p][0]);
    end
  end

  // hold ahead of an express window, and ahead of the close of the preemptable class in
  // transmission when its remainder would not end before it; the gate states are delayed to
  // match the times
  logic [NP-1:0] hold_d;
  logic [NP-1:0] stall_d;
  logic [NP-1:0] express_soon;
  logic [NP-1:0][LingerW-1:0] linger_q;
  logic [NP-1:0] window_owed_q;
  logic [NP-1:0][LeadW-1:0] express_lead_q;

  // The hold lead is counted back from the first express byte, which comes later than the
  // scheduled open by the permit's own delay. Hold therefore starts that much later than the
  // lead before the open, so that the line is idle for no longer than the lead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      express_lead_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        logic [LeadW-1:0] lag;
        lag = (p < NumXg || p >= NL) ? LeadW'(ExpressLagFast) : LeadW'(ExpressLagSlow);
        express_lead_q[p] <= (hold_lead[p] > lag) ? hold_lead[p] - lag : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      logic close_soon;
      logic [ByteW-1:0] remain;
      express_soon[p] = 1'b0;
      for (int unsigned k = 0; k < 8; k++) begin
        if (!preempt[p][k] && !gate_bytes_q[p][k] && (opens_q[p][k] <= ByteW'(express_lead_q[p]))) begin
          express_soon[p] = 1'b1;
        end
      end
      remain = ByteW'(run_q[p][1] >> FracW);
      close_soon = (run_q[p][1] != '0) &&
          (left_q[p][sending_class_q[p]] <= ByteW'(hold_lead[p])) &&
          (remain > left_q[p][sending_class_q[p]]);

      // The express frame waiting at the open gets its permit several cycles after its gate
      // opens and reaches the MAC merge later still. Hold therefore stays on until that frame
      // has started, because a release at the open lets the preemptable frame resume for at
      // least one more fragment ahead of it.
      stall_d[p] = gate_hold[p] || (active[p] && (express_soon[p] ||
          (linger_q[p] != '0 && pending[p][0]) || window_owed_q[p]));
      hold_d[p] = stall_d[p] || (active[p] && close_soon);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
      linger_q <= '0;
      window_owed_q <= '0;
      stall_q <= '0;
    end else begin
      hold <= hold_d;
      for (int unsigned p = 0; p < NP; p++) begin
        if (express_soon[p]) begin
          linger_q[p] <= LingerW'(LingerCycles);
        end else if (linger_q[p] != '0) begin
          linger_q[p] <= linger_q[p] - LingerW'(1);
        end

        // only the express frame permitted at the window's open keeps hold on
        if (granted[p][0] && (express_soon[p] || linger_q[p] != '0)) begin
          window_owed_q[p] <= 1'b1;
        end else if (started[p][0] || revoke[p][0]) begin
          window_owed_q[p] <= 1'b0;
        end

        if (stall_d[p]) begin
          stall_q[p] <= ReleaseW'(ReleaseCycles);
        end else if (stall_q[p] != '0) begin
          stall_q[p] <= stall_q[p] - ReleaseW'(1);
        end
      end
    end
  end

  // Gate of the preemptable frame in transmission, taken from the states sent to the MAC so that
  // both cross together. It lags them by this register, which the hold ahead of a close covers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_open <= '1;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        pre_open[p] <= !pre_sending[p] || gate_mii[p][sending_class_q[p]];
      end
    end
  end


`ifndef SYNTHESIS
`ifndef FORMAL
  for (genvar p = 0; p < NP; p++) begin : g_check
    for (genvar m = 0; m < 2; m++) begin : g_mac
      assert property (@(posedge clk) disable iff (!rst_n) granted[p][m] |-> fits[p][m]);
      assert property (@(posedge clk) disable iff (!rst_n) granted[p][m] |-> pending[p][m]);
    end
  end
`endif
`endif

endmodule
