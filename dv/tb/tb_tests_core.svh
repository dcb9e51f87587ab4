// core feature tests of tb_top, selected by +test=NAME through run_core_test

// register map, same values as sw/tsn_regs.h
localparam bit [15:0] CoreRegId = 16'h0000;
localparam bit [15:0] CoreRegVersion = 16'h0004;
localparam bit [15:0] CoreRegScratch = 16'h0008;
localparam bit [15:0] CoreRegStatus = 16'h000C;
localparam bit [15:0] CoreRegNumCells = 16'h0010;
localparam bit [15:0] CoreRegNumCopies = 16'h0014;
localparam bit [15:0] CoreRegSwitchCtrl = 16'h0100;
localparam bit [15:0] CoreRegPcpClass = 16'h0104;
localparam bit [15:0] CoreRegAgePeriod = 16'h0108;
localparam bit [15:0] CoreRegQueueCellLimit = 16'h0200;
localparam bit [15:0] CoreRegPortCellLimit = 16'h0204;
localparam bit [15:0] CoreRegTotalCellLimit = 16'h0208;
localparam bit [15:0] CoreRegCopyReserve = 16'h020C;
localparam bit [15:0] CoreRegTimeIncrNs = 16'h0300;
localparam bit [15:0] CoreRegTimeIncrFrac = 16'h0304;
localparam bit [15:0] CoreRegPortCtrl = 16'h0400;
localparam bit [15:0] CoreRegTblAddr = 16'h0800;
localparam bit [15:0] CoreRegTblCmd = 16'h0804;
localparam bit [15:0] CoreRegTblData = 16'h0810;

localparam bit [31:0] CoreIdValue = 32'h5453_4E00;
localparam bit [31:0] SwitchVlanAware = 32'h1;
localparam bit [31:0] SwitchAgeEnable = 32'h2;
localparam bit [31:0] PortEnable = 32'h1;
localparam bit [31:0] PortLearn = 32'h2;
localparam bit [31:0] PortIngressFilter = 32'h4;
localparam bit [31:0] TblStart = 32'h1;
localparam bit [31:0] TblWrite = 32'h2;
localparam bit [31:0] TblBusy = 32'h1;
localparam bit [31:0] TblDone = 32'h2;
localparam bit [31:0] TblError = 32'h4;
localparam bit [31:0] TblTimeout = 32'h8;
localparam bit [31:0] TblInitDone = 32'h100;

localparam bit [1:0] RespOkay = 2'b00;
localparam bit [1:0] RespSlverr = 2'b10;
localparam bit [1:0] RespDecerr = 2'b11;

typedef bit [127:0] entry_t;

// passes frames on to the scoreboard and keeps them for the test
class core_tap extends frame_sink;
  frame_sink inner;
  int port;
  bit keep;
  tb_frame frames[$];

  function new(frame_sink inner, int port);
    this.inner = inner;
    this.port = port;
  endfunction

  virtual function void put(tb_frame f);
    if (keep) frames.push_back(f);
    if (inner != null) inner.put(f);
  endfunction
endclass

core_tap tx_tap[NumLine];
core_tap start_tap[NumLine];
core_tap rx_tap[NumLine];
int unsigned buffer_cells;
int unsigned buffer_copies;

// register and table access
task automatic core_write(bit [15:0] addr, bit [31:0] data);
  bit [1:0] resp;
  csr.write(addr, data, resp);
  if (resp != RespOkay) sb.fail($sformatf("write of 0x%04h answered %0d", addr, resp));
endtask

task automatic core_read(bit [15:0] addr, output bit [31:0] data);
  bit [1:0] resp;
  csr.read(addr, data, resp);
  if (resp != RespOkay) sb.fail($sformatf("read of 0x%04h answered %0d", addr, resp));
endtask

function automatic bit [31:0] tbl_addr_value(int port, int sel, int index);
  return (32'(port) << 24) | (32'(sel) << 16) | 32'(index & 16'hFFFF);
endfunction

