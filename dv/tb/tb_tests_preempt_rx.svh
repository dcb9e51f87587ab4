// receive errors of the MAC merge sublayer, its counters and the abandon of held remainders

typedef enum int {
  RxBadCount,
  RxNoStart,
  RxStartInStart,
  RxBadMcrc,
  RxCut
} rx_error_e;

typedef struct packed {
  int assembly_errors;
  int smd_errors;
  int reassembled;
  int fragments_received;
} merge_rx_counts_t;

function automatic merge_rx_counts_t merge_rx_of(merge_counters_t c);
  merge_rx_counts_t r;
  r.assembly_errors = c.assembly_errors;
  r.smd_errors = c.smd_errors;
  r.reassembled = c.reassembled;
  r.fragments_received = c.fragments_received;
  return r;
endfunction

function automatic merge_rx_counts_t merge_rx_of_decoder(mm_decoder d);
  merge_rx_counts_t r;
  r.assembly_errors = d.assembly_errors;
  r.smd_errors = d.smd_errors;
  r.reassembled = d.reassembled;
  r.fragments_received = d.fragments_received;
  return r;
endfunction

function automatic merge_rx_counts_t merge_rx_delta(merge_rx_counts_t read_after,
                                                    merge_rx_counts_t read_before);
  merge_rx_counts_t r;
  r.assembly_errors = read_after.assembly_errors - read_before.assembly_errors;
  r.smd_errors = read_after.smd_errors - read_before.smd_errors;
  r.reassembled = read_after.reassembled - read_before.reassembled;
  r.fragments_received = read_after.fragments_received - read_before.fragments_received;
  return r;
endfunction

function automatic string merge_rx_text(merge_rx_counts_t c);
  return $sformatf("assembly %0d, SMD %0d, reassembled %0d, fragments %0d", c.assembly_errors,
                   c.smd_errors, c.reassembled, c.fragments_received);
endfunction

function automatic int merge_cut_of(int len, int pieces, int k);
  return k * len / pieces - rand_below(8);
endfunction

// one frame in pieces with an express frame after every mPacket but the last when amid is set
task automatic merge_send_parts(int src, int dst, mm_packet parts[$], bit amid);
  foreach (parts[k]) begin
    send_mpacket(src, parts[k]);
    if (amid && k + 1 < parts.size())
      send_frame(src, express_frame(src, dst, random_between(64, 200)));
  end
endtask

task automatic merge_send_good(int src, int dst, int pieces, bit amid);
  mm_packet parts[$];
  int cuts[$];
  int len = 64 * (pieces + 1) + rand_below(src < NumXg ? 400 : 120);
  bytes_t p = preemptable_frame(src, dst, len);
  for (int k = 1; k < pieces; k++) cuts.push_back(merge_cut_of(len, pieces, k));
  mm_enc[src].split(p, cuts, parts);
  merge_send_parts(src, dst, parts, amid);
endtask

// One receive error case with the counts it adds, then a good frame in two mPackets. With amid
// set, express frames come before, between and after the mPackets of the case.
task automatic rx_error_case(input int src, input int dst, input rx_error_e kind, input bit amid,
                             output merge_rx_counts_t want);
  mm_packet parts[$];
  mm_packet sent[$];
  int cuts[$];
  int last;
  int len = kind == RxCut ? random_between(1600, 1700) :
      random_between(240, src < NumXg ? 600 : 360);
  bytes_t p = preemptable_frame(src, dst, len);
  want = '{default: 0};
  cuts.push_back(merge_cut_of(len, 3, 1));
  cuts.push_back(merge_cut_of(len, 3, 2));
  mm_enc[src].split(p, cuts, parts);
  case (kind)
    RxBadCount: begin
      // the last continuation repeats count 0 where count 1 is expected
      parts[2].data[0] = FragCount[0];
      sent = parts;
      want.assembly_errors = 1;
      want.fragments_received = 2;
    end
    RxNoStart: begin
      sent.push_back(parts[1]);
      sent.push_back(parts[2]);
      want.smd_errors = 2;
    end
    RxStartInStart: begin
      mm_packet other[$];
      bytes_t q = preemptable_frame(src, dst, random_between(240, src < NumXg ? 600 : 360));
      int more[$];
      more.push_back(merge_cut_of(q.size(), 3, 1));
      more.push_back(merge_cut_of(q.size(), 3, 2));
      mm_enc[src].split(q, more, other);
      sent.push_back(parts[0]);
      foreach (other[k]) sent.push_back(other[k]);
      want.assembly_errors = 1;
      want.reassembled = 1;
      want.fragments_received = 2;
    end
    RxBadMcrc: begin
      // the middle mPacket fails its mCRC, so the last one finds no frame in assembly
      last = parts[1].data.size() - 1;
      parts[1].data[last] ^= 8'h40;
      sent = parts;
      want.assembly_errors = 1;
      want.smd_errors = 1;
      want.fragments_received = 1;
    end
    RxCut: begin
      sent = parts;
      want.fragments_received = 2;
    end
    default: ;
  endcase

  if (amid) send_frame(src, express_frame(src, dst, random_between(64, 200)));
  merge_send_parts(src, dst, sent, amid);
  if (amid) send_frame(src, express_frame(src, dst, random_between(64, 200)));

  // the frame after the case
  merge_send_good(src, dst, 2, 1);
  want.reassembled++;
  want.fragments_received++;
