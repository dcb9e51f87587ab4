// directed cases of single rules of the specification, selected by +test=NAME

localparam int RegressVlanEdit = 4;
localparam int RegressRtagEdit = 6;
localparam int RegressLongest = 1522;
localparam bit [47:0] RegressStreamDest = 48'h02_5D_00_00_10_00;

typedef struct {
  int source;
  int reference;
  int gig;
  int vid;
  int handle;  // -1 without sequence generation
  bit vlan_tag;
  int reference_edit;
  int gig_edit;
  int extra_member;  // -1 for none
} regress_group_t;

// serial of a frame behind its VLAN tags and R-TAG, -1 without one
function automatic longint regress_serial(input bytes_t d);
  int off = 12;
  while (off + 6 <= d.size()) begin
    if ((d[off] == 8'h81 && d[off+1] == 8'h00) || (d[off] == 8'h88 && d[off+1] == 8'hA8)) off += 4;
    else if (d[off] == 8'hF1 && d[off+1] == 8'hC1) off += 6;
    else break;
  end
  if (off + 6 > d.size() || d[off] != 8'h88 || d[off+1] != 8'hB5) return -1;
  return longint'({d[off+2], d[off+3], d[off+4], d[off+5]});
endfunction

// good copies of a serial on a port, and the length of the last one
function automatic int regress_copies(input int port, input longint serial, output int length);
  int n = 0;
  length = -1;
  foreach (tx_tap[port].frames[i]) begin
    tb_frame f = tx_tap[port].frames[i];
    if (f.err || f.no_end || regress_serial(f.data) != serial) continue;
    n++;
    length = f.len();
  end
  return n;
endfunction

// At every beat boundary up to five cells the shortest frame that the edit takes past it, and at
// the cell boundaries also the longest that it keeps below and the one that ends on it. Longer
// frames differ only in their cell count, so one crossing of 1,024 bytes and the longest frame
// stand for them.
function automatic void regress_edge_lengths(input int edit, ref int lengths[$]);
  lengths.delete();
  lengths.push_back(64);
  for (int boundary = 96; boundary <= 544; boundary += 32) begin
    if (boundary % 128 == 0) lengths.push_back(boundary - edit);
    lengths.push_back(boundary - edit + 1);
    if (boundary % 128 == 0) lengths.push_back(boundary);
  end
  lengths.push_back(1024 - edit + 1);
  lengths.push_back(RegressLongest);
endfunction

function automatic bytes_t regress_group_frame(regress_group_t g, int len);
  if (g.handle < 0) return make_frame(g.source, 2, 0, len);
  return make_frame(g.source, 2, 0, len, 0, 0, 0, longint'(RegressStreamDest) | g.handle,
                    frer_source(g.handle, FrerMemberA));
endfunction

// every frame of a group once on its reference port and once on its 1G port, with the lengths
// that the edits give
function automatic int regress_group_check(regress_group_t g, bytes_t sent[$], string what);
  int missing = 0;
  foreach (sent[k]) begin
    int len = sent[k].size();
    longint serial = regress_serial(sent[k]);
    int ports[2] = '{g.reference, g.gig};
    int edits[2] = '{g.reference_edit, g.gig_edit};
    foreach (ports[i]) begin
      int got_len;
      int n = regress_copies(ports[i], serial, got_len);
      if (n != 1) begin
        if (ports[i] == g.gig) missing++;
        sb.fail($sformatf("%s: port %0d sent %0d copies of the %0d-byte frame (%0d bytes edited), expected 1",
                          what, ports[i], n, len, len + edits[i]));
      end else if (got_len != len + edits[i]) begin
        sb.fail($sformatf("%s: port %0d sent the %0d-byte frame with %0d bytes, expected %0d", what,
                          ports[i], len, got_len, len + edits[i]));
      end
    end
  end
  return missing;
endfunction

