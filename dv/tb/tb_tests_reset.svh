// reset tests of tb_top, selected by +test=NAME through run_reset_test

// a port that stops sending may still start a frame this long after its reset or link loss,
// the time its synchronizers take
localparam real StartGraceNs = 200.0;

task automatic rx_edge(int port);
  if (port < NumXg) @(posedge xg_rx_clk[port]);
  else @(posedge g_rx_clk[port-NumXg]);
endtask

task automatic tx_edge(int port);
  if (port < NumXg) @(posedge xg_tx_clk[port]);
  else @(posedge g_tx_clk[port-NumXg]);
endtask

function automatic void drive_rx_reset(int port, logic value);
  if (port < NumXg) xg_rx_rst_n[port] = value;
  else g_rx_rst_n[port-NumXg] = value;
endfunction

function automatic void drive_tx_reset(int port, logic value);
  if (port < NumXg) xg_tx_rst_n[port] = value;
  else g_tx_rst_n[port-NumXg] = value;
endfunction

function automatic void drive_link(int port, logic value);
  if (port < NumXg) xg_link_up[port] = value;
  else g_link_up[port-NumXg] = value;
endfunction

function automatic bit tx_busy(int port);
  return port < NumXg ? xg_tx_mon[port].in_frame : g_tx_mon[port-NumXg].in_frame;
endfunction

function automatic bit rx_busy(int port);
  return port < NumXg ? xg_rx_mon[port].in_frame : g_rx_mon[port-NumXg].in_frame;
endfunction

function automatic int rx_seen(int port);
  return port < NumXg ? xg_rx_mon[port].frames : g_rx_mon[port-NumXg].frames;
endfunction

function automatic void queue_on(int port, bytes_t b, line_opts_t o = default_opts());
  if (port < NumXg) xg_drv[port].queue_frame(b, o);
  else g_drv[port-NumXg].queue_frame(b, o);
endfunction

function automatic real byte_ns(int port);
  return port < NumXg ? 0.8 : 8.0;
endfunction

// copies of a frame that started on a port after a time
function automatic int starts_after(int port, longint serial, realtime t);
  int n = 0;
  foreach (tx_tap[port].frames[i])
    if (tx_tap[port].frames[i].t_start > t && frame_serial(tx_tap[port].frames[i].data) == serial)
      n++;
  return n;
endfunction

// frames that started on a port inside a time span
function automatic int starts_between(int port, realtime t0, realtime t1);
  int n = 0;
  foreach (start_tap[port].frames[i])
    if (start_tap[port].frames[i].t_start > t0 && start_tap[port].frames[i].t_start < t1) n++;
  return n;
endfunction

// receive counters of the ingress arbiter: frames passed and frames abandoned
task automatic arb_counts(input int port, output longint passed, output longint abandoned);
  entry_t e;
  tbl_read(TblArb, 0, port, e);
  passed = longint'(e[31:0]);
  abandoned = longint'(e[127:112]);
endtask

// receive reset counters of a line port: cells discarded from the crossing, frames cut at the MAC
task automatic rx_reset_counts(input int port, output int cells, output int frames);
  entry_t e;
  tbl_read(TblArb, 1, port, e);
  cells = int'(e[15:0]);
  frames = int'(e[31:16]);
endtask

// the poll of a tap's start list, because a wait on a class member is evaluated too early
task automatic wait_new_start(int port, real limit_ns);
  int seen = start_tap[port].frames.size();
  realtime limit = $realtime + limit_ns * 1000.0;
  while (start_tap[port].frames.size() == seen && $realtime < limit) tx_edge(port);
endtask

task automatic wait_tx_quiet(int port, real limit_ns);
  realtime limit = $realtime + limit_ns * 1000.0;
  while (tx_busy(port) && $realtime < limit) tx_edge(port);
endtask

