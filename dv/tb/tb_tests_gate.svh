// gate control lists at the MII

localparam int GateTable = 10;
localparam int GateTimeTable = 5;
localparam int GateSelEntry = 0;
localparam int GateSelBase = 2;
localparam int GateSelCycle = 3;
localparam int GateSelSwap = 4;
localparam int GateOpSetAndHold = 1;
localparam int GateOpSetAndRelease = 2;
localparam int GateStreamLists = 64;
localparam longint GateLookaheadNs = 16_384;
localparam longint GateLeadXgNs = 44;
localparam longint GateLeadGNs = 60;
localparam longint GateQueueNs = 2 * (NumLine + 1 + GateStreamLists) * 200;
localparam longint GateNsPerSec = 1_000_000_000;

typedef struct {
  logic [7:0] states;
  longint interval;
} gate_entry_t;

typedef struct {
  longint start;
  longint base;
  longint cycle;
  gate_entry_t entries[$];
} gate_seg_t;

gate_seg_t gate_segs[NumLine+1][$];
int gate_violations;
longint gate_violation_max_ns;
int gate_frames_checked;
int gate_meas_count;
longint gate_meas_min_ps;
longint gate_meas_max_ps;
int gate_meas_errors;
bit gate_meas_on;
longint gate_relax_until;
realtime gate_sample_ps[$];
longint gate_sample_ns[$];
realtime gate_check_from_ps;
realtime gate_step_ps;
realtime gate_resume_ps;
longint gate_step_cycle;
bit [NumLine:0] gate_step_running;
int gate_level_errors;
int gate_level_checks;
int gate_realign_errors;
int gate_realign_checks;

function automatic longint gate_mod(longint a, longint m);
  longint r = a % m;
  return (r < 0) ? r + m : r;
endfunction

function automatic longint gate_ptp_ns();
  return longint'(dut.ptp_now[79:32]) * GateNsPerSec + longint'(dut.ptp_now[31:0]);
endfunction

function automatic longint gate_lead(int port);
  if (port < NumXg) return GateLeadXgNs;
  if (port < NumLine) return GateLeadGNs;
  return 0;
endfunction

// the schedule of a port at a PTP time, from the lists the test wrote
function automatic logic [7:0] gate_model(int port, longint t);
  int s = -1;
  longint off;
  longint sum = 0;
  for (int i = 0; i < gate_segs[port].size(); i++) if (gate_segs[port][i].start <= t) s = i;
  if (s < 0) return 8'hFF;
  off = gate_mod(t - gate_segs[port][s].base, gate_segs[port][s].cycle);
  foreach (gate_segs[port][s].entries[k]) begin
    sum += gate_segs[port][s].entries[k].interval;
    if (off < sum || k == gate_segs[port][s].entries.size() - 1)
      return gate_segs[port][s].entries[k].states;
  end
  return 8'hFF;
endfunction

// PTP time of a simulation time, from samples taken every eight core cycles
function automatic longint gate_ptp_at(realtime t);
  int lo = 0;
  int hi = gate_sample_ps.size() - 1;
  if (hi < 0 || t < gate_sample_ps[0]) return -1;
  while (lo < hi) begin
    int mid = (lo + hi + 1) / 2;
    if (gate_sample_ps[mid] <= t) lo = mid;
    else hi = mid - 1;
  end
  return gate_sample_ns[lo] + longint'((t - gate_sample_ps[lo]) / 1000.0);
endfunction

// every frame on a transmit MII against the gate of its class
function automatic void gate_check_frames();
  for (int p = 0; p < NumLine; p++) begin
    foreach (tx_tap[p].frames[i]) begin
      tb_frame f = tx_tap[p].frames[i];
      longint t_start;
      longint t_end;
      int tclass;
      if (f.data.size() < 16 || f.t_start < gate_check_from_ps) continue;
      tclass = (f.data[12] == 8'h81 && f.data[13] == 8'h00) ? int'(f.data[14] >> 5) : 0;
      gate_frames_checked++;
      // a frame already on the wire at a step belongs to the old time, and one that starts
      // while the lists realign finds every gate closed
      if (gate_step_ps > 0 && f.t_start < gate_step_ps && f.t_end >= gate_step_ps) continue;
      if (gate_step_ps > 0 && f.t_start >= gate_step_ps && f.t_start < gate_resume_ps) begin
        gate_violations++;
        if (gate_violations <= 5)
          $display("gate: port %0d class %0d frame started while the lists realigned", p, tclass);
        continue;
      end
      t_start = gate_ptp_at(f.t_start);
      t_end = gate_ptp_at(f.t_end);
      for (longint t = t_start; t <= t_end; t += 2) begin
        if (!gate_model(p, t)[tclass]) begin
          longint depth = 0;
          for (longint u = t; u <= t_end; u += 2) if (!gate_model(p, u)[tclass]) depth = u - t + 2;
          gate_violations++;
          if (depth > gate_violation_max_ns) gate_violation_max_ns = depth;
          if (gate_violations <= 5)
            $display("gate: port %0d class %0d frame of %0d bytes on the MII from %0d to %0d ns, closed at %0d",
                     p, tclass, f.wire_len, t_start, t_end, t);
          break;
        end
      end
    end
  end