endtask

task automatic merge_read_rx(input int port, output merge_rx_counts_t c, output bit ok);
  merge_counters_t all;
  regs_merge_counters(port, all, ok);
  c = merge_rx_of(all);
endtask

task automatic merge_wait_active(int port);
  merge_wait_state(port, VerifyDisabled, 5_000, "with verify_disable set");
endtask

// free cells and copies through the buffer status entry, polled until they are back
task automatic merge_check_capacity();
  int cells;
  int copies;
  for (int k = 0; k < 40; k++) begin
    entry_t e;
    tbl_read(TblBufmgr, 0, 0, e);
    cells = int'(e[15:0]);
    copies = int'(e[31:16]);
    if (cells == Cfg.num_cells && copies == Cfg.num_copies) return;
    wait_ns(500);
  end
  sb.fail($sformatf({"buffer status after the drain: %0d free cells, %0d free copies; ",
                     "capacity %0d, %0d"}, cells, copies, Cfg.num_cells, Cfg.num_copies));
endtask

// Every receive error case alone and amid express frames, on a 10G and a 1G port with
// preemption active, with the MAC merge counters read after each case.
task automatic test_preempt_rx_errors();
  int sources[2] = '{4, NumXg + 1};
  int sinks[2] = '{5, NumXg + 2};
  merge_rx_counts_t want[2];
  merge_rx_counts_t read_before[2];
  merge_rx_counts_t read_after[2];
  merge_rx_counts_t decoder_before[2];
  int cases = 0;
  max_cycles = core_cycles + 600_000;
  preempt_setup((1 << sources[0]) | (1 << sources[1]), 1);
  foreach (sources[i]) merge_wait_active(sources[i]);
  learn_stations(1, (1 << sinks[0]) | (1 << sinks[1]));
  drain(5_000);

  for (int amid = 0; amid < 2; amid++)
    for (int k = 0; k <= int'(RxCut); k++) begin
      rx_error_e kind = rx_error_e'(k);
      foreach (sources[i]) begin
        bit ok;
        merge_read_rx(sources[i], read_before[i], ok);
        decoder_before[i] = merge_rx_of_decoder(mm_rx[sources[i]]);
      end
      fork
        rx_error_case(sources[0], sinks[0], kind, amid[0], want[0]);
        rx_error_case(sources[1], sinks[1], kind, amid[0], want[1]);
      join
      foreach (sources[i]) wait_port_idle(sources[i]);
      wait_ns(3_000);
      foreach (sources[i]) begin
        bit ok;
        merge_rx_counts_t seen;
        merge_rx_counts_t decoded;
        merge_read_rx(sources[i], read_after[i], ok);
        seen = merge_rx_delta(read_after[i], read_before[i]);
        decoded = merge_rx_delta(merge_rx_of_decoder(mm_rx[sources[i]]), decoder_before[i]);
        if (ok && seen != want[i])
          sb.fail($sformatf("port %0d, %s%s at %0.1f us: counted %s; expected %s", sources[i],
                            kind.name(), amid ? " amid express frames" : "", $realtime / 1.0e6,
                            merge_rx_text(seen), merge_rx_text(want[i])));
        if (decoded != want[i])
          sb.fail($sformatf("testbench decoder of port %0d, %s: %s; the case gives %s", sources[i],
                            kind.name(), merge_rx_text(decoded), merge_rx_text(want[i])));
      end
      cases++;
    end

  drain(100_000);
  foreach (sources[i]) merge_check_received(sources[i]);
  regs_check_counters();
  merge_check_capacity();
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf({", %0d cases on each port; 10G port %0d: %0d assembly errors, ",
                         "%0d SMD errors, %0d reassembled; 1G port %0d: %0d, %0d, %0d"},
                        cases, sources[0], mm_rx[sources[0]].assembly_errors,
                        mm_rx[sources[0]].smd_errors, mm_rx[sources[0]].reassembled, sources[1],
                        mm_rx[sources[1]].assembly_errors, mm_rx[sources[1]].smd_errors,
                        mm_rx[sources[1]].reassembled));