// transmit reset or link loss on a port that is sending long frames with more queued behind
task automatic tx_down_case(int port, bit by_link);
  string what = $sformatf("%s of port %0d", by_link ? "link loss" : "transmit reset", port);
  int side_src = 2;
  int side_dst = 4;
  bytes_t queued[$];
  bytes_t during[$];
  bytes_t after[$];
  bytes_t side[$];
  bytes_t first;
  realtime t0, t_up;
  int cut = -1;
  int first_seen;

  // two 10G sources keep the port's queues filled
  fork
    for (int k = 0; k < 4; k++) begin
      bytes_t f = make_frame(0, 0, port, 1000 + rand_below(523));
      queued.push_back(f);
      send_frame(0, f);
    end
    for (int k = 0; k < 4; k++) begin
      bytes_t f = make_frame(1, 0, port, 1000 + rand_below(523));
      queued.push_back(f);
      send_frame(1, f);
    end
  join
  wait_new_start(port, 20_000);
  wait_ns(port < NumXg ? 300 : 3_000);

  t0 = $realtime;
  $display("[%0t] %s in mid-frame", t0, what);
  if (by_link) drive_link(port, 0);
  else drive_tx_reset(port, 0);
  tsn_dpi_release_port(port);
  sb.err_ok_from[port] = t0 - 20_000_000.0;
  sb.err_ok_to[port] = t0 + 1_000_000.0;

  // the frame on the wire ends one way or the other, and nothing queued may follow it
  wait_tx_quiet(port, 15_000);
  tsn_dpi_forbid_port(port);
  tsn_dpi_set_link(port, 0);

  // frames for the port while it is down, and traffic between two other ports
  wait_ns(200);
  for (int k = 0; k < 2; k++) begin
    bytes_t f = make_frame(0, 0, port, 200 + rand_below(800));
    during.push_back(f);
    send_frame(0, f);
    f = make_frame(side_src, 0, side_dst, 64 + rand_below(1459));
    side.push_back(f);
    send_frame(side_src, f);
  end
  wait_port_idle(0);
  wait_port_idle(side_src);
  wait_idle_buffer({what, ", port still down"}, 30_000);

  // release at a clock edge and offer a frame for the port at once
  tx_edge(port);
  #1;
  if (by_link) drive_link(port, 1);
  else drive_tx_reset(port, 1);
  t_up = $realtime;
  first = make_frame(0, 0, port, 64);
  first_seen = rx_seen(0) + 1;
  tsn_dpi_set_link(port, 1);
  tsn_dpi_set_optional_mask(1 << port);
  queue_on(0, first);
  while (rx_seen(0) < first_seen) @(posedge clk_core);
  tsn_dpi_set_optional_mask(0);
  clear_monitor_stats();

  // frames after the release are kept short at 1G, where their length checks nothing more
  wait_ns(2_000);
  for (int k = 0; k < 4; k++) begin
    bytes_t f = make_frame(k % 2, 0, port, 64 + rand_below(port < NumXg ? 1459 : 300));
    after.push_back(f);
    send_frame(k % 2, f);
  end
  wait_port_idle(0);
  wait_port_idle(1);
  drain(40_000);

  // what the wire showed
  if (starts_between(port, t0 + StartGraceNs * 1000.0, t_up) != 0)
    sb.fail($sformatf("%s: %0d frames started while the port was down", what,
                      starts_between(port, t0 + StartGraceNs * 1000.0, t_up)));
  foreach (queued[k]) begin
    longint serial = frame_serial(queued[k]);
    if (starts_after(port, serial, t0 + StartGraceNs * 1000.0) != 0)
      sb.fail($sformatf("%s: queued frame %0d (serial %0d) was sent after the port went down",
                        what, k, serial));
    if (count_serial(port, serial) > 1)
      sb.fail($sformatf("%s: queued frame %0d sent %0d times", what, k, count_serial(port, serial)));
  end
  foreach (during[k]) expect_ports($sformatf("%s: frame %0d for the port while down", what, k),
                                   during[k], 0);
  foreach (side[k]) expect_ports($sformatf("%s: frame %0d between other ports", what, k), side[k],
                                 1 << side_dst);
  foreach (after[k]) begin
    expect_ports($sformatf("%s: frame %0d after the release", what, k), after[k], 1 << port);
    expect_same_bytes($sformatf("%s: frame %0d after the release", what, k), after[k]);
  end
  if (count_serial(port, frame_serial(first)) > 1)
    sb.fail($sformatf("%s: the frame offered at the release was sent twice", what));

  foreach (tx_tap[port].frames[i]) begin
    tb_frame f = tx_tap[port].frames[i];
    if (f.t_start < t0 && f.t_end > t0) cut = i;
  end
  if (cut < 0) begin
    sb.fail($sformatf("%s: no frame was on the wire at the reset, the case is void", what));
  end else begin
    tb_frame f = tx_tap[port].frames[cut];
    bit whole;
    to_dpi(f.data);
    whole = !f.err && !f.no_end && !f.bad_preamble && tsn_dpi_fcs_ok(dpi_buf, f.len()) != 0;
    $display("[%0t] %s at %0t: frame on the wire %s after %0d bytes", $realtime, what, t0,
             whole ? "completed" : "abandoned", f.wire_len);
    if (!by_link && whole)
      sb.fail($sformatf("%s: the frame being sent left whole with a valid FCS", what));
  end
  wait_idle_buffer({what, ", after the release"});
