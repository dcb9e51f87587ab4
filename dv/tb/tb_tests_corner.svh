// corner cases of the requirements, one named test each

function automatic bit corner_lost(int seq);
  return seq == 65534 || seq == 65535 || seq == 1;
endfunction

// numbers -8 to 7 around zero from members A and B, B trailing; A loses numbers on both sides of
// zero, which B must then deliver while the history holds numbers from both sides
task automatic test_corner_frer_wrap_window();
  int egress = 2;
  int history[2] = '{8, 32};
  int lag[2] = '{3, 12};
  int straddles[2];
  int passed_high[2];
  bit ok = 1;
  bit written;
  longint da = longint'(FrerDestBase) | 2;
  max_cycles = core_cycles + 800_000;
  frer_setup(1 << egress);
  for (int i = 0; i < 2; i++) begin
    regs_frer_instance(60 + i, frer_default(0, history[i]), written);
    ok &= written;
    regs_frer_stream(200 + 2 * i, 1 << egress, 60 + i, written);
    ok &= written;
    regs_frer_stream(201 + 2 * i, 1 << egress, 60 + i, written);
    ok &= written;
  end
  frer_end_if_refused(ok);
  for (int i = 0; i < 2; i++) begin
    frer_identify(70 + i, FrerMemberA, 200 + 2 * i, written);
    frer_identify(70 + i, FrerMemberB, 201 + 2 * i, written);
    passed_high[i] = -1;
  end
  frer_destination(da, 1 << egress);

  for (int k = -8; k < 8 + lag[1]; k++) begin
    for (int i = 0; i < 2; i++) begin
      int stream = 70 + i;
      int seq = (k + 65536) & 16'hFFFF;
      int late = (k - lag[i] + 65536) & 16'hFFFF;
      if (k < 8 && !corner_lost(seq)) begin
        frer_offer(60 + i, egress, stream, FrerMemberA, seq);
        frer_send(0, frer_frame(stream, FrerMemberA, seq, 64, da));
        passed_high[i] = seq;
      end
      if (k - lag[i] >= -8 && k - lag[i] < 8) begin
        // a number before zero recovered after a number past zero has passed
        if (corner_lost(late) && late >= 32768 && passed_high[i] >= 0 && passed_high[i] < 32768 &&
            ((passed_high[i] - late + 65536) & 16'hFFFF) < history[i])
          straddles[i]++;
        frer_offer(60 + i, egress, stream, FrerMemberB, late);
        frer_send(1, frer_frame(stream, FrerMemberB, late, 64, da), 128);
      end
      wait_ns(300);
    end
  end
  drain(30_000);

  // every number once, the lost ones from member B
  for (int i = 0; i < 2; i++) begin
    int stream = 70 + i;
    if (straddles[i] == 0)
      sb.fail($sformatf("stream %0d: no recovery across zero inside the history, the case is void",
                        stream));
    for (int k = -8; k < 8; k++) begin
      int seq = (k + 65536) & 16'hFFFF;
      longint key = frer_key(stream, seq);
      int n = frer_taps[egress].seen.exists(key) ? frer_taps[egress].seen[key] : 0;
      if (n != 1)
        sb.fail($sformatf("stream %0d number %0d passed %0d times", stream, seq, n));
      else if (corner_lost(seq) && frer_taps[egress].member[key] != FrerMemberB)
        sb.fail($sformatf("stream %0d number %0d, lost by member A, passed from member %0d", stream,
                          seq, frer_taps[egress].member[key]));
    end
  end
  frer_check_port(egress, 1);
  for (int i = 0; i < 2; i++) frer_check_counters(60 + i, 1);
  final_checks();
  core_finish($sformatf(", %0d copies passed, %0d and %0d recoveries across zero", frer_taps[egress].frames,
                        straddles[0], straddles[1]));
endtask

// a swap request and its change time against the rule for a base in the past
task automatic corner_swap(input int list, input longint base, input longint cycle,
                           input gate_entry_t e[$], output longint ct);
  entry_t status;
  gate_seg_t seg;
  longint request, valid_at;
  int count_before;
  int polls = 0;
  ct = -1;
  tbl_read(GateTable, GateSelSwap, list << 8, status);
  count_before = int'(status[95:88]);
  gate_write_list(list, base, cycle, e);
  request = gate_ptp_ns();
  tbl_write(GateTable, GateSelSwap, list << 8, '0);
  do begin
    tbl_read(GateTable, GateSelSwap, list << 8, status);
    polls++;
  end while (!status[81] && polls < 200);
  valid_at = gate_ptp_ns();
  if (!status[81]) begin
    sb.fail($sformatf("list %0d: change time not valid after %0d polls", list, polls));
    return;
  end
  ct = longint'(status[79:32]) * GateNsPerSec + longint'(status[29:0]);
  if (base >= request) sb.fail($sformatf("list %0d: base %0d is not in the past", list, base));
  if (gate_mod(ct - base, cycle) != 0)
    sb.fail($sformatf("list %0d: change time %0d is not a boundary of base %0d and cycle %0d", list,
                      ct, base, cycle));
  if (ct < request + GateLookaheadNs)
    sb.fail($sformatf("list %0d: change time %0d less than the lookahead after the request at %0d",
                      list, ct, request));
  if (ct - cycle >= valid_at + gate_lead(list) + GateLookaheadNs)
    sb.fail($sformatf("list %0d: change time %0d is not the first boundary past the lookahead (request at %0d, status valid at %0d)",
                      list, ct, request, valid_at));
  if (int'(status[95:88]) != count_before + 1)
    sb.fail($sformatf("list %0d: change error count %0d, %0d before the swap", list, status[95:88],
                      count_before));
  $display("list %0d: base %0d, cycle %0d, request at %0d, change time %0d", list, base, cycle,
           request, ct);
  seg.start = ct;
  seg.base = base;
  seg.cycle = cycle;
  seg.entries = e;
  gate_segs[list].push_back(seg);
endtask

// The gates of the list keep the old schedule until the change time and show the new entry 0
// from the first core cycle whose PTP time plus lead is at it; old is -1 for a running list,
// whose old states change on their own.
int corner_switch_errors;

task automatic corner_watch(int list, longint ct, logic [7:0] states, int old);
  longint now;
  bit seen = 0;
  if (ct < 0) return;
  while (gate_ptp_ns() + gate_lead(list) < ct - 200) wait_ns(50);
  while (!seen) begin
    @(negedge clk_core);
    now = gate_ptp_ns() + gate_lead(list);
    if (dut.u_gate.gate_open[list] == states) begin
      seen = 1;
      $display("list %0d: entry 0 from %0d ns (PTP plus lead), change time %0d", list, now, ct);
      if (now - ct < -1 || now - ct > 1) begin
        corner_switch_errors++;
        sb.fail($sformatf("list %0d: gates switched at %0d ns, change time %0d", list, now, ct));
      end
    end else if (now > ct + 100) begin
      corner_switch_errors++;
      sb.fail($sformatf("list %0d: gates %h 100 ns after the change time %0d, entry 0 is %h", list,
                        dut.u_gate.gate_open[list], ct, states));
      seen = 1;
    end else if (old >= 0 && dut.u_gate.gate_open[list] != 8'(old)) begin
      corner_switch_errors++;
      sb.fail($sformatf("list %0d: gates %h before the change time %0d", list,
                        dut.u_gate.gate_open[list], ct));
      seen = 1;
    end
  end
endtask

// swaps whose base times lie in the past: two first swaps, one far and one just behind, and a
// swap of a running list to another cycle
task automatic test_corner_swap_past();
  gate_entry_t first[$];
  gate_entry_t second[$];
  longint now;
  longint ct[3];
  max_cycles = core_cycles + 200_000;
  corner_switch_errors = 0;
  gate_start('b1_0000_0011);
  gate_two_windows(1_500, 2_500, first);
  corner_swap(1, 1_234, 4_000, first, ct[0]);
  now = gate_ptp_ns();
  corner_swap(NumXg, now - 700, 4_000, first, ct[1]);
  fork
    corner_watch(1, ct[0], first[0].states, 8'hFF);
    corner_watch(NumXg, ct[1], first[0].states, 8'hFF);
    begin
      gate_send(0, 1, 10, 600, 7);
      gate_send(0, NumXg, 4, 200, 7);
      gate_send(0, 1, 8, 300, 0);
    end
  join

  // list 1 running; its new entry 0 differs from both of its old entries
  second.push_back('{states: 8'hC3, interval: 700});
  second.push_back('{states: 8'h3C, interval: 1_800});
  now = gate_ptp_ns();
  corner_swap(1, now - 3 * 2_500 + 77, 2_500, second, ct[2]);
  fork
    corner_watch(1, ct[2], second[0].states, -1);
    begin
      gate_send(0, 1, 16, 500, 7);
      gate_send(0, 1, 16, 400, 1);
      gate_send(0, 1, 10, 300, 2);
    end
  join
  gate_wait_running(ct[2] + 5_000);
  gate_send(0, 1, 8, 200, 6);
  gate_finish($sformatf("three swaps with past bases, %0d switch errors", corner_switch_errors));
endtask

// Multicast frames to four 10G ports from two sources, so that every egress of the group is backed
// up; one of them loses its link while both of its classes hold copies.
task automatic test_corner_link_down_shared();
  int down = 1;
  int group_mask = (1 << 1) | (1 << 2) | (1 << 4) | (1 << 5);
  int others = group_mask & ~(1 << down);
  longint da = 48'h01_5C_00_00_00_21;
  bytes_t f[$];
  realtime t_down;
  int down_cells, down_queues, free_cells, free_copies;
  int late_starts = 0;
  int sent_before = 0;
  max_cycles = core_cycles + 300_000;
  core_setup();
  core_port(3, 1, 1, 0, 1, 5);
  taps_keep(1);
  mcast_write(da, 0, group_mask, 21);
  void'(tsn_dpi_fdb_static(da, 0, group_mask));
  learn_stations(1, (1 << 0) | (1 << 3));

  // two sources into one 10G egress back it up, class 0 from port 0 and class 5 from port 3
  for (int k = 0; k < 10; k++) begin
    f.push_back(make_frame(0, 0, 0, 1000, 0, 0, 0, da));
    f.push_back(make_frame(3, 0, 0, 1000, 0, 0, 0, da));
  end
  fork
    for (int k = 0; k < 20; k += 2) send_frame(0, f[k]);
    for (int k = 1; k < 20; k += 2) send_frame(3, f[k]);
  join_none
  wait_ns(9_000);
  t_down = $realtime;
  xg_link_up[down] = 0;
  tsn_dpi_release_port(down);
  tsn_dpi_set_link(down, 0);
  sb.err_ok_from[down] = t_down - 20_000_000.0;
  sb.err_ok_to[down] = t_down + 1_000_000.0;

  // the down port gives up its cells while the other ports still hold them
  wait_ns(2_000);
  port_cells(down, down_cells, down_queues);
  read_free(free_cells, free_copies);
  if (down_cells != 0 || down_queues != 0)
    sb.fail($sformatf("port %0d holds %0d cells (%0d in its queues) 2 us after its link went down",
                      down, down_cells, down_queues));
  if (free_cells >= int'(buffer_cells))
    sb.fail("no cell was held at the link loss, the case is void");
  wait_port_idle(0);
  wait_port_idle(3);
  for (int k = 0; k < 4; k++) begin
    f.push_back(make_frame(0, 0, 0, 500, 0, 0, 0, da));
    send_frame(0, f[$]);
  end
  drain(150_000);

  foreach (start_tap[down].frames[i]) begin
    if (start_tap[down].frames[i].t_start > t_down + 1_000_000.0) late_starts++;
    else sent_before++;
  end
  if (late_starts != 0)
    sb.fail($sformatf("port %0d started %0d frames more than 1 us after its link went down", down,
                      late_starts));
  if (sent_before >= 20) sb.fail("the port had sent every frame before its link went down, the case is void");
  foreach (f[k]) expect_ports_except($sformatf("frame %0d", k), f[k], others, down);
  wait_idle_buffer("after the link went down");

  // back up: the port takes copies again
  xg_link_up[down] = 1;
  tsn_dpi_set_link(down, 1);
  wait_ns(2_000);
  for (int k = 0; k < 3; k++) begin
    f.push_back(make_frame(3, 0, 0, 200, 0, 0, 0, da));
    send_frame(3, f[$]);
  end
  drain(30_000);
  for (int k = f.size() - 3; k < f.size(); k++)
    expect_ports($sformatf("frame %0d after link up", k), f[k], group_mask);
  wait_idle_buffer("after the link came back");
  tx_counters_check();
  final_checks();
  core_finish($sformatf(", %0d frames sent by port %0d before its link went down, %0d of %0d cells free at the loss",
                        sent_before, down, free_cells, buffer_cells));
endtask

// uncorrectable-error records seen on the fault record port
fault_rec_t corner_records[$];
bit corner_records_on;

task automatic corner_record_watch();
  forever begin
    @(posedge clk_core);
    if (corner_records_on && fault_rec_valid && fault_rec.fault_class == FaultUncorrectable)
      corner_records.push_back(fault_rec);
  end
endtask

// target of the tb_upset checkers for one data bank of the cell buffer
function automatic int corner_cell_bank();
  int best = -1;
  for (int t = 0; t < tb_upset_pkg::target_path.size(); t++)
    if (tb_upset_pkg::target_depth[t] == Cfg.num_cells &&
        (best < 0 || tb_upset_pkg::target_width[t] > tb_upset_pkg::target_width[best]))
      best = t;
  return best;
endfunction

task automatic corner_flip(int target, int word, int bit_index);
  tb_upset_pkg::upset_t u;
  while (tb_upset_pkg::request[target] >= 0) @(posedge clk_core);
  u.target = target;
  u.word = word;
  u.bit_index = bit_index;
  u.expected_index = -1;
  u.injected = -1;
  u.used = -1;
  u.state = tb_upset_pkg::UpsetQueued;
  tb_upset_pkg::upsets.push_back(u);
  tb_upset_pkg::request[target] = tb_upset_pkg::upsets.size() - 1;
  @(posedge clk_core);
endtask

// A 1,522-byte frame replicated to two 10G ports. The second port takes express frames and has
// preemption configured, so its copy is preempted once preemption is built. A double-bit error is
// placed in cell 8 of the frame while the first copy is on the wire.
task automatic test_corner_ue_replicated();
  int src = 0;
  int first_port = 1;
  int second_port = 2;
  int express_src = 3;
  int bad_cell = 8;
  int cells = 12;
  int mask = (1 << first_port) | (1 << second_port);
  longint da = 48'h01_5C_00_00_00_31;
  int bank;
  int armed_from;
  int words[$];
  longint written_at[$];
  bytes_t frame;
  longint serial;
  realtime deadline;
  int ue_errors;
  bit ok;
  entry_t e;
  max_cycles = core_cycles + 300_000;
  core_setup();
  merge_attach();
  regs_merge_configure(second_port, 1, 1, 10, 0, PreemptableClasses, ok);
  if (!ok) sb.fail("MAC merge configuration refused, preemption is not built");
  taps_keep(1);
  mcast_write(da, 0, mask, 22);
  void'(tsn_dpi_fdb_static(da, 0, mask));
  learn_stations(1, (1 << src) | (1 << express_src) | mask);
  drain(5_000);
  fork
    corner_record_watch();
  join_none
  fault_ack = '1;

  // Every word of one bank takes a single flip first. The frame then overwrites the words of its
  // own cells, which names them in write order, because nothing else is in flight.
  bank = corner_cell_bank();
  if (bank < 0) begin
    sb.fail("no cell bank among the storage targets");
    core_finish();
  end
  armed_from = tb_upset_pkg::upsets.size();
  for (int w = 0; w < Cfg.num_cells; w++) corner_flip(bank, w, 5);
  frame = make_frame(src, 0, 0, 1522, 0, 0, 0, da);
  serial = frame_serial(frame);
  tsn_dpi_set_optional_mask(mask);
  sb.err_ok_from[first_port] = $realtime;
  sb.err_ok_to[first_port] = $realtime + 30_000_000.0;
  sb.err_ok_from[second_port] = $realtime;
  sb.err_ok_to[second_port] = $realtime + 30_000_000.0;
  fork
    send_frame(src, frame);
  join_none

  // the double flip goes into cell 8 as soon as the frame has written it, so both copies start
  // with a clean head and meet the error on their way
  deadline = $realtime + 5_000_000.0;
  while (words.size() <= bad_cell && $realtime < deadline) begin
    repeat (4) @(posedge clk_core);
    words.delete();
    written_at.delete();
    for (int u = armed_from; u < tb_upset_pkg::upsets.size(); u++)
      if (tb_upset_pkg::upsets[u].state == tb_upset_pkg::UpsetOverwritten) begin
        int at = 0;
        while (at < written_at.size() && written_at[at] <= tb_upset_pkg::upsets[u].used) at++;
        words.insert(at, tb_upset_pkg::upsets[u].word);
        written_at.insert(at, tb_upset_pkg::upsets[u].used);
      end
  end
  if (words.size() > bad_cell) begin
    corner_records_on = 1;
    // bits 0 and 8 fall into one code word whether the bank holds one code or lanes of 72 bits,
    // contiguous or interleaved, so the pair is never corrected as two single errors
    corner_flip(bank, words[bad_cell], 0);
    corner_flip(bank, words[bad_cell], 8);
  end else begin
    sb.fail($sformatf("cell %0d of the frame not found in %s", bad_cell,
                      tb_upset_pkg::target_path[bank]));
  end
  wait_port_idle(src);
  wait_ns(200);
  tsn_dpi_set_optional_mask(0);
  if (tb_upset_pkg::upsets.size() > 0) begin
    int overwritten = 0;
    for (int u = armed_from; u < armed_from + Cfg.num_cells; u++)
      if (tb_upset_pkg::upsets[u].state == tb_upset_pkg::UpsetOverwritten) overwritten++;
    if (overwritten != cells)
      sb.fail($sformatf("the frame wrote %0d words of %s, expected %0d", overwritten,
                        tb_upset_pkg::target_path[bank], cells));
  end

  // express frames to the second port while its copy is on the wire
  fork
    for (int k = 0; k < 6; k++) begin
      send_frame(express_src, express_frame(express_src, second_port, 64 + 40 * k));
      wait_ns(150);
    end
  join
  wait_port_idle(express_src);
  drain(40_000);

  // The copy of the second port ends only after the express frames that preempt it, later than
  // the model's pending frames can show, so the outcome waits for a copy on both ports.
  deadline = $realtime + 20_000_000.0;
  while ((count_serial(first_port, serial) == 0 || count_serial(second_port, serial) == 0) &&
         $realtime < deadline)
    wait_ns(200);
  wait_ns(200);

  // each copy that started ends with an error and a bad FCS, and none leaves whole
  ue_errors = sb.errors;
  for (int p = first_port; p <= second_port; p++) begin
    int good = 0;
    int errored = 0;
    int marked = 0;
    foreach (tx_tap[p].frames[i]) begin
      tb_frame t = tx_tap[p].frames[i];
      bit fcs_ok;
      if (frame_serial(t.data) != serial) continue;
      to_dpi(t.data);
      fcs_ok = tsn_dpi_fcs_ok(dpi_buf, t.len()) != 0;
      if (!t.err && !t.no_end && fcs_ok && t.data == frame) good++;
      else begin
        errored++;
        if (t.err && !fcs_ok) marked++;
      end
    end
    if (good != 0) sb.fail($sformatf("port %0d sent the frame with the uncorrectable cell whole", p));
    if (errored > 1) sb.fail($sformatf("port %0d sent %0d copies of the frame", p, errored));
    if (errored != marked)
      sb.fail($sformatf("port %0d ended the frame without both an error mark and a bad FCS", p));
    tbl_read(TblSched, 0, p, e);
    if (e[95:64] != 1)
      sb.fail($sformatf("port %0d counts %0d egress drops, expected 1", p, e[95:64]));
    $display("port %0d: %0d copies with an error end, egress drops %0d", p, errored, e[95:64]);
  end
  if (corner_records.size() == 0)
    sb.fail("no uncorrectable fault recorded after the double-bit error");
  foreach (corner_records[i])
    $display("uncorrectable record: unit %0d index 0x%04h", corner_records[i].unit,
             corner_records[i].index);
  wait_idle_buffer("after the uncorrectable cell");
  ue_errors = sb.errors - ue_errors;
  final_checks();
  core_finish($sformatf(", %0d uncorrectable records, %0d errors in the checks of the outcome",
                        corner_records.size(), ue_errors));
endtask

// A gate closes during a preempted fragment. Class-6 frames fit their 2,000 ns window when they
// start, but a burst of class-7 frames keeps preempting them, so a remainder that cannot end before
// the close is held and abandoned there. Its copy must be sent again from its first byte in a
// later window, every frame must leave once, no preemptable byte may leave while the gate of its
// class is closed, and every cell must come back.
task automatic test_corner_gate_close_fragment();
  int egress = 1;
  int preemptable_src = 0;
  int express_src = 2;
  int ports[$] = '{1};
  longint cycle = 6_000;
  gate_entry_t e[$];
  int violations;
  int abandons;
  merge_counters_t c;
  bit ok;
  max_cycles = core_cycles + 400_000;
  release_start((1 << preemptable_src) | (1 << egress) | (1 << express_src));
  merge_attach();
  regs_merge_configure(egress, 1, 1, 1, 0, PreemptableClasses, ok);
  if (!ok) core_finish(", MAC merge configuration refused");
  mm_tx[egress].keep_packets = 1;
  e.push_back('{states: 8'hC0, interval: 2_000});
  e.push_back('{states: 8'hBF, interval: cycle - 2_000});
  release_lists(ports, cycle, e);

  // express frames about 150 ns apart for the first three cycles
  fork
    gate_send(preemptable_src, egress, 6, 1100, 6);
    for (int k = 0; k < 120; k++) send_frame(express_src, express_frame(express_src, egress, 64), 100);
  join
  drain(100_000);
  release_count_on = 0;
  release_check_capacity();

  abandons = mm_tx[egress].errored_finals;
  violations = merge_gate_violations(egress);
  if (abandons == 0) sb.fail("no remainder abandoned at a gate close, the case is void");
  if (violations != 0)
    sb.fail($sformatf("%0d class-6 mPackets on the MII while the gate of the class was closed",
                      violations));
  merge_check_resent(egress);
  merge_check_sent(egress);
  regs_merge_counters(egress, c, ok);
  if (ok && c.holds < abandons)
    sb.fail($sformatf("%0d holds counted for %0d abandons", c.holds, abandons));
  merge_protocol_checks();
  gate_finish($sformatf("%0d abandons, %0d preempted frames, %0d fragments", abandons,
                        mm_tx[egress].preempted, mm_tx[egress].fragments));
endtask

task automatic run_corner_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "corner_frer_wrap_window": test_corner_frer_wrap_window();
    "corner_swap_past": test_corner_swap_past();
    "corner_ue_replicated": test_corner_ue_replicated();
    "corner_link_down_shared": test_corner_link_down_shared();
    "corner_gate_close_fragment": test_corner_gate_close_fragment();
    default: handled = 1'b0;
  endcase
endtask