task automatic regress_group_setup(regress_group_t g);
  int members = (1 << g.source) | (1 << g.reference) | (1 << g.gig);
  bit ok = 1;
  bit written;
  if (g.extra_member >= 0) members |= 1 << g.extra_member;
  core_vlan(g.vid, 1, members, g.vlan_tag ? 0 : members);
  core_port(g.source, 1, 0, 0, g.vid, 0);
  if (g.handle < 0) return;

  // the replication list leaves out the extra member, which the flood of the unknown address
  // would reach
  begin
    bit [127:0] e = '0;
    e[12:0] = 13'((1 << g.reference) | (1 << g.gig));
    e[13] = 1;
    regs_table_write(RegsTblFrer, FrerStream, g.handle, e, written);
    ok &= written;
    regs_table_write(RegsTblFrer, FrerHeldNumber, g.handle, '0, written);
    ok &= written;
  end
  tsn_dpi_frer_generate_on(g.handle, 1);
  tsn_dpi_frer_generator_set(g.handle, 0);
  void'(tsn_dpi_fdb_static(longint'(RegressStreamDest) | g.handle, g.vid,
                           (1 << g.reference) | (1 << g.gig)));
  frer_rule(g.gig, RtagInsert, written);
  ok &= written;
  frer_identify(g.handle, FrerMemberA, g.handle, written);
  ok &= written;
  if (!ok) sb.fail($sformatf("configuration of stream %0d refused", g.handle));
endtask

// Waits until the model expects no more copies, the limit is reached, or none of the ports has
// finished a frame for stall_ns while copies are still expected. The last case ends a run on a
// port that has stopped early instead of at the limit.
task automatic regress_drain(int ports, real max_ns, real stall_ns = 20_000);
  realtime limit = $realtime + max_ns * 1000.0;
  realtime last_progress = $realtime;
  int seen = 0;
  while (tsn_dpi_pending_all() > 0 && $realtime < limit &&
         $realtime < last_progress + stall_ns * 1000.0) begin
    int now_seen = 0;
    wait_ns(500);
    for (int p = 0; p < NumLine; p++) if (ports[p]) now_seen += tx_monitor_frames(p);
    if (now_seen != seen) begin
      seen = now_seen;
      last_progress = $realtime;
    end
  end
  wait_ns(1000);
endtask

task automatic test_gig_tag_insert();
  regress_group_t groups[3];
  bytes_t sent[3][$];
  int lengths[3][$];
  real wire_ns = 0;
  int missing[3];
  int gig_ports = 0;
  string names[3] = '{"VLAN tag", "R-TAG", "VLAN tag and R-TAG"};
  max_cycles = core_cycles + 400_000;
  frer_setup(0);
  taps_keep(1);
  groups[0] = '{source: 0, reference: 1, gig: NumXg, vid: 100, handle: -1, vlan_tag: 1,
                reference_edit: RegressVlanEdit, gig_edit: RegressVlanEdit, extra_member: -1};
  groups[1] = '{source: 2, reference: 3, gig: NumXg + 1, vid: 200, handle: 201, vlan_tag: 0,
                reference_edit: 0, gig_edit: RegressRtagEdit, extra_member: 6};
  groups[2] = '{source: 4, reference: 5, gig: NumXg + 2, vid: 300, handle: 202, vlan_tag: 1,
                reference_edit: RegressVlanEdit, gig_edit: RegressVlanEdit + RegressRtagEdit,
                extra_member: 7};
  foreach (groups[i]) regress_group_setup(groups[i]);
  core_write(CoreRegSwitchCtrl, SwitchVlanAware | SwitchAgeEnable);
  tsn_dpi_set_vlan_aware(1);

  // the three 1G ports send at once, so the longest sweep sets the time
  foreach (groups[i]) begin
    real group_ns = 0;
    regress_edge_lengths(groups[i].gig_edit, lengths[i]);
    foreach (lengths[i][k]) group_ns += real'(lengths[i][k] + groups[i].gig_edit + 20) * 8.0;
    if (group_ns > wire_ns) wire_ns = group_ns;
    gig_ports |= 1 << groups[i].gig;
  end
  for (int i = 0; i < 3; i++) begin
    automatic int group = i;
    senders++;
    fork
      begin
        foreach (lengths[group][k]) begin
          sent[group].push_back(regress_group_frame(groups[group], lengths[group][k]));
          send_frame(groups[group].source, sent[group][$]);
        end
        wait_port_idle(groups[group].source);
        senders--;
      end
    join_none
  end
  wait (senders == 0);
  regress_drain(gig_ports, wire_ns + 20_000);
  foreach (groups[i]) missing[i] = regress_group_check(groups[i], sent[i], names[i]);

  // the 1G ports go on sending
  foreach (groups[i]) begin
    bytes_t later[$];
    int after_lengths[3] = '{100, 257 - groups[i].gig_edit, 600};
    foreach (after_lengths[k]) begin
      later.push_back(regress_group_frame(groups[i], after_lengths[k]));
      send_frame(groups[i].source, later[$]);
    end
    wait_port_idle(groups[i].source);
    regress_drain(gig_ports, 20_000);
    void'(regress_group_check(groups[i], later, {names[i], ", after the sweep"}));
  end
  foreach (groups[i])
    if (missing[i] > 0)
      sb.fail($sformatf("%s: port %0d sent %0d of %0d frames", names[i], groups[i].gig,
                        sent[i].size() - missing[i], sent[i].size()));
  final_checks();
  core_finish($sformatf(", %0d frames of 64 to %0d bytes for each edit, %0.1f us of 1G wire time",
                        sent[0].size(), RegressLongest, wire_ns / 1000.0));
