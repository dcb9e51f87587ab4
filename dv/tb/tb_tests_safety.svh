// safety unit: watchdog, fail-safe forwarding, residence, scrubber, statistics and injection

localparam int SafetyWatchdog = 2;
localparam int SafetyMarks = 3;
localparam int SafetyResidence = 4;
localparam int SafetyScrub = 5;
localparam int SafetyInject = 6;
// one bit per scrub owner that still has protected tables without scrub requests
localparam bit [15:0] UnscrubbedTables = 16'h0000;
// requests of one buffer manager pass: five tables of cells, two of copies and the queues
localparam int BufferScrubEntries = 5 * 8192 + 2 * 16384 + 104;
localparam int StatsKinds = 16;
localparam int StatsLateKind = 9;
localparam int StatsUsedKinds = 13;

// watchdog entry: window in core cycles, enable, leave and enter fail-safe
task automatic wdg_write(int open, int close, bit enable, bit leave = 0, bit enter = 0);
  entry_t e = '0;
  e[31:0] = 32'(open);
  e[63:32] = 32'(close);
  e[64] = enable;
  e[65] = leave;
  e[66] = enter;
  tbl_write(TblSafety, SafetyWatchdog, 0, e);
endtask

task automatic wdg_read(output entry_t e);
  tbl_read(TblSafety, SafetyWatchdog, 0, e);
endtask

task automatic wdg_pulse();
  @(negedge clk_core);
  wdg_service = 1;
  @(negedge clk_core);
  wdg_service = 0;
endtask

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk_core);
endtask

task automatic ack_all();
  @(negedge clk_core);
  fault_ack = '1;
  @(negedge clk_core);
  fault_ack = '0;
endtask

function automatic int count_records(int cls, int unit, int index = -1);
  int n = 0;
  foreach (fault_seen[i])
    if (fault_seen[i].fault_class == cls && fault_seen[i].unit == unit &&
        (index < 0 || fault_seen[i].index == index))
      n++;
  return n;
endfunction

function automatic int count_class(int cls);
  int n = 0;
  foreach (fault_seen[i]) if (fault_seen[i].fault_class == cls) n++;
  return n;
endfunction

task automatic test_safety_watchdog();
  entry_t e;
  longint served, rose;
  int early_cycles, late_cycles;
  int open = 400, close = 2000;
  max_cycles = core_cycles + 200_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();

  wdg_read(e);
  if (e[64] || e[72] || e[95:80] != 0) sb.fail($sformatf("watchdog entry after reset %h", e));

  // served inside the window
  wdg_write(open, close, 1);
  for (int k = 0; k < 6; k++) begin
    wait_cycles(1000);
    wdg_pulse();
  end
  wait_cycles(100);
  wdg_read(e);
  if (!e[64] || e[72] || e[95:80] != 0 || e[31:0] != open || e[63:32] != close)
    sb.fail($sformatf("after six services in the window the watchdog entry reads %h", e));
  if (fault_line[FaultWatchdog] || count_class(FaultWatchdog) != 0)
    sb.fail("watchdog fault with every service inside the window");

  // early service
  wdg_pulse();
  wait_cycles(100);
  early_cycles = open - 100;
  wdg_pulse();
  wait_line(FaultWatchdog, 64, early_cycles);
  if (!fault_line[FaultWatchdog]) sb.fail("no watchdog line after an early service");
  wait_cycles(20);
  if (count_records(FaultWatchdog, UnitSafety, 0) != 1)
    sb.fail($sformatf("%0d early watchdog records, expected 1", count_records(FaultWatchdog, UnitSafety, 0)));
  wdg_read(e);
  if (e[64] || !e[72] || e[95:80] != 1)
    sb.fail($sformatf("after an early service the watchdog entry reads %h", e));
  ack_all();

  // software leaves fail-safe and arms again; the next service is late
  wdg_write(open, close, 1, 1);
  wdg_read(e);
  if (!e[64] || e[72]) sb.fail($sformatf("after leaving fail-safe the watchdog entry reads %h", e));
  wait_cycles(1000);
  wdg_pulse();
  served = core_cycles;
  wait_line(FaultWatchdog, close + 200, late_cycles);
  rose = core_cycles;
  if (!fault_line[FaultWatchdog]) sb.fail("no watchdog line without a service");
  else if (rose - served < close || rose - served > close + 64)
    sb.fail($sformatf("late watchdog line %0d cycles after the last service, window closes at %0d",
                      rose - served, close));
  wait_cycles(20);
  if (count_records(FaultWatchdog, UnitSafety, 1) != 1)
    sb.fail($sformatf("%0d late watchdog records, expected 1", count_records(FaultWatchdog, UnitSafety, 1)));
  wdg_read(e);
  if (e[64] || !e[72] || e[95:80] != 2)
    sb.fail($sformatf("after a missed service the watchdog entry reads %h", e));

  // a disarmed watchdog ignores services, and fail-safe stays until software leaves it
  ack_all();
  wdg_pulse();
  wait_cycles(3000);
  if (fault_line[FaultWatchdog]) sb.fail("watchdog fault while disarmed");
  safety_status(e);
  if (!e[72]) sb.fail("fail-safe left without software");
  wdg_write(open, close, 0, 1);
  safety_status(e);
  if (e[72] || e[73]) sb.fail($sformatf("status after leaving fail-safe %h", e));
  if (count_class(FaultCorrected) != 0 || count_class(FaultUncorrectable) != 0)
    sb.fail("corrected or uncorrectable record during the watchdog test");
  final_checks();
  core_finish($sformatf(", late line %0d cycles after the last service (close %0d)", rose - served,
                        close));
