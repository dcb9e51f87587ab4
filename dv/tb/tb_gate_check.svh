// closed-gate rule at the transmit MII, from what software writes on the AXI4-Lite bus

localparam real CheckCycleNs = 1.875;
localparam real CheckNever = 1.0e30;
localparam longint CheckLookaheadNs = 16_384;
// a change time computed behind every other list, or again after a clock step
localparam longint CheckQueueNs = 30_800;
localparam int CheckEntries = 256;
localparam int CheckTblTime = 5;
localparam int CheckTblGate = 10;
localparam bit [15:0] CheckRegPcpClass = 16'h0104;
localparam bit [15:0] CheckRegIncrNs = 16'h0300;
localparam bit [15:0] CheckRegIncrFrac = 16'h0304;
localparam bit [15:0] CheckRegPortCtrl = 16'h0400;
localparam bit [15:0] CheckRegTblAddr = 16'h0800;
localparam bit [15:0] CheckRegTblCmd = 16'h0804;
localparam bit [15:0] CheckRegTblData = 16'h0810;

typedef struct {
  longint interval;
  logic [7:0] states;
  bit written;
} check_entry_t;

// PTP time from one rising core clock edge on, at the increment in force
typedef struct {
  realtime rise;
  real low;
  real high;
  real increment;
} check_anchor_t;

typedef struct {
  realtime request;
  bit [NumLine-1:0] running;
} check_step_t;

// a frame or mPacket on a transmit line, for the tests that look at the order on the wire
typedef struct {
  realtime first_at;
  realtime last_at;
  byte unsigned code;
  int tclass;
  int length;
} line_item_t;

// one operational list of a port
class check_list;
  real start;
  bit start_known;
  real start_low;
  real start_high;
  longint base;
  longint cycle;
  longint extension;
  int length;
  check_entry_t entries[CheckEntries];
  bit complete;

  function logic [7:0] states_at(real offset, output real entry_end);
    real sum = 0;
    for (int k = 0; k < length; k++) begin
      sum += real'(entries[k].interval);
      if (offset < sum) begin
        entry_end = sum;
        return entries[k].states;
      end
    end
    entry_end = real'(cycle);
    return entries[length-1].states;
  endfunction
endclass

