// single-bit upsets in stored words under traffic

localparam int UpsetBound = 64;
localparam int UpsetScrubSelect = 5;

typedef struct {
  fault_rec_t rec;
  longint event_cycle;
  bit claimed;
  int upset;
} upset_record_t;

upset_record_t upset_records[$];
bit [NumFaultClasses-1:0] upset_lines[longint];
bit upset_watch;

function automatic bit path_has(string path, string part);
  for (int i = 0; i + part.len() <= path.len(); i++)
    if (path.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

// the unit that reports a fault in the storage at path
function automatic int upset_unit(string path);
  if (path_has(path, ".u_csr.")) return UnitCsr;
  if (path_has(path, ".u_ingress_arb.")) return UnitArb;
  if (path_has(path, ".u_stream_id.")) return UnitStreamId;
  if (path_has(path, ".u_psfp.")) return UnitPsfp;
  if (path_has(path, ".u_fwd.")) return UnitFwd;
  if (path_has(path, ".u_bufmgr.")) return UnitBufmgr;
  if (path_has(path, ".u_frer.")) return UnitFrer;
  if (path_has(path, ".u_egress_sched.")) return UnitSched;
  if (path_has(path, ".u_egress_editor.")) return UnitEditor;
  if (path_has(path, ".u_time.")) return UnitTime;
  if (path_has(path, ".u_safety.")) return UnitSafety;
  if (path_has(path, ".u_gate.")) return UnitGate;
  if (path_has(path, ".u_host_")) return UnitHost;
  return -1;
endfunction

function automatic int path_number(string path, string key);
  for (int i = 0; i + key.len() <= path.len(); i++)
    if (path.substr(i, i + key.len() - 1) == key)
      return path.substr(i + key.len(), path.len() - 1).atoi();
  return -1;
endfunction

// Record index of an error in the storage at path, as the unit chapters give it. The checker
// gives the word address, or the byte offset of a register. FRER sets one bit per RAM that
// erred in the same read, so the other RAM bits of its unit are spare.
function automatic int upset_index(string path, int given, output int spare);
  spare = 0;
  if (path_has(path, ".u_counters.u_ram")) begin
    if (path_has(path, ".u_ingress_arb.")) return 'h0100 + given;
    return 'h0400 + given;
  end
  if (path_has(path, ".u_fwd.u_vlan_ram")) return 'h4000 + given;
  if (path_has(path, ".u_fwd.u_group_ram")) return 'h8000 + given;
  if (path_has(path, ".u_gate.g_ram[")) return path_number(path, ".u_gate.g_ram[");
  if (path_has(path, ".u_stream_id.g_way[")) return given * 4 + path_number(path, ".g_way[");
  if (path_has(path, ".u_fdb.g_way[")) return given * 4 + path_number(path, ".g_way[");
  if (path_has(path, ".u_psfp.")) begin
    if (path_has(path, ".u_wild_ram")) return 'h0400;
    if (path_has(path, ".u_filter_ram")) return 'h1000 + given;
    if (path_has(path, ".u_count.")) return 'h2000 + given;
    if (path_has(path, ".u_blocked")) return 'h4000 + given;
    if (path_has(path, ".u_meter.u_cfg_ram")) return 'h5000 + given;
    if (path_has(path, ".u_meter.u_state_ram")) return 'h5100 + given;
    if (path_has(path, ".u_isolate")) return 'h7000;
    return given;
  end
  if (path_has(path, ".u_frer.")) begin
    spare = 'h1c00;
    if (path_has(path, ".u_state_ram")) return 'h4400 + given;
    if (path_has(path, ".u_cfg_ram")) return 'h4800 + given;
    if (path_has(path, ".u_count_ram")) return 'h5000 + given;
    if (path_has(path, ".u_repl_ram")) return 'h8400 + given;
    if (path_has(path, ".u_stream_ram")) return 'h8800 + given;
    if (path_has(path, ".u_seq_ram")) return 'h9000 + given;
    spare = 0;
    return given;
  end
  if (path_has(path, ".u_safety.u_record.g_bank["))
    return given * 2 + path_number(path, ".u_record.g_bank[");
  if (path_has(path, ".u_residence.")) return 'h0200 + given;
  if (path_has(path, ".u_egress_editor.")) return 'h0400;
  return given;
endfunction

function automatic bit upset_index_match(bit [15:0] index, int want, int spare);
  bit [15:0] mask = ~16'(spare);
  return (index & mask) == (16'(want) & mask) && (spare == 0 || (index & 16'(want) & 16'(spare)) != 0);
endfunction

function automatic longint ptp_ns(bit [PtpW-1:0] stamp);
  return longint'(stamp[PtpW-1:32]) * 64'd1_000_000_000 + longint'(stamp[31:0]);
endfunction

// Records and class lines are sampled on the falling edge. With every acknowledge held high a
// line is high for exactly the cycle after each event of its class.
task automatic upset_monitor();
  fork
    forever begin
      @(posedge clk_core);
      #1;
      tb_upset_pkg::cycle = core_cycles;
    end
    forever begin
      @(negedge clk_core);
      if (upset_watch) begin
        if (fault_line != 0) upset_lines[core_cycles] = fault_line;
        if (fault_rec_valid) begin
          upset_record_t r;
          r.rec = fault_rec;
          r.event_cycle = -1;
          r.claimed = 0;
          r.upset = -1;
          upset_records.push_back(r);
        end
      end
    end
  join_none
endtask

// The time unit advances 1.875 ns per core cycle with its reset increment, so the record time
// gives the event cycle once one record has been tied to its line. The first few lines of the
// first record's class are tried as the anchor, and the time is rounded to within one cycle.
function automatic int upset_place(longint anchor_cycle, bit apply);
  longint anchor_ns = ptp_ns(upset_records[0].rec.time_stamp);
  int unmatched = 0;
  foreach (upset_records[i]) begin
    longint delta = ptp_ns(upset_records[i].rec.time_stamp) - anchor_ns;
    longint c = anchor_cycle + (delta * 16 + 15) / 30;
    int cls = upset_records[i].rec.fault_class;
    longint placed = -1;
    for (longint d = 0; d <= 2 && placed < 0; d++) begin
      if (upset_lines.exists(c + d) && upset_lines[c+d][cls]) placed = c + d;
      else if (upset_lines.exists(c - d) && upset_lines[c-d][cls]) placed = c - d;
    end
    if (placed < 0) begin
      unmatched++;
      placed = c;
    end
    if (apply) upset_records[i].event_cycle = placed;
  end
  return unmatched;
endfunction

task automatic upset_event_cycles(output int unmatched);
  longint best = -1;
  int tried = 0;
  unmatched = upset_records.size();
  if (upset_records.size() == 0) return;
  foreach (upset_lines[c])
    if (upset_lines[c][upset_records[0].rec.fault_class] && tried < 8) begin
      int n = upset_place(c, 0);
      tried++;
      if (best < 0 || n < unmatched) begin
        best = c;
        unmatched = n;
      end
    end
  if (best < 0) begin
    sb.fail("no class line for the first fault record");
    return;
  end
  unmatched = upset_place(best, 1);
endtask

function automatic string upset_seen(int unit, longint used);
  string s = "";
  int n = 0;
  foreach (upset_records[i]) begin
    upset_record_t r = upset_records[i];
    if (r.event_cycle < used - 16 || r.event_cycle > used + 4 * UpsetBound) continue;
    if (r.rec.fault_class != FaultCorrected && r.rec.fault_class != FaultUncorrectable) continue;
    if (n < 4) begin
      s = {s, $sformatf(" [class %0d unit %0d index 0x%04h at %0d", r.rec.fault_class,
                        r.rec.unit, r.rec.index, r.event_cycle - used)};
      if (r.claimed) begin
        tb_upset_pkg::upset_t other = tb_upset_pkg::upsets[r.upset];
        s = {s, $sformatf(", credited to %s word %0d used at %0d",
                          tb_upset_pkg::target_path[other.target], other.word, other.used - used)};
      end
      s = {s, "]"};
    end
    n++;
  end
  if (n == 0) s = " no corrected or uncorrectable record";
  else if (n > 4) s = {s, $sformatf(" and %0d more", n - 4)};
  for (longint c = used; c <= used + UpsetBound; c++)
    if (upset_lines.exists(c) && (upset_lines[c][FaultCorrected] || upset_lines[c][FaultUncorrectable])) begin
      s = {s, $sformatf(", corrected or uncorrectable line at %0d", c - used)};
      break;
    end
  return s;
endfunction

task automatic test_fault_campaign();
  int count;
  int gap;
  int tail;
  int interval;
  int passes;
  int mask = (1 << NumLine) - 1;
  int targets;
  int injected = 0;
  int used = 0, corrected = 0, uncorrectable = 0, missed = 0, overwritten = 0, never_read = 0;
  int by_time = 0, other_index = 0, unmatched = 0;
  int escaped;
  int lost;
  int first[int];
  int pending[longint];
  int by_unit[int][$];
  int missed_at[string];
  int unwritten_draws = 0;
  int unwritten_at[int];
  int uncredited[int];
  int unwritten_reads = 0;
  int order[$];
  int misses[$];
  real percent;
  real percent_all;
  int never_at[string];
  entry_t e;
  longint start_cycle;
  longint last_upset = 0;

  if (!$value$plusargs("upsets=%d", count)) count = 10_000;
  if (!$value$plusargs("upset_gap=%d", gap)) gap = 32;
  if (!$value$plusargs("upset_tail=%d", tail)) tail = 5_000;
  if (!$value$plusargs("scrub_interval=%d", interval)) interval = 1;
  max_cycles = core_cycles + longint'(count) * gap + tail + 1_500_000;

  targets = tb_upset_pkg::target_path.size();
  $display("%0d storage instances take upsets", targets);
  for (int t = 0; t < targets; t++) begin
    if (upset_unit(tb_upset_pkg::target_path[t]) < 0)
      sb.fail($sformatf("no fault source known for %s", tb_upset_pkg::target_path[t]));
    if (verbose > 0)
      $display("  %s: %0d words of %0d bits", tb_upset_pkg::target_path[t],
               tb_upset_pkg::target_depth[t], tb_upset_pkg::target_width[t]);
  end

  // setup, traffic and the scrubber
  core_setup();
  learn_stations(4, mask);
  e = '0;
  e[0] = 1'b1;
  e[31:16] = 16'(interval);
  tbl_write(TblSafety, UpsetScrubSelect, 0, e);
  @(negedge clk_core);
  fault_ack = '1;
  repeat (8) @(posedge clk_core);
  upset_monitor();
  @(negedge clk_core);
  upset_watch = 1;
  start_cycle = core_cycles;
  escaped = sb.errors;
  stop_traffic = 0;
  traffic(mask, $realtime + 1.0e12);
  wait_ns(5_000);

  // one upset every gap cycles, each on a word that holds no other
  while (injected < count) begin
    int t = rand_below(targets);
    int word = rand_below(tb_upset_pkg::target_depth[t]);
    longint key = (longint'(t) << 32) | longint'(word);
    tb_upset_pkg::upset_t u;
    if (tb_upset_pkg::request[t] >= 0) begin
      @(posedge clk_core);
      continue;
    end
    if (pending.exists(key)) begin
      if (tb_upset_pkg::upsets[pending[key]].state != tb_upset_pkg::UpsetArmed) pending.delete(key);
      continue;
    end

    // A word never written since reset holds no state and is written before any read, which the
    // checkers count, so it is drawn again.
    if (!tb_upset_pkg::is_written(t, word)) begin
      unwritten_draws++;
      if (unwritten_at.exists(t)) unwritten_at[t]++;
      else unwritten_at[t] = 1;
      continue;
    end
    u.target = t;
    u.word = word;
    u.bit_index = rand_below(tb_upset_pkg::target_width[t]);
    u.expected_index = -1;
    u.injected = -1;
    u.used = -1;
    u.state = tb_upset_pkg::UpsetQueued;
    tb_upset_pkg::upsets.push_back(u);
    pending[key] = tb_upset_pkg::upsets.size() - 1;
    tb_upset_pkg::request[t] = tb_upset_pkg::upsets.size() - 1;
    injected++;
    last_upset = core_cycles;
    repeat (gap) @(posedge clk_core);
  end

  // The scrubber reads what traffic did not. It comes back to every scrubbed word within about
  // one pass, so the wait ends a pass time and a tenth after the last upset, when every upset has
  // been read, or at the second pass that ends from now.
  repeat (tail) @(posedge clk_core);
  stop_traffic = 1;
  wait (traffic_running == 0);
  drain(100_000);
  tbl_read(TblSafety, UpsetScrubSelect, 0, e);
  passes = int'(e[47:32]);
  forever begin
    longint pass_cycles = longint'(e[84:64]);
    if (tb_upset_pkg::armed_count == 0 || int'(e[47:32]) >= passes + 2 || e[47:32] == 16'hffff)
      break;
    if (e[47:32] != 0 && core_cycles >= last_upset + pass_cycles + pass_cycles / 10) break;
    repeat (5_000) @(posedge clk_core);
    tbl_read(TblSafety, UpsetScrubSelect, 0, e);
  end
  if (e[85]) sb.fail("a scrub pass took more than 2^20 cycles");
  wait_ns(2_000);
  upset_watch = 0;
  escaped = sb.errors - escaped;
  lost = tsn_dpi_pending_all();

  // event cycles of the records, grouped by unit
  upset_event_cycles(unmatched);
  foreach (upset_records[i]) by_unit[int'(upset_records[i].rec.unit)].push_back(i);

  // judge each upset at its next use, in order of use, against the first record of its unit and
  // index in bound
  foreach (tb_upset_pkg::upsets[i]) begin
    if (tb_upset_pkg::upsets[i].state == tb_upset_pkg::UpsetOverwritten) overwritten++;
    else if (tb_upset_pkg::upsets[i].state != tb_upset_pkg::UpsetUsed) begin
      string p = tb_upset_pkg::target_path[tb_upset_pkg::upsets[i].target];
      never_read++;
      if (never_at.exists(p)) never_at[p]++;
      else never_at[p] = 1;
    end
    else order.push_back(i);
  end
  order.sort() with (tb_upset_pkg::upsets[item].used);
  foreach (order[j]) begin
    tb_upset_pkg::upset_t u = tb_upset_pkg::upsets[order[j]];
    string path = tb_upset_pkg::target_path[u.target];
    int unit = upset_unit(path);
    int spare;
    int want = upset_index(path, u.expected_index, spare);
    int found = -1;
    bit other = 0;
    used++;
    if (!by_unit.exists(unit)) by_unit[unit] = {};
    if (!first.exists(unit)) first[unit] = 0;
    while (first[unit] < by_unit[unit].size() &&
           upset_records[by_unit[unit][first[unit]]].event_cycle < u.used - UpsetBound)
      first[unit]++;
    for (int k = first[unit]; k < by_unit[unit].size(); k++) begin
      upset_record_t r = upset_records[by_unit[unit][k]];
      if (r.event_cycle > u.used + UpsetBound) break;
      if (r.claimed || r.event_cycle < u.used) continue;
      if (r.rec.fault_class != FaultCorrected && r.rec.fault_class != FaultUncorrectable) continue;
      if (!upset_index_match(r.rec.index, want, spare)) begin
        other = 1;
        continue;
      end
      found = by_unit[unit][k];
      break;
    end
    if (found >= 0) begin
      upset_records[found].claimed = 1;
      upset_records[found].upset = order[j];
      if (upset_records[found].rec.fault_class == FaultCorrected) corrected++;
      else uncorrectable++;
    end else begin
      missed++;
      if (other) other_index++;
      misses.push_back(order[j]);
      if (missed_at.exists(path)) missed_at[path]++;
      else missed_at[path] = 1;
    end
  end

  // every credit again, from the record's side
  foreach (upset_records[i]) begin
    upset_record_t r = upset_records[i];
    if (r.claimed) begin
      tb_upset_pkg::upset_t u = tb_upset_pkg::upsets[r.upset];
      string path = tb_upset_pkg::target_path[u.target];
      int spare;
      int want = upset_index(path, u.expected_index, spare);
      if (int'(r.rec.unit) != upset_unit(path) || !upset_index_match(r.rec.index, want, spare) ||
          r.event_cycle < u.used || r.event_cycle > u.used + UpsetBound)
        by_time++;
    end else if (r.rec.fault_class == FaultCorrected || r.rec.fault_class == FaultUncorrectable) begin
      if (uncredited.exists(int'(r.rec.unit))) uncredited[int'(r.rec.unit)]++;
      else uncredited[int'(r.rec.unit)] = 1;
    end
  end

  // printed once every record is credited, so that each shows the upset that took it
  foreach (misses[j]) begin
    tb_upset_pkg::upset_t u = tb_upset_pkg::upsets[misses[j]];
    string path = tb_upset_pkg::target_path[u.target];
    int spare;
    int want = upset_index(path, u.expected_index, spare);
    $display("MISS %s word %0d bit %0d, index 0x%04h expected, injected at cycle %0d, next use at cycle %0d (%0.1f ns), island saw%s",
             path, u.word, u.bit_index, want, u.injected, u.used, real'(u.used) * CorePs / 1000.0,
             upset_seen(upset_unit(path), u.used));
  end
  foreach (missed_at[p]) $display("  misses in %s: %0d", p, missed_at[p]);

  // result over every upset drawn; an upset overwritten before any read never reached a user
  percent = used > 0 ? 100.0 * real'(corrected + uncorrectable) / real'(used) : 0.0;
  percent_all = 100.0 * real'(corrected + uncorrectable + overwritten) / real'(injected);
  $display("fault campaign, seed %0d, scrub interval %0d, cycles %0d to %0d", seed, interval,
           start_cycle, core_cycles);
  $display("  %-26s %8d", "upsets drawn", injected);
  $display("  %-26s %8d", "used", used);
  $display("  %-26s %8d", "corrected", corrected);
  $display("  %-26s %8d", "reported uncorrectable", uncorrectable);
  $display("  %-26s %8d", "missed", missed);
  $display("  %-26s %8d", "overwritten before a read", overwritten);
  $display("  %-26s %8d", "never read", never_read);
  $display("  %-26s %8d", "escaped frames", escaped);
  $display("  %-26s %8.2f %%", "used, handled in bound", percent);
  $display("  %-26s %8.2f %%", "drawn, handled", percent_all);
  $display("  %-26s %8d", "credited by time alone", by_time);
  foreach (never_at[p]) $display("  never read in %s: %0d", p, never_at[p]);
  $display("%0d misses with a record of their unit in bound under another index", other_index);
  foreach (uncredited[unit])
    $display("%0d corrected or uncorrectable records of unit %0d credited to no upset", uncredited[unit], unit);
  $display("%0d draws fell on words not written since reset and were drawn again", unwritten_draws);
  foreach (unwritten_at[t])
    $display("  drawn again in %s: %0d", tb_upset_pkg::target_path[t], unwritten_at[t]);
  foreach (tb_upset_pkg::unwritten_reads[t])
    if (tb_upset_pkg::unwritten_reads[t] != 0) begin
      unwritten_reads += tb_upset_pkg::unwritten_reads[t];
      $display("  reads of unwritten words in %s: %0d", tb_upset_pkg::target_path[t],
               tb_upset_pkg::unwritten_reads[t]);
    end
  $display("%0d lost frames; %0d of %0d records without their class line", lost, unmatched,
           upset_records.size());
  $display("upset totals: drawn %0d used %0d corrected %0d uncorrectable %0d missed %0d overwritten %0d never_read %0d escaped %0d by_time %0d redrawn %0d unwritten_reads %0d",
           injected, used, corrected, uncorrectable, missed, overwritten, never_read, escaped,
           by_time, unwritten_draws, unwritten_reads);
  safety_status(e);
  if (e[15:0] != 0) $display("%0d fault events were lost at a full holding register or record FIFO", e[15:0]);

  if (by_time != 0) sb.fail($sformatf("%0d upsets credited with a record of another unit or index", by_time));
  if (unwritten_reads != 0) sb.fail($sformatf("%0d reads of words not written since reset", unwritten_reads));
  if (unmatched != 0)
    sb.fail($sformatf("%0d fault records have no class line in their event cycle", unmatched));
  if (used == 0) sb.fail("no upset was used");
  if (percent_all < 99.0)
    sb.fail($sformatf("%0.2f %% of drawn upsets corrected, reported within %0d cycles of their use or overwritten, below 99 %%",
                      percent_all, UpsetBound));
  if (escaped != 0) sb.fail($sformatf("%0d frames escaped", escaped));
  final_checks();
  finish($sformatf(", %0d upsets, %0d used, %0d missed, %0d never read, %0.2f %% of drawn handled",
                   injected, used, missed, never_read, percent_all));
endtask

task automatic run_faults_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "fault_campaign": test_fault_campaign();
    default: handled = 1'b0;
  endcase
endtask
