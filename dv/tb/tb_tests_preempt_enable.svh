// preempt_enable set under traffic while a short class-0 frame taken whole waits for the line

typedef struct {
  int ahead_length;
  int short_length;
  int second_length;
  real lead;
  real short_delay;
  real second_lead;
  real write_lead;
} enable_plan_t;

typedef struct {
  longint short_serial;
  real close;
  real ahead_end;
  realtime begin_at;
  realtime write_at;
} enable_round_t;

enable_round_t enable_rounds[$];

// send time at the ingress of a frame whose first byte would reach an idle egress line at
// line_start
function automatic real enable_send_at(int src, int egress, int length, real latency,
                                       real line_start);
  return line_start + real'(length + 8) * gate_check.byte_ps(egress) / 1000.0 - latency -
      real'(length + 20) * gate_check.byte_ps(src) / 1000.0;
endfunction

// An express frame ends on the egress line p.lead ns before a class-0 close. The short class-0
// frame reaches the port while it is on the line, so the MAC merge takes it behind it before it
// starts, at 1G whole. A second express frame would start p.second_lead ns before that end on an
// idle line, and the write that sets preempt_enable starts p.write_lead ns before it.
task automatic enable_round(int egress, int class0_src, int express_src, int second_src,
                            enable_plan_t p, real close, real ahead_latency,
                            real second_latency, output enable_round_t round);
  bytes_t ahead = make_frame(express_src, 0, egress, p.ahead_length, 1, ExpressPcp);
  bytes_t short_frame = make_frame(class0_src, 0, egress, p.short_length);
  bytes_t second = make_frame(second_src, 0, egress, p.second_length, 1, ExpressPcp);
  real ahead_end = close - p.lead;
  real ahead_send = ahead_end - ahead_latency -
      real'(p.ahead_length + 20) * gate_check.byte_ps(express_src) / 1000.0;
  real short_send = ahead_end - ahead_latency + p.short_delay -
      real'(p.short_length + 20) * gate_check.byte_ps(class0_src) / 1000.0;
  real second_send = enable_send_at(second_src, egress, p.second_length, second_latency,
                                    ahead_end - p.second_lead);
  bit ok;

  round.short_serial = frame_serial(short_frame);
  round.close = close;
  round.ahead_end = ahead_end;
  round.begin_at = $realtime;
  fork
    begin
      closed_wait_until(longint'(ahead_send));
      send_frame(express_src, ahead);
    end
    begin
      closed_wait_until(longint'(short_send));
      send_frame(class0_src, short_frame);
    end
    begin
      closed_wait_until(longint'(second_send));
      send_frame(second_src, second);
    end
    begin
      closed_wait_until(longint'(ahead_end - p.write_lead));
      regs_merge_configure(egress, 1, 1, 1, 0, 8'h01, ok);
      round.write_at = gate_check.command_at;
      if (!ok) sb.fail($sformatf("port %0d: preempt_enable write refused", egress));
    end
  join
endtask

function automatic void enable_show_line(int egress, enable_round_t round, real last);
  real from = round.close - 2_000.0;
  foreach (gate_check.line[egress][i]) begin
    line_item_t x = gate_check.line[egress][i];
    real first = gate_check.ptp_at(x.first_at);
    if (first < from || first > last) continue;
    $display("  line: class %0d code 0x%02h, %0d bytes, %0.1f to %0.1f ns", x.tclass, x.code,
             x.length, first - round.close, gate_check.ptp_at(x.last_at) - round.close);
  end
  foreach (closed_start_events[m, i]) begin
    real at = gate_check.ptp_at(closed_start_events[m][i]);
    if (at >= from && at <= last)
      $display("  start event of MAC %0d at %0.1f ns", m, at - round.close);
  end
endfunction

// A round reaches the case when its short frame had its start event before the activation and
// had not started on the line at the close. The short frame is the only one of the preemptable
// MAC in the round, so its take is the first start event of that MAC from the start of the round.
// The event reaches the core after the take, and preempt_enable passes four synchronizer stages
// after the write, so an event less than three transmit clock periods after the write handshake
// still came before the activation.
function automatic int enable_rounds_reached(int egress, real reopen);
  int reached = 0;
  realtime settle = 3.0 * real'(egress < NumXg ? XgPs : GPs);
  foreach (enable_rounds[r]) begin
    enable_round_t round = enable_rounds[r];
    realtime take_at = 0;
    realtime short_at;
    real short_start;
    bit taken = 0;
    bit hit;
    string code = "SFD";
    foreach (closed_start_events[1][i])
      if (closed_start_events[1][i] >= round.begin_at) begin
        take_at = closed_start_events[1][i];
        taken = gate_check.ptp_at(take_at) < round.close;
        break;
      end
    if (closed_copies(egress, round.short_serial, short_at) != 1) continue;
    short_start = gate_check.ptp_at(short_at);
    foreach (tx_tap[egress].frames[i])
      if (frame_serial(tx_tap[egress].frames[i].data) == round.short_serial &&
          smd_start_index(tx_tap[egress].frames[i].sfd) >= 0)
        code = "SMD-S";
    hit = taken && take_at < round.write_at + settle && short_start > round.close;
    if (hit) reached++;
    if (hit || verbose > 0 || $test$plusargs("show_rounds") || $test$plusargs("show_line"))
      $display("round %0d: close at %0.1f ns, express frame ahead due to end at %0.1f, write at %0.1f, short frame taken at %0.1f and started at %0.1f with %s%s",
               r, round.close, round.ahead_end - round.close,
               gate_check.ptp_at(round.write_at) - round.close,
               taken ? gate_check.ptp_at(take_at) - round.close : 0.0, short_start - round.close,
               code, hit ? ", case reached" : "");
    if ($test$plusargs("show_line"))
      enable_show_line(egress, round, round.close + reopen + 1_000.0);
  end
  return reached;
endfunction

task automatic preempt_enable_gate(int egress, longint cycle, longint shared, int rounds,
                                   enable_plan_t plan, real write_low, real write_high);
  int class0_src = 0;
  int express_src = 2;
  int second_src = 3;
  longint base;
  closed_entry_t e[$];
  int list_ports[$] = '{egress};
  real ahead_latency;
  real second_latency;
  real limit_ns = 20_000;
  real reopen = real'(cycle - shared);
  int checked_from;
  int reached;
  int state;
  bit active;
  bit ok;
  entry_t timing;

  void'($value$plusargs("ahead_length=%d", plan.ahead_length));
  void'($value$plusargs("second_length=%d", plan.second_length));
  void'($value$plusargs("lead=%f", plan.lead));
  void'($value$plusargs("short_delay=%f", plan.short_delay));
  void'($value$plusargs("second_lead=%f", plan.second_lead));
  void'($value$plusargs("write_low=%f", write_low));
  void'($value$plusargs("write_high=%f", write_high));
  closed_start((1 << egress) | (1 << class0_src) | (1 << express_src) | (1 << second_src));
  merge_attach();
  regs_merge_configure(egress, 0, 1, 1, 0, 8'h01, ok);
  if (!ok) core_finish(", MAC merge configuration refused");
  tbl_read(TblSched, ClosedSelPortTiming, egress, timing);
  e.push_back(closed_entry(8'h81, shared));
  e.push_back(closed_entry(8'h80, cycle - shared));
  closed_lists(list_ports, cycle, e, base);
  regs_merge_status(egress, state, active, ok);
  if (active) sb.fail($sformatf("port %0d: preemption active with preempt_enable clear", egress));
  eof_express_latency(egress, express_src, plan.ahead_length, ahead_latency);
  eof_express_latency(egress, second_src, plan.second_length, second_latency);

  checked_from = gate_check.checked[egress];
  gate_check.keep_line = 1;
  gate_check.line[egress].delete();
  enable_rounds.delete();
  abandon_resumes = 0;
  abandon_count_on = 1;
  fork
    closed_watch_starts(egress);
    abandon_count_resumes(egress);
  join_none

  // the write swept from write_high to write_low ns before the end of the express frame ahead
  for (int r = 0; r < rounds; r++) begin
    enable_round_t round;
    enable_plan_t p = plan;
    real ahead_ns = real'(p.ahead_length + 20) * gate_check.byte_ps(express_src) / 1000.0;
    real close;
    p.short_length = random_between(64, 123);
    p.write_lead = write_high - (write_high - write_low) * (real'(r) + 0.5) / real'(rounds);
    stop_tag_set(egress, 0, limit_ns);
    close = real'(closed_next(base, cycle, shared,
                              longint'(p.lead + ahead_latency + ahead_ns + p.write_lead) + 2_000));
    enable_round(egress, class0_src, express_src, second_src, p, close, ahead_latency,
                 second_latency, round);
    enable_rounds.push_back(round);

    // a short frame abandoned at the close is sent again after the reopen, still under preemption
    closed_wait_until(longint'(close + reopen) + 2_000);
    regs_merge_status(egress, state, active, ok);
    if (ok && !active)
      sb.fail($sformatf("port %0d: preemption not active after the write of round %0d", egress, r));
  end
  stop_tag_set(egress, 0, limit_ns);
  drain(100_000);
  wait_ns(real'(2 * cycle));
  abandon_count_on = 0;
  gate_check.keep_line = 0;

  reached = enable_rounds_reached(egress, reopen);
  foreach (enable_rounds[r])
    closed_expect_sent(egress, enable_rounds[r].short_serial, 1, "a short class-0 frame");
  if (gate_check.checked[egress] == checked_from) sb.fail("no frame checked at the MII");
  if (reached == 0)
    sb.fail($sformatf("port %0d: no short class-0 frame taken before preemption became active waited over a close in %0d rounds, the case is void",
                      egress, rounds));
  merge_check_resent(egress);
  merge_check_sent(egress);
  merge_protocol_checks();
  final_checks();
  regs_tx_restarts[egress] = mm_tx[egress].errored_finals;
  regs_check_counters();
  regs_check_no_loss();
  core_finish($sformatf(", hold lead %0d bytes, %0d of %0d rounds reached the case, %0d returns after an abandon, %0d SMD-S and %0d SFD frames",
                        int'(timing[25:16]), reached, rounds, abandon_resumes,
                        mm_tx[egress].preemptable, mm_tx[egress].express));
endtask

// 10G: classes 0 and 7 for 3,000 ns, class 7 alone for 1,000 ns
task automatic test_preempt_enable_gate();
  int rounds = 12;
  enable_plan_t plan = '{ahead_length: 600, short_length: 64, second_length: 200, lead: 250.0,
                         short_delay: 100.0, second_lead: 30.0, write_lead: 0.0};
  void'($value$plusargs("rounds=%d", rounds));
  max_cycles = core_cycles + 200_000 + 8_000 * rounds;
  preempt_enable_gate(1, 4_000, 3_000, rounds, plan, 0.0, 200.0);
endtask

// 1G: classes 0 and 7 for 12,000 ns, class 7 alone for 4,000 ns
task automatic test_preempt_enable_gate_gig();
  int rounds = 12;
  enable_plan_t plan = '{ahead_length: 300, short_length: 64, second_length: 200, lead: 1_800.0,
                         short_delay: 300.0, second_lead: 200.0, write_lead: 0.0};
  void'($value$plusargs("rounds=%d", rounds));
  max_cycles = core_cycles + 200_000 + 25_000 * rounds;
  preempt_enable_gate(NumXg, 16_000, 12_000, rounds, plan, 155.0, 235.0);
endtask

task automatic run_preempt_enable_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preempt_enable_gate": test_preempt_enable_gate();
    "preempt_enable_gate_gig": test_preempt_enable_gate_gig();
    default: handled = 1'b0;
  endcase
endtask
