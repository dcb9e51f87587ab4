module tb_ingress;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int NL = line_ports(Cfg);
  localparam int NS = num_sources(Cfg);
  localparam int NP = num_ports(Cfg);
  localparam int HostSrc = NS - 1;
  localparam int HostPort = host_port(Cfg);
  localparam int Sets = Cfg.stream_sets;
  localparam int SetW = $clog2(Sets);
  localparam int HashEntries = Sets * 4;
  localparam int CamEntries = Cfg.stream_cam;
  localparam int DisabledPort = 9;
  localparam int ProbePort = NL - 1;
  localparam int Watchdog = 400000;

  localparam int KindNull = 0;
  localparam int KindSource = 1;
  localparam int KindDest = 2;
  localparam int KindIp = 3;

  // clock, reset, watchdog
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("FAIL cycle %0d: %s", cycle, msg);
    end
  endfunction

  // DUT signals
  csr_cfg_t csr_cfg;
  logic [NL-1:0] rx_cell_valid;
  logic [NL-1:0] rx_cell_ready;
  rx_cell_t [NL-1:0] rx_cell;
  logic [NL-1:0] rx_in_reset;
  logic host_cell_valid;
  logic host_cell_ready;
  rx_cell_t host_cell;
  host_rx_user_t host_user;
  logic [PtpW-1:0] host_ts;

  // the host adapter stamps its frames itself; here the time is made from the sideband
  function automatic logic [PtpW-1:0] host_time(input host_rx_user_t user);
    return PtpW'({user, 7'h5a, user, 7'h33, user, 7'h0f});
  endfunction
  logic ts_query_valid;
  logic [PortW-1:0] ts_query_port;
  logic ts_query_preempt;
  logic [TagW-1:0] ts_query_tag;
  logic ts_result_valid;
  logic ts_result_found;
  logic [PtpW-1:0] ts_result;
  logic alloc_valid;
  logic [CellIdW-1:0] alloc_cell;
  logic cells_full;
  logic cell_wr_valid;
  logic cell_wr_ready;
  logic [CellBits-1:0] cell_wr_data;
  logic cell_wr_link_valid;
  logic [CellIdW-1:0] cell_wr_link_prev;
  logic arb_valid;
  logic arb_ready;
  frame_desc_t arb_desc;
  tbl_req_t arb_tbl_req;
  tbl_rsp_t arb_tbl_rsp;
  fault_t arb_fault;
  logic sid_valid;
  logic sid_ready;
  frame_desc_t sid_desc;
  tbl_req_t sid_tbl_req;
  tbl_rsp_t sid_tbl_rsp;
  fault_t sid_fault;
  scrub_req_t sid_scrub_req;
  scrub_rsp_t sid_scrub_rsp;
  scrub_req_t arb_scrub_req;
  scrub_rsp_t arb_scrub_rsp;
  logic init_done;
  logic buf_init_done;

  tsn_ingress_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (buf_init_done),
      .csr_cfg           (csr_cfg),
      .rx_cell_valid     (rx_cell_valid),
      .rx_cell_ready     (rx_cell_ready),
      .rx_cell           (rx_cell),
      .rx_in_reset       (rx_in_reset),
      .rx_reset_counts   ('0),
      .host_cell_valid   (host_cell_valid),
      .host_cell_ready   (host_cell_ready),
      .host_cell         (host_cell),
      .host_user         (host_user),
      .host_ts           (host_ts),
      .ts_query_valid    (ts_query_valid),
      .ts_query_port     (ts_query_port),
      .ts_query_preempt  (ts_query_preempt),
      .ts_query_tag      (ts_query_tag),
      .ts_result_valid   (ts_result_valid),
      .ts_result_found   (ts_result_found),
      .ts_result         (ts_result),
      .alloc_valid       (alloc_valid),
      .alloc_cell        (alloc_cell),
      .cells_full        (cells_full),
      .cell_wr_valid     (cell_wr_valid),
      .cell_wr_ready     (cell_wr_ready),
      .cell_wr_data      (cell_wr_data),
      .cell_wr_link_valid(cell_wr_link_valid),
      .cell_wr_link_prev (cell_wr_link_prev),
      .out_valid         (arb_valid),
      .out_ready         (arb_ready),
      .out_desc          (arb_desc),
      .tbl_req           (arb_tbl_req),
      .tbl_rsp           (arb_tbl_rsp),
      .fault             (arb_fault),
      .scrub_req         (arb_scrub_req),
      .scrub_rsp         (arb_scrub_rsp)
  );

  tsn_stream_id #(
      .Cfg(Cfg)
  ) u_sid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arb_valid),
      .in_ready (arb_ready),
      .in_desc  (arb_desc),
      .out_valid(sid_valid),
      .out_ready(sid_ready),
      .out_desc (sid_desc),
      .tbl_req  (sid_tbl_req),
      .tbl_rsp  (sid_tbl_rsp),
      .fault    (sid_fault),
      .init_done(init_done),
      .scrub_req(sid_scrub_req),
      .scrub_rsp(sid_scrub_rsp)
  );

  // stream table model
  class entry_c;
    int kind;
    logic [47:0] mac;
    logic [11:0] vid;
    bit ip6;
    logic [127:0] sip;
    logic [127:0] dip;
    logic [5:0] dscp;
    logic [7:0] proto;
    logic [15:0] sport;
    logic [15:0] dport;
    logic [9:0] handle;
    int index;
    bit usable;
  endclass

  entry_c entries[$];
  int way_used[int];
  int cam_used;

  // frame model
  class frame_c;
    int src;
    int port;
    bit preempt;
    bit host;
    byte unsigned bytes[$];
    rx_status_e status;
    logic [3:0] tag;
    host_rx_user_t user;
    parse_t exp;
    bit abort;
    bit cut;
    int abort_cells;
    int length;
    logic [CellBits-1:0] cell_data[$];
    int cell_bytes[$];

    function void p8(input int v);
      bytes.push_back(byte'(v));
    endfunction
    function void p16(input int v);
      p8(v >> 8);
      p8(v);
    endfunction
    function void pn(input logic [127:0] v, input int n);
      for (int i = n - 1; i >= 0; i--) p8(int'(v[i*8+:8]));
    endfunction

    function void split();
      cell_data.delete();
      cell_bytes.delete();
      for (int c = 0; c * CellBytes < bytes.size(); c++) begin
        logic [CellBits-1:0] d;
        int n;
        d = '0;
        n = 0;
        for (int i = 0; i < CellBytes && c * CellBytes + i < bytes.size(); i++) begin
          d[i*8+:8] = bytes[c*CellBytes+i];
          n++;
        end
        cell_data.push_back(d);
        cell_bytes.push_back(n);
      end
    endfunction
  endclass

  function automatic logic [PtpW-1:0] model_ts(input int port, input bit preempt,
                                               input logic [3:0] tag);
    return {48'(port * 1000 + (preempt ? 100 : 0) + int'(tag)), 32'(int'(tag) * 7919 + port)};
  endfunction

  function automatic bit model_found(input logic [3:0] tag);
    return tag % 5 != 4;
  endfunction

  // directed keys for the lookup order cases
  entry_c forced_pick;
  bit forced_macs;
  logic [47:0] forced_dmac;
  logic [47:0] forced_smac;

  function automatic drop_e model_drop(input frame_c f);
    if (f.cut) return DropAdmission;
    if (f.abort) return DropAbort;
    if (f.status != RxOk) return DropRxError;
    if (f.length < 64 || f.length > 1522) return DropLength;
    if (!csr_cfg.port_enable[f.port]) return DropFilter;
    return DropNone;
  endfunction

  function automatic bit model_lookup(input parse_t p, output logic [9:0] handle);
    logic [11:0] vid;
    vid = p.vlan_valid ? p.vid : 12'd0;
    handle = '0;
    if (p.ipv4 || p.ipv6) begin
      foreach (entries[i]) begin
        entry_c e;
        e = entries[i];
        if (e.usable && e.kind == KindIp && e.ip6 == p.ipv6 && e.vid == vid && e.sip == p.sip &&
            e.dip == p.dip && e.dscp == p.dscp && e.proto == p.proto && e.sport == p.sport &&
            e.dport == p.dport) begin
          handle = e.handle;
          return 1'b1;
        end
      end
    end
    foreach (entries[i]) begin
      entry_c e;
      e = entries[i];
      if (e.usable && (e.kind == KindNull || e.kind == KindDest) && e.mac == p.dmac &&
          e.vid == vid) begin
        handle = e.handle;
        return 1'b1;
      end
    end
    foreach (entries[i]) begin
      entry_c e;
      e = entries[i];
      if (e.usable && e.kind == KindSource && e.mac == p.smac && e.vid == vid) begin
        handle = e.handle;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // receive FIFO models, one per line port plus the host
  rx_cell_t fifo_q[NL+1][$];
  host_rx_user_t user_q[$];
  logic [NL:0] fifo_hold;
  bit present_in_reset;
  int present_cycle[NL+1];
  int probe_latency_max;
  int probe_count;
  int pops_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_cell_valid   <= '0;
      host_cell_valid <= 1'b0;
    end else begin
      for (int p = 0; p < NL; p++) begin
        if (rx_cell_valid[p] && rx_cell_ready[p]) begin
          void'(fifo_q[p].pop_front());
          pops_total++;
          if (p == ProbePort) begin
            probe_count++;
            if (cycle - present_cycle[p] > probe_latency_max)
              probe_latency_max = cycle - present_cycle[p];
          end
        end
        if (rx_in_reset[p] && !present_in_reset) begin
          rx_cell_valid[p] <= 1'b0;
        end else if (rx_cell_valid[p] && !rx_cell_ready[p]) begin
          rx_cell_valid[p] <= 1'b1;
        end else if (fifo_q[p].size() > 0 && !fifo_hold[p] && $urandom_range(0, 3) != 0) begin
          rx_cell_valid[p] <= 1'b1;
          rx_cell[p] <= fifo_q[p][0];
          present_cycle[p] = cycle + 1;
        end else begin
          rx_cell_valid[p] <= 1'b0;
        end
      end
      if (host_cell_valid && host_cell_ready) begin
        void'(fifo_q[NL].pop_front());
        void'(user_q.pop_front());
        pops_total++;
      end
      if (host_cell_valid && !host_cell_ready) begin
        host_cell_valid <= 1'b1;
      end else if (fifo_q[NL].size() > 0 && !fifo_hold[NL] && $urandom_range(0, 3) != 0) begin
        host_cell_valid <= 1'b1;
        host_cell <= fifo_q[NL][0];
        host_user <= user_q[0];
        host_ts <= host_time(user_q[0]);
      end else begin
        host_cell_valid <= 1'b0;
      end
    end
  end

  // expected frames per source, in order
  frame_c expect_q[NS][$];

  // time unit model: fixed two-cycle answer
  logic ts_q1_valid;
  logic [PortW-1:0] ts_q1_port;
  logic ts_q1_preempt;
  logic [TagW-1:0] ts_q1_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      ts_q1_valid <= 1'b0;
      ts_result_valid <= 1'b0;
    end else begin
      ts_q1_valid <= ts_query_valid;
      ts_q1_port <= ts_query_port;
      ts_q1_preempt <= ts_query_preempt;
      ts_q1_tag <= ts_query_tag;
      ts_result_valid <= ts_q1_valid;
      ts_result_found <= model_found(ts_q1_tag);
      ts_result <= model_ts(int'(ts_q1_port), ts_q1_preempt, ts_q1_tag);
    end
  end

  // buffer write slot model: a slot every other cycle, some slots withheld
  logic [CellBits-1:0] cell_mem[int];
  int link_mem[int];
  bit outstanding[int];
  int slot_skip_pct;
  logic slot_phase;
  int writes_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_wr_ready <= 1'b0;
      alloc_valid <= 1'b1;
      alloc_cell <= '0;
      slot_phase <= 1'b0;
    end else begin
      if (cell_wr_valid && cell_wr_ready) begin
        int id;
        id = int'(alloc_cell);
        if (outstanding.exists(id)) fail($sformatf("cell %0d written twice", id));
        cell_mem[id] = cell_wr_data;
        link_mem[id] = cell_wr_link_valid ? int'(cell_wr_link_prev) : -1;
        outstanding[id] = 1'b1;
        writes_total++;
        alloc_cell <= alloc_cell + 1'b1;
      end
      slot_phase <= !slot_phase;
      cell_wr_ready <= !slot_phase && $urandom_range(0, 99) >= slot_skip_pct;
    end
  end

  // scoreboard at the stream identification output
  int ready_pct;
  int frames_checked;
  int model_ok[NP];
  int model_bytes[NP];
  int model_drops[NP][8];
  int stream_hits;

  always @(posedge clk) begin
    if (!rst_n) begin
      sid_ready <= 1'b0;
    end else begin
      sid_ready <= $urandom_range(0, 99) < ready_pct;
      if (sid_valid && sid_ready) begin
        check_desc(sid_desc);
      end
    end
  end

  // header cases seen, each must occur at least once
  int cover_count[string];

  function automatic void hit_bin(input string name, input bit cond);
    if (!cover_count.exists(name)) cover_count[name] = 0;
    if (cond) cover_count[name]++;
  endfunction

  function automatic void tally(input parse_t p);
    hit_bin("single tag", p.vlan_valid && !p.vlan2_valid);
    hit_bin("double tag", p.vlan2_valid);
    hit_bin("rtag untagged", p.rtag_valid && !p.vlan_valid);
    hit_bin("rtag double tag", p.rtag_valid && p.vlan2_valid);
    hit_bin("ipv4 tcp", p.ipv4 && p.l4_valid && p.proto == 6);
    hit_bin("ipv4 udp", p.ipv4 && p.l4_valid && p.proto == 17);
    hit_bin("ipv4 fragment", p.ipv4 && !p.l4_valid && (p.proto == 6 || p.proto == 17));
    hit_bin("ipv6 tcp", p.ipv6 && p.l4_valid && p.proto == 6);
    hit_bin("ipv6 udp", p.ipv6 && p.l4_valid && p.proto == 17);
    hit_bin("ipv6 other", p.ipv6 && !p.l4_valid);
    hit_bin("ptp l2 event", p.ethertype == 16'h88F7 && p.ptp_event);
    hit_bin("ptp l2 general", p.ethertype == 16'h88F7 && !p.ptp_event);
    hit_bin("ptp udp ipv4", p.ipv4 && p.ptp_event);
    hit_bin("ptp udp ipv6", p.ipv6 && p.ptp_event);
  endfunction

  function automatic void check_desc(input frame_desc_t d);
    frame_c f;
    drop_e drop;
    string id;
    logic [9:0] handle;
    bit hit;
    int bytes;
    if (int'(d.source) >= NS || expect_q[d.source].size() == 0) begin
      fail($sformatf("unexpected descriptor from source %0d", d.source));
      return;
    end
    f = expect_q[d.source].pop_front();
    frames_checked++;
    id   = $sformatf("source %0d frame of %0d bytes", f.src, f.length);
    drop = model_drop(f);
    if (d.drop != drop) fail($sformatf("%s: drop %0d, expected %0d", id, d.drop, drop));
    if (int'(d.in_port) != f.port) fail($sformatf("%s: in_port %0d", id, d.in_port));
    if (d.preempt != f.preempt) fail($sformatf("%s: preempt %0d", id, d.preempt));
    bytes = 0;
    for (int c = 0; c < (f.abort || f.cut ? f.abort_cells : f.cell_data.size()); c++) begin
      bytes += f.cell_bytes[c];
    end
    if (int'(d.length) != bytes)
      fail($sformatf("%s: length %0d, expected %0d", id, d.length, bytes));
    if (int'(d.num_cells) != (f.abort || f.cut ? f.abort_cells : f.cell_data.size()))
      fail($sformatf("%s: num_cells %0d", id, d.num_cells));
    for (int c = 0; c < MaxFrameCells; c++) begin
      int cell_v;
      cell_v = int'(d.cells[c]);
      if (c >= int'(d.num_cells)) begin
        if (cell_v != 0) fail($sformatf("%s: cell_v slot %0d not cleared", id, c));
      end else if (!outstanding.exists(cell_v)) begin
        fail($sformatf("%s: cell_v %0d listed but not written", id, cell_v));
      end else begin
        if (cell_mem[cell_v] != f.cell_data[c]) fail($sformatf("%s: data of cell_v %0d", id, c));
        if (link_mem[cell_v] != ((c == 0) ? -1 : int'(d.cells[c-1])))
          fail($sformatf("%s: link of cell_v %0d is %0d", id, c, link_mem[cell_v]));
        outstanding.delete(cell_v);
      end
    end
    if (f.abort || f.cut) begin
      if (d.ts_valid || d.parse != '0) fail($sformatf("%s: abort carries parse or time", id));
    end else begin
      tally(f.exp);
      if (d.parse != f.exp) begin
        fail($sformatf("%s: parse\n  got %p\n  exp %p", id, d.parse, f.exp));
      end
      if (f.host) begin
        if (!d.ts_valid || d.ts != host_time(f.user))
          fail($sformatf("%s: host frame time stamp", id));
        if (d.host_ts_req != f.user.ts_req ||
            d.host_mask != (f.user.direct ? MaxPorts'(f.user.dest_mask) : '0))
          fail($sformatf("%s: host fields", id));
      end else begin
        if (d.ts_valid != model_found(f.tag)) fail($sformatf("%s: ts_valid", id));
        if (d.ts_valid && d.ts != model_ts(f.port, f.preempt, f.tag))
          fail($sformatf("%s: time stamp", id));
        if (d.host_mask != '0 || d.host_ts_req) fail($sformatf("%s: host fields on line", id));
      end
    end
    hit = 1'b0;
    handle = '0;
    if (drop == DropNone) hit = model_lookup(f.exp, handle);
    if (d.stream_valid != hit || (hit && d.stream != handle))
      fail($sformatf(
           "%s: stream %0d/%0d, expected %0d/%0d", id, d.stream_valid, d.stream, hit, handle));
    if (hit) stream_hits++;
    if (drop == DropNone) begin
      model_ok[f.port]++;
      model_bytes[f.port] += f.length;
    end else begin
      model_drops[f.port][int'(drop)]++;
    end
  endfunction

  // fault monitors
  int sid_fault_seen[string];
  bit sid_fault_allowed[string];
  int arb_fault_seen[string];
  bit arb_fault_allowed[string];

  always @(posedge clk) begin
    if (rst_n && sid_fault.valid) begin
      string key;
      key = $sformatf("%0d:%0d", sid_fault.fault_class, sid_fault.index);
      if (!sid_fault_seen.exists(key)) sid_fault_seen[key] = 0;
      sid_fault_seen[key]++;
      if (!sid_fault_allowed.exists(key)) fail($sformatf("unexpected stream fault %s", key));
      if (sid_fault.unit != UnitStreamId) fail("stream fault with wrong unit");
    end
    if (rst_n && arb_fault.valid) begin
      string key;
      key = $sformatf("%0d:%0d", arb_fault.fault_class, arb_fault.index);
      if (!arb_fault_seen.exists(key)) arb_fault_seen[key] = 0;
      arb_fault_seen[key]++;
      if (!arb_fault_allowed.exists(key) || arb_fault.unit != UnitArb)
        fail($sformatf("unexpected arbiter fault %s", key));
    end
    if (rst_n && !buf_init_done && (rx_cell_ready != '0 || host_cell_ready)) begin
      fail("cell taken before the buffer walk ended");
    end
  end

  int next_handle;

  // stored words against the code rule (Hsiao columns of odd weight three and up, lightest
  // first, then by value), one codeword per 64 data bits, check bits above the data
  localparam int ShortW = 16 + 16 + 8 + 6 + MacW + VidW + StreamW + 4;
  localparam int EntryW = 256 + ShortW;
  localparam int RecordW = $bits(parse_t) + PtpW + MaxPorts + 2;

  // The phases are methods of a class because Verilator inlines module tasks and functions into
  // their caller, and one coroutine holding every phase kept one compiler process busy for minutes.
  class test_set;

    function automatic logic [SetW-1:0] model_hash(input logic [319:0] key);
      logic [15:0] crc;
      logic feedback;
      logic [SetW-1:0] set;
      crc = '0;
      for (int i = 319; i >= 0; i--) begin
        feedback = crc[15] ^ key[i];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
      set = '0;
      for (int b = 0; b < 16; b++) set[b%SetW] ^= crc[b];
      return set;
    endfunction

    function automatic logic [319:0] entry_key(input entry_c e);
      if (e.kind == KindIp) begin
        return 320'({2'd2, e.ip6, e.vid, e.sip, e.dip, e.dscp, e.proto, e.sport, e.dport});
      end else if (e.kind == KindSource) begin
        return 320'({2'd1, e.vid, e.mac});
      end
      return 320'({2'd0, e.vid, e.mac});
    endfunction

    function automatic int place(input entry_c e);
      int set;
      set = int'(model_hash(entry_key(e)));
      if (!way_used.exists(set)) way_used[set] = 0;
      if (way_used[set] < 4) begin
        way_used[set]++;
        return set * 4 + way_used[set] - 1;
      end
      cam_used++;
      return HashEntries + cam_used - 1;
    endfunction

    // build a frame; every header field is chosen here and the expected parse follows from it
    function automatic frame_c make_frame(input int src, input int target_len, input int l3_kind,
                                          input bit force_key);
      frame_c f;
      int vlan_mode;
      logic [11:0] vid;
      logic [2:0] pcp;
      logic dei;
      int ethertype;
      entry_c pick;
      f = new();
      f.src = src;
      f.host = src == HostSrc;
      f.port = f.host ? HostPort : src / 2;
      f.preempt = !f.host && src[0];
      f.tag = 4'($urandom);
      f.status = RxOk;
      f.user = '0;
      if (f.host) begin
        f.user.ts_req = 1'($urandom);
        f.user.direct = 1'($urandom);
        f.user.dest_mask = 12'($urandom);
        f.user.pcp = 3'($urandom);
      end
      f.exp = '0;
      f.exp.dmac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
      f.exp.smac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
      vlan_mode = $urandom_range(0, 4);
      vid = 12'($urandom_range(1, 4094));
      pcp = 3'($urandom);
      dei = 1'($urandom);
      pick = null;
      if (entries.size() > 0 && force_key) pick = entries[$urandom_range(0, entries.size()-1)];
      if (forced_pick != null) pick = forced_pick;
      if (pick != null) begin
        if (pick.kind == KindIp) l3_kind = pick.ip6 ? 2 : 1;
        if (pick.kind == KindSource) f.exp.smac = pick.mac;
        else if (pick.kind != KindIp) f.exp.dmac = pick.mac;
        vid = pick.vid;
        if (vid == 0) vlan_mode = 0;
        else if (vlan_mode == 0) vlan_mode = 1;
      end
      if (forced_macs) begin
        f.exp.dmac = forced_dmac;
        f.exp.smac = forced_smac;
      end
      f.pn(f.exp.dmac, 6);
      f.pn(f.exp.smac, 6);
      if (vlan_mode != 0) begin
        f.exp.vlan_valid = 1'b1;
        f.exp.vid = vid;
        f.exp.pcp = pcp;
        f.exp.dei = dei;
        f.p16((vlan_mode == 2 || vlan_mode == 3) ? 'h88A8 : 'h8100);
        f.p16({pcp, dei, vid});
        if (vlan_mode >= 3) begin
          f.exp.vlan2_valid = 1'b1;
          f.exp.vid2 = 12'($urandom);
          f.p16('h8100);
          f.p16({4'($urandom), f.exp.vid2});
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        f.exp.rtag_valid = 1'b1;
        f.exp.rtag_offset = 7'(f.bytes.size());
        f.exp.seq = 16'($urandom);
        f.p16('hF1C1);
        f.p16($urandom);
        f.p16(f.exp.seq);
      end
      case (l3_kind)
        1: ethertype = 'h0800;
        2: ethertype = 'h86DD;
        3: ethertype = 'h88F7;
        default: ethertype = ($urandom_range(0, 1) == 0) ? 'h0806 : 'h88B5;
      endcase
      f.exp.ethertype = 16'(ethertype);
      f.p16(ethertype);
      if (l3_kind == 1 || l3_kind == 2) begin
        int l4;
        bit first;
        int msg;
        logic [5:0] dscp;
        first = 1'b1;
        l4 = $urandom_range(0, 3);
        f.exp.proto = l4 == 0 ? 8'd6 : l4 == 3 ? 8'd1 : 8'd17;
        dscp = 6'($urandom);
        f.exp.dscp = dscp;
        if (l3_kind == 1) begin
          int ihl;
          ihl = $urandom_range(5, 15);
          f.exp.ipv4 = 1'b1;
          f.exp.sip = 128'($urandom);
          f.exp.dip = 128'($urandom);
          if (pick != null && pick.kind == KindIp) begin
            f.exp.sip = pick.sip;
            f.exp.dip = pick.dip;
            f.exp.proto = pick.proto;
            f.exp.dscp = pick.dscp;
            dscp = pick.dscp;
          end
          first = pick != null || $urandom_range(0, 7) != 0;
          f.p8('h40 | ihl);
          f.p8({dscp, 2'($urandom)});
          f.p16(0);
          f.p16($urandom);
          f.p16(first ? ($urandom_range(0, 1) << 13) : 16'($urandom_range(1, 8191)));
          f.p8(64);
          f.p8(f.exp.proto);
          f.p16($urandom);
          f.pn(f.exp.sip, 4);
          f.pn(f.exp.dip, 4);
          for (int i = 5; i < ihl; i++) f.pn(128'($urandom), 4);
        end else begin
          f.exp.ipv6 = 1'b1;
          f.exp.sip  = {$urandom, $urandom, $urandom, $urandom};
          f.exp.dip  = {$urandom, $urandom, $urandom, $urandom};
          if (pick != null && pick.kind == KindIp) begin
            f.exp.sip = pick.sip;
            f.exp.dip = pick.dip;
            f.exp.proto = pick.proto;
            f.exp.dscp = pick.dscp;
            dscp = pick.dscp;
          end
          f.p8({4'h6, dscp[5:2]});
          f.p8({dscp[1:0], 2'($urandom), 4'($urandom)});
          f.p16($urandom);
          f.p16(0);
          f.p8(f.exp.proto);
          f.p8(64);
          f.pn(f.exp.sip, 16);
          f.pn(f.exp.dip, 16);
        end
        if (!(f.exp.ipv4 && f.exp.proto == 17 && !first)) begin
          f.exp.sport = 16'($urandom);
          f.exp.dport = ($urandom_range(0, 2) == 0) ? 16'd319 : 16'($urandom);
        end
        if (pick != null && pick.kind == KindIp) begin
          f.exp.sport = pick.sport;
          f.exp.dport = pick.dport;
        end
        f.exp.l4_valid = (f.exp.proto == 6 || f.exp.proto == 17) && first;
        f.p16(f.exp.sport);
        f.p16(f.exp.dport);
        if (!f.exp.l4_valid) begin
          f.exp.sport = '0;
          f.exp.dport = '0;
        end
        msg = ($urandom_range(0, 3) == 0) ? 8 : $urandom_range(0, 3);
        f.p16($urandom);
        f.p16($urandom);
        f.p8({4'($urandom), 4'(msg)});
        if (f.exp.l4_valid && f.exp.proto == 17 && f.exp.dport == 319) begin
          f.exp.ptp_type  = 4'(msg);
          f.exp.ptp_event = msg <= 3;
        end
      end else if (l3_kind == 3) begin
        int msg;
        msg = ($urandom_range(0, 3) == 0) ? 11 : $urandom_range(0, 3);
        f.exp.ptp_type = 4'(msg);
        f.exp.ptp_event = msg <= 3;
        f.p8({4'($urandom), 4'(msg)});
      end
      if (target_len < 64) begin
        if (f.bytes.size() + 4 > target_len) target_len = f.bytes.size() + 4;
      end else if (f.bytes.size() + 4 > target_len) begin
        target_len = f.bytes.size() + 4;
      end
      while (f.bytes.size() < target_len) f.p8($urandom);
      f.length = f.bytes.size();
      f.split();
      return f;
    endfunction

    function automatic rx_cell_t make_cell(input frame_c f, input int c);
      rx_cell_t cell_v;
      cell_v = '0;
      cell_v.data = f.cell_data[c];
      cell_v.last_byte = 7'(f.cell_bytes[c] - 1);
      cell_v.sof = c == 0;
      cell_v.eof = c == f.cell_data.size() - 1;
      cell_v.preempt = f.preempt;
      cell_v.tag = f.tag;
      cell_v.status = cell_v.eof ? f.status : RxOk;
      return cell_v;
    endfunction

    function automatic void push_host(input frame_c f);
      for (int c = 0; c < f.cell_data.size(); c++) begin
        fifo_q[NL].push_back(make_cell(f, c));
        user_q.push_back(f.user);
      end
      expect_q[f.src].push_back(f);
    endfunction

    // interleave the cells of an express and a preemptable frame list on one port
    function automatic void push_port(input int port, input frame_c ex[$], input frame_c pr[$]);
      int ei;
      int ec;
      int pi;
      int pc;
      ei = 0;
      ec = 0;
      pi = 0;
      pc = 0;
      foreach (ex[i]) expect_q[ex[i].src].push_back(ex[i]);
      foreach (pr[i]) expect_q[pr[i].src].push_back(pr[i]);
      while (ei < ex.size() || pi < pr.size()) begin
        bit take_ex;
        take_ex = ei < ex.size() && (pi >= pr.size() || $urandom_range(0, 1) == 0);
        if (take_ex) begin
          fifo_q[port].push_back(make_cell(ex[ei], ec));
          ec++;
          if (ec == ex[ei].cell_data.size()) begin
            ei++;
            ec = 0;
          end
        end else begin
          fifo_q[port].push_back(make_cell(pr[pi], pc));
          pc++;
          if (pc == pr[pi].cell_data.size()) begin
            pi++;
            pc = 0;
          end
        end
      end
    endfunction

    function automatic int random_length();
      int r;
      r = $urandom_range(0, 19);
      if (r == 0) return $urandom_range(40, 63);
      if (r == 1) return $urandom_range(1523, 1536);
      if (r < 4) return $urandom_range(300, 1522);
      return $urandom_range(64, 300);
    endfunction

    function automatic frame_c random_frame(input int src);
      frame_c f;
      int len;
      len = random_length();
      f   = make_frame(src, len, $urandom_range(0, 3), $urandom_range(0, 2) == 0);
      if ($urandom_range(0, 15) == 0) f.status = rx_status_e'($urandom_range(1, 3));
      f.split();
      return f;
    endfunction

    // table access
    task automatic table_access(input bit sid, input bit write, input int sel, input int index,
                                input logic [127:0] wdata, output tbl_rsp_t rsp);
      tbl_req_t req;
      int wait_cycles;
      req = '0;
      req.valid = 1'b1;
      req.write = write;
      req.table_sel = 4'(sel);
      req.index = 16'(index);
      req.wdata = wdata;
      @(posedge clk);
      if (sid) sid_tbl_req <= req;
      else arb_tbl_req <= req;
      @(posedge clk);
      sid_tbl_req.valid <= 1'b0;
      arb_tbl_req.valid <= 1'b0;
      wait_cycles = 0;
      do begin
        @(posedge clk);
        rsp = sid ? sid_tbl_rsp : arb_tbl_rsp;
        wait_cycles++;
      end while (!rsp.valid && wait_cycles < 50);
      if (!rsp.valid) fail("table access without response");
    endtask

    // a double error flips bits 0 and 1; the entry is written with both inverted so that the
    // corrupted word reads as a valid entry of the intended type
    function automatic logic [127:0] word0(input entry_c e, input int inject);
      logic [127:0] w;
      w = '0;
      w[0] = 1'b1;
      w[2:1] = 2'(e.kind);
      if (inject == 3) begin
        w[0] = 1'b0;
        w[1] = ~w[1];
      end
      w[3] = e.ip6;
      w[13:4] = e.handle;
      w[25:14] = e.vid;
      if (e.kind != KindIp) w[73:26] = e.mac;
      if (e.kind == KindIp) begin
        w[79:74]   = e.dscp;
        w[87:80]   = e.proto;
        w[103:88]  = e.sport;
        w[119:104] = e.dport;
      end
      w[121:120] = 2'(inject);
      return w;
    endfunction

    task automatic program_entry(input entry_c e, input int inject);
      tbl_rsp_t rsp;
      table_access(1'b1, 1'b1, 0, e.index, word0(e, inject), rsp);
      table_access(1'b1, 1'b1, 1, e.index, (e.kind == KindIp) ? e.sip : '0, rsp);
      table_access(1'b1, 1'b1, 2, e.index, (e.kind == KindIp) ? e.dip : '0, rsp);
      if (rsp.error) fail($sformatf("entry %0d write refused", e.index));
    endtask

    function automatic entry_c new_entry(input int kind);
      entry_c e;
      e = new();
      e.kind = kind;
      e.mac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
      e.vid = ($urandom_range(0, 3) == 0) ? 12'd0 : 12'($urandom_range(1, 4094));
      e.ip6 = 1'($urandom);
      e.sip = e.ip6 ? {$urandom, $urandom, $urandom, $urandom} : 128'($urandom);
      e.dip = e.ip6 ? {$urandom, $urandom, $urandom, $urandom} : 128'($urandom);
      e.dscp = 6'($urandom);
      e.proto = ($urandom_range(0, 1) == 0) ? 8'd6 : 8'd17;
      e.sport = 16'($urandom);
      e.dport = 16'($urandom);
      e.handle = 10'(next_handle);
      next_handle++;
      e.usable = 1'b1;
      return e;
    endfunction

    task automatic add_entry(input entry_c e, input int inject);
      e.index = place(e);
      program_entry(e, inject);
      entries.push_back(e);
    endtask

    function automatic logic [9:0] forced_pick_handle(input int i, input entry_c a, input entry_c b,
                                                      input entry_c c);
      return (i == 0) ? a.handle : (i == 1) ? b.handle : c.handle;
    endfunction

    // drain helpers
    function automatic int expected_left();
      int n;
      n = 0;
      for (int s = 0; s < NS; s++) n += expect_q[s].size();
      return n;
    endfunction

    task automatic drain(input int limit);
      int start;
      start = cycle;
      while ((expected_left() != 0) && cycle - start < limit) @(posedge clk);
      if (expected_left() != 0) fail($sformatf("%0d frames missing after drain", expected_left()));
    endtask

    function automatic bit fifos_empty();
      for (int p = 0; p <= NL; p++) if (fifo_q[p].size() != 0) return 1'b0;
      return 1'b1;
    endfunction

    function automatic int check_width(input int data_w);
      if (data_w < 3) return data_w + 2;
      return $clog2(data_w + $clog2(data_w) + 1) + 1;
    endfunction

    function automatic bit codeword_ok(input logic [1023:0] code, input int data_w);
      int check_w;
      int column;
      logic [15:0] syndrome;
      check_w  = check_width(data_w);
      column   = 0;
      syndrome = '0;
      for (int i = 0; i < check_w; i++) syndrome[i] = code[data_w+i];
      for (int i = 0; i < data_w + check_w; i++) begin
        if ($isunknown(code[i])) return 1'b0;
      end
      for (int weight = 3; weight <= check_w; weight += 2) begin
        for (int v = 0; v < (1 << check_w); v++) begin
          if ($countones(v) == weight && column < data_w) begin
            if (code[column]) syndrome ^= 16'(v);
            column++;
          end
        end
      end
      return syndrome == '0;
    endfunction

    function automatic bit stored_ok(input logic [1023:0] raw, input int width);
      int offset;
      int data_w;
      offset = 0;
      for (int left = width; left > 0; left -= 64) begin
        data_w = (left > 64) ? 64 : left;
        if (!codeword_ok(raw >> offset, data_w)) return 1'b0;
        offset += data_w + check_width(data_w);
      end
      return 1'b1;
    endfunction

    // bad words of the record RAM and of the stream table, read behind the ports
    task automatic count_bad(output int record_bad, output int table_bad);
      logic [1023:0] raw;
      record_bad = 0;
      table_bad  = 0;
      for (int i = 0; i < 2 * NS; i++) begin
        u_arb.u_record.read_stored_word(i, raw);
        if (!stored_ok(raw, RecordW)) record_bad++;
      end
      for (int i = 0; i < Sets; i++) begin
        u_sid.g_way[0].u_full.read_stored_word(i, raw);
        if (!stored_ok(raw, EntryW)) table_bad++;
        u_sid.g_way[1].u_full.read_stored_word(i, raw);
        if (!stored_ok(raw, EntryW)) table_bad++;
        u_sid.g_way[2].u_full.read_stored_word(i, raw);
        if (!stored_ok(raw, EntryW)) table_bad++;
        u_sid.g_way[3].u_full.read_stored_word(i, raw);
        if (!stored_ok(raw, EntryW)) table_bad++;
        u_sid.g_way[0].u_short.read_stored_word(i, raw);
        if (!stored_ok(raw, ShortW)) table_bad++;
        u_sid.g_way[1].u_short.read_stored_word(i, raw);
        if (!stored_ok(raw, ShortW)) table_bad++;
        u_sid.g_way[2].u_short.read_stored_word(i, raw);
        if (!stored_ok(raw, ShortW)) table_bad++;
        u_sid.g_way[3].u_short.read_stored_word(i, raw);
        if (!stored_ok(raw, ShortW)) table_bad++;
      end
    endtask

    task automatic walk();
      tbl_rsp_t rsp;
      // the walk check means nothing unless the RAMs start with bad check bits
      begin
        int record_bad;
        int table_bad;
        count_bad(record_bad, table_bad);
        if (2 * record_bad < 2 * NS || 2 * table_bad < 8 * Sets) begin
          fail($sformatf(
               "RAMs not random before the walk: %0d record and %0d table words bad",
               record_bad,
               table_bad
               ));
        end
      end
      rst_n <= 1'b1;

      // table access before the walk ends is refused
      table_access(1'b1, 1'b0, 0, 0, '0, rsp);
      if (!rsp.error) fail("table read before init_done accepted");
      while (!init_done) @(posedge clk);

      // every word written with good check bits by the walks
      begin
        int record_bad;
        int table_bad;
        count_bad(record_bad, table_bad);
        if (record_bad != 0 || table_bad != 0) begin
          fail($sformatf(
               "after the walk %0d record and %0d table words are bad", record_bad, table_bad));
        end
      end
    endtask

    task automatic load_table();
      tbl_rsp_t rsp;
      entry_c   e;
      // stream table: every identification type, plus six destination keys on one set
      for (int i = 0; i < 6; i++) add_entry(new_entry(KindNull), 0);
      for (int i = 0; i < 6; i++) add_entry(new_entry(KindSource), 0);
      for (int i = 0; i < 4; i++) add_entry(new_entry(KindDest), 0);
      for (int i = 0; i < 8; i++) add_entry(new_entry(KindIp), 0);
      begin
        int target;
        target = -1;
        for (int i = 0; i < 6; i++) begin
          e = new_entry(KindNull);
          if (target < 0) target = int'(model_hash(entry_key(e)));
          while (int'(model_hash(
              entry_key(e)
          )) != target) begin
            e.mac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
          end
          add_entry(e, 0);
        end
        if (cam_used < 2) fail("set overflow did not reach the CAM");
      end

      // read back one hash entry and one CAM entry word by word
      foreach (entries[i]) begin
        if (entries[i].kind == KindIp || entries[i].index >= HashEntries) begin
          e = entries[i];
          table_access(1'b1, 1'b0, 0, e.index, '0, rsp);
          if (rsp.rdata != (word0(e, 0) & ~(128'd3 << 120))) fail("entry word 0 read back");
          table_access(1'b1, 1'b0, 1, e.index, '0, rsp);
          if (rsp.rdata != ((e.kind == KindIp) ? e.sip : '0)) fail("entry word 1 read back");
          table_access(1'b1, 1'b0, 2, e.index, '0, rsp);
          if (rsp.rdata != ((e.kind == KindIp) ? e.dip : '0)) fail("entry word 2 read back");
        end
      end
    endtask

    task automatic random_traffic();
      // random traffic on every source with write slot and output backpressure
      for (int round = 0; round < 6; round++) begin
        for (int p = 0; p < NL; p++) begin
          frame_c ex[$];
          frame_c pr[$];
          ex.delete();
          pr.delete();
          for (int i = 0; i < $urandom_range(2, 6); i++) ex.push_back(random_frame(2 * p));
          for (int i = 0; i < $urandom_range(2, 6); i++) pr.push_back(random_frame(2 * p + 1));
          push_port(p, ex, pr);
        end
        for (int i = 0; i < $urandom_range(3, 8); i++) push_host(random_frame(HostSrc));
        // the first round waits behind the buffer walk
        if (round == 0) begin
          repeat (300) @(posedge clk);
          if (pops_total != 0) fail("cells popped before the buffer walk ended");
          buf_init_done <= 1'b1;
        end
        drain(40000);
      end
    endtask

    task automatic abandon();
      // a start cell_v while a frame is pending abandons the pending frame
      begin
        frame_c a;
        frame_c b;
        a = make_frame(4, 400, 0, 1'b0);
        b = make_frame(4, 200, 1, 1'b1);
        a.abort = 1'b1;
        a.abort_cells = 2;
        expect_q[4].push_back(a);
        expect_q[4].push_back(b);
        fifo_q[2].push_back(make_cell(a, 0));
        fifo_q[2].push_back(make_cell(a, 1));
        for (int c = 0; c < b.cell_data.size(); c++) fifo_q[2].push_back(make_cell(b, c));
        a = make_frame(HostSrc, 300, 0, 1'b0);
        b = make_frame(HostSrc, 100, 2, 1'b1);
        a.abort = 1'b1;
        a.abort_cells = 1;
        expect_q[HostSrc].push_back(a);
        fifo_q[NL].push_back(make_cell(a, 0));
        user_q.push_back(a.user);
        push_host(b);
        drain(5000);
      end

      // a receive reset abandons the pending frame, then cells are dropped until a start
      begin
        frame_c a;
        frame_c b;
        frame_c c;
        a = make_frame(7, 600, 1, 1'b0);
        a.abort = 1'b1;
        a.abort_cells = 3;
        expect_q[7].push_back(a);
        for (int i = 0; i < 3; i++) fifo_q[3].push_back(make_cell(a, i));
        while (fifo_q[3].size() != 0) @(posedge clk);
        repeat (30) @(posedge clk);
        rx_in_reset[3] <= 1'b1;
        drain(2000);
        // cells seen while the port is in reset are dropped, even a whole frame
        present_in_reset = 1'b1;
        b = make_frame(6, 200, 0, 1'b0);
        for (int i = 0; i < b.cell_data.size(); i++) fifo_q[3].push_back(make_cell(b, i));
        while (fifo_q[3].size() != 0) @(posedge clk);
        repeat (30) @(posedge clk);
        present_in_reset = 1'b0;
        rx_in_reset[3] <= 1'b0;
        repeat (3) @(posedge clk);
        b = make_frame(7, 500, 0, 1'b0);
        for (int i = 2; i < 4; i++) fifo_q[3].push_back(make_cell(b, i));
        c = make_frame(7, 150, 2, 1'b1);
        for (int i = 0; i < c.cell_data.size(); i++) fifo_q[3].push_back(make_cell(c, i));
        expect_q[7].push_back(c);
        drain(5000);
      end
      repeat (50) @(posedge clk);
      if (outstanding.size() != 0)
        fail($sformatf("%0d written cells not in any descriptor", outstanding.size()));
    endtask

    task automatic cut_frames();
      frame_c a;
      frame_c b;
      int writes;

      // a cell that finds every buffer cell owned cuts its frame, and the rest is discarded
      a = make_frame(4, 600, 0, 1'b0);
      a.cut = 1'b1;
      a.abort_cells = 2;
      expect_q[4].push_back(a);
      writes = writes_total;
      for (int i = 0; i < 2; i++) fifo_q[2].push_back(make_cell(a, i));
      while (writes_total != writes + 2) @(posedge clk);
      cells_full <= 1'b1;
      @(posedge clk);
      for (int i = 2; i < a.cell_data.size(); i++) fifo_q[2].push_back(make_cell(a, i));

      // cut at the first cell, a long frame and a one-cell frame
      a = make_frame(4, 400, 1, 1'b0);
      a.cut = 1'b1;
      a.abort_cells = 0;
      expect_q[4].push_back(a);
      for (int i = 0; i < a.cell_data.size(); i++) fifo_q[2].push_back(make_cell(a, i));
      a = make_frame(4, 64, 2, 1'b0);
      a.cut = 1'b1;
      a.abort_cells = 0;
      expect_q[4].push_back(a);
      fifo_q[2].push_back(make_cell(a, 0));
      drain(5000);
      if (writes_total != writes + 2) fail("cells written while every cell was owned");

      // the next frames of the source are whole again
      cells_full <= 1'b0;
      a = make_frame(4, 500, 0, 1'b0);
      b = make_frame(4, 90, 2, 1'b0);
      expect_q[4].push_back(a);
      expect_q[4].push_back(b);
      for (int i = 0; i < a.cell_data.size(); i++) fifo_q[2].push_back(make_cell(a, i));
      for (int i = 0; i < b.cell_data.size(); i++) fifo_q[2].push_back(make_cell(b, i));
      drain(5000);
      repeat (50) @(posedge clk);
      if (outstanding.size() != 0)
        fail($sformatf("%0d written cells not in any descriptor", outstanding.size()));
    endtask

    task automatic express_probes();
      // express probes on one port against preemptable and host load on all others
      slot_skip_pct = 0;
      ready_pct = 100;
      begin
        frame_c ex[$];
        frame_c pr[$];
        for (int p = 0; p < NL - 1; p++) begin
          pr.delete();
          ex.delete();
          for (int i = 0; i < 8; i++) pr.push_back(make_frame(2 * p + 1, 1400, 0, 1'b0));
          push_port(p, ex, pr);
        end
        for (int i = 0; i < 30; i++) push_host(make_frame(HostSrc, 1400, 0, 1'b0));
        repeat (20) @(posedge clk);
        probe_count = 0;
        probe_latency_max = 0;
        for (int i = 0; i < 40; i++) begin
          frame_c f;
          f = make_frame(2 * ProbePort, 64, 0, 1'b0);
          ex.delete();
          pr.delete();
          ex.push_back(f);
          push_port(ProbePort, ex, pr);
          repeat ($urandom_range(8, 30)) @(posedge clk);
        end
        if (fifos_empty()) fail("background load ran dry during the probes");
        drain(40000);
        if (probe_count != 40) fail($sformatf("%0d probe cells popped", probe_count));
        if (probe_latency_max > 8)
          fail($sformatf("express cell_v waited %0d cycles under load", probe_latency_max));
      end
    endtask

    task automatic lookup_order();
      // lookup order: IP before destination before source, one key set matching all three
      begin
        entry_c by_ip;
        entry_c by_dest;
        entry_c by_source;
        logic [9:0] handle;
        by_ip = new_entry(KindIp);
        by_dest = new_entry(KindDest);
        by_source = new_entry(KindSource);
        by_dest.vid = by_ip.vid;
        by_source.vid = by_ip.vid;
        add_entry(by_ip, 0);
        add_entry(by_dest, 0);
        add_entry(by_source, 0);
        for (int i = 0; i < 3; i++) begin
          frame_c f;
          forced_pick = (i == 0) ? by_ip : (i == 1) ? by_dest : by_source;
          forced_macs = i < 2;
          forced_dmac = by_dest.mac;
          forced_smac = by_source.mac;
          f = make_frame(2 * i, 120, 1, 1'b0);
          forced_pick = null;
          forced_macs = 1'b0;
          if (!model_lookup(
                  f.exp, handle
              ) || handle != forced_pick_handle(
                  i, by_ip, by_dest, by_source
              ))
            fail($sformatf("lookup order case %0d not built as intended", i));
          expect_q[f.src].push_back(f);
          for (int c = 0; c < f.cell_data.size(); c++) fifo_q[i].push_back(make_cell(f, c));
        end
        drain(3000);
      end
    endtask

    // a frame that looks up one MAC entry
    function automatic frame_c mac_frame(input entry_c e);
      frame_c f;
      f = make_frame(0, 100, 0, 1'b0);
      f.exp = '0;
      f.exp.dmac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
      f.exp.smac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
      if (e.kind == KindSource) f.exp.smac = e.mac;
      else f.exp.dmac = e.mac;
      f.bytes.delete();
      f.pn(f.exp.dmac, 6);
      f.pn(f.exp.smac, 6);
      if (e.vid != 0) begin
        f.exp.vlan_valid = 1'b1;
        f.exp.vid = e.vid;
        f.exp.pcp = 3'd5;
      end
      f.exp.ethertype = 16'h88B5;
      if (e.vid != 0) begin
        f.p16('h8100);
        f.p16({3'd5, 1'b0, e.vid});
      end
      f.p16('h88B5);
      while (f.bytes.size() < 100) f.p8($urandom);
      f.length = f.bytes.size();
      f.split();
      return f;
    endfunction

    task automatic injected_errors();
      entry_c e;
      // injected errors: hash and CAM entries, single and double
      slot_skip_pct = 30;
      ready_pct = 70;
      begin
        entry_c single_hash;
        entry_c double_hash;
        entry_c single_cam;
        entry_c double_cam;
        single_hash = new_entry(KindNull);
        double_hash = new_entry(KindNull);
        single_hash.index = place(single_hash);
        double_hash.index = place(double_hash);
        while (single_hash.index >= HashEntries || double_hash.index >= HashEntries) begin
          fail("error entries did not land in hash ways");
          break;
        end
        single_cam = new_entry(KindSource);
        double_cam = new_entry(KindSource);
        single_cam.index = HashEntries + cam_used;
        double_cam.index = HashEntries + cam_used + 1;
        cam_used += 2;
        sid_fault_allowed[$sformatf("%0d:%0d", FaultCorrected, single_hash.index)] = 1'b1;
        sid_fault_allowed[$sformatf("%0d:%0d", FaultUncorrectable, double_hash.index)] = 1'b1;
        sid_fault_allowed[$sformatf("%0d:%0d", FaultCorrected, single_cam.index)] = 1'b1;
        sid_fault_allowed[$sformatf("%0d:%0d", FaultUncorrectable, double_cam.index)] = 1'b1;
        program_entry(single_hash, 1);
        program_entry(double_hash, 3);
        program_entry(single_cam, 1);
        program_entry(double_cam, 3);
        double_hash.usable = 1'b0;
        double_cam.usable  = 1'b0;
        entries.push_back(single_hash);
        entries.push_back(double_hash);
        entries.push_back(single_cam);
        entries.push_back(double_cam);
        repeat (100) @(posedge clk);
        foreach (entries[i]) begin
          if (entries[i] == single_hash || entries[i] == double_hash || entries[i] == single_cam ||
              entries[i] == double_cam) begin
            frame_c f;
            e = entries[i];
            f = mac_frame(e);
            expect_q[0].push_back(f);
            for (int c = 0; c < f.cell_data.size(); c++) fifo_q[0].push_back(make_cell(f, c));
            drain(3000);
          end
        end
        foreach (sid_fault_allowed[key]) begin
          if (!sid_fault_seen.exists(key)) fail($sformatf("stream fault %s not reported", key));
        end
      end
    endtask

    task automatic same_set_errors();
      entry_c first;
      entry_c second;
      frame_c f;
      string first_key;
      string second_key;
      int set;
      // two corrected ways of one set, read by one lookup
      first = new_entry(KindDest);
      set = int'(model_hash(entry_key(first)));
      while (way_used.exists(set) && way_used[set] > 2) begin
        first.mac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
        set = int'(model_hash(entry_key(first)));
      end
      second = new_entry(KindDest);
      second.vid = first.vid;
      second.mac = first.mac;
      while (second.mac == first.mac || model_hash(entry_key(second)) != SetW'(set)) begin
        second.mac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
      end
      add_entry(first, 1);
      add_entry(second, 1);
      if (first.index / 4 != set || second.index / 4 != set)
        fail("same-set error entries did not land in one set");
      first_key = $sformatf("%0d:%0d", FaultCorrected, first.index);
      second_key = $sformatf("%0d:%0d", FaultCorrected, second.index);
      sid_fault_allowed[first_key] = 1'b1;
      sid_fault_allowed[second_key] = 1'b1;
      sid_fault_seen.delete();
      repeat (20) @(posedge clk);
      f = mac_frame(first);
      expect_q[0].push_back(f);
      for (int c = 0; c < f.cell_data.size(); c++) fifo_q[0].push_back(make_cell(f, c));
      drain(3000);
      if (!sid_fault_seen.exists(first_key) || !sid_fault_seen.exists(second_key))
        fail($sformatf("one lookup of two corrected ways reported %0d of them",
                       int'(sid_fault_seen.exists(first_key)) +
                       int'(sid_fault_seen.exists(second_key))));
    endtask

    // upsets planted in one copy only: two ways of one set read by one lookup, then one way read
    // by a table read of another way of the set
    task automatic planted_upsets();
      entry_c e;
      frame_c f;
      tbl_rsp_t rsp;
      int set;
      string way0_key;
      string way3_key;
      e = new_entry(KindDest);
      set = int'(model_hash(entry_key(e)));
      way0_key = $sformatf("%0d:%0d", FaultCorrected, set * 4);
      way3_key = $sformatf("%0d:%0d", FaultCorrected, set * 4 + 3);
      sid_fault_allowed[way0_key] = 1'b1;
      sid_fault_allowed[way3_key] = 1'b1;
      sid_fault_seen.delete();
      u_sid.g_way[0].u_short.flip_stored_bit(set, 5);
      u_sid.g_way[3].u_short.flip_stored_bit(set, 9);
      f = mac_frame(e);
      expect_q[0].push_back(f);
      for (int c = 0; c < f.cell_data.size(); c++) fifo_q[0].push_back(make_cell(f, c));
      drain(3000);
      if (!sid_fault_seen.exists(way0_key) || !sid_fault_seen.exists(way3_key))
        fail($sformatf("lookup of set %0d with upsets in ways 0 and 3 reported way 0 %0d times, way 3 %0d times",
                       set, sid_fault_seen.exists(way0_key) ? sid_fault_seen[way0_key] : 0,
                       sid_fault_seen.exists(way3_key) ? sid_fault_seen[way3_key] : 0));

      sid_fault_seen.delete();
      u_sid.g_way[0].u_full.flip_stored_bit(set, 17);
      table_access(1'b1, 1'b0, 0, set * 4 + 3, '0, rsp);
      repeat (20) @(posedge clk);
      begin
        bit other_way = 1'b0;
        string keys = "";
        for (int w = 1; w < 4; w++)
          if (sid_fault_seen.exists($sformatf("%0d:%0d", FaultCorrected, set * 4 + w)) ||
              sid_fault_seen.exists($sformatf("%0d:%0d", FaultUncorrectable, set * 4 + w)))
            other_way = 1'b1;
        foreach (sid_fault_seen[key]) keys = {keys, " ", key};
        if (!sid_fault_seen.exists(way0_key) || other_way)
          fail($sformatf("table read of way 3 of set %0d with an upset in way 0 reported class:index%s",
                         set, keys));
      end
    endtask

    // overflow CAM scrubs, driven at the falling edge against the CAM's own check index
    task automatic cam_wait_check(input int index);
      while (int'(u_sid.u_cam.check_index_q) != index % CamEntries) @(negedge clk);
    endtask

    task automatic cam_scrub(input int entry, input bit flip_one, input bit flip_two,
                             input bit write_between, input entry_c rewrite, output bit cancelled,
                             output int latency);
      latency = 0;
      cam_wait_check(entry + 1);
      if (flip_one) u_sid.u_cam.code_q[entry][7] = ~u_sid.u_cam.code_q[entry][7];
      if (flip_two) u_sid.u_cam.code_q[entry][8] = ~u_sid.u_cam.code_q[entry][8];
      sid_scrub_req.valid = 1'b1;
      sid_scrub_req.table_sel = 4'd1;
      sid_scrub_req.index = 16'(entry);
      while (!sid_scrub_rsp.ready) @(negedge clk);
      @(negedge clk);
      sid_scrub_req = '0;
      latency = 1;
      if (write_between) begin
        while (int'(u_sid.u_cam.check_index_q) != (entry + CamEntries - 1) % CamEntries) begin
          @(negedge clk);
          latency++;
        end
        sid_tbl_req.valid = 1'b1;
        sid_tbl_req.write = 1'b1;
        sid_tbl_req.table_sel = 4'd2;
        sid_tbl_req.index = 16'(HashEntries + entry);
        sid_tbl_req.wdata = (rewrite.kind == KindIp) ? rewrite.dip : '0;
        @(negedge clk);
        sid_tbl_req.valid = 1'b0;
        latency++;
      end
      while (!sid_scrub_rsp.done) begin
        @(negedge clk);
        latency++;
      end
      cancelled = sid_scrub_rsp.cancelled;
    endtask

    task automatic cam_scrubs();
      entry_c e;
      entry_c rewrite;
      bit cancelled;
      int latency;
      int entry;
      logic [$bits(u_sid.u_cam.code_q[0])-1:0] clean;
      tbl_rsp_t rsp;
      // a pass over the CAM finds nothing
      for (int n = 0; n < CamEntries; n++) begin
        cam_scrub(n, 1'b0, 1'b0, 1'b0, null, cancelled, latency);
        if (cancelled) fail($sformatf("clean scrub of CAM entry %0d cancelled", n));
        if (latency < 4 || latency > 19)
          fail($sformatf("CAM scrub answered %0d cycles after it was taken", latency));
      end
      // a single error is corrected, written back and reported
      entry = cam_used;
      cam_used++;
      e = new_entry(KindSource);
      e.index = HashEntries + entry;
      program_entry(e, 0);
      @(negedge clk);
      clean = u_sid.u_cam.code_q[entry];
      sid_fault_allowed[$sformatf("%0d:%0d", FaultCorrected, e.index)] = 1'b1;
      sid_fault_seen.delete();
      cam_scrub(entry, 1'b1, 1'b0, 1'b0, null, cancelled, latency);
      if (cancelled) fail("scrub of a single CAM error cancelled");
      if (u_sid.u_cam.code_q[entry] != clean) fail("CAM entry not written back intact");
      repeat (20) @(negedge clk);
      if (!sid_fault_seen.exists($sformatf("%0d:%0d", FaultCorrected, e.index)))
        fail("single CAM error not reported");
      // a table write between the check read and the write-back cancels it
      rewrite = new_entry(KindSource);
      rewrite.index = e.index;
      table_access(1'b1, 1'b1, 0, e.index, word0(rewrite, 0), rsp);
      table_access(1'b1, 1'b1, 1, e.index, '0, rsp);
      @(negedge clk);
      sid_fault_seen.delete();
      cam_scrub(entry, 1'b1, 1'b0, 1'b1, rewrite, cancelled, latency);
      if (!cancelled) fail("CAM scrub with a table write in its window not cancelled");
      repeat (20) @(negedge clk);
      if (u_sid.u_cam.code_q[entry][13:4] != rewrite.handle)
        fail("CAM entry does not hold the table write after the cancelled scrub");
      // a double error is reported
      sid_fault_allowed[$sformatf("%0d:%0d", FaultUncorrectable, e.index)] = 1'b1;
      cam_scrub(entry, 1'b1, 1'b1, 1'b0, null, cancelled, latency);
      repeat (20) @(negedge clk);
      if (!sid_fault_seen.exists($sformatf("%0d:%0d", FaultUncorrectable, e.index)))
        fail("double CAM error not reported");
    endtask

    // record RAM scrubs, answered three cycles after they are taken
    task automatic arb_scrub(input int index, output bit cancelled, output int latency);
      arb_scrub_req.valid = 1'b1;
      arb_scrub_req.table_sel = 4'd0;
      arb_scrub_req.index = 16'(index);
      while (!arb_scrub_rsp.ready) @(negedge clk);
      @(negedge clk);
      arb_scrub_req = '0;
      latency = 1;
      while (!arb_scrub_rsp.done) begin
        @(negedge clk);
        latency++;
      end
      cancelled = arb_scrub_rsp.cancelled;
    endtask

    task automatic arb_scrubs();
      bit cancelled;
      int latency;
      int record_bad;
      int table_bad;
      logic [1023:0] raw;
      entry_c e;
      frame_c f;
      // a pass finds nothing
      @(negedge clk);
      for (int i = 0; i < 2 * NS; i++) begin
        arb_scrub(i, cancelled, latency);
        if (cancelled) fail($sformatf("clean scrub of record %0d cancelled", i));
        if (latency != 3) fail($sformatf("record scrub answered after %0d cycles", latency));
      end
      if (arb_fault_seen.size() != 0) fail("clean record pass reported a fault");
      // a single error is written back and reported, a double error is only reported
      arb_fault_allowed[$sformatf("%0d:%0d", FaultCorrected, 5)] = 1'b1;
      arb_fault_allowed[$sformatf("%0d:%0d", FaultUncorrectable, 7)] = 1'b1;
      u_arb.u_record.flip_stored_bit(5, 3);
      u_arb.u_record.flip_stored_bit(7, 3);
      u_arb.u_record.flip_stored_bit(7, 4);
      @(negedge clk);
      arb_scrub(5, cancelled, latency);
      if (cancelled) fail("scrub of a single record error cancelled");
      arb_scrub(7, cancelled, latency);
      repeat (10) @(negedge clk);
      u_arb.u_record.read_stored_word(5, raw);
      if (!stored_ok(raw, RecordW)) fail("record 5 not written back");
      u_arb.u_record.read_stored_word(7, raw);
      if (stored_ok(raw, RecordW)) fail("record 7 with a double error rewritten");
      if (!arb_fault_seen.exists($sformatf("%0d:%0d", FaultCorrected, 5)) ||
          !arb_fault_seen.exists($sformatf("%0d:%0d", FaultUncorrectable, 7)))
        fail("record errors not reported");
      // a frame that writes the record between read and write-back cancels it
      e = null;
      foreach (entries[i]) begin
        if (e == null && entries[i].usable && entries[i].kind != KindIp) e = entries[i];
      end
      f = mac_frame(e);
      expect_q[0].push_back(f);
      for (int c = 0; c < f.cell_data.size(); c++) fifo_q[0].push_back(make_cell(f, c));
      while (!u_arb.rec_valid_q[1]) @(negedge clk);
      arb_scrub(int'(u_arb.rec_addr_q[1]), cancelled, latency);
      if (!cancelled) fail("record scrub with a frame write in its window not cancelled");
      drain(3000);
    endtask

    task automatic check_counters();
      tbl_rsp_t rsp;
      // receive counters against the model
      for (int p = 0; p < NP; p++) begin
        table_access(1'b0, 1'b0, 0, p, '0, rsp);
        if (rsp.error || rsp.rdata[31:0] != 32'(model_ok[p]) ||
            rsp.rdata[63:32] != 32'(model_bytes[p]) ||
            rsp.rdata[79:64] != 16'(model_drops[p][DropRxError]) ||
            rsp.rdata[95:80] != 16'(model_drops[p][DropLength]) ||
            rsp.rdata[111:96] != 16'(model_drops[p][DropFilter]) ||
            rsp.rdata[127:112] != 16'(model_drops[p][DropAbort] + model_drops[p][DropAdmission]))
          fail($sformatf("counters of port %0d: %h", p, rsp.rdata));
      end
      // a write sets the counters of a port
      table_access(1'b0, 1'b1, 0, 0, 128'h0006_0005_0004_0003_00000002_00000001, rsp);
      if (rsp.error) fail("counter write refused");
      table_access(1'b0, 1'b0, 0, 0, '0, rsp);
      if (rsp.error || rsp.rdata != 128'h0006_0005_0004_0003_00000002_00000001)
        fail($sformatf("counters of port 0 read %h after a write", rsp.rdata));
    endtask
  endclass

  test_set tests;

  // phases
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    csr_cfg = '0;
    csr_cfg.port_enable = '1;
    csr_cfg.port_enable[DisabledPort] = 1'b0;
    rx_in_reset = '0;
    cells_full = 1'b0;
    buf_init_done = 1'b0;
    pops_total = 0;
    fifo_hold = '0;
    present_in_reset = 1'b0;
    arb_tbl_req = '0;
    sid_tbl_req = '0;
    sid_scrub_req = '0;
    arb_scrub_req = '0;
    slot_skip_pct = 30;
    ready_pct = 70;
    next_handle = 1;
    forced_pick = null;
    forced_macs = 1'b0;
    cam_used = 0;
    probe_latency_max = 0;
    probe_count = 0;
    repeat (5) @(posedge clk);
    tests = new();
    tests.walk();
    tests.load_table();
    tests.random_traffic();
    tests.abandon();
    tests.cut_frames();
    tests.express_probes();
    tests.lookup_order();
    tests.injected_errors();
    tests.same_set_errors();
    tests.planted_upsets();
    tests.cam_scrubs();
    tests.arb_scrubs();
    tests.check_counters();

    repeat (50) @(posedge clk);
    if (outstanding.size() != 0)
      fail($sformatf("%0d written cells not in any descriptor", outstanding.size()));
    foreach (cover_count[name]) begin
      if (cover_count[name] == 0) fail($sformatf("header case '%s' never generated", name));
    end
    if (writes_total == 0 || frames_checked < 100 || stream_hits < 10)
      fail($sformatf(
           "too little checked: %0d writes, %0d frames, %0d stream hits",
           writes_total,
           frames_checked,
           stream_hits
           ));
    if (errors == 0) begin
      $display("PASS tb_ingress: %0d frames, %0d cells, %0d stream hits, probe max %0d cycles",
               frames_checked, writes_total, stream_hits, probe_latency_max);
    end else begin
      $display("FAIL tb_ingress: %0d errors", errors);
    end
    $finish;
  end

endmodule