endfunction

// gate outputs in the core against the schedule, every core cycle
task automatic gate_measure();
  logic [NumLine:0][7:0] prev;
  prev = dut.u_gate.gate_open;
  forever begin
    @(negedge clk_core);
    if (!gate_meas_on) continue;
    if (dut.step_announce) begin
      gate_step_ps = $realtime;
      gate_step_cycle = core_cycles;
      gate_resume_ps = gate_step_ps + (GateLookaheadNs + 200) * 1000.0;
      gate_relax_until = core_cycles + (GateLookaheadNs * 1000 / 1875) + 400;
      for (int p = 0; p <= NumLine; p++)
        gate_step_running[p] = gate_segs[p].size() > 0 &&
            gate_segs[p][0].start <= gate_ptp_ns() + gate_lead(p);
    end
    if (core_cycles % 8 == 0) begin
      gate_sample_ps.push_back($realtime);
      gate_sample_ns.push_back(gate_ptp_ns());
    end

    // every running list keeps its gates closed until the resume time after a step
    if (gate_step_ps > 0 && core_cycles > gate_step_cycle + 4 &&
        core_cycles < gate_step_cycle + (GateLookaheadNs - 20) * 1000 / 1876) begin
      for (int p = 0; p <= NumLine; p++) begin
        if (!gate_step_running[p]) continue;
        gate_realign_checks++;
        if (dut.u_gate.gate_open[p] != '0) begin
          gate_realign_errors++;
          if (gate_realign_errors <= 5)
            $display("gate: port %0d gates %h open %0d cycles after the step", p,
                     dut.u_gate.gate_open[p], core_cycles - gate_step_cycle);
        end
      end
    end

    // states away from any transition against the schedule
    if (core_cycles % 8 == 0 && core_cycles > gate_relax_until) begin
      for (int p = 0; p <= NumLine; p++) begin
        longint t = gate_ptp_ns() + gate_lead(p);
        logic [7:0] want;
        if (gate_segs[p].size() == 0) continue;
        want = gate_model(p, t);
        if (gate_model(p, t - 8) != want || gate_model(p, t + 4) != want) continue;
        gate_level_checks++;
        if (dut.u_gate.gate_open[p] != want) begin
          gate_level_errors++;
          if (gate_level_errors <= 5)
            $display("gate: port %0d gates %h, schedule %h at %0d ns", p, dut.u_gate.gate_open[p],
                     want, t);
        end
      end
    end

    for (int p = 0; p <= NumLine; p++) begin
      logic [7:0] now_open = dut.u_gate.gate_open[p];
      longint t = gate_ptp_ns() + gate_lead(p);
      if (core_cycles <= gate_relax_until) begin
        prev[p] = now_open;
        continue;
      end
      for (int c = 0; c < 8; c++) begin
        if (now_open[c] != prev[p][c]) begin
          bit found = 0;
          for (longint ts = t - 6; ts <= t + 3; ts++) begin
            if (gate_model(p, ts)[c] != gate_model(p, ts - 1)[c] && gate_model(p, ts)[c] == now_open[c]) begin
              longint err_ps = (t - ts) * 1000;
              if (gate_meas_count == 0 || err_ps < gate_meas_min_ps) gate_meas_min_ps = err_ps;
              if (gate_meas_count == 0 || err_ps > gate_meas_max_ps) gate_meas_max_ps = err_ps;
              gate_meas_count++;
              found = 1;
              break;
            end
          end
          if (!found) begin
            gate_meas_errors++;
            if (gate_meas_errors <= 5)
              $display("gate: port %0d class %0d changed to %0d at %0d ns with no transition near",
                       p, c, now_open[c], t);
          end
        end
      end
      prev[p] = now_open;
    end
  end
endtask

// list writes; a list is one segment of the model once its change time is read back
task automatic gate_write_list(int list, longint base, longint cycle, gate_entry_t entries[$]);
  entry_t e;
  foreach (entries[k]) begin
    e = '0;
    e[31:0] = 32'(entries[k].interval);
    e[39:32] = entries[k].states;
    tbl_write(GateTable, GateSelEntry, (list << 8) | k, e);
  end
  e = '0;
  e[29:0] = 30'(base % GateNsPerSec);
  e[79:32] = 48'(base / GateNsPerSec);
  tbl_write(GateTable, GateSelBase, list << 8, e);
  e = '0;
  e[31:0] = 32'(cycle);
  e[72:64] = 9'(entries.size());
  tbl_write(GateTable, GateSelCycle, list << 8, e);
endtask

task automatic gate_accept(int list, longint base, longint cycle, gate_entry_t entries[$],
                           longint request);
  entry_t status;
  gate_seg_t seg;
  longint ct;
  longint earliest;
  int polls = 0;
  do begin
    tbl_read(GateTable, GateSelSwap, list << 8, status);
    polls++;
  end while (!status[81] && polls < 200);
  ct = longint'(status[79:32]) * GateNsPerSec + longint'(status[29:0]);
  earliest = request + gate_lead(list < NumLine ? list : NumLine) + GateLookaheadNs;
  if (!status[81]) sb.fail($sformatf("gate list %0d change time not known", list));
  else if (base >= earliest + GateQueueNs) begin
    if (ct != base) sb.fail($sformatf("gate list %0d change time %0d, base %0d", list, ct, base));
  end else if (ct < earliest || ct >= earliest + GateQueueNs + cycle ||
               gate_mod(ct - base, cycle) != 0)
    sb.fail($sformatf("gate list %0d change time %0d, base %0d cycle %0d request %0d", list, ct,
                      base, cycle, request));
  if (list > NumLine) return;
  seg.start = ct;
  seg.base = base;
  seg.cycle = cycle;
  seg.entries = entries;
  gate_segs[list].push_back(seg);
endtask

// class 7 alone for open_ns, then every class but 7
function automatic void gate_two_windows(longint open_ns, longint rest_ns, ref gate_entry_t e[$]);
  e.delete();
  e.push_back('{states: 8'h80, interval: open_ns});
  e.push_back('{states: 8'h7F, interval: rest_ns});