endtask

task automatic test_tx_reset_midframe();
  max_cycles = core_cycles + 600_000;
  core_setup();
  taps_keep(1);
  learn_stations(1);
  tx_down_case(3, 0);
  tx_down_case(3, 1);
  tx_down_case(NumXg + 1, 0);
  tx_down_case(NumXg + 1, 1);
  final_checks();
  regs_check_no_loss(2);
  core_finish("");
endtask

// receive reset released at a clock edge; a frame starts in the first cycle after the reset ends
// inside the block, at the second rising edge
task automatic rx_release_with_frame(int port, bytes_t next);
  rx_edge(port);
  #1 drive_rx_reset(port, 1);
  repeat (2) rx_edge(port);
  if (port < NumXg) @(negedge xg_rx_clk[port]);
  else @(negedge g_rx_clk[port-NumXg]);
  queue_on(port, next);
  sb.rx_reset_to[port] = $realtime;
endtask

// reset in the middle of a long frame
task automatic rx_midframe_case(int port, int dst, real pulse_ns);
  string what = $sformatf("receive reset of port %0d in mid-frame%s", port,
                          pulse_ns > 0 ? $sformatf(", %0.1f ns pulse", pulse_ns) : "");
  longint passed0, abandoned0, passed1, abandoned1;
  int cells0, frames0, cells1, frames1;
  bytes_t cut = make_frame(port, 0, dst, 1500);
  bytes_t next = make_frame(port, 0, dst, 64 + rand_below(1459));
  realtime t0;
  arb_counts(port, passed0, abandoned0);
  rx_reset_counts(port, cells0, frames0);
  queue_on(port, cut);
  while (!rx_busy(port)) rx_edge(port);
  wait_ns(port < NumXg ? 600 : 6_000);

  t0 = $realtime;
  drive_rx_reset(port, 0);
  sb.rx_reset_from[port] = t0;
  sb.rx_reset_to[port] = 0;
  if (pulse_ns > 0) begin
    #(pulse_ns * 1000.0) drive_rx_reset(port, 1);
    wait_port_idle(port);
    wait_ns(100);
    queue_on(port, next);
    sb.rx_reset_to[port] = $realtime;
  end else begin
    wait_ns(300);
    wait_port_idle(port);
    rx_release_with_frame(port, next);
  end
  wait_port_idle(port);
  drain(30_000);

  arb_counts(port, passed1, abandoned1);
  rx_reset_counts(port, cells1, frames1);
  if (frames1 - frames0 != 1)
    sb.fail($sformatf("%s: receive reset counters show %0d frames cut, expected 1", what,
                      frames1 - frames0));
  $display("[%0t] %s: %0d cells discarded from the crossing", $realtime, what, cells1 - cells0);
  expect_ports({what, ": frame cut by the reset"}, cut, 0);
  expect_ports({what, ": frame after the reset"}, next, 1 << dst);
  expect_same_bytes({what, ": frame after the reset"}, next);
  if (passed1 - passed0 != 1 || abandoned1 - abandoned0 != 1)
    sb.fail($sformatf("%s: counters show %0d frames passed and %0d abandoned, expected 1 and 1",
                      what, passed1 - passed0, abandoned1 - abandoned0));
endtask

