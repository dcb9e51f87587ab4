// throughput tests of tb_top, selected by +test=NAME through run_rate_test

task automatic rate_taps_install();
  for (int p = 0; p < NumXg; p++) begin
    egress_tap[p] = new(xg_tx_mon[p].sink, 800.0);
    ingress_tap[p] = new(xg_rx_mon[p].sink, 800.0);
    xg_tx_mon[p].sink = egress_tap[p];
    xg_rx_mon[p].sink = ingress_tap[p];
  end
  for (int p = 0; p < NumG; p++) begin
    egress_tap[NumXg+p] = new(g_tx_mon[p].sink, 8000.0);
    ingress_tap[NumXg+p] = new(g_rx_mon[p].sink, 8000.0);
    g_tx_mon[p].sink = egress_tap[NumXg+p];
    g_rx_mon[p].sink = ingress_tap[NumXg+p];
  end
endtask

function automatic void rate_taps_on(bit on);
  for (int p = 0; p < NumLine; p++) begin
    egress_tap[p].on = on;
    ingress_tap[p].on = on;
  end
endfunction

// back-to-back rate-matched bursts on every port of mask until stop_traffic
task automatic rate_traffic(int mask);
  for (int p = 0; p < NumLine; p++) begin
    automatic int port = p;
    if (!mask[port]) continue;
    traffic_running++;
    fork
      begin
        while (!stop_traffic) begin
          int n;
          n = tsn_dpi_rate_frame(port, dpi_buf);
          if (n == 0) break;
          send_frame(port, from_dpi(n), tsn_dpi_rate_idle(port));
        end
        traffic_running--;
      end
    join_none
  end
endtask

task automatic test_rate(int pattern, int mask, real default_us, real default_warm_us);
  real dur = run_ns > 0 ? run_ns : default_us * 1000.0;
  real warm_us;
  realtime w0, w1;
  real worst = 2.0;
  real sum = 0;
  int worst_port = -1;
  int ports = 0;
  if (!$value$plusargs("warm_us=%f", warm_us)) warm_us = default_warm_us;
  max_cycles = core_cycles + longint'((dur + warm_us * 1000.0 + 150_000.0) / 1.875);
  learn_stations(1, mask);
  rate_taps_install();
  tsn_dpi_rate_init(seed, pattern, mask);
  stop_traffic = 0;
  rate_traffic(mask);
  wait_ns(warm_us * 1000.0);

  // measurement window, with frames recorded on both sides of it
  rate_taps_on(1);
  wait_ns(5_000);
  w0 = $realtime;
  start_window();
  #(dur * 1000.0);
  stop_window();
  w1 = $realtime;
  wait_ns(mask[NumXg] ? 20_000 : 5_000);
  rate_taps_on(0);

  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(100_000);
  final_checks();

  for (int p = 0; p < NumLine; p++) begin
    real egress, offered, waiting;
    if (!mask[p]) continue;
    egress = egress_tap[p].busy_ps(w0, w1) / (w1 - w0);
    offered = ingress_tap[p].busy_ps(w0, w1) / (w1 - w0);
    waiting = sb.wasted[p] * sb.byte_ps(p) / (w1 - w0);
    $display("  port %2d: egress %0.5f of line rate, offered %0.5f, idle with a frame waiting %0.5f",
             p, egress, offered, waiting);
    if (offered < 0.999)
      sb.fail($sformatf("port %0d offered %0.5f of line rate, the stimulus is not at line rate", p,
                        offered));
    if (egress < RateTarget)
      sb.fail($sformatf("port %0d egress utilization %0.5f below %0.3f", p, egress, RateTarget));
    if (egress < worst) begin
      worst = egress;
      worst_port = p;
    end
    sum += egress;
    ports++;
  end
  regs_check_counters();
  regs_check_no_loss();
  finish($sformatf(", window %0.1f us, egress utilization worst %0.5f (port %0d), mean %0.5f",
                   (w1 - w0) / 1.0e6, worst, worst_port, sum / ports));
endtask

// one multicast group for every pair of ports of one speed
task automatic rate_pair_groups();
  int group = 16;
  for (int id = 0; id < 128; id++) begin
    int mask = tsn_dpi_rate_pair_mask(id);
    longint da = 48'h01_00_5E_00_00_00 | longint'(id);
    if (mask == 0) continue;
    mcast_write(da, 0, mask, group);
    void'(tsn_dpi_fdb_static(da, 0, mask));
    group++;
  end
endtask

// MAC merge on every line port; a refusal is reported and the traffic runs on
task automatic rate_preemption_on();
  bit ok = 1;
  core_setup();
  merge_attach();
  for (int p = 0; p < NumLine; p++) begin
    bit written;
    regs_merge_configure(p, 1, 1, 10, 0, PreemptableClasses, written);
    ok &= written;
  end
  if (!ok) sb.fail("MAC merge configuration refused, preemption is not built");
endtask

