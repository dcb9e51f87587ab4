// host port: table port 11 and the sideband bits
localparam int HostTblRecord = 0;
localparam int HostTblCounter = 1;
localparam int HostCntRxFrames = 0;
localparam int HostCntRunts = 1;
localparam int HostCntCut = 2;
localparam int HostCntDiscarded = 3;
localparam int HostCntTxFrames = 5;
localparam int HostCntTxStall = 7;
localparam int HostCntRecords = 11;
localparam int HostCntRecordsLost = 12;
localparam int HostUserDirect = 15;
localparam int HostUserTs = 16;
localparam int HostTblTime = 5;

axis_user_check host_check;
int host_sent;
int host_runts;
int host_cut;
int host_discarded;

// A forked process gets its own copy of a local variable that it only reads, so the flags shared
// with the host sender live here.
bit host_stop;
int host_running;
bit host_busy;

// the PTP clock against simulation time, read through the time table
task automatic host_ptp_offset();
  bit [127:0] e;
  bit ok;
  realtime t0;
  real ptp_ns;
  t0 = $realtime;
  regs_table_read(HostTblTime, 0, 0, e, ok);
  ptp_ns = real'(e[111:64]) * 1.0e9 + real'(e[63:32]);
  host_check.ptp_offset_ns = (t0 + $realtime) / 2000.0 - ptp_ns;
endtask

