module tb_psfp;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int NumLine = line_ports(Cfg);
  localparam int Streams = 1024;
  localparam int Filters = 256;
  localparam int Meters = 256;
  localparam int Gates = 64;
  localparam int WalkCycles = 1024;
  localparam int StepCycles = 512;
  localparam longint TokenScale = 4096;
  localparam longint WatchdogCycles = 3_000_000;

  // table selects of port 8
  localparam int SelMap = 0;
  localparam int SelFilter = 1;
  localparam int SelCountLow = 2;
  localparam int SelCountHigh = 3;
  localparam int SelStatus = 4;
  localparam int SelMeter = 5;
  localparam int SelMeterState = 6;
  localparam int SelIsolation = 7;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  frame_desc_t in_desc;
  logic out_valid;
  logic out_ready;
  frame_desc_t out_desc;
  csr_cfg_t csr_cfg;
  logic [Gates-1:0] gate_open;
  logic [Gates-1:0][3:0] gate_ipv;
  logic [NumLine-1:0] rx_cut;
  logic [NumLine-1:0] port_isolated;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  fault_t fault;
  logic init_done;
  scrub_req_t scrub_req;
  scrub_rsp_t scrub_rsp;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  tsn_psfp #(
      .Cfg(Cfg)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_desc         (in_desc),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_desc        (out_desc),
      .csr_cfg         (csr_cfg),
      .stream_gate_open(gate_open),
      .stream_gate_ipv (gate_ipv),
      .rx_cut          (rx_cut),
      .port_isolated   (port_isolated),
      .tbl_req         (tbl_req),
      .tbl_rsp         (tbl_rsp),
      .fault           (fault),
      .init_done       (init_done),
      .scrub_req       (scrub_req),
      .scrub_rsp       (scrub_rsp)
  );

  // cycles since the end of reset, the step count of the meters
  longint cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  typedef struct {
    longint cir;
    longint cbs;
    longint eir;
    longint ebs;
    bit coupling;
    bit color_aware;
    bit drop_yellow;
    bit mark_enable;
  } meter_cfg_t;

  typedef struct {
    longint committed;
    longint excess;
    bit mark_red;
    longint next_refresh;
  } meter_state_t;

  typedef struct {
    int max_sdu;
    bit blocked_enable;
    bit gate_enable;
    int gate;
    bit meter_enable;
    int meter;
  } filter_cfg_t;

  typedef struct {
    frame_desc_t desc;
    longint accept;
    bit active;
    bit matched;
    int filter;
    int pcp;
    bit counted;
    bit early_drop;
    bit meter_on;
    bit discard;
    bit [5:0] counts;
    bit ipv_valid;
    bit [2:0] ipv;
  } frame_t;

  // reference model of filters, meters, counters and isolation, from the specification
  class psfp_model;
    int map_filter[Streams][8];
    int wild_filter[8];
    filter_cfg_t filters[Filters];
    bit blocked[Filters];
    longint unsigned counters[Filters][6];
    meter_cfg_t meter_cfg[Meters];
    meter_state_t meter_state[Meters];
    bit isolated[NumLine];
    int cut_count[NumLine];
    int red_count[NumLine];
    int iso_enable;
    int cut_threshold;
    int red_threshold;
    frame_t inflight[$];
    frame_desc_t expected[$];
    int greens;
    int yellows;
    int reds;
    int drops;
    int isolations;

    function new();
      foreach (map_filter[s, p]) map_filter[s][p] = -1;
      foreach (wild_filter[p]) wild_filter[p] = -1;
    endfunction

    // first refresh of meter m whose state read falls after cycle t
    static function longint refresh_after(int m, longint t);
      longint first;
      longint phase;
      first = WalkCycles + 1 + 2;
      phase = (2 * m + 3) % StepCycles;
      if (t < first) t = first - 1;
      return t + 1 + ((phase - (t + 1) % StepCycles + StepCycles) % StepCycles);
    endfunction

    function void meter_restart(int m, longint now);
      meter_state[m].committed = meter_cfg[m].cbs * TokenScale;
      meter_state[m].excess = meter_cfg[m].ebs * TokenScale;
      meter_state[m].mark_red = 0;
      meter_state[m].next_refresh = refresh_after(m, now);
    endfunction

    function void refresh_until(int m, longint t);
      longint cbs, ebs, tc, te, over;
      cbs = meter_cfg[m].cbs * TokenScale;
      ebs = meter_cfg[m].ebs * TokenScale;
      while (meter_state[m].next_refresh < t) begin
        tc = meter_state[m].committed + meter_cfg[m].cir;
        te = meter_state[m].excess + meter_cfg[m].eir;
        over = 0;
        if (tc > cbs) begin
          over = tc - cbs;
          tc = cbs;
        end
        if (meter_cfg[m].coupling) te += over;
        if (te > ebs) te = ebs;
        meter_state[m].committed = tc;
        meter_state[m].excess = te;
        meter_state[m].next_refresh += StepCycles;
      end
    endfunction

    // RFC 4115 marking; returns 1 when the meter discards the frame
    function bit meter_frame(int m, int bytes, bit yellow_in, longint t);
      longint b;
      int color;
      bit discard;
      refresh_until(m, t);
      b = longint'(bytes) * TokenScale;
      if (meter_state[m].mark_red) color = 2;
      else if (meter_cfg[m].color_aware && yellow_in) color = meter_state[m].excess >= b ? 1 : 2;
      else if (meter_state[m].committed >= b) color = 0;
      else if (meter_state[m].excess >= b) color = 1;
      else color = 2;
      if (color == 0) meter_state[m].committed -= b;
      if (color == 1) meter_state[m].excess -= b;
      discard = color == 2 || (color == 1 && meter_cfg[m].drop_yellow);
      if (discard && meter_cfg[m].mark_enable) meter_state[m].mark_red = 1;
      if (color == 0) greens++;
      else if (color == 1) yellows++;
      else reds++;
      return discard;
    endfunction

    function void isolation_event(int port, bit cut, bit red);
      bit trip;
      trip = 0;
      if (cut && cut_threshold != 0 && cut_count[port] + 1 >= cut_threshold) trip = 1;
      if (red && red_threshold != 0 && red_count[port] + 1 >= red_threshold) trip = 1;
      if (cut && cut_count[port] != 255) cut_count[port]++;
      if (red && red_count[port] != 65535) red_count[port]++;
      if (trip && iso_enable[port] && !isolated[port]) begin
        isolated[port] = 1;
        isolations++;
      end
    endfunction

    function void release_ports(int mask);
      for (int p = 0; p < NumLine; p++) begin
        if (mask[p]) begin
          isolated[p]  = 0;
          cut_count[p] = 0;
          red_count[p] = 0;
        end
      end
    endfunction

    function void accept(frame_desc_t d, longint t, csr_cfg_t cfg);
      frame_t f;
      f.desc = d;
      f.accept = t;
      f.matched = 0;
      f.filter = -1;
      f.counted = 0;
      f.early_drop = 0;
      f.meter_on = 0;
      f.discard = 0;
      f.counts = '0;
      f.ipv_valid = 0;
      f.ipv = '0;
      f.active = d.drop == DropNone;
      f.pcp = d.parse.vlan_valid ? int'(d.parse.pcp) : int'(cfg.default_pcp[d.in_port]);
      inflight.push_back(f);
    endfunction

    // one clock edge: decisions of the frames in their filter stage see the isolation state faults_before
    // the events of this edge
    function void tick(longint t, logic [Gates-1:0] open, logic [Gates-1:0][3:0] ipv,
                       logic [NumLine-1:0] cut);
      bit red_event[NumLine];
      foreach (red_event[p]) red_event[p] = 0;
      foreach (inflight[i]) begin
        frame_t f;
        f = inflight[i];
        if (t == f.accept + 4) begin
          bit iso, oversize, sdu_pass, gate_open_now, gate_pass;
          filter_cfg_t c;
          int h;
          h = int'(f.desc.stream);
          if (f.desc.stream_valid && map_filter[h][f.pcp] >= 0) begin
            f.matched = 1;
            f.filter  = map_filter[h][f.pcp];
          end else if (wild_filter[f.pcp] >= 0) begin
            f.matched = 1;
            f.filter  = wild_filter[f.pcp];
          end
          iso = int'(f.desc.in_port) < NumLine && isolated[f.desc.in_port];
          f.counted = f.active && !iso && f.matched;
          if (f.matched) begin
            c = filters[f.filter];
            oversize = c.max_sdu != 0 && int'(f.desc.length) > c.max_sdu;
            sdu_pass = !oversize && !blocked[f.filter];
            gate_open_now = !c.gate_enable || open[c.gate];
            gate_pass = sdu_pass && gate_open_now;
            f.counts = {1'b0, !sdu_pass, sdu_pass, sdu_pass && !gate_open_now, gate_pass, 1'b1};
            f.meter_on = f.counted && gate_pass && c.meter_enable;
            f.ipv_valid = f.counted && gate_pass && c.gate_enable && ipv[c.gate][3];
            f.ipv = ipv[c.gate][2:0];
            if (f.counted && oversize && c.blocked_enable) blocked[f.filter] = 1;
          end else begin
            gate_pass = 1;
          end
          f.early_drop = f.active && (iso || (f.matched && !gate_pass));
        end
        if (t == f.accept + 6 && f.meter_on) begin
          f.discard = meter_frame(filters[f.filter].meter, int'(f.desc.length),
                                  f.desc.parse.vlan_valid && f.desc.parse.dei, t);
        end
        if (t == f.accept + 9) begin
          frame_desc_t e;
          bit meter_drop;
          meter_drop = f.meter_on && f.discard;
          e = f.desc;
          if (f.active) e.drop = (f.early_drop || meter_drop) ? DropFilter : DropNone;
          e.ipv_valid = f.ipv_valid && !meter_drop;
          e.ipv = e.ipv_valid ? f.ipv : 3'd0;
          if (e.drop == DropFilter && f.active) drops++;
          expected.push_back(e);
          if (f.counted) begin
            bit [5:0] inc;
            inc = f.counts;
            inc[5] = meter_drop;
            for (int k = 0; k < 6; k++) if (inc[k]) counters[f.filter][k]++;
          end
          if (meter_drop && int'(f.desc.in_port) < NumLine) red_event[f.desc.in_port] = 1;
        end
        inflight[i] = f;
      end
      while (inflight.size() > 0 && t >= inflight[0].accept + 9) void'(inflight.pop_front());
      for (int p = 0; p < NumLine; p++) begin
        if (cut[p] || red_event[p]) isolation_event(p, cut[p], red_event[p]);
      end
    endfunction
  endclass

  psfp_model model;
  int errors;
  int checked;
  int accepts;
  int out_ready_percent;
  bit iso_check;
  fault_t fault_log[$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("FAIL: %s (cycle %0d)", msg, cycle);
  endfunction

  // scrub requests taken and answered, sampled at the clock edge
  int scrub_takes;
  int scrub_dones;
  longint scrub_take_cycle;
  longint scrub_done_cycle;
  bit scrub_done_cancelled;

  initial begin
    scrub_takes = 0;
    scrub_dones = 0;
  end

  always @(posedge clk) begin
    if (rst_n && scrub_req.valid && scrub_rsp.ready) begin
      scrub_takes++;
      scrub_take_cycle = longint'(cycle);
    end
    if (rst_n && scrub_rsp.done) begin
      scrub_dones++;
      scrub_done_cycle = longint'(cycle);
      scrub_done_cancelled = scrub_rsp.cancelled;
    end
  end

  // model and checks run on every clock edge
  always @(posedge clk) begin
    if (rst_n && model != null) begin
      for (int p = 0; p < NumLine; p++) begin
        if (iso_check && port_isolated[p] !== model.isolated[p]) begin
          fail($sformatf("port_isolated[%0d] is %0d, model %0d", p, port_isolated[p],
                         model.isolated[p]));
        end
      end
      if (in_valid && in_ready) begin
        model.accept(in_desc, cycle, csr_cfg);
        accepts++;
      end
      model.tick(cycle, gate_open, gate_ipv, rx_cut);
      if (out_valid && out_ready) begin
        frame_desc_t e;
        frame_desc_t got;
        if (model.expected.size() == 0) begin
          fail("frame out with none expected");
        end else begin
          e = model.expected.pop_front();
          got = out_desc;
          if (!got.ipv_valid) got.ipv = '0;
          if (got != e) begin
            fail($sformatf("frame port %0d stream %0d/%0d length %0d: drop %0d ipv %0d/%0d, expected drop %0d ipv %0d/%0d%s",
                           e.in_port, e.stream_valid, e.stream, e.length, got.drop, got.ipv_valid,
                           got.ipv, e.drop, e.ipv_valid, e.ipv,
                           (got.drop == e.drop && got.ipv_valid == e.ipv_valid) ?
                           ", other fields changed" : ""));
          end
          checked++;
        end
      end
      if (fault.valid) fault_log.push_back(fault);
    end
  end

  // random output backpressure
  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) < out_ready_percent);
  end

  initial begin
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cycle > WatchdogCycles) begin
        $display("FAIL: watchdog at cycle %0d", cycle);
        $finish;
      end
    end
  end

  class psfp_tests;
    // table access
    task automatic table_op(input int sel, input int index, input bit write,
                            input logic [127:0] wdata, output logic [127:0] rdata,
                            output bit error);
      @(negedge clk);
      tbl_req.valid = 1'b1;
      tbl_req.write = write;
      tbl_req.table_sel = 4'(sel);
      tbl_req.index = 16'(index);
      tbl_req.wdata = wdata;
      @(negedge clk);
      tbl_req = '0;
      while (!tbl_rsp.valid) @(negedge clk);
      rdata = tbl_rsp.rdata;
      error = tbl_rsp.error;
    endtask

    task automatic table_write(int sel, int index, logic [127:0] wdata);
      logic [127:0] rdata;
      bit error;
      table_op(sel, index, 1'b1, wdata, rdata, error);
      if (error) fail($sformatf("table write select %0d index %0d answered an error", sel, index));
    endtask

    task automatic table_read(input int sel, input int index, output logic [127:0] rdata);
      bit error;
      table_op(sel, index, 1'b0, '0, rdata, error);
      if (error) fail($sformatf("table read select %0d index %0d answered an error", sel, index));
    endtask

    task automatic map_row(int index, int row[8]);
      logic [127:0] w;
      w = '0;
      for (int p = 0; p < 8; p++) if (row[p] >= 0) w[9*p+:9] = {1'b1, 8'(row[p])};
      table_write(SelMap, index, w);
      if (index == Streams) model.wild_filter = row;
      else model.map_filter[index] = row;
    endtask

    task automatic set_filter(int f, filter_cfg_t c);
      logic [127:0] w;
      w = '0;
      w[15:0] = 16'(c.max_sdu);
      w[16] = c.blocked_enable;
      w[17] = c.gate_enable;
      w[23:18] = 6'(c.gate);
      w[24] = c.meter_enable;
      w[32:25] = 8'(c.meter);
      table_write(SelFilter, f, w);
      model.filters[f] = c;
    endtask

    task automatic set_meter(int m, meter_cfg_t c);
      logic [127:0] w;
      w = '0;
      w[23:0] = 24'(c.cir);
      w[43:24] = 20'(c.cbs);
      w[67:44] = 24'(c.eir);
      w[87:68] = 20'(c.ebs);
      w[88] = c.coupling;
      w[89] = c.color_aware;
      w[90] = c.drop_yellow;
      w[91] = c.mark_enable;
      table_write(SelMeter, m, w);
      model.meter_cfg[m] = c;
      model.meter_restart(m, cycle);
    endtask

    task automatic set_isolation(int enable, int cut, int red, int window);
      table_write(SelIsolation, 0, {32'b0, 32'(window), 16'b0, 16'(red), 8'b0, 8'(cut),
                                    16'(enable)});
      model.iso_enable = enable;
      model.cut_threshold = cut;
      model.red_threshold = red;
    endtask

    task automatic release_ports(int mask);
      table_write(SelIsolation, 1, 128'(mask));
      model.release_ports(mask);
    endtask

    // frames
    function automatic frame_desc_t random_desc();
      logic [$bits(frame_desc_t)-1:0] raw;
      frame_desc_t d;
      for (int i = 0; i < $bits(frame_desc_t); i++) raw[i] = 1'($urandom());
      d = raw;
      d.drop = ($urandom_range(19) == 0) ? DropRxError : DropNone;
      d.in_port = PortW'($urandom_range(NumLine));
      d.length = FrameLenW'($urandom_range(1522, 64));
      d.ipv_valid = 1'b0;
      d.ipv = '0;
      return d;
    endfunction

    task automatic send(frame_desc_t d, int gap);
      int n;
      n = accepts;
      @(negedge clk);
      in_valid = 1'b1;
      in_desc  = d;
      while (accepts == n) @(negedge clk);
      in_valid = 1'b0;
      repeat (gap) @(negedge clk);
    endtask

    task automatic drain();
      int limit;
      limit = 0;
      while ((model.expected.size() > 0 || model.inflight.size() > 0) && limit < 20000) begin
        @(negedge clk);
        limit++;
      end
      repeat (20) @(negedge clk);
      if (model.expected.size() > 0 || model.inflight.size() > 0) begin
        fail($sformatf("%0d frames still expected", model.expected.size() + model.inflight.size()));
      end
    endtask

    task automatic check_counters(int f);
      logic [127:0] low;
      logic [127:0] high;
      longint unsigned want[6];
      table_read(SelCountLow, f, low);
      table_read(SelCountHigh, f, high);
      want = model.counters[f];
      for (int k = 0; k < 6; k++) begin
        longint unsigned got;
        got = k < 4 ? longint'(low[32*k+:32]) : longint'(high[32*(k-4)+:32]);
        if (got != (want[k] & 64'hFFFF_FFFF))
          fail($sformatf("filter %0d counter %0d reads %0d, model %0d", f, k, got, want[k]));
      end
    endtask

    // stream handle with a stream entry, or a frame without one
    function automatic frame_desc_t stream_frame(int handle, int pcp, int port = -1);
      frame_desc_t d;
      d = random_desc();
      d.drop = DropNone;
      d.stream_valid = handle >= 0;
      d.stream = StreamW'(handle < 0 ? 0 : handle);
      d.parse.vlan_valid = 1'b1;
      d.parse.pcp = 3'(pcp);
      d.parse.dei = 1'b0;
      if (port >= 0) d.in_port = PortW'(port);
      return d;
    endfunction

    task automatic test_unmatched();
      for (int k = 0; k < 400; k++) send(random_desc(), $urandom_range(3));
      drain();
      if (model.drops != 0) fail("model dropped unmatched frames");
    endtask

    task automatic test_filters();
      int row[8];
      filter_cfg_t c;
      for (int f = 0; f < 8; f++) begin
        c = '{default: 0};
        set_filter(f, c);
      end
      for (int h = 0; h < 12; h++) begin
        for (int p = 0; p < 8; p++) row[p] = ($urandom_range(2) == 0) ? -1 : $urandom_range(5);
        map_row(h * 37, row);
      end
      for (int p = 0; p < 8; p++) row[p] = (p % 3 == 0) ? 7 : -1;
      map_row(Streams, row);
      for (int k = 0; k < 600; k++) begin
        int h;
        h = ($urandom_range(3) == 0) ? -1 : 37 * $urandom_range(13);
        send(stream_frame(h >= Streams ? 5 : h, $urandom_range(7)), $urandom_range(4));
      end
      drain();
      for (int f = 0; f < 8; f++) check_counters(f);
    endtask

    task automatic test_sdu();
      int row[8];
      filter_cfg_t c;
      logic [127:0] r;
      c = '{max_sdu: 500, blocked_enable: 1, default: 0};
      set_filter(20, c);
      c = '{max_sdu: 300, blocked_enable: 0, default: 0};
      set_filter(21, c);
      foreach (row[p]) row[p] = 20;
      map_row(100, row);
      foreach (row[p]) row[p] = 21;
      map_row(101, row);
      for (int k = 0; k < 40; k++) begin
        frame_desc_t d;
        d = stream_frame(100 + (k % 2), 0);
        d.length = FrameLenW'((k < 20) ? 400 + 10 * k : 200);
        send(d, $urandom_range(2));
      end
      drain();
      table_read(SelStatus, 20, r);
      if (r[0] !== 1'b1) fail("filter 20 not blocked after an oversize frame");
      table_read(SelStatus, 21, r);
      if (r[0] !== 1'b0) fail("filter 21 blocked without the blocking enable");
      for (int k = 0; k < 6; k++) begin
        frame_desc_t d;
        d = stream_frame(100, 0);
        d.length = 100;
        send(d, 0);
      end
      drain();
      table_write(SelStatus, 20, 128'h1);
      model.blocked[20] = 0;
      table_read(SelStatus, 20, r);
      if (r[0] !== 1'b0) fail("filter 20 still blocked after the clear");
      for (int k = 0; k < 6; k++) begin
        frame_desc_t d;
        d = stream_frame(100, 0);
        d.length = FrameLenW'(k == 3 ? 501 : 500);
        send(d, 1);
      end
      drain();
      check_counters(20);
      check_counters(21);
    endtask

    task automatic test_gates();
      int row[8];
      filter_cfg_t c;
      for (int f = 30; f < 38; f++) begin
        c = '{gate_enable: 1, gate: (f - 30) * 7 + 3, default: 0};
        set_filter(f, c);
      end
      for (int p = 0; p < 8; p++) row[p] = 30 + p;
      map_row(200, row);
      for (int round = 0; round < 6; round++) begin
        @(negedge clk);
        for (int g = 0; g < Gates; g++) begin
          gate_open[g] = 1'($urandom());
          gate_ipv[g]  = 4'($urandom());
        end
        for (int k = 0; k < 60; k++) send(stream_frame(200, $urandom_range(7)), $urandom_range(3));
        drain();
      end
      gate_open = '1;
      gate_ipv  = '0;
      for (int f = 30; f < 38; f++) check_counters(f);
    endtask

    // meters at several rates; rates are bytes per step with 12 fraction bits
    task automatic test_meters();
      int row[8];
      filter_cfg_t c;
      meter_cfg_t m;
      longint rates[6] = '{60, 120, 300, 600, 1200, 37};
      for (int i = 0; i < 6; i++) begin
        m = '{cir: rates[i] * TokenScale + $urandom_range(4095), cbs: 1600 + 800 * i,
              eir: (i % 3) * 90 * TokenScale, ebs: 1522 + 500 * (i % 2), coupling: i % 2,
              color_aware: i == 2, drop_yellow: i == 4, mark_enable: 0};
        set_meter(40 + i, m);
        c = '{meter_enable: 1, meter: 40 + i, default: 0};
        set_filter(50 + i, c);
        foreach (row[p]) row[p] = 50 + i;
        map_row(300 + i, row);
      end
      for (int k = 0; k < 3000; k++) begin
        frame_desc_t d;
        d = stream_frame(300 + $urandom_range(5), $urandom_range(7));
        d.parse.dei = ($urandom_range(3) == 0);
        send(d, ($urandom_range(3) == 0) ? 0 : $urandom_range(60));
      end
      drain();
      // meter 43 has no excess rate, so its excess bucket fills only from committed overflow
      for (int burst = 0; burst < 4; burst++) begin
        repeat (6000) @(negedge clk);
        for (int k = 0; k < 8; k++) send(stream_frame(303, 0), 0);
      end
      drain();
      for (int i = 0; i < 6; i++) check_counters(50 + i);
      $display("meters: %0d green, %0d yellow, %0d red", model.greens, model.yellows, model.reds);
      if (model.greens == 0 || model.yellows == 0 || model.reds == 0)
        fail("meter test did not reach all three colors");
    endtask

    // two handles on one meter with no refill, so every deduction shows in the bucket
    task automatic test_shared_meter();
      int row[8];
      filter_cfg_t c;
      meter_cfg_t m;
      logic [127:0] r;
      m = '{cbs: 1000000, ebs: 200000, default: 0};
      set_meter(60, m);
      c = '{meter_enable: 1, meter: 60, default: 0};
      set_filter(70, c);
      set_filter(71, c);
      foreach (row[p]) row[p] = 70;
      map_row(400, row);
      foreach (row[p]) row[p] = 71;
      map_row(401, row);
      for (int rep = 0; rep < 20; rep++) begin
        for (int apart = 2; apart <= 16; apart += 2) begin
          send(stream_frame(400, 1), apart - 2);
          send(stream_frame(401, 2), 20);
        end
      end
      drain();
      table_read(SelMeterState, 60, r);
      model.refresh_until(60, cycle);
      if (r[31:0] != 32'(model.meter_state[60].committed) ||
          r[63:32] != 32'(model.meter_state[60].excess))
        fail($sformatf("shared meter tokens %0d/%0d, model %0d/%0d", r[31:0], r[63:32],
                       model.meter_state[60].committed, model.meter_state[60].excess));
      check_counters(70);
      check_counters(71);
    endtask

    // mark-all-frames-red stays until software clears it
    task automatic test_mark_red();
      int row[8];
      filter_cfg_t c;
      meter_cfg_t m;
      logic [127:0] r;
      m = '{cir: 200 * TokenScale, cbs: 3000, mark_enable: 1, default: 0};
      set_meter(61, m);
      c = '{meter_enable: 1, meter: 61, default: 0};
      set_filter(72, c);
      foreach (row[p]) row[p] = 72;
      map_row(402, row);
      for (int k = 0; k < 30; k++) send(stream_frame(402, 0), 0);
      drain();
      table_read(SelMeterState, 61, r);
      if (r[64] !== 1'b1) fail("mark-all-red not set after a red frame");
      for (int k = 0; k < 10; k++) send(stream_frame(402, 0), 600);
      drain();
      table_write(SelMeterState, 61, 128'h1);
      model.refresh_until(61, cycle);
      model.meter_state[61].mark_red = 0;
      table_read(SelMeterState, 61, r);
      if (r[64] !== 1'b0) fail("mark-all-red not cleared");
      for (int k = 0; k < 10; k++) send(stream_frame(402, 0), 600);
      drain();
      check_counters(72);
    endtask

    task automatic test_isolation();
      int row[8];
      filter_cfg_t c;
      meter_cfg_t m;
      bit seen;
      // red frames on port 5 and cut events on port 2
      m = '{cir: 10 * TokenScale, cbs: 1600, default: 0};
      set_meter(62, m);
      c = '{meter_enable: 1, meter: 62, default: 0};
      set_filter(73, c);
      foreach (row[p]) row[p] = 73;
      map_row(403, row);
      set_isolation('h024, 3, 4, 0);
      for (int k = 0; k < 12; k++) send(stream_frame(403, 0, 5), 4);
      for (int k = 0; k < 4; k++) begin
        @(negedge clk);
        rx_cut[2] = 1'b1;
        @(negedge clk);
        rx_cut[2] = 1'b0;
        repeat (3) @(negedge clk);
        for (int j = 0; j < 3; j++) send(stream_frame(-1, 0, 2), 2);
      end
      drain();
      if (!port_isolated[5] || !port_isolated[2]) fail("babbling ports not isolated");
      seen = 0;
      foreach (fault_log[i]) seen |= fault_log[i].fault_class == FaultStream && fault_log[i].index == 5;
      if (!seen) fail("no stream fault for port 5");
      for (int k = 0; k < 20; k++) send(stream_frame(-1, 0, 2 + 3 * (k % 2)), 1);
      drain();
      release_ports('h024);
      for (int k = 0; k < 20; k++) send(stream_frame(-1, 0, 2 + 3 * (k % 2)), 1);
      drain();
      if (port_isolated != '0) fail("ports not released");
      // a port outside the enable mask is never isolated
      set_isolation('h001, 1, 0, 0);
      @(negedge clk);
      rx_cut[3] = 1'b1;
      @(negedge clk);
      rx_cut[3] = 1'b0;
      repeat (4) @(negedge clk);
      if (port_isolated[3]) fail("port 3 isolated outside the enable mask");
      // a window of 200 cycles: single events far apart never trip, three close ones do
      set_isolation('h002, 2, 0, 200);
      iso_check = 0;
      model.iso_enable = 0;
      for (int k = 0; k < 5; k++) begin
        @(negedge clk);
        rx_cut[1] = 1'b1;
        @(negedge clk);
        rx_cut[1] = 1'b0;
        repeat (300) @(negedge clk);
      end
      if (port_isolated[1]) fail("port 1 isolated by events in separate windows");
      for (int k = 0; k < 3; k++) begin
        @(negedge clk);
        rx_cut[1] = 1'b1;
        @(negedge clk);
        rx_cut[1] = 1'b0;
      end
      repeat (4) @(negedge clk);
      if (!port_isolated[1]) fail("port 1 not isolated by three events in two windows at most");
      release_ports('h002);
      set_isolation(0, 0, 0, 0);
      iso_check = 1;
    endtask

    task automatic test_ecc();
      logic [127:0] r;
      bit error;
      int faults_before;
      faults_before = fault_log.size();
      table_op(SelFilter, 90, 1'b1, {2'b01, 126'h1234}, r, error);
      table_read(SelFilter, 90, r);
      if (r[32:0] != 33'h1234) fail("corrected filter entry reads wrong");
      table_op(SelFilter, 91, 1'b1, {2'b11, 126'h55}, r, error);
      table_op(SelFilter, 91, 1'b0, '0, r, error);
      if (!error) fail("uncorrectable filter entry read without an error");

      // a meter write is answered without an error whatever it injects
      table_op(SelMeter, 201, 1'b1, {2'b10, 126'h77}, r, error);
      if (error) fail("meter write with a double error injected answered an error");
      table_op(SelMeter, 201, 1'b0, '0, r, error);
      if (!error) fail("uncorrectable meter entry read without an error");
      table_op(SelMeter, 202, 1'b1, {2'b01, 126'h99}, r, error);
      if (error) fail("meter write with a single error injected answered an error");
      table_read(SelMeter, 202, r);
      if (r[91:0] != 92'h99) fail("corrected meter entry reads wrong");
      repeat (10) @(negedge clk);
      if (fault_log.size() < faults_before + 4) fail("ECC faults not reported");
      table_write(SelFilter, 90, '0);
      table_write(SelFilter, 91, '0);
      table_write(SelMeter, 201, '0);
      table_write(SelMeter, 202, '0);
    endtask

    function automatic int records_of(int first, int index);
      int n;
      n = 0;
      for (int i = first; i < fault_log.size(); i++) begin
        if (fault_log[i].fault_class == FaultCorrected && int'(fault_log[i].index) == index) n++;
      end
      return n;
    endfunction

    task automatic test_write_back();
      logic [127:0] wild;
      logic [127:0] filter_word;
      logic [127:0] meter_word;
      logic [127:0] r;
      bit error;
      int first;
      int pcp;
      int filter;
      int indexes[3];
      // corrected words are reported once and written back
      table_read(SelMap, Streams, wild);
      pcp = -1;
      for (int p = 7; p >= 0; p--) if (wild[9*p+8]) pcp = p;
      if (pcp < 0) fail("wildcard row maps no priority");
      filter = int'(wild[9*pcp+:8]);
      table_read(SelFilter, filter, filter_word);
      table_read(SelMeter, 40, meter_word);
      first = fault_log.size();
      table_write(SelMap, Streams, {2'b01, wild[125:0]});
      table_write(SelFilter, filter, {2'b01, filter_word[125:0]});
      table_write(SelMeter, 40, {2'b01, meter_word[125:0]});
      model.meter_restart(40, cycle);
      for (int k = 0; k < 30; k++) send(stream_frame(-1, pcp), 1);
      drain();
      repeat (1200) @(negedge clk);
      indexes = '{16'h0400, 16'h1000 | filter, 16'h5000 | 40};
      foreach (indexes[i]) begin
        if (records_of(first, indexes[i]) != 1)
          fail($sformatf("corrected word 0x%04h reported %0d times", indexes[i],
                         records_of(first, indexes[i])));
      end
      first = fault_log.size();
      table_op(SelMap, Streams, 1'b0, '0, r, error);
      if (error || r[71:0] != wild[71:0]) fail("wildcard row not written back intact");
      table_op(SelFilter, filter, 1'b0, '0, r, error);
      if (error || r[32:0] != filter_word[32:0]) fail("filter entry not written back intact");
      table_op(SelMeter, 40, 1'b0, '0, r, error);
      if (error || r[91:0] != meter_word[91:0]) fail("meter entry not written back intact");
      repeat (10) @(negedge clk);
      if (fault_log.size() != first) fail("written-back words still report errors");
    endtask

    function automatic int faults_of(int first, fault_class_e fault_class, int index);
      int n;
      n = 0;
      for (int i = first; i < fault_log.size(); i++) begin
        if (fault_log[i].fault_class == fault_class && int'(fault_log[i].index) == index) n++;
      end
      return n;
    endfunction

    // isolation policy with SECDED, blocked state in three copies
    task automatic test_protect();
      logic [127:0] r;
      bit error;
      int first;
      first = fault_log.size();
      table_op(SelIsolation, 0, 1'b1, {2'b01, 30'b0, 32'd0, 16'b0, 16'd0, 8'b0, 8'd1, 16'h001},
               r, error);
      model.iso_enable = 'h001;
      model.cut_threshold = 1;
      model.red_threshold = 0;
      repeat (10) @(negedge clk);
      table_op(SelIsolation, 0, 1'b0, '0, r, error);
      if (error || r[95:0] != {32'd0, 16'b0, 16'd0, 8'b0, 8'd1, 16'h001})
        fail($sformatf("isolation policy with a single error reads %0h, error %0d", r[95:0], error));
      if (faults_of(first, FaultCorrected, 'h7000) != 1)
        fail($sformatf("corrected isolation policy reported %0d times",
                       faults_of(first, FaultCorrected, 'h7000)));
      @(negedge clk);
      rx_cut[0] = 1'b1;
      @(negedge clk);
      rx_cut[0] = 1'b0;
      repeat (4) @(negedge clk);
      if (!port_isolated[0]) fail("port 0 not isolated under the corrected policy");
      release_ports('h001);
      first = fault_log.size();
      table_op(SelIsolation, 0, 1'b1, {2'b11, 126'b0}, r, error);
      model.iso_enable = 0;
      model.cut_threshold = 0;
      repeat (10) @(negedge clk);
      table_op(SelIsolation, 0, 1'b0, '0, r, error);
      if (!error) fail("isolation policy with a double error read without an error");
      repeat (20) @(negedge clk);
      if (faults_of(first, FaultUncorrectable, 'h7000) != 1)
        fail($sformatf("uncorrectable isolation policy reported %0d times",
                       faults_of(first, FaultUncorrectable, 'h7000)));
      set_isolation(0, 0, 0, 0);
      table_op(SelIsolation, 0, 1'b0, '0, r, error);
      if (error || r[95:0] != '0) fail("isolation policy not restored by a clean write");

      // blocked state: an upset in one copy is outvoted and reported
      first = fault_log.size();
      table_write(SelStatus, 20, {2'b01, 126'b0});
      table_write(SelStatus, 200, {2'b01, 126'b0});
      repeat (10) @(negedge clk);
      table_read(SelStatus, 20, r);
      if (r[0] !== model.blocked[20]) fail("blocked state of filter 20 changed by an upset");
      table_read(SelStatus, 200, r);
      if (r[0] !== model.blocked[200]) fail("blocked state of filter 200 changed by an upset");
      for (int k = 0; k < 6; k++) begin
        frame_desc_t d;
        d = stream_frame(100, 0);
        d.length = 100;
        send(d, 1);
      end
      drain();
      check_counters(20);
      if (faults_of(first, FaultCorrected, 'h4000 + 20) != 1 ||
          faults_of(first, FaultCorrected, 'h4000 + 200) != 1)
        fail($sformatf("blocked state upsets reported %0d and %0d times",
                       faults_of(first, FaultCorrected, 'h4000 + 20),
                       faults_of(first, FaultCorrected, 'h4000 + 200)));
      if (fault_log.size() != first + 2) fail("blocked state upsets reported other faults");
    endtask

    // scrub tables and their answer latency in cycles after the request is taken
    localparam int ScrubMap = 0;
    localparam int ScrubFilter = 1;
    localparam int ScrubMeter = 2;
    localparam int ScrubCount = 3;

    task automatic scrub(input int table_sel, input int index, input bit with_write,
                         input int write_sel, input int write_index, input logic [127:0] write_data,
                         output bit cancelled);
      int latency;
      int takes;
      int dones;
      latency = (table_sel == ScrubMeter) ? 6 : ((table_sel == ScrubCount) ? 4 : 3);
      takes = scrub_takes;
      dones = scrub_dones;
      @(negedge clk);
      scrub_req.valid = 1'b1;
      scrub_req.table_sel = 4'(table_sel);
      scrub_req.index = 16'(index);
      if (with_write) begin
        tbl_req.valid = 1'b1;
        tbl_req.write = 1'b1;
        tbl_req.table_sel = 4'(write_sel);
        tbl_req.index = 16'(write_index);
        tbl_req.wdata = write_data;
      end
      @(negedge clk);
      tbl_req = '0;
      while (scrub_takes == takes) @(negedge clk);
      scrub_req = '0;
      while (scrub_dones == dones) @(negedge clk);
      if (scrub_done_cycle - scrub_take_cycle != longint'(latency))
        fail($sformatf("scrub %0d/%0d answered %0d cycles after it was taken", table_sel, index,
                       scrub_done_cycle - scrub_take_cycle));
      cancelled = scrub_done_cancelled;
    endtask

    task automatic scrub_clean(int table_sel, int index);
      bit cancelled;
      scrub(table_sel, index, 1'b0, 0, 0, '0, cancelled);
      if (cancelled) fail($sformatf("scrub %0d/%0d cancelled", table_sel, index));
    endtask

    task automatic expect_faults(string what, int first, int total, fault_class_e fault_class,
                                 int index, int count);
      repeat (12) @(negedge clk);
      if (fault_log.size() - first != total || faults_of(first, fault_class, index) != count)
        fail($sformatf("%s: %0d faults, %0d of class %0d index %h, expected %0d and %0d", what,
                       fault_log.size() - first, faults_of(first, fault_class, index),
                       fault_class, index, total, count));
    endtask

    task automatic test_scrub();
      int first;
      int row[8];
      bit cancelled;
      logic [127:0] r;
      // a pass over every table finds nothing
      first = fault_log.size();
      for (int i = 0; i <= Streams; i++) scrub_clean(ScrubMap, i);
      for (int i = 0; i < Filters; i++) scrub_clean(ScrubFilter, i);
      for (int i = 0; i < Meters; i++) scrub_clean(ScrubMeter, i);
      for (int i = 0; i < Filters; i++) scrub_clean(ScrubCount, i);
      expect_faults("clean pass", first, 0, FaultCorrected, 0, 0);

      // single errors are corrected, written back and reported once
      dut.u_map_ram.flip_stored_bit(100, 4);
      dut.u_wild_ram.flip_stored_bit(0, 9);
      dut.u_filter_ram.flip_stored_bit(20, 1);
      dut.u_meter.u_cfg_ram.flip_stored_bit(40, 2);
      dut.u_count.u_ram.flip_stored_bit(21, 3);
      scrub_clean(ScrubMap, 100);
      scrub_clean(ScrubMap, Streams);
      scrub_clean(ScrubFilter, 20);
      scrub_clean(ScrubMeter, 40);
      scrub_clean(ScrubCount, 21);
      expect_faults("single errors", first, 5, FaultCorrected, 100, 1);
      if (faults_of(first, FaultCorrected, 'h0400) != 1 ||
          faults_of(first, FaultCorrected, 'h1000 + 20) != 1 ||
          faults_of(first, FaultCorrected, 'h5000 + 40) != 1 ||
          faults_of(first, FaultCorrected, 'h2000 + 21) != 1)
        fail("single errors not reported with their table and index");
      first = fault_log.size();
      scrub_clean(ScrubMap, 100);
      scrub_clean(ScrubMap, Streams);
      scrub_clean(ScrubFilter, 20);
      scrub_clean(ScrubMeter, 40);
      scrub_clean(ScrubCount, 21);
      expect_faults("second scrub of the corrected words", first, 0, FaultCorrected, 0, 0);
      for (int k = 0; k < 10; k++) send(stream_frame(100 + k % 2, k % 8), 2);
      drain();
      check_counters(20);
      check_counters(21);

      // a double error is reported on every pass
      first = fault_log.size();
      dut.u_filter_ram.flip_stored_bit(200, 1);
      dut.u_filter_ram.flip_stored_bit(200, 2);
      scrub(ScrubFilter, 200, 1'b0, 0, 0, '0, cancelled);
      scrub(ScrubFilter, 200, 1'b0, 0, 0, '0, cancelled);
      expect_faults("double error", first, 2, FaultUncorrectable, 'h1000 + 200, 2);
      table_write(SelFilter, 200, '0);

      // a table write between the read and the write-back cancels the write-back
      foreach (row[p]) row[p] = -1;
      map_row(900, row);
      dut.u_map_ram.flip_stored_bit(900, 0);
      scrub(ScrubMap, 900, 1'b1, SelMap, 900, 128'h1_05, cancelled);
      if (!cancelled) fail("scrub with a table write in its window not cancelled");
      model.map_filter[900][0] = 5;
      table_read(SelMap, 900, r);
      if (r[71:0] != 72'h1_05) fail($sformatf("map row 900 reads %h after the cancelled scrub", r));
    endtask

    task automatic run();
      test_unmatched();
      $display("unmatched done, %0d frames checked", checked);
      test_filters();
      $display("filters done, %0d frames checked", checked);
      test_sdu();
      $display("max SDU done, %0d frames checked", checked);
      test_gates();
      $display("gates done, %0d frames checked", checked);
      test_meters();
      $display("meters done, %0d frames checked", checked);
      test_shared_meter();
      $display("shared meter done, %0d frames checked", checked);
      test_mark_red();
      $display("mark red done, %0d frames checked", checked);
      test_isolation();
      $display("isolation done, %0d frames checked", checked);
      test_ecc();
      test_write_back();
      test_protect();
      $display("protection done, %0d frames checked", checked);
      test_scrub();
      $display("scrub done, %0d frames checked", checked);
    endtask
  endclass

  psfp_tests tests;

  initial begin
    in_valid = 1'b0;
    in_desc = '0;
    tbl_req = '0;
    scrub_req = '0;
    gate_open = '1;
    gate_ipv = '0;
    rx_cut = '0;
    csr_cfg = '0;
    for (int p = 0; p < MaxPorts; p++) csr_cfg.default_pcp[p] = 3'($urandom());
    out_ready_percent = 70;
    iso_check = 1;
    model = new();
    tests = new();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);
    if (cycle < WalkCycles) fail("init_done faults_before the walk");
    tests.run();
    if (errors == 0 && checked > 4000)
      $display("PASS: tb_psfp %0d frames checked, %0d dropped, %0d green %0d yellow %0d red, %0d isolations",
               checked, model.drops, model.greens, model.yellows, model.reds, model.isolations);
    else $display("FAIL: tb_psfp %0d errors, %0d frames checked", errors, checked);
    $finish;
  end

endmodule