// reset a few receive cycles after the last terminate of a burst of one-cell frames, at a phase
// of the core clock, while complete frames are still on their way into the core; every frame is
// then delivered, counted as a cell of the crossing or counted as a frame open at the MAC
task automatic rx_crossing_case(int port, int dst, int frames, int lag = 0, int phase_ps = 100);
  string what = $sformatf("receive reset of port %0d after a burst, %0d cycles and %0d ps late",
                          port, lag, phase_ps);
  longint passed0, abandoned0, passed1, abandoned1;
  int cells0, frames0, cells1, frames1;
  bytes_t burst[$];
  // the frame after the release is kept short at 1G, where a long one spends up to 24 us on the
  // two wires and adds nothing to the case
  bytes_t next = make_frame(port, 0, dst, 64 + rand_below(port < NumXg ? 1459 : 200));
  line_opts_t o = default_opts();
  realtime t_first, t0;
  int target, delivered = 0;
  arb_counts(port, passed0, abandoned0);
  rx_reset_counts(port, cells0, frames0);
  o.min_gap = port < NumXg;
  target = rx_seen(port) + frames;
  t_first = $realtime;
  for (int k = 0; k < frames; k++) begin
    burst.push_back(make_frame(port, 0, dst, 64 + rand_below(64)));
    queue_on(port, burst[k], o);
  end
  while (rx_seen(port) < target) rx_edge(port);
  repeat (lag) rx_edge(port);
  @(posedge clk_core);
  if (phase_ps > 0) #(phase_ps);
  t0 = $realtime;
  drive_rx_reset(port, 0);
  sb.rx_reset_from[port] = t0;
  sb.rx_reset_to[port] = 0;
  tsn_dpi_release_ingress(port, t_first / 1000.0, t0 / 1000.0);
  wait_ns(300);
  rx_release_with_frame(port, next);
  wait_port_idle(port);
  drain(30_000);

  arb_counts(port, passed1, abandoned1);
  rx_reset_counts(port, cells1, frames1);
  foreach (burst[k]) begin
    int n = count_serial(dst, frame_serial(burst[k]));
    if (n > 1) sb.fail($sformatf("%s: burst frame %0d sent %0d times", what, k, n));
    delivered += n;
    expect_same_bytes($sformatf("%s: burst frame %0d", what, k), burst[k]);
  end
  expect_ports({what, ": frame after the reset"}, next, 1 << dst);
  if (passed1 - passed0 != delivered + 1)
    sb.fail($sformatf("%s: %0d frames passed to classification, %0d delivered and 1 after", what,
                      passed1 - passed0, delivered));
  if (abandoned1 != abandoned0)
    sb.fail($sformatf("%s: %0d one-cell frames counted as abandoned", what,
                      abandoned1 - abandoned0));
  if (delivered + (cells1 - cells0) + (frames1 - frames0) != frames)
    sb.fail($sformatf("%s: %0d delivered, %0d cells and %0d frames counted, of %0d frames", what,
                      delivered, cells1 - cells0, frames1 - frames0, frames));
  $display("[%0t] %s: %0d of %0d frames delivered, %0d counted as cells, %0d as open frames",
           $realtime, what, delivered, frames, cells1 - cells0, frames1 - frames0);
endtask

task automatic test_rx_reset_count();
  int drops[8];
  max_cycles = core_cycles + 400_000;
  core_setup();
  taps_keep(1);
  learn_stations(1);
  rx_midframe_case(2, 5, 0);
  rx_crossing_case(2, 5, 8);
  rx_midframe_case(NumXg + 1, NumXg + 2, 0);
  rx_crossing_case(NumXg + 1, NumXg + 2, 3);

  // reset phase swept over a core period, and the last frame at every depth of the receive
  // path, from open at the MAC through the crossing to delivered
  for (int k = 0; k < 16; k++) rx_crossing_case(2, 5, 4, k % 8, k * 1875 / 16);
  for (int k = 0; k < 8; k++) rx_crossing_case(NumXg + 1, NumXg + 2, 2, k % 4, k * 1875 / 8);
  read_drops(drops);
  $display("buffer drops: %0d abandoned, %0d receive error, %0d withdrawn", drops[6], drops[1],
           drops[7]);
  wait_idle_buffer("after the receive resets");
  final_checks();
  core_finish("");
endtask

