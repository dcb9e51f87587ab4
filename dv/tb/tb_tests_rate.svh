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
          send_on(port, from_dpi(n));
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

task automatic run_rate_test(string name);
  case (name)
    "all_ports_uniform": test_rate(PatUniform, (1 << NumLine) - 1, 150.0, 20.0);
    "all_ports_hotspot": test_rate(PatHotspot, (1 << NumLine) - 1, 150.0, 20.0);
    "gig_ports": test_rate(PatUniform, ((1 << NumG) - 1) << NumXg, 250.0, 60.0);
    default: run_reset_test(name);
  endcase
endtask