endtask

// Sends a 64-byte frame of class 0 to the station of port q whose last byte arrives 40 to 500 ns
// before the close of class 0 in the next cycle of the list, and after it the frames of behind.
// The list opens class 0 at the start of each cycle for open_ns.
task automatic regress_late_frame(input int src, input int q, input longint base,
                                  input longint cycle, input longint open_ns, ref bytes_t late[$],
                                  input int behind_class, ref bytes_t behind[$]);
  longint lead = 40 + rand_below(461);
  // the driver takes about 60 ns to put a 64-byte frame on a 10G line
  longint at = closed_next(base, cycle, open_ns - lead - 60, 200);
  closed_wait_until(at);
  late.push_back(make_frame(src, 0, q, 64, 1, 0, 1));
  send_frame(src, late[$]);
  if (behind_class >= 0) begin
    behind.push_back(make_frame(src, 0, q, 64, 1, behind_class, 1));
    send_frame(src, behind[$]);
  end
endtask

function automatic void regress_once(string what, int port, bytes_t frames[$]);
  foreach (frames[k]) begin
    int n = count_serial(port, frame_serial(frames[k]));
    if (n != 1)
      sb.fail($sformatf("%s %0d (serial %0d) left port %0d %0d times, expected once", what, k,
                        frame_serial(frames[k]), port, n));
  end
endfunction

