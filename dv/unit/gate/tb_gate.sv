module tb_gate;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int NumPorts = num_ports(Cfg);
  localparam int NumStream = 64;
  localparam int NumLists = NumPorts + NumStream;
  localparam int PortEntries = 256;
  localparam int StreamEntries = 32;
  localparam longint NsPerSec = 1_000_000_000;

  // figures from the specification
  localparam longint LookaheadNs = 16_384;
  localparam longint LeadXgNs = 44;
  localparam longint LeadGNs = 60;
  localparam longint MinIntervalNs = 64;

  // clock of the testbench time unit, 1.875 ns a cycle
  localparam int IncrNs = 1;
  localparam logic [31:0] IncrFrac = 32'hE000_0000;
  localparam longint IncrPs = 1875;

  // a change time is computed at most this long after its request (77 lists queued, 90 cycles
  // each, plus a realignment of every list ahead of them)
  localparam longint QueueNs = 2 * NumLists * 100 * 2;
  localparam longint WatchdogCycles = 800_000;

  localparam logic [3:0] SelAdminEntry = 4'd0;
  localparam logic [3:0] SelOperEntry = 4'd1;
  localparam logic [3:0] SelAdminBase = 4'd2;
  localparam logic [3:0] SelAdminCycle = 4'd3;
  localparam logic [3:0] SelSwap = 4'd4;
  localparam logic [3:0] SelWindow = 4'd7;

  // ram errors are reported within this many cycles of the read, which is two cycles ahead of
  // the error flags the testbench sees
  localparam longint ReportCycles = 64;
  localparam longint ReadToFlag = 2;
  localparam longint Unbounded = 65_535;

  typedef struct {
    logic [7:0] states;
    logic [1:0] op;
    logic [3:0] ipv;
    longint interval;
  } entry_t;

  typedef struct {
    longint start;
    longint base;
    longint cycle;
    longint ext;
    entry_t entries[$];
  } segment_t;

  typedef struct {
    logic [7:0] open;
    logic [3:0] ipv;
  } state_t;

  logic clk;
  logic rst_n;
  csr_cfg_t csr_cfg;
  logic [PtpW-1:0] ptp_now;
  logic step_announce;
  logic [NumPorts-1:0][7:0] gate_open;
  logic [NumPorts-1:0][7:0] gate_next;
  logic [NumPorts-1:0] gate_hold;
  logic [NumPorts-1:0][7:0][15:0] gate_left;
  logic [NumPorts-1:0][7:0][15:0] gate_until_open;
  tsn_gate_pkg::gate_window_t [NumPorts-1:0] gate_window;
  logic [NumStream-1:0] stream_gate_open;
  logic [NumStream-1:0][3:0] stream_gate_ipv;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  fault_t [NumGateReports-1:0] fault;
  logic init_done;
  scrub_req_t scrub_req;
  scrub_rsp_t scrub_rsp;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tsn_gate #(
      .Cfg(Cfg)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfg         (csr_cfg),
      .ptp_now         (ptp_now),
      .step_announce   (step_announce),
      .gate_open       (gate_open),
      .gate_next       (gate_next),
      .gate_hold       (gate_hold),
      .gate_left       (gate_left),
      .gate_until_open (gate_until_open),
      .gate_window     (gate_window),
      .stream_gate_open(stream_gate_open),
      .stream_gate_ipv (stream_gate_ipv),
      .tbl_req         (tbl_req),
      .tbl_rsp         (tbl_rsp),
      .fault           (fault),
      .init_done       (init_done),
      .scrub_req       (scrub_req),
      .scrub_rsp       (scrub_rsp)
  );

  // testbench clock: 64-bit nanoseconds and a 32-bit fraction
  longint now_ns;
  logic [31:0] now_frac;
  longint cycle_count;
  logic [NumLists-1:0] flip_value;

  function automatic logic [PtpW-1:0] ptp_of(input longint t);
    logic [47:0] sec;
    logic [31:0] ns;
    sec = 48'(t / NsPerSec);
    ns  = 32'(t % NsPerSec);
    return {sec, ns};
  endfunction

  function automatic longint lead_of(input int list);
    if (list < Cfg.num_xg) return LeadXgNs;
    if (list < Cfg.num_xg + Cfg.num_g) return LeadGNs;
    return 0;
  endfunction

  function automatic longint floor_mod(input longint a, input longint m);
    longint r;
    r = a % m;
    return (r < 0) ? r + m : r;
  endfunction

  // scrub requests taken and answered, sampled at the clock edge
  int scrub_takes;
  int scrub_dones;
  longint scrub_take_cycle;
  longint scrub_done_cycle;
  bit scrub_done_cancelled;

  initial begin
    scrub_takes = 0;
    scrub_dones = 0;
  end

  always @(posedge clk) begin
    if (rst_n && scrub_req.valid && scrub_rsp.ready) begin
      scrub_takes++;
      scrub_take_cycle = longint'(cycle_count);
    end
    if (rst_n && scrub_rsp.done) begin
      scrub_dones++;
      scrub_done_cycle = longint'(cycle_count);
      scrub_done_cancelled = scrub_rsp.cancelled;
    end
  end

  class gate_test;
    segment_t segs[NumLists][$];
    // the checker allows closed gates up to this cycle after a step
    longint relax_until;
    longint step_cycle;
    segment_t stashed[NumLists][$];
    int errors;
    int checks;
    int transitions;
    longint err_min_ps;
    longint err_max_ps;
    bit check_on;
    int fault_count;
    fault_t last_fault;
    int walks;
    longint timing_cycle;
    longint timing_seen;
    int flags_seen;
    int reports_seen;
    longint worst_report;
    // oldest ram error flag of each list not yet covered by a report, -1 for none
    longint unreported[NumLists];
    // the model's state of each list and the span of times over which it holds
    bit span_ok[NumLists];
    longint span_lo[NumLists];
    longint span_hi[NumLists];
    state_t span_state[NumLists];

    function new();
      errors = 0;
      checks = 0;
      transitions = 0;
      err_min_ps = 0;
      err_max_ps = 0;
      relax_until = 0;
      step_cycle = -100;
      check_on = 1'b0;
      fault_count = 0;
      walks = 0;
      timing_cycle = 0;
      timing_seen = -1;
      flags_seen = 0;
      reports_seen = 0;
      worst_report = 0;
      foreach (unreported[l]) unreported[l] = -1;
      foreach (span_ok[l]) span_ok[l] = 1'b0;
    endfunction

    // schedule model: the state at t and the span [lo, hi] around t over which it holds
    function automatic state_t state_span(input int list, input longint t, output longint lo,
                                          output longint hi);
      state_t st;
      int s;
      longint off;
      longint cum;
      longint cum_before;
      longint t_eval;
      longint next_start;
      st.open = 8'hff;
      st.ipv  = '0;
      lo = -(64'sd1 <<< 62);
      hi = 64'sd1 <<< 62;
      s = -1;
      for (int i = 0; i < segs[list].size(); i++) begin
        if (segs[list][i].start <= t) s = i;
      end
      if (s + 1 < segs[list].size()) hi = segs[list][s+1].start - 1;
      if (s < 0) return st;
      lo = segs[list][s].start;
      t_eval = t;
      // a boundary of the old cycle within the extension of the change time is skipped
      if (s + 1 < segs[list].size()) begin
        next_start = segs[list][s+1].start;
        if (segs[list][s].ext > 0) begin
          longint b;
          b = next_start - floor_mod(next_start - segs[list][s].base, segs[list][s].cycle);
          if (b == next_start) b -= segs[list][s].cycle;
          if (next_start - b < segs[list][s].ext && b > segs[list][s].start) begin
            if (t >= b) begin
              t_eval = b - 1;
              lo = b;
            end else begin
              hi = b - 1;
            end
          end
        end
      end
      off = floor_mod(t_eval - segs[list][s].base, segs[list][s].cycle);
      cum = 0;
      foreach (segs[list][s].entries[k]) begin
        cum_before = cum;
        cum += segs[list][s].entries[k].interval;
        if (off < cum || k == segs[list][s].entries.size() - 1) begin
          longint end_off;
          st.open = segs[list][s].entries[k].states;
          st.ipv  = segs[list][s].entries[k].ipv;
          if (t_eval == t) begin
            end_off = (k == segs[list][s].entries.size() - 1 || cum > segs[list][s].cycle) ?
                segs[list][s].cycle : cum;
            if (t - (off - cum_before) > lo) lo = t - (off - cum_before);
            if (t + (end_off - off) - 1 < hi) hi = t + (end_off - off) - 1;
          end
          break;
        end
      end
      return st;
    endfunction

    function automatic state_t state_at(input int list, input longint t);
      if (!span_ok[list] || t < span_lo[list] || t > span_hi[list]) begin
        span_state[list] = state_span(list, t, span_lo[list], span_hi[list]);
        span_ok[list] = 1'b1;
      end
      return span_state[list];
    endfunction

    function automatic logic [7:0] dut_open(input int list);
      if (list < NumPorts) return gate_open[list];
      return {7'd0, stream_gate_open[list-NumPorts]};
    endfunction

    function automatic logic [7:0] model_open(input int list, input longint t);
      state_t st;
      st = state_at(list, t);
      return (list < NumPorts) ? st.open : {7'd0, st.open[0]};
    endfunction

    // checker, run at every falling edge against the time the design sampled last
    task automatic check_cycle(input logic [NumLists-1:0][7:0] prev_open);
      for (int l = 0; l < NumLists; l++) begin
        longint t;
        logic [7:0] lo;
        logic [7:0] hi;
        logic [7:0] got;
        logic [7:0] must;
        t = now_ns + lead_of(l);
        lo = model_open(l, t - 2);
        hi = model_open(l, t + 1);
        got = dut_open(l);
        must = ~(lo ^ hi);
        checks++;
        // the outputs follow a step two cycles late
        if (cycle_count < step_cycle + 4) begin
        end else if (cycle_count <= relax_until) begin
          if ((got & ~(lo | hi)) != '0) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR list %0d open %h while realigning, schedule %h at %0d ns", l, got,
                       hi, t);
            end
          end
        end else if (((got ^ hi) & must) != '0) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR list %0d open %h expected %h at %0d ns (cycle %0d)", l, got, hi, t,
                     cycle_count);
          end
        end
        if (l >= NumPorts && cycle_count > relax_until && got[0] &&
            stream_gate_ipv[l-NumPorts] != state_at(l, t).ipv &&
            state_at(l, t - 2).ipv == state_at(l, t + 1).ipv) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR stream gate %0d ipv %h expected %h", l - NumPorts,
                     stream_gate_ipv[l-NumPorts], state_at(l, t).ipv);
          end
        end
        // transition error against the scheduled time, from the model
        if (got != prev_open[l] && cycle_count > relax_until) begin
          for (int c = 0; c < 8; c++) begin
            if (got[c] != prev_open[l][c]) begin
              for (longint ts = t - 6; ts <= t + 3; ts++) begin
                if (model_open(l, ts)[c] != model_open(l, ts - 1)[c]) begin
                  longint err_ps;
                  err_ps = (t - ts) * 1000 + longint'(now_frac >> 22) * 1000 / 1024;
                  transitions++;
                  if (transitions == 1 || err_ps < err_min_ps) err_min_ps = err_ps;
                  if (transitions == 1 || err_ps > err_max_ps) err_max_ps = err_ps;
                  break;
                end
              end
            end
          end
        end
      end
    endtask

    // table access
    task automatic table_access(input logic write, input logic [3:0] sel, input logic [15:0] index,
                                input logic [127:0] wdata, output logic error,
                                output logic [127:0] rdata);
      @(negedge clk);
      tbl_req.valid = 1'b1;
      tbl_req.write = write;
      tbl_req.table_sel = sel;
      tbl_req.index = index;
      tbl_req.wdata = wdata;
      @(negedge clk);
      tbl_req.valid = 1'b0;
      while (!tbl_rsp.valid) @(negedge clk);
      error = tbl_rsp.error;
      rdata = tbl_rsp.rdata;
    endtask

    task automatic write_ok(input logic [3:0] sel, input logic [15:0] index,
                            input logic [127:0] wdata);
      logic error;
      logic [127:0] rdata;
      table_access(1'b1, sel, index, wdata, error, rdata);
      if (error) begin
        errors++;
        $display("ERROR table write sel %0d index %h refused", sel, index);
      end
    endtask

    task automatic write_refused(input logic [3:0] sel, input logic [15:0] index,
                                 input logic [127:0] wdata);
      logic error;
      logic [127:0] rdata;
      table_access(1'b1, sel, index, wdata, error, rdata);
      if (!error) begin
        errors++;
        $display("ERROR table write sel %0d index %h accepted", sel, index);
      end
    endtask

    task automatic read_word(input logic [3:0] sel, input logic [15:0] index,
                             output logic [127:0] rdata);
      logic error;
      table_access(1'b0, sel, index, '0, error, rdata);
      if (error) begin
        errors++;
        $display("ERROR table read sel %0d index %h refused", sel, index);
      end
    endtask

    // admin list, parameters and swap request; returns the change time read back
    task automatic load_admin(input int list, input segment_t seg);
      for (int k = 0; k < seg.entries.size(); k++) begin
        write_ok(SelAdminEntry, 16'({7'(list), 8'(k)}),
                 128'({seg.entries[k].ipv, seg.entries[k].op, seg.entries[k].states,
                       32'(seg.entries[k].interval)}));
      end
      write_ok(SelAdminBase, 16'({7'(list), 8'd0}), 128'(ptp_of(seg.base)));
      write_ok(SelAdminCycle, 16'({7'(list), 8'd0}),
               128'({9'(seg.entries.size()), 32'(seg.ext), 32'(seg.cycle)}));
    endtask

    task automatic request_swap(input int list);
      write_ok(SelSwap, 16'({7'(list), 8'd0}), '0);
    endtask

    // reads the change time once it is known and checks it against the base and the lookahead
    task automatic accept_change(input int list, input segment_t seg, input longint request_ns);
      logic [127:0] status;
      longint ct;
      longint earliest;
      longint deadline;
      // after a step every running list is realigned ahead of this one
      deadline = cycle_count + QueueNs * 1000 / IncrPs;
      do begin
        read_word(SelSwap, 16'({7'(list), 8'd0}), status);
      end while (!status[81] && status[80] && cycle_count < deadline);
      if (!status[80] || !status[81]) begin
        errors++;
        $display("ERROR list %0d change time not pending or not valid (%h)", list, status[83:80]);
        return;
      end
      ct = longint'(status[79:32]) * NsPerSec + longint'(status[29:0]);
      earliest = request_ns + lead_of(list) + LookaheadNs;
      if (seg.base >= earliest + QueueNs) begin
        if (ct != seg.base) begin
          errors++;
          $display("ERROR list %0d change time %0d, base %0d is far enough ahead", list, ct,
                   seg.base);
        end
      end else if (ct < earliest || ct >= earliest + QueueNs + seg.cycle ||
                   floor_mod(ct - seg.base, seg.cycle) != 0) begin
        errors++;
        $display("ERROR list %0d change time %0d, base %0d cycle %0d request %0d", list, ct,
                 seg.base, seg.cycle, request_ns);
      end
      seg.start = ct;
      segs[list].push_back(seg);
      span_ok[list] = 1'b0;
      if (list < NumPorts) check_walk(list, seg, 1'b1);
    endtask

    // usable times of the executed cycle, computed the way the interface specification states
    // them, segment by segment
    function automatic void model_walk(input segment_t seg, output longint usable[8],
                                       output longint preempt[8], output logic [7:0] always_open);
      longint len[$];
      longint seen[$];
      logic [7:0] open[$];
      logic [1:0] op[$];
      logic hold[$];
      longint t;
      int n;
      logic end_hold;
      t = 0;
      foreach (seg.entries[k]) begin
        if (t >= seg.cycle) break;
        len.push_back((seg.entries[k].interval < seg.cycle - t) ? seg.entries[k].interval :
                      seg.cycle - t);
        seen.push_back(len[$]);
        open.push_back(seg.entries[k].states);
        op.push_back(seg.entries[k].op);
        t += seg.entries[k].interval;
      end
      n = len.size();
      len[n-1] = seg.cycle - (t - seg.entries[n-1].interval);
      // hold at the start of the cycle from the last hold operation executed
      end_hold = 1'b0;
      for (int i = 0; i < n; i++) begin
        if (op[i] == 2'd1) end_hold = 1'b1;
        if (op[i] == 2'd2) end_hold = 1'b0;
      end
      for (int i = 0; i < n; i++) begin
        logic prior_hold;
        prior_hold = (i == 0) ? end_hold : hold[i-1];
        hold.push_back((op[i] == 2'd1) ? 1'b1 : (op[i] == 2'd2) ? 1'b0 : prior_hold);
      end
      for (int c = 0; c < 8; c++) begin
        longint best;
        longint run;
        int broken_at;
        always_open[c] = 1'b1;
        best = 0;
        for (int i = 0; i < n; i++) begin
          int j;
          longint v;
          j = (i + 1) % n;
          if (!open[i][c]) always_open[c] = 1'b0;
          if (open[i][c]) begin
            v = len[i] + (open[j][c] ? seen[j] : 0);
            if (v > best) best = v;
          end
        end
        usable[c] = always_open[c] ? Unbounded : (best > Unbounded ? Unbounded : best);
        // runs open with hold released, around the cycle from a segment that breaks them
        broken_at = -1;
        for (int i = 0; i < n; i++) begin
          if (!(open[i][c] && !hold[i])) broken_at = i;
        end
        if (broken_at < 0) begin
          preempt[c] = Unbounded;
        end else begin
          best = 0;
          run = 0;
          for (int k = 1; k <= n; k++) begin
            int i;
            i = (broken_at + k) % n;
            run = (open[i][c] && !hold[i]) ? run + len[i] : 0;
            if (run > best) best = run;
          end
          preempt[c] = best > Unbounded ? Unbounded : best;
        end
      end
    endfunction

    // the walk results of a pending swap, or of the operational list once it runs
    task automatic check_walk(input int list, input segment_t seg, input bit admin);
      logic [127:0] status;
      logic [127:0] usable_word;
      logic [127:0] preempt_word;
      longint usable[8];
      longint preempt[8];
      logic [7:0] always_open;
      int tries;
      tries = 0;
      do begin
        read_word(SelSwap, 16'({7'(list), 8'd0}), status);
        tries++;
      end while (admin && status[80] && !status[84] && tries < 200);
      if (admin && !status[80]) begin
        // the list already runs, so its results are the operational ones
        admin = 1'b0;
      end
      if (admin ? !status[84] : !status[85]) begin
        errors++;
        $display("ERROR list %0d walk results not valid (status %h)", list, status[85:80]);
        return;
      end
      read_word(SelWindow, 16'({7'(list), 8'(admin ? 2 : 0)}), usable_word);
      read_word(SelWindow, 16'({7'(list), 8'(admin ? 3 : 1)}), preempt_word);
      model_walk(seg, usable, preempt, always_open);
      walks++;
      for (int c = 0; c < 8; c++) begin
        if (longint'(usable_word[16*c+:16]) != usable[c] ||
            longint'(preempt_word[16*c+:16]) != preempt[c]) begin
          errors++;
          $display("ERROR list %0d class %0d usable %0d preemptable %0d, model %0d and %0d", list,
                   c, usable_word[16*c+:16], preempt_word[16*c+:16], usable[c], preempt[c]);
        end
      end
    endtask

    function automatic segment_t make_list(input longint base, input longint cycle,
                                           input longint ext, input int count,
                                           input longint interval, input int seed);
      segment_t seg;
      seg.start = 0;
      seg.base  = base;
      seg.cycle = cycle;
      seg.ext   = ext;
      for (int k = 0; k < count; k++) begin
        entry_t e;
        e.states = 8'((seed * 37 + k * 91 + 5) ^ (k << 3));
        if (k == 0) e.states = 8'h80 | e.states;
        e.op = (k == 0) ? 2'd2 : 2'd0;
        e.ipv = 4'(8 | ((seed + k) & 7));
        e.interval = interval + longint'((seed * 13 + k * 7) % 5) * 8;
        seg.entries.push_back(e);
      end
      return seg;
    endfunction

    task automatic settle(input int cycles);
      repeat (cycles) @(negedge clk);
    endtask

    // a step of the clock as the time unit announces it; the operational list of each list stays
    // in force whatever the new time, and pending changes are taken again later
    task automatic step_clock(input longint delta);
      @(negedge clk);
      for (int l = 0; l < NumLists; l++) begin
        int s;
        s = -1;
        for (int i = 0; i < segs[l].size(); i++) begin
          if (segs[l][i].start <= now_ns + lead_of(l)) s = i;
        end
        for (int i = 0; i < s; i++) void'(segs[l].pop_front());
        if (s >= 0) segs[l][0].start = -(64'sd1 <<< 62);
        // a pending change waits for its new change time
        while (segs[l].size() > (s >= 0 ? 1 : 0)) stashed[l].push_back(segs[l].pop_back());
        span_ok[l] = 1'b0;
      end
      now_ns += delta;
      step_cycle = cycle_count;
      step_announce = 1'b1;
      relax_until = cycle_count + (LookaheadNs * 1000 / IncrPs) + 64;
      @(negedge clk);
      step_announce = 1'b0;
    endtask

    // every running list's pending change time is read again after a step
    task automatic reaccept_pending(input int list, input longint step_ns);
      segment_t seg;
      if (stashed[list].size() == 0) begin
        errors++;
        $display("ERROR list %0d pending with no change requested", list);
        return;
      end
      seg = stashed[list].pop_back();
      accept_change(list, seg, step_ns);
    endtask

    // tests
    task automatic test_future_base();
      segment_t seg;
      longint t;
      $display("test future base");
      t = now_ns + 50_000;
      seg = make_list(t, 10_000, 0, 4, 2_000, 1);
      load_admin(0, seg);
      request_swap(0);
      accept_change(0, seg, now_ns);
      seg = make_list(now_ns + 60_000, 3_000, 0, 3, 640, 2);
      load_admin(NumPorts + 5, seg);
      request_swap(NumPorts + 5);
      accept_change(NumPorts + 5, seg, now_ns);
      // writes to a pending list are refused
      write_refused(SelAdminBase, 16'({7'd0, 8'd0}), '0);
      write_refused(SelAdminEntry, 16'({7'd0, 8'd1}), 128'(64'd1000));
      settle(45_000);
    endtask

    task automatic test_past_base();
      segment_t seg;
      longint request;
      $display("test past base");
      seg = make_list(5 * NsPerSec + 123, 7_777, 0, 5, 1_000, 3);
      request = now_ns;
      load_admin(1, seg);
      request = now_ns;
      request_swap(1);
      accept_change(1, seg, request);
      settle(20_000);
    endtask

    task automatic test_inside_lookahead();
      segment_t seg;
      longint request;
      $display("test base inside the lookahead");
      seg = make_list(0, 9_000, 0, 3, 2_000, 4);
      load_admin(8, seg);
      seg.base = now_ns + LookaheadNs / 2;
      write_ok(SelAdminBase, 16'({7'd8, 8'd0}), 128'(ptp_of(seg.base)));
      request = now_ns;
      request_swap(8);
      accept_change(8, seg, request);
      settle(20_000);
    endtask

    task automatic test_extension();
      segment_t seg;
      longint base;
      $display("test cycle time extension");
      // port 2 runs a 10 us cycle, then changes 3 us past a boundary with a 5 us extension;
      // port 3 does the same with a 2 us extension and is truncated instead
      base = (now_ns / 10_000 + 6) * 10_000;
      for (int p = 2; p <= 3; p++) begin
        seg = make_list(base, 10_000, (p == 2) ? 5_000 : 2_000, 4, 2_000, p);
        load_admin(p, seg);
        request_swap(p);
        accept_change(p, seg, now_ns);
      end
      settle(int'((base - now_ns) * 1000 / IncrPs) + 100);
      for (int p = 2; p <= 3; p++) begin
        seg = make_list(base + 50_000 + 3_000, 6_000, 0, 3, 1_500, p + 10);
        load_admin(p, seg);
        request_swap(p);
        accept_change(p, seg, now_ns);
      end
      settle(int'(80_000 * 1000 / IncrPs));
    endtask

    task automatic test_step(input longint delta, input bit use_long_list);
      segment_t seg;
      logic [NumLists-1:0] pending;
      logic [127:0] status;
      longint base;
      longint step_ns;
      $display("test step %0d ns", delta);
      base = (now_ns / 10_000 + 6) * 10_000;
      if (use_long_list) begin
        // 200 entries, so the walk after the step is long
        seg = make_list(base, 200 * 80, 0, 200, 64, 9);
        load_admin(4, seg);
        request_swap(4);
        accept_change(4, seg, now_ns);
      end
      seg = make_list(base, 10_000, 0, 4, 2_400, 7);
      load_admin(5, seg);
      request_swap(5);
      accept_change(5, seg, now_ns);
      settle(int'((base - now_ns) * 1000 / IncrPs) + 6_000);
      // a list with a swap pending across the step
      seg = make_list(now_ns - 3 * NsPerSec, 5_000, 0, 2, 2_000, 8);
      load_admin(6, seg);
      request_swap(6);
      accept_change(6, seg, now_ns);
      step_clock(delta);
      step_ns = now_ns;
      for (int l = 0; l < NumLists; l++) begin
        read_word(SelSwap, 16'({7'(l), 8'd0}), status);
        pending[l] = status[80];
      end
      for (int l = 0; l < NumLists; l++) begin
        if (pending[l]) reaccept_pending(l, step_ns);
      end
      settle(int'(2 * LookaheadNs * 1000 / IncrPs) + 8_000);
    endtask

    task automatic test_all_lists();
      segment_t seg[NumLists];
      longint request[NumLists];
      $display("test all lists swapping together");
      for (int l = 0; l < NumLists; l++) begin
        int count;
        count = (l < NumPorts) ? 3 + l % 4 : 2 + l % 3;
        seg[l] = make_list(NsPerSec * 3 + l * 1_111, 8_000 + l * 64, 0, count, 1_200, l);
        load_admin(l, seg[l]);
      end
      for (int l = 0; l < NumLists; l++) begin
        request[l] = now_ns;
        request_swap(l);
      end
      for (int l = 0; l < NumLists; l++) begin
        accept_change(l, seg[l], request[l]);
      end
      settle(30_000);
    endtask

    task automatic test_comparator();
      int faults_before;
      $display("test comparator");
      faults_before = fault_count;
      settle(100);
      flip_value = ~dut.bank_b;
      force dut.bank_b = flip_value;
      settle(20);
      release dut.bank_b;
      settle(20);
      // every list disagrees, and the fault names the lowest one
      if (fault_count == faults_before || last_fault.fault_class != FaultTiming ||
          last_fault.unit != UnitGate || last_fault.index != 16'd0) begin
        errors++;
        $display("ERROR comparator raised no timing fault for list 0 (%0d faults, index %0d)",
                 fault_count - faults_before, last_fault.index);
      end
    endtask

    // errors injected by admin entry writes, found by the read back of the entry
    task automatic test_ram_errors();
      logic [127:0] word;
      logic error;
      int faults_before;
      int list;
      logic double;
      $display("test ram errors");
      for (int k = 0; k < 4; k++) begin
        list = (k % 2 == 0) ? 0 : NumLists - 1;
        double = k >= 2;
        word = '0;
        word[31:0] = 32'd1_000;
        word[127:126] = double ? 2'b10 : 2'b01;
        write_ok(SelAdminEntry, 16'({7'(list), 8'd20}), word);
        settle(20);
        faults_before = fault_count;
        table_access(1'b0, SelAdminEntry, 16'({7'(list), 8'd20}), '0, error, word);
        settle(20);
        if (error != double || (!double && word[31:0] != 32'd1_000)) begin
          errors++;
          $display("ERROR list %0d read back with error %0d, interval %0d", list, error,
                   word[31:0]);
        end
        if (fault_count == faults_before || last_fault.unit != UnitGate ||
            last_fault.fault_class != (double ? FaultUncorrectable : FaultCorrected) ||
            last_fault.index != 16'(list)) begin
          errors++;
          $display("ERROR list %0d %s error: %0d faults, last class %0d index %0d", list,
                   double ? "double" : "single", fault_count - faults_before,
                   last_fault.fault_class, last_fault.index);
        end
        write_ok(SelAdminEntry, 16'({7'(list), 8'd20}), 128'(32'd1_000));
      end
    endtask

    // one scrub request; the answer is checked to come three cycles after the request is taken
    task automatic scrub(input int table_sel, input int index, input bit with_write,
                         input logic [15:0] write_index, input logic [127:0] write_data,
                         output bit cancelled);
      int takes;
      int dones;
      takes = scrub_takes;
      dones = scrub_dones;
      @(negedge clk);
      scrub_req.valid = 1'b1;
      scrub_req.table_sel = 4'(table_sel);
      scrub_req.index = 16'(index);
      if (with_write) begin
        tbl_req.valid = 1'b1;
        tbl_req.write = 1'b1;
        tbl_req.table_sel = SelAdminEntry;
        tbl_req.index = write_index;
        tbl_req.wdata = write_data;
      end
      @(negedge clk);
      tbl_req.valid = 1'b0;
      while (scrub_takes == takes) @(negedge clk);
      scrub_req = '0;
      while (scrub_dones == dones) @(negedge clk);
      if (scrub_done_cycle - scrub_take_cycle != 3) begin
        errors++;
        $display("ERROR scrub table %0d index %0d answered %0d cycles after it was taken",
                 table_sel, index, scrub_done_cycle - scrub_take_cycle);
      end
      cancelled = scrub_done_cancelled;
    endtask

    // physical index of an admin entry for the scrubber
    task automatic admin_index(input int list, input int entry, output int table_sel,
                               output int index);
      logic [127:0] word;
      bit admin_bank;
      read_word(SelSwap, 16'({7'(list), 8'd0}), word);
      admin_bank = !word[96];
      if (list < NumPorts) begin
        table_sel = 0;
        index = list * 2 * PortEntries + int'(admin_bank) * PortEntries + entry;
      end else begin
        table_sel = 1;
        index = (list - NumPorts) * 2 * StreamEntries + int'(admin_bank) * StreamEntries + entry;
      end
    endtask

    task automatic check_faults(input string what, input int first, input int expected,
                                input fault_class_e fault_class, input int index);
      if (fault_count - first != expected || (expected > 0 && (last_fault.unit != UnitGate ||
          last_fault.fault_class != fault_class || last_fault.index != 16'(index)))) begin
        errors++;
        $display("ERROR %s: %0d faults, last class %0d index %0d", what, fault_count - first,
                 last_fault.fault_class, last_fault.index);
      end
    endtask

    task automatic test_scrub();
      bit cancelled;
      int table_sel;
      int index;
      int first;
      int lists[2];
      logic [127:0] word;
      logic error;
      $display("test scrub");
      // a full pass over both tables while the lists run finds nothing
      first = fault_count;
      for (int i = 0; i < NumPorts * 2 * PortEntries; i++) begin
        scrub(0, i, 1'b0, '0, '0, cancelled);
        if (cancelled) begin
          errors++;
          $display("ERROR scrub of port word %0d cancelled", i);
        end
      end
      for (int i = 0; i < NumStream * 2 * StreamEntries; i++) begin
        scrub(1, i, 1'b0, '0, '0, cancelled);
        if (cancelled) begin
          errors++;
          $display("ERROR scrub of stream word %0d cancelled", i);
        end
      end
      settle(10);
      check_faults("full pass", first, 0, FaultCorrected, 0);

      // a single error is corrected, written back and reported once
      lists = '{2, NumPorts + 5};
      foreach (lists[k]) begin
        word = 128'(32'd1_500);
        word[127:126] = 2'b01;
        write_ok(SelAdminEntry, 16'({7'(lists[k]), 8'd7}), word);
        admin_index(lists[k], 7, table_sel, index);
        first = fault_count;
        scrub(table_sel, index, 1'b0, '0, '0, cancelled);
        settle(10);
        if (cancelled) begin
          errors++;
          $display("ERROR scrub of list %0d cancelled", lists[k]);
        end
        check_faults("scrub of a single error", first, 1, FaultCorrected, lists[k]);
        scrub(table_sel, index, 1'b0, '0, '0, cancelled);
        table_access(1'b0, SelAdminEntry, 16'({7'(lists[k]), 8'd7}), '0, error, word);
        settle(10);
        check_faults("scrub and read after the write-back", first, 1, FaultCorrected, lists[k]);
        if (error || word[31:0] != 32'd1_500) begin
          errors++;
          $display("ERROR list %0d reads %0d after the scrub, error %0d", lists[k], word[31:0],
                   error);
        end
      end

      // a double error is reported on every pass and never written back
      word = 128'(32'd1_500);
      word[127:126] = 2'b10;
      write_ok(SelAdminEntry, 16'({7'd3, 8'd31}), word);
      admin_index(3, 31, table_sel, index);
      first = fault_count;
      scrub(table_sel, index, 1'b0, '0, '0, cancelled);
      settle(10);
      check_faults("first scrub of a double error", first, 1, FaultUncorrectable, 3);
      scrub(table_sel, index, 1'b0, '0, '0, cancelled);
      settle(10);
      check_faults("second scrub of a double error", first, 2, FaultUncorrectable, 3);
      write_ok(SelAdminEntry, 16'({7'd3, 8'd31}), 128'(32'd1_500));

      // a table write between the read and the write-back cancels the write-back
      word = 128'(32'd1_500);
      word[127:126] = 2'b01;
      write_ok(SelAdminEntry, 16'({7'd4, 8'd32}), word);
      admin_index(4, 32, table_sel, index);
      scrub(table_sel, index, 1'b1, 16'({7'd4, 8'd32}), 128'(32'd2_000), cancelled);
      if (!cancelled) begin
        errors++;
        $display("ERROR scrub with a table write in its window not cancelled");
      end
      // the report of the error the scrub read found leaves first
      settle(10);
      first = fault_count;
      table_access(1'b0, SelAdminEntry, 16'({7'd4, 8'd32}), '0, error, word);
      settle(10);
      check_faults("read after the cancelled scrub", first, 0, FaultCorrected, 0);
      if (error || word[31:0] != 32'd2_000) begin
        errors++;
        $display("ERROR list 4 reads %0d after a cancelled scrub, error %0d", word[31:0], error);
      end
    endtask

    function automatic segment_t make_custom(input longint base, input longint cycle,
                                             input logic [7:0] states[], input longint interval[],
                                             input logic [1:0] op[]);
      segment_t seg;
      seg.start = 0;
      seg.base  = base;
      seg.cycle = cycle;
      seg.ext   = 0;
      foreach (states[k]) begin
        entry_t e;
        e.states = states[k];
        e.op = op[k];
        e.ipv = '0;
        e.interval = interval[k];
        seg.entries.push_back(e);
      end
      return seg;
    endfunction

    // lists whose windows differ from their entry intervals: a last entry that holds to the end
    // of the cycle, entries past the cycle time, a class open in every entry, set and hold, a
    // window across the cycle end and one of three entries
    task automatic test_walk();
      segment_t seg[6];
      int list[6];
      longint usable[8];
      longint preempt[8];
      logic [7:0] always_open;
      longint base;
      int bad;
      int seen;
      int open_cycles[2];
      $display("test walk of committed lists");
      base = (now_ns / 10_000 + 8) * 10_000;
      list = '{4, 5, 9, 12, 6, 7};
      seg[0] = make_custom(base, 10_000, '{8'h80, 8'h7f}, '{2_000, 500}, '{2'd0, 2'd0});
      seg[1] = make_custom(base, 3_000, '{8'h01, 8'h03, 8'h02, 8'hff}, '{1_000, 1_500, 2_000, 500},
                           '{2'd0, 2'd0, 2'd0, 2'd0});
      seg[2] = make_custom(base, 10_000, '{8'h03, 8'h05, 8'h03, 8'h05, 8'h03, 8'h05, 8'h03,
                                           8'h05, 8'h03, 8'h05},
                           '{1_000, 1_000, 1_000, 1_000, 1_000, 1_000, 1_000, 1_000, 1_000, 1_000},
                           '{2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0});
      seg[3] = make_custom(base, 10_000, '{8'h04, 8'h04, 8'h01}, '{2_000, 1_000, 7_000},
                           '{2'd1, 2'd2, 2'd0});
      seg[4] = make_custom(base, 5_000, '{8'h01, 8'h02, 8'h01}, '{1_000, 3_000, 1_000},
                           '{2'd0, 2'd0, 2'd0});
      seg[5] = make_custom(base, 10_000, '{8'h01, 8'h01, 8'h01, 8'h02},
                           '{1_000, 1_000, 1_000, 7_000}, '{2'd0, 2'd0, 2'd0, 2'd0});

      // the model against figures worked out by hand
      model_walk(seg[0], usable, preempt, always_open);
      if (usable[7] != 2_000 || usable[0] != 8_000 || preempt[0] != 8_000) begin
        errors++;
        $display("ERROR model of the held last entry: %0d %0d %0d", usable[7], usable[0],
                 preempt[0]);
      end
      model_walk(seg[1], usable, preempt, always_open);
      if (usable[0] != 2_500 || usable[1] != 2_000 || usable[2] != 0) begin
        errors++;
        $display("ERROR model of the list past its cycle: %0d %0d %0d", usable[0], usable[1],
                 usable[2]);
      end
      model_walk(seg[2], usable, preempt, always_open);
      if (usable[0] != Unbounded || usable[1] != 1_000 || always_open != 8'h01) begin
        errors++;
        $display("ERROR model of the open class: %0d %0d %h", usable[0], usable[1], always_open);
      end
      model_walk(seg[3], usable, preempt, always_open);
      if (usable[2] != 3_000 || preempt[2] != 1_000 || preempt[0] != 7_000) begin
        errors++;
        $display("ERROR model of set and hold: %0d %0d %0d", usable[2], preempt[2], preempt[0]);
      end
      model_walk(seg[4], usable, preempt, always_open);
      if (usable[0] != 2_000 || preempt[0] != 2_000) begin
        errors++;
        $display("ERROR model of the window across the cycle end: %0d %0d", usable[0],
                 preempt[0]);
      end
      model_walk(seg[5], usable, preempt, always_open);
      if (usable[0] != 2_000 || preempt[0] != 3_000) begin
        errors++;
        $display("ERROR model of three open entries: %0d %0d", usable[0], preempt[0]);
      end

      foreach (seg[k]) begin
        load_admin(list[k], seg[k]);
        request_swap(list[k]);
        accept_change(list[k], seg[k], now_ns);
      end
      settle(int'((base - now_ns) * 1000 / IncrPs) + 200);
      foreach (seg[k]) check_walk(list[k], seg[k], 1'b0);

      // the class open in every entry shows no close, the others do
      bad = 0;
      seen = 0;
      open_cycles = '{0, 0};
      repeat (12_000) begin
        @(negedge clk);
        for (int c = 0; c < 2; c++) begin
          open_cycles[c] = gate_open[9][c] ? open_cycles[c] + 1 : 0;
        end
        // gate_left follows the states four cycles late
        if (open_cycles[0] > 8) begin
          seen++;
          if (gate_left[9][0] != 16'hffff) bad++;
        end
        if (open_cycles[1] > 8 && gate_left[9][1] > 16'd1_000) bad++;
      end
      if (seen == 0 || bad != 0) begin
        errors++;
        $display("ERROR time left of the class open in every entry: %0d samples, %0d wrong", seen,
                 bad);
      end
    endtask

    // Two stream gate lists run the same schedule, so their engines read the entry with the
    // planted error in the same cycle; then a disagreement is forced in such a cycle. The
    // monitor below checks every report.
    task automatic test_error_reports();
      segment_t seg;
      int lists[2];
      int together;
      bit forced;
      longint base;
      logic [127:0] word;
      $display("test ram errors of one cycle");
      lists = '{NumPorts + 1, NumPorts + 2};
      base = (now_ns / 10_000 + 8) * 10_000;
      seg = make_custom(base, 2_000, '{8'h01, 8'h00}, '{1_000, 1_000}, '{2'd0, 2'd0});
      foreach (lists[k]) begin
        load_admin(lists[k], seg);
        word = 128'({seg.entries[1].ipv, seg.entries[1].op, seg.entries[1].states,
                     32'(seg.entries[1].interval)});
        word[127:126] = 2'b01;
        write_ok(SelAdminEntry, 16'({7'(lists[k]), 8'd1}), word);
        request_swap(lists[k]);
        accept_change(lists[k], seg, now_ns);
      end
      settle(int'((base - now_ns) * 1000 / IncrPs) + 100);

      together = 0;
      repeat (6_000) begin
        @(negedge clk);
        if (dut.ram_single[lists[0]] && dut.ram_single[lists[1]]) together++;
      end
      if (together == 0) begin
        errors++;
        $display("ERROR the two lists never read their planted errors in one cycle");
      end

      forced = 1'b0;
      for (int n = 0; n < 3_000 && !forced; n++) begin
        @(negedge clk);
        if (dut.ram_single[lists[0]] && dut.ram_single[lists[1]]) begin
          flip_value = ~dut.bank_b;
          force dut.bank_b = flip_value;
          forced = 1'b1;
          timing_cycle = cycle_count;
        end
      end
      settle(20);
      release dut.bank_b;
      settle(200);
      if (!forced || timing_seen < timing_cycle) begin
        errors++;
        $display("ERROR no disagreement in a cycle of ram errors (forced %0d)", forced);
      end
      $display("ram errors flagged %0d, reported %0d, longest flag to report %0d cycles",
               flags_seen, reports_seen, worst_report);
    endtask

    // Every list runs one schedule, the port lists shifted by their lead, with a planted error
    // in the same entry, so that all 77 engines read it in one cycle. A disagreement is then
    // forced in such a cycle. The monitor below checks every report.
    task automatic test_all_list_errors();
      segment_t seg[NumLists];
      longint request[NumLists];
      longint base;
      logic [127:0] word;
      int together;
      bit forced;
      int reports_before;
      $display("test ram errors of all lists in one cycle");
      base = (now_ns / 10_000 + 10) * 10_000;
      for (int l = 0; l < NumLists; l++) begin
        seg[l] = make_custom(base + lead_of(l), 2_000, '{8'h01, 8'h00}, '{1_000, 1_000},
                             '{2'd0, 2'd0});
        load_admin(l, seg[l]);
        word = 128'({seg[l].entries[1].ipv, seg[l].entries[1].op, seg[l].entries[1].states,
                     32'(seg[l].entries[1].interval)});
        word[127:126] = 2'b01;
        write_ok(SelAdminEntry, 16'({7'(l), 8'd1}), word);
      end
      for (int l = 0; l < NumLists; l++) begin
        request[l] = now_ns;
        request_swap(l);
      end
      for (int l = 0; l < NumLists; l++) begin
        accept_change(l, seg[l], request[l]);
      end
      settle(int'((base - now_ns) * 1000 / IncrPs) + 100);

      reports_before = reports_seen;
      together = 0;
      forced = 1'b0;
      for (int n = 0; n < 6_000 && !forced; n++) begin
        @(negedge clk);
        if (&(dut.ram_single | dut.ram_double)) begin
          together++;
          if (together == 2) begin
            flip_value = ~dut.bank_b;
            force dut.bank_b = flip_value;
            forced = 1'b1;
            timing_cycle = cycle_count;
          end
        end
      end
      settle(20);
      release dut.bank_b;
      settle(2_000);
      if (together < 2) begin
        errors++;
        $display("ERROR all %0d lists read their planted errors in one cycle %0d times", NumLists,
                 together);
      end
      if (!forced || timing_seen < timing_cycle || timing_seen > timing_cycle + ReportCycles) begin
        errors++;
        $display("ERROR no disagreement reported in a cycle of ram errors of all lists");
      end
      if (reports_seen - reports_before < 2 * NumLists) begin
        errors++;
        $display("ERROR %0d reports of ram errors of all lists", reports_seen - reports_before);
      end
      $display("ram errors flagged %0d, reported %0d, longest flag to report %0d cycles",
               flags_seen, reports_seen, worst_report);
    endtask

    task automatic test_oper_readback();
      logic [127:0] word;
      $display("test operational list readback");
      read_word(SelOperEntry, 16'({7'd1, 8'd2}), word);
      if (word[31:0] != 32'(segs[1][$].entries[2].interval) ||
          word[39:32] != segs[1][$].entries[2].states) begin
        errors++;
        $display("ERROR operational entry read back %h", word[45:0]);
      end
    endtask
  endclass

  gate_test test;
  logic [NumLists-1:0][7:0] prev_open;

  // time and checks
  initial begin
    now_ns = 64'd1_700_000_000 * NsPerSec + 1_234;
    now_frac = '0;
    cycle_count = 0;
    ptp_now = ptp_of(now_ns);
    step_announce = 1'b0;
    prev_open = '1;
    forever begin
      @(negedge clk);
      cycle_count++;
      // the time advances first, because the time unit's output changes at the rising edge
      if (33'(now_frac) + 33'(IncrFrac) > 33'hFFFF_FFFF) now_ns += 1;
      now_frac += IncrFrac;
      now_ns += IncrNs;
      ptp_now = ptp_of(now_ns);
      if (test != null && test.check_on) begin
        test.check_cycle(prev_open);
      end
      for (int l = 0; l < NumLists; l++) begin
        prev_open[l] = (l < NumPorts) ? gate_open[l] : {7'd0, stream_gate_open[l-NumPorts]};
      end
      if (cycle_count > WatchdogCycles) begin
        $display("FAIL  watchdog");
        $finish;
      end
    end
  end

  always @(posedge clk) begin
    for (int r = 0; r < NumGateReports; r++) begin
      if (rst_n && fault[r].valid && test != null) begin
        test.fault_count++;
        test.last_fault = fault[r];
      end
    end
  end

  // every ram error flag is covered by a report of its list within the limit of its read
  always @(posedge clk) begin
    if (rst_n && test != null) begin
      for (int r = 0; r < NumGateReports; r++) begin
        if (fault[r].valid && fault[r].unit == UnitGate && fault[r].fault_class == FaultTiming)
            begin
          test.timing_seen = cycle_count;
        end
        if (fault[r].valid && fault[r].unit == UnitGate && fault[r].fault_class != FaultTiming &&
            32'(fault[r].index) < NumLists) begin
          test.reports_seen++;
          if (test.unreported[fault[r].index] >= 0) begin
            if (cycle_count - test.unreported[fault[r].index] > test.worst_report) begin
              test.worst_report = cycle_count - test.unreported[fault[r].index];
            end
            test.unreported[fault[r].index] = -1;
          end
        end
      end
      for (int l = 0; l < NumLists; l++) begin
        if (test.unreported[l] >= 0 && cycle_count - test.unreported[l] > ReportCycles - ReadToFlag)
            begin
          test.errors++;
          $display("ERROR list %0d ram error flagged in cycle %0d not reported within %0d cycles",
                   l, test.unreported[l], ReportCycles);
          test.unreported[l] = -1;
        end
        if (dut.ram_single[l] || dut.ram_double[l]) begin
          test.flags_seen++;
          if (test.unreported[l] < 0) test.unreported[l] = cycle_count;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    tbl_req = '0;
    scrub_req = '0;
    csr_cfg = '0;
    csr_cfg.time_incr_ns = 8'(IncrNs);
    csr_cfg.time_incr_frac = IncrFrac;
    test = new();
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);
    repeat (10) @(negedge clk);
    test.check_on = 1'b1;

    test.test_future_base();
    test.test_past_base();
    test.test_inside_lookahead();
    test.test_oper_readback();
    test.test_extension();
    test.test_step(30_000, 1'b1);
    test.test_step(-30_000, 1'b0);
    test.test_step(NsPerSec, 1'b0);
    test.test_step(-NsPerSec, 1'b0);
    test.test_all_lists();
    test.test_step(-30_000, 1'b0);
    test.test_walk();
    if (test.fault_count != 0) begin
      test.errors++;
      $display("ERROR %0d faults before the comparator test", test.fault_count);
    end
    test.test_comparator();
    test.test_ram_errors();
    test.test_scrub();
    test.test_error_reports();
    test.test_all_list_errors();

    $display("checks %0d, transitions measured %0d, error %0d ps to %0d ps", test.checks,
             test.transitions, test.err_min_ps, test.err_max_ps);
    $display("walk results checked %0d", test.walks);
    if (test.walks < 20) begin
      test.errors++;
      $display("ERROR too few walk results checked");
    end
    if (test.transitions < 1000) begin
      test.errors++;
      $display("ERROR too few transitions measured");
    end
    if (test.err_min_ps < -1000 || test.err_max_ps >= IncrPs) begin
      test.errors++;
      $display("ERROR transition error outside one core cycle");
    end
    if (test.errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL  %0d errors", test.errors);
    end
    $finish;
  end

endmodule
