// per-stream filtering and policing tests of tb_top, selected by +test=NAME

localparam int PsfpSelMap = 0;
localparam int PsfpSelFilter = 1;
localparam int PsfpSelCountLow = 2;
localparam int PsfpSelCountHigh = 3;
localparam int PsfpSelStatus = 4;
localparam int PsfpSelMeter = 5;
localparam int PsfpSelIsolation = 7;
localparam int PsfpWildcard = 1024;
localparam int PsfpStep = 512;
localparam longint PsfpScale = 4096;

// meter model, indexed by meter number, refreshed by step count
longint psfp_cir[256];
longint psfp_cbs[256];
longint psfp_eir[256];
longint psfp_ebs[256];
bit psfp_coupling[256];
longint psfp_committed[256];
longint psfp_excess[256];
longint psfp_next_refresh[256];
int psfp_pcp_meter[8];
int psfp_frames[256];
int psfp_passed[256];
int psfp_red[256];
int psfp_yellow[256];
int psfp_pcp_passed[8];
int psfp_pcp_red[8];
longint psfp_cycle;
longint psfp_offset;
bit psfp_probe_on;

// cycle of the first refresh of meter m after cycle t, where step = cycle - offset
function automatic longint psfp_refresh_after(int m, longint t);
  longint phase;
  phase = (psfp_offset + 2 * m + 3) % PsfpStep;
  return t + 1 + ((phase - (t + 1) % PsfpStep + 2 * PsfpStep) % PsfpStep);
endfunction

function automatic void psfp_refresh_until(int m, longint t);
  longint cbs, ebs, tc, te, over;
  cbs = psfp_cbs[m] * PsfpScale;
  ebs = psfp_ebs[m] * PsfpScale;
  while (psfp_next_refresh[m] < t) begin
    tc = psfp_committed[m] + psfp_cir[m];
    te = psfp_excess[m] + psfp_eir[m];
    over = 0;
    if (tc > cbs) begin
      over = tc - cbs;
      tc = cbs;
    end
    if (psfp_coupling[m]) te += over;
    if (te > ebs) te = ebs;
    psfp_committed[m] = tc;
    psfp_excess[m] = te;
    psfp_next_refresh[m] += PsfpStep;
  end
endfunction

// color-blind two-rate meter, a red frame takes no tokens
function automatic bit psfp_meter_frame(int m, int bytes, longint t);
  longint b;
  psfp_refresh_until(m, t);
  b = longint'(bytes) * PsfpScale;
  psfp_frames[m]++;
  if (psfp_committed[m] >= b) begin
    psfp_committed[m] -= b;
    psfp_passed[m]++;
    return 1;
  end
  if (psfp_excess[m] >= b) begin
    psfp_excess[m] -= b;
    psfp_passed[m]++;
    psfp_yellow[m]++;
    return 1;
  end
  psfp_red[m]++;
  return 0;
endfunction

// meter reads of the shared-meter test, in the order of the model
typedef struct {
  int pcp;
  longint t;
} psfp_read_t;

psfp_read_t psfp_reads[$];