endfunction

task automatic gate_start(int ports_mask);
  gate_violations = 0;
  gate_violation_max_ns = 0;
  gate_frames_checked = 0;
  gate_meas_count = 0;
  gate_meas_errors = 0;
  gate_level_errors = 0;
  gate_level_checks = 0;
  gate_realign_errors = 0;
  gate_realign_checks = 0;
  gate_relax_until = 0;
  gate_step_ps = 0;
  gate_step_running = '0;
  foreach (gate_segs[p]) gate_segs[p].delete();
  install_taps();
  learn_stations(1, ports_mask);
  taps_keep(1);
  gate_check_from_ps = $realtime;
  fork
    gate_measure();
  join_none
  gate_meas_on = 1;
endtask

task automatic gate_send(int src, int dst, int count, int len, int pcp);
  for (int k = 0; k < count; k++) begin
    int n = tsn_dpi_gen_directed(src, 0, dst, len, 1, pcp, 1, dpi_buf);
    send_on(src, from_dpi(n));
  end
endtask

task automatic gate_finish(string what);
  drain(100_000);
  gate_meas_on = 0;
  gate_check_frames();
  final_checks();
  if (gate_violations > 0)
    sb.fail($sformatf("%0d frames on the MII of a closed class, up to %0d ns inside", gate_violations,
                      gate_violation_max_ns));
  if (gate_meas_errors > 0)
    sb.fail($sformatf("%0d gate changes away from any scheduled transition", gate_meas_errors));
  if (gate_level_errors > 0)
    sb.fail($sformatf("%0d of %0d gate samples away from the schedule", gate_level_errors,
                      gate_level_checks));
  if (gate_realign_errors > 0)
    sb.fail($sformatf("%0d of %0d gate samples open while the lists realigned",
                      gate_realign_errors, gate_realign_checks));
  if (gate_meas_count == 0) sb.fail("no gate transition measured");
  if (gate_meas_count > 0 && (gate_meas_min_ps < -1000 || gate_meas_max_ps >= 1875))
    sb.fail($sformatf("gate transitions %0d to %0d ps from schedule", gate_meas_min_ps,
                      gate_meas_max_ps));
  finish($sformatf(", %s, %0d frames checked at the MII, %0d transitions in the core %0d to %0d ps, %0d state samples",
                   what, gate_frames_checked, gate_meas_count, gate_meas_min_ps, gate_meas_max_ps,
                   gate_level_checks));
