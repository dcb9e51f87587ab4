mm_decoder mm_tx[NumLine];
mm_decoder mm_rx[NumLine];
mm_encoder mm_enc[NumLine];
localparam bit [7:0] PreemptableClasses = 8'h7F;
localparam int ExpressPcp = 7;

// decoders between the line monitors and the taps
task automatic merge_attach();
  for (int p = 0; p < NumXg; p++) begin
    mm_tx[p] = new(xg_tx_mon[p].sink, p, 1);
    mm_rx[p] = new(xg_rx_mon[p].sink, p, 0);
    mm_rx[p].cut_at_limit = 1;
    xg_tx_mon[p].sink = mm_tx[p];
    xg_rx_mon[p].sink = mm_rx[p];
  end
  for (int p = 0; p < NumG; p++) begin
    mm_tx[NumXg+p] = new(g_tx_mon[p].sink, NumXg + p, 1);
    mm_rx[NumXg+p] = new(g_rx_mon[p].sink, NumXg + p, 0);
    mm_rx[NumXg+p].cut_at_limit = 1;
    g_tx_mon[p].sink = mm_tx[NumXg+p];
    g_rx_mon[p].sink = mm_rx[NumXg+p];
  end
  for (int p = 0; p < NumLine; p++) mm_enc[p] = new();
endtask

// Without the MAC merge table port the rest of a test is void, so it ends here unless +run_on
// asks to see which checks of the traffic fail as well.
task automatic preempt_setup(int ports, bit verify_disable, int verify_time = 1,
                             int add_frag_size = 0);
  bit ok = 1;
  core_setup();
  merge_attach();
  for (int p = 0; p < NumLine; p++) begin
    bit written;
    if (!ports[p]) continue;
    regs_merge_configure(p, 1, verify_disable, verify_time, add_frag_size, PreemptableClasses,
                         written);
    ok &= written;
    mm_tx[p].min_fragment = 64 * (1 + add_frag_size);
  end
  if (!ok && !$test$plusargs("run_on")) core_finish(", MAC merge configuration refused");
endtask

task automatic merge_protocol_checks();
  for (int p = 0; p < NumLine; p++)
    if (mm_tx[p].violations > 0)
      sb.fail($sformatf("%0d MAC merge violations, first: %s", mm_tx[p].violations,
                        mm_tx[p].first_violation));
endtask

// transmit counters of the MAC merge against the decoder of the port
task automatic merge_check_sent(int port);
  merge_counters_t c;
  bit ok;
  regs_merge_counters(port, c, ok);
  if (ok && c.fragments_sent != mm_tx[port].fragments)
    sb.fail($sformatf("port %0d: %0d fragments sent counted, %0d seen on the line", port,
                      c.fragments_sent, mm_tx[port].fragments));
  if (ok && c.abandoned != mm_tx[port].errored_finals)
    sb.fail($sformatf("port %0d: %0d abandoned remainders counted, %0d errored final fragments seen",
                      port, c.abandoned, mm_tx[port].errored_finals));
endtask

// receive counters of the MAC merge against the reference rules of the decoder
task automatic merge_check_received(int port);
  merge_counters_t c;
  bit ok;
  mm_decoder d = mm_rx[port];
  regs_merge_counters(port, c, ok);
  if (ok && (c.assembly_errors != d.assembly_errors || c.smd_errors != d.smd_errors ||
             c.reassembled != d.reassembled || c.fragments_received != d.fragments_received))
    sb.fail($sformatf({"port %0d MAC merge counters: assembly %0d, SMD %0d, reassembled %0d, ",
                       "fragments %0d; expected %0d, %0d, %0d, %0d"}, port, c.assembly_errors,
                      c.smd_errors, c.reassembled, c.fragments_received, d.assembly_errors,
                      d.smd_errors, d.reassembled, d.fragments_received));
endtask

