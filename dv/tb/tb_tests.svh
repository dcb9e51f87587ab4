// tests of tb_top, selected by +test=NAME

task automatic test_smoke_10g();
  int lengths[$] = '{64, 65, 127, 128, 129, 256, 511, 1000, 1500, 1518, 1522};
  max_cycles = core_cycles + 300_000;
  learn_stations(1, 'b11);
  fork
    for (int k = 0; k < 20; k++) begin
      int len;
      int n;
      len = k < lengths.size() ? lengths[k] : 64 + rand_below(1459);
      n = tsn_dpi_gen_directed(0, 0, 1, len, 0, 0, 0, dpi_buf);
      send_on(0, from_dpi(n));
    end
    for (int k = 0; k < 20; k++) begin
      int n;
      n = tsn_dpi_gen_directed(1, 0, 0, 64 + rand_below(1459), 0, 0, 0, dpi_buf);
      send_on(1, from_dpi(n));
    end
  join
  drain(20_000);
  final_checks();
  regs_check_counters();
  finish($sformatf(", latency of 64-byte frames max %0.1f ns", sb.lat_max));
endtask

task automatic test_bad_frames();
  int ports[2] = '{0, NumXg};
  int kinds = 9;
  max_cycles = core_cycles + 300_000;
  regs_abandon_allowed[0] = 1;  // the endless frame of kind 4
  learn_stations(1);
  for (int i = 0; i < 2; i++) begin
    automatic int port = ports[i];
    senders++;
    fork
      begin
      for (int k = 0; k < kinds; k++) begin
        line_opts_t o;
        bytes_t b;
        int n;
        o = default_opts();
        // a good frame between the bad ones
        n = tsn_dpi_gen_directed(port, 0, port + 1, 64 + rand_below(1459), 0, 0, 0, dpi_buf);
        send_on(port, from_dpi(n));
        case (k)
          0: begin  // bad fcs
            n = tsn_dpi_gen_directed(port, 0, port + 1, 200, 0, 0, 0, dpi_buf);
            dpi_buf[n-1] ^= 8'h5A;
          end
          1: begin  // runt with a good fcs
            n = tsn_dpi_gen_directed(port, 0, port + 1, 40, 0, 0, 0, dpi_buf);
          end
          2: begin  // 1523 bytes
            n = tsn_dpi_gen_directed(port, 0, port + 1, 1523, 0, 0, 0, dpi_buf);
          end
          3: begin  // oversize 2000 with a good fcs
            n = tsn_dpi_gen_directed(port, 0, port + 1, 2000, 0, 0, 0, dpi_buf);
          end
          4: begin  // endless: the next frame starts without a terminate on XGMII
            n = tsn_dpi_gen_directed(port, 0, port + 1, 6000, 0, 0, 0, dpi_buf);
            o.no_terminate = port < NumXg;
          end
          5: begin  // error character or rx_er
            n = tsn_dpi_gen_directed(port, 0, port + 1, 300, 0, 0, 0, dpi_buf);
            o.error_at = 100;
          end
          6: begin  // other control character (XGMII), rx_er on the last byte (GMII)
            n = tsn_dpi_gen_directed(port, 0, port + 1, 300, 0, 0, 0, dpi_buf);
            if (port < NumXg) o.control_at = 250;
            else o.error_at = 299;
          end
          7: begin  // bad preamble (XGMII), bad fcs at 64 bytes (GMII)
            n = tsn_dpi_gen_directed(port, 0, port + 1, 64, 0, 0, 0, dpi_buf);
            if (port < NumXg) o.bad_preamble = 1;
            else dpi_buf[10] ^= 8'h01;
          end
          default: begin  // bad sfd on XGMII, runt of 63 on GMII
            n = tsn_dpi_gen_directed(port, 0, port + 1, 63, 0, 0, 0, dpi_buf);
            if (port < NumXg) begin
              o.bad_sfd = 1;
              n = tsn_dpi_gen_directed(port, 0, port + 1, 100, 0, 0, 0, dpi_buf);
            end
          end
        endcase
        b = from_dpi(n);
        send_on(port, b, o);
      end
      begin
        int n;
        n = tsn_dpi_gen_directed(port, 0, port + 1, 64, 0, 0, 0, dpi_buf);
        send_on(port, from_dpi(n));
      end
      wait_port_idle(port);
      senders--;
      end
    join_none
  end
  wait (senders == 0);
  drain(30_000);
  final_checks();
  regs_check_counters();
  regs_check_no_loss();
  finish("");
endtask

// receive reset in mid-frame, then a start in the first cycle after the reset ends
task automatic rx_reset_one(int port);
  realtime t0;
  int n;
  line_opts_t o = default_opts();
  bytes_t b;
  // poll, because a wait on a class member is evaluated before the objects exist
  if (port < NumXg) while (xg_drv[port].chars.size() <= 200) @(posedge xg_rx_clk[port]);
  else while (g_drv[port-NumXg].chars.size() <= 200) @(posedge g_rx_clk[port-NumXg]);
  wait_ns(port < NumXg ? 40 : 300);
  pause_port[port] = 1;
  t0 = $realtime;
  if (port < NumXg) xg_rx_rst_n[port] = 0;
  else g_rx_rst_n[port-NumXg] = 0;
  sb.rx_reset_from[port] = t0;
  sb.rx_reset_to[port] = 0;
  tsn_dpi_release_ingress(port, (t0 - 300_000.0) / 1000.0, t0 / 1000.0);
  wait_ns(300);
  wait_port_idle(port);
  n = tsn_dpi_gen_frame(port, dpi_buf);
  b = from_dpi(n);
  // the reset ends inside the block two receive clock edges after the pin is released, and the
  // start is placed in the first cycle after that
  if (port < NumXg) begin
    @(posedge xg_rx_clk[port]);
    #1 xg_rx_rst_n[port] = 1;
    repeat (2) @(posedge xg_rx_clk[port]);
    @(negedge xg_rx_clk[port]);
    xg_drv[port].queue_frame(b, o);
  end else begin
    @(posedge g_rx_clk[port-NumXg]);
    #1 g_rx_rst_n[port-NumXg] = 1;
    repeat (2) @(posedge g_rx_clk[port-NumXg]);
    @(negedge g_rx_clk[port-NumXg]);
    g_drv[port-NumXg].queue_frame(b, o);
  end
  sb.rx_reset_to[port] = $realtime;
  $display("[%0t] receive reset of port %0d from %0t", $realtime, port, t0);
  pause_port[port] = 0;
endtask

// transmit reset in mid-frame; the port is down and its queued copies are released
task automatic tx_reset_one(int port);
  realtime t0;
  if (port < NumXg) while (!xg_tx_mon[port].in_frame) @(posedge xg_tx_clk[port]);
  else while (!g_tx_mon[port-NumXg].in_frame) @(posedge g_tx_clk[port-NumXg]);
  wait_ns(port < NumXg ? 30 : 200);
  t0 = $realtime;
  if (port < NumXg) xg_tx_rst_n[port] = 0;
  else g_tx_rst_n[port-NumXg] = 0;
  tsn_dpi_forbid_port(port);
  tsn_dpi_set_link(port, 0);
  sb.err_ok_from[port] = t0 - 20_000_000.0;
  sb.err_ok_to[port] = t0;
  wait_ns(300);
  if (port < NumXg) begin
    @(posedge xg_tx_clk[port]);
    #1 xg_tx_rst_n[port] = 1;
  end else begin
    @(posedge g_tx_clk[port-NumXg]);
    #1 g_tx_rst_n[port-NumXg] = 1;
  end
  tsn_dpi_set_link(port, 1);
  $display("[%0t] transmit reset of port %0d from %0t", $realtime, port, t0);
endtask

task automatic test_reset_domain(int which);
  realtime t_end;
  int rx_ports[2] = '{2, NumXg + 1};
  int tx_ports[2] = '{3, NumXg + 2};
  max_cycles = core_cycles + 200_000;
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  learn_stations(4);
  t_end = $realtime + 1.0e9;
  traffic((1 << NumLine) - 1, t_end);
  wait_ns(10_000);
  case (which)
    0: begin
      rx_reset_one(rx_ports[0]);
      wait_ns(5_000);
      rx_reset_one(rx_ports[1]);
    end
    1: begin
      tx_reset_one(tx_ports[0]);
      wait_ns(5_000);
      tx_reset_one(tx_ports[1]);
    end
    default: core_reset_mid_traffic();
  endcase
  wait_ns(15_000);
  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(60_000);
  final_checks(which == 0);
  regs_check_no_loss(which + 1);
  finish($sformatf(", %0d frames forbidden by the reset, %0d optional", sb.forbidden_rx,
                   sb.optional_rx));
endtask

task automatic core_reset_mid_traffic();
  realtime t0;
  bit [31:0] value;
  bit [1:0] resp;
  while (!xg_tx_mon[0].in_frame) @(posedge xg_tx_clk[0]);
  wait_ns(30);
  for (int p = 0; p < NumLine; p++) pause_port[p] = 1;
  t0 = $realtime;

  // A frame from before the reset can still end whole on a port up to tail_edges transmit edges
  // later. The model starts its new epoch at once, and the tail sink of each port accepts such a
  // frame as stale.
  core_reset_tails(t0);
  rst_core_n = 0;
  tsn_dpi_core_reset();
  foreach (sb.rx_passed_bytes[p]) sb.rx_passed_bytes[p] = 0;
  sb.core_reset_from = t0;
  sb.core_reset_to = 0;
  sb.core_accept_from = t0 + 1.0e12;
  for (int p = 0; p < NumLine; p++) begin
    sb.err_ok_from[p] = t0 - 20_000_000.0;
    sb.err_ok_to[p] = t0 + 1_000_000.0;
  end
  wait_ns(200);
  @(posedge clk_core);
  regs_check_reset_outputs();
  #1 rst_core_n = 1;
  sb.core_reset_to = $realtime;
  // an access in the first cycle after the reset
  regs_first_access();
  regs_wait_ready();
  regs_configure();
  for (int p = 0; p < NumLine; p++) wait_port_idle(p);
  wait_ns(2_000);
  sb.core_accept_from = $realtime;
  $display("[%0t] core reset from %0t, traffic resumes", $realtime, t0);
  learn_stations(4);
  for (int p = 0; p < NumLine; p++) pause_port[p] = 0;
endtask

task automatic test_phase_sweep();
  int rounds = 6;
  max_cycles = core_cycles + 400_000;
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  learn_stations(4);
  for (int r = 0; r < rounds; r++) begin
    for (int k = 1; k < NumClocks; k++)
      clock_shift[k] = rand_below((k <= NumXg || (k > NumLine && k <= NumLine + NumXg)) ? XgPs : GPs);
    wait_ns(100);
    stop_traffic = 0;
    traffic((1 << NumLine) - 1, $realtime + 8_000_000.0);
    wait (traffic_running == 0);
    // frames still queued in the drivers reach the model only when their last byte is in
    for (int p = 0; p < NumLine; p++) wait_port_idle(p);
    // the 1G ports are the slowest egress: their backlog of flooded and uniform traffic takes up
    // to about 48 us of wire time
    drain(80_000);
    if (tsn_dpi_pending_all() > 0) break;
  end
  final_checks();
  regs_check_counters();
  finish($sformatf(", %0d phase settings", rounds));
endtask

task automatic test_latency();
  real idle_max, idle_mean, load_max, load_mean;
  max_cycles = core_cycles + 300_000;
  tsn_dpi_gen_exclude(32'h3);
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  // every background station is learned, so no background frame floods onto the probe's egress
  learn_stations(4);
  sb.lat_in = 0;
  sb.lat_out = 1;
  sb.lat_max = 0;
  sb.lat_sum = 0;
  sb.lat_count = 0;
  for (int k = 0; k < 20; k++) begin
    int n;
    n = tsn_dpi_gen_directed(0, 0, 1, 64, 0, 0, 0, dpi_buf);
    send_on(0, from_dpi(n));
    wait_ns(700 + rand_below(300));
  end
  drain(10_000);
  idle_max = sb.lat_max;
  idle_mean = sb.lat_count > 0 ? sb.lat_sum / sb.lat_count : 0;
  if (sb.lat_count != 20) sb.fail($sformatf("%0d latency samples, 20 sent", sb.lat_count));
  sb.lat_max = 0;
  sb.lat_sum = 0;
  sb.lat_count = 0;
  traffic(((1 << NumLine) - 1) & ~3, $realtime + 60_000_000.0);
  wait_ns(10_000);
  for (int k = 0; k < 30; k++) begin
    int n;
    n = tsn_dpi_gen_directed(0, 0, 1, 64, 0, 0, 0, dpi_buf);
    send_on(0, from_dpi(n));
    wait_ns(1_000 + rand_below(500));
  end
  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(40_000);
  load_max = sb.lat_max;
  load_mean = sb.lat_count > 0 ? sb.lat_sum / sb.lat_count : 0;
  if (sb.lat_count != 30) sb.fail($sformatf("%0d loaded latency samples, 30 sent", sb.lat_count));
  if (idle_max > 400.0) sb.fail($sformatf("idle latency %0.1f ns above 400 ns", idle_max));
  if (load_max > 400.0) sb.fail($sformatf("loaded latency %0.1f ns above 400 ns", load_max));
  final_checks();
  finish($sformatf(", latency idle max %0.1f mean %0.1f ns, loaded max %0.1f mean %0.1f ns",
                   idle_max, idle_mean, load_max, load_mean));
endtask

task automatic test_pcap_cases();
  string cases_dir;
  string line;
  string file_name;
  int fd, port, count, rc, total;
  max_cycles = core_cycles + 300_000;
  if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
  fd = $fopen({cases_dir, "/cases.txt"}, "r");
  if (fd == 0) begin
    sb.fail({"no case list in ", cases_dir});
    return;
  end
  for (int p = 0; p <= NumLine; p++) begin
    string base;
    base = $sformatf("%s/egress_p%02d", out_dir, p);
    if (p == HostPort && host_enable == 0) continue;
    sb.pcap[p] = tsn_dpi_pcap_open_write({base, ".pcap"});
    sb.expect_fd[p] = $fopen({base, ".expect"}, "w");
    if (sb.pcap[p] < 0 || sb.expect_fd[p] == 0) sb.fail({"cannot write ", base});
  end
  sb.capture_on = 1;
  while ($fgets(line, fd) > 0) begin
    int h;
    if ($sscanf(line, "%s %d %d", file_name, port, count) != 3) continue;
    h = tsn_dpi_pcap_open_read({cases_dir, "/", file_name});
    if (h < 0) begin
      sb.fail({"cannot read ", file_name});
      continue;
    end
    for (int k = 0; k < count; k++) begin
      int n;
      n = tsn_dpi_pcap_next(h, dpi_buf);
      if (n <= 0) begin
        sb.fail($sformatf("%s has %0d frames, %0d listed", file_name, k, count));
        break;
      end
      while (n < 60) dpi_buf[n++] = 0;
      tsn_dpi_fcs_append(dpi_buf, n);
      send_on(port, from_dpi(n + 4));
      total++;
    end
    tsn_dpi_pcap_close(h);
    wait_port_idle(port);
    wait_ns(1_500);
  end
  $fclose(fd);
  drain(20_000);
  final_checks();
  for (int p = 0; p <= NumLine; p++) begin
    if (sb.pcap[p] >= 0) tsn_dpi_pcap_close(sb.pcap[p]);
    if (sb.expect_fd[p] != 0) $fclose(sb.expect_fd[p]);
    sb.pcap[p] = -1;
    sb.expect_fd[p] = 0;
  end
  rc = $system($sformatf("python3 dv/scripts/check_capture.py %s --min-frames %0d > %s/check_capture.log 2>&1",
                         out_dir, total, out_dir));
  if (rc != 0) sb.fail($sformatf("check_capture.py failed (%0d), see %s/check_capture.log", rc, out_dir));
  finish($sformatf(", %0d case frames, tshark check %s", total, rc == 0 ? "passed" : "failed"));
endtask

task automatic run_test(string name);
  case (name)
    "smoke_10g": test_smoke_10g();
    "bad_frames": test_bad_frames();
    "reset_rx": test_reset_domain(0);
    "reset_tx": test_reset_domain(1);
    "reset_core": test_reset_domain(2);
    "phase_sweep": test_phase_sweep();
    "latency": test_latency();
    "pcap_cases": test_pcap_cases();
    "preempt_gate_close_gig": test_preempt_gate_close_gig();
    "preempt_gate_close_10g": test_preempt_gate_close_10g();
    default: begin
      bit handled;
      run_regress_test(name, handled);
      if (!handled) run_wire_test(name, handled);
      if (!handled) run_corner_test(name, handled);
      if (!handled) run_core_test(name);
    end
  endcase
endtask
