localparam int FrerMemberA = 0;
localparam int FrerMemberB = 1;
localparam int FrerCounterNames = 8;
localparam bit [47:0] FrerSourceBase = 48'h02_5A_00_00_00_00;
localparam bit [47:0] FrerDestBase = 48'h02_5D_00_00_00_00;
localparam bit [47:0] FrerGroupDest = 48'h01_5D_00_00_00_01;
localparam int FrerHeldNumber = 5;
localparam int FrerRule = 6;
localparam int RtagKeep = 0;
localparam int RtagStrip = 1;
localparam int RtagInsert = 2;

// copies of recovered frames seen on a port, by stream and number
class frer_tap extends frame_sink;
  frame_sink inner;
  int port;
  int seen[longint];
  int member[longint];
  int frames;
  int untagged;
  int stripped;

  function new(frame_sink inner, int port);
    this.inner = inner;
    this.port = port;
  endfunction

  // The scoreboard compares every byte with the model's copy, R-TAG included. A copy that lost
  // its R-TAG is counted under the number of the model's copy that it matched.
  virtual function void put(tb_frame f);
    int id, in_port, tclass;
    real t_in;
    int seq = -1;
    int at = 12;
    if (inner != null) inner.put(f);
    tsn_dpi_last_match(id, in_port, tclass, t_in);
    if (f.err || f.data.size() < 24) return;
    if (f.data[12] == 8'hF1 && f.data[13] == 8'hC1) begin
      seq = int'({f.data[16], f.data[17]});
      at = 18;
    end
    if (f.data[at] != 8'h88 || f.data[at+1] != 8'hB5) return;
    if (seq < 0 && {f.data[6], f.data[7]} != FrerSourceBase[47:32]) return;
    if (seq < 0 && id >= 0) begin
      seq = tsn_dpi_frame_seq(id, port);
      if (seq >= 0) stripped++;
    end
    if (seq >= 0) begin
      longint key = longint'({f.data[at+2], f.data[at+3]}) << 16 | longint'(seq);
      if (!seen.exists(key)) seen[key] = 0;
      seen[key]++;
      member[key] = f.data[at+4];
      frames++;
    end else begin
      // other tests' frames carry 0x88B5 too, so the source prefix tells member frames apart
      untagged++;
    end
  endfunction
endclass

frer_tap frer_taps[NumLine];
int frer_expected[NumLine][longint];
int frer_expected_member[NumLine][longint];
int stream_ways[256];
int stream_overflow;