// every SMD-S and SMD-C mPacket inside an open window of the class of its frame, the errored
// final fragments aside, which carry no frame bytes
function automatic int merge_gate_violations(int port);
  mm_decoder d = mm_tx[port];
  int n = 0;
  foreach (d.packet_start[i]) begin
    int tclass = d.packet_class[i];
    longint t0;
    longint t1;
    if (d.packet_errored_final[i] || tclass < 0 || d.packet_start[i] < gate_check_from_ps) continue;
    t0 = gate_ptp_at(d.packet_start[i]);
    t1 = gate_ptp_at(d.packet_end[i]);
    for (longint t = t0; t <= t1; t += 2)
      if (!gate_model(port, t)[tclass]) begin
        n++;
        if (n <= 5)
          $display("gate: port %0d class %0d mPacket on the MII from %0d to %0d ns, closed at %0d",
                   port, tclass, t0, t1, t);
        break;
      end
  end
  return n;
endfunction

// each abandoned attempt is followed by a new SMD-S for its copy
task automatic merge_check_resent(int port);
  mm_decoder d = mm_tx[port];
  if (d.preemptable != d.completed + d.errored_finals)
    sb.fail($sformatf("port %0d: %0d SMD-S mPackets for %0d completed frames and %0d abandons",
                      port, d.preemptable, d.completed, d.errored_finals));
endtask

function automatic bytes_t express_frame(int src, int dst, int len);
  return make_frame(src, 0, dst, len, 1, ExpressPcp);
endfunction

function automatic bytes_t preemptable_frame(int src, int dst, int len);
  return make_frame(src, 0, dst, len, 1, 0);
endfunction

function automatic int random_between(int low, int high);
  return low + rand_below(high - low + 1);
endfunction

task automatic send_mpacket(int port, mm_packet m);
  line_opts_t o = default_opts();
  o.smd = m.smd;
  send_on(port, m.data, o);
endtask

task automatic stream_frames(int src, int dst, int count, int min_len, int max_len, int pcp,
                             real min_gap_ns, real max_gap_ns);
  senders++;
  fork
    begin
      for (int k = 0; k < count; k++) begin
        send_frame(src, make_frame(src, 0, dst, random_between(min_len, max_len), 1, pcp));
        if (max_gap_ns > 0)
          wait_ns(min_gap_ns + real'(rand_below(int'(max_gap_ns - min_gap_ns) + 1)));
      end
      wait_port_idle(src);
      senders--;
    end
  join_none
endtask

task automatic test_preempt_load();
  int egress[2] = '{0, NumXg};
  int long_src[2] = '{2, NumXg + 2};
  int express_src[2] = '{3, NumXg + 3};
  max_cycles = core_cycles + 600_000;
  preempt_setup((1 << 0) | (1 << NumXg), 1);
  learn_stations(1, (1 << 0) | (1 << NumXg));
  drain(5_000);

  // long preemptable frames at line rate against express frames a few frames apart
  stream_frames(long_src[0], egress[0], 60, 600, 1522, 0, 0, 0);
  stream_frames(express_src[0], egress[0], 60, 64, 300, ExpressPcp, 300, 1_500);
  stream_frames(long_src[1], egress[1], 10, 600, 1522, 0, 0, 0);
  stream_frames(express_src[1], egress[1], 10, 64, 300, ExpressPcp, 3_000, 10_000);
  wait (senders == 0);
  drain(200_000);

  foreach (egress[i]) begin
    if (mm_tx[egress[i]].preempted == 0)
      sb.fail($sformatf("port %0d preempted no frame under load", egress[i]));
    merge_check_sent(egress[i]);
  end
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", preempted 10G %0d of %0d, 1G %0d of %0d, fragments %0d and %0d",
                        mm_tx[0].preempted, mm_tx[0].preemptable + mm_tx[0].express,
                        mm_tx[NumXg].preempted, mm_tx[NumXg].preemptable + mm_tx[NumXg].express,
                        mm_tx[0].fragments, mm_tx[NumXg].fragments));
endtask

