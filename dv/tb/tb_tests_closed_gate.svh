// closed gates at the MII, judged by the closed-gate check of tb_gate_check.svh

localparam int ClosedSelMaxSdu = 3;
localparam int ClosedSelPortTiming = 2;
localparam int ClosedSelUsable = 7;
localparam real ClosedTolNs = 1.875;

typedef struct {
  logic [7:0] states;
  longint interval;
  int op;
} closed_entry_t;

function automatic longint closed_now();
  return longint'(gate_check.ptp_at($realtime));
endfunction

// the clock runs at the core period, so a PTP time is reached after the same simulated time
task automatic closed_wait_until(longint t);
  real ahead = real'(t) - gate_check.ptp_at($realtime);
  if (ahead > 0) #(ahead * 1000.0);
endtask

// start of the next cycle of a list plus phase, at least lead ns from now
function automatic longint closed_next(longint base, longint cycle, longint phase, longint lead);
  longint from = closed_now() + lead - base - phase;
  longint k = from <= 0 ? 0 : (from + cycle - 1) / cycle;
  return base + k * cycle + phase;
endfunction

function automatic closed_entry_t closed_entry(logic [7:0] states, longint interval, int op = 0);
  closed_entry_t e;
  e.states = states;
  e.interval = interval;
  e.op = op;
  return e;
endfunction