// transmit reset as a pulse shorter than a core clock period
task automatic tx_pulse_case(int port, real pulse_ns);
  string what = $sformatf("transmit reset pulse of %0.1f ns on port %0d", pulse_ns, port);
  bytes_t queued[$];
  bytes_t after[$];
  realtime t0;
  int cut = -1;
  fork
    for (int k = 0; k < 4; k++) begin
      bytes_t f = make_frame(0, 0, port, 1000 + rand_below(523));
      queued.push_back(f);
      send_frame(0, f);
    end
    for (int k = 0; k < 4; k++) begin
      bytes_t f = make_frame(1, 0, port, 1000 + rand_below(523));
      queued.push_back(f);
      send_frame(1, f);
    end
  join
  wait_new_start(port, 20_000);
  wait_ns(port < NumXg ? 300 : 3_000);
  t0 = $realtime;
  drive_tx_reset(port, 0);
  tsn_dpi_release_port(port);
  sb.err_ok_from[port] = t0 - 20_000_000.0;
  sb.err_ok_to[port] = t0 + 1_000_000.0;
  #(pulse_ns * 1000.0) drive_tx_reset(port, 1);
  wait_tx_quiet(port, 15_000);
  tsn_dpi_forbid_port(port);
  wait_idle_buffer({what, ", queued copies"}, 30_000);
  clear_monitor_stats();

  for (int k = 0; k < 3; k++) begin
    bytes_t f = make_frame(k % 2, 0, port, 64 + rand_below(1459));
    after.push_back(f);
    send_frame(k % 2, f);
  end
  wait_port_idle(0);
  wait_port_idle(1);
  drain(40_000);
  foreach (queued[k]) begin
    longint serial = frame_serial(queued[k]);
    if (starts_after(port, serial, t0 + StartGraceNs * 1000.0) != 0)
      sb.fail($sformatf("%s: queued frame %0d was sent after the pulse", what, k));
    if (count_serial(port, serial) > 1)
      sb.fail($sformatf("%s: queued frame %0d sent %0d times", what, k, count_serial(port, serial)));
  end
  foreach (after[k]) expect_ports($sformatf("%s: frame %0d after the pulse", what, k), after[k],
                                  1 << port);
  foreach (tx_tap[port].frames[i])
    if (tx_tap[port].frames[i].t_start < t0 && tx_tap[port].frames[i].t_end > t0) cut = i;
  if (cut < 0) begin
    sb.fail($sformatf("%s: no frame was on the wire at the pulse, the case is void", what));
  end else begin
    tb_frame f = tx_tap[port].frames[cut];
    to_dpi(f.data);
    if (!f.err && !f.no_end && tsn_dpi_fcs_ok(dpi_buf, f.len()) != 0)
      sb.fail($sformatf("%s: the frame being sent left whole with a valid FCS", what));
  end
endtask

// A frame from before a core reset may still leave whole if its last word had left the
// transmit MAC by the third transmit clock edge of the reset. Such a frame is matched here
// as stale and accepted; every later one goes on to the scoreboard, which fails it.
class core_reset_tail extends frame_sink;
  frame_sink inner;
  scoreboard sb;
  int port;
  realtime from;
  realtime limit;  // 0 until the last edge has passed

  function new(frame_sink inner, scoreboard sb, int port, realtime from);
    this.inner = inner;
    this.sb = sb;
    this.port = port;
    this.from = from;
  endfunction

  virtual function void put(tb_frame f);
    int r;
    if (f.t_start < from && !f.err && !f.no_end && !f.bad_preamble &&
        (limit == 0 || f.t_last <= limit)) begin
      to_dpi(f.data);
      if (tsn_dpi_fcs_ok(dpi_buf, f.len()) != 0) begin
        r = tsn_dpi_tx(port, dpi_buf, f.len(), 0, f.t_last / 1000.0);
        sb.tx_frames[port]++;
        if (r != MatchStale)
          sb.fail($sformatf("%s at %0t, ending within the core reset", tsn_dpi_message(),
                            $realtime));
        $display("[%0t] port %0d sent a frame from before the core reset whole, last word at %0t",
                 $realtime, port, f.t_last);
        return;
      end
    end
    if (inner != null) inner.put(f);
  endfunction
endclass

// Edges from the core reset to the last data word at the monitor: three until the MAC sees it,
// then the words that the MAC merge sublayer and the encoder may hold behind the transmit MAC,
// and on XGMII a carried half word, the output register and the monitor's sample, on GMII the
// output register and the monitor's sample.
localparam int MergeTailWords = 20;

function automatic int tail_edges(int port);
  return port < NumXg ? 3 + MergeTailWords + 3 : 3 + MergeTailWords * 8 + 2;
endfunction

function automatic frame_sink tx_sink(int port);
  return port < NumXg ? xg_tx_mon[port].sink : g_tx_mon[port-NumXg].sink;
endfunction

// the frame sink stays in place after the limit and passes on every frame that ends later
function automatic void set_tx_sink(int port, frame_sink sink);
  if (port < NumXg) xg_tx_mon[port].sink = sink;
  else g_tx_mon[port-NumXg].sink = sink;
endfunction

task automatic core_reset_tail_watch(core_reset_tail tail);
  repeat (tail_edges(tail.port)) tx_edge(tail.port);
  tail.limit = $realtime;
endtask