task automatic host_on();
  host_enable = 1;
  tsn_dpi_set_port(HostPort, 1, 1, 0, 1, 0);
  csr_write(CsrPortCtrl + 16'(4 * HostPort), csr_port_ctrl(1, 1, 0, 0, 1));
  if (host_check == null) begin
    host_check = new(host_sink.sink, host_sink);
    host_sink.sink = host_check;
    fork
      host_sink.run();
    join_none
  end
  host_ptp_offset();
endtask

// one frame from the host; the model sees it padded and with its FCS, as the switch stores it
task automatic host_send(bytes_t payload, bit [16:0] user, bit to_model = 1);
  tb_frame f = new();
  bytes_t full = payload;
  int n = payload.size();
  if (n > 1518) begin
    host_cut++;
    to_model = 0;
  end else begin
    host_sent++;
    if (n < 60) host_runts++;
  end
  while (full.size() < 60) full.push_back(8'h00);
  to_dpi(full);
  tsn_dpi_fcs_append(dpi_buf, full.size());
  f.data = from_dpi(full.size() + 4);
  f.port = HostPort;
  f.wire_len = f.data.size();
  // one frame at a time when a test sends from two processes
  while (host_busy) @(posedge clk_core);
  host_busy = 1;
  host_src.send(payload, 128'(user));
  host_busy = 0;
  f.t_start = host_src.offer_time;
  f.t_last = $realtime;
  // a frame first offered in a core reset is taken whole after it, and one offered before it is
  // discarded up to its tlast
  if (sb.core_reset_from > 0 && f.t_start >= sb.core_reset_from && f.t_start <= sb.core_reset_to)
    f.t_start = sb.core_reset_to + 1.0;
  else if (f.t_start < sb.core_reset_from && f.t_last > sb.core_reset_from) host_discarded++;
  if (to_model) sb.rx(HostPort, f);
endtask

task automatic host_learn();
  bytes_t b = from_dpi(tsn_dpi_gen_learn(HostPort, 0, dpi_buf));
  b = b[0:b.size()-5];
  host_send(b, '0);
endtask

// a generated frame cut or grown to n bytes without FCS
function automatic bytes_t host_payload(int src, int kind, int dst, int n);
  bytes_t b;
  int len = n + 4;
  if (len < 64) len = 64;
  if (len > 1522) len = 1522;
  b = from_dpi(tsn_dpi_gen_directed(src, kind, dst, len, 0, 0, 0, dpi_buf));
  while (b.size() > n) void'(b.pop_back());
  while (b.size() < n) b.push_back(8'($urandom));
  return b;
endfunction

function automatic int host_length();
  int pick = rand_below(100);
  if (pick < 15) return 14 + rand_below(46);
  if (pick < 25) return 1519 + rand_below(82);
  if (pick < 35) return 1400 + rand_below(119);
  return 60 + rand_below(500);
endfunction

task automatic host_counter(int index, output bit [31:0] value);
  bit [127:0] e;
  bit ok;
  regs_table_read(TblHost, HostTblCounter, index, e, ok);
  value = e[31:0];
endtask

task automatic host_expect_counter(int index, int want, string what);
  bit [31:0] value;
  host_counter(index, value);
  if (value != 32'(want)) sb.fail($sformatf("host %s counter %0d, expected %0d", what, value, want));
endtask

function automatic void host_checks();
  if (host_check.checked == 0 && host_sink.frames > 0) sb.fail("host sideband never checked");
  if (host_check.port_errors > 0 || host_check.time_errors > 0)
    sb.fail($sformatf("host sideband: %0d port and %0d time errors, first: %s",
                      host_check.port_errors, host_check.time_errors, host_check.first_error));
  if (host_sink.keep_violations > 0 || host_sink.stability_violations > 0 ||
      host_sink.user_violations > 0)
    sb.fail($sformatf("host stream: %0d keep, %0d stability, %0d sideband violations",
                      host_sink.keep_violations, host_sink.stability_violations,
                      host_sink.user_violations));
endfunction

// host frames of every length to learned stations, runts padded and long frames cut
task automatic test_host_to_line();
  int frames = 40;
  max_cycles = core_cycles + 400_000;
  host_on();
  learn_stations(1);
  host_learn();
  host_src.valid_percent = 70;
  for (int k = 0; k < frames; k++) begin
    int dst = k % 5 != 4 ? rand_below(NumXg) : NumXg + rand_below(NumG);
    int n = host_length();
    host_send(host_payload(HostPort, 0, dst, n), '0);
    // paced so that no queue reaches its admission limit
    wait_ns(real'(n > 1518 ? 0 : n) * (dst < NumXg ? 0.4 : 2.0));
  end
  drain(60_000);
  final_checks();
  host_checks();
  host_expect_counter(HostCntRxFrames, host_sent, "frames in");
  host_expect_counter(HostCntRunts, host_runts, "padded");
  host_expect_counter(HostCntCut, host_cut, "cut");
  finish($sformatf(", %0d host frames, %0d padded, %0d cut", host_sent, host_runts, host_cut));
endtask

// frames directed by the sideband mask go to those ports only, whatever their destination
task automatic test_host_directed();
  int tx_start[NumLine];
  int expected[NumLine];
  max_cycles = core_cycles + 400_000;
  host_on();
  learn_stations(1);
  // the learning broadcasts leave the 1G ports about 9 us after they are sent
  drain(20_000);
  for (int p = 0; p < NumLine; p++) tx_start[p] = sb.tx_frames[p];
  for (int k = 0; k < 16; k++) begin
    int mask = 0;
    int known = rand_below(NumLine);
    bit [16:0] user = '0;
    while (mask == 0) mask = rand_below(1 << NumLine) & 'hFFF;
    if (k % 4 == 0) mask = 1 << rand_below(NumLine);
    user[HostUserDirect] = 1'b1;
    user[14:3] = 12'(mask);
    for (int p = 0; p < NumLine; p++) if (mask[p]) expected[p]++;
    // the model floods an unknown destination, so the ports outside the mask are optional there
    tsn_dpi_set_optional_mask(((1 << NumLine) - 1) & ~mask);
    host_send(host_payload(HostPort, 1, known, 60 + rand_below(140)), user);
    // 960 core cycles, so every later frame is sent in the time step of a clock edge
    wait_ns(1_800);
  end
  drain(40_000);
  tsn_dpi_set_optional_mask(0);
  final_checks();
  host_checks();
  for (int p = 0; p < NumLine; p++)
    if (sb.tx_frames[p] - tx_start[p] != expected[p])
      sb.fail($sformatf("port %0d sent %0d directed frames, expected %0d", p,
                        sb.tx_frames[p] - tx_start[p], expected[p]));
  finish(", 16 directed host frames");
endtask

// line ports to the host: the sideband names the ingress port and its time
task automatic test_host_from_line();
  max_cycles = core_cycles + 600_000;
  host_on();
  learn_stations(1);
  host_learn();
  wait_ns(2_000);
  host_sink.ready_percent = 80;
  for (int p = 0; p < NumLine; p++) begin
    automatic int port = p;
    senders++;
    fork
      begin
        for (int k = 0; k < 4; k++) begin
          int n = tsn_dpi_gen_directed(port, 0, HostPort, 64 + rand_below(port < NumXg ? 1459 : 300),
                                       0, 0, 0, dpi_buf);
          send_on(port, from_dpi(n));
        end
        wait_port_idle(port);
        senders--;
      end
    join_none
  end
  wait (senders == 0);
  drain(60_000);
  final_checks();
  host_checks();
  if (host_check.checked < NumLine * 4)
    sb.fail($sformatf("host received %0d checked frames of %0d", host_check.checked, NumLine * 4));
  host_expect_counter(HostCntTxFrames, host_sink.frames, "frames out");
  finish($sformatf(", %0d frames to the host checked", host_check.checked));
endtask

// The frames a port sends, by model identity, once the scoreboard has matched them. A frame
// sent twice fails in the scoreboard and leaves no identity here.
class host_id_tap extends frame_sink;
  frame_sink inner;
  bit on;
  int from_port[int];

  function new(frame_sink inner);
    this.inner = inner;
  endfunction

  virtual function void put(tb_frame f);
    int id, in_port, tclass;
    real t_in;
    inner.put(f);
    if (!on) return;
    tsn_dpi_last_match(id, in_port, tclass, t_in);
    if (id >= 0) from_port[id] = in_port;
  endfunction
endclass

function automatic int host_tap_count(host_id_tap tap, int in_port);
  int n = 0;
  foreach (tap.from_port[id]) if (tap.from_port[id] == in_port) n++;
  return n;
endfunction

// a host that holds tready stalls only its own frames
task automatic test_host_backpressure();
  int line_during;
  int host_before;
  int from_xg;
  int from_g;
  bit [31:0] stalls;
  host_id_tap tap_xg = new(xg_tx_mon[1].sink);
  host_id_tap tap_g = new(g_tx_mon[1].sink);
  xg_tx_mon[1].sink = tap_xg;
  g_tx_mon[1].sink = tap_g;
  max_cycles = core_cycles + 800_000;
  host_on();
  learn_stations(1);
  host_learn();
  // the learning broadcasts leave the 1G ports about 9 us after they are sent
  drain(20_000);
  host_sink.ready_percent = 0;
  repeat (2) @(posedge clk_core);
  host_before = host_sink.frames;
  tap_xg.on = 1;
  tap_g.on = 1;
  fork
    for (int k = 0; k < 20; k++) begin
      int n = tsn_dpi_gen_directed(0, 0, HostPort, 64 + rand_below(500), 0, 0, 0, dpi_buf);
      send_on(0, from_dpi(n));
    end
    for (int k = 0; k < 30; k++) begin
      int n = tsn_dpi_gen_directed(2, 0, 1, 64 + rand_below(900), 0, 0, 0, dpi_buf);
      send_on(2, from_dpi(n));
    end
    for (int k = 0; k < 4; k++) begin
      int n = tsn_dpi_gen_directed(NumXg, 0, NumXg + 1, 64 + rand_below(500), 0, 0, 0, dpi_buf);
      send_on(NumXg, from_dpi(n));
    end
  join
  wait_port_idle(2);
  wait_port_idle(NumXg);
  wait_ns(8_000);
  tap_xg.on = 0;
  tap_g.on = 0;
  from_xg = host_tap_count(tap_xg, 2);
  from_g = host_tap_count(tap_g, NumXg);
  line_during = from_xg + from_g;
  if (from_xg != 30 || from_g != 4)
    sb.fail($sformatf(
            "%0d and %0d line frames delivered while the host held tready, expected 30 and 4",
            from_xg, from_g));
  if (host_sink.frames != host_before) sb.fail("host frames delivered while tready was low");
  host_sink.ready_percent = 30;
  drain(80_000);
  final_checks();
  host_checks();
  host_counter(HostCntTxStall, stalls);
  if (stalls == 0) sb.fail("no host transmit stall counted");
  finish($sformatf(", %0d line frames passed a held host port, %0d stall cycles", line_during,
                   stalls));
endtask

// a core reset with host traffic in both directions
task automatic test_host_reset();
  realtime end_time;
  // the table walk after the reset takes about 16,000 cycles, so 150,000 cycles end a hang early
  max_cycles = core_cycles + 150_000;
  host_on();
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  // the host sends to port 7 only, which the line traffic leaves alone
  tsn_dpi_gen_exclude(1 << 7);
  learn_stations(4);
  host_learn();
  host_sink.ready_percent = 70;
  // tvalid stays high inside a frame, so the reset finds the host between frames or holding a beat
  host_src.valid_percent = 100;
  end_time = $realtime + 1.0e9;
  traffic((1 << NumLine) - 1, end_time);
  fork
    begin
      host_running = 1;
      while (!host_stop) begin
        host_send(host_payload(HostPort, 0, 7, 60 + rand_below(1459)), '0);
        wait_ns(1_000);
      end
      host_running = 0;
    end
  join_none
  wait_ns(8_000);
  // the PTP clock restarts with the core, so sideband times are checked again once it is read
  host_check.time_from_ns = 1.0e18;
  core_reset_mid_traffic();
  host_on();
  host_check.time_from_ns = $realtime / 1000.0;
  host_learn();
  wait_ns(8_000);
  stop_traffic = 1;
  host_stop = 1;
  wait (traffic_running == 0 && host_running == 0);
  drain(80_000);
  final_checks(0);
  host_checks();
  host_expect_counter(HostCntDiscarded, host_discarded, "discarded after a reset");
  finish($sformatf(", %0d host frames, %0d discarded at the reset, %0d forbidden, %0d optional",
                   host_sent, host_discarded, sb.forbidden_rx, sb.optional_rx));
endtask

// egress timestamp records for the host frames that ask for one
task automatic test_host_ts_record();
  int frames = 9;
  int port = 3;
  int requested = 0;
  real sent_ns[$];
  real seen_ns[$];
  bit [127:0] e;
  bit ok;
  int records = 0;
  max_cycles = core_cycles + 600_000;
  host_on();
  learn_stations(1, 1 << port);
  for (int k = 0; k < frames; k++) begin
    bit [16:0] user = '0;
    int tx_count = sb.tx_frames[port];
    realtime t0 = $realtime;
    user[HostUserTs] = k % 3 != 1;
    host_send(host_payload(HostPort, 0, port, 60 + rand_below(400)), user);
    while (sb.tx_frames[port] == tx_count && $realtime < t0 + 50_000_000.0) @(posedge clk_core);
    if (user[HostUserTs]) begin
      requested++;
      sent_ns.push_back(t0 / 1000.0);
      seen_ns.push_back($realtime / 1000.0);
    end
  end
  drain(20_000);
  host_ptp_offset();
  for (int k = 0; k <= requested; k++) begin
    real ts_ns;
    regs_table_read(TblHost, HostTblRecord, 0, e, ok);
    if (!ok) break;
    if (!e[127]) break;
    records++;
    ts_ns = real'(e[79:32]) * 1.0e9 + real'(e[31:0]) + host_check.ptp_offset_ns;
    if (int'(e[88:85]) != port) sb.fail($sformatf("record %0d names port %0d", k, e[88:85]));
    if (k < requested && (ts_ns < sent_ns[k] - 300.0 || ts_ns > seen_ns[k] + 300.0))
      sb.fail($sformatf("record %0d time %0.1f ns outside %0.1f to %0.1f ns", k, ts_ns, sent_ns[k],
                        seen_ns[k]));
  end
  if (records != requested)
    sb.fail($sformatf("%0d timestamp records, %0d frames asked for one", records, requested));
  host_expect_counter(HostCntRecords, requested, "records");
  host_expect_counter(HostCntRecordsLost, 0, "records lost");
  final_checks();
  host_checks();
  finish($sformatf(", %0d records of %0d host frames", records, frames));
endtask

task automatic run_host_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "host_to_line": test_host_to_line();
    "host_directed": test_host_directed();
    "host_from_line": test_host_from_line();
    "host_backpressure": test_host_backpressure();
    "host_reset": test_host_reset();
    "host_ts_record": test_host_ts_record();
    default: handled = 1'b0;
  endcase
endtask