function automatic longint frer_key(int stream, int seq);
  return longint'(stream) << 16 | longint'(seq & 16'hFFFF);
endfunction

// A salt in the source address moves a member to another set when its own is full.
int source_salt[int];

function automatic longint frer_source(int stream, int member, int salt = -1);
  if (salt < 0) salt = source_salt.exists(stream * 4 + member) ? source_salt[stream * 4 + member] : 0;
  return longint'(FrerSourceBase) | longint'(salt) << 24 | longint'(member) << 16 | longint'(stream);
endfunction

// DA, SA of the member, R-TAG, EtherType 0x88B5, then stream, member and fill
function automatic bytes_t frer_frame(int stream, int member, int seq, int len, longint da,
                                      bit with_tag = 1);
  bytes_t b;
  longint sa = frer_source(stream, member);
  for (int i = 5; i >= 0; i--) b.push_back(8'(da >> (8 * i)));
  for (int i = 5; i >= 0; i--) b.push_back(8'(sa >> (8 * i)));
  if (with_tag) begin
    b.push_back(8'hF1);
    b.push_back(8'hC1);
    b.push_back(8'h00);
    b.push_back(8'h00);
    b.push_back(8'(seq >> 8));
    b.push_back(8'(seq));
  end
  b.push_back(8'h88);
  b.push_back(8'hB5);
  b.push_back(8'(stream >> 8));
  b.push_back(8'(stream));
  b.push_back(8'(member));
  while (b.size() < len - 4) b.push_back(8'(rand_below(256)));
  to_dpi(b);
  tsn_dpi_fcs_append(dpi_buf, len - 4);
  return from_dpi(len);
endfunction

// stream entry of a member: a free way of its set, else an overflow entry
task automatic frer_identify(input int stream, input int member, input int handle, output bit ok);
  longint sa;
  int set;
  int index;
  ok = 0;
  for (int salt = 0; salt < 16; salt++) begin
    source_salt[stream * 4 + member] = salt;
    sa = frer_source(stream, member, salt);
    set = stream_set(sa, 0);
    if (stream_ways[set] < 4) break;
  end
  if (stream_ways[set] < 4) begin
    index = set * 4 + stream_ways[set];
    stream_ways[set]++;
  end else if (stream_overflow < 16) begin
    index = 1024 + stream_overflow;
    stream_overflow++;
  end else begin
    sb.fail($sformatf("no stream entry left for stream %0d member %0d", stream, member));
    return;
  end
  regs_stream_entry(index, sa, 0, handle, ok);
  tsn_dpi_stream_source(sa, 0, handle);
endtask

// R-TAG rule of an egress port, in the switch and in the model
task automatic frer_rule(input int port, input int rule, output bit ok);
  regs_table_write(RegsTblFrer, FrerRule, port, 128'(rule), ok);
  tsn_dpi_set_rtag_rule(port, rule);
endtask

// a stream entry with sequence generation and the number its next frame is given
task automatic frer_generating_stream(input int handle, input int next, output bit ok);
  bit [127:0] e = '0;
  bit ok_next;
  e[13] = 1;
  regs_table_write(RegsTblFrer, FrerStream, handle, e, ok);
  regs_table_write(RegsTblFrer, FrerHeldNumber, handle, 128'(next & 16'hFFFF), ok_next);
  ok &= ok_next;
  tsn_dpi_frer_generate_on(handle, 1);
  tsn_dpi_frer_generator_set(handle, next);
endtask

// a priority tag (VID 0) after the source address, with a new FCS
function automatic bytes_t frer_priority_tagged(bytes_t b, int pcp);
  bytes_t t = b[0:11];
  t.push_back(8'h81);
  t.push_back(8'h00);
  t.push_back(8'(pcp << 5));
  t.push_back(8'h00);
  for (int i = 12; i < b.size() - 4; i++) t.push_back(b[i]);
  to_dpi(t);
  tsn_dpi_fcs_append(dpi_buf, t.size());
  return from_dpi(t.size() + 4);
endfunction

task automatic frer_attach(int ports);
  for (int p = 0; p < NumLine; p++) begin
    if (!ports[p]) continue;
    if (p < NumXg) begin
      frer_taps[p] = new(xg_tx_mon[p].sink, p);
      xg_tx_mon[p].sink = frer_taps[p];
    end else begin
      frer_taps[p] = new(g_tx_mon[p-NumXg].sink, p);
      g_tx_mon[p-NumXg].sink = frer_taps[p];
    end
  end
  // the switch model knows no recovery, so its copies to these ports are optional
  tsn_dpi_set_optional_mask(ports);
endtask

task automatic frer_end_if_refused(bit ok);
  if (!ok && !$test$plusargs("run_on")) core_finish(", FRER configuration refused");
endtask

// a copy offered to an instance in the model, recorded for the checks of its port
int frer_expected_tagless[NumLine];

function automatic void frer_offer(int recovery, int port, int stream, int member, int seq);
  longint key = frer_key(stream, seq);
  if (tsn_dpi_frer_recover(recovery, seq) == 0) return;
  if (seq < 0) begin
    frer_expected_tagless[port]++;
    return;
  end
  if (!frer_expected[port].exists(key)) frer_expected[port][key] = 0;
  frer_expected[port][key]++;
  frer_expected_member[port][key] = member;
endfunction

task automatic frer_check_port(int port, bit check_member);
  if (frer_taps[port].untagged != frer_expected_tagless[port])
    sb.fail($sformatf("port %0d: %0d frames without an R-TAG, expected %0d", port,
                      frer_taps[port].untagged, frer_expected_tagless[port]));
  foreach (frer_taps[port].seen[key])
    if (!frer_expected[port].exists(key) || frer_taps[port].seen[key] != frer_expected[port][key])
      sb.fail($sformatf("port %0d: stream %0d number %0d delivered %0d times, expected %0d", port,
                        key >> 16, key & 16'hFFFF, frer_taps[port].seen[key],
                        frer_expected[port].exists(key) ? frer_expected[port][key] : 0));
  foreach (frer_expected[port][key]) begin
    if (!frer_taps[port].seen.exists(key))
      sb.fail($sformatf("port %0d: stream %0d number %0d never delivered", port, key >> 16,
                        key & 16'hFFFF));
    else if (check_member && frer_taps[port].member[key] != frer_expected_member[port][key])
      sb.fail($sformatf("port %0d: stream %0d number %0d delivered from member %0d, expected %0d",
                        port, key >> 16, key & 16'hFFFF, frer_taps[port].member[key],
                        frer_expected_member[port][key]));
  end
endtask

// counters of an instance against the model; the order-dependent ones only when asked
task automatic frer_check_counters(int recovery, bit ordered);
  int got[8];
  bit ok;
  string names[8] = '{"passed", "discarded", "out of order", "rogue", "lost", "tagless",
                      "resets", "latent-error resets"};
  regs_frer_counters(recovery, got, ok);
  if (!ok) return;
  for (int n = 0; n < 8; n++) begin
    int want = tsn_dpi_frer_counter(recovery, n);
    if (!ordered && (n == 2 || n == 4)) continue;
    if (got[n] != want)
      sb.fail($sformatf("instance %0d %s counter %0d, model %0d", recovery, names[n], got[n], want));
  end
endtask

// static destination of a stream: one port, or a group of ports
task automatic frer_destination(longint da, int mask, int group = 9);
  if ((mask & (mask - 1)) == 0) begin
    int port = $clog2(mask);
    fdb_write(da, 0, fdb_entry(da, 0, port, 1));
  end else begin
    mcast_write(da, 0, mask, group);
  end
  void'(tsn_dpi_fdb_static(da, 0, mask));
endtask

task automatic frer_send(int port, bytes_t b, int delay_bytes = 0);
  if (port < NumXg) begin
    repeat (delay_bytes) xg_drv[port].push(1, XgIdle);
  end else begin
    repeat (delay_bytes) g_drv[port-NumXg].chars.push_back(10'h000);
  end
  send_frame(port, b);
endtask

task automatic frer_setup(int ports);
  core_setup();
  frer_attach(ports);
  tsn_dpi_frer_reset();
  foreach (stream_ways[i]) stream_ways[i] = 0;
  stream_overflow = 0;
  source_salt.delete();
  for (int p = 0; p < NumLine; p++) begin
    frer_expected[p].delete();
    frer_expected_member[p].delete();
    frer_expected_tagless[p] = 0;
  end
  // learning would move each source between the member ports
  for (int p = 0; p < NumLine; p++) core_port(p, 1, 0);
endtask

// stream s recovers in instance 2s - 1 and, for a quarter of the streams, also in 2s, so the
// instances span the whole table and stream 0 wraps from 1023 to 0
function automatic int frer_stream_instance(int stream, int port_rank);
  return (2 * stream + 1023 + port_rank) % 1024;
endfunction

task automatic test_frer_streams();
  int egress = 2;
  int second = 3;
  int streams = 512;
  int rounds = 3;
  bit ok = 1;
  int instances = 0;
  // the group address takes the static way of set 372, which the address ending in 2 shares
  longint da = longint'(FrerDestBase) | 3;
  max_cycles = core_cycles + 4_000_000;
  frer_setup((1 << egress) | (1 << second));

  for (int s = 0; s < streams; s++) begin
    bit written;
    bit both = s % 4 == 0;
    regs_frer_instance(frer_stream_instance(s, 0), frer_default(), written);
    ok &= written;
    instances++;
    if (both) begin
      regs_frer_instance(frer_stream_instance(s, 1), frer_default(), written);
      ok &= written;
      instances++;
    end
    regs_frer_stream(s, both ? (1 << egress) | (1 << second) : 1 << egress,
                     frer_stream_instance(s, 0), written);
    ok &= written;
    if (!ok) break;
  end
  // every frame arrives with an R-TAG, which the insert rule keeps and the strip rule removes
  if (ok) begin
    bit written;
    frer_rule(egress, RtagInsert, written);
    ok &= written;
    frer_rule(second, RtagStrip, written);
    ok &= written;
  end
  frer_end_if_refused(ok);
  for (int s = 0; s < streams; s++) begin
    bit written;
    frer_identify(s, 0, s, written);
  end
  frer_destination(da, 1 << egress);
  frer_destination(FrerGroupDest, (1 << egress) | (1 << second));

  // every number of every stream from both member ports
  for (int r = 0; r < rounds; r++) begin
    for (int s = 0; s < streams; s++) begin
      bit both = s % 4 == 0;
      bytes_t b = frer_frame(s, 0, r, random_between(64, 128), both ? longint'(FrerGroupDest) : da);
      for (int copy = 0; copy < 2; copy++) begin
        frer_offer(frer_stream_instance(s, 0), egress, s, 0, r);
        if (both) frer_offer(frer_stream_instance(s, 1), second, s, 0, r);
      end
      fork
        frer_send(0, b);
        frer_send(1, b);
      join
    end
  end
  drain(200_000);

  frer_check_port(egress, 0);
  frer_check_port(second, 0);
  for (int s = 1; s < streams; s += 38) frer_check_counters(frer_stream_instance(s, 0), 0);
  for (int s = 0; s < streams; s += 148) begin
    frer_check_counters(frer_stream_instance(s, 0), 0);
    frer_check_counters(frer_stream_instance(s, 1), 0);
  end
  final_checks();
  core_finish($sformatf(", %0d instances, %0d and %0d recovered copies on ports %0d and %0d, %0d R-TAGs removed",
                        instances, frer_taps[egress].frames, frer_taps[second].frames, egress,
                        second, frer_taps[second].stripped));
endtask

// member A on a 10G port and member B on a 1G port with losses, gaps and swaps
task automatic test_frer_members();
  int port_a = 0;
  int port_b = NumXg;
  int egress = 2;
  int second = 3;
  int vector = 1;
  int match = 2;
  bit ok, written;
  int numbers = 64;
  frer_config_t c;
  max_cycles = core_cycles + 600_000;
  frer_setup((1 << egress) | (1 << second));
  regs_frer_instance(vector, frer_default(0, 8), ok);
  c = frer_default(1, 1);
  c.take_no_sequence = 1;
  regs_frer_instance(match, c, written);
  ok &= written;
  regs_frer_stream(10, (1 << egress) | (1 << second), vector, written);
  ok &= written;
  regs_frer_stream(11, (1 << egress) | (1 << second), vector, written);
  ok &= written;
  frer_rule(second, RtagStrip, written);
  ok &= written;
  frer_end_if_refused(ok);
  frer_identify(1, FrerMemberA, 10, written);
  frer_identify(1, FrerMemberB, 11, written);
  frer_destination(FrerGroupDest, (1 << egress) | (1 << second));

  // A copy on the 10G port starts 600 ns after one on the 1G port, well past the difference of
  // the receive latencies of the two port speeds, so copies arrive in the order sent. A 1G copy
  // spends at least 576 ns on the wire, so 200 ns after a 10G copy are enough.
  for (int k = 0; k < numbers; k++) begin
    int seq = k;
    bit lose_a = rand_below(8) == 0;
    bit lose_b = !lose_a && rand_below(6) == 0;
    bit swap = rand_below(10) == 0 && k + 1 < numbers;
    if (k % 16 == 15) begin
      seq = k + 20;  // a jump ahead of the history, counted as rogue
      lose_b = 1;
    end
    if (k % 16 == 8) begin
      frer_offer(vector, egress, 1, FrerMemberA, -1);
      frer_offer(match, second, 1, FrerMemberA, -1);
      frer_send(port_a, frer_frame(1, FrerMemberA, 0, 80, FrerGroupDest, 0));
      wait_ns(200);
    end
    if (!lose_a) begin
      frer_offer(vector, egress, 1, FrerMemberA, seq);
      frer_offer(match, second, 1, FrerMemberA, seq);
      frer_send(port_a, frer_frame(1, FrerMemberA, seq, random_between(64, 300), FrerGroupDest));
      wait_ns(200);
    end
    if (!lose_b) begin
      int b_seq = swap ? seq + 1 : seq;
      frer_offer(vector, egress, 1, FrerMemberB, b_seq);
      frer_offer(match, second, 1, FrerMemberB, b_seq);
      frer_send(port_b, frer_frame(1, FrerMemberB, b_seq, random_between(64, 128), FrerGroupDest));
      wait_port_idle(port_b);
      wait_ns(600);
      if (swap) begin
        frer_offer(vector, egress, 1, FrerMemberB, seq);
        frer_offer(match, second, 1, FrerMemberB, seq);
        frer_send(port_b, frer_frame(1, FrerMemberB, seq, random_between(64, 128), FrerGroupDest));
        wait_port_idle(port_b);
        wait_ns(600);
      end
    end
  end
  drain(100_000);

  frer_check_port(egress, 1);
  frer_check_port(second, 1);
  frer_check_counters(vector, 1);
  frer_check_counters(match, 1);
  final_checks();
  core_finish($sformatf(", %0d copies passed on port %0d, %0d on port %0d",
                        frer_taps[egress].frames, egress, frer_taps[second].frames, second));
endtask

// numbers through 65,535 and 0 with histories of 1, 2, 4 and 32, member B trailing by 0 to 3
task automatic test_frer_wrap();
  int egress = 2;
  int history[4] = '{1, 2, 4, 32};
  bit ok = 1;
  bit written;
  longint da = longint'(FrerDestBase) | 2;
  int generated_port = 3;
  int generator = 200;
  int first_number = 65530;
  longint generated_da = longint'(FrerDestBase) | 3;
  bit [127:0] held;
  max_cycles = core_cycles + 1_500_000;
  frer_setup(1 << egress);
  for (int n = 0; n < 16; n++) begin
    regs_frer_instance(20 + n, frer_default(0, history[n%4]), written);
    ok &= written;
    regs_frer_stream(100 + 2 * n, 1 << egress, 20 + n, written);
    ok &= written;
    regs_frer_stream(101 + 2 * n, 1 << egress, 20 + n, written);
    ok &= written;
  end
  frer_generating_stream(generator, first_number, written);
  ok &= written;
  frer_rule(generated_port, RtagInsert, written);
  ok &= written;
  frer_end_if_refused(ok);
  for (int n = 0; n < 16; n++) begin
    frer_identify(20 + n, FrerMemberA, 100 + 2 * n, written);
    frer_identify(20 + n, FrerMemberB, 101 + 2 * n, written);
  end
  frer_identify(60, FrerMemberA, generator, written);
  frer_destination(da, 1 << egress);
  frer_destination(generated_da, 1 << generated_port);

  // stream 20 + n has history n % 4 and lag n / 4; member B starts 128 bytes late, so that a
  // copy of A with the same number arrives first as the model assumes
  for (int k = -8; k < 11; k++) begin
    for (int n = 0; n < 16; n++) begin
      int stream = 20 + n;
      int lag = n / 4;
      if (k < 8) begin
        int seq = (k + 65536) & 16'hFFFF;
        frer_offer(stream, egress, stream, FrerMemberA, seq);
        frer_send(0, frer_frame(stream, FrerMemberA, seq, 64, da));
      end
      if (k - lag >= -8 && k - lag < 8) begin
        int seq = (k - lag + 65536) & 16'hFFFF;
        frer_offer(stream, egress, stream, FrerMemberB, seq);
        frer_send(1, frer_frame(stream, FrerMemberB, seq, 64, da), 128);
      end
      wait_ns(300);
    end
  end

  // Generated numbers run through the wrap on a port outside recovery, where the model requires
  // every copy. Frames with a priority tag take the R-TAG after it, and a frame with its own
  // R-TAG keeps it and leaves the held number alone.
  for (int k = 0; k < 12; k++) begin
    bytes_t b = frer_frame(60, FrerMemberA, k == 7 ? 7777 : 0, random_between(64, 100),
                           generated_da, k == 7);
    if (k % 5 == 2) b = frer_priority_tagged(b, 0);
    frer_send(4, b);
    wait_ns(200);
  end
  drain(50_000);

  frer_check_port(egress, 1);
  for (int n = 0; n < 16; n++) frer_check_counters(20 + n, 1);
  regs_table_read(RegsTblFrer, FrerHeldNumber, generator, held, written);
  if (written && int'(held[15:0]) != tsn_dpi_frer_generator_next(generator))
    sb.fail($sformatf("stream %0d held number %0d, model %0d", generator, held[15:0],
                      tsn_dpi_frer_generator_next(generator)));
  final_checks();
  core_finish($sformatf(", %0d copies passed, held number %0d after the wrap",
                        frer_taps[egress].frames, tsn_dpi_frer_generator_next(generator)));
endtask

// member copies of one number a few core cycles apart, and the FR-1 pattern, on one instance
task automatic test_frer_hazard();
  int egress = 2;
  int recovery = 5;
  bit ok, written;
  int seq = 65000;
  longint da = longint'(FrerDestBase) | 2;
  max_cycles = core_cycles + 1_500_000;
  frer_setup(1 << egress);
  regs_frer_instance(recovery, frer_default(0, 4), ok);
  regs_frer_stream(30, 1 << egress, recovery, written);
  ok &= written;
  regs_frer_stream(31, 1 << egress, recovery, written);
  ok &= written;
  frer_rule(egress, RtagStrip, written);
  ok &= written;
  frer_end_if_refused(ok);
  frer_identify(5, FrerMemberA, 30, written);
  frer_identify(5, FrerMemberB, 31, written);
  frer_destination(da, 1 << egress);

  // B starts 0 to 15 lane pairs (3.2 ns each) after A, under every phase of the two port clocks
  for (int round = 0; round < 6; round++) begin
    for (int d = 0; d < 16; d++) begin
      bytes_t a = frer_frame(5, FrerMemberA, seq, 64, da);
      bytes_t b = frer_frame(5, FrerMemberB, seq, 64, da);
      frer_offer(recovery, egress, 5, FrerMemberA, seq);
      frer_offer(recovery, egress, 5, FrerMemberB, seq);
      fork
        frer_send(0, a);
        frer_send(1, b, 4 * d);
      join
      seq = (seq + 1) & 16'hFFFF;
      wait_ns(300 + rand_below(7));
    end

    // FR-1: n from A, n - 1 from B shortly after, then n from B
    for (int d = 0; d < 8; d++) begin
      frer_offer(recovery, egress, 5, FrerMemberA, (seq + 1) & 16'hFFFF);
      frer_offer(recovery, egress, 5, FrerMemberB, seq);
      frer_offer(recovery, egress, 5, FrerMemberB, (seq + 1) & 16'hFFFF);
      fork
        frer_send(0, frer_frame(5, FrerMemberA, (seq + 1) & 16'hFFFF, 64, da));
        begin
          frer_send(1, frer_frame(5, FrerMemberB, seq, 64, da), 4 * d);
          frer_send(1, frer_frame(5, FrerMemberB, (seq + 1) & 16'hFFFF, 64, da));
        end
      join
      seq = (seq + 2) & 16'hFFFF;
      wait_ns(400);
    end
  end
  drain(50_000);

  frer_check_port(egress, 0);
  frer_check_counters(recovery, 0);
  final_checks();
  core_finish($sformatf(", %0d copies passed, %0d R-TAGs removed", frer_taps[egress].frames,
                        frer_taps[egress].stripped));
endtask

// member A while one port's queue is full, member B after it drained
task automatic test_frer_admission();
  int full = NumXg;
  int other = NumXg + 1;
  int filler = 4;
  int inst_full = 40;
  int inst_other = 41;
  bit ok, written;
  longint filler_da = longint'(FrerDestBase) | 8;
  int rounds = 4;
  int drops[8];
  max_cycles = core_cycles + 2_000_000;
  frer_setup((1 << full) | (1 << other));
  regs_frer_instance(inst_full, frer_default(), ok);
  regs_frer_instance(inst_other, frer_default(), written);
  ok &= written;
  regs_frer_stream(40, (1 << full) | (1 << other), inst_full, written);
  ok &= written;
  regs_frer_stream(41, (1 << full) | (1 << other), inst_full, written);
  ok &= written;
  frer_rule(other, RtagStrip, written);
  ok &= written;
  frer_end_if_refused(ok);
  frer_identify(7, FrerMemberA, 40, written);
  frer_identify(7, FrerMemberB, 41, written);
  frer_destination(FrerGroupDest, (1 << full) | (1 << other));
  frer_destination(filler_da, 1 << full);

  // three frames of 12 cells fill the class 0 queue of the 1G port to its limit of 36 cells
  set_limits(36, 4096, total_limit_reset(), 16);
  for (int r = 0; r < rounds; r++) begin
    int cells;
    int queued;
    realtime limit;
    for (int k = 0; k < 4; k++) send_frame(filler, make_frame(filler, 0, 0, 1522, 0, 0, 0, filler_da));
    wait_port_idle(filler);
    wait_ns(500);
    frer_offer(inst_other, other, 7, FrerMemberA, 100 + r);
    frer_send(0, frer_frame(7, FrerMemberA, 100 + r, 64, FrerGroupDest));

    // member B once the port has sent and returned every cell of the filler
    limit = $realtime + 80_000_000.0;
    do begin
      wait_ns(2_000);
      port_cells(full, cells, queued);
    end while (cells != 0 && $realtime < limit);
    if (cells != 0) sb.fail($sformatf("port %0d still holds %0d cells after 80 us", full, cells));
    frer_offer(inst_full, full, 7, FrerMemberB, 100 + r);
    frer_offer(inst_other, other, 7, FrerMemberB, 100 + r);
    frer_send(1, frer_frame(7, FrerMemberB, 100 + r, 64, FrerGroupDest));
    limit = $realtime + 20_000_000.0;
    while (frer_taps[full].frames < r + 1 && $realtime < limit) wait_ns(200);
    wait_ns(2_000);
  end
  drain(100_000);
  set_limits(2048, 4096, total_limit_reset(), 16);

  frer_check_port(full, 1);
  frer_check_port(other, 1);
  frer_check_counters(inst_full, 1);
  frer_check_counters(inst_other, 1);
  read_drops(drops);
  final_checks();
  core_finish($sformatf(", numbers on port %0d from member B: %0d of %0d, recovery drops %0d", full,
                        frer_taps[full].frames, rounds, drops[RegsDropRecovery]));
endtask

// stream faults of the FRER unit seen on the fault record port
int frer_faults[$];

task automatic frer_fault_watch();
  forever begin
    @(posedge clk_core);
    if (fault_rec_valid && fault_rec.fault_class == FaultStream && fault_rec.unit == UnitFrer)
      frer_faults.push_back(int'(fault_rec.index));
  end
endtask

// PTP time in whole milliseconds, the unit of the recovery timers
function automatic longint frer_ptp_msec();
  return longint'(dut.ptp_now[79:32]) * 1000 + longint'(dut.ptp_now[31:0]) / 1_000_000;
endfunction

// one member stops delivering, and the difference of the two paths leaves its bound
task automatic test_frer_latent();
  int egress = 2;
  int recovery = 50;
  // the clock runs at 250 ns a core cycle, so a millisecond of the timers takes 4,000 cycles
  // (7.5 us), which still leaves the walk of 1,024 instances room in every millisecond
  int incr_ns = 250;
  int both_msec = 3;
  int alone_msec = 3;
  frer_config_t c;
  bit ok, written;
  int seq = 0;
  int model_faults = 0;
  int model_faults_both = 0;
  int faults_before = 0;
  int ticks = 0;
  longint msec;
  longint start_msec;
  longint now_msec;
  longint da = longint'(FrerDestBase) | 2;
  max_cycles = core_cycles + 400_000;
  frer_setup(1 << egress);
  c = frer_default(0, 16);
  c.latent_enable = 1;
  c.latent_paths = 2;
  c.latent_difference = 4;
  c.latent_period_msec = 1;
  c.latent_reset_msec = 100;
  regs_frer_instance(recovery, c, ok);
  regs_frer_stream(50, 1 << egress, recovery, written);
  ok &= written;
  regs_frer_stream(51, 1 << egress, recovery, written);
  ok &= written;
  frer_end_if_refused(ok);
  frer_identify(50, FrerMemberA, 50, written);
  frer_identify(50, FrerMemberB, 51, written);
  frer_destination(da, 1 << egress);
  fork
    frer_fault_watch();
  join_none
  core_write(CoreRegTimeIncrFrac, 0);
  core_write(CoreRegTimeIncrNs, incr_ns);

  // both members for three milliseconds, then member A alone for three; the model's timer
  // counts the same millisecond boundaries of the PTP time as the unit's walk
  msec = frer_ptp_msec();
  start_msec = msec;
  while (msec < start_msec + both_msec + alone_msec) begin
    bit both = msec < start_msec + both_msec;
    frer_offer(recovery, egress, 50, FrerMemberA, seq);
    frer_send(0, frer_frame(50, FrerMemberA, seq, 64, da));
    wait_ns(300);
    if (both) begin
      frer_offer(recovery, egress, 50, FrerMemberB, seq);
      frer_send(1, frer_frame(50, FrerMemberB, seq, 64, da));
    end
    seq++;
    wait_ns(400);
    now_msec = frer_ptp_msec();
    while (msec < now_msec) begin
      model_faults += tsn_dpi_frer_tick();
      msec++;
      ticks++;
    end
    if (both) begin
      faults_before = frer_faults.size();
      model_faults_both = model_faults;
    end
  end
  drain(20_000);

  if (faults_before != 0) sb.fail($sformatf("%0d stream faults while both members delivered", faults_before));
  if (model_faults_both != 0) sb.fail($sformatf("the model raised %0d latent errors while both members delivered", model_faults_both));
  if (model_faults == 0) sb.fail("the model raised no latent error, the case is void");
  if (frer_faults.size() == 0) sb.fail("no stream fault after member B stopped");
  foreach (frer_faults[i])
    if (frer_faults[i] != recovery)
      sb.fail($sformatf("stream fault with index %0d, instance %0d", frer_faults[i], recovery));
  frer_check_port(egress, 1);
  frer_check_counters(recovery, 1);
  final_checks();
  core_finish($sformatf(", %0d stream faults, model %0d, %0d timer milliseconds", frer_faults.size(),
                        model_faults, ticks));
endtask

task automatic run_frer_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "frer_streams": test_frer_streams();
    "frer_members": test_frer_members();
    "frer_wrap": test_frer_wrap();
    "frer_hazard": test_frer_hazard();
    "frer_admission": test_frer_admission();
    "frer_latent": test_frer_latent();
    default: handled = 1'b0;
  endcase
endtask

`include "tb_tests_corner.svh"