// a tail sink on every line port for a core reset asserted at t0
task automatic core_reset_tails(realtime t0);
  for (int p = 0; p < NumLine; p++) begin
    automatic core_reset_tail tail = new(tx_sink(p), sb, p, t0);
    set_tx_sink(p, tail);
    fork
      core_reset_tail_watch(tail);
    join_none
  end
endtask

// core reset under traffic; the clocks of index list stop before it and run again later
task automatic core_reset_event(real width_ns, int stopped[$], real stop_ns);
  realtime t0;
  for (int p = 0; p < NumLine; p++) pause_port[p] = 1;
  foreach (stopped[i]) clock_shift[stopped[i]] = int'(stop_ns * 1000.0);
  wait_ns(20);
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
    sb.err_ok_to[p] = t0 + 1_000_000.0 + stop_ns * 1000.0;
  end
  #(width_ns * 1000.0) rst_core_n = 1;
  sb.core_reset_to = $realtime;
  regs_wait_ready();
  regs_configure();
  for (int p = 0; p < NumLine; p++) wait_port_idle(p);
  wait_ns(2_000);
  clear_monitor_stats();
  sb.core_accept_from = $realtime;
  $display("[%0t] core reset of %0.1f ns at %0t, %0d port clocks stopped, traffic resumes",
           $realtime, width_ns, t0, stopped.size());
  learn_stations(4);
  for (int p = 0; p < NumLine; p++) pause_port[p] = 0;
endtask

task automatic test_reset_pulses();
  int none[$];
  int stopped[$];
  realtime limit;
  max_cycles = core_cycles + 700_000;
  core_setup();
  taps_keep(1);
  learn_stations(1);
  rx_midframe_case(2, 5, 1.0);
  rx_midframe_case(NumXg + 1, NumXg + 2, 1.0);
  tx_pulse_case(3, 1.0);
  tx_pulse_case(NumXg + 2, 1.0);
  taps_keep(0);

  // core pulse shorter than every port clock period, in mid-traffic
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  learn_stations(4);
  stop_traffic = 0;
  traffic((1 << NumLine) - 1, $realtime + 1.0e9);
  wait_ns(8_000);
  while (!xg_tx_mon[0].in_frame) @(posedge xg_tx_clk[0]);
  core_reset_event(3.0, none, 0);
  wait_ns(10_000);

  // port 5 stops in mid-transmission and port 10 in mid-reception, then the core resets
  limit = $realtime + 20_000_000.0;
  while (!(xg_tx_mon[5].in_frame && g_rx_mon[2].in_frame) && $realtime < limit)
    @(posedge clk_core);
  stopped.push_back(1 + NumLine + 5);
  stopped.push_back(1 + NumXg + 2);
  core_reset_event(100.0, stopped, 5_000);
  wait_ns(10_000);
  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(60_000);
  final_checks();
  regs_check_no_loss(3);
  core_finish($sformatf(", %0d frames forbidden by the resets, %0d optional", sb.forbidden_rx,
                        sb.optional_rx));
endtask

// core reset: AXI4-Lite in the first cycle, a frame during the table walk and one as soon as
// init_done is seen
task automatic test_first_access();
  bit [31:0] status;
  bit [1:0] resp;
  bytes_t walk_frame, first;
  realtime t0;
  int cells, copies, polls, seen;
  max_cycles = core_cycles + 300_000;
  core_setup();
  taps_keep(1);
  learn_stations(1);

  @(posedge clk_core);
  #1;
  t0 = $realtime;
  // learning frames still on the slower ports may end whole by the tail rule
  core_reset_tails(t0);
  rst_core_n = 0;
  tsn_dpi_core_reset();
  tsn_dpi_set_port(HostPort, host_enable, 1, 0, 1, 0);
  foreach (sb.rx_passed_bytes[p]) sb.rx_passed_bytes[p] = 0;
  sb.core_reset_from = t0;
  sb.core_reset_to = 0;
  for (int p = 0; p < NumLine; p++) begin
    sb.err_ok_from[p] = t0 - 20_000_000.0;
    sb.err_ok_to[p] = t0 + 1_000_000.0;
  end
  wait_ns(100);
  @(posedge clk_core);
  regs_check_reset_outputs();
  #1 rst_core_n = 1;
  sb.core_reset_to = $realtime;
  regs_first_access();

  // the walk: no table command is taken, and a frame waits in its receive FIFO until the walk ends
  csr.write(CoreRegTblCmd, TblStart, resp);
  if (resp != RespSlverr) sb.fail($sformatf("table command during the walk answered %0d", resp));
  walk_frame = make_frame(0, 2, 0, 64);
  seen = rx_seen(0) + 1;
  send_frame(0, walk_frame);
  while (rx_seen(0) < seen) @(posedge clk_core);
  do begin
    csr.read(CoreRegStatus, status, resp);
    polls++;
  end while (!status[0] && polls < 40_000);
  if (!status[0]) sb.fail("init_done never rose");
  sb.core_accept_from = $realtime;

  // first frame and first table command after the walk
  first = make_frame(1, 2, 0, 64);
  @(negedge xg_rx_clk[1]);
  queue_on(1, first);
  read_free(cells, copies);
  // the frame offered with the read may already hold its one cell
  if (cells < buffer_cells - 1 || cells > buffer_cells || copies < buffer_copies - NumLine ||
      copies > buffer_copies)
    sb.fail($sformatf("first table read after the walk: %0d cells and %0d copies free", cells,
                      copies));
  $display("[%0t] init_done seen after %0d status reads, %0.1f us after the release", $realtime,
           polls, ($realtime - t0) / 1.0e6);
  regs_configure();
  wait_port_idle(1);
  drain(20_000);
  expect_ports("frame during the walk", walk_frame, all_line_ports() & ~(1 << 0));
  expect_same_bytes("frame during the walk", walk_frame);
  expect_ports("first frame after the walk", first, all_line_ports() & ~(1 << 1));
  expect_same_bytes("first frame after the walk", first);
  wait_idle_buffer("after the core reset");
  final_checks(0);
  core_finish("");