endtask

// stream entry in an overflow entry of the stream table: null stream by destination MAC, VID 0
task automatic stream_cam_write(int slot, longint mac, int handle);
  entry_t e = '0;
  e[0] = 1;
  e[13:4] = 10'(handle);
  e[73:26] = 48'(mac);
  tbl_write(TblStreamId, 0, 0, e);
  tbl_write(TblStreamId, 1, 0, '0);
  tbl_write(TblStreamId, 2, 1024 + slot, '0);
endtask

task automatic mark_write(int word, longint unsigned marks, bit [1:0] inject = 0);
  entry_t e = '0;
  e[63:0] = marks;
  e[127:126] = inject;
  tbl_write(TblSafety, SafetyMarks, word, e);
endtask

task automatic test_safety_fail_safe();
  longint mac_marked = 64'h0000_0200_5AFE_0001;
  longint mac_plain = 64'h0000_0200_5AFE_0002;
  int handle_marked = 517, handle_plain = 9;
  bytes_t marked[$], plain[$], other[$], after[$];
  entry_t e;
  int flood = all_line_ports() & ~1;
  int drops;
  longint filtered;
  max_cycles = core_cycles + 400_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();
  taps_keep(1);
  stream_cam_write(0, mac_marked, handle_marked);
  stream_cam_write(1, mac_plain, handle_plain);
  mark_write(handle_marked / 64, 64'(1) << (handle_marked % 64));
  tsn_dpi_stream_null(mac_marked, 0, handle_marked);
  tsn_dpi_stream_null(mac_plain, 0, handle_plain);
  tsn_dpi_fail_safe_mark(handle_marked, 1);
  tbl_read(TblSafety, SafetyMarks, handle_marked / 64, e);
  if (e[63:0] != 64'(1) << (handle_marked % 64)) sb.fail($sformatf("mark word reads %h", e));

  // normal forwarding
  for (int k = 0; k < 3; k++) begin
    marked.push_back(make_frame(0, 2, 0, 100 + 50 * k, 0, 0, 0, mac_marked));
    plain.push_back(make_frame(0, 2, 0, 100 + 50 * k, 0, 0, 0, mac_plain));
    other.push_back(make_frame(0, 2, 0, 100 + 50 * k));
  end
  foreach (marked[i]) begin
    send_frame(0, marked[i]);
    send_frame(0, plain[i]);
    send_frame(0, other[i]);
  end
  drain(40_000);
  foreach (marked[i]) begin
    expect_ports($sformatf("marked frame %0d before fail-safe", i), marked[i], flood);
    expect_ports($sformatf("plain frame %0d before fail-safe", i), plain[i], flood);
    expect_ports($sformatf("other frame %0d before fail-safe", i), other[i], flood);
  end

  // watchdog expiry enters fail-safe: only the marked stream is forwarded
  wdg_write(10, 200, 1);
  wait_line(FaultWatchdog, 2000, drops);
  safety_status(e);
  if (!e[72]) sb.fail("no fail-safe after the watchdog expired");
  tsn_dpi_set_fail_safe(1);
  filtered = tsn_dpi_counter(0, CntRxFilter);
  taps_keep(1);
  marked.delete();
  plain.delete();
  other.delete();
  for (int k = 0; k < 4; k++) begin
    marked.push_back(make_frame(0, 2, 0, 80 + 60 * k, 0, 0, 0, mac_marked));
    plain.push_back(make_frame(0, 2, 0, 80 + 60 * k, 0, 0, 0, mac_plain));
    other.push_back(make_frame(0, 2, 0, 80 + 60 * k));
  end
  foreach (marked[i]) begin
    send_frame(0, plain[i]);
    send_frame(0, marked[i]);
    send_frame(0, other[i]);
  end
  drain(40_000);
  foreach (marked[i]) begin
    expect_ports($sformatf("marked frame %0d in fail-safe", i), marked[i], flood);
    expect_same_bytes($sformatf("marked frame %0d in fail-safe", i), marked[i]);
    expect_ports($sformatf("plain frame %0d in fail-safe", i), plain[i], 0);
    expect_ports($sformatf("other frame %0d in fail-safe", i), other[i], 0);
  end
  filtered = tsn_dpi_counter(0, CntRxFilter) - filtered;
  wdg_read(e);
  drops = int'(e[111:96]);
  if (drops != filtered)
    sb.fail($sformatf("%0d frames counted as dropped in fail-safe, model %0d", drops, filtered));

  // software leaves fail-safe
  wdg_write(10, 200, 0, 1);
  tsn_dpi_set_fail_safe(0);
  ack_all();
  taps_keep(1);
  after.push_back(make_frame(0, 2, 0, 300, 0, 0, 0, mac_plain));
  after.push_back(make_frame(0, 2, 0, 300));
  foreach (after[i]) send_frame(0, after[i]);
  drain(40_000);
  foreach (after[i]) expect_ports($sformatf("frame %0d after fail-safe", i), after[i], flood);
  if (count_class(FaultCorrected) != 0 || count_class(FaultUncorrectable) != 0)
    sb.fail("corrected or uncorrectable record during the fail-safe test");
  wait_idle_buffer("after fail-safe");
  final_checks();
  core_finish($sformatf(", %0d frames dropped in fail-safe", drops));
endtask

task automatic residence_write(int queue, int threshold);
  entry_t e = '0;
  e[63:32] = 32'(threshold);
  tbl_write(TblSafety, SafetyResidence, queue, e);
endtask

task automatic test_safety_residence();
  entry_t e;
  bytes_t f[$];
  int dest = 1;
  int nq = NumLine + 1;
  longint max_seen = 0;
  real latency_max = 0;
  int timing_bad = 0, timing_ok = 0;
  bit [31:0] status;
  max_cycles = core_cycles + 400_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();
  for (int q = 0; q < nq * NumClasses; q++) begin
    tbl_read(TblSafety, SafetyResidence, q, e);
    if (e[63:0] != 0) sb.fail($sformatf("residence entry %0d after reset %h", q, e));
  end
  learn_stations(1);
  taps_keep(1);
  e = '0;
  tbl_access(TblSafety, SafetyResidence, nq * NumClasses, 0, e, status);
  if ((status & (TblError | TblTimeout)) != TblError)
    sb.fail($sformatf("residence index %0d ended with status 0x%08h", nq * NumClasses, status));

  // a 1 ns threshold on every queue of the destination, 1 s on the source port
  for (int c = 0; c < NumClasses; c++) begin
    residence_write(dest * NumClasses + c, 1);
    residence_write(2 * NumClasses + c, 1_000_000_000);
  end
  for (int k = 0; k < 12; k++) begin
    f.push_back(make_frame(0, 0, dest, 64 + 120 * k));
    f.push_back(make_frame(0, 0, 2, 64 + 120 * k));
  end
  foreach (f[i]) send_frame(0, f[i]);
  drain(40_000);
  foreach (f[i]) expect_ports($sformatf("frame %0d", i), f[i], 1 << (i % 2 ? 2 : dest));

  // the end-to-end latency the testbench saw bounds the residence from above
  foreach (tx_tap[dest].frames[i]) begin
    longint serial = frame_serial(tx_tap[dest].frames[i].data);
    foreach (rx_tap[0].frames[j])
      if (frame_serial(rx_tap[0].frames[j].data) == serial) begin
        real l = (tx_tap[dest].frames[i].t_end - rx_tap[0].frames[j].t_start) / 1000.0;
        if (l > latency_max) latency_max = l;
      end
  end
  for (int c = 0; c < NumClasses; c++) begin
    tbl_read(TblSafety, SafetyResidence, dest * NumClasses + c, e);
    if (e[31:0] > max_seen) max_seen = e[31:0];
    if (e[63:32] != 1) sb.fail($sformatf("queue %0d threshold reads %0d", dest * NumClasses + c, e[63:32]));
  end
  if (max_seen == 0) sb.fail("no residence maximum on the destination port");
  else if (max_seen > longint'(latency_max))
    sb.fail($sformatf("residence maximum %0d ns above the end-to-end latency %0.1f ns", max_seen,
                      latency_max));
  foreach (fault_seen[i])
    if (fault_seen[i].fault_class == FaultTiming) begin
      if (fault_seen[i].unit == UnitSafety && fault_seen[i].index / NumClasses == dest) timing_ok++;
      else timing_bad++;
    end
  if (timing_ok != 12 || timing_bad != 0)
    sb.fail($sformatf("%0d timing records on the 1 ns queues (expected 12), %0d elsewhere",
                      timing_ok, timing_bad));
  if (!fault_line[FaultTiming]) sb.fail("no timing line after the threshold was crossed");

  // a write clears the maximum
  for (int c = 0; c < NumClasses; c++) residence_write(dest * NumClasses + c, 0);
  for (int c = 0; c < NumClasses; c++) begin
    tbl_read(TblSafety, SafetyResidence, dest * NumClasses + c, e);
    if (e[63:0] != 0) sb.fail($sformatf("queue %0d after clear %h", dest * NumClasses + c, e));
  end
  residence_lost_capture(dest);
  ack_all();
  if (count_class(FaultCorrected) != 0 || count_class(FaultUncorrectable) != 0)
    sb.fail("corrected or uncorrectable record during the residence test");
  wait_idle_buffer("after residence");
  final_checks();
  core_finish($sformatf(", residence maximum %0d ns, end-to-end latency up to %0.1f ns", max_seen,
                        latency_max));
endtask

// The SFD events of every port are forced off the time unit while the second of three frames
// arrives, so that frame finds no capture with its tag. Its copy must leave the maximum and the
// threshold alone, while the other two cross the 1 ns threshold.
task automatic residence_lost_capture(int dest);
  entry_t e;
  bytes_t f[$];
  int first = fault_seen.size();
  int timing = 0;
  longint max_seen = 0;
  real latency_max = 0;
  for (int c = 0; c < NumClasses; c++) residence_write(dest * NumClasses + c, 1);
  taps_keep(1);
  for (int k = 0; k < 3; k++) f.push_back(make_frame(0, 0, dest, 300 + 100 * k));
  send_frame(0, f[0]);
  wait_ns(3_000);
  force dut.rx_ts_valid = '0;
  send_frame(0, f[1]);
  wait_ns(3_000);
  release dut.rx_ts_valid;
  send_frame(0, f[2]);
  drain(40_000);
  foreach (f[i]) expect_ports($sformatf("frame %0d around the lost capture", i), f[i], 1 << dest);

  foreach (tx_tap[dest].frames[i]) begin
    longint serial = frame_serial(tx_tap[dest].frames[i].data);
    if (serial == frame_serial(f[1])) continue;
    foreach (rx_tap[0].frames[j])
      if (frame_serial(rx_tap[0].frames[j].data) == serial) begin
        real l = (tx_tap[dest].frames[i].t_end - rx_tap[0].frames[j].t_start) / 1000.0;
        if (l > latency_max) latency_max = l;
      end
  end
  for (int c = 0; c < NumClasses; c++) begin
    tbl_read(TblSafety, SafetyResidence, dest * NumClasses + c, e);
    if (e[31:0] > max_seen) max_seen = e[31:0];
  end
  for (int i = first; i < fault_seen.size(); i++)
    if (fault_seen[i].fault_class == FaultTiming && fault_seen[i].unit == UnitSafety &&
        fault_seen[i].index / NumClasses == dest)
      timing++;
  if (timing != 2)
    sb.fail($sformatf("%0d timing records around the lost capture, expected 2", timing));
  if (max_seen == 0 || max_seen > longint'(latency_max))
    sb.fail($sformatf("residence maximum %0d ns with a lost capture, latency of the others %0.1f ns",
                      max_seen, latency_max));
  for (int c = 0; c < NumClasses; c++) residence_write(dest * NumClasses + c, 0);
endtask

task automatic scrub_write(bit enable, int interval, bit clear = 0);
  entry_t e = '0;
  e[0] = enable;
  e[31:16] = 16'(interval);
  e[32] = clear;
  tbl_write(TblSafety, SafetyScrub, 0, e);
endtask

int buffer_answers[16];
int buffer_cancels[16];
bit buffer_hammer;

// Scrub requests for one FDB set and one stream set are forced on the owners while software
// rewrites an entry of each, so that write-backs and table writes meet. The scrubber itself is
// off and only counts the answers. A stale write-back shows as an old value on the next read.
task automatic test_safety_scrub_race();
  entry_t e, want;
  longint mac = 64'h0000_0266_0000_0011;
  int fdb_index = fdb_set(mac, 0) * 4 + StaticWay;
  int stream_set = 37;
  int rounds = 150;
  int stale = 0;
  int cancelled;
  max_cycles = core_cycles + 2_000_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();
  tsn_dpi_gen_init(seed, PatUniform, 2, 64, 600);
  learn_stations(2);
  scrub_write(0, 0, 1);
  // forced values must be constants, so the sets are written out and checked below
  force dut.u_stream_id.scrub_req = {1'b1, 4'd0, 16'd37};
  force dut.u_fwd.scrub_req = {1'b1, 4'd0, 16'd395};
  if (stream_set != 37 || fdb_set(mac, 0) != 395)
    sb.fail($sformatf("race sets %0d and %0d differ from the forced ones", stream_set, fdb_set(mac, 0)));
  stop_traffic = 0;
  traffic(all_line_ports(), $realtime + 1.0e12);
  // Buffer manager scrubs follow the datapath: first the release count of the cell that a
  // release step read in the last cycle, whose count the step writes in the next one, then the
  // queue state of each dequeue in its own cycle.
  buffer_hammer = 1;
  foreach (buffer_answers[t]) begin
    buffer_answers[t] = 0;
    buffer_cancels[t] = 0;
  end
  fork
    while (buffer_hammer) begin
      @(negedge clk_core);
      if (dut.u_bufmgr.scrub_rsp.done) begin
        buffer_answers[dut.u_bufmgr.scrub_req.table_sel]++;
        if (dut.u_bufmgr.scrub_rsp.cancelled) buffer_cancels[dut.u_bufmgr.scrub_req.table_sel]++;
      end
    end
  join_none
  force dut.u_bufmgr.scrub_req = {dut.u_bufmgr.u_cells.u_release.step1_valid_q, 4'd2, 3'd0,
                                  dut.u_bufmgr.u_cells.u_release.step1_q.cell_id};
  for (int k = 0; k < rounds; k++) begin
    if (k == rounds / 2) begin
      wait (dut.u_bufmgr.u_cells.u_release.u_scrub.busy_q == 0);
      force dut.u_bufmgr.scrub_req = {dut.u_bufmgr.deq_valid, 4'd7, 9'd0, dut.u_bufmgr.deq_req.queue};
    end
    want = fdb_entry(mac, 0, k % NumLine, 1);
    tbl_write(TblFwd, FdbSelect, fdb_index, want);
    tbl_read(TblFwd, FdbSelect, fdb_index, e);
    e[69] = 0;
    if (e != want) stale++;
    want = '0;
    want[0] = 1;
    want[2:1] = 2'd1;
    want[13:4] = 10'(k);
    want[73:26] = 48'(64'h0000_0200_7700_0000 + k);
    tbl_write(TblStreamId, 0, 0, want);
    tbl_write(TblStreamId, 1, 0, '0);
    tbl_write(TblStreamId, 2, stream_set * 4 + (k % 4), '0);
    tbl_read(TblStreamId, 0, stream_set * 4 + (k % 4), e);
    if (e[121:0] != want[121:0]) stale++;
  end
  release dut.u_stream_id.scrub_req;
  release dut.u_fwd.scrub_req;
  release dut.u_bufmgr.scrub_req;
  repeat (4) @(negedge clk_core);
  buffer_hammer = 0;
  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(60_000);
  tbl_read(TblSafety, SafetyScrub, 0, e);
  cancelled = int'(e[63:48]);
  if (stale != 0) sb.fail($sformatf("%0d of %0d reads returned an older value", stale, 2 * rounds));
  if (cancelled == 0) sb.fail("no write-back was cancelled, so the race was not exercised");
  $display("buffer scrubs: %0d release counts with %0d cancelled, %0d queue states with %0d cancelled",
           buffer_answers[2], buffer_cancels[2], buffer_answers[7], buffer_cancels[7]);
  if (buffer_cancels[2] == 0 || buffer_cancels[7] == 0)
    sb.fail("no buffer write-back of a release count or queue state was cancelled");
  if (count_class(FaultCorrected) != 0 || count_class(FaultUncorrectable) != 0)
    sb.fail("corrected or uncorrectable record during the scrub race");
  tbl_write(TblFwd, FdbSelect, fdb_index, '0);
  wait_idle_buffer("after the scrub race");
  final_checks();
  core_finish($sformatf(", %0d table writes raced by the scrubber, %0d write-backs cancelled",
                        2 * rounds, cancelled));
endtask

// from random initial state: a full pass under traffic without a fault
task automatic test_safety_scrub_pass();
  entry_t e;
  int passes = 0;
  int last_pass;
  realtime limit;
  max_cycles = core_cycles + 2_500_000;
  if (!$test$plusargs("verilator+rand+reset+2"))
    sb.fail("the run did not start from random initial state (+verilator+rand+reset+2)");
  fault_watch = 1;
  fault_monitor();
  core_setup();
  tbl_read(TblSafety, SafetyScrub, 0, e);
  if (e[0] || e[47:32] != 0 || e[111:96] != UnscrubbedTables)
    sb.fail($sformatf("scrub entry after reset %h", e));
  // the shortest interval keeps the pass short; the default changes only the gaps
  scrub_write(1, 1);
  tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
  learn_stations(4);
  stop_traffic = 0;
  traffic(all_line_ports(), $realtime + 30_000_000.0);
  limit = $realtime + 1.8e9;
  while (passes < 1 && $realtime < limit) begin
    wait_ns(20_000);
    tbl_read(TblSafety, SafetyScrub, 0, e);
    passes = int'(e[47:32]);
  end
  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(60_000);
  tbl_read(TblSafety, SafetyScrub, 0, e);
  passes = int'(e[47:32]);
  last_pass = int'(e[84:64]);
  if (passes < 1) sb.fail("no scrub pass completed");
  if (last_pass < BufferScrubEntries || last_pass > (1 << 20) || e[85])
    sb.fail($sformatf("last pass took %0d cycles, overrun %0d", last_pass, e[85]));
  if (fault_line[FaultCorrected] || fault_line[FaultUncorrectable] || fault_line[FaultTiming])
    sb.fail($sformatf("fault lines 0b%05b after the scrub passes", fault_line));
  foreach (fault_seen[i])
    if (fault_seen[i].fault_class inside {FaultCorrected, FaultUncorrectable, FaultTiming}) begin
      sb.fail($sformatf("fault record class %0d unit %0d index 0x%04h", fault_seen[i].fault_class,
                        fault_seen[i].unit, fault_seen[i].index));
      break;
    end
  scrub_write(0, 8);
  final_checks();
  core_finish($sformatf(", %0d passes, last pass %0d cycles", passes, last_pass));
endtask

task automatic stats_read(input int port, input int kind, output longint value, output bit err);
  entry_t e = '0;
  bit [31:0] status;
  tbl_access(TblStats, 0, port * StatsKinds + kind, 0, e, status);
  err = (status & (TblError | TblTimeout)) != 0;
  value = longint'(e[47:0]);
endtask

task automatic test_safety_stats();
  longint want[NumLine][9];
  longint value;
  bit err;
  bit [31:0] status;
  int bad = 0;
  int records;
  entry_t e;
  max_cycles = core_cycles + 600_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();
  learn_stations(2);

  // the learning floods are still queued on the 1G ports when the senders go idle, and a frame
  // is counted when its MAC reports it sent, so the counters are cleared only once they are out
  drain(40_000);
  taps_keep(1);
  for (int p = 0; p < NumLine; p++)
    for (int k = 0; k < 9; k++) tbl_write(TblStats, 0, p * StatsKinds + k, '0);

  // good frames, a bad FCS and a runt on three ports
  for (int i = 0; i < 3; i++) begin
    int port = i == 2 ? NumXg + 1 : 3 * i;
    for (int k = 0; k < 6; k++) begin
      int n = tsn_dpi_gen_directed(port, 0, (port + 1 + k) % NumLine, 64 + 211 * k, 0, 0, 0, dpi_buf);
      send_on(port, from_dpi(n));
    end
    begin
      int n = tsn_dpi_gen_directed(port, 0, (port + 1) % NumLine, 200, 0, 0, 0, dpi_buf);
      dpi_buf[n-1] ^= 8'h5A;
      send_on(port, from_dpi(n));
      n = tsn_dpi_gen_directed(port, 0, (port + 1) % NumLine, 40, 0, 0, 0, dpi_buf);
      send_on(port, from_dpi(n));
    end
  end
  drain(40_000);
  wait_ns(2_000);

  // expected counts from the frames the monitors saw on each side
  foreach (want[p, k]) want[p][k] = 0;
  for (int p = 0; p < NumLine; p++) begin
    foreach (rx_tap[p].frames[i]) begin
      tb_frame f = rx_tap[p].frames[i];
      want[p][0]++;
      want[p][1] += f.len();
      to_dpi(f.data);
      if (tsn_dpi_fcs_ok(dpi_buf, f.len()) == 0 || f.err) want[p][4]++;
      else if (f.len() < 64 || f.len() > 1522) want[p][5]++;
    end
    foreach (tx_tap[p].frames[i]) begin
      want[p][2]++;
      want[p][3] += tx_tap[p].frames[i].len();
    end
  end
  for (int p = 0; p < NumLine; p++)
    for (int k = 0; k < 9; k++) begin
      stats_read(p, k, value, err);
      if (err || value != want[p][k]) begin
        bad++;
        if (bad <= 6)
          sb.fail($sformatf("port %0d counter %0d reads %0d (error %0d), testbench counts %0d", p, k,
                            value, err, want[p][k]));
      end
    end

  // parity: a single flipped bit is reported, a double flip is not seen by parity
  fault_seen.delete();
  e = '0;
  e[15:0] = 16'd1000;
  e[127:126] = 2'b01;
  tbl_write(TblStats, 0, 5 * StatsKinds + 2, e);
  stats_read(5, 2, value, err);
  if (!err) sb.fail("a counter with a flipped bit read without an error");
  wait_cycles(40);
  records = count_records(FaultUncorrectable, UnitSafety, 16'h0400 | (5 * StatsKinds + 2));
  if (records == 0 || !fault_line[FaultUncorrectable])
    sb.fail($sformatf("%0d uncorrectable records for the counter parity error", records));
  e[127:126] = 2'b10;
  tbl_write(TblStats, 0, 5 * StatsKinds + 3, e);
  stats_read(5, 3, value, err);
  if (err || value != (1000 ^ 3)) sb.fail($sformatf("double flip read %0d with error %0d", value, err));
  tbl_write(TblStats, 0, 5 * StatsKinds + 2, '0);
  tbl_write(TblStats, 0, 5 * StatsKinds + 3, '0);
  e = '0;
  tbl_access(TblStats, 0, StatsUsedKinds, 0, e, status);
  if ((status & (TblError | TblTimeout)) != TblError)
    sb.fail($sformatf("statistics kind %0d ended with status 0x%08h", StatsUsedKinds, status));
  ack_all();

  stats_late_drops();
  final_checks();
  core_finish($sformatf(", %0d counters compared", NumLine * StatsUsedKinds));
endtask

// Each drop after the arbiter is made on two ports of its own, so a count on the wrong port or
// under the wrong kind shows.
task automatic stats_late_drops();
  longint value;
  bit err;
  bit ok, written;
  bit [31:0] queue_limit;
  bit [31:0] total_limit;
  int bad = 0;
  int recovery = 12;
  int egress = 3;
  longint da = longint'(FrerDestBase) | 3;
  int vlan_members = all_line_ports() & ~((1 << 4) | (1 << (NumXg + 1)));

  // VLAN ingress filter on ports 4 and 9, which are not members of VLAN 1
  vlan_write(1, 1, vlan_members, all_line_ports());
  tsn_dpi_set_vlan(1, 1, vlan_members, all_line_ports());
  core_port(4, 1, 1, 1);
  core_port(NumXg + 1, 1, 1, 1);
  core_write(CoreRegSwitchCtrl, SwitchVlanAware | SwitchAgeEnable);
  tsn_dpi_set_vlan_aware(1);
  for (int k = 0; k < 3; k++) send_frame(4, make_frame(4, 0, 0, 70 + 90 * k));
  for (int k = 0; k < 2; k++) send_frame(NumXg + 1, make_frame(NumXg + 1, 0, 1, 120 + 40 * k));
  send_frame(5, make_frame(5, 0, 6, 100));
  drain(40_000);
  core_write(CoreRegSwitchCtrl, SwitchAgeEnable);
  tsn_dpi_set_vlan_aware(0);
  core_port(4, 1);
  core_port(NumXg + 1, 1);

  // fail-safe entered by software, frames of ports 6 and 10 without a marked stream
  wdg_write(10, 200, 0, 0, 1);
  tsn_dpi_set_fail_safe(1);
  for (int k = 0; k < 2; k++) send_frame(6, make_frame(6, 0, 0, 64 + 100 * k));
  for (int k = 0; k < 3; k++) send_frame(NumXg + 2, make_frame(NumXg + 2, 0, 2, 90 + 30 * k));
  drain(40_000);
  wdg_write(10, 200, 0, 1);
  tsn_dpi_set_fail_safe(0);

  // admission with queue and total limits of zero cells, frames of ports 1 and 11
  core_read(CoreRegQueueCellLimit, queue_limit);
  core_read(CoreRegTotalCellLimit, total_limit);
  core_write(CoreRegQueueCellLimit, 0);
  core_write(CoreRegTotalCellLimit, 0);
  tsn_dpi_set_admission_closed(1);
  for (int k = 0; k < 2; k++) send_frame(1, make_frame(1, 0, 0, 200 + 300 * k));
  for (int k = 0; k < 2; k++) send_frame(NumXg + 3, make_frame(NumXg + 3, 0, 5, 80));
  drain(40_000);
  core_write(CoreRegQueueCellLimit, queue_limit);
  core_write(CoreRegTotalCellLimit, total_limit);
  tsn_dpi_set_admission_closed(0);

  // recovery: members A on port 2 and B on port 7 share one instance toward port 3; the second
  // copy of a number is eliminated, on port 7 three times and on port 2 once
  regs_frer_instance(recovery, frer_default(0, 4), ok);
  regs_frer_stream(40, 1 << egress, recovery, written);
  ok &= written;
  regs_frer_stream(41, 1 << egress, recovery, written);
  ok &= written;
  regs_stream_entry(1024, frer_source(7, FrerMemberA), 0, 40, written);
  ok &= written;
  regs_stream_entry(1025, frer_source(7, FrerMemberB), 0, 41, written);
  ok &= written;
  if (!ok) sb.fail("the recovery configuration was refused");
  tsn_dpi_stream_source(frer_source(7, FrerMemberA), 0, 40);
  tsn_dpi_stream_source(frer_source(7, FrerMemberB), 0, 41);
  tsn_dpi_stream_recovery(40, recovery);
  tsn_dpi_stream_recovery(41, recovery);
  frer_destination(da, 1 << egress);
  for (int seq = 200; seq < 204; seq++) begin
    int first = seq == 203 ? 7 : 2;
    int second = seq == 203 ? 2 : 7;
    send_frame(first, frer_frame(7, first == 2 ? FrerMemberA : FrerMemberB, seq, 96, da));
    wait_ns(1_500);
    send_frame(second, frer_frame(7, second == 2 ? FrerMemberA : FrerMemberB, seq, 96, da));
    wait_ns(1_500);
  end
  drain(40_000);
  wait_ns(1_000);

  for (int p = 0; p < NumLine; p++)
    for (int late = 0; late < 4; late++) begin
      longint want = tsn_dpi_late_drops(p, late);
      stats_read(p, StatsLateKind + late, value, err);
      if (err || value != want) begin
        bad++;
        if (bad <= 6)
          sb.fail($sformatf("port %0d drop kind %0d reads %0d (error %0d), model %0d", p,
                            StatsLateKind + late, value, err, want));
      end
    end
  if (tsn_dpi_late_drops(4, 0) != 3 || tsn_dpi_late_drops(NumXg + 1, 0) != 2 ||
      tsn_dpi_late_drops(6, 3) != 2 || tsn_dpi_late_drops(NumXg + 2, 3) != 3 ||
      tsn_dpi_late_drops(1, 1) != 2 || tsn_dpi_late_drops(NumXg + 3, 1) != 2 ||
      tsn_dpi_late_drops(7, 2) != 3 || tsn_dpi_late_drops(2, 2) != 1)
    sb.fail("the model did not drop the frames this test made for each kind");
endtask

task automatic test_safety_inject();
  entry_t e;
  int earlier;
  max_cycles = core_cycles + 200_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();

  // record RAM: the record of the next event is written with the error
  for (int pattern = 1; pattern <= 2; pattern++) begin
    e = '0;
    e[1:0] = 2'(pattern);
    tbl_write(TblSafety, SafetyInject, 0, e);
    tbl_read(TblSafety, SafetyInject, 0, e);
    if (e[1:0] != 2'(pattern)) sb.fail($sformatf("injection entry reads %h", e));
    fault_seen.delete();
    wdg_write(1000, 2000, 1);
    wdg_pulse();
    wait_cycles(60);
    if (count_records(pattern == 1 ? FaultCorrected : FaultUncorrectable, UnitSafety) != 1)
      sb.fail($sformatf("record RAM pattern %0d: %0d records of the expected class", pattern,
                        count_records(pattern == 1 ? FaultCorrected : FaultUncorrectable, UnitSafety)));
    if (pattern == 1 && count_records(FaultWatchdog, UnitSafety, 0) != 1)
      sb.fail("the corrected watchdog record was not delivered");
    wdg_write(1000, 2000, 0, 1);
    ack_all();
  end

  // one copy of the triplicated watchdog state
  fault_seen.delete();
  e = '0;
  e[1:0] = 2'b01;
  e[7:4] = 4'd1;
  tbl_write(TblSafety, SafetyInject, 0, e);
  wait_cycles(30);
  if (count_records(FaultCorrected, UnitSafety, 16'h0010) != 1)
    sb.fail("no corrected record for the triplicated watchdog state");
  safety_status(e);
  if (e[72]) sb.fail("a single flipped copy changed the fail-safe state");
  ack_all();

  // mark words: single corrected in place, double reported and read with an error
  fault_seen.delete();
  mark_write(3, 64'hA5A5_0000_0000_5A5A, 2'b01);
  wait_cycles(30);
  tbl_read(TblSafety, SafetyMarks, 3, e);
  if (e[63:0] != 64'hA5A5_0000_0000_5A5A) sb.fail($sformatf("corrected mark word reads %h", e));
  if (count_records(FaultCorrected, UnitSafety, 16'h0103) != 1)
    sb.fail($sformatf("%0d corrected records for a mark word",
                      count_records(FaultCorrected, UnitSafety, 16'h0103)));
  mark_write(4, 64'h1, 2'b10);
  wait_cycles(30);
  begin
    bit [31:0] status;
    e = '0;
    tbl_access(TblSafety, SafetyMarks, 4, 0, e, status);
    if ((status & (TblError | TblTimeout)) != TblError)
      sb.fail($sformatf("mark word with a double error ended with status 0x%08h", status));
  end
  if (count_records(FaultUncorrectable, UnitSafety, 16'h0104) != 1)
    sb.fail("no single uncorrectable record for a mark word");
  mark_write(3, 0);
  mark_write(4, 0);
  ack_all();

  // threshold RAM
  fault_seen.delete();
  e = '0;
  e[63:32] = 32'd12345;
  e[127:126] = 2'b01;
  tbl_write(TblSafety, SafetyResidence, 17, e);
  tbl_read(TblSafety, SafetyResidence, 17, e);
  wait_cycles(30);
  if (e[63:32] != 12345) sb.fail($sformatf("threshold with a single error reads %0d", e[63:32]));
  if (count_records(FaultCorrected, UnitSafety, 16'h0200 | 17) != 1)
    sb.fail("no corrected record for the threshold RAM");
  earlier = fault_seen.size();
  e = '0;
  e[63:32] = 32'd12345;
  e[127:126] = 2'b10;
  tbl_write(TblSafety, SafetyResidence, 18, e);
  begin
    bit [31:0] status;
    e = '0;
    tbl_access(TblSafety, SafetyResidence, 18, 0, e, status);
    if ((status & (TblError | TblTimeout)) != TblError)
      sb.fail($sformatf("threshold with a double error ended with status 0x%08h", status));
  end
  wait_cycles(30);
  if (count_records(FaultUncorrectable, UnitSafety, 16'h0200 | 18) != 1)
    sb.fail("no uncorrectable record for the threshold RAM");
  residence_write(17, 0);
  residence_write(18, 0);
  ack_all();
  final_checks();
  core_finish($sformatf(", %0d records after the last injection", fault_seen.size() - earlier));
endtask

task automatic run_safety_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "safety_watchdog": test_safety_watchdog();
    "safety_fail_safe": test_safety_fail_safe();
    "safety_residence": test_safety_residence();
    "safety_scrub_race": test_safety_scrub_race();
    "safety_scrub_pass": test_safety_scrub_pass();
    "safety_stats": test_safety_stats();
    "safety_inject": test_safety_inject();
    default: handled = 1'b0;
  endcase
endtask