class closed_gate_check;
  // registers as written
  bit [31:0] pcp_class;
  int default_pcp[NumLine+1];
  bit [31:0] increment_ns;
  bit [31:0] increment_frac;
  bit [31:0] tbl_addr;
  bit [31:0] tbl_data[4];

  // the table command in flight and the swap status it reads
  bit command_open;
  bit [31:0] command_addr;
  bit command_write;
  bit [127:0] command_data;
  realtime command_at;
  bit status_open;
  int status_list;
  bit [2:0] status_words;
  bit [127:0] status_data;

  check_entry_t admin[NumLine+1][CheckEntries];
  longint admin_base[NumLine+1];
  longint admin_cycle[NumLine+1];
  longint admin_extension[NumLine+1];
  int admin_length[NumLine+1];
  check_list lists[NumLine+1][$];
  check_step_t steps[$];
  check_anchor_t anchors[$];
  int preempt_class[NumLine];
  bit keep_line;
  line_item_t line[NumLine][$];

  // results
  int swaps;
  int checked[NumLine];
  int violations;
  real worst_ns;
  int at_step;
  int unknown_class;
  int unmodeled;
  int errored_finals;

  function new();
    reset_state();
  endfunction

  function void reset_state();
    pcp_class = 32'h00FA_C688;
    foreach (default_pcp[p]) default_pcp[p] = 0;
    increment_ns = 1;
    increment_frac = 32'hE000_0000;
    command_open = 0;
    status_open = 0;
    foreach (admin[p, k]) admin[p][k] = '{interval: 0, states: 8'h00, written: 0};
    foreach (lists[p]) begin
      lists[p].delete();
      admin_base[p] = 0;
      admin_cycle[p] = 0;
      admin_extension[p] = 0;
      admin_length[p] = 0;
    end
    steps.delete();
    foreach (preempt_class[p]) preempt_class[p] = -1;
  endfunction

  function real increment();
    return real'(increment_ns[7:0]) + real'(increment_frac) / 4294967296.0;
  endfunction

  function real lead_ns(int port);
    return port < NumXg ? 44.0 : 60.0;
  endfunction

  function real byte_ps(int port);
    return port < NumXg ? 800.0 : 8000.0;
  endfunction

  // clock
  function void clock_sample(realtime rise, real ns);
    if (anchors.size() > 0) begin
      real cycles = (rise - anchors[$].rise) / real'(CorePs);
      real low = ns - cycles * anchors[$].increment;
      real high = low + 1.0;
      if (low <= anchors[$].high + 0.001 && high >= anchors[$].low - 0.001) begin
        if (low > anchors[$].low) anchors[$].low = low;
        if (high < anchors[$].high) anchors[$].high = high;
        return;
      end
    end
    anchors.push_back('{rise: rise, low: ns, high: ns + 1.0, increment: increment()});
  endfunction

  function real ptp_at(realtime t);
    for (int i = anchors.size() - 1; i >= 0; i--) begin
      if (anchors[i].rise <= t)
        return (anchors[i].low + anchors[i].high) / 2.0 +
            (t - anchors[i].rise) / real'(CorePs) * anchors[i].increment;
    end
    return -CheckNever;
  endfunction

  // the clock may jump only at a step
  function bit same_anchor(realtime t0, realtime t1);
    foreach (anchors[i]) if (anchors[i].rise > t0 && anchors[i].rise <= t1) return 0;
    return 1;
  endfunction

  task watch_clock();
    realtime rise;
    forever begin
      @(posedge clk_core);
      rise = $realtime;
      @(negedge clk_core);
      if (!rst_core_n) continue;
      clock_sample(rise, real'(dut.ptp_now[79:32]) * 1.0e9 + real'(dut.ptp_now[31:0]));
    end
  endtask

  // bus
  task watch_bus();
    bit [15:0] write_addr;
    bit [31:0] write_data;
    bit [15:0] read_addr;
    realtime write_at;
    forever begin
      @(posedge clk_core);
      if (!rst_core_n) begin
        reset_state();
        continue;
      end
      if (axil.awvalid && axil.awready) begin
        write_addr = axil.awaddr;
        write_at = $realtime;
      end
      if (axil.wvalid && axil.wready) begin
        write_data = axil.wdata;
        write_at = $realtime;
      end
      if (axil.arvalid && axil.arready) read_addr = axil.araddr;
      if (axil.bvalid && axil.bready && axil.bresp == 2'b00) written(write_addr, write_data, write_at);
      if (axil.rvalid && axil.rready && axil.rresp == 2'b00) was_read(read_addr, axil.rdata);
    end
  endtask

  function void written(bit [15:0] addr, bit [31:0] data, realtime at);
    if (addr == CheckRegPcpClass) pcp_class = data;
    else if (addr == CheckRegIncrNs) increment_ns = data;
    else if (addr == CheckRegIncrFrac) increment_frac = data;
    else if (addr == CheckRegTblAddr) tbl_addr = data;
    else if (addr >= CheckRegTblData && addr < CheckRegTblData + 16) tbl_data[(addr-CheckRegTblData)/4] = data;
    else if (addr >= CheckRegPortCtrl && addr <= CheckRegPortCtrl + 4 * NumLine)
      default_pcp[(addr-CheckRegPortCtrl)/4] = int'(data[6:4]);
    else if (addr == CheckRegTblCmd && data[0]) begin
      command_open = 1;
      command_addr = tbl_addr;
      command_write = data[1];
      command_data = {tbl_data[3], tbl_data[2], tbl_data[1], tbl_data[0]};
      command_at = at;
      status_open = 0;
      // a clock write takes effect whether or not its status is read
      if (command_write && int'(command_addr[27:24]) == CheckTblTime)
        clock_command(int'(command_addr[19:16]), command_data, at);
    end
  endfunction

  function void was_read(bit [15:0] addr, bit [31:0] data);
    if (addr == CheckRegTblCmd && command_open && !data[0]) begin
      command_open = 0;
      if (data[1] && !data[2] && !data[3]) command_done();
    end else if (addr >= CheckRegTblData && addr < CheckRegTblData + 16) begin
      int n = (addr - CheckRegTblData) / 4;
      tbl_data[n] = data;
      if (status_open && n < 3) begin
        status_data[32*n+:32] = data;
        status_words[n] = 1;
        if (status_words == 3'b111) begin
          status_open = 0;
          swap_status(status_list, status_data);
        end
      end
    end
  endfunction

  function void command_done();
    int port = int'(command_addr[27:24]);
    int select = int'(command_addr[19:16]);
    int list = int'(command_addr[14:8]);
    int entry = int'(command_addr[7:0]);
    if (port != CheckTblGate || list > NumLine) return;
    if (!command_write) begin
      status_open = select == 4;
      status_list = list;
      status_words = '0;
      return;
    end
    case (select)
      0: admin[list][entry] = '{interval: longint'(command_data[31:0]), states: command_data[39:32],
                                written: 1};
      2:
      admin_base[list] = longint'(command_data[79:32]) * 1_000_000_000 + longint'(command_data[29:0]);
      3: begin
        admin_cycle[list] = longint'(command_data[31:0]);
        admin_extension[list] = longint'(command_data[63:32]);
        admin_length[list] = int'(command_data[72:64]);
      end
      4: swap_request(list, command_at);
      default: ;
    endcase
  endfunction

  // first cycle boundary of a list at or after t
  function real boundary_from(longint base, longint cycle, real t);
    if (real'(base) >= t) return real'(base);
    return real'(base) + $ceil((t - real'(base)) / real'(cycle)) * real'(cycle);
  endfunction

  function void swap_request(int list, realtime at);
    check_list l = new();
    real request = ptp_at(at);
    swaps++;
    l.base = admin_base[list];
    l.cycle = admin_cycle[list];
    l.extension = admin_extension[list];
    l.length = admin_length[list];
    l.entries = admin[list];
    l.complete = l.length > 0 && l.cycle > 0;
    for (int k = 0; k < l.length; k++) l.complete &= l.entries[k].written;
    l.start_low = boundary_from(l.base, l.cycle, request + CheckLookaheadNs);
    l.start_high = boundary_from(l.base, l.cycle, request + CheckLookaheadNs + CheckQueueNs);
    l.start = l.start_low;
    l.start_known = l.start_low == l.start_high;

    // the admin bank holds the previous operational list from the swap on
    if (lists[list].size() > 0) admin[list] = lists[list][$].entries;
    else foreach (admin[list][k]) admin[list][k].written = 0;
    lists[list].push_back(l);
  endfunction

  function void swap_status(int list, bit [127:0] status);
    real change;
    if (!status[81] || lists[list].size() == 0) return;
    change = real'(status[79:32]) * 1.0e9 + real'(status[29:0]);
    foreach (lists[list][i]) begin
      check_list l = lists[list][i];
      if (l.start_known) continue;
      if (change < l.start_low || change > l.start_high ||
          (change != real'(l.base) && boundary_from(l.base, l.cycle, change) != change))
        sb.fail($sformatf("closed-gate check: list %0d change time %0.0f, rule allows %0.0f to %0.0f",
                          list, change, l.start_low, l.start_high));
      l.start = change;
      l.start_known = 1;
      return;
    end
  endfunction

  // A clock write or step closes every running list at once. The list in force stays in force
  // in the new time, and a pending swap waits for a change time computed again.
  function void clock_command(int select, bit [127:0] data, realtime at);
    check_step_t s;
    real now = ptp_at(at);
    if (select == 0 && (data[63:32] >= 32'd1_000_000_000 || data[127:112] != 0)) return;
    if (select == 1 && (int'(data[31:0]) <= -(1 << 29) || int'(data[31:0]) >= (1 << 29))) return;
    if (select > 1) return;
    s.request = at;
    s.running = '0;
    for (int p = 0; p <= NumLine; p++) begin
      int current = -1;
      foreach (lists[p][i]) if (lists[p][i].start_known && lists[p][i].start <= now) current = i;
      if (current < 0) continue;
      if (p < NumLine) s.running[p] = 1;
      repeat (current) void'(lists[p].pop_front());
      lists[p][0].start = -CheckNever;
      for (int i = 1; i < lists[p].size(); i++) begin
        lists[p][i].start_known = 0;
        lists[p][i].start_low = -CheckNever;
        lists[p][i].start_high = CheckNever;
      end
    end
    steps.push_back(s);
  endfunction

  // gate states of a port list at PTP time t, the time of its next list event, and whether the
  // schedule is known there
  function logic [7:0] states_at(int port, real t, output real next, output bit known);
    int current = -1;
    real change = CheckNever;
    check_list l;
    real cycle_start;
    real offset;
    real entry_end;
    logic [7:0] states;
    known = 1;
    next = CheckNever;
    foreach (lists[port][i]) begin
      if (lists[port][i].start_known && lists[port][i].start <= t) begin
        current = i;
        continue;
      end
      if (!lists[port][i].start_known && lists[port][i].start_low <= t) begin
        known = 0;
        return 8'hFF;
      end
      change = lists[port][i].start_known ? lists[port][i].start : lists[port][i].start_low;
      break;
    end
    if (current < 0) begin
      next = change;
      return 8'hFF;
    end
    l = lists[port][current];
    if (!l.complete) begin
      known = 0;
      return 8'hFF;
    end
    offset = t - real'(l.base);
    cycle_start = real'(l.base) + $floor(offset / real'(l.cycle)) * real'(l.cycle);
    offset = t - cycle_start;

    // a boundary less than the extension ahead of the change time is skipped
    if (change < CheckNever && l.extension > 0) begin
      real lowest = change - real'(l.extension);
      real skipped;
      if (l.start > lowest) lowest = l.start;
      skipped = real'(l.base) + ($floor((lowest - real'(l.base)) / real'(l.cycle)) + 1.0) *
          real'(l.cycle);
      if (skipped < change && t >= skipped) begin
        next = change;
        return l.states_at(real'(l.cycle) - 0.5, entry_end);
      end
    end

    states = l.states_at(offset, entry_end);
    next = cycle_start + entry_end;
    if (next > cycle_start + real'(l.cycle)) next = cycle_start + real'(l.cycle);
    if (next > change) next = change;
    if (next <= t) next = t + 0.5;
    return states;
  endfunction

  function int class_of(int port, tb_frame f);
    int pcp;
    if (f.data.size() < 15) return -1;
    if ((f.data[12] == 8'h81 && f.data[13] == 8'h00) || (f.data[12] == 8'h88 && f.data[13] == 8'hA8))
      pcp = int'(f.data[14] >> 5);
    else begin
      // untagged: the default PCP of the ingress port, known here only when every port has the same
      pcp = default_pcp[0];
      foreach (default_pcp[p]) if (default_pcp[p] != pcp) return -1;
    end
    return int'(pcp_class[3*pcp+:3]);
  endfunction

  function void violation(int port, int tclass, tb_frame f, real first, real last, string what);
    violations++;
    if (violations <= 10)
      $display("[%0t] closed gate: port %0d class %0d, %0d bytes (code 0x%02h) on the MII from %0.1f to %0.1f ns PTP, %s",
               $realtime, port, tclass, f.wire_len, f.sfd, first, last, what);
    sb.fail($sformatf("closed gate: port %0d class %0d, %0d bytes from %0.1f to %0.1f ns PTP, %s",
                      port, tclass, f.wire_len, first, last, what));
  endfunction

  // every frame and mPacket, from its start character or first preamble byte to its last byte
  function void check(int port, tb_frame f);
    int tclass;
    int start = smd_start_index(f.sfd);
    realtime first_at;
    realtime last_at;
    real first;
    real last;
    real tolerance = CheckCycleNs;
    real t;
    real closed_from;
    bit closed = 0;
    bit known;
    int latest;

    if (f.sfd == Sfd || start >= 0) begin
      tclass = class_of(port, f);
      if (start >= 0) preempt_class[port] = tclass;
    end else if (smd_cont_index(f.sfd) >= 0) begin
      // an errored final fragment carries no frame bytes and is sent after the close
      if (f.wire_len == 5) begin
        errored_finals++;
        return;
      end
      tclass = preempt_class[port];
    end else begin
      return;
    end
    first_at = f.t_start + (port < NumXg ? real'(f.start_lane) * 800.0 : 0.0);
    last_at = first_at + real'(7 + f.wire_len) * byte_ps(port);
    if (keep_line)
      line[port].push_back('{first_at: first_at, last_at: last_at, code: f.sfd, tclass: tclass,
                             length: f.wire_len});
    if (tclass < 0) begin
      unknown_class++;
      return;
    end

    // clock steps: a frame on the wire at a step belongs to the old time, and every gate of a
    // running list is closed from the announcement until the resume time of the last step
    latest = -1;
    foreach (steps[i]) begin
      if (!steps[i].running[port] || last_at < steps[i].request) continue;
      if (first_at < steps[i].request) begin
        at_step++;
        return;
      end
      latest = i;
    end
    if (latest >= 0) begin
      realtime shut = steps[latest].request + 10.0 * CorePs + lead_ns(port) * 1000.0 + CorePs;
      real resume = ptp_at(steps[latest].request + 16.0 * CorePs) - 6.0 * increment() +
          CheckLookaheadNs;
      if (first_at < shut) begin
        at_step++;
        return;
      end
      if (ptp_at(first_at) < resume - 2.0 * tolerance) begin
        checked[port]++;
        violation(port, tclass, f, ptp_at(first_at), ptp_at(last_at),
                  $sformatf("started %0.1f ns after a clock step write, while the lists realign (resume at %0.1f)",
                            (first_at - steps[latest].request) / 1000.0, resume));
        return;
      end
    end
    if (!same_anchor(first_at, last_at)) begin
      at_step++;
      return;
    end

    first = ptp_at(first_at);
    last = ptp_at(last_at);
    checked[port]++;
    t = first - 2.0 * tolerance;
    while (t <= last + 2.0 * tolerance) begin
      real next;
      logic [7:0] states = states_at(port, t, next, known);
      if (!known) begin
        unmodeled++;
        return;
      end
      if (!states[tclass] && !closed) begin
        closed = 1;
        closed_from = t;
      end else if (states[tclass] && closed) begin
        closed = 0;
        if (inside_closed(port, tclass, f, first, last, closed_from, t)) return;
      end
      t = next;
    end
    if (closed) void'(inside_closed(port, tclass, f, first, last, closed_from, CheckNever));
  endfunction

  // bytes inside a closed run, one core cycle in from each of its transitions
  function bit inside_closed(int port, int tclass, tb_frame f, real first, real last, real from,
                             real to);
    real low = from + CheckCycleNs;
    real high = to - CheckCycleNs;
    if (low < first) low = first;
    if (high > last) high = last;
    if (low > high) return 0;
    if (high - low > worst_ns) worst_ns = high - low;
    violation(port, tclass, f, first, last, $sformatf("gate closed from %0.1f to %0.1f", from, to));
    return 1;
  endfunction

  function void report();
    int total = 0;
    int ports = 0;
    if (swaps == 0) return;
    foreach (checked[p]) begin
      total += checked[p];
      if (checked[p] > 0) ports++;
    end
    $display("closed-gate check: %0d swaps, %0d frames and mPackets on %0d ports, %0d on the wire at a clock step, %0d of unknown class, %0d past an unknown change time, %0d errored final fragments, %0d violations up to %0.1f ns",
             swaps, total, ports, at_step, unknown_class, unmodeled, errored_finals, violations,
             worst_ns);
  endfunction
endclass

class closed_gate_tap extends frame_sink;
  closed_gate_check owner;
  int port;

  function new(closed_gate_check owner, int port);
    this.owner = owner;
    this.port = port;
  endfunction

  virtual function void put(tb_frame f);
    owner.check(port, f);
  endfunction
endclass

closed_gate_check gate_check;

task automatic gate_check_attach();
  gate_check = new();
  for (int p = 0; p < NumLine; p++) begin
    closed_gate_tap tap = new(gate_check, p);
    if (p < NumXg) xg_tx_mon[p].line_sink = tap;
    else g_tx_mon[p-NumXg].line_sink = tap;
  end
  fork
    gate_check.watch_clock();
    gate_check.watch_bus();
  join_none
endtask