// latency of 64-byte express frames from src to dst, largest of count frames
task automatic express_latency(input int src, input int dst, input int count, input real gap_ns,
                               output real worst_ns);
  sb.lat_in = src;
  sb.lat_out = dst;
  sb.lat_max = 0;
  sb.lat_count = 0;
  for (int k = 0; k < count; k++) begin
    send_frame(src, express_frame(src, dst, 64));
    wait_ns(gap_ns + real'(rand_below(int'(gap_ns))));
  end
  drain(50_000);
  worst_ns = sb.lat_max;
  if (sb.lat_count != count)
    sb.fail($sformatf("%0d of %0d express frames from port %0d to %0d measured", sb.lat_count,
                      count, src, dst));
endtask

task automatic test_preempt_latency();
  int egress[2] = '{0, NumXg};
  int long_src[2] = '{2, NumXg + 2};
  int express_src[2] = '{3, NumXg + 3};
  real idle_ns[2];
  real loaded_ns[2];
  real bound_ns[2];
  max_cycles = core_cycles + 1_500_000;
  preempt_setup((1 << 0) | (1 << NumXg), 1);
  learn_stations(1, (1 << 0) | (1 << NumXg));
  drain(5_000);

  for (int i = 0; i < 2; i++) begin
    // A preemption point needs a minimum fragment sent and 64 bytes left, so the express frame
    // can wait for up to a minimum fragment plus a final remainder, with preamble, gap and mCRC.
    // Idle, a 64-byte frame clears a port of either speed well within 1.5 us. Under load at 1G,
    // the six express frames all fall inside the 98 us of the eight long frames.
    real gap_ns = i == 0 ? 1_500.0 : 8_000.0;
    express_latency(express_src[i], egress[i], 10, 1_500.0, idle_ns[i]);
    bound_ns[i] = idle_ns[i] + real'(64 + 64 + 8 + 12 + 4) * byte_ns(egress[i]);
    stream_frames(long_src[i], egress[i], i == 0 ? 60 : 8, 1522, 1522, 0, 0, 0);
    wait_ns(2_000);
    express_latency(express_src[i], egress[i], i == 0 ? 40 : 6, gap_ns, loaded_ns[i]);
    wait (senders == 0);
    drain(200_000);
    if (loaded_ns[i] > bound_ns[i])
      sb.fail($sformatf("port %0d express latency %0.1f ns under preemptable load, bound %0.1f ns",
                        egress[i], loaded_ns[i], bound_ns[i]));
  end
  sb.lat_in = -1;
  sb.lat_out = -1;
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", express latency 10G %0.1f ns idle, %0.1f ns loaded; 1G %0.1f, %0.1f ns",
                        idle_ns[0], loaded_ns[0], idle_ns[1], loaded_ns[1]));
endtask

// first-beat timestamps of the host port, in the order of its frames
real host_ts[$];
task automatic host_timestamps();
  bit in_frame;
  forever begin
    @(posedge clk_core);
    if (host_tx.tvalid && host_tx.tready) begin
      // seconds 47:0 over nanoseconds 31:0, low 16 bits of the seconds as in clock_read
      if (!in_frame)
        host_ts.push_back(real'(host_tx_tuser.ts[47:32]) * 1.0e9 + real'(host_tx_tuser.ts[31:0]));
      in_frame = !host_tx.tlast;
    end
  end
endtask

