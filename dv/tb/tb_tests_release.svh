// withdrawal of frames that miss their window

int release_withdrawals[NumLine];
bit release_count_on;

// withdraw requests of the scheduler, per port, both MACs
task automatic release_count_withdrawals();
  forever begin
    @(posedge clk_core);
    if (!release_count_on) continue;
    for (int p = 0; p < NumLine; p++) begin
      release_withdrawals[p] += int'(dut.u_egress_sched.tx_withdraw[p][0]) +
          int'(dut.u_egress_sched.tx_withdraw[p][1]);
    end
  end
endtask

// a window of class 6, then one of class 7, then every other class; the list is requested with
// its base in the past, so it starts at the first cycle boundary past the lookahead
task automatic release_gate_lists(int ports[$], longint cycle, longint open6, longint open7);
  gate_entry_t e[$];
  e.push_back('{states: 8'h40, interval: open6});
  e.push_back('{states: 8'h80, interval: open7});
  e.push_back('{states: 8'h3F, interval: cycle - open6 - open7});
  release_lists(ports, cycle, e);
endtask

// Entry k of a list with bit k of held set sets and holds. With any bit set, every other entry
// sets and releases.
task automatic release_lists(int ports[$], longint cycle, gate_entry_t e[$],
                             bit [7:0] held = '0);
  longint now = gate_ptp_ns();
  longint base = (now / cycle) * cycle;
  longint start = 0;
  foreach (ports[i]) begin
    gate_write_list(ports[i], base, cycle, e);
    if (held != 0)
      foreach (e[k]) begin
        entry_t w = '0;
        w[31:0] = 32'(e[k].interval);
        w[39:32] = e[k].states;
        w[41:40] = 2'(held[k] ? GateOpSetAndHold : GateOpSetAndRelease);
        tbl_write(GateTable, GateSelEntry, (ports[i] << 8) | k, w);
      end
    tbl_write(GateTable, GateSelSwap, ports[i] << 8, '0);
    gate_accept(ports[i], base, cycle, e, now);
    if (gate_segs[ports[i]].size() > 0 && gate_segs[ports[i]][$].start > start)
      start = gate_segs[ports[i]][$].start;
  end
  while (gate_ptp_ns() < start + cycle) wait_ns(500);
endtask

task automatic release_start(int ports_mask);
  foreach (release_withdrawals[p]) release_withdrawals[p] = 0;
  gate_start(ports_mask);
  fork
    release_count_withdrawals();
  join_none
  release_count_on = 1;
endtask

// free cells and copy descriptors back at the capacity of the buffer
task automatic release_check_capacity();
  int waited = 0;
  while ((int'(dut.u_bufmgr.free_cells) != CfgFull.num_cells ||
          int'(dut.u_bufmgr.free_copies) != CfgFull.num_copies) && waited < 40) begin
    wait_ns(500);
    waited++;
  end
  if (int'(dut.u_bufmgr.free_cells) != CfgFull.num_cells)
    sb.fail($sformatf("free cells %0d after the drain, capacity %0d", dut.u_bufmgr.free_cells,
                      CfgFull.num_cells));
  if (int'(dut.u_bufmgr.free_copies) != CfgFull.num_copies)
    sb.fail($sformatf("free copies %0d after the drain, capacity %0d", dut.u_bufmgr.free_copies,
                      CfgFull.num_copies));
endtask

function automatic int release_class_of(tb_frame f);
  if (f.data.size() < 16) return -1;
  return (f.data[12] == 8'h81 && f.data[13] == 8'h00) ? int'(f.data[14] >> 5) : 0;
endfunction

// Class-6 frames of 1,000 bytes fit one to a class-6 window of 1,500 ns, so the next one waits
// for its permit when the window closes and is withdrawn. The class-7 frames behind it must
// leave in their own windows while class 6 still has a backlog, and every frame once and in
// order.
task automatic test_release_withdraw();
  int ports[$] = '{1};
  realtime class6_start[$];
  realtime class7_last = 0;
  int class7_frames = 0;
  max_cycles = core_cycles + 400_000;
  release_start('b11);
  release_gate_lists(ports, 4_000, 1_500, 1_500);
  fork
    gate_send(0, 1, 10, 1000, 6);
    gate_send(0, 1, 20, 300, 7);
  join
  drain(120_000);
  release_count_on = 0;
  release_check_capacity();
  foreach (tx_tap[1].frames[i]) begin
    tb_frame f = tx_tap[1].frames[i];
    if (f.t_start < gate_check_from_ps) continue;
    if (release_class_of(f) == 6) class6_start.push_back(f.t_start);
    if (release_class_of(f) == 7) begin
      class7_frames++;
      if (f.t_start > class7_last) class7_last = f.t_start;
    end
  end
  class6_start.sort();
  if (release_withdrawals[1] < 5)
    sb.fail($sformatf("%0d withdrawals on port 1, at least 5 expected", release_withdrawals[1]));
  if (class6_start.size() != 10 || class7_frames != 20)
    sb.fail($sformatf("port 1 sent %0d class-6 and %0d class-7 frames, 10 and 20 expected",
                      class6_start.size(), class7_frames));
  else if (class7_last >= class6_start[5])
    sb.fail($sformatf("last class-7 frame at %0.1f ns, after the sixth class-6 frame at %0.1f ns",
                      class7_last / 1000.0, class6_start[5] / 1000.0));
  gate_finish($sformatf("%0d withdrawals", release_withdrawals[1]));
endtask

// Withdrawals on two ports while other ports reuse the freed cells, and every frame must leave
// with its own bytes. Frames of classes 6 and 7 stay below 1,211 bytes, the longest that fits a
// 1,000 ns window with the reset permit margin, because a longer one never gets a permit and holds
// its queue for good.
task automatic test_release_withdraw_load();
  int ports[$] = '{1, 2};
  max_cycles = core_cycles + 500_000;
  release_start('b111_1111);
  release_gate_lists(ports, 3_000, 1_000, 1_000);
  fork
    for (int k = 0; k < 16; k++) gate_send(0, 1, 1, 700 + 25 * k, 6);
    for (int k = 0; k < 24; k++) gate_send(0, 1, 1, 64 + 45 * k, 7);
    for (int k = 0; k < 16; k++) gate_send(3, 2, 1, 1100 - 25 * k, 6);
    for (int k = 0; k < 24; k++) gate_send(3, 2, 1, 100 + 30 * k, 7);
    for (int k = 0; k < 60; k++) gate_send(4, 5, 1, (k % 2 == 0) ? 64 : 1500, k % 8);
    for (int k = 0; k < 60; k++) gate_send(6, 5, 1, 64 + 23 * k, 0);
  join
  drain(150_000);
  release_count_on = 0;
  release_check_capacity();
  if (release_withdrawals[1] + release_withdrawals[2] < 4)
    sb.fail($sformatf("%0d withdrawals on ports 1 and 2, at least 4 expected",
                      release_withdrawals[1] + release_withdrawals[2]));
  gate_finish($sformatf("%0d withdrawals", release_withdrawals[1] + release_withdrawals[2]));
endtask

// Abandons with preemption active on ports 1 and 2, while ports 4 and 6 load port 5 as in
// release_withdraw_load. Class 6 is open for 1,200 ns, and its last 500 ns set and hold up to the
// class-7 window. Two class-6 frames of 500 to 590 bytes fit the window counted whole, and the
// second one is on the wire when hold comes, so its remainder is held until the close and
// abandoned in every class-6 window with a backlog. Every class-6 frame stays below 629 bytes,
// the longest preemptable frame that the window rule keeps for the 700 ns released part at the
// reset hold lead and permit margin, since a longer one is discarded at the queue head. Every
// frame must still leave once with its own bytes, no preemptable byte in a closed window, and
// every cell must come back.
task automatic test_release_abandon();
  int ports[$] = '{1, 2};
  longint cycle = 3_200;
  gate_entry_t e[$];
  int abandons = 0;
  int violations = 0;
  int faults = 0;
  max_cycles = core_cycles + 500_000;
  release_start('b111_1111);
  merge_attach();
  foreach (ports[i]) begin
    bit ok;
    regs_merge_configure(ports[i], 1, 1, 1, 0, PreemptableClasses, ok);
    if (!ok) core_finish(", MAC merge configuration refused");
    mm_tx[ports[i]].keep_packets = 1;
  end
  e.push_back('{states: 8'h40, interval: 700});
  e.push_back('{states: 8'h40, interval: 500});
  e.push_back('{states: 8'h80, interval: 1_000});
  e.push_back('{states: 8'h3F, interval: cycle - 2_200});
  release_lists(ports, cycle, e, 8'b0010);
  fork
    for (int k = 0; k < 16; k++) gate_send(0, 1, 1, 500 + 6 * k, 6);
    for (int k = 0; k < 24; k++) gate_send(0, 1, 1, 64 + 45 * k, 7);
    for (int k = 0; k < 16; k++) gate_send(3, 2, 1, 590 - 6 * k, 6);
    for (int k = 0; k < 24; k++) gate_send(3, 2, 1, 100 + 30 * k, 7);
    for (int k = 0; k < 60; k++) gate_send(4, 5, 1, (k % 2 == 0) ? 64 : 1500, k % 8);
    for (int k = 0; k < 60; k++) gate_send(6, 5, 1, 64 + 23 * k, 0);
  join
  drain(150_000);
  release_count_on = 0;
  release_check_capacity();

  // an express frame already waiting at the close can go ahead of the errored final fragment
  foreach (ports[i]) begin
    merge_counters_t c;
    bit ok;
    int port = ports[i];
    if (mm_tx[port].errored_finals == 0)
      sb.fail($sformatf("no remainder abandoned on port %0d, the case is void", port));
    abandons += mm_tx[port].errored_finals;
    violations += merge_gate_violations(port);
    faults += merge_abandon_faults(port, 6, cycle, 1_000);
    merge_check_resent(port);
    merge_check_sent(port);
    regs_merge_counters(port, c, ok);
    if (ok && c.holds < mm_tx[port].errored_finals)
      sb.fail($sformatf("port %0d: %0d holds counted for %0d abandons", port, c.holds,
                        mm_tx[port].errored_finals));
  end
  if (violations != 0)
    sb.fail($sformatf("%0d mPackets on the MII of a closed class", violations));
  if (faults != 0)
    sb.fail($sformatf({"%0d errored final fragments away from their close or without a resend ",
                       "in a later window"}, faults));
  if (release_withdrawals[1] + release_withdrawals[2] == 0)
    sb.fail("no withdrawal on ports 1 and 2");
  merge_protocol_checks();
  gate_finish($sformatf("%0d abandons (%0d and %0d), %0d withdrawals", abandons,
                        mm_tx[1].errored_finals, mm_tx[2].errored_finals,
                        release_withdrawals[1] + release_withdrawals[2]));
endtask

task automatic run_release_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "release_withdraw": test_release_withdraw();
    "release_withdraw_load": test_release_withdraw_load();
    "release_abandon": test_release_abandon();
    default: handled = 1'b0;
  endcase
endtask