endtask

// from random initial state, no corrected or uncorrectable event after the walk
task automatic test_random_init_walk();
  int line_cycles = 0;
  realtime first_line = 0;
  entry_t e;
  int reads = 0;
  int bad_records = 0;
  max_cycles = core_cycles + 400_000;
  if (!$test$plusargs("verilator+rand+reset+2"))
    sb.fail("the run did not start from random initial state (+verilator+rand+reset+2)");
  if (fault_line[FaultCorrected] || fault_line[FaultUncorrectable])
    sb.fail($sformatf("fault lines 0x%02h high after the walk", fault_line));
  fault_watch = 1;
  fault_monitor();
  fork
    forever begin
      @(posedge clk_core);
      if (fault_line[FaultCorrected] || fault_line[FaultUncorrectable]) begin
        if (line_cycles == 0) first_line = $realtime;
        line_cycles++;
      end
    end
  join_none
  core_setup();

  // traffic, then idle time
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  learn_stations(4);
  stop_traffic = 0;
  traffic((1 << NumLine) - 1, $realtime + 40_000_000.0);
  wait (traffic_running == 0);
  drain(60_000);
  wait_ns(20_000);

  // table entries that no frame has written
  for (int i = 0; i < 256; i++) begin
    tbl_read(TblFwd, 0, i, e);
    reads++;
  end
  for (int i = 0; i < 64; i++) begin
    tbl_read(TblFwd, 1, i * 61, e);
    tbl_read(TblFwd, 2, i, e);
    tbl_read(TblStreamId, 0, i * 16, e);
    reads += 3;
  end
  safety_status(e);
  reads++;
  if (e[68:64] != 0 || e[15:0] != 0)
    sb.fail($sformatf("safety status: lines 0x%02h, %0d records lost", e[68:64], e[15:0]));
  wait_ns(1_000);

  foreach (fault_seen[i])
    if (fault_seen[i].fault_class inside {FaultCorrected, FaultUncorrectable}) begin
      bad_records++;
      if (bad_records <= 5)
        sb.fail($sformatf("fault record class %0d unit %0d index 0x%04h", fault_seen[i].fault_class,
                          fault_seen[i].unit, fault_seen[i].index));
    end
  if (line_cycles != 0)
    sb.fail($sformatf("corrected or uncorrectable line high for %0d cycles from %0t", line_cycles,
                      first_line));
  final_checks();
  regs_check_counters();
  regs_check_no_loss();
  core_finish($sformatf(", %0d table reads, %0d fault records, %0d of them corrected or uncorrectable",
                        reads, fault_seen.size(), bad_records));
endtask