task automatic test_preempt_timestamp();
  int sources[2] = '{4, NumXg + 1};
  longint host_mac = 48'h02_00_00_00_0E_0C;
  real offset_min[2] = '{1.0e30, 1.0e30};
  real offset_max[2] = '{-1.0e30, -1.0e30};
  int matched = 0;
  int runts = 0;
  int split_early = 0;
  int misses = 0;
  int checked[2][2] = '{default: 0};
  real judged_min[2][2] = '{default: 1.0e30};
  real judged_max[2][2] = '{default: -1.0e30};
  entry_t e;
  longint c0;
  max_cycles = core_cycles + 400_000;
  host_enable = 1;
  fork
    host_sink.run();
    host_timestamps();
    table_handshake_watch();
  join_none
  preempt_setup(0, 1);
  fdb_write(host_mac, 0, fdb_entry(host_mac, 0, HostPort, 1));
  void'(tsn_dpi_fdb_static(host_mac, 0, 1 << HostPort));
  // a clock read returns the time of the third core cycle after its last write handshake
  clock_read(clock_map_ptp, c0, e);
  clock_map_sim = table_handshake_at / 1000.0 + 2.0 * 1.875;
  taps_keep(1);
  host_tap_install();

  // a preemptable frame cut inside its first cell, an express frame, the rest, now and then a runt
  for (int round = 0; round < 24; round++) begin
    foreach (sources[i]) begin
      automatic int src = sources[i];
      mm_packet parts[$];
      int cuts[$];
      int cut = random_between(60, 120);
      bytes_t p = make_frame(src, 0, 0, random_between(cut + 70, 900), 1, 0, 0, host_mac);
      bytes_t x = make_frame(src, 0, 0, random_between(64, 128), 1, ExpressPcp, 0, host_mac);
      cuts.push_back(cut);
      mm_enc[src].split(p, cuts, parts);
      send_mpacket(src, parts[0]);
      send_frame(src, x);
      send_mpacket(src, parts[1]);
      if (cut < 100) split_early++;
      if (round % 4 == 3) begin
        bytes_t r = make_frame(src, 0, 0, 40, 1, ExpressPcp, 0, host_mac);
        send_frame(src, r);
        runts++;
      end
    end
    wait_ns(4_000);
  end
  drain(100_000);

  // host frames against the SFD or SMD-S time of the same bytes on the receive line
  if (host_ts.size() != host_capture.frames.size())
    sb.fail($sformatf("%0d host timestamps for %0d host frames", host_ts.size(), host_capture.frames.size()));
  foreach (host_capture.frames[k]) begin
    if (k >= host_ts.size()) break;
    foreach (sources[i]) begin
      int src = sources[i];
      foreach (rx_tap[src].frames[j]) begin
        tb_frame f = rx_tap[src].frames[j];
        if (f.data == host_capture.frames[k].data) begin
          real d = host_ts[k] - clock_at(mii_sfd_ns(src, f));
          int speed = src < NumXg ? 0 : 1;
          if (d < offset_min[speed]) offset_min[speed] = d;
          if (d > offset_max[speed]) offset_max[speed] = d;
          timestamp_judge(1, k, src, d, checked, judged_min, judged_max, misses);
          matched++;
          break;
        end
      end
    end
  end
  if (matched != 2 * 2 * 24)
    sb.fail($sformatf("%0d host frames matched to received frames, expected %0d", matched,
                      2 * 2 * 24));
  if (misses != 0)
    sb.fail($sformatf("%0d of %0d receive timestamps more than 4 ns from the SFD or SMD-S time",
                      misses, matched));
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", %0d frames matched, %0d runts, offsets 10G %0.2f..%0.2f ns, 1G %0.2f..%0.2f ns",
                        matched, runts, offset_min[0], offset_max[0], offset_min[1],
                        offset_max[1]));
endtask

class host_tap extends frame_sink;
  frame_sink inner;
  tb_frame frames[$];
  function new(frame_sink inner);
    this.inner = inner;
  endfunction
  virtual function void put(tb_frame f);
    frames.push_back(f);
    if (inner != null) inner.put(f);
  endfunction
endclass

host_tap host_capture;

task automatic host_tap_install();
  host_capture = new(host_sink.sink);
  host_sink.sink = host_capture;
endtask

// answers verify mPackets of the switch on one port, once each
bit partner_answers[NumLine];

task automatic merge_partner(int port);
  int answered = 0;
  forever begin
    wait_ns(100);
    if (mm_tx[port].verifies <= answered) continue;
    answered++;
    if (partner_answers[port]) begin
      wait_ns(200);
      send_mpacket(port, mm_enc[port].verify_packet(1));
    end
  end
endtask