// The probe takes only the time of each frame at the filtering unit, from the core clock and
// the unit's step count. The verdicts come from the model above.
task automatic psfp_probe();
  frame_desc_t d;
  logic [8:0] step;
  bit offset_known;
  offset_known = 0;
  forever begin
    @(posedge clk_core);
    psfp_cycle++;
    if (!(dut.u_psfp.in_valid && dut.u_psfp.in_ready)) continue;
    d = dut.u_psfp.in_desc;
    step = dut.u_psfp.step_q;
    if (step[0]) sb.fail("probe sees a frame accepted at an odd step");
    if (!offset_known) begin
      psfp_offset = (psfp_cycle - longint'(step)) % PsfpStep;
      offset_known = 1;
    end
    if (!psfp_probe_on || d.drop != DropNone || d.stream_valid || !d.parse.vlan_valid) continue;
    if (psfp_pcp_meter[d.parse.pcp] < 0) continue;
    if (psfp_meter_frame(psfp_pcp_meter[d.parse.pcp], int'(d.length), psfp_cycle + 6))
      psfp_pcp_passed[d.parse.pcp]++;
    else psfp_pcp_red[d.parse.pcp]++;
    psfp_reads.push_back('{pcp: int'(d.parse.pcp), t: psfp_cycle + 6});
  end
endtask

task automatic psfp_start();
  foreach (psfp_pcp_meter[p]) psfp_pcp_meter[p] = -1;
  psfp_pcp_passed = '{default: 0};
  psfp_pcp_red = '{default: 0};
  psfp_reads.delete();
  psfp_cycle = 0;
  fork
    psfp_probe();
  join_none
  // the probe learns the step phase from these frames
  learn_stations(1, (1 << NumLine) - 1);
endtask

task automatic psfp_filter(int f, int max_sdu, bit block, int meter);
  entry_t e;
  e = '0;
  e[15:0] = 16'(max_sdu);
  e[16] = block;
  e[24] = meter >= 0;
  e[32:25] = 8'(meter < 0 ? 0 : meter);
  tbl_write(TblPsfp, PsfpSelFilter, f, e);
endtask

// a filter for each priority of frames without a stream handle, -1 for none
task automatic psfp_wildcard(int row[8]);
  entry_t e;
  e = '0;
  for (int p = 0; p < 8; p++) if (row[p] >= 0) e[9*p+:9] = {1'b1, 8'(row[p])};
  tbl_write(TblPsfp, PsfpSelMap, PsfpWildcard, e);
endtask

task automatic psfp_meter(int m, longint cir, longint cbs, longint eir, longint ebs,
                          bit coupling);
  entry_t e;
  e = '0;
  e[23:0] = 24'(cir);
  e[43:24] = 20'(cbs);
  e[67:44] = 24'(eir);
  e[87:68] = 20'(ebs);
  e[88] = coupling;
  tbl_write(TblPsfp, PsfpSelMeter, m, e);
  psfp_cir[m] = cir;
  psfp_cbs[m] = cbs;
  psfp_eir[m] = eir;
  psfp_ebs[m] = ebs;
  psfp_coupling[m] = coupling;
  psfp_committed[m] = cbs * PsfpScale;
  psfp_excess[m] = ebs * PsfpScale;
  psfp_next_refresh[m] = psfp_refresh_after(m, psfp_cycle);
endtask

task automatic psfp_counters(input int f, output longint unsigned c[6]);
  entry_t low;
  entry_t high;
  tbl_read(TblPsfp, PsfpSelCountLow, f, low);
  tbl_read(TblPsfp, PsfpSelCountHigh, f, high);
  for (int k = 0; k < 4; k++) c[k] = low[32*k+:32];
  for (int k = 0; k < 2; k++) c[4+k] = high[32*k+:32];
endtask

// tagged frames of one priority from one port to another at line rate
task automatic psfp_burst(int src, int dst, int pcp, int frames);
  for (int k = 0; k < frames; k++) begin
    send_on(src, make_frame(src, 0, dst, 64 + rand_below(1459), 1, pcp, 1));
  end
  wait_port_idle(src);
endtask

// two meters on 10G ports: 2 Gb/s with one bucket, 5 Gb/s plus 1 Gb/s excess with coupling
task automatic test_psfp_meters();
  int row[8];
  int tx_before[2];
  longint unsigned c[6];
  string figures;
  max_cycles = core_cycles + 1_500_000;
  core_setup();
  psfp_start();
  psfp_meter(10, 240 * PsfpScale, 3000, 0, 0, 0);
  psfp_meter(11, 600 * PsfpScale, 4000, 120 * PsfpScale, 2000, 1);
  psfp_filter(1, 0, 0, 10);
  psfp_filter(2, 0, 0, 11);
  foreach (row[p]) row[p] = -1;
  row[5] = 1;
  row[6] = 2;
  psfp_wildcard(row);
  psfp_pcp_meter[5] = 10;
  psfp_pcp_meter[6] = 11;
  psfp_probe_on = 1;
  tsn_dpi_set_optional_mask((1 << 2) | (1 << 3));
  tx_before[0] = sb.tx_frames[2];
  tx_before[1] = sb.tx_frames[3];
  fork
    psfp_burst(0, 2, 5, 300);
    psfp_burst(1, 3, 6, 300);
  join
  drain(40_000);
  psfp_probe_on = 0;
  tsn_dpi_set_optional_mask(0);
  for (int i = 0; i < 2; i++) begin
    int m;
    m = 10 + i;
    if (psfp_frames[m] != 300)
      sb.fail($sformatf("meter %0d saw %0d frames at the filter unit, 300 sent", m, psfp_frames[m]));
    if (sb.tx_frames[2+i] - tx_before[i] != psfp_passed[m])
      sb.fail($sformatf("port %0d sent %0d metered frames, the model passes %0d", 2 + i,
                        sb.tx_frames[2+i] - tx_before[i], psfp_passed[m]));
    psfp_counters(1 + i, c);
    if (c[0] != 300 || c[1] != 300 || c[3] != 300)
      sb.fail($sformatf("filter %0d counts %0d matching, %0d passing the gate, %0d passing SDU",
                        1 + i, c[0], c[1], c[3]));
    if (c[5] != longint'(psfp_red[m]))
      sb.fail($sformatf("filter %0d counts %0d red frames, the model %0d", 1 + i, c[5],
                        psfp_red[m]));
    figures = {figures, $sformatf(", meter %0d passed %0d of %0d", m, psfp_passed[m],
                                  psfp_frames[m])};
  end
  if (psfp_red[10] == 0 || psfp_passed[10] == 0) sb.fail("the 2 Gb/s meter did not both pass and drop");
  final_checks();
  finish(figures);
endtask

// Meter state read back against the model. A refresh of the meter between the request and the
// response would leave the expected value open, so the read is repeated after it.
task automatic psfp_check_tokens(int m);
  entry_t e;
  longint t0;
  longint t1;
  for (int attempt = 0; attempt < 4; attempt++) begin
    t0 = psfp_cycle;
    tbl_read(TblPsfp, PsfpSelMeter + 1, m, e);
    t1 = psfp_cycle;
    if (psfp_refresh_after(m, t0) > t1) begin
      psfp_refresh_until(m, t1 + 1);
      if (longint'(e[31:0]) != psfp_committed[m] || longint'(e[63:32]) != psfp_excess[m])
        sb.fail($sformatf("meter %0d holds committed 0x%08h excess 0x%08h, the model 0x%08h 0x%08h",
                          m, e[31:0], e[63:32], psfp_committed[m], psfp_excess[m]));
      return;
    end
    wait_ns(100);
  end
  sb.fail($sformatf("every read of meter %0d met a refresh", m));
endtask

// Two filters on two 10G ports share one meter. The second frame of each pair starts 0 to 15
// lane pairs after the first, so the two reads of the meter fall 2 to about 26 cycles apart, and
// the random pause between pairs moves them across the meter's refresh.
task automatic test_psfp_shared_meter();
  localparam int Meter = 20;
  localparam int Rounds = 24;
  int row[8];
  int tx_before[2];
  int pcp[2] = '{5, 6};
  int gaps[int];
  int close_pairs = 0;
  int straddled = 0;
  longint unsigned c[6];
  string figures;
  max_cycles = core_cycles + 1_500_000;
  core_setup();
  psfp_start();

  // 533 Mb/s committed and 133 Mb/s excess against about 3.8 Gb/s offered, so the run ends red
  psfp_meter(Meter, 64 * PsfpScale, 30_000, 16 * PsfpScale, 20_000, 1);
  psfp_filter(1, 0, 0, Meter);
  psfp_filter(2, 0, 0, Meter);
  foreach (row[p]) row[p] = -1;
  row[pcp[0]] = 1;
  row[pcp[1]] = 2;
  psfp_wildcard(row);
  psfp_pcp_meter[pcp[0]] = Meter;
  psfp_pcp_meter[pcp[1]] = Meter;
  psfp_probe_on = 1;
  tsn_dpi_set_optional_mask((1 << 2) | (1 << 3));
  tx_before[0] = sb.tx_frames[2];
  tx_before[1] = sb.tx_frames[3];

  for (int round = 0; round < Rounds; round++) begin
    for (int d = 0; d < 16; d++) begin
      bytes_t a = make_frame(0, 0, 2, 64 + rand_below(64), 1, pcp[0], 1);
      bytes_t b = make_frame(1, 0, 3, 64 + rand_below(64), 1, pcp[1], 1);
      fork
        send_frame(0, a);
        begin
          repeat (4 * d) xg_drv[1].push(1, XgIdle);
          send_frame(1, b);
        end
      join
      wait_ns(300 + rand_below(200));
    end
  end
  wait_port_idle(0);
  wait_port_idle(1);
  drain(40_000);
  psfp_probe_on = 0;
  tsn_dpi_set_optional_mask(0);
  psfp_check_tokens(Meter);

  // spacing of the reads of the two filters
  for (int i = 1; i < psfp_reads.size(); i++) begin
    longint gap = psfp_reads[i].t - psfp_reads[i-1].t;
    if (psfp_reads[i].pcp == psfp_reads[i-1].pcp || gap > 16) continue;
    close_pairs++;
    if (gaps.exists(int'(gap))) gaps[int'(gap)]++;
    else gaps[int'(gap)] = 1;
    if (psfp_refresh_after(Meter, psfp_reads[i-1].t) < psfp_reads[i].t) straddled++;
  end
  for (int gap = 2; gap <= 16; gap += 2)
    if (!gaps.exists(gap))
      sb.fail($sformatf("no two frames of the filters reached the meter %0d cycles apart", gap));
  if (straddled == 0) sb.fail("no refresh fell between two close frames of the filters");

  if (psfp_frames[Meter] != 2 * 16 * Rounds)
    sb.fail($sformatf("meter %0d saw %0d frames at the filter unit, %0d sent", Meter,
                      psfp_frames[Meter], 2 * 16 * Rounds));
  for (int i = 0; i < 2; i++) begin
    if (sb.tx_frames[2+i] - tx_before[i] != psfp_pcp_passed[pcp[i]])
      sb.fail($sformatf("port %0d sent %0d metered frames, the model passes %0d", 2 + i,
                        sb.tx_frames[2+i] - tx_before[i], psfp_pcp_passed[pcp[i]]));
    psfp_counters(1 + i, c);
    if (c[0] != 16 * Rounds || c[5] != longint'(psfp_pcp_red[pcp[i]]))
      sb.fail($sformatf("filter %0d counts %0d matching and %0d red, the model %0d and %0d",
                        1 + i, c[0], c[5], 16 * Rounds, psfp_pcp_red[pcp[i]]));
    figures = {figures, $sformatf(", filter %0d passed %0d of %0d", 1 + i, psfp_pcp_passed[pcp[i]],
                                  16 * Rounds)};
  end
  if (psfp_yellow[Meter] == 0 || psfp_red[Meter] == 0)
    sb.fail($sformatf("the shared meter passed %0d frames on excess tokens and dropped %0d",
                      psfp_yellow[Meter], psfp_red[Meter]));
  final_checks();
  finish($sformatf("%s, %0d on excess tokens, %0d red, %0d close pairs, %0d with a refresh between",
                   figures, psfp_yellow[Meter], psfp_red[Meter], close_pairs, straddled));
endtask

// a frame over the maximum SDU blocks its filter until the status is cleared
task automatic test_psfp_max_sdu();
  int row[8];
  int tx_before;
  entry_t e;
  longint unsigned c[6];
  int lengths[$] = '{500, 500, 500, 900, 500, 500, 0, 500, 500, 1000, 500};
  max_cycles = core_cycles + 600_000;
  core_setup();
  psfp_start();
  psfp_filter(3, 800, 1, -1);
  foreach (row[p]) row[p] = -1;
  row[4] = 3;
  psfp_wildcard(row);
  tsn_dpi_set_optional_mask(1 << 5);
  tx_before = sb.tx_frames[5];
  foreach (lengths[k]) begin
    if (lengths[k] == 0) begin
      tbl_read(TblPsfp, PsfpSelStatus, 3, e);
      if (e[0] != 1'b1) sb.fail("filter 3 not blocked after a 900-byte frame");
      tbl_write(TblPsfp, PsfpSelStatus, 3, 128'h1);
      tbl_read(TblPsfp, PsfpSelStatus, 3, e);
      if (e[0] != 1'b0) sb.fail("filter 3 still blocked after the clear");
      continue;
    end
    send_on(4, make_frame(4, 0, 5, lengths[k], 1, 4, 1));
    wait_port_idle(4);
    wait_ns(3000);
  end
  drain(20_000);
  tsn_dpi_set_optional_mask(0);
  // three pass before the oversize frame and two after the clear
  if (sb.tx_frames[5] - tx_before != 5)
    sb.fail($sformatf("port 5 sent %0d frames, 5 pass the SDU check", sb.tx_frames[5] - tx_before));
  psfp_counters(3, c);
  if (c[0] != 10 || c[3] != 5 || c[4] != 5)
    sb.fail($sformatf("filter 3 counts %0d matching, %0d passing SDU, %0d not passing", c[0],
                      c[3], c[4]));
  final_checks();
  finish($sformatf(", %0d of 10 frames passed the SDU check", sb.tx_frames[5] - tx_before));
endtask

// receive cuts on port 6 isolate it, and its frames are dropped until software releases it
task automatic test_psfp_isolation();
  int tx_before;
  int tx_other;
  entry_t e;
  max_cycles = core_cycles + 800_000;
  core_setup();
  psfp_start();
  tbl_write(TblPsfp, PsfpSelIsolation, 0, 128'({8'd3, 16'(1 << 6)}));
  tsn_dpi_set_optional_mask(1 << 7);
  tx_before = sb.tx_frames[7];
  tx_other = sb.tx_frames[1];
  for (int k = 0; k < 5; k++) send_on(6, make_frame(6, 0, 7, 64 + rand_below(1459)));
  for (int k = 0; k < 3; k++) send_on(6, make_frame(6, 0, 7, 2000));
  wait_port_idle(6);
  wait_ns(3000);
  if (port_isolated !== NumLine'(1 << 6))
    sb.fail($sformatf("port_isolated is %h after three cuts on port 6", port_isolated));
  if (!fault_line[FaultStream]) sb.fail("no stream fault line for the isolated port");
  tbl_read(TblPsfp, PsfpSelIsolation, 1, e);
  if (e[NumLine-1:0] != NumLine'(1 << 6)) sb.fail($sformatf("isolation status reads %h", e));
  for (int k = 0; k < 5; k++) begin
    send_on(6, make_frame(6, 0, 7, 64 + rand_below(1459)));
    send_on(0, make_frame(0, 0, 1, 64 + rand_below(1459)));
  end
  wait_port_idle(6);
  wait_port_idle(0);
  drain(20_000);
  if (sb.tx_frames[7] - tx_before != 5)
    sb.fail($sformatf("port 7 sent %0d frames, 5 from before the isolation",
                      sb.tx_frames[7] - tx_before));
  tbl_write(TblPsfp, PsfpSelIsolation, 1, 128'(1 << 6));
  if (port_isolated !== '0) sb.fail("port 6 still isolated after the release");
  fault_ack[FaultStream] = 1'b1;
  wait_ns(20);
  fault_ack[FaultStream] = 1'b0;

  // the frames after the release are required, so the drain waits for them
  tsn_dpi_set_optional_mask(0);
  for (int k = 0; k < 5; k++) send_on(6, make_frame(6, 0, 7, 64 + rand_below(1459)));
  wait_port_idle(6);
  drain(20_000);
  if (sb.tx_frames[7] - tx_before != 10)
    sb.fail($sformatf("port 7 sent %0d frames, 10 expected after the release",
                      sb.tx_frames[7] - tx_before));
  if (sb.tx_frames[1] - tx_other != 5) sb.fail("port 0 traffic lost while port 6 was isolated");
  final_checks();
  finish(", port 6 isolated after 3 cuts and released");
endtask

// frames of streams without a filter pass unchanged, checked byte for byte by the model
task automatic test_psfp_unmatched();
  int row[8];
  max_cycles = core_cycles + 600_000;
  core_setup();
  psfp_start();
  psfp_meter(12, 0, 0, 0, 0, 0);
  psfp_filter(4, 0, 0, 12);
  foreach (row[p]) row[p] = -1;
  row[7] = 4;
  psfp_wildcard(row);
  tbl_write(TblPsfp, PsfpSelMap, 5, 128'({8{1'b1, 8'd4}}));
  fork
    for (int k = 0; k < 60; k++) send_on(0, make_frame(0, 0, 1, 64 + rand_below(1459)));
    for (int k = 0; k < 60; k++)
      send_on(1, make_frame(1, 0, 0, 64 + rand_below(1459), 1, rand_below(7), 1));
  join
  wait_port_idle(0);
  wait_port_idle(1);
  drain(20_000);
  final_checks();
  regs_check_counters();
  finish("");
endtask

// forwarding result of the tagged frames from port 0: priority 1 passes the stream gate and takes
// its ipv as the class, priority 2 keeps the class of its pcp
int psfp_ipv_seen;
int psfp_ipv_wrong;
bit psfp_ipv_on;

task automatic psfp_ipv_probe(int ipv);
  frame_desc_t d;
  while (psfp_ipv_on) begin
    @(posedge clk_core);
    if (!(dut.u_fwd.out_valid && dut.u_fwd.out_ready)) continue;
    d = dut.u_fwd.out_desc;
    if (d.drop != DropNone || d.in_port != PortW'(0) || !d.parse.vlan_valid) continue;
    psfp_ipv_seen++;
    if (d.tclass != ClassW'(d.parse.pcp == 3'd1 ? ipv : d.parse.pcp) || d.pcp != d.parse.pcp) begin
      psfp_ipv_wrong++;
      if (psfp_ipv_wrong <= 4)
        sb.fail($sformatf("pcp %0d ipv %0d/%0d left forwarding with class %0d pcp %0d",
                          d.parse.pcp, d.ipv_valid, d.ipv, d.tclass, d.pcp));
    end
  end
endtask

// the internal priority value of an open stream gate selects the class of every copy, and the
// tag keeps its pcp
task automatic test_psfp_ipv();
  localparam int Gate = 5;
  localparam int GateList = 13 + Gate;
  localparam int Ipv = 6;
  entry_t e;
  int row[8];
  max_cycles = core_cycles + 600_000;
  core_setup();
  psfp_start();

  // stream gate list: one entry, always open, with an ipv
  e = '0;
  e[31:0] = 32'd20_000;
  e[32] = 1'b1;
  e[45:42] = {1'b1, 3'(Ipv)};
  tbl_write(TblGate, 0, GateList << 8, e);
  e = '0;
  e[31:0] = 32'd20_000;
  e[72:64] = 9'd1;
  tbl_write(TblGate, 3, GateList << 8, e);
  tbl_write(TblGate, 2, GateList << 8, '0);
  tbl_write(TblGate, 4, GateList << 8, '0);
  for (int k = 0; k < 50; k++) begin
    tbl_read(TblGate, 4, GateList << 8, e);
    if (e[82]) break;
    wait_ns(2_000);
  end
  if (!e[82]) sb.fail("stream gate list not running");

  // priority 1 through the gate, priority 2 matches no filter
  psfp_filter(3, 0, 0, -1);
  tbl_read(TblPsfp, PsfpSelFilter, 3, e);
  e[17] = 1'b1;
  e[23:18] = 6'(Gate);
  tbl_write(TblPsfp, PsfpSelFilter, 3, e);
  foreach (row[p]) row[p] = -1;
  row[1] = 3;
  psfp_wildcard(row);

  // class of each frame leaving forwarding; the PCP_CLASS map is the identity
  psfp_ipv_seen = 0;
  psfp_ipv_wrong = 0;
  psfp_ipv_on = 1;
  fork
    psfp_ipv_probe(Ipv);
  join_none

  for (int k = 0; k < 30; k++) begin
    int pcp = (k % 3 == 2) ? 2 : 1;
    longint da = (k % 5 == 4) ? 48'hFFFF_FFFF_FFFF : -1;
    send_on(0, make_frame(0, 0, 1 + k % 4, 64 + rand_below(1459), 1, pcp, 1, da));
  end
  wait_port_idle(0);
  // the six broadcasts queue on the 1G ports for up to 74 us behind the 10G line rate
  drain(100_000);
  psfp_ipv_on = 0;
  if (psfp_ipv_seen != 30)
    sb.fail($sformatf("%0d of 30 tagged frames from port 0 left forwarding", psfp_ipv_seen));
  final_checks();
  finish($sformatf(", %0d frames classed by the stream gate ipv", psfp_ipv_seen - psfp_ipv_wrong));
endtask

task automatic run_psfp_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "psfp_meters": test_psfp_meters();
    "psfp_shared_meter": test_psfp_shared_meter();
    "psfp_max_sdu": test_psfp_max_sdu();
    "psfp_isolation": test_psfp_isolation();
    "psfp_unmatched": test_psfp_unmatched();
    "psfp_ipv": test_psfp_ipv();
    default: handled = 1'b0;
  endcase
endtask
