// express frames that pass a preemptable frame waiting across a stop of preemption

typedef struct {
  real before_ns;
  real host_ns;
  real stop_ns;
  real after_ns;
} stop_tag_round_t;

realtime stop_tag_stopped[$];
realtime stop_tag_restarted[$];

// The status is read until it shows the change. A read that shows preemption stopped ends after
// the stop at the port, because the status is synchronized back from the port.
task automatic stop_tag_set(int egress, bit enable, real limit_ns);
  realtime limit = $realtime + limit_ns * 1000.0;
  int state;
  bit active;
  bit ok;
  regs_merge_configure(egress, enable, 1, 1, 0, 8'h01, ok);
  if (!ok) sb.fail($sformatf("port %0d: MAC merge configuration refused", egress));
  do regs_merge_status(egress, state, active, ok);
  while (ok && active != enable && $realtime < limit);
  if (active != enable)
    sb.fail($sformatf("port %0d: preemption %s active %0.0f ns after the write", egress,
                      enable ? "not" : "still", limit_ns));
endtask

// the first SMD-S on the egress among the starts from index from on
task automatic stop_tag_wait_smd_s(int egress, int from, real limit_ns);
  realtime limit = $realtime + limit_ns * 1000.0;
  while ($realtime < limit) begin
    for (int i = from; i < start_tap[egress].frames.size(); i++)
      if (smd_start_index(start_tap[egress].frames[i].sfd) >= 0) return;
    tx_edge(egress);
  end
endtask

// Preemption is set again only once a frame has left with SMD-S after the stop, so that the frame
// that waited across the stop starts while preemption is still stopped.
task automatic stop_tag_round(int egress, int line_source, int burst_sources[$],
                              stop_tag_round_t plan, int burst_min, int burst_max, real limit_ns);
  int from;
  wait_ns(plan.before_ns);

  foreach (burst_sources[i])
    repeat (2)
      queue_on(burst_sources[i], make_frame(burst_sources[i], 0, egress,
                                            random_between(burst_min, burst_max), 1, ExpressPcp));
  wait_ns(plan.host_ns);

  queue_on(line_source, make_frame(line_source, 0, egress, random_between(64, 400)));
  abandon_host_frame(egress, random_between(64, 200), 0);
  wait_ns(plan.stop_ns);

  stop_tag_set(egress, 0, limit_ns);
  stop_tag_stopped.push_back($realtime);
  $display("[%0t] preemption stopped on port %0d", $realtime, egress);
  from = start_tap[egress].frames.size();
  wait_ns(plan.after_ns);
  stop_tag_wait_smd_s(egress, from, limit_ns);

  stop_tag_restarted.push_back($realtime);
  stop_tag_set(egress, 1, limit_ns);
endtask

// A stop reaches the case when the first SMD-S after it is preceded by an express frame that
// started after it. Frames taken after the stop leave whole, so that SMD-S belongs to a frame that
// the MAC merge took before the stop.
function automatic int stop_tag_reached(int egress);
  int reached = 0;
  foreach (stop_tag_stopped[r]) begin
    realtime stopped = stop_tag_stopped[r];
    realtime first = stop_tag_restarted[r];
    int passed = 0;
    foreach (tx_tap[egress].frames[i]) begin
      tb_frame f = tx_tap[egress].frames[i];
      if (f.t_start > stopped && f.t_start < first && smd_start_index(f.sfd) >= 0)
        first = f.t_start;
    end
    if (first == stop_tag_restarted[r]) begin
      $display("stop %0d at %0.0f ns: no SMD-S before preemption was set again", r + 1,
               stopped / 1000.0);
      continue;
    end
    foreach (tx_tap[egress].frames[i]) begin
      tb_frame f = tx_tap[egress].frames[i];
      if (f.t_start > stopped && f.t_start < first && release_class_of(f) == ExpressPcp) passed++;
    end
    $display("stop %0d at %0.0f ns: SMD-S at %0.0f ns, %0d express frames started between",
             r + 1, stopped / 1000.0, first / 1000.0, passed);
    if (passed > 0) reached++;
  end
  return reached;
endfunction

// Class 0 is preemptable and every gate is open. Each round queues a burst of express frames,
// then a class-0 host frame with a timestamp request and a class-0 line frame, and stops
// preemption while the burst is still on the line.
task automatic preempt_stop_tag(int egress, int line_sources[$], int burst_sources[$], int rounds,
                                int scale, real gbps, real host_gap_ns, int burst_min,
                                int burst_max);
  stop_tag_round_t plan[$];
  real total_ns = 0;
  real limit_ns = 10_000.0 * scale;
  int mask = 1 << egress;
  int records;
  int misses;
  int reached;
  real low;
  real high;
  realtime end_at;
  entry_t clock;
  longint cycle_read;
  bit ok;

  foreach (line_sources[i]) mask |= 1 << line_sources[i];
  foreach (burst_sources[i]) mask |= 1 << burst_sources[i];
  core_setup();
  fork
    table_handshake_watch();
  join_none
  host_on();
  learn_stations(1, mask);
  merge_attach();
  stop_tag_set(egress, 1, limit_ns);
  clock_read(clock_map_ptp, cycle_read, clock);
  clock_map_sim = table_handshake_at / 1000.0 + 2.0 * 1.875;
  do regs_table_read(TblHost, HostTblRecord, 0, clock, ok); while (ok && clock[127]);
  taps_keep(1);
  abandon_asked.delete();
  stop_tag_stopped.delete();
  stop_tag_restarted.delete();

  // round timings, drawn first for the length of the background
  for (int r = 0; r < rounds; r++) begin
    stop_tag_round_t p;
    p.before_ns = real'(scale * random_between(1_100, 2_300));
    p.host_ns = real'(scale * random_between(190, 375));
    p.stop_ns = real'(scale * random_between(280, 940));
    p.after_ns = real'(scale * random_between(1_500, 3_000));
    total_ns += p.before_ns + p.host_ns + p.stop_ns + p.after_ns;
    plan.push_back(p);
  end

  end_at = $realtime + total_ns * 1000.0;
  foreach (line_sources[i])
    abandon_line_frames(line_sources[i], egress, end_at, gbps / line_sources.size(), 300, 400);
  abandon_host_frames(egress, end_at, host_gap_ns, 200, 4);
  foreach (plan[r])
    stop_tag_round(egress, line_sources[r % line_sources.size()], burst_sources, plan[r],
                   burst_min, burst_max, limit_ns);
  wait (senders == 0);
  drain(100_000);

  reached = stop_tag_reached(egress);
  abandon_check_records(egress, records, misses, low, high, 8'h01);
  if (reached == 0)
    sb.fail($sformatf("port %0d: no express frame passed a frame that waited across any of %0d stops, the case is void",
                      egress, rounds));
  host_expect_counter(HostCntRecords, records, "records");
  host_expect_counter(HostCntRecordsLost, 0, "records lost");
  host_expect_counter(AbandonCntUnanswered, 0, "requests unanswered");
  merge_check_resent(egress);
  merge_check_sent(egress);
  merge_protocol_checks();
  final_checks();
  regs_check_counters();
  regs_check_no_loss();
  core_finish($sformatf(", %0d records within %0.2f..%0.2f ns, %0d of %0d stops passed by an express frame, %0d SMD-S and %0d express frames",
                        records, low, high, reached, rounds, mm_tx[egress].preemptable,
                        mm_tx[egress].express));
endtask

// 10G: about 5 Gb/s from the line and a host frame every microsecond, ten stops
task automatic test_preempt_stop_tag();
  int line_sources[$] = '{0, 2, 3};
  int burst_sources[$] = '{0, 2, 3, 4};
  max_cycles = core_cycles + 400_000;
  preempt_stop_tag(1, line_sources, burst_sources, 10, 1, 5.0, 1_000, 300, 600);
endtask

// 1G: an eighth of the 10G load, three times the durations, three stops
task automatic test_preempt_stop_tag_gig();
  int line_sources[$] = '{0, 2, NumXg + 1};
  int burst_sources[$] = '{0, 2, 3, NumXg + 1};
  max_cycles = core_cycles + 400_000;
  preempt_stop_tag(NumXg, line_sources, burst_sources, 3, 3, 0.625, 8_000, 150, 300);
endtask

task automatic run_preempt_stop_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preempt_stop_tag": test_preempt_stop_tag();
    "preempt_stop_tag_gig": test_preempt_stop_tag_gig();
    default: handled = 1'b0;
  endcase
endtask