task automatic merge_expect_state(int port, int want, string when);
  int state;
  bit active, ok;
  regs_merge_status(port, state, active, ok);
  if (!ok) sb.fail($sformatf("port %0d MAC merge status read refused %s", port, when));
  if (ok && state != want)
    sb.fail($sformatf("port %0d verification state %0d %s, expected %0d", port, state, when, want));
  if (ok && active != (want == VerifySucceeded || want == VerifyDisabled))
    sb.fail($sformatf("port %0d preemption active %0b in state %0d %s", port, active, state, when));
endtask

// polls the verify state until it reads want or max_ns have passed, then checks it
task automatic merge_wait_state(int port, int want, real max_ns, string when);
  realtime limit = $realtime + max_ns * 1000.0;
  forever begin
    int state;
    bit active, ok;
    regs_merge_status(port, state, active, ok);
    if (!ok || state == want || $realtime >= limit) break;
    wait_ns(1000);
  end
  merge_expect_state(port, want, when);
endtask

task automatic merge_expect_verifies(int port, int want, string when);
  if (mm_tx[port].verifies != want || mm_tx[port].responds != 0)
    sb.fail($sformatf("port %0d sent %0d verifies and %0d responds %s, expected %0d verifies",
                      port, mm_tx[port].verifies, mm_tx[port].responds, when, want));
endtask