// 10G and 1G ports crossing in both directions, a quarter of the streams replicated, a quarter of
// the frames express
task automatic test_rate_mixed(real default_us, real default_warm_us);
  real dur = run_ns > 0 ? run_ns : default_us * 1000.0;
  real warm_us;
  realtime w0, w1;
  real worst = 2.0;
  real sum = 0;
  real idle_waiting = 0;
  int worst_port = -1;
  int mask = (1 << NumLine) - 1;
  int plan_errors = tsn_dpi_rate_mixed_check();
  if (!$value$plusargs("warm_us=%f", warm_us)) warm_us = default_warm_us;
  max_cycles = core_cycles + longint'((dur + warm_us * 1000.0 + 200_000.0) / 1.875);
  if (plan_errors != 0)
    sb.fail($sformatf("mixed traffic plan: %0d roles off their line rate", plan_errors));
  rate_preemption_on();
  learn_stations(1, mask);
  rate_pair_groups();
  rate_taps_install();
  tsn_dpi_rate_init(seed, PatMixed, mask);
  stop_traffic = 0;
  rate_traffic(mask);
  wait_ns(warm_us * 1000.0);

  rate_taps_on(1);
  wait_ns(5_000);
  w0 = $realtime;
  start_window();
  #(dur * 1000.0);
  stop_window();
  w1 = $realtime;
  wait_ns(20_000);
  rate_taps_on(0);

  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(150_000);
  final_checks();
  merge_protocol_checks();

  // sources idle by plan, so only the egress side is held to the line rate
  for (int p = 0; p < NumLine; p++) begin
    real egress = egress_tap[p].busy_ps(w0, w1) / (w1 - w0);
    real offered = ingress_tap[p].busy_ps(w0, w1) / (w1 - w0);
    real waiting = sb.wasted[p] * sb.byte_ps(p) / (w1 - w0);
    $display("  port %2d: egress %0.5f of line rate, ingress %0.5f, idle with a frame waiting %0.5f",
             p, egress, offered, waiting);
    if (egress < RateTarget)
      sb.fail($sformatf("port %0d egress utilization %0.5f below %0.3f", p, egress, RateTarget));
    if (egress < worst) begin
      worst = egress;
      worst_port = p;
    end
    if (waiting > idle_waiting) idle_waiting = waiting;
    sum += egress;
  end
  regs_check_counters();
  regs_check_no_loss();
  core_finish($sformatf(", window %0.1f us, egress utilization worst %0.5f (port %0d), mean %0.5f, idle with a frame waiting at most %0.5f",
                   (w1 - w0) / 1.0e6, worst, worst_port, sum / NumLine, idle_waiting));
endtask

// 64-byte probes from port 0 to port 1 while the other line ports carry uniform traffic and the
// host port is loaded both ways: host frames to port 0 and port 1 traffic to the host
task automatic test_latency_host_load();
  real idle_max, load_max, load_mean;
  int probes = 30;
  bit host_busy = 1;
  max_cycles = core_cycles + 300_000;
  tsn_dpi_gen_exclude(32'h3);
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  host_on();
  learn_stations(4);
  host_learn();
  drain(5_000);
  sb.lat_in = 0;
  sb.lat_out = 1;
  sb.lat_max = 0;
  sb.lat_sum = 0;
  sb.lat_count = 0;
  for (int k = 0; k < 10; k++) begin
    send_on(0, from_dpi(tsn_dpi_gen_directed(0, 0, 1, 64, 0, 0, 0, dpi_buf)));
    wait_ns(700 + rand_below(300));
  end
  drain(10_000);
  idle_max = sb.lat_max;
  if (sb.lat_count != 10) sb.fail($sformatf("%0d idle latency samples, 10 sent", sb.lat_count));
  sb.lat_max = 0;
  sb.lat_sum = 0;
  sb.lat_count = 0;

  traffic(((1 << NumLine) - 1) & ~3, $realtime + 60_000_000.0);
  fork
    // host to port 0 just below its line rate, so its egress never fills
    while (host_busy) begin
      int n = 60 + rand_below(1400);
      host_send(host_payload(HostPort, 0, 0, n), '0);
      wait_ns(real'(n + 24) * 0.85);
    end
    // port 1 to the host back to back
    while (host_busy) send_on(1, from_dpi(tsn_dpi_gen_directed(1, 0, HostPort,
                                                               random_between(64, 1522), 0, 0, 0,
                                                               dpi_buf)));
    begin
      wait_ns(10_000);
      for (int k = 0; k < probes; k++) begin
        send_on(0, from_dpi(tsn_dpi_gen_directed(0, 0, 1, 64, 0, 0, 0, dpi_buf)));
        wait_ns(1_000 + rand_below(500));
      end
      host_busy = 0;
    end
  join
  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(60_000);
  load_max = sb.lat_max;
  load_mean = sb.lat_count > 0 ? sb.lat_sum / sb.lat_count : 0;
  if (sb.lat_count != probes)
    sb.fail($sformatf("%0d loaded latency samples, %0d sent", sb.lat_count, probes));
  if (idle_max > 400.0) sb.fail($sformatf("idle latency %0.1f ns above 400 ns", idle_max));
  if (load_max > 400.0) sb.fail($sformatf("loaded latency %0.1f ns above 400 ns", load_max));
  if (sb.tx_frames[HostPort] == 0) sb.fail("no frame reached the host port");
  final_checks();
  host_checks();
  core_finish($sformatf(", latency idle max %0.1f ns, with the host port loaded max %0.1f mean %0.1f ns, %0d host frames in, %0d out",
                   idle_max, load_max, load_mean, host_sent, sb.tx_frames[HostPort]));
endtask

task automatic run_rate_test(string name);
  case (name)
    "all_ports_uniform": test_rate(PatUniform, (1 << NumLine) - 1, 150.0, 20.0);
    "all_ports_hotspot": test_rate(PatHotspot, (1 << NumLine) - 1, 150.0, 20.0);
    "gig_ports": test_rate(PatUniform, ((1 << NumG) - 1) << NumXg, 250.0, 60.0);
    "all_ports_mixed": test_rate_mixed(150.0, 40.0);
    "latency_host_load": test_latency_host_load();
    default: run_reset_test(name);
  endcase
endtask