// one table access; status is the last TBL_CMD read
task automatic tbl_access(input int port, input int sel, input int index, input bit write,
                          inout entry_t data, output bit [31:0] status);
  int polls;
  if (write) for (int n = 0; n < 4; n++) core_write(CoreRegTblData + 16'(4 * n), data[32*n+:32]);
  core_write(CoreRegTblAddr, tbl_addr_value(port, sel, index));
  core_write(CoreRegTblCmd, write ? (TblStart | TblWrite) : TblStart);
  do begin
    core_read(CoreRegTblCmd, status);
    polls++;
  end while ((status & TblBusy) != 0 && polls < 4000);
  if (!write && (status & (TblError | TblTimeout | TblBusy)) == 0)
    for (int n = 0; n < 4; n++) core_read(CoreRegTblData + 16'(4 * n), data[32*n+:32]);
endtask

task automatic tbl_write(int port, int sel, int index, entry_t data);
  bit [31:0] status;
  tbl_access(port, sel, index, 1, data, status);
  if ((status & (TblBusy | TblError | TblTimeout)) != 0 || (status & TblDone) == 0)
    sb.fail($sformatf("table write port %0d table %0d index %0d status 0x%08h", port, sel, index,
                      status));
endtask

task automatic tbl_read(input int port, input int sel, input int index, output entry_t data);
  bit [31:0] status;
  data = '0;
  tbl_access(port, sel, index, 0, data, status);
  if ((status & (TblBusy | TblError | TblTimeout)) != 0 || (status & TblDone) == 0)
    sb.fail($sformatf("table read port %0d table %0d index %0d status 0x%08h", port, sel, index,
                      status));
endtask

// port control in the switch and in the model
task automatic core_port(int port, bit enable, bit learn = 1, bit filter = 0, int pvid = 1,
                         int pcp = 0);
  bit [31:0] value = (enable ? PortEnable : 0) | (learn ? PortLearn : 0) |
      (filter ? PortIngressFilter : 0) | (32'(pcp & 7) << 4) | (32'(pvid & 12'hFFF) << 16);
  core_write(CoreRegPortCtrl + 16'(4 * port), value);
  tsn_dpi_set_port(port, enable, learn, filter, pvid, pcp);
endtask

task automatic install_taps();
  for (int p = 0; p < NumXg; p++) begin
    tx_tap[p] = new(xg_tx_mon[p].sink, p);
    start_tap[p] = new(xg_tx_mon[p].start_sink, p);
    rx_tap[p] = new(xg_rx_mon[p].sink, p);
    xg_tx_mon[p].sink = tx_tap[p];
    xg_tx_mon[p].start_sink = start_tap[p];
    xg_rx_mon[p].sink = rx_tap[p];
  end
  for (int p = 0; p < NumG; p++) begin
    tx_tap[NumXg+p] = new(g_tx_mon[p].sink, NumXg + p);
    start_tap[NumXg+p] = new(g_tx_mon[p].start_sink, NumXg + p);
    rx_tap[NumXg+p] = new(g_rx_mon[p].sink, NumXg + p);
    g_tx_mon[p].sink = tx_tap[NumXg+p];
    g_tx_mon[p].start_sink = start_tap[NumXg+p];
    g_rx_mon[p].sink = rx_tap[NumXg+p];
  end
endtask

task automatic taps_keep(bit on);
  for (int p = 0; p < NumLine; p++) begin
    tx_tap[p].keep = on;
    start_tap[p].keep = on;
    rx_tap[p].keep = on;
    if (on) begin
      tx_tap[p].frames.delete();
      start_tap[p].frames.delete();
      rx_tap[p].frames.delete();
    end
  end
endtask

// every line port on, host port off unless the run has a host sink
task automatic core_setup();
  bit [31:0] value;
  install_taps();
  core_read(CoreRegNumCells, value);
  buffer_cells = value;
  core_read(CoreRegNumCopies, value);
  buffer_copies = value;
  if (buffer_cells != Cfg.num_cells)
    sb.fail($sformatf("NUM_CELLS reads %0d, the build has %0d", buffer_cells, Cfg.num_cells));
  if (buffer_copies != Cfg.num_copies)
    sb.fail($sformatf("NUM_COPIES reads %0d, the build has %0d", buffer_copies, Cfg.num_copies));
  for (int p = 0; p < NumLine; p++) core_port(p, 1);
  core_port(HostPort, host_enable != 0);
  // the transmit outputs before the first clock edge in reset are not frames
  for (int p = 0; p < NumXg; p++) begin
    xg_tx_mon[p].odd_chars = 0;
    xg_tx_mon[p].data_outside = 0;
  end
  tx_counters_clear();
endtask

// frames
function automatic longint frame_serial(input bytes_t d);
  int off = 12;
  while (off + 4 <= d.size() && ((d[off] == 8'h81 && d[off+1] == 8'h00) ||
                                 (d[off] == 8'h88 && d[off+1] == 8'hA8)))
    off += 4;
  if (off + 6 > d.size() || d[off] != 8'h88 || d[off+1] != 8'hB5) return -1;
  return longint'({d[off+2], d[off+3], d[off+4], d[off+5]});
endfunction

function automatic bytes_t make_frame(int src, int kind, int dst, int len, int tag = 0,
                                      int pcp = 0, int vid = 0, longint da = -1,
                                      longint sa = -1);
  int n = tsn_dpi_gen_directed(src, kind, dst, len, tag, pcp, vid, dpi_buf);
  if (da >= 0) for (int i = 0; i < 6; i++) dpi_buf[i] = 8'(da >> (8 * (5 - i)));
  if (sa >= 0) for (int i = 0; i < 6; i++) dpi_buf[6+i] = 8'(sa >> (8 * (5 - i)));
  tsn_dpi_fcs_append(dpi_buf, n - 4);
  return from_dpi(n);
endfunction

task automatic send_frame(int port, bytes_t b, int extra_gap = 0);
  line_opts_t o = default_opts();
  o.extra_gap = extra_gap;
  send_on(port, b, o);
endtask

// unit table entries from the tables chapter
localparam int FdbSelect = 0;
localparam int VlanSelect = 1;
localparam int GroupSelect = 2;
localparam int StaticWay = 3;

// +no_counters turns the missing layouts into notes, as in the register checks of tb_top
function automatic void format_missing(string what);
  if ($test$plusargs("no_counters")) $display("note: %s: entry layout not given in the register chapter", what);
  else sb.fail({what, ": entry layout not given in the register chapter"});
endfunction

localparam bit HaveUnitLayouts = 1;

// set of a key: bit i is the XOR of the key bits at positions i, i + 10, ...
function automatic int fdb_set(longint mac, int vid);
  bit [59:0] key = {12'(vid), 48'(mac)};
  bit [9:0] set = '0;
  for (int b = 0; b < 60; b++) set[b%10] ^= key[b];
  return int'(set);
endfunction

function automatic entry_t fdb_entry(longint mac, int vid, int dest, bit is_static,
                                     bit mcast = 0);
  entry_t e = '0;
  e[47:0] = 48'(mac);
  e[59:48] = 12'(vid);
  e[67:60] = 8'(dest);
  e[68] = mcast;
  e[70] = is_static;
  e[71] = 1;
  return e;
endfunction

// the age bit belongs to the aging sweep
function automatic bit fdb_entry_equal(entry_t a, entry_t b);
  a[69] = 0;
  b[69] = 0;
  return a == b;
endfunction

task automatic fdb_write(longint mac, int vid, entry_t e);
  tbl_write(TblFwd, FdbSelect, fdb_set(mac, vid) * 4 + StaticWay, e);
endtask

task automatic fdb_read(input longint mac, input int vid, output entry_t e);
  tbl_read(TblFwd, FdbSelect, fdb_set(mac, vid) * 4 + StaticWay, e);
endtask

// the valid entry of a key in any way of its set, or zero
task automatic fdb_find(input longint mac, input int vid, output entry_t found);
  entry_t e;
  found = '0;
  for (int way = 0; way < 4; way++) begin
    tbl_read(TblFwd, FdbSelect, fdb_set(mac, vid) * 4 + way, e);
    if (e[71] && e[47:0] == 48'(mac) && e[59:48] == 12'(vid)) found = e;
  end
endtask

// multicast group g for (mac, vid) with a port mask
task automatic mcast_write(longint mac, int vid, int mask, int group = 5);
  entry_t e = '0;
  e[12:0] = 13'(mask);
  tbl_write(TblFwd, GroupSelect, group, e);
  fdb_write(mac, vid, fdb_entry(mac, vid, group, 1, 1));
endtask

task automatic vlan_write(int vid, bit valid, int member, int untag);
  entry_t e = '0;
  entry_t back;
  e[12:0] = 13'(member);
  e[25:13] = 13'(untag);
  e[26] = valid;
  tbl_write(TblFwd, VlanSelect, vid, e);
  tbl_read(TblFwd, VlanSelect, vid, back);
  if (back != e) sb.fail($sformatf("VLAN %0d entry reads back %h, written %h", vid, back, e));
endtask

// transmit counters of the egress scheduler against the transmit monitors
int tx_frames_base[NumLine];

function automatic int tx_monitor_frames(int p);
  return p < NumXg ? xg_tx_mon[p].frames : g_tx_mon[p-NumXg].frames;
endfunction

task automatic tx_counters_clear();
  for (int p = 0; p < NumLine; p++) begin
    tbl_write(TblSched, 0, p, '1);
    tx_frames_base[p] = tx_monitor_frames(p);
  end
endtask

task automatic tx_counters_check();
  entry_t e;
  for (int p = 0; p < NumLine; p++) begin
    int seen = tx_monitor_frames(p) - tx_frames_base[p];
    tbl_read(TblSched, 0, p, e);
    if (e[31:0] != seen || e[63:32] != 0 || e[95:64] != 0)
      sb.fail($sformatf("port %0d transmit counters: %0d started, %0d underruns, %0d editor drops; %0d frames seen",
                        p, e[31:0], e[63:32], e[95:64], seen));
  end
endtask

// receive counters of the ingress arbiter against the model's counts since reset
task automatic regs_compare_rx_counters();
  entry_t e;
  for (int p = 0; p < NumLine; p++) begin
    longint passed = tsn_dpi_counter(p, CntRxOk) + tsn_dpi_counter(p, CntRxFilter) +
        tsn_dpi_counter(p, CntRxAdmission);
    longint errored = tsn_dpi_counter(p, CntRxFcs) + tsn_dpi_counter(p, CntRxError) +
        tsn_dpi_counter(p, CntRxCut);
    tbl_read(TblArb, 0, p, e);
    if (e[31:0] != 32'(passed) || e[79:64] != 16'(errored) ||
        e[95:80] != 16'(tsn_dpi_counter(p, CntRxLength)) || e[111:96] != 0)
      sb.fail($sformatf("port %0d receive counters %0d passed, %0d errors, %0d length, %0d disabled; model %0d, %0d, %0d, 0",
                        p, e[31:0], e[79:64], e[95:80], e[111:96], passed, errored,
                        tsn_dpi_counter(p, CntRxLength)));
  end
endtask

// frames released without a queued copy, by reason
task automatic read_drops(output int drops[8]);
  entry_t e;
  for (int r = 0; r < 8; r++) begin
    tbl_read(TblBufmgr, 2, r, e);
    drops[r] = int'(e[31:0]);
  end
endtask

// free cells and copies from the buffer manager status entry
task automatic read_free(output int cells, output int copies);
  entry_t e;
  tbl_read(TblBufmgr, 0, 0, e);
  cells = int'(e[15:0]);
  copies = int'(e[31:16]);
  if (cells == buffer_cells && copies == buffer_copies && (e[47:32] != 0 || e[63:48] != 0 || !e[64]))
    sb.fail($sformatf("buffer idle but status reads %0d cells in use, %0d copies reserved, drops idle %0d",
                      e[47:32], e[63:48], e[64]));
endtask

// cells counted against a port and its queues
task automatic port_cells(input int port, output int cells, output int queue_sum);
  entry_t e;
  tbl_read(TblBufmgr, 3, port, e);
  cells = int'(e[15:0]);
  queue_sum = 0;
  for (int c = 0; c < NumClasses; c++) begin
    tbl_read(TblBufmgr, 1, 8 * port + c, e);
    queue_sum += int'(e[63:48]);
  end
endtask

task automatic wait_idle_buffer(string where, real max_ns = 20_000);
  int cells, copies;
  realtime limit = $realtime + max_ns * 1000.0;
  do begin
    read_free(cells, copies);
    if (cells < 0) return;
    if (cells == buffer_cells && copies == buffer_copies) break;
    wait_ns(500);
  end while ($realtime < limit);
  if (cells != buffer_cells || copies != buffer_copies)
    sb.fail($sformatf("%s: %0d of %0d cells and %0d of %0d copies free", where, cells,
                      buffer_cells, copies, buffer_copies));
endtask

function automatic int count_serial(int port, longint serial);
  int n = 0;
  foreach (tx_tap[port].frames[i]) if (frame_serial(tx_tap[port].frames[i].data) == serial) n++;
  return n;
endfunction


// every copy of a frame on exactly the ports of mask, once each
function automatic void expect_ports(string what, input bytes_t sent, input int mask);
  longint serial = frame_serial(sent);
  for (int p = 0; p < NumLine; p++) begin
    int n = count_serial(p, serial);
    if (n != int'(mask[p]))
      sb.fail($sformatf("%s: serial %0d left port %0d %0d times, expected %0d", what, serial, p, n,
                        mask[p]));
  end
endfunction

// as expect_ports, with one port left unchecked
function automatic void expect_ports_except(string what, input bytes_t sent, input int mask, input int skip);
  longint serial = frame_serial(sent);
  for (int p = 0; p < NumLine; p++) begin
    int n = count_serial(p, serial);
    if (p == skip) begin
      if (n > 1) sb.fail($sformatf("%s: serial %0d left port %0d %0d times", what, serial, p, n));
      continue;
    end
    if (n != int'(mask[p]))
      sb.fail($sformatf("%s: serial %0d left port %0d %0d times, expected %0d", what, serial, p, n,
                        mask[p]));
  end
endfunction

// bytes of every copy of a frame equal to the bytes sent
function automatic void expect_same_bytes(string what, input bytes_t sent);
  longint serial = frame_serial(sent);
  for (int p = 0; p < NumLine; p++)
    foreach (tx_tap[p].frames[i]) begin
      if (frame_serial(tx_tap[p].frames[i].data) != serial) continue;
      if (tx_tap[p].frames[i].data != sent)
        sb.fail($sformatf("%s: copy on port %0d differs from the frame sent", what, p));
    end
endfunction

function automatic int all_line_ports();
  return (1 << NumLine) - 1;
endfunction

task automatic test_fdb_learn_forward();
  longint st0 = tsn_dpi_gen_station(0, 0);
  longint st1 = tsn_dpi_gen_station(1, 0);
  longint aged = tsn_dpi_gen_station(4, 1);
  longint fixed = 64'h0000_0255_0000_0033;
  int period = 4;
  real sweep;
  realtime t_learn;
  entry_t e, back;
  bytes_t f[$];
  max_cycles = core_cycles + 150_000;
  core_setup();
  taps_keep(1);

  // unknown destination floods, the reply is unicast
  f.push_back(make_frame(0, 0, 1, 128));
  send_frame(0, f[0]);
  wait_ns(1_000);
  f.push_back(make_frame(1, 0, 0, 200));
  send_frame(1, f[1]);
  wait_ns(1_000);
  f.push_back(make_frame(0, 0, 1, 300));
  send_frame(0, f[2]);
  wait_ns(1_000);

  fdb_find(st1, 0, e);
  if (!e[71] || e[67:60] != 1 || e[70] || e[68])
    sb.fail($sformatf("learned entry of port 1 reads %h", e));

  // the station of port 0 moves to port 2
  f.push_back(make_frame(0, 0, 1, 100));
  send_frame(2, f[3]);
  wait_ns(1_000);
  fdb_find(st0, 0, e);
  if (!e[71] || e[67:60] != 2 || e[70]) sb.fail($sformatf("moved entry reads %h", e));
  f.push_back(make_frame(1, 0, 0, 90));
  send_frame(1, f[4]);
  wait_ns(1_000);

  // static entry through the table window
  if (HaveUnitLayouts) begin
    e = fdb_entry(fixed, 0, 3, 1);
    fdb_write(fixed, 0, e);
    void'(tsn_dpi_fdb_static(fixed, 0, 1 << 3));
    fdb_read(fixed, 0, back);
    if (!fdb_entry_equal(back, e))
      sb.fail($sformatf("static entry reads back %h, written %h", back, e));
  end else begin
    format_missing("forwarding table, static entry not written");
  end
  f.push_back(make_frame(0, 0, 0, 150, 0, 0, 0, fixed));
  send_frame(0, f[5]);
  wait_ns(1_000);
  // learning from the static address changes nothing
  f.push_back(make_frame(5, 0, 1, 80, 0, 0, 0, -1, fixed));
  send_frame(5, f[6]);
  wait_ns(1_000);
  f.push_back(make_frame(0, 0, 0, 70, 0, 0, 0, fixed));
  send_frame(0, f[7]);
  wait_ns(1_000);

  // aging: present after half a sweep period, gone after more than two
  core_write(CoreRegSwitchCtrl, 0);
  core_write(CoreRegAgePeriod, period);
  core_write(CoreRegSwitchCtrl, SwitchAgeEnable);
  tsn_dpi_set_aging(1, period);
  sweep = 1024.0 * period * 1.875;
  send_frame(4, make_frame(4, 2, 0, 64, 0, 0, 0, -1, aged));
  t_learn = $realtime;
  wait_ns(0.5 * sweep);
  f.push_back(make_frame(0, 0, 0, 64, 0, 0, 0, aged));
  send_frame(0, f[8]);
  wait_ns((t_learn + 2.2 * sweep * 1000.0 - $realtime) / 1000.0);
  f.push_back(make_frame(0, 0, 0, 64, 0, 0, 0, aged));
  send_frame(0, f[9]);
  f.push_back(make_frame(0, 0, 0, 64, 0, 0, 0, fixed));
  // without the static entry the address was learned and may be aging out now
  if (HaveUnitLayouts) send_frame(0, f[10]);
  drain(10_000);
  fdb_find(aged, 0, back);
  if (back[71]) sb.fail($sformatf("entry still valid after more than two sweep periods: %h", back));
  if (HaveUnitLayouts) begin
    fdb_read(fixed, 0, back);
    if (!fdb_entry_equal(back, e))
      sb.fail($sformatf("static entry after aging reads %h, written %h", back, e));
  end

  expect_ports("unknown destination", f[0], all_line_ports() & ~1);
  expect_ports("reply to a learned station", f[1], 1 << 0);
  expect_ports("second frame", f[2], 1 << 1);
  expect_ports("moving station", f[3], 1 << 1);
  expect_ports("frame to the moved station", f[4], 1 << 2);
  if (HaveUnitLayouts) begin
    expect_ports("static entry", f[5], 1 << 3);
    expect_ports("static address as source", f[6], 1 << 1);
    expect_ports("static entry after learning", f[7], 1 << 3);
  end
  expect_ports("entry before aging", f[8], 1 << 4);
  expect_ports("entry after aging", f[9], all_line_ports() & ~1);
  if (HaveUnitLayouts) expect_ports("static entry after aging", f[10], 1 << 3);
  regs_compare_rx_counters();
  tx_counters_check();
  final_checks();
  core_finish($sformatf(", sweep period %0.2f us", sweep / 1000.0));
endtask

task automatic test_flood_multicast();
  longint group = 64'h0000_0100_5E00_0005;
  int group_mask = (1 << 2) | (1 << 3) | (1 << NumXg + 1) | (1 << NumXg + 2);
  bytes_t f[$];
  int mask[$];
  int lens[4] = '{64, 129, 700, 1518};
  max_cycles = core_cycles + 150_000;
  core_setup();
  taps_keep(1);
  if (HaveUnitLayouts) begin
    mcast_write(group, 0, group_mask);
    void'(tsn_dpi_fdb_static(group, 0, group_mask));
  end else begin
    format_missing("multicast group table, the group floods");
    group_mask = all_line_ports();
  end

  // back to back, so that copies of several frames wait on the 1G ports together
  for (int k = 0; k < 4; k++) begin
    f.push_back(make_frame(0, 2, 0, lens[k]));
    mask.push_back(all_line_ports() & ~1);
    f.push_back(make_frame(0, 3, 5, lens[3-k]));
    mask.push_back(group_mask & ~1);
  end
  foreach (f[i]) send_frame(0, f[i]);
  f.push_back(make_frame(2, 3, 5, 200));
  mask.push_back(group_mask & ~(1 << 2));
  send_frame(2, f[f.size()-1]);
  f.push_back(make_frame(NumXg + 1, 2, 0, 100));
  mask.push_back(all_line_ports() & ~(1 << NumXg + 1));
  send_frame(NumXg + 1, f[f.size()-1]);
  f.push_back(make_frame(3, 3, 6, 300));
  mask.push_back(all_line_ports() & ~(1 << 3));
  send_frame(3, f[f.size()-1]);
  drain(40_000);
  foreach (f[i]) begin
    expect_ports($sformatf("frame %0d", i), f[i], mask[i]);
    expect_same_bytes($sformatf("frame %0d", i), f[i]);
  end
  wait_idle_buffer("after the floods");
  regs_compare_rx_counters();
  tx_counters_check();
  final_checks();
  core_finish("");
endtask

// VLAN table entry in the switch and in the model
task automatic core_vlan(int vid, bit valid, int member, int untag);
  if (!HaveUnitLayouts) return;
  vlan_write(vid, valid, member, untag);
  tsn_dpi_set_vlan(vid, valid, member, untag);
endtask

task automatic capture_start(string name);
  string dir = {out_dir, "/", name};
  void'($system({"rm -rf ", dir, "; mkdir -p ", dir}));
  for (int p = 0; p < NumLine; p++) begin
    string base = $sformatf("%s/egress_p%02d", dir, p);
    sb.pcap[p] = tsn_dpi_pcap_open_write({base, ".pcap"});
    sb.expect_fd[p] = $fopen({base, ".expect"}, "w");
    if (sb.pcap[p] < 0 || sb.expect_fd[p] == 0) sb.fail({"cannot write ", base});
  end
  sb.capture_on = 1;
endtask

task automatic capture_check(string name, int frames);
  string dir = {out_dir, "/", name};
  int rc;
  sb.capture_on = 0;
  for (int p = 0; p < NumLine; p++) begin
    if (sb.pcap[p] >= 0) tsn_dpi_pcap_close(sb.pcap[p]);
    if (sb.expect_fd[p] != 0) $fclose(sb.expect_fd[p]);
    sb.pcap[p] = -1;
    sb.expect_fd[p] = 0;
  end
  rc = $system($sformatf("python3 dv/scripts/check_capture.py %s --min-frames %0d > %s/check.log 2>&1",
                         dir, frames, dir));
  if (rc != 0) sb.fail($sformatf("check_capture.py failed, see %s/check.log", dir));
endtask

task automatic test_vlan_filter();
  int g0 = NumXg;
  int g1 = NumXg + 1;
  int g2 = NumXg + 2;
  int m10 = (1 << 0) | (1 << 1) | (1 << 2) | (1 << g0) | (1 << g1);
  int u10 = (1 << 1) | (1 << g0);
  int m20 = (1 << 0) | (1 << 3) | (1 << g2);
  longint st9 = tsn_dpi_gen_station(g1, 0);
  bytes_t f[$];
  int mask[$];
  int exp_len[$];
  int copies;
  int filtered[4];
  max_cycles = core_cycles + 150_000;
  core_setup();
  taps_keep(1);
  core_vlan(10, 1, m10, u10);
  core_vlan(20, 1, m20, 0);
  core_vlan(30, 0, m10, 0);
  core_port(1, 1, 1, 0, 10, 3);
  core_port(g0, 1, 1, 0, 10, 0);
  core_port(2, 1, 1, 1, 1, 0);
  core_port(3, 1, 1, 1, 20, 6);
  core_write(CoreRegSwitchCtrl, SwitchVlanAware);
  tsn_dpi_set_vlan_aware(1);
  capture_start("vlan_filter");

  // tagged broadcast in VID 10, 200 and 64 bytes: untagged on 1 and g0
  f.push_back(make_frame(0, 2, 0, 200, 1, 5, 10));
  mask.push_back(m10 & ~1);
  send_frame(0, f[$]);
  f.push_back(make_frame(0, 2, 0, 64, 1, 2, 10));
  mask.push_back(m10 & ~1);
  send_frame(0, f[$]);
  // untagged on port 1 takes pvid 10 and default pcp 3, tagged on 0, 2 and g1
  f.push_back(make_frame(1, 2, 0, 100));
  mask.push_back(m10 & ~(1 << 1));
  send_frame(1, f[$]);
  f.push_back(make_frame(1, 2, 0, 64));
  mask.push_back(m10 & ~(1 << 1));
  send_frame(1, f[$]);
  // ingress filter: port 3 is no member of VID 10, port 2 no member of VID 20
  f.push_back(make_frame(3, 2, 0, 120, 1, 0, 10));
  mask.push_back(0);
  send_frame(3, f[$]);
  f.push_back(make_frame(2, 2, 0, 120, 1, 0, 20));
  mask.push_back(0);
  send_frame(2, f[$]);
  // untagged on port 3 is VID 20, restricted to its members
  f.push_back(make_frame(3, 2, 0, 90));
  mask.push_back(m20 & ~(1 << 3));
  send_frame(3, f[$]);
  // a VID without a valid entry has no members
  f.push_back(make_frame(0, 2, 0, 90, 1, 0, 30));
  mask.push_back(0);
  send_frame(0, f[$]);
  // learning per VID: station of g1 learned in VID 10 only
  f.push_back(make_frame(g1, 2, 0, 80, 1, 1, 10));
  mask.push_back(m10 & ~(1 << g1));
  send_frame(g1, f[$]);
  wait_ns(1_000);
  f.push_back(make_frame(0, 0, g1, 300, 1, 4, 10));
  mask.push_back(1 << g1);
  send_frame(0, f[$]);
  f.push_back(make_frame(3, 0, g1, 66, 1, 7, 20));
  mask.push_back(m20 & ~(1 << 3));
  send_frame(3, f[$]);
  drain(30_000);

  // without VLAN entries every VID has no members and every frame is filtered
  if (!HaveUnitLayouts) begin
    format_missing("VLAN table, every VID left invalid");
    foreach (mask[i]) mask[i] = 0;
  end
  foreach (f[i]) begin
    expect_ports($sformatf("frame %0d", i), f[i], mask[i]);
    for (int p = 0; p < NumLine; p++) if (mask[i][p]) copies++;
  end
  // the 64-byte tagged frame leaves untagged padded to 64 bytes
  foreach (tx_tap[1].frames[i])
    if (frame_serial(tx_tap[1].frames[i].data) == frame_serial(f[1]) &&
        tx_tap[1].frames[i].data.size() != 64)
      sb.fail($sformatf("64-byte tagged frame left port 1 with %0d bytes",
                        tx_tap[1].frames[i].data.size()));
  capture_check("vlan_filter", copies);
  regs_compare_rx_counters();
  begin
    int drops[8];
    longint filtered = 0;
    for (int p = 0; p < NumLine; p++) filtered += tsn_dpi_counter(p, CntRxFilter);
    read_drops(drops);
    if (drops[0] + drops[3] != filtered)
      sb.fail($sformatf("%0d frames counted filtered or with an empty egress set, the model filtered %0d",
                        drops[0] + drops[3], filtered));
  end
  tx_counters_check();
  final_checks();
  core_finish($sformatf(", %0d copies checked by tshark and zlib", copies));
endtask

// register table from the register chapter, values of this build
typedef struct {
  bit [15:0] addr;
  string name;
  bit [31:0] value;  // after reset and the table walk
  bit [31:0] mask;  // stored bits, 0 for a read-only register
} core_reg_t;

function automatic int unsigned total_limit_reset();
  return Cfg.num_cells > 400 ? Cfg.num_cells - 400 : Cfg.num_cells / 2;
endfunction

function automatic void core_reg_table(ref core_reg_t regs[$]);
  regs.delete();
  regs.push_back('{CoreRegId, "ID", CoreIdValue, 0});
  regs.push_back('{CoreRegVersion, "VERSION", 32'h0100_0000 | (NumLine << 8) | NumXg, 0});
  regs.push_back('{CoreRegScratch, "SCRATCH", 0, 32'hFFFF_FFFF});
  regs.push_back('{CoreRegStatus, "STATUS", 1, 0});
  regs.push_back('{CoreRegNumCells, "NUM_CELLS", Cfg.num_cells, 0});
  regs.push_back('{CoreRegNumCopies, "NUM_COPIES", Cfg.num_copies, 0});
  regs.push_back('{CoreRegSwitchCtrl, "SWITCH_CTRL", 32'h2, 32'h3});
  regs.push_back('{CoreRegPcpClass, "PCP_CLASS", 32'h00FA_C688, 32'h00FF_FFFF});
  regs.push_back('{CoreRegAgePeriod, "AGE_PERIOD", 533_333, 32'hFFFF_FFFF});
  regs.push_back('{CoreRegQueueCellLimit, "QUEUE_CELL_LIMIT", 2048, 32'h3FFF});
  regs.push_back('{CoreRegPortCellLimit, "PORT_CELL_LIMIT", 4096, 32'h3FFF});
  regs.push_back('{CoreRegTotalCellLimit, "TOTAL_CELL_LIMIT", total_limit_reset(), 32'h3FFF});
  regs.push_back('{CoreRegCopyReserve, "COPY_RESERVE", 16, 32'h7FFF});
  regs.push_back('{CoreRegTimeIncrNs, "TIME_INCR_NS", 1, 32'hFF});
  regs.push_back('{CoreRegTimeIncrFrac, "TIME_INCR_FRAC", 32'hE000_0000, 32'hFFFF_FFFF});
  for (int p = 0; p <= NumLine; p++)
    regs.push_back('{CoreRegPortCtrl + 16'(4 * p), $sformatf("PORT_CTRL[%0d]", p),
                     p == HostPort ? 32'h0001_0002 : 32'h0001_0003, 32'h0FFF_0077});
  regs.push_back('{CoreRegTblAddr, "TBL_ADDR", 0, 32'h0F0F_FFFF});
  regs.push_back('{CoreRegTblCmd, "TBL_CMD", TblInitDone, 0});
  for (int n = 0; n < 4; n++)
    regs.push_back('{CoreRegTblData + 16'(4 * n), $sformatf("TBL_DATA%0d", n), 0, 32'hFFFF_FFFF});
endfunction

task automatic check_read(string what, bit [15:0] addr, bit [31:0] want, bit [1:0] want_resp = RespOkay);
  bit [31:0] data;
  bit [1:0] resp;
  csr.read(addr, data, resp);
  if (resp != want_resp || data != want)
    sb.fail($sformatf("%s: read 0x%04h gave 0x%08h response %0d, expected 0x%08h response %0d",
                      what, addr, data, resp, want, want_resp));
endtask

task automatic check_write(string what, bit [15:0] addr, bit [31:0] data, bit [1:0] want_resp,
                           bit [3:0] strb = 4'hF);
  bit [1:0] resp;
  csr.write(addr, data, resp, strb);
  if (resp != want_resp)
    sb.fail($sformatf("%s: write 0x%04h answered %0d, expected %0d", what, addr, resp, want_resp));
endtask

// reads held back to back on the read channel, one new address per accepted request
task automatic read_burst(input bit [15:0] addrs[$], output bit [31:0] data[$],
                          output bit [1:0] resp[$], output int cycles);
  int sent = 0;
  data.delete();
  resp.delete();
  cycles = 0;
  axil.arvalid <= 1;
  axil.araddr <= addrs[0];
  axil.rready <= 1;
  while (data.size() < addrs.size() && cycles < 1000) begin
    @(posedge clk_core);
    cycles++;
    if (axil.rvalid) begin
      data.push_back(axil.rdata);
      resp.push_back(axil.rresp);
    end
    if (sent < addrs.size() && axil.arvalid && axil.arready) begin
      sent++;
      if (sent < addrs.size()) axil.araddr <= addrs[sent];
      else axil.arvalid <= 0;
    end
  end
  axil.arvalid <= 0;
endtask

// handshakes of the AXI4-Lite channels by core cycle, for failure reports
bit axil_trace;
string axil_log[$];

task automatic axil_trace_start();
  axil_log.delete();
  axil_trace = 1;
  fork
    while (axil_trace) begin
      @(posedge clk_core);
      if (axil.awvalid && axil.awready) axil_log.push_back($sformatf("%0d AW 0x%04h", core_cycles, axil.awaddr));
      if (axil.wvalid && axil.wready) axil_log.push_back($sformatf("%0d W 0x%08h", core_cycles, axil.wdata));
      if (axil.bvalid && axil.bready) axil_log.push_back($sformatf("%0d B %0d", core_cycles, axil.bresp));
      if (axil.arvalid && axil.arready) axil_log.push_back($sformatf("%0d AR 0x%04h", core_cycles, axil.araddr));
      if (axil.rvalid && axil.rready) axil_log.push_back($sformatf("%0d R 0x%08h %0d", core_cycles, axil.rdata, axil.rresp));
      if (verbose > 1 && axil.awvalid && !axil.awready)
        $display("[%0t] cycle %0d AW 0x%04h waits, wvalid %0d wready %0d bvalid %0d", $realtime,
                 core_cycles, axil.awaddr, axil.wvalid, axil.wready, axil.bvalid);
    end
  join_none
endtask

task automatic axil_trace_stop(bit show);
  axil_trace = 0;
  if (show) foreach (axil_log[i]) $display("  axil %s", axil_log[i]);
endtask

task automatic test_csr_access();
  core_reg_t regs[$];
  bit [31:0] data, value;
  bit [1:0] resp, bresp, rresp;
  bit [15:0] unmapped[$] = '{16'h0018, 16'h00FC, 16'h010C, 16'h0210, 16'h0308, 16'h0434,
                             16'h0808, 16'h080C, 16'h0820, 16'h1000, 16'hFFFC};
  bit [15:0] addrs[$];
  bit [31:0] burst[$];
  bit [1:0] burst_resp[$];
  int cycles, first_ready, walk_cycles, errors_before;
  longint c0;
  entry_t e;
  max_cycles = core_cycles + 100_000;

  // the first access after a core reset, and table commands before the walk ends
  check_write("scratch before reset", CoreRegScratch, 32'h1234_5678, RespOkay);
  @(negedge clk_core);
  rst_core_n = 0;
  tsn_dpi_core_reset();
  wait_ns(100);
  @(negedge clk_core);
  rst_core_n = 1;
  axil.arvalid <= 1;
  axil.araddr <= CoreRegId;
  c0 = core_cycles;
  first_ready = -1;
  for (int k = 0; k < 64; k++) begin
    @(posedge clk_core);
    if (first_ready < 0 && axil.arready) begin
      first_ready = int'(core_cycles - c0);
      axil.arvalid <= 0;
    end
    if (axil.rvalid) begin
      if (axil.rdata != CoreIdValue || axil.rresp != RespOkay)
        sb.fail($sformatf("first read after reset gave 0x%08h response %0d", axil.rdata,
                          axil.rresp));
      break;
    end
  end
  axil.arvalid <= 0;
  if (first_ready < 0) sb.fail("no read accepted in the 64 cycles after the core reset");
  else if (first_ready > 4)
    sb.fail($sformatf("first read after the core reset accepted after %0d cycles", first_ready));
  check_read("STATUS during the walk", CoreRegStatus, 0);
  check_read("SCRATCH after reset", CoreRegScratch, 0);
  core_write(CoreRegTblAddr, tbl_addr_value(TblTime, 0, 0));
  check_write("command during the walk", CoreRegTblCmd, TblStart, RespSlverr);
  c0 = core_cycles;
  do core_read(CoreRegStatus, data); while (data != 1 && core_cycles - c0 < 50_000);
  walk_cycles = int'(core_cycles - c0);
  if (data != 1) sb.fail("init_done not set 50,000 cycles after reset");
  check_read("TBL_ADDR after reset", CoreRegTblAddr, tbl_addr_value(TblTime, 0, 0));
  check_write("TBL_ADDR after reset", CoreRegTblAddr, 0, RespOkay);

  // reset values after the walk
  core_reg_table(regs);
  foreach (regs[i]) check_read({"reset value of ", regs[i].name}, regs[i].addr, regs[i].value);
  check_read("low address bits ignored", CoreRegVersion | 16'h3, regs[1].value);

  // unmapped offsets and read-only registers
  foreach (unmapped[i]) begin
    check_read("unmapped read", unmapped[i], 0, RespSlverr);
    check_write("unmapped write", unmapped[i], 32'hFFFF_FFFF, RespSlverr);
  end
  foreach (regs[i]) begin
    if (regs[i].mask != 0 || regs[i].addr == CoreRegTblCmd) continue;
    check_write({"write of read-only ", regs[i].name}, regs[i].addr, ~regs[i].value, RespSlverr);
    check_read({"read-only after a write ", regs[i].name}, regs[i].addr, regs[i].value);
  end

  // stored bits of every writable register
  foreach (regs[i]) begin
    bit [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_5A3C};
    if (regs[i].mask == 0) continue;
    foreach (patterns[k]) begin
      check_write(regs[i].name, regs[i].addr, patterns[k], RespOkay);
      check_read({"read back of ", regs[i].name}, regs[i].addr, patterns[k] & regs[i].mask);
    end
    check_write(regs[i].name, regs[i].addr, regs[i].value, RespOkay);
  end
  check_write("byte strobes", CoreRegScratch, 32'h1122_3344, RespOkay);
  check_write("byte strobes", CoreRegScratch, 32'hAABB_CCDD, RespOkay, 4'b0101);
  check_read("byte strobes", CoreRegScratch, 32'h11BB_33DD);

  // back to back: writes through the master, reads held on the channel
  for (int k = 0; k < 8; k++) check_write("back to back", CoreRegScratch, 32'h100 + k, RespOkay);
  check_write("back to back", CoreRegAgePeriod, 32'h55, RespOkay);
  foreach (regs[i]) addrs.push_back(regs[i].addr);
  regs[2].value = 32'h107;
  regs[8].value = 32'h55;
  read_burst(addrs, burst, burst_resp, cycles);
  if (burst.size() != addrs.size()) sb.fail($sformatf("%0d of %0d burst reads answered", burst.size(), addrs.size()));
  foreach (burst[i])
    if (burst[i] != regs[i].value || burst_resp[i] != RespOkay)
      sb.fail($sformatf("burst read of %s gave 0x%08h response %0d, expected 0x%08h",
                        regs[i].name, burst[i], burst_resp[i], regs[i].value));
  check_write("restore", CoreRegAgePeriod, 533_333, RespOkay);

  // read and write of one address in the same cycle: the read returns the new value
  csr.write_and_read(CoreRegScratch, 32'hC0DE_0001, CoreRegScratch, data, bresp, rresp);
  if (data != 32'hC0DE_0001 || bresp != RespOkay || rresp != RespOkay)
    sb.fail($sformatf("same-cycle write and read of SCRATCH read 0x%08h (%0d/%0d)", data, bresp,
                      rresp));
  csr.write_and_read(CoreRegScratch, 32'hC0DE_0002, CoreRegPcpClass, data, bresp, rresp);
  if (data != 32'h00FA_C688) sb.fail($sformatf("same-cycle read of PCP_CLASS gave 0x%08h", data));

  // table window refusals
  core_write(CoreRegTblAddr, tbl_addr_value(15, 0, 0));
  check_write("command to table port 15", CoreRegTblCmd, TblStart, RespOkay);
  do core_read(CoreRegTblCmd, data); while (data & TblBusy);
  if ((data & (TblDone | TblError | TblTimeout)) != (TblDone | TblError))
    sb.fail($sformatf("command to table port 15 ended with status 0x%08h", data));
  core_write(CoreRegTblAddr, tbl_addr_value(TblTime, 1, 0));
  check_write("read of the step table", CoreRegTblCmd, TblStart, RespOkay);
  do core_read(CoreRegTblCmd, data); while (data & TblBusy);
  if ((data & (TblDone | TblError | TblTimeout)) != (TblDone | TblError))
    sb.fail($sformatf("read of the step table ended with status 0x%08h", data));
  check_read("data after an error response", CoreRegTblData, 0, RespSlverr);
  // a record read answers four cycles after its request, so the next accesses find it busy
  core_write(CoreRegTblAddr, tbl_addr_value(TblTime, 2, 0));
  // command accepted in cycle t, request in t + 2, response in t + 6; the read samples in
  // t + 4 and the next write is accepted in t + 3
  errors_before = sb.errors;
  axil_trace_start();
  fork
    begin
      check_write("start of a record read", CoreRegTblCmd, TblStart, RespOkay);
      check_write("address while busy", CoreRegTblAddr, tbl_addr_value(TblTime, 0, 0), RespSlverr);
    end
    begin
      @(posedge clk_core);
      check_read("data while busy", CoreRegTblData, 0, RespSlverr);
    end
  join
  do core_read(CoreRegTblCmd, data); while (data & TblBusy);
  axil_trace_stop(sb.errors != errors_before);
  check_read("address after a refused write", CoreRegTblAddr, tbl_addr_value(TblTime, 2, 0));
  if ((data & (TblDone | TblError | TblTimeout)) != TblDone)
    sb.fail($sformatf("record read ended with status 0x%08h", data));
  check_read("empty record FIFO", CoreRegTblData + 16'hC, 0);

  // entry words written before the address, after a read command
  axil_trace_start();
  errors_before = sb.errors + csr.errors;
  e = '0;
  tbl_read(TblTime, 0, 0, e);
  for (int n = 0; n < 4; n++) core_write(CoreRegTblData + 16'(4 * n), 32'h1111_1111 * (n + 1));
  core_write(CoreRegTblAddr, tbl_addr_value(TblTime, 3, 0));
  axil_trace_stop(sb.errors + csr.errors != errors_before);

  // every table port answers within the time-out
  for (int p = 0; p < NumTblPorts; p++) begin
    bit [31:0] status;
    e = '0;
    tbl_access(p, 0, 0, 0, e, status);
    if ((status & (TblDone | TblTimeout | TblBusy)) != TblDone)
      sb.fail($sformatf("table port %0d: read of select 0 index 0 ended with status 0x%08h", p,
                        status));
  end

  regs_configure();
  final_checks(0);
  core_finish($sformatf(", %0d registers, first read accepted %0d cycles after reset, walk %0d cycles",
                   regs.size(), first_ready, walk_cycles));
endtask

// records taken from the record port while the test runs
fault_rec_t fault_seen[$];
bit fault_watch;

task automatic fault_monitor();
  fork
    forever begin
      @(posedge clk_core);
      if (fault_watch && fault_rec_valid && dut.fault_rec_ready) fault_seen.push_back(fault_rec);
    end
  join_none
endtask

task automatic safety_status(output entry_t e);
  tbl_read(TblSafety, 0, 0, e);
endtask

// a table read of a forwarding entry written with an injected error; returns the command status
// and the core cycle of the request
task automatic read_injected(input longint mac, output bit [31:0] status, output longint cycle,
                             input bit [1:0] inject = 2'b01);
  entry_t e = fdb_entry(mac, 0, 3, 1);
  // the error is written again each time, because only aging visits are said to scrub
  e[127:126] = inject;
  tbl_write(TblFwd, FdbSelect, fdb_set(mac, 0) * 4 + StaticWay, e);
  core_write(CoreRegTblAddr, tbl_addr_value(TblFwd, FdbSelect, fdb_set(mac, 0) * 4 + StaticWay));
  core_write(CoreRegTblCmd, TblStart);
  cycle = core_cycles;
  do core_read(CoreRegTblCmd, status); while (status & TblBusy);
endtask

// cycles until a fault line is high, at most limit
task automatic wait_line(input int cls, input int limit, output int cycles);
  cycles = 0;
  while (!fault_line[cls] && cycles < limit) begin
    @(posedge clk_core);
    cycles++;
  end
endtask

task automatic test_fault_lines();
  entry_t e;
  bit [31:0] status;
  longint c0;
  int cycles, high, lost, held, taken;
  longint one = 64'h0000_0266_0000_0001;
  longint two = 64'h0000_0266_0000_0002;
  int set_one = fdb_set(one, 0) * 4 + StaticWay;
  int n_burst = 72;
  int corrected_index = -1;
  string figures;
  max_cycles = core_cycles + 150_000;
  fault_watch = 1;
  fault_monitor();
  core_setup();

  // idle after reset
  if (fault_line != 0) sb.fail($sformatf("fault lines 0b%05b after reset", fault_line));
  safety_status(e);
  if (e[15:0] != 0 || e[16] || e[38:32] != 0 || e[68:64] != 0)
    sb.fail($sformatf("safety status after reset %h", e));

  // other selects and indexes of the safety port are refused
  e = '0;
  tbl_access(TblSafety, 1, 0, 0, e, status);
  if ((status & (TblError | TblTimeout)) != TblError)
    sb.fail($sformatf("safety select 1 ended with status 0x%08h", status));
  tbl_access(TblSafety, 0, 1, 0, e, status);
  if ((status & (TblError | TblTimeout)) != TblError)
    sb.fail($sformatf("safety index 1 ended with status 0x%08h", status));

  // an acknowledge without events leaves every line low
  fault_ack = '1;
  repeat (4) @(posedge clk_core);
  fault_ack = '0;
  repeat (70) begin
    @(posedge clk_core);
    if (fault_line != 0) high++;
  end
  if (high != 0) sb.fail("a fault line rose without an event");

  // single-bit error injected into a learning entry: corrected on read, one corrected event
  e = fdb_entry(one, 0, 3, 1);
  e[127:126] = 2'b01;
  tbl_write(TblFwd, FdbSelect, set_one, e);
  read_injected(one, status, c0);
  wait_line(FaultCorrected, 200, cycles);
  if (!fault_line[FaultCorrected])
    sb.fail("no corrected fault line after reading a word with a single-bit error");
  else if (core_cycles - c0 > 64)
    sb.fail($sformatf("corrected line rose %0d cycles after the read request", core_cycles - c0));
  if ((status & (TblError | TblTimeout)) != 0)
    sb.fail($sformatf("read of a corrected word ended with status 0x%08h", status));
  for (int n = 0; n < 4; n++) core_read(CoreRegTblData + 16'(4 * n), e[32*n+:32]);
  e[69] = 0;
  if (e != fdb_entry(one, 0, 3, 1)) sb.fail($sformatf("corrected entry reads %h", e));
  repeat (20) @(posedge clk_core);
  if (fault_seen.size() != 1)
    sb.fail($sformatf("%0d fault records after one corrected event", fault_seen.size()));
  else if (fault_seen[0].fault_class != FaultCorrected || fault_seen[0].unit != UnitFwd)
    sb.fail($sformatf("record class %0d unit %0d, expected corrected from the forwarding unit",
                      fault_seen[0].fault_class, fault_seen[0].unit));
  if (fault_seen.size() > 0) corrected_index = fault_seen[0].index;
  if (fault_line[FaultUncorrectable]) sb.fail("uncorrectable line high after a corrected event");
  safety_status(e);
  if (e[68:64] != 5'b00001) sb.fail($sformatf("status lines 0b%05b, expected 0b00001", e[68:64]));

  // a one-cycle acknowledge clears the line in the next cycle
  @(negedge clk_core);
  fault_ack[FaultCorrected] = 1;
  @(negedge clk_core);
  fault_ack[FaultCorrected] = 0;
  @(negedge clk_core);
  if (fault_line[FaultCorrected]) sb.fail("corrected line still high after its acknowledge");
  high = 0;
  repeat (70) begin
    @(posedge clk_core);
    if (fault_line != 0) high++;
  end
  if (high != 0) sb.fail("a fault line rose after the acknowledge without an event");

  // an acknowledge held high leaves a one-cycle pulse for the next event
  fault_ack[FaultCorrected] = 1;
  high = 0;
  fork
    read_injected(one, status, c0);
    repeat (400) begin
      @(posedge clk_core);
      if (fault_line[FaultCorrected]) high++;
    end
  join
  fault_ack[FaultCorrected] = 0;
  if (high != 1) sb.fail($sformatf("held acknowledge: the line was high for %0d cycles, expected 1", high));

  // double-bit error: error response and one uncorrectable event
  e = fdb_entry(two, 0, 3, 1);
  e[127:126] = 2'b10;
  fault_seen.delete();
  tbl_write(TblFwd, FdbSelect, fdb_set(two, 0) * 4 + StaticWay, e);
  read_injected(two, status, c0, 2'b10);
  if ((status & (TblError | TblTimeout)) != TblError)
    sb.fail($sformatf("read of an uncorrectable word ended with status 0x%08h", status));
  wait_line(FaultUncorrectable, 200, cycles);
  if (!fault_line[FaultUncorrectable])
    sb.fail("no uncorrectable fault line after reading a word with a double-bit error");
  repeat (20) @(posedge clk_core);
  if (fault_seen.size() != 1 || fault_seen[0].fault_class != FaultUncorrectable ||
      fault_seen[0].unit != UnitFwd)
    sb.fail($sformatf("%0d records after one uncorrectable event, first class %0d unit %0d",
                      fault_seen.size(), fault_seen.size() ? fault_seen[0].fault_class : 0,
                      fault_seen.size() ? fault_seen[0].unit : 0));
  figures = $sformatf(", record index %0d for entry %0d (corrected), %0d (uncorrectable)",
                      corrected_index, set_one, fault_seen.size() ? fault_seen[0].index : -1);
  fault_ack = '1;
  @(posedge clk_core);
  fault_ack = '0;

  // record FIFO overflow: the island takes nothing while events keep coming
  // ready changes between clock edges, so the design and the handshake check see the same value
  fault_seen.delete();
  @(negedge clk_core);
  force dut.fault_rec_ready = 1'b0;
  for (int k = 0; k < n_burst; k++) read_injected(one, status, c0);
  repeat (50) @(posedge clk_core);
  safety_status(e);
  held = int'(e[38:32]);
  if (held != 64) sb.fail($sformatf("record RAM holds %0d records while the island waits, expected 64", held));
  if (!e[16]) sb.fail("overflow flag not set");
  @(negedge clk_core);
  release dut.fault_rec_ready;
  repeat (400) @(posedge clk_core);
  taken = fault_seen.size();
  safety_status(e);
  lost = int'(e[15:0]);
  // the write that renews the injected error may add an event of its own
  if (taken + lost < n_burst || lost == 0)
    sb.fail($sformatf("%0d records taken and %0d counted lost of at least %0d events", taken, lost,
                      n_burst));
  if (taken < 66 || taken > 67) sb.fail($sformatf("%0d records taken after the overflow, expected 66 (or 67 with the holding register)", taken));
  foreach (fault_seen[i])
    if (fault_seen[i].fault_class != FaultCorrected || fault_seen[i].unit != UnitFwd) begin
      sb.fail($sformatf("record %0d: class %0d unit %0d", i, fault_seen[i].fault_class, fault_seen[i].unit));
      break;
    end
  for (int i = 1; i < taken; i++)
    if (fault_seen[i].time_stamp < fault_seen[i-1].time_stamp) begin
      sb.fail($sformatf("record %0d older than record %0d", i, i - 1));
      break;
    end
  e = '0;
  tbl_write(TblSafety, 0, 0, e);
  safety_status(e);
  if (e[15:0] != 0 || e[16]) sb.fail($sformatf("safety status after clear %h", e));
  figures = {figures, $sformatf(", %0d records taken and %0d lost of %0d events", taken, lost, n_burst)};

  // remove the entries and leave every line acknowledged
  tbl_write(TblFwd, FdbSelect, set_one, '0);
  tbl_write(TblFwd, FdbSelect, fdb_set(two, 0) * 4 + StaticWay, '0);
  fault_ack = '1;
  @(posedge clk_core);
  fault_ack = '0;
  final_checks();
  core_finish(figures);
endtask


task automatic set_limits(int queue_cells, int port_cells, int total_cells, int reserve);
  core_write(CoreRegQueueCellLimit, queue_cells);
  core_write(CoreRegPortCellLimit, port_cells);
  core_write(CoreRegTotalCellLimit, total_cells);
  core_write(CoreRegCopyReserve, reserve);
endtask

// mark copies of the frames received from now on optional, once the line is quiet
task automatic optional_from_now(int mask, int port);
  wait_port_idle(port);
  wait_ns(300);
  tsn_dpi_set_optional_mask(mask);
endtask

// a 1518-byte frame holds 12 cells of one 1G queue while it is sent (12.3 us), and a burst of
// 64-byte frames arrives behind it on a 10G port, so the queue and port counts only grow during
// the burst; want[i] is 1 for admitted, 0 for refused, -1 for either
task automatic admission_case(input string name, input int queue_cells, input int port_limit,
                              input int total_cells, input int classes[$], input int want[$],
                              input int want_lo, input int want_hi, inout string figures);
  int g0 = NumXg;
  bytes_t big;
  bytes_t burst_frames[$];
  int sent = 0;
  realtime t_burst_end, t_big_start;
  int freed_max;
  int drops0[8], drops1[8];
  int left_port, left_queues;
  set_limits(queue_cells, port_limit, total_cells, 16);
  taps_keep(1);
  read_drops(drops0);
  big = make_frame(0, 0, g0, 1518);
  send_frame(0, big);
  optional_from_now(1 << g0, 0);
  foreach (classes[i]) begin
    burst_frames.push_back(make_frame(0, 0, g0, 64, classes[i] != 0, classes[i], 0));
    send_frame(0, burst_frames[i]);
  end
  optional_from_now(0, 0);
  t_burst_end = $realtime;
  // the burst frames are optional, so drain() does not wait for them: wait for the 1G wire time
  // of the holding frame and the whole burst, 8 ns a byte with preamble and gap
  wait_ns(real'((1518 + 20 + burst_frames.size() * (64 + 20)) * 8) + 2_000.0);
  drain(20_000);
  t_big_start = start_tap[g0].frames.size() > 0 ? start_tap[g0].frames[0].t_start : 0;
  if (t_big_start == 0 || t_burst_end > t_big_start + 12_000_000.0)
    sb.fail($sformatf("%s: the burst did not end while the holding frame was sent", name));
  // cells of the holding frame read out by the end of the burst: the 1G FIFO holds two cells
  freed_max = 2 + int'(($realtime > 0 ? (t_burst_end - t_big_start) : 0) / 1_024_000.0) + 1;
  if (want_hi < 0) want_hi = total_cells - 12 + 1 + freed_max + 1;
  foreach (burst_frames[i]) begin
    int n = count_serial(g0, frame_serial(burst_frames[i]));
    if (n > 1) sb.fail($sformatf("%s: frame %0d left %0d times", name, i, n));
    if (want[i] >= 0 && n != want[i])
      sb.fail($sformatf("%s: frame %0d (class %0d) %s, expected %s", name, i, classes[i],
                        n ? "admitted" : "refused", want[i] ? "admitted" : "refused"));
    sent += n;
  end
  expect_ports({name, ", holding frame"}, big, 1 << g0);
  if (sent < want_lo || sent > want_hi)
    sb.fail($sformatf("%s: %0d of %0d frames admitted, expected %0d to %0d", name, sent,
                      burst_frames.size(), want_lo, want_hi));
  figures = {figures, $sformatf(", %s %0d of %0d", name, sent, burst_frames.size())};
  set_limits(2048, 4096, total_limit_reset(), 16);
  wait_idle_buffer(name);
  read_drops(drops1);
  if (drops1[4] - drops0[4] != burst_frames.size() - sent + (count_serial(g0, frame_serial(big)) == 0))
    sb.fail($sformatf("%s: %0d admission drops counted, %0d frames refused; drops by reason %0d %0d %0d %0d %0d %0d %0d %0d",
                      name, drops1[4] - drops0[4], burst_frames.size() - sent,
                      drops1[0] - drops0[0], drops1[1] - drops0[1], drops1[2] - drops0[2],
                      drops1[3] - drops0[3], drops1[4] - drops0[4], drops1[5] - drops0[5],
                      drops1[6] - drops0[6], drops1[7] - drops0[7]));
  port_cells(g0, left_port, left_queues);
  if (left_port != 0 || left_queues != 0)
    sb.fail($sformatf("%s: %0d cells still counted against port %0d, %0d against its queues", name,
                      left_port, g0, left_queues));
endtask

task automatic test_admission_limits();
  int g0 = NumXg;
  int classes[$];
  int want[$];
  string figures = "";
  max_cycles = core_cycles + 300_000;
  core_setup();
  learn_stations(1, 1 | (1 << g0));

  // no limit reached: every frame is admitted
  for (int k = 0; k < 8; k++) begin
    classes.push_back(k % 2 ? 7 : 0);
    want.push_back(1);
  end
  admission_case("no limit", 4000, 4000, Cfg.num_cells, classes, want, 8, 8, figures);

  // queue: class 0 takes 16 - 12 = 4 more cells, class 7 takes all 8 of its own
  classes.delete();
  want.delete();
  for (int k = 0; k < 8; k++) begin
    classes.push_back(0);
    want.push_back(k < 4);
    classes.push_back(7);
    want.push_back(1);
  end
  admission_case("queue limit", 16, 4000, Cfg.num_cells, classes, want, 12, 12, figures);

  // port: 18 - 12 = 6 frames of class 7, which the queue limit of 14 alone would admit
  classes.delete();
  want.delete();
  for (int k = 0; k < 10; k++) begin
    classes.push_back(7);
    want.push_back(k < 6);
  end
  admission_case("port limit", 14, 18, Cfg.num_cells, classes, want, 6, 6, figures);

  // buffer: a frame is admitted while cells in use <= 14; the holding frame frees cells while
  // it is sent, and the cells of the frame decided and of the next one may count
  classes.delete();
  want.delete();
  for (int k = 0; k < 12; k++) begin
    classes.push_back(0);
    want.push_back(-1);
  end
  admission_case("total limit", 4000, 4000, 14, classes, want, 1, -1, figures);
  tx_counters_check();
  final_checks();
  core_finish(figures);
endtask

// 64-byte broadcasts at line rate with COPY_RESERVE set so that at most 33 - 11 = 22 copies may
// be outstanding when a frame of 11 copies is admitted; the 1G ports fall behind
task automatic test_copy_exhaustion();
  int copies_per_frame = NumLine - 1;
  int window = 3 * copies_per_frame;
  int limit = window - copies_per_frame;
  bytes_t f[$];
  realtime rx_end[$];
  int left[$];
  int admitted = 0;
  int refused = 0;
  int worst_lower = 0;
  max_cycles = core_cycles + 150_000;
  core_setup();
  taps_keep(1);
  set_limits(4000, 4000, Cfg.num_cells, buffer_copies - window);
  optional_from_now((1 << NumLine) - 1, 0);
  for (int k = 0; k < 40; k++) begin
    f.push_back(make_frame(0, 2, 0, 64));
    send_frame(0, f[k]);
  end
  optional_from_now(0, 0);
  drain(20_000);
  wait_ns(30_000);

  foreach (f[k]) begin
    longint serial = frame_serial(f[k]);
    int n = 0;
    realtime t = 0;
    for (int p = 0; p < NumLine; p++) n += count_serial(p, serial) > 0;
    foreach (rx_tap[0].frames[i])
      if (frame_serial(rx_tap[0].frames[i].data) == serial) t = rx_tap[0].frames[i].t_last;
    rx_end.push_back(t);
    left.push_back(n);
    if (n != 0 && n != copies_per_frame)
      sb.fail($sformatf("frame %0d left on %0d ports, expected all %0d or none", k, n,
                        copies_per_frame));
    for (int p = 0; p < NumLine; p++)
      if (p != 0 && count_serial(p, serial) > 1) sb.fail($sformatf("frame %0d sent twice on port %0d", k, p));
    if (n == copies_per_frame) admitted++;
    else refused++;
  end

  // outstanding copies bounded from the wire: a copy not started long after the decision is
  // certainly outstanding, a copy ended before the decision is certainly released
  foreach (f[k]) begin
    int lower = 0;
    int upper = 0;
    for (int j = 0; j < k; j++) begin
      longint serial = frame_serial(f[j]);
      if (left[j] == 0) continue;
      for (int p = 1; p < NumLine; p++)
        foreach (tx_tap[p].frames[i]) begin
          tb_frame c = tx_tap[p].frames[i];
          real margin = p < NumXg ? 1_000_000.0 : 3_500_000.0;
          if (frame_serial(c.data) != serial) continue;
          if (rx_end[j] < rx_end[k] - 300_000.0 && c.t_start > rx_end[k] + margin) lower++;
          if (c.t_end > rx_end[k] - 300_000.0) upper++;
        end
    end
    if (left[k] != 0 && lower > limit)
      sb.fail($sformatf("frame %0d admitted with at least %0d copies outstanding, limit %0d", k,
                        lower, limit));
    if (left[k] != 0 && lower > worst_lower) worst_lower = lower;
    if (left[k] == 0 && upper <= limit)
      sb.fail($sformatf("frame %0d refused with at most %0d copies outstanding, limit %0d", k,
                        upper, limit));
  end
  if (admitted < 3 || refused < 1)
    sb.fail($sformatf("%0d frames admitted and %0d refused: descriptor admission did not bind",
                      admitted, refused));
  set_limits(2048, 4096, total_limit_reset(), 16);
  wait_idle_buffer("after the copy limit");
  regs_compare_rx_counters();
  tx_counters_check();
  final_checks();
  core_finish($sformatf(", %0d of %0d frames admitted, at least %0d copies outstanding at an admission",
                   admitted, f.size(), worst_lower));
endtask

// a 1G port goes down while it holds copies of broadcasts that the other 1G ports hold too
// Two 1522-byte broadcasts start together on the two 10G ports with every register at its reset
// value, then a 64-byte broadcast follows. In the formal build the two long frames need more
// cells than the buffer has, and each needs more than the total cell limit, so neither may be
// forwarded. A long frame cut for want of a cell is counted as abandoned at its port.
task automatic test_two_long_frames();
  int long_len = 1522;
  int frame_cells = (long_len + CellBytes - 1) / CellBytes;
  bytes_t long_frames[2];
  bytes_t short_frame;
  bit [31:0] total_limit;
  int drops0[8], drops1[8];
  int refused;
  int cut = 0;
  entry_t e;
  max_cycles = core_cycles + 200_000;
  core_setup();
  taps_keep(1);
  read_drops(drops0);

  // a frame is admitted only if the cells in use, its own included, stay within the limit
  core_read(CoreRegTotalCellLimit, total_limit);
  refused = frame_cells > int'(total_limit) ? 2 : 0;
  tsn_dpi_set_admission_closed(refused != 0);
  for (int p = 0; p < 2; p++) long_frames[p] = make_frame(p, 2, 0, long_len);
  fork
    send_frame(0, long_frames[0]);
    send_frame(1, long_frames[1]);
  join
  wait_port_idle(0);
  wait_port_idle(1);
  wait_ns(300);
  tsn_dpi_set_admission_closed(0);

  short_frame = make_frame(0, 2, 0, 64);
  send_frame(0, short_frame);
  wait_port_idle(0);
  // no limit of its own: a switch that stops is caught by the cycle watchdog
  while (tsn_dpi_pending_all() > 0) wait_ns(500);
  wait_idle_buffer("after the long frames");

  expect_ports("later frame", short_frame, all_line_ports() & ~1);
  for (int p = 0; p < 2; p++)
    expect_ports($sformatf("long frame of port %0d", p), long_frames[p],
                 refused != 0 ? 0 : all_line_ports() & ~(1 << p));
  read_drops(drops1);
  if (drops1[RegsDropAdmission] - drops0[RegsDropAdmission] != refused)
    sb.fail($sformatf("%0d admission drops counted, %0d long frames refused",
                      drops1[RegsDropAdmission] - drops0[RegsDropAdmission], refused));

  // a cut frame leaves the frames passed on for the abandoned ones, with none of its bytes
  for (int p = 0; p < NumLine; p++) begin
    longint passed = tsn_dpi_counter(p, CntRxOk) + tsn_dpi_counter(p, CntRxFilter) +
        tsn_dpi_counter(p, CntRxAdmission);
    int abandoned;
    tbl_read(TblArb, 0, p, e);
    abandoned = int'(e[127:112]);
    cut += abandoned;
    if (abandoned > (p < 2 && refused != 0) || e[31:0] + abandoned != 32'(passed) ||
        e[63:32] + abandoned * long_len != 32'(sb.rx_passed_bytes[p]) || e[95:64] != 0 ||
        e[111:96] != 0)
      sb.fail($sformatf({"port %0d receive counters: %0d frames, %0d bytes, %0d abandoned, ",
                         "%0d errors and length; model %0d frames, %0d bytes"}, p, e[31:0],
                        e[63:32], abandoned, e[79:64] + e[95:80], passed,
                        sb.rx_passed_bytes[p]));
  end
  tx_counters_check();
  final_checks();
  regs_check_no_loss();
  core_finish($sformatf(", %0d of 2 long frames cut", cut));
endtask

task automatic test_link_down_shared();
  int down = NumXg + 1;
  int others = all_line_ports() & ~1;
  bytes_t f[$];
  realtime t_down;
  int late_starts = 0;
  int sent_before = 0;
  max_cycles = core_cycles + 200_000;
  core_setup();
  taps_keep(1);
  set_limits(2048, 4096, Cfg.num_cells - 40, 16);
  for (int k = 0; k < 8; k++) begin
    f.push_back(make_frame(0, 2, 0, 600));
    send_frame(0, f[k]);
  end
  // the port has sent about one of eight frames (4.9 us each at 1G)
  t_down = $realtime;
  g_link_up[down-NumXg] = 0;
  tsn_dpi_release_port(down);
  tsn_dpi_set_link(down, 0);
  sb.err_ok_from[down] = t_down - 20_000_000.0;
  sb.err_ok_to[down] = t_down + 1_000_000.0;
  for (int k = 8; k < 12; k++) begin
    f.push_back(make_frame(0, 2, 0, 600));
    send_frame(0, f[k]);
  end
  drain(100_000);
  foreach (start_tap[down].frames[i]) begin
    if (start_tap[down].frames[i].t_start > t_down + 1_000_000.0) late_starts++;
    else sent_before++;
  end
  if (late_starts != 0)
    sb.fail($sformatf("port %0d started %0d frames more than 1 us after its link went down", down,
                      late_starts));
  if (sent_before >= 8) sb.fail("the port had sent every frame before its link went down, the case is void");
  foreach (f[k]) expect_ports_except($sformatf("frame %0d", k), f[k], others & ~(1 << down), down);
  wait_idle_buffer("after the link went down");

  // back up: the port takes copies again
  g_link_up[down-NumXg] = 1;
  tsn_dpi_set_link(down, 1);
  wait_ns(2_000);
  for (int k = 12; k < 15; k++) begin
    f.push_back(make_frame(0, 2, 0, 200));
    send_frame(0, f[k]);
  end
  drain(20_000);
  for (int k = 12; k < 15; k++) expect_ports($sformatf("frame %0d after link up", k), f[k], others);
  wait_idle_buffer("after the link came back");
  set_limits(2048, 4096, total_limit_reset(), 16);
  tx_counters_check();
  final_checks();
  core_finish($sformatf(", %0d frames sent by the port before its link went down", sent_before));
endtask


// clock table of the time unit; cycle is core_cycles when the command's write response arrived,
// a fixed distance from the request cycle
realtime clock_read_at;
real clock_map_sim;
real clock_map_ptp;

// clock value at a simulated time, from the last clock read and 1.875 ns a cycle
function automatic real clock_at(real sim_ns);
  return clock_map_ptp + (sim_ns - clock_map_sim);
endfunction

task automatic clock_read(output real t_ns, output longint cycle, output entry_t e);
  bit [31:0] status;
  core_write(CoreRegTblAddr, tbl_addr_value(TblTime, 0, 0));
  core_write(CoreRegTblCmd, TblStart);
  cycle = core_cycles;
  clock_read_at = $realtime;
  do core_read(CoreRegTblCmd, status); while (status & TblBusy);
  if ((status & (TblError | TblTimeout)) != 0) sb.fail($sformatf("clock read status 0x%08h", status));
  for (int n = 0; n < 4; n++) core_read(CoreRegTblData + 16'(4 * n), e[32*n+:32]);
  // low 16 bits of the seconds only, so that a real keeps fractions of a nanosecond
  t_ns = real'(e[79:64]) * 1.0e9 + real'(e[63:32]) + real'(e[31:0]) / 4294967296.0;
  if (verbose > 0) $display("[%0t] clock read in cycle %0d: %h", $realtime, cycle, e);
endtask

task automatic clock_command(input int sel, input entry_t e, output bit [31:0] status,
                             output longint cycle);
  int errors_before = sb.errors + csr.errors;
  axil_trace_start();
  for (int n = 0; n < 4; n++) core_write(CoreRegTblData + 16'(4 * n), e[32*n+:32]);
  core_write(CoreRegTblAddr, tbl_addr_value(TblTime, sel, 0));
  core_write(CoreRegTblCmd, TblStart | TblWrite);
  cycle = core_cycles;
  do core_read(CoreRegTblCmd, status); while (status & TblBusy);
  axil_trace_stop(sb.errors + csr.errors != errors_before);
endtask

function automatic void check_clock(string what, real got, real want, real tol = 2.0);
  if (got - want > tol || want - got > tol)
    sb.fail($sformatf("%s: clock %0.3f ns, expected %0.3f ns", what, got, want));
endfunction

// egress SFD time of a frame from the transmit monitor: start character plus seven bytes
function automatic real sfd_ns(int port, tb_frame f);
  real byte_ps = port < NumXg ? 800.0 : 8000.0;
  return (f.t_start + (port < NumXg ? 7.0 : 7.0) * byte_ps) / 1000.0;
endfunction

// host frames with their sideband, for the ingress timestamps
class ts_host_tap extends frame_sink;
  frame_sink inner;
  axis_sink source;
  tb_frame frames[$];
  logic [127:0] users[$];

  function new(frame_sink inner, axis_sink source);
    this.inner = inner;
    this.source = source;
  endfunction

  virtual function void put(tb_frame f);
    frames.push_back(f);
    users.push_back(source.last_user);
    if (inner != null) inner.put(f);
  endfunction
endclass

// The monitors take a word or byte at the edge where it is sampled. At 10G a lane crosses the
// MII 0.8 ns per lane after that edge, and at 1G the SFD is the eighth byte of the frame.
function automatic real mii_sfd_ns(int port, tb_frame f);
  if (port < NumXg) return f.t_start / 1000.0 + 0.8 * real'(f.start_lane + 7);
  return f.t_start / 1000.0 + 7.0 * 8.0;
endfunction

// A clock read returns the time of the third core cycle after the last handshake of its
// TBL_CMD write, which is the last write handshake before the read.
realtime table_handshake_at;

task automatic table_handshake_watch();
  forever begin
    @(posedge clk_core);
    if ((axil.awvalid && axil.awready) || (axil.wvalid && axil.wready)) table_handshake_at = $realtime;
  end
endtask

function automatic bit same_bytes(bytes_t a, bytes_t b);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

// one timestamp against its SFD time, within 4 ns
function automatic void timestamp_judge(input int dir, input int frame, input int port,
                                        input real offset, inout int checked[2][2],
                                        inout real offset_min[2][2], inout real offset_max[2][2],
                                        inout int misses);
  int speed = port < NumXg ? 0 : 1;
  checked[dir][speed]++;
  if (offset < offset_min[dir][speed]) offset_min[dir][speed] = offset;
  if (offset > offset_max[dir][speed]) offset_max[dir][speed] = offset;
  if (offset > 4.0 || offset < -4.0) begin
    misses++;
    $display("[%0t] timestamp miss: %s frame %0d port %0d offset %0.2f ns", $realtime,
             dir ? "ingress" : "egress", frame, port, offset);
  end
endfunction

task automatic test_timestamp_sweep();
  real t0, t1, t2, ref_ns;
  longint c0, c1, c2, cx;
  entry_t e;
  bit [31:0] status;
  int records = 0;
  int frames = 300;
  int phases = 6;
  int per_round;
  int sent = 0;
  int unmatched = 0;
  int misses = 0;
  int checked[2][2];
  real offset_min[2][2];
  real offset_max[2][2];
  ts_host_tap host_tap;
  void'($value$plusargs("ts_frames=%d", frames));
  void'($value$plusargs("ts_phases=%d", phases));
  if (phases < 1) phases = 1;
  // the record FIFO holds 64, so a round sends at most 60 requests
  if ((frames + phases - 1) / phases > 120) phases = (frames + 119) / 120;
  per_round = (frames + phases - 1) / phases;
  foreach (offset_min[i, j]) begin
    offset_min[i][j] = 1.0e30;
    offset_max[i][j] = -1.0e30;
    checked[i][j] = 0;
  end
  max_cycles = core_cycles + 200_000 + longint'(frames) * 600 + longint'(phases) * 20_000;
  core_setup();

  // the clock counts real time from reset at 1.875 ns a cycle
  clock_read(t0, c0, e);
  check_clock("clock against simulated time since the reset", t0, (clock_read_at - 100_000.0) / 1000.0, 20.0);
  wait_ns(1_000);
  clock_read(t1, c1, e);
  check_clock("clock advance", t1 - t0, real'(c1 - c0) * 1.875, 1.0);

  // a clock write shows in the next reads, with the nanoseconds carried into the seconds
  e = '0;
  e[63:32] = 999_999_000;
  e[95:64] = 32'h5678_9ABC;
  e[111:96] = 16'h1234;
  clock_command(0, e, status, c0);
  if ((status & (TblError | TblTimeout)) != 0) sb.fail($sformatf("clock write status 0x%08h", status));
  ref_ns = real'(16'h9ABC) * 1.0e9 + 999_999_000.0;
  wait_ns(1_500);
  clock_read(t1, c1, e);
  check_clock("clock after a write", t1, ref_ns + real'(c1 + 1 - (c0 + 4)) * 1.875, 2.0);
  if (e[63:32] >= 1_000_000_000 || {e[111:96], e[95:64]} != 48'h1234_5678_9ABD)
    sb.fail($sformatf("clock after the rollover reads %h", e));

  // a step adds its offset once
  e = '0;
  e[31:0] = 5000;
  clock_command(1, e, status, c2);
  if ((status & (TblError | TblTimeout)) != 0) sb.fail($sformatf("step status 0x%08h", status));
  clock_read(t2, c2, e);
  check_clock("clock after a step of 5000 ns", t2 - t1, real'(c2 - c1) * 1.875 + 5000.0, 2.0);

  // refused entries
  e = '0;
  e[31:0] = 32'h2000_0000;
  clock_command(1, e, status, cx);
  if ((status & (TblError | TblTimeout)) != TblError) sb.fail($sformatf("step of 2^29 ns status 0x%08h", status));
  e[31:0] = 32'hE000_0000;
  clock_command(1, e, status, cx);
  if ((status & (TblError | TblTimeout)) != TblError) sb.fail($sformatf("step of -2^29 ns status 0x%08h", status));
  e = '0;
  e[63:32] = 1_000_000_000;
  clock_command(0, e, status, cx);
  if ((status & (TblError | TblTimeout)) != TblError) sb.fail($sformatf("clock write of 10^9 ns status 0x%08h", status));
  e = '0;
  e[112] = 1;
  clock_command(0, e, status, cx);
  if ((status & (TblError | TblTimeout)) != TblError) sb.fail($sformatf("clock write with DATA3 bit 16 status 0x%08h", status));
  clock_read(t1, c1, e);
  check_clock("clock after refused writes", t1 - t2, real'(c1 - c2) * 1.875, 1.0);

  // a new increment of 2 ns a cycle
  core_write(CoreRegTimeIncrFrac, 0);
  core_write(CoreRegTimeIncrNs, 2);
  clock_read(t0, c0, e);
  wait_ns(500);
  clock_read(t1, c1, e);
  check_clock("clock at 2 ns a cycle", t1 - t0, real'(c1 - c0) * 2.0, 1.0);
  core_write(CoreRegTimeIncrNs, 1);
  core_write(CoreRegTimeIncrFrac, 32'hE000_0000);

  // Host frames with a timestamp request leave on every line port and give egress records,
  // and line frames to the host port carry their ingress time on the host sideband. Both are
  // held against the SFD time at the MII, under a new phase of every port clock for each round.
  fork
    table_handshake_watch();
  join_none
  clock_read(clock_map_ptp, c0, e);
  clock_map_sim = table_handshake_at / 1000.0 + 2.0 * 1.875;
  host_on();
  host_tap = new(host_sink.sink, host_sink);
  host_sink.sink = host_tap;
  learn_stations(1);
  host_learn();
  drain(5_000);
  do tbl_read(TblTime, 2, 0, e); while (e[127]);
  for (int r = 0; r < phases && sent < frames; r++) begin
    taps_keep(1);
    host_tap.frames.delete();
    host_tap.users.delete();
    for (int k = 1; k < NumClocks; k++)
      clock_shift[k] = (tsn_dpi_gen_rand() & 32'h7FFF_FFFF) % (k <= NumXg || (k > NumLine && k <= NumLine + NumXg) ? XgPs : GPs);
    wait_ns(100);

    for (int k = 0; k < per_round && sent < frames; k++) begin
      int port = (sent / 2 + 5) % NumLine;
      if (sent % 2 == 0) begin
        host_send(host_payload(HostPort, 0, (sent / 2) % NumLine, 60), 17'(1) << HostUserTs);
      end else begin
        send_frame(port, make_frame(port, 0, HostPort, 64));
      end
      sent++;
      wait_ns(300);
    end
    drain(20_000);

    // egress records, each against the next frame started on its port
    forever begin
      int port;
      real ts;
      tbl_read(TblTime, 2, 0, e);
      if (!e[127]) break;
      records++;
      port = int'(e[88:85]);
      ts = real'(e[47:32]) * 1.0e9 + real'(e[31:0]);
      if (port < NumLine && start_tap[port].frames.size() > 0) begin
        tb_frame f = start_tap[port].frames.pop_front();
        timestamp_judge(0, records, port, ts - clock_at(mii_sfd_ns(port, f)), checked, offset_min,
                        offset_max, misses);
      end else begin
        unmatched++;
      end
    end

    // ingress times on the host sideband, each against the received frame with the same bytes
    foreach (host_tap.frames[i]) begin
      bit found = 0;
      int port = int'(host_tap.users[i][83:80]);
      real ts = real'(host_tap.users[i][47:32]) * 1.0e9 + real'(host_tap.users[i][31:0]);
      if (port >= NumLine) continue;
      foreach (rx_tap[port].frames[j])
        if (same_bytes(rx_tap[port].frames[j].data, host_tap.frames[i].data)) begin
          timestamp_judge(1, i, port, ts - clock_at(mii_sfd_ns(port, rx_tap[port].frames[j])),
                          checked, offset_min, offset_max, misses);
          found = 1;
          break;
        end
      if (!found) unmatched++;
    end
  end
  taps_keep(0);

  // one line for the sum of a measurement split into parts
  $display("timestamp totals: frames %0d phases %0d records %0d misses %0d unmatched %0d egress_10g %0d %0.3f %0.3f egress_1g %0d %0.3f %0.3f ingress_10g %0d %0.3f %0.3f ingress_1g %0d %0.3f %0.3f",
           sent, phases, records, misses, unmatched, checked[0][0], offset_min[0][0],
           offset_max[0][0], checked[0][1], offset_min[0][1], offset_max[0][1], checked[1][0],
           offset_min[1][0], offset_max[1][0], checked[1][1], offset_min[1][1], offset_max[1][1]);
  if (unmatched != 0) sb.fail($sformatf("%0d timestamps without a matching frame", unmatched));
  for (int dir = 0; dir < 2; dir++)
    for (int speed = 0; speed < 2; speed++)
      if (checked[dir][speed] == 0)
        sb.fail($sformatf("no %s timestamp of a %s port checked", dir ? "ingress" : "egress",
                          speed ? "1G" : "10G"));
  if (misses != 0)
    sb.fail($sformatf("%0d of %0d timestamps more than 4 ns from the SFD time", misses,
                      checked[0][0] + checked[0][1] + checked[1][0] + checked[1][1]));
  final_checks();
  core_finish($sformatf(
      ", %0d frames under %0d phase settings, %0d egress records, offsets egress 10G %0.2f..%0.2f ns, 1G %0.2f..%0.2f ns, ingress 10G %0.2f..%0.2f ns, 1G %0.2f..%0.2f ns",
      sent, phases, records, offset_min[0][0], offset_max[0][0], offset_min[0][1],
      offset_max[0][1], offset_min[1][0], offset_max[1][0], offset_min[1][1], offset_max[1][1]));
endtask

// the caller's finish would print a second result line, so this process stops here
task automatic core_finish(string figures = "");
  if (sb.errors != 0 || csr.errors != 0) $display("figures of %s:%s", test_name, figures);
  finish(figures);
  wait (0);
endtask

task automatic run_core_test(string name);
  case (name)
    "csr_access": test_csr_access();
    "fault_lines": test_fault_lines();
    "fdb_learn_forward": test_fdb_learn_forward();
    "flood_multicast": test_flood_multicast();
    "vlan_filter": test_vlan_filter();
    "admission_limits": test_admission_limits();
    "copy_exhaustion": test_copy_exhaustion();
    "two_long_frames": test_two_long_frames();
    "link_down_shared": test_link_down_shared();
    "timestamp_sweep": test_timestamp_sweep();
    default: sb.fail({"unknown test ", name});
  endcase
endtask