// port faults: a link loss with queued copies raises a stream fault of the port unit with the
// port number as index, a link loss with empty queues raises none
task automatic test_port_fault();
  int down = NumXg + 1;
  int idle = 3;
  int others = all_line_ports() & ~1;
  bytes_t f[$];
  realtime t_down;
  longint c_down;
  int cycles, high, sent_before;
  longint line_cycles;
  string figures;
  max_cycles = core_cycles + 200_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();
  taps_keep(1);
  if (fault_line != 0) sb.fail($sformatf("fault lines 0b%05b after reset", fault_line));

  // link loss of an idle port
  xg_link_up[idle] = 0;
  tsn_dpi_set_link(idle, 0);
  repeat (100) begin
    @(posedge clk_core);
    if (fault_line != 0) high++;
  end
  if (high != 0 || fault_seen.size() != 0)
    sb.fail($sformatf("link loss of idle port %0d: lines high for %0d cycles, %0d records", idle,
                      high, fault_seen.size()));
  xg_link_up[idle] = 1;
  tsn_dpi_set_link(idle, 1);
  wait_ns(1_000);

  // link loss while eight frames wait for the port, about one of them sent
  set_limits(2048, 4096, Cfg.num_cells - 40, 16);
  for (int k = 0; k < 8; k++) begin
    f.push_back(make_frame(0, 2, 0, 600));
    send_frame(0, f[k]);
  end
  @(negedge clk_core);
  t_down = $realtime;
  c_down = core_cycles;
  g_link_up[down-NumXg] = 0;
  tsn_dpi_release_port(down);
  tsn_dpi_set_link(down, 0);
  sb.err_ok_from[down] = t_down - 20_000_000.0;
  sb.err_ok_to[down] = t_down + 1_000_000.0;
  wait_line(FaultStream, 200, cycles);
  line_cycles = core_cycles - c_down;
  if (!fault_line[FaultStream])
    sb.fail($sformatf("no stream fault line after the link of port %0d went down with queued copies",
                      down));
  else if (line_cycles > 64)
    sb.fail($sformatf("stream fault line rose %0d cycles after the link loss", line_cycles));
  repeat (20) @(posedge clk_core);
  if (fault_seen.size() != 1)
    sb.fail($sformatf("%0d fault records after one link loss", fault_seen.size()));
  else if (fault_seen[0].fault_class != FaultStream || fault_seen[0].unit != UnitPort ||
           fault_seen[0].index != 16'(down))
    sb.fail($sformatf("record class %0d unit %0d index %0d, expected %0d %0d %0d",
                      fault_seen[0].fault_class, fault_seen[0].unit, fault_seen[0].index,
                      FaultStream, UnitPort, down));
  if (fault_line != (1 << FaultStream))
    sb.fail($sformatf("fault lines 0b%05b after a link loss, expected only the stream line",
                      fault_line));
  figures = $sformatf(", stream line %0d cycles after the link loss, %0d records", line_cycles,
                      fault_seen.size());

  // the acknowledge clears the line, and nothing follows while the port stays down
  @(negedge clk_core);
  fault_ack[FaultStream] = 1;
  @(negedge clk_core);
  fault_ack[FaultStream] = 0;
  @(negedge clk_core);
  if (fault_line[FaultStream]) sb.fail("stream line still high after its acknowledge");
  drain(100_000);
  sent_before = 0;
  foreach (start_tap[down].frames[i]) if (start_tap[down].frames[i].t_start < t_down) sent_before++;
  if (sent_before >= 8) sb.fail("the port had sent every frame before its link went down, the case is void");
  foreach (f[k]) expect_ports_except($sformatf("frame %0d", k), f[k], others & ~(1 << down), down);
  wait_idle_buffer("after the link went down");
  if (fault_seen.size() != 1 || fault_line != 0)
    sb.fail($sformatf("%0d records and lines 0b%05b after the drain, expected 1 and none",
                      fault_seen.size(), fault_line));

  // back up without a fault
  g_link_up[down-NumXg] = 1;
  tsn_dpi_set_link(down, 1);
  wait_ns(2_000);
  if (fault_seen.size() != 1 || fault_line != 0)
    sb.fail($sformatf("%0d records and lines 0b%05b after the link came back", fault_seen.size(),
                      fault_line));
  set_limits(2048, 4096, total_limit_reset(), 16);
  final_checks();
  core_finish(figures);
endtask

task automatic run_reset_test(string name);
  case (name)
    "tx_reset_midframe": test_tx_reset_midframe();
    "rx_reset_count": test_rx_reset_count();
    "reset_pulses": test_reset_pulses();
    "first_access": test_first_access();
    "random_init_walk": test_random_init_walk();
    "port_fault": test_port_fault();
    default: run_test(name);
  endcase
endtask
