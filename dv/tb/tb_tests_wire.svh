// octets of the MAC merge sublayer on the line, and 10G receive starts next to a terminate

// the first nine octets of every packet on a watched line, {control, value} each
int wire_frame_count[NumLine];
int wire_fragment[NumLine];
int wire_continuations[NumLine];
int wire_most_fragments[NumLine];
int wire_starts[NumLine];
int wire_express[NumLine];
int wire_faults[NumLine];

function automatic void wire_reset();
  for (int p = 0; p < NumLine; p++) begin
    wire_frame_count[p] = -1;
    wire_fragment[p] = 0;
    wire_continuations[p] = 0;
    wire_most_fragments[p] = 0;
    wire_starts[p] = 0;
    wire_express[p] = 0;
    wire_faults[p] = 0;
  end
endfunction

function automatic string wire_text(bit [8:0] octets[$]);
  string s = "";
  foreach (octets[i]) begin
    if (i > 0) s = {s, " "};
    if (octets[i] == {1'b1, XgStart}) s = {s, "/S/"};
    else if (octets[i][8]) s = {s, $sformatf("/%02h/", octets[i][7:0])};
    else s = {s, $sformatf("%02h", octets[i][7:0])};
  end
  return s;
endfunction

// Eight octets before the data: a 7-octet preamble and the SFD or SMD, or for a continuation a
// 6-octet preamble, SMD-C and the fragment count. On XGMII the start character takes the place
// of the first preamble octet.
function automatic void wire_standard(int port, byte unsigned code, int fragment,
                                      ref bit [8:0] want[$]);
  int preamble = fragment >= 0 ? 6 : 7;
  want.delete();
  for (int i = 0; i < preamble; i++) want.push_back({1'b0, Preamble});
  if (port < NumXg) want[0] = {1'b1, XgStart};
  want.push_back({1'b0, code});
  if (fragment >= 0) want.push_back({1'b0, FragCount[fragment%4]});
endfunction

function automatic void wire_judge(int port, string line, bit [8:0] got[$]);
  bit [8:0] want[$];
  string kind;
  bit same;
  bit settled = got.size() >= 8 && !got[7][8];
  byte unsigned code = got.size() >= 8 ? got[7][7:0] : 8'h00;
  if (settled && (code == Sfd || code == SmdVerify || code == SmdRespond)) begin
    kind = code == Sfd ? "express frame" : "verify or respond";
    if (code == Sfd) wire_express[port]++;
    wire_standard(port, code, -1, want);
  end else if (settled && smd_start_index(code) >= 0) begin
    int count = wire_frame_count[port] < 0 ? smd_start_index(code) :
        (wire_frame_count[port] + 1) % 4;
    kind = $sformatf("SMD-S of frame count %0d", count);
    wire_standard(port, SmdStart[count], -1, want);
    wire_frame_count[port] = smd_start_index(code);
    wire_fragment[port] = 0;
    wire_starts[port]++;
  end else begin
    int count = wire_frame_count[port] < 0 ? 0 : wire_frame_count[port];
    kind = $sformatf("continuation %0d of frame count %0d", wire_fragment[port], count);
    wire_standard(port, SmdCont[count], wire_fragment[port], want);
    wire_fragment[port]++;
    wire_continuations[port]++;
    if (wire_fragment[port] > wire_most_fragments[port])
      wire_most_fragments[port] = wire_fragment[port];
  end
  same = got.size() >= 8;
  for (int i = 0; i < 8 && same; i++) same = got[i] == want[i];
  if (same) return;
  wire_faults[port]++;
  if (wire_faults[port] <= 3)
    sb.fail($sformatf("%s line of port %0d, %s at %0.3f us: %s, standard form %s", line, port,
                      kind, $realtime / 1.0e6, wire_text(got), wire_text(want)));
endfunction

task automatic wire_watch_xg(int port, bit transmit);
  string line = transmit ? "transmit" : "receive";
  bit [8:0] got[$];
  bit open = 0;
  bit judged = 0;
  forever begin
    logic [63:0] d;
    logic [7:0] c;
    if (transmit) begin
      @(posedge xg_tx_clk[port]);
      d = xgmii_txd[port];
      c = xgmii_txc[port];
    end else begin
      @(posedge xg_rx_clk[port]);
      d = xgmii_rxd[port];
      c = xgmii_rxc[port];
    end
    if (!open && c == 8'hFF && d == {8{XgIdle}}) continue;
    for (int lane = 0; lane < 8; lane++) begin
      bit [8:0] ch = {c[lane], d[8*lane+:8]};
      if (ch == {1'b1, XgStart}) begin
        if (open && !judged) wire_judge(port, line, got);
        got.delete();
        got.push_back(ch);
        open = 1;
        judged = 0;
        continue;
      end
      if (!open) continue;
      if (got.size() < 9) got.push_back(ch);
      if (!judged && (got.size() == 9 || ch[8])) begin
        wire_judge(port, line, got);
        judged = 1;
      end
      if (ch[8]) open = 0;
    end
  end
endtask

task automatic wire_watch_g(int port, bit transmit);
  string line = transmit ? "transmit" : "receive";
  int i = port - NumXg;
  bit [8:0] got[$];
  bit open = 0;
  bit judged = 0;
  forever begin
    bit enable;
    bit [8:0] ch;
    if (transmit) begin
      @(posedge g_tx_clk[i]);
      enable = gmii_tx_en[i];
      ch = {gmii_tx_er[i], gmii_txd[i]};
    end else begin
      @(posedge g_rx_clk[i]);
      enable = gmii_rx_dv[i];
      ch = {gmii_rx_er[i], gmii_rxd[i]};
    end
    if (!enable) begin
      if (open && !judged) wire_judge(port, line, got);
      open = 0;
      continue;
    end
    if (!open) begin
      got.delete();
      open = 1;
      judged = 0;
    end
    if (got.size() < 9) got.push_back(ch);
    if (!judged && got.size() == 9) begin
      wire_judge(port, line, got);
      judged = 1;
    end
  end
endtask

task automatic wire_watch(int port, bit transmit);
  fork
    if (port < NumXg) wire_watch_xg(port, transmit);
    else wire_watch_g(port, transmit);
  join_none
endtask

// Preemption active with verify_disable set on a 10G and a 1G port. Long class-0 frames out of
// each are preempted by class-7 frames, and a standard partner sends preempted frames into
// another port of each speed. Every packet on those four lines is compared with the standard
// octets before its data.
task automatic test_preempt_wire_format();
  int egress[2] = '{0, NumXg};
  int long_src[2] = '{2, NumXg + 2};
  int express_src[2] = '{3, NumXg + 3};
  int partner[2] = '{4, NumXg + 1};
  int sinks[2] = '{5, NumXg + 2};
  int long_count[2] = '{8, 4};
  int express_count[2] = '{40, 16};
  real express_gap[2] = '{150.0, 1_500.0};
  int frames_each = 6;
  bytes_t sent[2][$];
  int continuations_sent[2] = '{0, 0};
  merge_counters_t counts_first[2];
  int mask = 0;
  max_cycles = core_cycles + 600_000;
  foreach (egress[i]) mask |= (1 << egress[i]) | (1 << partner[i]);
  preempt_setup(mask, 1);
  foreach (egress[i]) begin
    merge_wait_active(egress[i]);
    merge_wait_active(partner[i]);
  end
  wire_reset();
  foreach (egress[i]) begin
    wire_watch(egress[i], 1);
    wire_watch(partner[i], 0);
  end
  learn_stations(1, (1 << egress[0]) | (1 << egress[1]) | (1 << sinks[0]) | (1 << sinks[1]));
  drain(5_000);

  // transmit: several continuations in a frame, so the fragment count runs on
  foreach (egress[i]) begin
    stream_frames(long_src[i], egress[i], long_count[i], 1500, 1500, 0, 0, 0);
    stream_frames(express_src[i], egress[i], express_count[i], 64, 64, ExpressPcp,
                  express_gap[i], 2.0 * express_gap[i]);
  end
  wait (senders == 0);
  drain(60_000);
  foreach (egress[i]) begin
    int p = egress[i];
    if (wire_most_fragments[p] < 2)
      sb.fail($sformatf({"port %0d sent %0d continuations in %0d SMD-S mPackets, at most %0d ",
                         "in one frame; the case needs two in one frame"}, p,
                        wire_continuations[p], wire_starts[p], wire_most_fragments[p]));
    if (mm_tx[p].preempted == 0) sb.fail($sformatf("port %0d: no preempted frame decoded", p));
    merge_check_sent(p);
  end

  // receive: frames of three to six mPackets from the partner, express frames between some
  taps_keep(1);
  foreach (partner[i]) begin
    bit ok;
    regs_merge_counters(partner[i], counts_first[i], ok);
  end
  foreach (partner[i]) begin
    automatic int n = i;
    senders++;
    fork
      begin
        for (int k = 0; k < frames_each; k++) begin
          mm_packet parts[$];
          int cuts[$];
          int pieces = 3 + k % 4;
          int len = random_between(64 * (pieces + 1), partner[n] < NumXg ? 1500 : 900);
          bytes_t p = preemptable_frame(partner[n], sinks[n], len);
          for (int j = 1; j < pieces; j++) cuts.push_back(merge_cut_of(len, pieces, j));
          mm_enc[partner[n]].split(p, cuts, parts);
          merge_send_parts(partner[n], sinks[n], parts, k % 2);
          sent[n].push_back(p);
          continuations_sent[n] += pieces - 1;
        end
        wait_port_idle(partner[n]);
        senders--;
      end
    join_none
  end
  wait (senders == 0);
  drain(60_000);
  foreach (partner[i]) begin
    merge_counters_t counts_last;
    merge_counters_t grown;
    bit ok;
    foreach (sent[i][k]) begin
      expect_ports($sformatf("frame %0d of the partner on port %0d", k, partner[i]), sent[i][k],
                   1 << sinks[i]);
      expect_same_bytes($sformatf("frame %0d of the partner on port %0d", k, partner[i]),
                        sent[i][k]);
    end
    regs_merge_counters(partner[i], counts_last, ok);
    grown.reassembled = counts_last.reassembled - counts_first[i].reassembled;
    grown.fragments_received = counts_last.fragments_received - counts_first[i].fragments_received;
    grown.assembly_errors = counts_last.assembly_errors - counts_first[i].assembly_errors;
    grown.smd_errors = counts_last.smd_errors - counts_first[i].smd_errors;
    if (ok && (grown.reassembled != frames_each || grown.fragments_received != continuations_sent[i] ||
               grown.assembly_errors != 0 || grown.smd_errors != 0))
      sb.fail($sformatf({"port %0d MAC merge counters grew by %0d reassembled, %0d fragments, ",
                         "%0d assembly errors, %0d SMD errors; %0d frames in %0d continuations ",
                         "were sent"}, partner[i], grown.reassembled, grown.fragments_received,
                        grown.assembly_errors, grown.smd_errors, frames_each,
                        continuations_sent[i]));
    merge_check_received(partner[i]);
  end

  merge_protocol_checks();
  regs_check_counters();
  final_checks();
  core_finish($sformatf({", 10G port %0d: %0d SMD-S, %0d continuations, up to %0d in a frame; ",
                         "1G port %0d: %0d, %0d, %0d; received %0d and %0d continuations"},
                        egress[0], wire_starts[egress[0]], wire_continuations[egress[0]],
                        wire_most_fragments[egress[0]], egress[1], wire_starts[egress[1]],
                        wire_continuations[egress[1]], wire_most_fragments[egress[1]],
                        continuations_sent[0], continuations_sent[1]));
endtask

// receive counters of one port, table port 7 select 0
typedef struct {
  longint passed;
  longint bytes;
  longint errors;
  longint length;
  longint disabled;
  longint abandoned;
} wire_rx_counts_t;

task automatic wire_read_rx(input int port, output wire_rx_counts_t c);
  bit [127:0] e;
  bit ok;
  regs_table_read(RegsTblArbiter, 0, port, e, ok);
  c.passed = longint'(e[31:0]);
  c.bytes = longint'(e[63:32]);
  c.errors = longint'(e[79:64]);
  c.length = longint'(e[95:80]);
  c.disabled = longint'(e[111:96]);
  c.abandoned = longint'(e[127:112]);
endtask

function automatic string wire_rx_text(wire_rx_counts_t c);
  return $sformatf("%0d passed, %0d bytes, %0d errors, %0d length, %0d disabled, %0d abandoned",
                   c.passed, c.bytes, c.errors, c.length, c.disabled, c.abandoned);
endfunction

function automatic wire_rx_counts_t wire_rx_delta(wire_rx_counts_t later, wire_rx_counts_t earlier);
  wire_rx_counts_t d;
  d.passed = later.passed - earlier.passed;
  d.bytes = later.bytes - earlier.bytes;
  d.errors = later.errors - earlier.errors;
  d.length = later.length - earlier.length;
  d.disabled = later.disabled - earlier.disabled;
  d.abandoned = later.abandoned - earlier.abandoned;
  return d;
endfunction

// polls until every frame has a copy on every port of mask, then checks the copies once each
task automatic wire_expect_copies(string what, bytes_t frames[$], int mask, real max_ns);
  realtime limit = $realtime + max_ns * 1000.0;
  bit done;
  do begin
    done = 1;
    foreach (frames[i])
      for (int p = 0; p < NumLine; p++)
        if (mask[p] && count_serial(p, frame_serial(frames[i])) == 0) done = 0;
    if (!done) wait_ns(250);
  end while (!done && $realtime < limit);
  foreach (frames[i]) begin
    expect_ports($sformatf("%s, frame %0d", what, i), frames[i], mask);
    expect_same_bytes($sformatf("%s, frame %0d", what, i), frames[i]);
  end
endtask

function automatic bytes_t wire_head(bytes_t b, int n);
  bytes_t h;
  for (int i = 0; i < n; i++) h.push_back(b[i]);
  return h;
endfunction

// A start in lane 4 of the word that holds a terminate in lanes 0 to 3, and a start after 200
// to 207 bytes of a frame with no terminate, on a 10G port with broadcast frames.
task automatic test_xgmii_rx_lane4();
  int src = 2;
  int flood = all_line_ports() & ~(1 << src);
  wire_rx_counts_t first;
  wire_rx_counts_t last;
  wire_rx_counts_t seen;
  int good = 0;
  longint good_bytes = 0;
  int open_frames = 0;
  max_cycles = core_cycles + 500_000;
  core_setup();
  taps_keep(1);
  wire_read_rx(src, first);

  for (int k = 0; k < 8; k++) begin
    line_opts_t o = default_opts();
    bytes_t pair[$];
    int len = 8 * random_between(8, 30) + k % 4;
    pair.push_back(make_frame(src, 2, 0, len));
    pair.push_back(make_frame(src, 2, 0, random_between(64, 200)));
    o.start_lane = 0;
    o.no_idle = 1;
    queue_on(src, pair[0], o);
    queue_on(src, pair[1]);
    wait_port_idle(src);
    wire_expect_copies($sformatf("terminate in lane %0d, start in lane 4 of its word", len % 8),
                       pair, flood, 10_000);
    good += 2;
    good_bytes += longint'(pair[0].size() + pair[1].size());
  end

  for (int k = 0; k < 8; k++) begin
    line_opts_t o = default_opts();
    bytes_t next_frame[$];
    bytes_t open_frame = wire_head(make_frame(src, 2, 0, 400), 200 + k);
    next_frame.push_back(make_frame(src, 2, 0, random_between(64, 200)));
    o.start_lane = 0;
    o.no_terminate = 1;
    queue_on(src, open_frame, o);
    queue_on(src, next_frame[0]);
    wait_port_idle(src);
    wire_expect_copies($sformatf("start after %0d bytes without a terminate", 200 + k), next_frame,
                       flood, 10_000);
    good++;
    good_bytes += longint'(next_frame[0].size());
    open_frames++;
  end

  drain(20_000);
  wire_read_rx(src, last);
  seen = wire_rx_delta(last, first);
  if (seen.passed != good || seen.bytes != good_bytes || seen.errors != open_frames ||
      seen.length != 0 || seen.disabled != 0 || seen.abandoned != 0)
    sb.fail($sformatf({"port %0d receive counters grew by %s; %0d good frames of %0d bytes and ",
                       "%0d frames ended by a start were sent"}, src, wire_rx_text(seen), good,
                      good_bytes, open_frames));
  regs_check_counters();
  final_checks();
  core_finish($sformatf(", port %0d counted %s", src, wire_rx_text(seen)));
endtask

// Control character 0x9C in place of data byte 0 of a 100-byte broadcast frame on a 10G port,
// with the start in lane 0 and in lane 4, each between good frames.
task automatic test_xgmii_rx_first_control();
  int src = 2;
  int flood = all_line_ports() & ~(1 << src);
  int lanes[2] = '{0, 4};
  max_cycles = core_cycles + 300_000;
  core_setup();
  taps_keep(1);

  foreach (lanes[i]) begin
    line_opts_t o = default_opts();
    bytes_t good[$];
    bytes_t bad[$];
    wire_rx_counts_t earlier;
    wire_rx_counts_t later;
    wire_rx_counts_t seen;
    string what = $sformatf("0x9C at data byte 0 with the start in lane %0d", lanes[i]);
    good.push_back(make_frame(src, 2, 0, random_between(64, 200)));
    bad.push_back(make_frame(src, 2, 0, 100));
    good.push_back(make_frame(src, 2, 0, random_between(64, 200)));
    wire_read_rx(src, earlier);
    o.start_lane = lanes[i];
    o.control_at = 0;
    send_frame(src, good[0]);
    send_on(src, bad[0], o);
    send_frame(src, good[1]);
    wait_port_idle(src);
    wire_expect_copies({what, ", good frames around it"}, good, flood, 10_000);
    wire_expect_copies(what, bad, 0, 0);
    wire_read_rx(src, later);
    seen = wire_rx_delta(later, earlier);
    if (seen.passed != 2 || seen.bytes != longint'(good[0].size() + good[1].size()) ||
        seen.errors != 1 || seen.length != 0 || seen.disabled != 0 || seen.abandoned != 0)
      sb.fail($sformatf("port %0d, %s: receive counters grew by %s; expected 2 passed, %0d bytes, 1 error",
                        src, what, wire_rx_text(seen), good[0].size() + good[1].size()));
  end

  drain(20_000);
  regs_check_counters();
  final_checks();
  core_finish("");
endtask

task automatic run_wire_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preempt_wire_format": test_preempt_wire_format();
    "xgmii_rx_lane4": test_xgmii_rx_lane4();
    "xgmii_rx_first_control": test_xgmii_rx_first_control();
    default: handled = 1'b0;
  endcase
endtask