endtask

// A list of two entries whose first one sets and holds, with held_states for the held part.
// The entries are written again with their operations after the plain list.
task automatic merge_hold_list(int port, longint cycle, longint held, logic [7:0] held_states);
  gate_entry_t e[$];
  longint now = gate_ptp_ns();
  longint base = (now / cycle) * cycle;
  e.push_back('{states: held_states, interval: held});
  e.push_back('{states: 8'hFF, interval: cycle - held});
  gate_write_list(port, base, cycle, e);
  foreach (e[k]) begin
    entry_t w = '0;
    w[31:0] = 32'(e[k].interval);
    w[39:32] = e[k].states;
    w[41:40] = 2'(k == 0 ? GateOpSetAndHold : GateOpSetAndRelease);
    tbl_write(GateTable, GateSelEntry, (port << 8) | k, w);
  end
  tbl_write(GateTable, GateSelSwap, port << 8, '0);
  gate_accept(port, base, cycle, e, now);
endtask

// rising edges of hold up to PTP time t: one at the start of every cycle from the change time
function automatic int merge_holds_expected(int port, longint t);
  gate_seg_t s;
  if (gate_segs[port].size() == 0) return 0;
  s = gate_segs[port][0];
  if (t < s.start) return 0;
  return int'((t - s.base) / s.cycle - (s.start - s.base) / s.cycle) + 1;
endfunction

// The hold count is read inside the released part of a cycle, so that no edge is in flight.
task automatic merge_check_holds(int port, longint held);
  gate_seg_t s = gate_segs[port][0];
  for (int attempt = 0; attempt < 20; attempt++) begin
    merge_counters_t c;
    bit ok;
    longint read_from;
    longint read_to;
    while (gate_mod(gate_ptp_ns() - s.base, s.cycle) < held + 200) wait_ns(100);
    read_from = gate_ptp_ns();
    regs_merge_counters(port, c, ok);
    read_to = gate_ptp_ns();
    if (!ok) return;
    if ((read_to - s.base) / s.cycle != (read_from - s.base) / s.cycle ||
        gate_mod(read_to - s.base, s.cycle) > s.cycle - 100)
      continue;
    if (c.holds != merge_holds_expected(port, read_from))
      sb.fail($sformatf("port %0d: %0d holds counted at PTP %0d ns, the list gives %0d", port,
                        c.holds, read_from, merge_holds_expected(port, read_from)));
    return;
  end
  sb.fail($sformatf("port %0d: no hold count read inside a released part of the cycle", port));
endtask

// Mixed traffic in both directions on a 10G and a 1G port with preemption active and a list
// that holds at the start of every cycle, then every MAC merge counter against the testbench.
task automatic test_preempt_counters();
  int ports[2] = '{0, NumXg};
  int rx_sinks[2] = '{1, NumXg + 1};
  int long_src[2] = '{2, NumXg + 2};
  int express_src[2] = '{3, NumXg + 3};
  longint cycle[2] = '{4_000, 20_000};
  longint held[2] = '{800, 4_000};
  int mask = 0;
  foreach (ports[i])
    mask |= (1 << ports[i]) | (1 << rx_sinks[i]) | (1 << long_src[i]) | (1 << express_src[i]);
  max_cycles = core_cycles + 700_000;
  release_start(mask);
  merge_attach();
  foreach (ports[i]) begin
    bit ok;
    regs_merge_configure(ports[i], 1, 1, 1, 0, PreemptableClasses, ok);
    if (!ok) core_finish(", MAC merge configuration refused");
    merge_wait_active(ports[i]);
  end

  // class 5, which no frame uses, closes while the list holds, so the gate engine has
  // transitions to measure
  foreach (ports[i]) merge_hold_list(ports[i], cycle[i], held[i], 8'hDF);
  foreach (ports[i]) gate_wait_running(gate_segs[ports[i]][0].start + cycle[i]);

  // preempted and express frames out of both ports, receive cases and good mPackets into them
  stream_frames(long_src[0], ports[0], 80, 600, 1522, 0, 0, 0);
  stream_frames(express_src[0], ports[0], 80, 64, 300, ExpressPcp, 300, 1_500);
  stream_frames(long_src[1], ports[1], 8, 600, 1522, 0, 0, 0);
  stream_frames(express_src[1], ports[1], 12, 64, 300, ExpressPcp, 3_000, 10_000);
  foreach (ports[i]) begin
    automatic int n = i;
    senders++;
    fork
      begin
        for (int k = 0; k <= int'(RxCut); k++) begin
          merge_rx_counts_t want;
          merge_send_good(ports[n], rx_sinks[n], random_between(2, 6), k % 2);
          rx_error_case(ports[n], rx_sinks[n], rx_error_e'(k), (k + 1) % 2, want);
        end
        merge_send_good(ports[n], rx_sinks[n], 6, 1);
        wait_port_idle(ports[n]);
        senders--;
      end
    join_none
  end
  wait (senders == 0);
  drain(200_000);

  foreach (ports[i]) begin
    if (mm_tx[ports[i]].preempted == 0)
      sb.fail($sformatf("port %0d preempted no frame, the transmit counters are void", ports[i]));
    merge_check_received(ports[i]);
    merge_check_sent(ports[i]);
    merge_check_holds(ports[i], held[i]);
  end
  regs_check_counters();
  merge_check_capacity();
  merge_protocol_checks();
  gate_finish($sformatf({"10G port %0d: %0d preempted, %0d fragments sent, %0d received; ",
                         "1G port %0d: %0d, %0d, %0d"},
                        ports[0], mm_tx[ports[0]].preempted, mm_tx[ports[0]].fragments,
                        mm_rx[ports[0]].fragments_received, ports[1], mm_tx[ports[1]].preempted,
                        mm_tx[ports[1]].fragments, mm_rx[ports[1]].fragments_received));
endtask

// PTP time of the close of tclass at or before t, scanning back at most one cycle
function automatic longint merge_close_before(int port, int tclass, longint t, longint cycle);
  for (longint u = t; u > t - cycle; u -= 2) if (gate_model(port, u - 2)[tclass]) return u;
  return -1;
endfunction

function automatic longint merge_open_after(int port, int tclass, longint t, longint cycle);
  for (longint u = t; u < t + cycle; u += 2) if (gate_model(port, u)[tclass]) return u;
  return -1;
endfunction

// Each errored final fragment lies in the closed part of the cycle no later than bound_ns after
// the close, and the next SMD-S of the port starts after the following open.
function automatic int merge_abandon_faults(int port, int tclass, longint cycle, longint bound_ns);
  mm_decoder d = mm_tx[port];
  int faults = 0;
  foreach (d.packet_start[i]) begin
    longint t;
    longint close;
    longint open;
    int next = -1;
    if (!d.packet_errored_final[i]) continue;
    t = gate_ptp_at(d.packet_start[i]);
    close = gate_model(port, t + 4)[tclass] ? -1 : merge_close_before(port, tclass, t + 4, cycle);
    open = merge_open_after(port, tclass, t, cycle);
    for (int j = i + 1; j < d.packet_start.size(); j++)
      if (d.packet_first[j]) begin
        next = j;
        break;
      end
    if (close < 0 || t - close > bound_ns) begin
      faults++;
      $display("abandon: port %0d errored final fragment at PTP %0d ns, close of class %0d at %0d",
               port, t, tclass, close);
    end
    if (next < 0 || open < 0 || gate_ptp_at(d.packet_start[next]) < open - 4) begin
      faults++;
      $display("abandon: port %0d errored final fragment at PTP %0d ns, next SMD-S %0s, open %0d",
               port, t, next < 0 ? "none" : $sformatf("at %0d", gate_ptp_at(d.packet_start[next])),
               open);
    end
  end
  return faults;
endfunction

// class-6 frames of a port leave in the order of their serial numbers
function automatic int merge_order_faults(int port, int tclass);
  longint last = -1;
  int faults = 0;
  foreach (tx_tap[port].frames[i]) begin
    tb_frame f = tx_tap[port].frames[i];
    longint serial;
    if (f.err || release_class_of(f) != tclass) continue;
    serial = frame_serial(f.data);
    if (serial < 0 || serial < last) begin
      faults++;
      $display("order: port %0d class %0d frame %0d after frame %0d at %0.1f us", port, tclass,
               serial, last, f.t_start / 1.0e6);
    end else begin
      last = serial;
    end
  end
  return faults;
endfunction

// The 1G form of the abandon case. Class 6 is open for 12 us of a 24 us cycle and a 1,100-byte
// class-6 frame takes 8.8 us alone, but express frames every 1.5 us stretch it past the close for
// the first two cycles, so its remainder is held and abandoned. Afterwards each frame fits a
// window whole.
task automatic test_release_abandon_gig();
  int egress = NumXg + 1;
  int preemptable_src = 0;
  int express_src = NumXg + 2;
  int ports[$] = '{NumXg + 1};
  longint cycle = 24_000;
  int frames = 3;
  gate_entry_t e[$];
  merge_counters_t c;
  int abandons;
  int violations;
  int faults;
  bit ok;
  max_cycles = core_cycles + 700_000;
  release_start((1 << preemptable_src) | (1 << egress) | (1 << express_src));
  merge_attach();
  regs_merge_configure(egress, 1, 1, 1, 0, PreemptableClasses, ok);
  if (!ok) core_finish(", MAC merge configuration refused");
  merge_wait_active(egress);
  mm_tx[egress].keep_packets = 1;
  e.push_back('{states: 8'hC0, interval: 12_000});
  e.push_back('{states: 8'hBF, interval: cycle - 12_000});
  release_lists(ports, cycle, e);

  fork
    gate_send(preemptable_src, egress, frames, 1100, 6);
    for (int k = 0; k < 33; k++)
      send_frame(express_src, express_frame(express_src, egress, 64), 100);
  join
  drain(400_000);
  release_count_on = 0;
  merge_check_capacity();

  abandons = mm_tx[egress].errored_finals;
  violations = merge_gate_violations(egress);
  faults = merge_abandon_faults(egress, 6, cycle, 2_000);
  if (abandons == 0)
    sb.fail("no remainder abandoned at a gate close on the 1G port, the case is void");
  if (violations != 0)
    sb.fail($sformatf("%0d class-6 mPackets on the MII while the gate of the class was closed",
                      violations));
  if (faults != 0)
    sb.fail($sformatf({"%0d errored final fragments away from their close or without a resend ",
                       "in a later window"}, faults));
  if (mm_tx[egress].completed != frames)
    sb.fail($sformatf("port %0d completed %0d preemptable frames, %0d sent", egress,
                      mm_tx[egress].completed, frames));
  if (merge_order_faults(egress, 6) != 0)
    sb.fail($sformatf("class-6 frames of port %0d reordered", egress));
  merge_check_resent(egress);
  merge_check_sent(egress);
  regs_merge_counters(egress, c, ok);
  if (ok && c.holds < abandons)
    sb.fail($sformatf("%0d holds counted for %0d abandons", c.holds, abandons));
  merge_protocol_checks();
  gate_finish($sformatf("%0d abandons, %0d preempted frames, %0d fragments", abandons,
                        mm_tx[egress].preempted, mm_tx[egress].fragments));
endtask

task automatic run_preempt_rx_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preempt_rx_errors": test_preempt_rx_errors();
    "preempt_counters": test_preempt_counters();
    "release_abandon_gig": test_release_abandon_gig();
    default: handled = 1'b0;
  endcase
endtask
