// short preemptable frames taken behind the frame ahead of them at a class-0 close

int eof_short_length = 64;
int eof_second_src = 3;

// last byte of a frame at the MII, as the closed-gate check places it
function automatic realtime eof_line_end(int port, tb_frame f);
  return f.t_start + (port < NumXg ? real'(f.start_lane) * 800.0 : 0.0) +
      real'(7 + f.wire_len) * gate_check.byte_ps(port);
endfunction

function automatic real eof_close_after(longint base, longint cycle, longint shared, real t);
  real k = $floor((t - real'(base) - real'(shared)) / real'(cycle)) + 1.0;
  return real'(base) + k * real'(cycle) + real'(shared);
endfunction

// PTP time from the end of an express frame at its ingress to its end at the egress MII
task automatic eof_express_latency(input int egress, input int src, input int length,
                                   output real latency);
  bytes_t x = make_frame(src, 0, egress, length, 1, ExpressPcp);
  longint serial = frame_serial(x);
  real sent;
  latency = -1.0;
  send_frame(src, x);
  sent = gate_check.ptp_at($realtime);
  wait_ns(4_000);
  foreach (tx_tap[egress].frames[i])
    if (frame_serial(tx_tap[egress].frames[i].data) == serial)
      latency = gate_check.ptp_at(eof_line_end(egress, tx_tap[egress].frames[i])) - sent;
  if (latency < 0) sb.fail($sformatf("port %0d: the express frame of the calibration did not leave", egress));
endtask

// The first express frame is placed to end on the egress line lead ns before a class-0 close.
// The class-0 pair arrives just ahead of it, so the first of the two is taken and then waits
// behind it. The second express frame reaches the MAC merge while that frame is on the line, so
// the short frame taken behind it waits over the close.
task automatic eof_burst(int egress, int express_src, int class0_src, int express_length,
                         int ahead_length, real close, real lead, real latency, real ahead_delay,
                         int second_length, real second_delay);
  real send_at = close - lead - latency;
  bytes_t x = make_frame(express_src, 0, egress, express_length, 1, ExpressPcp);
  bytes_t ahead = make_frame(class0_src, 0, egress, ahead_length);
  bytes_t short_frame = make_frame(class0_src, 0, egress, eof_short_length);
  real ingress_ns = real'(express_length + 20) * gate_check.byte_ps(express_src) / 1000.0;
  closed_wait_until(longint'(send_at - ingress_ns));
  fork
    if (second_length > 0) begin
      wait_ns(real'(express_length + 20) * gate_check.byte_ps(egress) / 1000.0 + second_delay);
      send_frame(eof_second_src, make_frame(eof_second_src, 0, egress, second_length, 1, ExpressPcp));
    end
    begin
      send_frame(express_src, x);
      if ($test$plusargs("show_bursts"))
        $display("express frame due to end %0.1f ns before the close at %0.1f ns",
                 close - gate_check.ptp_at($realtime) - latency, close);
    end
    begin
      wait_ns(ingress_ns + ahead_delay);
      send_frame(class0_src, ahead);
      send_frame(class0_src, short_frame);
    end
  join
endtask

int eof_held_frames;

// frames whose end word the MAC merge held behind the end word of the frame ahead
task automatic eof_count_held(int egress, longint base, longint cycle, longint shared);
  bit held_before = 0;
  forever begin
    @(posedge clk_core);
    if (abandon_count_on && eof_held_behind[egress] && !held_before) begin
      real at = gate_check.ptp_at($realtime);
      real close = eof_close_after(base, cycle, shared, at);
      eof_held_frames++;
      $display("close at %0.1f ns: short end word held behind the frame ahead %0.1f ns before it",
               close, close - at);
    end
    held_before = eof_held_behind[egress];
  end
endtask

// Pairs the start events of the preemptable MAC with the SMD-S mPackets on the line, in order.
// An event ahead of a close whose mPacket starts after the close is a frame taken and not
// started there. If that mPacket starts only after the next open, the frame was abandoned and
// its resent copy has an event of its own. Such a frame counts as taken behind the frame ahead
// when its event came before the end of that frame on the line less the idle start delay,
// because the end word of the frame ahead was then still in the look-ahead buffer.
task automatic eof_pair_starts(input int egress, input longint base, input longint cycle,
                               input longint shared, output int pending, output int behind,
                               output int abandoned, output int late);
  line_item_t line[$] = gate_check.line[egress];
  int smd[$];
  int next = 0;
  int ahead = -1;
  real idle_delay = CheckNever;
  real counted_close = -CheckNever;
  pending = 0;
  behind = 0;
  abandoned = 0;
  late = 0;
  foreach (line[i]) if (smd_start_index(line[i].code) >= 0) smd.push_back(i);
  if ($test$plusargs("show_line")) begin
    foreach (line[i]) begin
      real first = gate_check.ptp_at(line[i].first_at);
      $display("line: class %0d code 0x%02h, %0d bytes, %0.1f to %0.1f ns from the close at %0.1f",
               line[i].tclass, line[i].code, line[i].length,
               first - eof_close_after(base, cycle, shared, first - real'(shared)),
               gate_check.ptp_at(line[i].last_at) - eof_close_after(base, cycle, shared, first - real'(shared)),
               eof_close_after(base, cycle, shared, first - real'(shared)));
    end
    foreach (closed_start_events[m, i]) begin
      real at = gate_check.ptp_at(closed_start_events[m][i]);
      $display("start event of MAC %0d at %0.1f ns from the close at %0.1f", m,
               at - eof_close_after(base, cycle, shared, at - real'(shared)),
               eof_close_after(base, cycle, shared, at - real'(shared)));
    end
  end

  // start delay on an idle line
  foreach (closed_start_events[1][i]) begin
    real event_at = gate_check.ptp_at(closed_start_events[1][i]);
    foreach (line[k]) begin
      real first = gate_check.ptp_at(line[k].first_at);
      if (first < event_at) continue;
      if (smd_start_index(line[k].code) >= 0 && first - event_at < idle_delay &&
          (k == 0 || gate_check.ptp_at(line[k-1].last_at) < event_at))
        idle_delay = first - event_at;
      break;
    end
  end
  if (idle_delay == CheckNever) idle_delay = 0;

  foreach (closed_start_events[1][i]) begin
    real event_at = gate_check.ptp_at(closed_start_events[1][i]);
    real close = eof_close_after(base, cycle, shared, event_at);
    real first;
    if (next >= smd.size()) begin
      sb.fail($sformatf("port %0d: start event at %0.1f ns without an SMD-S mPacket", egress,
                        event_at));
      break;
    end
    first = gate_check.ptp_at(line[smd[next]].first_at);
    if (first < close) begin
      ahead = smd[next];
      next++;
      continue;
    end

    pending++;
    if (ahead >= 0 && close != counted_close &&
        event_at < gate_check.ptp_at(line[ahead].last_at) - idle_delay) begin
      behind++;
      counted_close = close;
      $display("close at %0.1f ns: class-0 frame taken %0.1f ns before the close and %0.1f ns before the end of the %0d-byte SMD-S mPacket ahead, its own mPacket at %0.1f ns",
               close, close - event_at, gate_check.ptp_at(line[ahead].last_at) - event_at,
               line[ahead].length, first);
    end
    if (first < close + real'(cycle - shared)) begin
      late++;
      ahead = smd[next];
      next++;
    end else begin
      abandoned++;
    end
  end
  if (next < smd.size())
    sb.fail($sformatf("port %0d: %0d SMD-S mPackets without a start event", egress,
                      smd.size() - next));
endtask

task automatic preempt_abandon_eof(int egress, longint cycle, longint shared, int express_length,
                                   int ahead_length, int ahead_lengths, int rounds,
                                   real ahead_delay, real second_delay, real sweep_low,
                                   real sweep_high);
  int express_src = 2;
  int class0_src = 0;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{egress};
  int second_length = express_length;
  real hold_ns;
  real latency;
  real spread = 0;
  int checked_from;
  int state;
  int pending;
  int behind;
  int abandoned;
  int late;
  entry_t timing;
  bit active;
  bit ok;

  void'($value$plusargs("ahead_length=%d", ahead_length));
  void'($value$plusargs("ahead_lengths=%d", ahead_lengths));
  void'($value$plusargs("short_length=%d", eof_short_length));
  void'($value$plusargs("express_length=%d", express_length));
  void'($value$plusargs("sweep_low=%f", sweep_low));
  void'($value$plusargs("sweep_high=%f", sweep_high));
  void'($value$plusargs("ahead_delay=%f", ahead_delay));
  void'($value$plusargs("second_length=%d", second_length));
  void'($value$plusargs("second_delay=%f", second_delay));
  closed_start((1 << egress) | (1 << express_src) | (1 << class0_src) | (1 << eof_second_src));
  merge_attach();
  regs_merge_configure(egress, 1, 1, 1, 0, 8'h01, ok);
  if (!ok) core_finish(", MAC merge configuration refused");
  tbl_read(TblSched, ClosedSelPortTiming, egress, timing);
  hold_ns = real'(timing[25:16]) * gate_check.byte_ps(egress) / 1000.0;
  e.push_back(closed_entry(8'h81, shared));
  e.push_back(closed_entry(8'h80, cycle - shared));
  closed_lists(list_ports, cycle, e, base);
  regs_merge_status(egress, state, active, ok);
  if (!active) sb.fail($sformatf("port %0d preemption not active (state %0d)", egress, state));
  eof_express_latency(egress, express_src, express_length, latency);

  checked_from = gate_check.checked[egress];
  gate_check.keep_line = 1;
  gate_check.line[egress].delete();
  abandon_resumes = 0;
  eof_held_frames = 0;
  abandon_count_on = 1;
  fork
    closed_watch_starts(egress);
    abandon_count_resumes(egress);
    eof_count_held(egress, base, cycle, shared);
  join_none

  // The end of the express frame is swept over the wire time of the frame ahead, past the hold
  // lead. The frame ahead grows by one byte per round up to ahead_lengths values, so that its
  // end falls on every byte lane of a 10G word.
  for (int r = 0; r < rounds; r++) begin
    int length = ahead_length + r % ahead_lengths;
    real ahead_ns = real'(length + 20) * gate_check.byte_ps(egress) / 1000.0;
    real lead = hold_ns + ahead_ns * (sweep_low + (sweep_high - sweep_low) * (real'(r) + 0.5) /
                                      real'(rounds));
    real close = real'(closed_next(base, cycle, shared, longint'(lead + latency + 2.0 * ahead_ns) + 3_000));
    eof_burst(egress, express_src, class0_src, express_length, length, close, lead, latency,
              ahead_delay, second_length, second_delay);
  end
  drain(100_000);
  wait_ns(real'(2 * cycle));
  abandon_count_on = 0;
  gate_check.keep_line = 0;

  eof_pair_starts(egress, base, cycle, shared, pending, behind, abandoned, late);
  if (gate_check.checked[egress] == checked_from) sb.fail("no frame checked at the MII");
  if (eof_held_frames == 0)
    sb.fail($sformatf("port %0d: no short end word held behind the end word of the frame ahead, the case is void",
                      egress));
  if (abandon_resumes <= mm_tx[egress].errored_finals)
    sb.fail($sformatf("port %0d: %0d returns after an abandon for %0d errored final fragments, no frame abandoned before its start",
                      egress, abandon_resumes, mm_tx[egress].errored_finals));
  merge_check_resent(egress);
  merge_check_sent(egress);
  merge_protocol_checks();
  final_checks();
  regs_tx_restarts[egress] = mm_tx[egress].errored_finals;
  regs_check_counters();
  regs_check_no_loss();
  core_finish($sformatf(", hold lead %0.1f ns, %0d end words held behind the frame ahead, %0d frames taken and waiting at a close, %0d of them behind the frame ahead, %0d abandoned, %0d started late, %0d returns, %0d preempted",
                        hold_ns, eof_held_frames, pending, behind, abandoned, late, abandon_resumes,
                        mm_tx[egress].preempted));
endtask

// 10G: classes 0 and 7 for 3,000 ns, class 7 alone for 1,000 ns. The frame ahead is long enough
// for the second express frame to preempt it, so that its end word is taken after the resume with
// the look-ahead buffer full.
task automatic test_preempt_abandon_eof();
  int rounds = 24;
  void'($value$plusargs("rounds=%d", rounds));
  max_cycles = core_cycles + 200_000 + 3_000 * rounds;
  preempt_abandon_eof(1, 4_000, 3_000, 600, 128, 8, rounds, -100.0, 35.0, 4.8, 5.6);
endtask

// 1G: classes 0 and 7 for 12,000 ns, class 7 alone for 4,000 ns
task automatic test_preempt_abandon_eof_gig();
  int rounds = 8;
  void'($value$plusargs("rounds=%d", rounds));
  max_cycles = core_cycles + 200_000 + 10_000 * rounds;
  preempt_abandon_eof(NumXg, 16_000, 12_000, 300, 64, 1, rounds, -100.0, 200.0, 0.5, 2.9);
endtask

task automatic run_abandon_eof_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preempt_abandon_eof": test_preempt_abandon_eof();
    "preempt_abandon_eof_gig": test_preempt_abandon_eof_gig();
    default: handled = 1'b0;
  endcase
endtask