// Link losses of port q early in a frame with two more frames queued behind it, then frames of
// class 0 that miss their window and are withdrawn, with frames of class 7 beside them.
task automatic test_link_loss_reports();
  int q = 3;
  int sources[3] = '{0, 1, 2};
  int losses = 8 + rand_below(3);
  bytes_t lost[$];
  bytes_t late[$];
  bytes_t beside[$];
  realtime loss_at[$];
  closed_entry_t e[$];
  int list_ports[$] = '{3};
  longint base;
  int early_starts = 0;
  int withdrawals;
  max_cycles = core_cycles + 400_000;
  closed_start(1 << q);
  fork
    release_count_withdrawals();
  join_none

  for (int n = 0; n < losses; n++) begin
    bytes_t f[3];
    int lead = 8 + rand_below(81);
    realtime t0;
    foreach (f[k]) begin
      f[k] = make_frame(sources[k], 0, q, 64 + rand_below(137));
      lost.push_back(f[k]);
    end
    fork
      send_frame(sources[0], f[0]);
      send_frame(sources[1], f[1]);
      send_frame(sources[2], f[2]);
    join
    wait_new_start(q, 5_000);
    if (start_tap[q].frames.size() == 0) begin
      sb.fail($sformatf("loss %0d: no frame started on port %0d", n, q));
      break;
    end

    // lead bytes of the frame on the XGMII, behind the start and the preamble
    begin
      realtime due = start_tap[q].frames[$].t_start + real'(8 + lead) * 800.0;
      if (due > $realtime) #(due - $realtime);
    end
    t0 = $realtime;
    xg_link_up[q] = 0;
    tsn_dpi_release_port(q);
    sb.err_ok_from[q] = t0 - 2_000_000.0;
    sb.err_ok_to[q] = t0 + 1_000_000.0;
    loss_at.push_back(t0);
    wait_ns(StartGraceNs);
    wait_tx_quiet(q, 2_000);
    tsn_dpi_forbid_port(q);
    tsn_dpi_set_link(q, 0);
    wait_ns(3_000 - ($realtime - t0) / 1000.0);
    xg_link_up[q] = 1;
    tsn_dpi_set_link(q, 1);
    wait_ns(1_000);
  end
  foreach (loss_at[n]) early_starts += starts_between(q, loss_at[n] + StartGraceNs * 1000.0,
                                                      loss_at[n] + 3_000_000.0);
  if (early_starts != 0)
    sb.fail($sformatf("port %0d started %0d frames while its link was down", q, early_starts));
  foreach (lost[k])
    if (count_serial(q, frame_serial(lost[k])) > 1)
      sb.fail($sformatf("frame %0d of the link losses left port %0d %0d times", k, q,
                        count_serial(q, frame_serial(lost[k]))));

  // withdrawals on the same port
  e.push_back(closed_entry(8'h81, 1_000));
  e.push_back(closed_entry(8'h80, 3_000));
  closed_lists(list_ports, 4_000, e, base);
  release_count_on = 1;
  for (int k = 0; k < 16; k++) regress_late_frame(sources[0], q, base, 4_000, 1_000, late, 7, beside);
  drain(30_000);
  wait_ns(12_000);
  release_count_on = 0;
  withdrawals = release_withdrawals[q];
  regress_once("late class-0 frame", q, late);
  regress_once("class-7 frame", q, beside);
  if (withdrawals == 0) sb.fail($sformatf("no withdrawal on port %0d, the case is void", q));
  wait_idle_buffer("after the withdrawals");
  final_checks();
  core_finish($sformatf(", %0d link losses, %0d withdrawals", losses, withdrawals));
endtask

// The sent statistics of a port that withdraws frames against the frames on its line.
task automatic test_stats_sent_withdrawn();
  int q = 1;
  int src = 0;
  closed_entry_t e[$];
  int list_ports[$] = '{1};
  longint base;
  bytes_t late[$];
  bytes_t none[$];
  realtime cleared;
  longint frames_stat, bytes_stat;
  bit err_frames, err_bytes;
  int frames_seen = 0;
  longint bytes_seen = 0;
  int withdrawals;
  max_cycles = core_cycles + 200_000;
  closed_start((1 << q) | (1 << src));
  fork
    release_count_withdrawals();
  join_none
  e.push_back(closed_entry(8'h01, 1_000));
  e.push_back(closed_entry(8'hFE, 3_000));
  closed_lists(list_ports, 4_000, e, base);
  tbl_write(TblStats, 0, q * StatsKinds + 2, '0);
  tbl_write(TblStats, 0, q * StatsKinds + 3, '0);
  cleared = $realtime;
  release_count_on = 1;
  for (int k = 0; k < 8; k++) regress_late_frame(src, q, base, 4_000, 1_000, late, -1, none);
  drain(30_000);
  wait_ns(12_000);
  release_count_on = 0;
  withdrawals = release_withdrawals[q];

  foreach (tx_tap[q].frames[i]) begin
    tb_frame f = tx_tap[q].frames[i];
    if (f.t_start < cleared) continue;
    if (f.err || f.no_end) sb.fail($sformatf("port %0d ended a frame with an error", q));
    frames_seen++;
    bytes_seen += f.len();
  end
  regress_once("late class-0 frame", q, late);
  stats_read(q, 2, frames_stat, err_frames);
  stats_read(q, 3, bytes_stat, err_bytes);
  if (err_frames || err_bytes)
    sb.fail($sformatf("statistics of port %0d read with an error", q));
  if (frames_stat != frames_seen || bytes_stat != bytes_seen)
    sb.fail($sformatf("port %0d statistics: %0d frames and %0d bytes sent, %0d frames and %0d bytes on the line",
                      q, frames_stat, bytes_stat, frames_seen, bytes_seen));
  if (frames_seen != late.size() || bytes_seen != 64 * late.size())
    sb.fail($sformatf("port %0d: %0d frames and %0d bytes on the line, %0d frames of 64 bytes sent",
                      q, frames_seen, bytes_seen, late.size()));
  if (withdrawals == 0) sb.fail($sformatf("no withdrawal on port %0d, the case is void", q));
  final_checks();
  core_finish($sformatf(", %0d withdrawals, %0d frames counted sent", withdrawals, frames_stat));
endtask

// A meter configuration written with an injected double error, against a filter configuration
// written the same way.
task automatic regress_table_status(input string what, input int sel, input int index,
                                    input bit write, inout entry_t data, input bit want_error);
  bit [31:0] status;
  tbl_access(TblPsfp, sel, index, write, data, status);
  if ((status & (TblBusy | TblTimeout)) != 0 || (status & TblDone) == 0 ||
      ((status & TblError) != 0) != want_error)
    sb.fail($sformatf("%s: TBL_CMD 0x%08h, error %s expected", what, status,
                      want_error ? "set" : "clear"));
endtask

task automatic test_meter_write_inject();
  int meter = 1 + rand_below(254);
  int filter = rand_below(256);
  entry_t meter_config = '0;
  entry_t filter_config = '0;
  entry_t data;
  int records;
  max_cycles = core_cycles + 100_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();
  meter_config[23:0] = 24'(150 * PsfpScale);
  meter_config[43:24] = 20'd3000;
  meter_config[67:44] = 24'(40 * PsfpScale);
  meter_config[87:68] = 20'd1500;
  filter_config[15:0] = 16'd1200;
  filter_config[24] = 1;
  filter_config[32:25] = 8'(meter);

  // the meter configuration with a double error, found by the next read
  fault_seen.delete();
  data = meter_config;
  data[127:126] = 2'b10;
  regress_table_status("meter configuration write with a double error", PsfpSelMeter, meter, 1,
                       data, 0);
  wait_cycles(40);
  fault_seen.delete();
  data = '0;
  regress_table_status("read of the meter configuration with a double error", PsfpSelMeter, meter,
                       0, data, 1);
  wait_cycles(40);
  records = count_records(FaultUncorrectable, UnitPsfp, 16'h5000 + meter);
  if (records == 0 || !fault_line[FaultUncorrectable])
    sb.fail($sformatf("%0d uncorrectable records of meter %0d configuration, line %0b", records,
                      meter, fault_line[FaultUncorrectable]));
  ack_all();

  // the other tables of the port: a filter configuration with a double error
  fault_seen.delete();
  data = filter_config;
  data[127:126] = 2'b10;
  regress_table_status("filter configuration write with a double error", PsfpSelFilter, filter, 1,
                       data, 0);
  wait_cycles(40);
  fault_seen.delete();
  data = '0;
  regress_table_status("read of the filter configuration with a double error", PsfpSelFilter,
                       filter, 0, data, 1);
  wait_cycles(40);
  if (count_records(FaultUncorrectable, UnitPsfp, 16'h1000 + filter) == 0)
    sb.fail($sformatf("no uncorrectable record of filter %0d configuration", filter));
  ack_all();

  // a single error is answered without an error and corrected at the read
  fault_seen.delete();
  data = meter_config;
  data[127:126] = 2'b01;
  regress_table_status("meter configuration write with a single error", PsfpSelMeter, meter, 1,
                       data, 0);
  data = '0;
  regress_table_status("read of the meter configuration with a single error", PsfpSelMeter, meter,
                       0, data, 0);
  if (data[91:0] != meter_config[91:0])
    sb.fail($sformatf("meter %0d configuration with a single error reads %h, written %h", meter,
                      data[91:0], meter_config[91:0]));
  wait_cycles(40);
  if (count_records(FaultCorrected, UnitPsfp, 16'h5000 + meter) == 0 ||
      count_records(FaultUncorrectable, UnitPsfp) != 0)
    sb.fail($sformatf("%0d corrected and %0d uncorrectable records after a single error in meter %0d",
                      count_records(FaultCorrected, UnitPsfp, 16'h5000 + meter),
                      count_records(FaultUncorrectable, UnitPsfp), meter));
  ack_all();

  // a clean write repairs both words
  data = meter_config;
  regress_table_status("meter configuration write", PsfpSelMeter, meter, 1, data, 0);
  data = filter_config;
  regress_table_status("filter configuration write", PsfpSelFilter, filter, 1, data, 0);
  data = '0;
  regress_table_status("read of the rewritten meter configuration", PsfpSelMeter, meter, 0, data,
                       0);
  if (data[91:0] != meter_config[91:0])
    sb.fail($sformatf("meter %0d configuration reads %h after the rewrite", meter, data[91:0]));
  final_checks();
  core_finish($sformatf(", meter %0d, filter %0d", meter, filter));
endtask

// broadcast frames of 64 to 128 bytes from every line port, sent back to back
task automatic regress_broadcast_burst(int frames_xg, int frames_g);
  for (int p = 0; p < NumLine; p++) begin
    automatic int port = p;
    senders++;
    fork
      begin
        repeat (port < NumXg ? frames_xg : frames_g)
          send_frame(port, make_frame(port, 2, 0, 64 + rand_below(65)));
        wait_port_idle(port);
        senders--;
      end
    join_none
  end
  wait (senders == 0);
endtask

realtime regress_third_edge[NumLine];

task automatic regress_third_edge_watch(int port);
  repeat (3) tx_edge(port);
  regress_third_edge[port] = $realtime;
endtask

// A core reset 0 to 80 ns after 1G port gig has ended a frame, while its next frame waits out the
// gap. No port may start a frame that its monitor samples after the third transmit clock edge of
// the reset, since that frame was launched at or after that edge.
task automatic regress_core_reset_round(input int round, input int gig, output bit xg_sending);
  realtime t0;
  realtime limit = $realtime + 20_000_000.0;
  regress_broadcast_burst(12, 2);
  while (!g_tx_mon[gig-NumXg].in_frame && $realtime < limit) @(posedge g_tx_clk[gig-NumXg]);
  while (g_tx_mon[gig-NumXg].in_frame && $realtime < limit) @(posedge g_tx_clk[gig-NumXg]);
  wait_ns(rand_below(81));
  xg_sending = 0;
  for (int p = 0; p < NumXg; p++) xg_sending |= xg_tx_mon[p].in_frame;

  t0 = $realtime;
  core_reset_tails(t0);
  rst_core_n = 0;
  tsn_dpi_core_reset();
  tsn_dpi_set_port(HostPort, host_enable, 1, 0, 1, 0);
  foreach (sb.rx_passed_bytes[p]) sb.rx_passed_bytes[p] = 0;
  sb.core_reset_from = t0;
  sb.core_reset_to = 0;
  sb.core_accept_from = t0 + 1.0e12;
  for (int p = 0; p < NumLine; p++) begin
    sb.err_ok_from[p] = t0 - 20_000_000.0;
    sb.err_ok_to[p] = t0 + 1_000_000.0;
    regress_third_edge[p] = 0;
    begin
      automatic int port = p;
      fork
        regress_third_edge_watch(port);
      join_none
    end
  end
  wait_ns(100);
  @(posedge clk_core);
  #1 rst_core_n = 1;
  sb.core_reset_to = $realtime;
  regs_wait_ready();
  regs_configure();
  for (int p = 0; p < NumLine; p++) wait_port_idle(p);
  wait_ns(2_000);

  for (int p = 0; p < NumLine; p++) begin
    int late = starts_between(p, regress_third_edge[p], $realtime);
    if (regress_third_edge[p] == 0) sb.fail($sformatf("port %0d: no transmit clock edge", p));
    else if (late != 0) begin
      realtime first = 0;
      foreach (start_tap[p].frames[i])
        if (start_tap[p].frames[i].t_start > regress_third_edge[p]) begin
          first = start_tap[p].frames[i].t_start;
          break;
        end
      sb.fail($sformatf("core reset %0d at %0t: port %0d started %0d frames after the third transmit edge, the first %0.1f ns after the assertion",
                        round, t0, p, late, (first - t0) / 1000.0));
    end
  end
  clear_monitor_stats();
  sb.core_accept_from = $realtime;
endtask

task automatic test_core_reset_tx_idle();
  int rounds = 3;
  int with_xg = 0;
  max_cycles = core_cycles + 400_000;
  core_setup();
  taps_keep(1);
  for (int r = 0; r < rounds; r++) begin
    bit xg_sending;
    regress_core_reset_round(r, NumXg + r % NumG, xg_sending);
    with_xg += xg_sending;
  end
  if (with_xg == 0) sb.fail("no core reset came while a 10G port was sending, the case is void");

  // the switch forwards again after the last reset
  regress_broadcast_burst(1, 1);
  drain(30_000);
  wait_idle_buffer("after the core resets");
  final_checks(0);
  core_finish($sformatf(", %0d core resets, %0d of them while a 10G port was sending", rounds,
                        with_xg));
endtask

task automatic run_regress_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "gig_tag_insert": test_gig_tag_insert();
    "link_loss_reports": test_link_loss_reports();
    "stats_sent_withdrawn": test_stats_sent_withdrawn();
    "meter_write_inject": test_meter_write_inject();
    "core_reset_tx_idle": test_core_reset_tx_idle();
    default: handled = 1'b0;
  endcase
endtask