// admin list, base, cycle, extension and length, then the swap and its change time
task automatic closed_swap(input int list, input longint base, input longint cycle,
                           input closed_entry_t e[$], output longint change,
                           input longint extension = 0, input int length = -1);
  entry_t d;
  entry_t status;
  int polls = 0;
  foreach (e[k]) begin
    d = '0;
    d[31:0] = 32'(e[k].interval);
    d[39:32] = e[k].states;
    d[41:40] = 2'(e[k].op);
    tbl_write(CheckTblGate, 0, (list << 8) | k, d);
  end
  d = '0;
  d[29:0] = 30'(base % 1_000_000_000);
  d[79:32] = 48'(base / 1_000_000_000);
  tbl_write(CheckTblGate, 2, list << 8, d);
  d = '0;
  d[31:0] = 32'(cycle);
  d[63:32] = 32'(extension);
  d[72:64] = 9'(length < 0 ? e.size() : length);
  tbl_write(CheckTblGate, 3, list << 8, d);
  tbl_write(CheckTblGate, 4, list << 8, '0);
  do begin
    tbl_read(CheckTblGate, 4, list << 8, status);
    polls++;
  end while (!status[81] && polls < 200);
  change = longint'(status[79:32]) * 1_000_000_000 + longint'(status[29:0]);
  if (!status[81]) sb.fail($sformatf("list %0d: change time not valid after %0d polls", list, polls));
endtask

// the same list on several ports from a base just past the lookahead, running once every change
// time has passed
task automatic closed_lists(input int ports[$], input longint cycle, input closed_entry_t e[$],
                            output longint base);
  longint change;
  longint last = 0;
  base = closed_now() + CheckLookaheadNs + 4_000;
  foreach (ports[i]) begin
    closed_swap(ports[i], base, cycle, e, change);
    if (change > last) last = change;
  end
  closed_wait_until(last + 200);
endtask

task automatic closed_start(int ports_mask);
  core_setup();
  learn_stations(1, ports_mask);
  taps_keep(1);
endtask

// frames with a given serial on the transmit line of a port
function automatic int closed_copies(int port, longint serial, output realtime first_start);
  int n = 0;
  first_start = 0;
  foreach (tx_tap[port].frames[i]) begin
    if (frame_serial(tx_tap[port].frames[i].data) != serial) continue;
    if (n == 0) first_start = tx_tap[port].frames[i].t_start;
    n++;
  end
  return n;
endfunction

task automatic closed_read_overruns(input int port, output int count);
  entry_t e;
  tbl_read(TblSched, 0, port, e);
  count = int'(e[127:96]);
endtask

// usable time U (or P for which 1) of a class in the operational list of a port
task automatic closed_read_usable(input int port, input int which, input int tclass,
                                  output int usable);
  entry_t e;
  tbl_read(CheckTblGate, ClosedSelUsable, (port << 8) | which, e);
  usable = int'(e[16*tclass+:16]);
endtask

task automatic closed_expect_usable(int port, int which, int tclass, int want);
  int got;
  closed_read_usable(port, which, tclass, got);
  if (got != want)
    sb.fail($sformatf("port %0d class %0d usable time %s %0d ns, the list gives %0d", port, tclass,
                      which == 0 ? "U" : "P", got, want));
endtask

// A 982-byte express frame and a 1,424-byte preemptable frame wait at the heads of the two TX
// FIFOs of one port when both of their gates open, with preemption not active. The express frame
// is permitted first and the preemptable frame one cycle later, so its permit must count the
// express frame that has not started yet. The window of the preemptable class is swept across
// the length at which both fit.
task automatic test_gate_other_mac_permit();
  int egress = 1;
  int express_src = 2;
  int preemptable_src = 3;
  longint windows[6] = '{1_250, 1_450, 1_650, 1_850, 2_150, 2_350};
  longint gap = 3_000;
  longint express_only = 1_500;
  longint preemptable_only = 2_500;
  longint cycle = 0;
  longint base;
  longint change;
  longint from[6];
  longint express_serial[6];
  longint preemptable_serial[6];
  closed_entry_t e[$];
  int fit = 0;
  int deferred = 0;
  int met = 0;
  bit ok;
  max_cycles = core_cycles + 250_000;
  closed_start((1 << egress) | (1 << express_src) | (1 << preemptable_src));
  regs_merge_configure(egress, 0, 1, 1, 0, PreemptableClasses, ok);
  foreach (windows[k]) begin
    from[k] = cycle;
    e.push_back(closed_entry(8'h3F, gap));
    e.push_back(closed_entry(8'hFF, windows[k]));
    e.push_back(closed_entry(8'hBF, express_only));
    e.push_back(closed_entry(8'h7F, preemptable_only));
    cycle += gap + windows[k] + express_only + preemptable_only;
  end
  base = closed_now() + CheckLookaheadNs + 4_000;
  closed_swap(egress, base, cycle, e, change);

  foreach (windows[k]) begin
    bytes_t x = make_frame(express_src, 0, egress, 982, 1, ExpressPcp, 1);
    bytes_t p = make_frame(preemptable_src, 0, egress, 1424, 1, 6, 1);
    express_serial[k] = frame_serial(x);
    preemptable_serial[k] = frame_serial(p);
    closed_wait_until(change + from[k] + 100);
    fork
      send_frame(express_src, x);
      send_frame(preemptable_src, p);
    join
  end
  closed_wait_until(change + cycle + 1_000);
  drain(20_000);

  foreach (windows[k]) begin
    realtime x_at;
    realtime p_at;
    real open = real'(change + from[k] + gap);
    real x_ptp;
    real p_ptp;
    if (closed_copies(egress, express_serial[k], x_at) != 1 ||
        closed_copies(egress, preemptable_serial[k], p_at) != 1) begin
      sb.fail($sformatf("window %0d ns: the pair did not leave once each", windows[k]));
      continue;
    end
    x_ptp = gate_check.ptp_at(x_at);
    p_ptp = gate_check.ptp_at(p_at);
    // the express frame must start at the open for its permit to meet the other one
    if (x_ptp >= open - ClosedTolNs && x_ptp < open + 100.0) met++;
    if (p_ptp < open + real'(windows[k])) fit++;
    else deferred++;
    $display("window %0d ns: express at %0.1f, preemptable at %0.1f ns after the open", windows[k],
             x_ptp - open, p_ptp - open);
    // 2,465 byte times for both frames with the reset permit margin, about 1,990 ns
    if (windows[k] <= 1_850 && p_ptp < open + real'(windows[k]))
      sb.fail($sformatf("window %0d ns: the preemptable frame was sent behind the express frame",
                        windows[k]));
    if (windows[k] >= 2_150 && p_ptp >= open + real'(windows[k]))
      sb.fail($sformatf("window %0d ns: the preemptable frame fits behind the express frame but waited",
                        windows[k]));
  end
  if (met == 0) sb.fail("no express frame started at its open, the case is void");
  final_checks();
  core_finish($sformatf(", %0d of %0d pairs met at the open, %0d preemptable frames fit, %0d deferred",
                        met, $size(windows), fit, deferred));
endtask

// A class-7 frame on a 10G and a 1G port gets its permit in the last cycles before a clock step
// of 30 us, forward and back. The step write is swept against the arrival of the frames, and no
// frame may start while its gate is closed at the MAC.
task automatic test_gate_step_permit();
  int ports[2] = '{1, NumXg};
  int sources[2] = '{0, NumXg + 1};
  int lengths[2] = '{700, 64};
  longint delays[6] = '{60, 140, 220, 300, 380, 460};
  longint cycle = 5_000;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{1, NumXg};
  longint serials[2][12];
  realtime requests[12];
  int early[2] = '{0, 0};
  int band[2] = '{0, 0};
  int late[2] = '{0, 0};
  max_cycles = core_cycles + 400_000;
  closed_start((1 << 0) | (1 << 1) | (1 << NumXg) | (1 << (NumXg + 1)));
  e.push_back(closed_entry(8'h80, 2_500));
  e.push_back(closed_entry(8'h7F, 2_500));
  closed_lists(list_ports, cycle, e, base);

  for (int r = 0; r < 12; r++) begin
    longint delta = r % 2 == 0 ? 30_000 : -30_000;
    int seen_before;
    bit [31:0] status;
    bytes_t frames[2];
    closed_wait_until(closed_next(base, cycle, 300, 100));
    core_write(CoreRegTblData, 32'(delta));
    for (int n = 1; n < 4; n++) core_write(CoreRegTblData + 16'(4 * n), 0);
    core_write(CoreRegTblAddr, tbl_addr_value(CheckTblTime, 1, 0));
    foreach (ports[i]) begin
      frames[i] = make_frame(sources[i], 0, ports[i], lengths[i], 1, 7, 1);
      serials[i][r] = frame_serial(frames[i]);
    end
    seen_before = rx_tap[sources[0]].frames.size();
    fork
      send_frame(sources[0], frames[0]);
      send_frame(sources[1], frames[1]);
    join_none
    while (rx_tap[sources[0]].frames.size() == seen_before) @(posedge clk_core);
    wait_ns(delays[r/2]);
    core_write(CoreRegTblCmd, TblStart | TblWrite);
    requests[r] = gate_check.steps.size() > 0 ? gate_check.steps[$].request : $realtime;
    do core_read(CoreRegTblCmd, status); while (status & TblBusy);
    if ((status & (TblError | TblTimeout)) != 0) sb.fail($sformatf("step of %0d ns refused", delta));
    wait_ns(CheckLookaheadNs + 2 * cycle);
  end
  drain(20_000);

  for (int r = 0; r < 12; r++) begin
    foreach (ports[i]) begin
      realtime at;
      if (closed_copies(ports[i], serials[i][r], at) != 1) begin
        sb.fail($sformatf("port %0d: frame of round %0d did not leave once", ports[i], r));
        continue;
      end
      if (at < requests[r]) early[i]++;
      else if (at < requests[r] + CheckLookaheadNs * 1000.0) band[i]++;
      else late[i]++;
    end
  end
  foreach (ports[i])
    if (early[i] == 0 || late[i] == 0)
      sb.fail($sformatf("port %0d: the step sweep did not straddle the start (%0d before the step, %0d after the lists resumed)",
                        ports[i], early[i], late[i]));
  final_checks();
  core_finish($sformatf(", 10G %0d before the step, %0d after it, %0d after the resume; 1G %0d, %0d, %0d",
                        early[0], band[0], late[0], early[1], band[1], late[1]));
endtask

// An express window opens while long preemptable frames fill the line with preemption active.
// Hold stops the preemptable frame within the hold lead ahead of the open, so the express frame
// starts at the open and no later than one fragment boundary after it.
task automatic test_preempt_window_open();
  int egress = 1;
  int long_src = 0;
  int express_src = 2;
  int rounds = 8;
  longint cycle = 5_000;
  longint closed_part = 3_000;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{1};
  int hold_lead;
  int preempted = 0;
  int at_open = 0;
  int state;
  bit active;
  bit ok;
  entry_t timing;
  max_cycles = core_cycles + 400_000;
  closed_start((1 << egress) | (1 << long_src) | (1 << express_src));
  merge_attach();
  regs_merge_configure(egress, 1, 1, 1, 0, PreemptableClasses, ok);
  if (!ok) core_finish(", MAC merge configuration refused");
  tbl_read(TblSched, ClosedSelPortTiming, egress, timing);
  hold_lead = int'(timing[25:16]);
  e.push_back(closed_entry(8'h7F, closed_part));
  e.push_back(closed_entry(8'hFF, cycle - closed_part));
  closed_lists(list_ports, cycle, e, base);
  regs_merge_status(egress, state, active, ok);
  if (!active) sb.fail($sformatf("port %0d preemption not active (state %0d)", egress, state));
  gate_check.keep_line = 1;
  gate_check.line[egress].delete();

  fork
    for (int k = 0; k < 6 * rounds + 6; k++)
      send_frame(long_src, make_frame(long_src, 0, egress, 1500, 1, 0, 1));
    for (int r = 0; r < rounds; r++) begin
      closed_wait_until(closed_next(base, cycle, 500, 200));
      send_frame(express_src, make_frame(express_src, 0, egress, 200, 1, ExpressPcp, 1));
    end
  join
  drain(50_000);
  gate_check.keep_line = 0;

  foreach (gate_check.line[egress][i]) begin
    line_item_t x = gate_check.line[egress][i];
    real start;
    real open;
    if (x.code != Sfd || x.tclass != 7) continue;
    start = gate_check.ptp_at(x.first_at);
    open = real'(base) + $floor((start - real'(base) - real'(closed_part)) / real'(cycle)) *
        real'(cycle) + real'(closed_part);
    if (start - open > 1_000.0) continue;
    at_open++;
    if (start > open + 148.0 * 0.8 + ClosedTolNs)
      sb.fail($sformatf("express frame %0.1f ns after the open at %0.1f, more than one fragment boundary",
                        start - open, open));
    if (i > 0 && i + 1 < gate_check.line[egress].size() &&
        smd_cont_index(gate_check.line[egress][i+1].code) >= 0) begin
      real idle = start - gate_check.ptp_at(gate_check.line[egress][i-1].last_at);
      preempted++;
      if (idle > real'(hold_lead) * 0.8 + ClosedTolNs)
        sb.fail($sformatf("line idle for %0.1f ns ahead of the express window at %0.1f, hold lead %0d bytes",
                          idle, open, hold_lead));
    end
  end
  if (at_open == 0) sb.fail("no express frame at an open");
  if (preempted == 0) sb.fail("no preemptable frame preempted at an open, the case is void");
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", %0d express frames at the open, %0d of them after a preemption",
                        at_open, preempted));
endtask


// start events of the permit unit of one port, by MAC, for the delays to the first byte at the MII
realtime closed_start_events[2][$];

task automatic closed_watch_starts(int port);
  foreach (closed_start_events[m]) closed_start_events[m].delete();
  forever begin
    @(posedge clk_core);
    for (int m = 0; m < 2; m++)
      if (dut.u_egress_sched.u_permit.started[port][m]) closed_start_events[m].push_back($realtime);
  end
endtask

// Largest delay from a start event to the first byte of its frame at the MII, after an idle line
// and behind other frames, matched in order per MAC. Each SMD-S, abandoned or not, has its own
// start event.
function automatic string closed_start_delays(int port);
  int next[2] = '{0, 0};
  realtime line_free = 0;
  real worst[2][2];
  foreach (gate_check.line[port][i]) begin
    line_item_t x = gate_check.line[port][i];
    int m;
    bit idle;
    real delay;
    if (x.code == Sfd) m = 0;
    else if (smd_start_index(x.code) >= 0) m = 1;
    else begin
      line_free = x.last_at;
      continue;
    end
    if (next[m] >= closed_start_events[m].size()) break;
    delay = (x.first_at - closed_start_events[m][next[m]]) / 1000.0;
    idle = line_free + 12.0 * gate_check.byte_ps(port) < closed_start_events[m][next[m]];
    if (delay > worst[m][idle]) worst[m][idle] = delay;
    if ($test$plusargs("show_starts"))
      $display("MAC %0d, %0d bytes: start event at %0.1f ns, first byte %0.1f ns later%s", m,
               x.length, closed_start_events[m][next[m]] / 1000.0, delay, idle ? ", idle line" : "");
    next[m]++;
    line_free = x.last_at;
  end
  return $sformatf("start event to MII up to %0.1f ns express and %0.1f ns preemptable from an idle line, %0.1f and %0.1f ns behind other frames",
                   worst[0][1], worst[1][1], worst[0][0], worst[1][0]);
endfunction

// Random preemptable class-0 frames and express class-7 frames to one port with preemption
// active. Class 0 shares the first part of the cycle with class 7, which then runs alone. A
// preemptable frame can be taken by the MAC merge while an express frame is on the wire, and the
// frames permitted after it must still end by the class-0 close or be held and abandoned there.
task automatic preempt_gate_close(int egress, longint cycle, longint shared, int frames,
                                  int min_len, int max_len, int express_frames,
                                  int express_min, int express_max, real gap_min, real gap_max);
  int class0_src = 0;
  int express_src = 2;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{egress};
  int state;
  int checked_from;
  bit active;
  bit ok;
  closed_start((1 << egress) | (1 << class0_src) | (1 << express_src));
  merge_attach();
  regs_merge_configure(egress, 1, 1, 1, 0, PreemptableClasses, ok);
  if (!ok) core_finish(", MAC merge configuration refused");
  e.push_back(closed_entry(8'h81, shared));
  e.push_back(closed_entry(8'h80, cycle - shared));
  closed_lists(list_ports, cycle, e, base);
  regs_merge_status(egress, state, active, ok);
  if (!active) sb.fail($sformatf("port %0d preemption not active (state %0d)", egress, state));
  checked_from = gate_check.checked[egress];
  gate_check.keep_line = 1;
  gate_check.line[egress].delete();
  fork
    closed_watch_starts(egress);
  join_none

  stream_frames(class0_src, egress, frames, min_len, max_len, 0, 0, 0);
  stream_frames(express_src, egress, express_frames, express_min, express_max, ExpressPcp, gap_min,
                gap_max);
  wait (senders == 0);
  drain(real'(cycle) * real'(frames));

  gate_check.keep_line = 0;
  if (gate_check.checked[egress] - checked_from < frames + express_frames)
    sb.fail($sformatf("port %0d: %0d frames and mPackets checked at the MII, %0d frames sent",
                      egress, gate_check.checked[egress] - checked_from, frames + express_frames));
  if (mm_tx[egress].preempted == 0) sb.fail("no class-0 frame preempted, the case is void");
  merge_check_resent(egress);
  merge_check_sent(egress);
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", %0d preempted, %0d fragments, %0d abandons; %s", mm_tx[egress].preempted,
                        mm_tx[egress].fragments, mm_tx[egress].errored_finals,
                        closed_start_delays(egress)));
endtask

// 1G: classes 0 and 7 for 12,000 ns, class 7 alone for 4,000 ns
task automatic test_preempt_gate_close_gig();
  max_cycles = core_cycles + 600_000;
  preempt_gate_close(NumXg, 16_000, 12_000, 30, 300, 1000, 90, 64, 200, 1_000.0, 4_000.0);
endtask

// 10G: classes 0 and 7 for 3,000 ns, class 7 alone for 1,000 ns
task automatic test_preempt_gate_close_10g();
  max_cycles = core_cycles + 600_000;
  preempt_gate_close(1, 4_000, 3_000, 80, 800, 1522, 150, 64, 200, 200.0, 1_200.0);
endtask

// frames too long for their windows

// Copies the design discards are not known to the model, so their ports are optional there and
// every frame of the test is counted on the line by its serial instead.
task automatic closed_expect_sent(int port, longint serial, int want, string what);
  realtime at;
  int n = closed_copies(port, serial, at);
  if (n != want) sb.fail($sformatf("port %0d: %s left %0d times, expected %0d", port, what, n, want));
endtask

task automatic closed_expect_overruns(int port, int want);
  int got;
  closed_read_overruns(port, got);
  if (got != want) sb.fail($sformatf("port %0d: %0d overruns counted, expected %0d", port, got, want));
endtask

task automatic closed_too_long_start(int ports_mask, int optional_ports);
  closed_start(ports_mask);
  tsn_dpi_set_optional_mask(optional_ports);
endtask

// the frames of one length on a port, for frames whose R-TAG hides their serial
function automatic int closed_count_length(int port, int length);
  int n = 0;
  foreach (tx_tap[port].frames[i]) if (tx_tap[port].frames[i].data.size() == length) n++;
  return n;
endfunction

// U of class 7 is 1,000 ns, so 1,187 bytes is the longest frame kept at 10G; a frame of 1,188
// bytes is discarded and the frames behind it leave
task automatic test_gate_too_long_edge();
  int egress = 1;
  int src = 0;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{1};
  bytes_t kept = make_frame(src, 0, egress, 1187, 1, 7, 1);
  bytes_t dropped = make_frame(src, 0, egress, 1188, 1, 7, 1);
  bytes_t behind[$];
  max_cycles = core_cycles + 200_000;
  closed_too_long_start((1 << egress) | (1 << src), 1 << egress);
  e.push_back(closed_entry(8'h80, 1_000));
  e.push_back(closed_entry(8'h7F, 3_000));
  closed_lists(list_ports, 4_000, e, base);
  closed_expect_usable(egress, 0, 7, 1_000);
  send_frame(src, kept);
  send_frame(src, dropped);
  for (int k = 0; k < 4; k++) begin
    behind.push_back(make_frame(src, 0, egress, 300, 1, 7, 1));
    send_frame(src, behind[$]);
  end
  drain(30_000);
  // the last frame behind can take the third window and still be on the line at its end
  wait_ns(16_000);
  closed_expect_sent(egress, frame_serial(kept), 1, "the 1,187-byte frame");
  closed_expect_sent(egress, frame_serial(dropped), 0, "the 1,188-byte frame");
  foreach (behind[k]) closed_expect_sent(egress, frame_serial(behind[k]), 1, "a frame behind it");
  closed_expect_overruns(egress, 1);
  final_checks();
  core_finish(", 1,187 bytes kept and 1,188 discarded in a 1,000 ns window");
endtask

// the class-7 window wraps from the last entry to the first: U is 600 + 600 ns
task automatic test_gate_too_long_wrap();
  int egress = 1;
  int src = 0;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{1};
  bytes_t kept = make_frame(src, 0, egress, 1437, 1, 7, 1);
  bytes_t dropped = make_frame(src, 0, egress, 1438, 1, 7, 1);
  bytes_t behind = make_frame(src, 0, egress, 500, 1, 7, 1);
  max_cycles = core_cycles + 200_000;
  closed_too_long_start((1 << egress) | (1 << src), 1 << egress);
  e.push_back(closed_entry(8'h80, 600));
  e.push_back(closed_entry(8'h7F, 2_800));
  e.push_back(closed_entry(8'h80, 600));
  closed_lists(list_ports, 4_000, e, base);
  closed_expect_usable(egress, 0, 7, 1_200);
  send_frame(src, kept);
  send_frame(src, dropped);
  send_frame(src, behind);
  drain(30_000);
  wait_ns(8_000);
  closed_expect_sent(egress, frame_serial(kept), 1, "the 1,437-byte frame");
  closed_expect_sent(egress, frame_serial(dropped), 0, "the 1,438-byte frame");
  closed_expect_sent(egress, frame_serial(behind), 1, "the frame behind it");
  closed_expect_overruns(egress, 1);
  final_checks();
  core_finish(", window across the cycle end, 1,437 bytes kept and 1,438 discarded");
endtask

// A 1,500-byte frame waits for a class-7 window of 2,000 ns when a swap shortens the window to
// 1,000 ns. It must never leave, and the frames behind it leave in the new windows.
task automatic test_gate_too_long_swap();
  int egress = 1;
  int src = 0;
  longint base;
  longint change;
  closed_entry_t first[$];
  closed_entry_t second[$];
  int list_ports[$] = '{1};
  bytes_t waiting = make_frame(src, 0, egress, 1500, 1, 7, 1);
  bytes_t behind[$];
  max_cycles = core_cycles + 250_000;
  closed_too_long_start((1 << egress) | (1 << src), 1 << egress);
  first.push_back(closed_entry(8'h80, 2_000));
  first.push_back(closed_entry(8'h7F, 38_000));
  closed_lists(list_ports, 40_000, first, base);
  closed_wait_until(closed_next(base, 40_000, 2_100, 0));
  send_frame(src, waiting);
  for (int k = 0; k < 3; k++) begin
    behind.push_back(make_frame(src, 0, egress, 400, 1, 7, 1));
    send_frame(src, behind[$]);
  end
  second.push_back(closed_entry(8'h80, 1_000));
  second.push_back(closed_entry(8'h7F, 3_000));
  closed_swap(egress, closed_now() + CheckLookaheadNs + 1_000, 4_000, second, change);
  closed_wait_until(change + 12_000);
  drain(20_000);
  closed_expect_sent(egress, frame_serial(waiting), 0, "the 1,500-byte frame");
  foreach (behind[k]) closed_expect_sent(egress, frame_serial(behind[k]), 1, "a frame behind it");
  closed_expect_overruns(egress, 1);
  final_checks();
  core_finish(", window shortened from 2,000 to 1,000 ns under a waiting 1,500-byte frame");
endtask

// Class 6 is open for 2,000 ns, hold is set for its first 600 ns, so U is 2,000 ns and P is
// 1,400 ns. With preemption active a 1,510-byte frame lies between the two limits (1,503 and
// 2,437 bytes) and is discarded; the frames behind it leave.
task automatic test_gate_too_long_hold();
  int egress = 1;
  int src = 0;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{1};
  bytes_t dropped = make_frame(src, 0, egress, 1510, 1, 6, 1);
  bytes_t kept = make_frame(src, 0, egress, 1400, 1, 6, 1);
  bytes_t behind = make_frame(src, 0, egress, 300, 1, 6, 1);
  bit ok;
  max_cycles = core_cycles + 250_000;
  closed_too_long_start((1 << egress) | (1 << src), 1 << egress);
  merge_attach();
  regs_merge_configure(egress, 1, 1, 1, 0, PreemptableClasses, ok);
  e.push_back(closed_entry(8'h40, 600, 1));
  e.push_back(closed_entry(8'h40, 1_400, 2));
  e.push_back(closed_entry(8'hBF, 2_000));
  closed_lists(list_ports, 4_000, e, base);
  closed_expect_usable(egress, 0, 6, 2_000);
  closed_expect_usable(egress, 1, 6, 1_400);
  send_frame(src, dropped);
  send_frame(src, kept);
  send_frame(src, behind);
  drain(30_000);
  wait_ns(8_000);
  closed_expect_sent(egress, frame_serial(dropped), 0, "the 1,510-byte preemptable frame");
  closed_expect_sent(egress, frame_serial(kept), 1, "the 1,400-byte preemptable frame");
  closed_expect_sent(egress, frame_serial(behind), 1, "the frame behind them");
  closed_expect_overruns(egress, 1);
  merge_protocol_checks();
  final_checks();
  core_finish(", set-and-hold list, 1,510 bytes between P and U discarded");
endtask

// Port 8: the last entry holds past its interval to the cycle end. Port 9: the entries add up to
// more than the cycle, so the last one is cut. Class 0 is open in every entry of both lists and
// has no limit, so its 1,500-byte frames leave. Class 7 of port 9 is open for 8,000 ns only,
// which keeps 971 bytes at 1G, so its 1,000-byte frame is discarded.
task automatic test_gate_too_long_hold_past();
  int ports[2] = '{NumXg, NumXg + 1};
  int src = 0;
  longint base;
  closed_entry_t held[$];
  closed_entry_t cut[$];
  longint change;
  bytes_t open_frames[2];
  bytes_t dropped = make_frame(src, 0, NumXg + 1, 1000, 1, 7, 1);
  max_cycles = core_cycles + 300_000;
  closed_too_long_start((1 << NumXg) | (1 << (NumXg + 1)) | (1 << src), 1 << (NumXg + 1));
  held.push_back(closed_entry(8'h81, 3_000));
  held.push_back(closed_entry(8'h01, 3_000));
  cut.push_back(closed_entry(8'h81, 8_000));
  cut.push_back(closed_entry(8'h01, 8_000));
  base = closed_now() + CheckLookaheadNs + 4_000;
  closed_swap(ports[0], base, 10_000, held, change);
  closed_swap(ports[1], base, 10_000, cut, change);
  closed_wait_until(change + 200);
  closed_expect_usable(ports[0], 0, 0, 65_535);
  closed_expect_usable(ports[1], 0, 0, 65_535);
  closed_expect_usable(ports[1], 0, 7, 8_000);
  foreach (ports[i]) begin
    open_frames[i] = make_frame(src, 0, ports[i], 1500, 1, 0, 1);
    send_frame(src, open_frames[i]);
  end
  send_frame(src, dropped);
  drain(60_000);
  wait_ns(20_000);
  foreach (ports[i]) closed_expect_sent(ports[i], frame_serial(open_frames[i]), 1, "the 1,500-byte class-0 frame");
  closed_expect_sent(ports[1], frame_serial(dropped), 0, "the 1,000-byte class-7 frame");
  closed_expect_overruns(ports[0], 0);
  closed_expect_overruns(ports[1], 1);
  final_checks();
  core_finish(", class open in every entry kept at 1,500 bytes on both 1G lists");
endtask

// A generated stream to two ports, R-TAG insertion on one of them. The 1,185-byte frame fits the
// 1,000 ns window of class 0 as it is, but not with its 6-byte R-TAG.
task automatic test_gate_too_long_rtag();
  int with_rtag = 1;
  int plain = 2;
  int src = 4;
  int generator = 200;
  longint da = longint'(FrerDestBase) | 7;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{1, 2};
  int lengths[3] = '{200, 1185, 300};
  bit ok;
  bit written;
  max_cycles = core_cycles + 250_000;
  frer_setup(0);
  tsn_dpi_set_optional_mask(1 << with_rtag);
  taps_keep(1);
  frer_generating_stream(generator, 0, ok);
  frer_rule(with_rtag, RtagInsert, written);
  ok &= written;
  frer_rule(plain, RtagKeep, written);
  ok &= written;
  frer_end_if_refused(ok);
  frer_identify(60, FrerMemberA, generator, written);
  frer_destination(da, (1 << with_rtag) | (1 << plain));
  e.push_back(closed_entry(8'h01, 1_000));
  e.push_back(closed_entry(8'hFE, 3_000));
  closed_lists(list_ports, 4_000, e, base);
  foreach (lengths[k]) begin
    frer_send(src, frer_frame(60, FrerMemberA, 0, lengths[k], da, 0));
    wait_ns(3_000);
  end
  drain(30_000);
  wait_ns(8_000);
  foreach (lengths[k]) begin
    int plain_copies = closed_count_length(plain, lengths[k]);
    int tagged_copies = closed_count_length(with_rtag, lengths[k] + 6);
    if (plain_copies != 1)
      sb.fail($sformatf("port %0d: %0d copies of the %0d-byte frame, expected 1", plain, plain_copies,
                        lengths[k]));
    if (tagged_copies != (lengths[k] == 1185 ? 0 : 1))
      sb.fail($sformatf("port %0d: %0d copies of the %0d-byte frame with its R-TAG, expected %0d",
                        with_rtag, tagged_copies, lengths[k] + 6, lengths[k] == 1185 ? 0 : 1));
  end
  closed_expect_overruns(with_rtag, 1);
  closed_expect_overruns(plain, 0);
  final_checks();
  core_finish(", 1,185 bytes kept without and discarded with an R-TAG");
endtask

// Eight 1,400-byte frames and eight short ones wait for a 2,000 ns window when a swap shortens
// it to 1,000 ns. Every long copy is discarded and counted once.
task automatic test_gate_too_long_mass();
  int egress = 1;
  int src = 0;
  longint base;
  longint change;
  closed_entry_t first[$];
  closed_entry_t second[$];
  int list_ports[$] = '{1};
  bytes_t long_frames[$];
  bytes_t short_frames[$];
  max_cycles = core_cycles + 300_000;
  closed_too_long_start((1 << egress) | (1 << src), 1 << egress);
  first.push_back(closed_entry(8'h80, 2_000));
  first.push_back(closed_entry(8'h7F, 38_000));
  closed_lists(list_ports, 40_000, first, base);
  closed_wait_until(closed_next(base, 40_000, 2_100, 0));
  for (int k = 0; k < 8; k++) begin
    long_frames.push_back(make_frame(src, 0, egress, 1400, 1, 7, 1));
    send_frame(src, long_frames[$]);
    short_frames.push_back(make_frame(src, 0, egress, 200, 1, 7, 1));
    send_frame(src, short_frames[$]);
  end
  second.push_back(closed_entry(8'h80, 1_000));
  second.push_back(closed_entry(8'h7F, 3_000));
  closed_swap(egress, closed_now() + CheckLookaheadNs + 1_000, 4_000, second, change);
  closed_wait_until(change + 20_000);
  drain(20_000);
  foreach (long_frames[k]) closed_expect_sent(egress, frame_serial(long_frames[k]), 0, "a 1,400-byte frame");
  foreach (short_frames[k]) closed_expect_sent(egress, frame_serial(short_frames[k]), 1, "a 200-byte frame");
  closed_expect_overruns(egress, long_frames.size());
  final_checks();
  core_finish(", 8 copies discarded after a shortening swap");
endtask

// A 1,400-byte frame too long for the 1,000 ns window of the old list is queued seen_before the change
// time of a list with a 2,000 ns window, and leaves after the change.
task automatic test_gate_too_long_fits_new();
  int egress = 1;
  int src = 0;
  longint base;
  longint change;
  closed_entry_t first[$];
  closed_entry_t second[$];
  int list_ports[$] = '{1};
  bytes_t waiting = make_frame(src, 0, egress, 1400, 1, 7, 1);
  realtime at;
  max_cycles = core_cycles + 250_000;
  closed_too_long_start((1 << egress) | (1 << src), 1 << egress);
  first.push_back(closed_entry(8'h80, 1_000));
  first.push_back(closed_entry(8'h7F, 39_000));
  closed_lists(list_ports, 40_000, first, base);
  closed_wait_until(closed_next(base, 40_000, 1_100, 0));
  send_frame(src, waiting);
  second.push_back(closed_entry(8'h80, 2_000));
  second.push_back(closed_entry(8'h7F, 2_000));
  closed_swap(egress, closed_now() + CheckLookaheadNs + 1_000, 4_000, second, change);
  closed_wait_until(change + 8_000);
  drain(20_000);
  closed_expect_sent(egress, frame_serial(waiting), 1, "the 1,400-byte frame");
  if (closed_copies(egress, frame_serial(waiting), at) == 1 && gate_check.ptp_at(at) < real'(change))
    sb.fail("the 1,400-byte frame left seen_before the change time");
  closed_expect_overruns(egress, 0);
  final_checks();
  core_finish(", frame too long for the old window left in the new one");
endtask

// abandon of preemptable frames taken but not started at a class-0 close

localparam int AbandonCntUnanswered = 13;

bit abandon_asked[longint];
realtime abandon_asked_at[longint];
int abandon_resumes;
bit abandon_count_on;

// resume pulses of the preemptable FIFO, one for every copy returned after an abandon
task automatic abandon_count_resumes(int egress);
  forever begin
    @(posedge clk_core);
    if (abandon_count_on) abandon_resumes += int'(dut.u_egress_sched.tx_resume[egress][1]);
  end
endtask

// Random class-0 frames of 64 to 123 bytes and class-7 frames of 64 to 1,522 bytes from one line
// port end_at the end time. The gap after each frame is drawn for a mean rate of gbps.
task automatic abandon_line_frames(int src, int egress, realtime end_at, real gbps,
                                   int express_max = 1522, int preemptable_max = 123);
  senders++;
  fork
    begin
      while ($realtime < end_at) begin
        bit express = rand_below(2) == 1;
        int len = express ? random_between(64, express_max) : random_between(64, preemptable_max);
        bytes_t b = express ? make_frame(src, 0, egress, len, 1, ExpressPcp) :
            make_frame(src, 0, egress, len);
        real idle_ns = real'(len + 20) * (8.0 / gbps - byte_ns(src));
        send_frame(src, b);
        if (idle_ns > 0) wait_ns(real'(rand_below(int'(2.0 * idle_ns) + 1)));
      end
      wait_port_idle(src);
      senders--;
    end
  join_none
endtask

task automatic abandon_host_send(bytes_t b);
  bit [16:0] user = '0;
  user[HostUserTs] = 1;
  abandon_asked[frame_serial(b)] = 1;
  abandon_asked_at[frame_serial(b)] = $realtime;
  host_send(b, user);
endtask

// one host frame of len bytes on the line with a timestamp request
task automatic abandon_host_frame(int egress, int len, bit express);
  bytes_t b = express ? make_frame(HostPort, 0, egress, len, 1, ExpressPcp) :
      make_frame(HostPort, 0, egress, len);
  abandon_host_send(b[0:b.size()-5]);
endtask

// host frames of 64 to 123 bytes with a timestamp request, one in express_one_in of class 7 and
// the rest of class 0
task automatic abandon_host_frames(int egress, realtime end_at, real mean_gap_ns,
                                   int max_len = 123, int express_one_in = 2);
  senders++;
  fork
    begin
      while ($realtime < end_at) begin
        int len = random_between(64, max_len);
        bit express = rand_below(express_one_in) == express_one_in - 1;
        abandon_host_frame(egress, len, express);
        wait_ns(real'(rand_below(int'(2.0 * mean_gap_ns) + 1)));
      end
      senders--;
    end
  join_none
endtask

// Records leave in the order of the SFD events, so record k belongs to the k-th requested host
// frame to start on the line of the egress. The MAC bit of a record names the TX FIFO, so a frame
// of a class in preemptable_classes is expected from the preemptable MAC also when it was sent
// whole.
task automatic abandon_check_records(input int egress, output int records, output int misses,
                                     output real low, output real high,
                                     input bit [7:0] preemptable_classes = 8'h00);
  tb_frame asked[$];
  bit [127:0] e;
  bit ok;
  records = 0;
  misses = 0;
  low = 1.0e30;
  high = -1.0e30;
  foreach (tx_tap[egress].frames[i])
    if (abandon_asked.exists(frame_serial(tx_tap[egress].frames[i].data)))
      asked.push_back(tx_tap[egress].frames[i]);
  asked.sort() with (item.t_start);

  forever begin
    tb_frame f;
    real ts;
    real offset;
    bit preemptable;
    bit smd_s;
    int tclass;
    regs_table_read(TblHost, HostTblRecord, 0, e, ok);
    if (!ok) begin
      sb.fail("a host record read ended with an error");
      break;
    end
    if (!e[127]) break;
    records++;
    ts = real'(e[47:32]) * 1.0e9 + real'(e[31:0]);
    if (records > asked.size()) begin
      sb.fail($sformatf("record %0d of port %0d at %0.1f ns, only %0d requested frames sent",
                        records, e[88:85], ts, asked.size()));
      continue;
    end
    f = asked[records-1];
    smd_s = smd_start_index(f.sfd) >= 0;
    tclass = release_class_of(f);
    preemptable = smd_s || (tclass >= 0 && preemptable_classes[tclass]);
    offset = ts - clock_at(mii_sfd_ns(egress, f));
    if (offset < low) low = offset;
    if (offset > high) high = offset;
    if (int'(e[88:85]) != egress || e[84] != preemptable)
      sb.fail($sformatf("record %0d names port %0d MAC %0d, its frame %0d left port %0d MAC %0d",
                        records, e[88:85], e[84], frame_serial(f.data), egress, preemptable));
    if (offset > 4.0 || offset < -4.0) begin
      misses++;
      if (misses <= 5)
        $display("record %0d: %0.1f ns from the %s time of host frame %0d (%0d bytes)", records,
                 offset, smd_s ? "SMD-S" : "SFD", frame_serial(f.data), f.data.size());
    end
  end
  if (records != asked.size())
    sb.fail($sformatf("port %0d: %0d records for %0d requested frames sent", egress, records,
                      asked.size()));
  if (misses != 0)
    sb.fail($sformatf("port %0d: %0d of %0d records more than 4 ns from the start of their own frame, %0.1f to %0.1f ns",
                      egress, misses, records, low, high));
endtask

// Each round puts a short express frame on the line at a class-0 open, then a short class-0 host
// frame that fits behind it, then a longer express frame. When the second express frame reaches
// the MAC merge after the permit of the host frame and before its start, the host frame waits
// behind it past the close, so it is abandoned before its start and sent in the next window. That
// interval is short and not visible at the ports, so the send of the second express frame moves
// by 50 ns from round to round.
longint abandon_host_after_ns = 500;
longint abandon_second_after_ns = 550;
localparam longint AbandonSecondStepNs = 50;

typedef struct {
  longint serial;
  longint close_at;
  int resumes;
  int errored_finals;
} abandon_round_t;

abandon_round_t abandon_rounds[$];

task automatic abandon_directed(int egress, int first_src, int second_src, longint base,
                                longint cycle, longint shared, int rounds);
  for (int r = 0; r < rounds; r++) begin
    longint open_at = closed_next(base, cycle, 0, 1_000);
    bytes_t held = make_frame(HostPort, 0, egress, random_between(64, 100));
    abandon_round_t round;
    round.serial = frame_serial(held);
    round.close_at = open_at + shared;

    closed_wait_until(open_at);
    round.resumes = abandon_resumes;
    round.errored_finals = mm_tx[egress].errored_finals;
    fork
      send_frame(first_src, make_frame(first_src, 0, egress, 160, 1, ExpressPcp));
      begin
        closed_wait_until(open_at + abandon_host_after_ns);
        abandon_host_send(held[0:held.size()-5]);
      end
      begin
        closed_wait_until(open_at + abandon_second_after_ns + r * AbandonSecondStepNs);
        send_frame(second_src, make_frame(second_src, 0, egress, random_between(300, 340), 1,
                                          ExpressPcp));
      end
    join

    closed_wait_until(open_at + cycle + shared);
    round.resumes = abandon_resumes - round.resumes;
    round.errored_finals = mm_tx[egress].errored_finals - round.errored_finals;
    abandon_rounds.push_back(round);
  end

  // 16 more writes into the preemptable FIFO give every tag of the rounds to a new frame
  for (int k = 0; k < 16; k++) send_frame(first_src, make_frame(first_src, 0, egress, 64));
  wait_port_idle(first_src);
endtask

// A round counts when its host frame left once, after its close, and the FIFO was resumed in the
// round with no errored final fragment on the line, so that the frame was returned by an abandon
// before its start and not by a withdrawal or sent ahead of the second express frame.
function automatic int abandon_rounds_proven(int egress);
  int proven = 0;
  foreach (abandon_rounds[r]) begin
    realtime first_start;
    int copies = closed_copies(egress, abandon_rounds[r].serial, first_start);
    real start = gate_check.ptp_at(first_start);
    if (copies == 1 && start > real'(abandon_rounds[r].close_at) &&
        abandon_rounds[r].resumes > 0 && abandon_rounds[r].errored_finals == 0)
      proven++;
    else if (verbose > 0)
      $display("round %0d: host frame %0d left %0d times, first at %0.1f ns against the close at %0d ns, %0d resumes, %0d errored final fragments",
               r, abandon_rounds[r].serial, copies, start, abandon_rounds[r].close_at,
               abandon_rounds[r].resumes, abandon_rounds[r].errored_finals);
  end
  return proven;
endfunction

// Only a copy that waits in its TX FIFO at a close of class 0 can be withdrawn or abandoned
// unstarted, so the closes between the host send of each requested class-0 frame and its start
// on the line bound the requests left unanswered.
function automatic int abandon_closes_crossed(int egress, longint base, longint cycle,
                                              longint shared);
  int crossed = 0;
  foreach (tx_tap[egress].frames[i]) begin
    tb_frame f = tx_tap[egress].frames[i];
    longint serial = frame_serial(f.data);
    real from;
    real to;
    if (!abandon_asked.exists(serial) || smd_start_index(f.sfd) < 0) continue;
    from = gate_check.ptp_at(abandon_asked_at[serial]) - real'(base + shared);
    to = gate_check.ptp_at(f.t_start) - real'(base + shared) + 100.0;
    crossed += int'($floor(to / real'(cycle)) - $floor(from / real'(cycle)));
  end
  return crossed;
endfunction

// Class 0 is preemptable and shares the first part of each cycle with express class 7, which
// then runs alone. Short class-0 frames from the line and the host port can be taken by the MAC
// merge and still wait behind hold or an express frame when class 0 closes, so they are
// abandoned before their start and sent again in a later window.
task automatic preempt_abandon_tag(int egress, int sources[$], longint cycle, longint shared,
                                   real run_ns, real gbps, real host_gap_ns, int rounds = 0);
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{egress};
  int mask = 1 << egress;
  int checked_from;
  int records;
  int misses;
  int proven;
  int crossed;
  int lowest;
  bit [31:0] unanswered;
  int state;
  real low;
  real high;
  realtime end_at;
  merge_counters_t c;
  entry_t clock;
  longint cycle_read;
  bit active;
  bit ok;

  foreach (sources[i]) mask |= 1 << sources[i];
  core_setup();
  fork
    table_handshake_watch();
    abandon_count_resumes(egress);
  join_none
  host_on();
  learn_stations(1, mask);
  merge_attach();
  regs_merge_configure(egress, 1, 1, 1, 0, 8'h01, ok);
  if (!ok) core_finish(", MAC merge configuration refused");
  e.push_back(closed_entry(8'h81, shared));
  e.push_back(closed_entry(8'h80, cycle - shared));
  closed_lists(list_ports, cycle, e, base);
  regs_merge_status(egress, state, active, ok);
  if (!active) sb.fail($sformatf("port %0d preemption not active (state %0d)", egress, state));
  clock_read(clock_map_ptp, cycle_read, clock);
  clock_map_sim = table_handshake_at / 1000.0 + 2.0 * 1.875;
  do regs_table_read(TblHost, HostTblRecord, 0, clock, ok); while (ok && clock[127]);
  taps_keep(1);
  abandon_asked.delete();
  abandon_asked_at.delete();
  abandon_rounds.delete();
  checked_from = gate_check.checked[egress];
  abandon_resumes = 0;
  abandon_count_on = 1;

  if (rounds > 0) begin
    abandon_directed(egress, sources[0], sources[1], base, cycle, shared, rounds);
  end else begin
    end_at = $realtime + run_ns * 1000.0;
    foreach (sources[i]) abandon_line_frames(sources[i], egress, end_at, gbps / sources.size());
    abandon_host_frames(egress, end_at, host_gap_ns);
    wait (senders == 0);
  end
  drain(100_000);
  wait_ns(real'(2 * cycle));
  abandon_count_on = 0;

  abandon_check_records(egress, records, misses, low, high);
  if (gate_check.checked[egress] == checked_from) sb.fail("no frame checked at the MII");
  if (abandon_resumes <= mm_tx[egress].errored_finals)
    sb.fail($sformatf("port %0d: %0d returns after an abandon for %0d errored final fragments, no frame abandoned before its start",
                      egress, abandon_resumes, mm_tx[egress].errored_finals));
  proven = abandon_rounds_proven(egress);
  if (rounds > 0 && proven == 0)
    sb.fail($sformatf("port %0d: no host frame of %0d rounds abandoned before its start", egress,
                      rounds));
  regs_merge_counters(egress, c, ok);
  if (ok && c.holds == 0) sb.fail($sformatf("port %0d: no hold counted", egress));
  host_expect_counter(HostCntRecords, records, "records");
  host_expect_counter(HostCntRecordsLost, 0, "records lost");

  // In the rounds a requested frame is in its FIFO at every close it crosses, and the frames
  // behind give its tag again, so there the bound is also the count.
  crossed = abandon_closes_crossed(egress, base, cycle, shared);
  lowest = rounds > 0 ? crossed : 0;
  host_counter(AbandonCntUnanswered, unanswered);
  if (int'(unanswered) < lowest || int'(unanswered) > crossed)
    sb.fail($sformatf("port %0d: %0d host requests unanswered, expected %0d to %0d for %0d closes crossed by requested class-0 frames",
                      egress, unanswered, lowest, crossed, crossed));

  merge_check_resent(egress);
  merge_check_sent(egress);
  merge_protocol_checks();
  final_checks();
  regs_tx_restarts[egress] = mm_tx[egress].errored_finals;
  regs_check_counters();
  regs_check_no_loss();
  core_finish($sformatf(", %0d records within %0.2f..%0.2f ns, %0d returns after an abandon, %0d of %0d rounds abandoned, %0d unanswered, %0d holds, %0d SMD-S and %0d express frames",
                        records, low, high, abandon_resumes, proven, rounds, unanswered, c.holds,
                        mm_tx[egress].preemptable, mm_tx[egress].express));
endtask

// 10G: classes 0 and 7 for 3,000 ns, class 7 alone for 1,000 ns
task automatic test_preempt_abandon_tag();
  int sources[$] = '{0, 2, 3};
  real run_ns = 26_000;
  void'($value$plusargs("abandon_ns=%f", run_ns));
  max_cycles = core_cycles + 300_000 + longint'(run_ns);
  preempt_abandon_tag(1, sources, 4_000, 3_000, run_ns, 6.0, 4_000);
endtask

// 1G: the same list, with directed rounds from 10G ports 0 and 2 and the host
task automatic test_preempt_abandon_tag_gig();
  int sources[$] = '{0, 2};
  int rounds = 8;
  void'($value$plusargs("abandon_rounds=%d", rounds));
  void'($value$plusargs("abandon_host_ns=%d", abandon_host_after_ns));
  void'($value$plusargs("abandon_second_ns=%d", abandon_second_after_ns));
  max_cycles = core_cycles + 300_000 + longint'(rounds) * 8_000;
  preempt_abandon_tag(NumXg, sources, 4_000, 3_000, 0, 0, 0, rounds);
endtask

task automatic run_closed_gate_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "gate_other_mac_permit": test_gate_other_mac_permit();
    "gate_step_permit": test_gate_step_permit();
    "preempt_window_open": test_preempt_window_open();
    "gate_too_long_edge": test_gate_too_long_edge();
    "gate_too_long_wrap": test_gate_too_long_wrap();
    "gate_too_long_swap": test_gate_too_long_swap();
    "gate_too_long_hold": test_gate_too_long_hold();
    "gate_too_long_hold_past": test_gate_too_long_hold_past();
    "gate_too_long_rtag": test_gate_too_long_rtag();
    "gate_too_long_mass": test_gate_too_long_mass();
    "gate_too_long_fits_new": test_gate_too_long_fits_new();
    "preempt_abandon_tag": test_preempt_abandon_tag();
    "preempt_abandon_tag_gig": test_preempt_abandon_tag_gig();
    default: handled = 1'b0;
  endcase
endtask