endtask

// one list from a base just past the lookahead; the setup waits for a whole cycle of it
task automatic gate_setup_port(int port, longint base, longint cycle, gate_entry_t e[$]);
  longint now = gate_ptp_ns();
  gate_write_list(port, base, cycle, e);
  tbl_write(GateTable, GateSelSwap, port << 8, '0);
  gate_accept(port, base, cycle, e, now);
endtask

function automatic longint gate_next_base(longint margin_ns);
  return gate_ptp_ns() + GateLookaheadNs + GateLeadGNs + margin_ns;
endfunction

task automatic gate_wait_running(longint until_ns);
  while (gate_ptp_ns() < until_ns) wait_ns(200);
endtask

// waits for a phase of the cycle of a list, in PTP time
task automatic gate_wait_phase(longint base, longint cycle, longint phase);
  while (gate_mod(gate_ptp_ns() - base - phase, cycle) > 100) wait_ns(50);
endtask

// window of a PTP time at the MII of a port, counted from the base of its list
function automatic longint gate_window(int port, longint base, longint cycle, realtime t);
  longint ptp = gate_ptp_at(t) + gate_lead(port);
  return (ptp - base - gate_mod(ptp - base, cycle)) / cycle;
endfunction

// port 1 and port 8 with class 7 open for a part of the cycle from the base
task automatic gate_setup_two_ports(longint cycle, longint open_ns, longint open_g_ns,
                                    output longint base);
  gate_entry_t e[$];
  base = gate_next_base(3_000);
  gate_two_windows(open_ns, cycle - open_ns, e);
  gate_setup_port(1, base, cycle, e);
  gate_two_windows(open_g_ns, cycle - open_g_ns, e);
  gate_setup_port(NumXg, base, cycle, e);
  gate_wait_running(base + cycle);
endtask

// frames of class 7 queued while its gate is closed, and of class 0 around them
task automatic test_gate_queued();
  longint base;
  max_cycles = core_cycles + 160_000;
  gate_start('b1_0000_0011);
  gate_setup_two_ports(5_000, 2_500, 2_500, base);
  fork
    gate_send(0, 1, 12, 1000, 7);
    gate_send(0, NumXg, 4, 200, 7);
    gate_send(0, 1, 10, 300, 0);
  join
  gate_finish("frames queued before an open");
endtask

// pairs of class-7 frames queued before an open, the second one swept across the guard band;
// each pair has two cycles, so a second frame that misses its window goes alone in the next
task automatic gate_guard_sweep(int port, int src, longint base, longint cycle, longint phase,
                                int first_len, int lens[], output int fit, output int missed);
  realtime from_ps = $realtime;
  tb_frame sent[$];
  fit = 0;
  missed = 0;
  foreach (lens[k]) begin
    gate_wait_phase(base, cycle, phase);
    gate_send(src, port, 1, first_len, 7);
    gate_send(src, port, 1, lens[k], 7);
    wait_ns(cycle + 400);
  end
  wait_ns(2 * cycle);
  foreach (tx_tap[port].frames[i])
    if (tx_tap[port].frames[i].t_start >= from_ps) sent.push_back(tx_tap[port].frames[i]);
  if (sent.size() != 2 * lens.size()) begin
    sb.fail($sformatf("port %0d sent %0d frames of the guard band sweep, expected %0d", port,
                      sent.size(), 2 * lens.size()));
    return;
  end
  for (int k = 0; k < lens.size(); k++) begin
    longint w_first = gate_window(port, base, cycle, sent[2*k].t_start);
    longint w_second = gate_window(port, base, cycle, sent[2*k+1].t_start);
    if (w_second == w_first) fit++;
    else if (w_second == w_first + 1) missed++;
    else
      sb.fail($sformatf("port %0d frame of %0d bytes sent %0d windows after the one before it",
                        port, lens[k], w_second - w_first));
  end
  $display("gate: port %0d guard band sweep, %0d second frames fit, %0d missed", port, fit,
           missed);
  if (fit == 0 || missed == 0)
    sb.fail($sformatf("port %0d guard band sweep did not straddle the close (%0d fit, %0d missed)",
                      port, fit, missed));
endtask

// class-7 frames sent to idle ports while the gate is closed, then the guard band sweep
task automatic test_gate_idle_open();
  gate_entry_t e[$];
  longint base;
  longint base_g;
  int fit[2];
  int missed[2];
  max_cycles = core_cycles + 160_000;
  gate_start('b1_0000_0111);
  base = gate_next_base(3_000);
  base_g = base + 2_000;
  gate_two_windows(1_500, 2_500, e);
  gate_setup_port(1, base, 4_000, e);
  gate_two_windows(3_000, 1_000, e);
  gate_setup_port(NumXg, base_g, 4_000, e);
  gate_wait_running(base_g + 4_000);
  for (int k = 0; k < 6; k++) begin
    gate_send(0, 1, 1, 64 + 100 * k, 7);
    gate_send(0, NumXg, 1, 64, 7);
    wait_ns(2_600 + 370 * k);
  end
  wait_ns(4_000);
  // The second frame fits when the guard band terms of the egress scheduling specification
  // leave room for it. At 10G the read path term applies while the first frame still fills the
  // FIFO, so the limit there lies between about 570 and 1,216 bytes, and the sweep spans both.
  fork
    gate_guard_sweep(1, 0, base, 4_000, 1_600, 600, '{200, 450, 700, 1000, 1300}, fit[0],
                     missed[0]);
    gate_guard_sweep(NumXg, 2, base_g, 4_000, 3_100, 64, '{225, 245, 265, 285, 305}, fit[1],
                     missed[1]);
  join
  gate_finish($sformatf("idle port at the open, guard band %0d fit and %0d missed at 10G, %0d and %0d at 1G",
                        fit[0], missed[0], fit[1], missed[1]));
endtask

// swap with the base far in the past, so the change time is the first boundary past the lookahead
task automatic test_gate_swap_past();
  gate_entry_t e[$];
  longint now;
  max_cycles = core_cycles + 160_000;
  gate_start('b111);
  gate_two_windows(1_500, 2_500, e);
  gate_write_list(1, 1_234, 4_000, e);
  now = gate_ptp_ns();
  tbl_write(GateTable, GateSelSwap, 1 << 8, '0);
  gate_accept(1, 1_234, 4_000, e, now);
  // a base inside the lookahead moves to the next boundary past it
  gate_write_list(2, 0, 4_000, e);
  now = gate_ptp_ns();
  gate_write_list(2, now + GateLookaheadNs / 2, 4_000, e);
  tbl_write(GateTable, GateSelSwap, 2 << 8, '0);
  gate_accept(2, now + GateLookaheadNs / 2, 4_000, e, now);
  gate_wait_running(gate_segs[2][$].start + 4_000);
  fork
    gate_send(0, 1, 14, 700, 7);
    gate_send(0, 1, 14, 200, 3);
    gate_send(0, 2, 10, 500, 7);
  join
  gate_finish("swaps with past bases");
endtask

// every port and stream gate list requested back to back
task automatic test_gate_swap_all();
  gate_entry_t e[$];
  longint request[NumLine+1+GateStreamLists];
  max_cycles = core_cycles + 200_000;
  gate_start((1 << NumLine) - 1);
  gate_two_windows(1_600, 2_400, e);
  for (int l = 0; l < NumLine + 1 + GateStreamLists; l++) gate_write_list(l, 777, 4_000, e);
  for (int l = 0; l < NumLine + 1 + GateStreamLists; l++) begin
    request[l] = gate_ptp_ns();
    tbl_write(GateTable, GateSelSwap, l << 8, '0);
  end
  for (int l = 0; l < NumLine + 1 + GateStreamLists; l++) gate_accept(l, 777, 4_000, e, request[l]);
  fork
    gate_send(0, 1, 12, 600, 7);
    gate_send(2, 3, 12, 600, 1);
    gate_send(4, NumXg + 1, 5, 100, 7);
  join
  gate_finish("all lists swapping together");
endtask

// clock steps in the middle of the class-7 window with frames of the class queued; gates stay
// closed until the lists have realigned
task automatic gate_step_test(longint delta);
  entry_t e;
  longint base;
  int step_ports[2] = '{1, NumXg};
  max_cycles = core_cycles + 160_000;
  gate_start('b1_0000_0011);
  gate_setup_two_ports(5_000, 2_500, 2_500, base);
  // Two windows and a part of a third pass before the step, and a window takes three of the 10G
  // frames and one of the 1G frames, so both ports still hold frames of the class at the step.
  fork
    gate_send(0, 1, 12, 800, 7);
    gate_send(0, NumXg, 5, 150, 7);
    begin
      wait_ns(4_000);
      gate_wait_phase(base, 5_000, 1_000);
      e = '0;
      // a second is beyond the step register, so the clock is set instead
      if (delta > 400_000_000 || delta < -400_000_000) begin
        longint target = gate_ptp_ns() + delta + 500;
        e[61:32] = 30'(target % GateNsPerSec);
        e[111:64] = 48'(target / GateNsPerSec);
        tbl_write(GateTimeTable, 0, 0, e);
      end else begin
        e[31:0] = 32'(delta);
        tbl_write(GateTimeTable, 1, 0, e);
      end
      foreach (gate_segs[p]) if (gate_segs[p].size() > 0) gate_segs[p][0].start = -(64'sd1 <<< 62);
    end
  join
  if (gate_step_ps == 0) sb.fail("no clock step announced");

  // frames of the class waited across the step on both ports
  drain(100_000);
  foreach (step_ports[i]) begin
    int after = 0;
    foreach (tx_tap[step_ports[i]].frames[k]) begin
      tb_frame f = tx_tap[step_ports[i]].frames[k];
      if (gate_step_ps > 0 && f.t_start >= gate_resume_ps && f.data.size() >= 16 &&
          f.data[12] == 8'h81 && f.data[13] == 8'h00 && (f.data[14] >> 5) == 7)
        after++;
    end
    if (after == 0)
      sb.fail($sformatf("port %0d sent no class-7 frame after the lists realigned", step_ports[i]));
  end
  gate_finish($sformatf("step of %0d ns", delta));
endtask

task automatic test_gate_step_30us();
  gate_step_test(30_000);
endtask

task automatic test_gate_step_back_30us();
  gate_step_test(-30_000);
endtask

task automatic test_gate_step_1s();
  gate_step_test(GateNsPerSec);
endtask

task automatic test_gate_step_back_1s();
  gate_step_test(-GateNsPerSec);
endtask

// window rule terms of the egress scheduling specification
localparam int GateSelTiming = 2;
localparam int GateStageXg = 15;
localparam int GateStageG = 2;

// longest egress length that the window rule keeps in a usable time of u ns
function automatic int gate_longest_kept(int port, longint u, int margin);
  longint t = u - 19;
  longint b = port < NumXg ? t + t / 4 : t / 8;
  return int'(b) - 8 - margin - (port < NumXg ? GateStageXg : GateStageG);
endfunction

// One class-0 copy at a time waits at an idle port for a short window of its class, at lengths up
// to the longest that the window rule keeps and one byte more. Every copy kept must start in the
// window it waited for and end by its close, and the longer one is discarded and counted. A
// cycle of 4,000 or 8,000 ns puts its opens at three phases of the 15 ns period of the core clock
// and PTP fraction, so that 15 rounds of five lengths give each length more than one phase.
task automatic gate_open_start(int port, int src, longint cycle, longint open_ns, int margin,
                               int rounds);
  gate_entry_t e[$];
  entry_t timing;
  longint base;
  int longest;
  int lengths[$];
  longint serials[$];
  longint opens[$];
  int kept = 0;
  int dropped = 0;
  int overruns;
  real first_delay = 1.0e9;
  real last_delay = -1.0e9;
  real byte_ns = port < NumXg ? 0.8 : 8.0;
  gate_start((1 << port) | (1 << src));
  tsn_dpi_set_optional_mask(1 << port);
  tbl_read(TblSched, GateSelTiming, port, timing);
  timing[7:0] = 8'(margin);
  tbl_write(TblSched, GateSelTiming, port, timing);
  longest = gate_longest_kept(port, open_ns, margin);
  for (int k = 0; k < rounds; k++) lengths.push_back(longest - 4 + k % 5);
  lengths.push_back(longest + 1);

  base = gate_next_base(3_000);
  e.push_back('{states: 8'h01, interval: open_ns});
  e.push_back('{states: 8'hFE, interval: cycle - open_ns});
  gate_setup_port(port, base, cycle, e);
  gate_wait_running(base + cycle);

  // each copy is queued while the gate is closed, so it waits for the next open, and the next
  // copy follows once it has left or two cycles have passed
  foreach (lengths[k]) begin
    bytes_t f = make_frame(src, 0, port, lengths[k], 1, 0, 1);
    longint now;
    realtime at;
    gate_wait_phase(base, cycle, open_ns + 300);
    now = gate_ptp_ns();
    opens.push_back(base + ((now - base) / cycle + 1) * cycle);
    serials.push_back(frame_serial(f));
    send_frame(src, f);
    while (gate_ptp_ns() < opens[k] + 2 * cycle && closed_copies(port, serials[k], at) == 0)
      wait_ns(200);
  end
  wait_ns(cycle);

  foreach (lengths[k]) begin
    realtime at;
    int n = 0;
    tb_frame sent;
    foreach (tx_tap[port].frames[i]) begin
      if (frame_serial(tx_tap[port].frames[i].data) != serials[k]) continue;
      sent = tx_tap[port].frames[i];
      n++;
    end
    if (lengths[k] > longest) begin
      dropped++;
      if (n != 0)
        sb.fail($sformatf("port %0d: the %0d-byte copy, longer than the %0d bytes kept, left %0d times",
                          port, lengths[k], longest, n));
    end else if (n != 1) begin
      sb.fail($sformatf("port %0d: the %0d-byte copy left %0d times", port, lengths[k], n));
    end else begin
      real first;
      real last;
      real open = real'(opens[k]);
      at = sent.t_start + (port < NumXg ? real'(sent.start_lane) * 800.0 : 0.0);
      first = gate_check.ptp_at(at);
      last = first + real'(7 + sent.wire_len) * byte_ns;
      kept++;
      if (first - open < first_delay) first_delay = first - open;
      if (first - open > last_delay) last_delay = first - open;
      $display("gate: port %0d copy of %0d bytes on the MII from %0.1f to %0.1f ns after the open at %0d ns of the 15 ns period",
               port, lengths[k], first - open, last - open, opens[k] % 15);
      if (first < open - 2.0 * 1.875 || first >= open + real'(open_ns))
        sb.fail($sformatf("port %0d: the %0d-byte copy started %0.1f ns after the open it waited for, outside its window of %0d ns",
                          port, lengths[k], first - open, open_ns));
    end
  end
  tbl_read(TblSched, 0, port, timing);
  overruns = int'(timing[127:96]);
  if (overruns != dropped)
    sb.fail($sformatf("port %0d: %0d overruns counted, expected %0d", port, overruns, dropped));
  gate_finish($sformatf("window of %0d ns, margin %0d, %0d copies kept up to %0d bytes starting %0.1f to %0.1f ns after the open, %0d discarded",
                        open_ns, margin, kept, longest, first_delay, last_delay, dropped));
endtask

// class 0 open 400 ns of 4,000 at 10G with the reset margin, copies of 433 to 437 bytes
task automatic test_gate_open_start_10g();
  max_cycles = core_cycles + 160_000;
  gate_open_start(1, 0, 4_000, 400, 16, 15);
endtask

// class 0 open 2,000 ns of 8,000 at 1G with no margin, copies of 233 to 237 bytes
task automatic test_gate_open_start_gig();
  max_cycles = core_cycles + 200_000;
  gate_open_start(NumXg, 0, 8_000, 2_000, 0, 15);
endtask

task automatic run_gate_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "gate_queued": test_gate_queued();
    "gate_idle_open": test_gate_idle_open();
    "gate_swap_past": test_gate_swap_past();
    "gate_swap_all": test_gate_swap_all();
    "gate_step_30us": test_gate_step_30us();
    "gate_step_back_30us": test_gate_step_back_30us();
    "gate_step_1s": test_gate_step_1s();
    "gate_step_back_1s": test_gate_step_back_1s();
    "gate_open_start_10g": test_gate_open_start_10g();
    "gate_open_start_gig": test_gate_open_start_gig();
    default: handled = 1'b0;
  endcase
endtask