// The failure path after three unanswered verifies is left to unit-mac, because it needs three
// verify times of at least 1 ms each. Here the silent port is only seen while it is verifying.
task automatic test_preempt_verify();
  int good = 0;
  int bypass = 1;
  int silent = NumXg;
  bit written;
  int preempted_before;
  max_cycles = core_cycles + 300_000;
  preempt_setup((1 << good) | (1 << silent), 0, 1);
  regs_merge_configure(bypass, 1, 1, 1, 0, PreemptableClasses, written);
  if (!written) sb.fail($sformatf("port %0d MAC merge configuration with verify_disable refused", bypass));
  partner_answers[good] = 1;
  fork
    merge_partner(good);
  join_none
  learn_stations(1, (1 << good) | (1 << bypass) | (1 << silent));

  // one verify answered, one unanswered, none with verify_disable
  merge_wait_state(good, VerifySucceeded, 50_000, "after a respond");
  merge_expect_verifies(good, 1, "before a respond");
  merge_expect_state(silent, VerifyVerifying, "without a respond");
  merge_expect_verifies(silent, 1, "within the first verify time");
  merge_expect_state(bypass, VerifyDisabled, "with verify_disable set");
  merge_expect_verifies(bypass, 0, "with verify_disable set");

  // preemption on the verified and the unverified port, whole frames on the one still verifying
  stream_frames(2, good, 10, 1522, 1522, 0, 0, 0);
  stream_frames(3, good, 10, 64, 64, ExpressPcp, 1_000, 2_000);
  stream_frames(4, bypass, 10, 1522, 1522, 0, 0, 0);
  stream_frames(5, bypass, 10, 64, 64, ExpressPcp, 1_000, 2_000);
  stream_frames(NumXg + 2, silent, 3, 1522, 1522, 0, 0, 0);
  stream_frames(NumXg + 3, silent, 4, 64, 64, ExpressPcp, 8_000, 10_000);
  wait (senders == 0);
  drain(100_000);
  if (mm_tx[good].preempted == 0) sb.fail($sformatf("port %0d preempted nothing after verification", good));
  if (mm_tx[bypass].preempted == 0)
    sb.fail($sformatf("port %0d preempted nothing with verify_disable set", bypass));
  if (mm_tx[silent].preemptable != 0)
    sb.fail($sformatf("port %0d sent %0d SMD-S mPackets while verifying", silent,
                      mm_tx[silent].preemptable));
  merge_expect_state(silent, VerifyVerifying, "after its traffic");
  merge_expect_verifies(silent, 1, "within the first verify time");

  // link loss in the middle of a preempted frame
  stream_frames(2, good, 8, 1522, 1522, 0, 0, 0);
  stream_frames(3, good, 60, 64, 64, ExpressPcp, 100, 300);
  while (!mm_tx[good].assembling && senders != 0) wait_ns(20);
  if (!mm_tx[good].assembling) sb.fail("no preempted frame in progress when the link went down");
  xg_link_up[good] = 0;
  tsn_dpi_release_port(good);
  tsn_dpi_set_link(good, 0);
  sb.err_ok_from[good] = $realtime - 2_000_000.0;
  sb.err_ok_to[good] = $realtime + 1_000_000.0;
  mm_tx[good].link_loss();
  wait (senders == 0);
  drain(50_000);
  merge_expect_state(good, VerifyInitial, "while the link is down");

  // restart with one new verify
  xg_link_up[good] = 1;
  tsn_dpi_set_link(good, 1);
  merge_wait_state(good, VerifySucceeded, 50_000, "after the link came back");
  merge_expect_verifies(good, 2, "after the link came back");
  preempted_before = mm_tx[good].preempted;
  stream_frames(2, good, 5, 1522, 1522, 0, 0, 0);
  stream_frames(3, good, 5, 64, 64, ExpressPcp, 1_000, 2_000);
  wait (senders == 0);
  drain(100_000);
  if (mm_tx[good].preempted == preempted_before)
    sb.fail($sformatf("port %0d preempted nothing after the link came back", good));

  // verify_disable set on the verifying port
  regs_merge_configure(silent, 0, 0, 1, 0, PreemptableClasses, written);
  if (!written) sb.fail($sformatf("port %0d MAC merge configuration without preempt_enable refused", silent));
  merge_wait_state(silent, VerifyInitial, 5_000, "after preempt_enable was cleared");
  regs_merge_configure(silent, 1, 1, 1, 0, PreemptableClasses, written);
  if (!written) sb.fail($sformatf("port %0d MAC merge configuration with verify_disable refused", silent));
  merge_wait_state(silent, VerifyDisabled, 5_000, "after verify_disable was set");
  stream_frames(NumXg + 2, silent, 2, 1522, 1522, 0, 0, 0);
  stream_frames(NumXg + 3, silent, 3, 64, 64, ExpressPcp, 8_000, 10_000);
  wait (senders == 0);
  drain(100_000);
  if (mm_tx[silent].preempted == 0)
    sb.fail($sformatf("port %0d preempted nothing after verify_disable was set", silent));
  merge_expect_verifies(silent, 1, "in all");
  merge_expect_verifies(bypass, 0, "in all");

  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", verifies %0d, %0d and %0d, preempted %0d, %0d and %0d",
                        mm_tx[good].verifies, mm_tx[bypass].verifies, mm_tx[silent].verifies,
                        mm_tx[good].preempted, mm_tx[bypass].preempted, mm_tx[silent].preempted));
endtask

// one preemptable frame in mPackets with optional damage, express frames between them
typedef enum int {
  CaseGood,
  CaseBadMcrc,
  CaseMissing,
  CaseWrongCount,
  CaseNoFinal,
  CaseBadSmd,
  CaseOrphan,
  CaseExpressBadSfd,
  CaseJoined,
  CaseAbandoned
} damage_e;

task automatic send_damaged(int src, int dst, damage_e damage, int pieces);
  mm_packet parts[$];
  int cuts[$];
  int len = 64 * (pieces + 1) + rand_below(200);
  bytes_t p = preemptable_frame(src, dst, len);
  for (int k = 1; k < pieces; k++) cuts.push_back(k * (len / pieces) - rand_below(8));
  mm_enc[src].split(p, cuts, parts);
  if (damage == CaseJoined || damage == CaseAbandoned) begin
    send_joined(src, dst, damage, p, parts);
    return;
  end
  case (damage)
    CaseBadMcrc: begin
      int last = parts[1].data.size() - 1;
      parts[1].data[last] ^= 8'h40;
    end
    CaseWrongCount: parts[1].data[0] = FragCount[3];
    CaseBadSmd: parts[1].smd = 8'hA5;
    CaseOrphan: parts[0].smd = 8'hA5;
    default: ;
  endcase
  foreach (parts[k]) begin
    if (damage == CaseMissing && k == 1) continue;
    if (damage == CaseNoFinal && k == parts.size() - 1) continue;
    send_mpacket(src, parts[k]);
    if (k + 1 < parts.size()) begin
      line_opts_t o = default_opts();
      bytes_t x = express_frame(src, dst, random_between(64, 200));
      if (damage == CaseExpressBadSfd && k == 0) o.smd = 8'hD4;
      send_on(src, x, o);
    end
  end
endtask

// MM-10: frame A loses its only continuation and frame B its SMD-S, so B's continuation carries
// the fragment count expected for A. MM-1: A ends with the errored final fragment of an abandon,
// and its resent copy loses its SMD-S.
task automatic send_joined(int src, int dst, damage_e damage, bytes_t a, mm_packet parts[$]);
  mm_packet more[$];
  int cuts[$];
  bytes_t b;
  send_mpacket(src, parts[0]);
  if (damage == CaseJoined) begin
    b = preemptable_frame(src, dst, 64 * 3 + rand_below(200));
    cuts.push_back(b.size() / 2);
  end else begin
    bytes_t sent;
    for (int i = 0; i < parts[0].data.size() - 4; i++) sent.push_back(parts[0].data[i]);
    send_mpacket(src, mm_enc[src].errored_final(parts[1].smd, 0, sent));
    b = a;
    cuts.push_back(b.size() / 2 + 8);
  end
  mm_enc[src].split(b, cuts, more);
  send_frame(src, express_frame(src, dst, 64));
  send_mpacket(src, more[1]);
endtask

task automatic test_preempt_reassembly();
  int sources[2] = '{5, NumXg + 2};
  int sinks[2] = '{6, NumXg + 3};
  int responds_before[2];
  max_cycles = core_cycles + 600_000;
  preempt_setup(0, 1);
  learn_stations(1, (1 << 6) | (1 << (NumXg + 3)));
  drain(5_000);

  // Every damage twice, between good frames, on a 10G and a 1G port. The good frame before every
  // third damage comes in six pieces, so the fragment count wraps, and the others in two.
  foreach (sources[i]) begin
    automatic int n = i;
    senders++;
    fork
      begin
        for (int round = 0; round < 2; round++)
          for (int d = 0; d <= int'(CaseAbandoned); d++) begin
            send_damaged(sources[n], sinks[n], CaseGood, d % 3 == 0 ? 6 : 2);
            send_damaged(sources[n], sinks[n], damage_e'(d), 3);
          end
        send_damaged(sources[n], sinks[n], CaseGood, 2);
        wait_port_idle(sources[n]);
        senders--;
      end
    join_none
  end
  wait (senders == 0);
  drain(100_000);
  foreach (sources[i]) responds_before[i] = mm_tx[sources[i]].responds;

  // a verify is answered by one respond
  foreach (sources[i]) send_mpacket(sources[i], mm_enc[sources[i]].verify_packet(0));
  wait_ns(30_000);
  foreach (sources[i]) begin
    if (mm_tx[sources[i]].responds != responds_before[i] + 1)
      sb.fail($sformatf("port %0d answered a verify with %0d responds", sources[i],
                        mm_tx[sources[i]].responds - responds_before[i]));
    merge_check_received(sources[i]);
  end
  regs_check_counters();
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", 10G port %0d: %0d reassembled, %0d assembly errors, %0d SMD errors",
                        sources[0], mm_rx[sources[0]].reassembled,
                        mm_rx[sources[0]].assembly_errors, mm_rx[sources[0]].smd_errors));
endtask

task automatic run_preempt_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preempt_load": test_preempt_load();
    "preempt_latency": test_preempt_latency();
    "preempt_timestamp": test_preempt_timestamp();
    "preempt_verify": test_preempt_verify();
    "preempt_reassembly": test_preempt_reassembly();
    default: handled = 1'b0;
  endcase
endtask
