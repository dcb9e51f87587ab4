module tsn_psfp #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NumLine = tsn_pkg::line_ports(Cfg),
    localparam int unsigned NumGates = 64
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                 in_valid,
    output logic                 in_ready,
    input  tsn_pkg::frame_desc_t in_desc,

    output logic                 out_valid,
    input  logic                 out_ready,
    output tsn_pkg::frame_desc_t out_desc,

    // only the default priority of each port is read here
    // verilator lint_off UNUSEDSIGNAL
    input tsn_pkg::csr_cfg_t csr_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic [NumGates-1:0]      stream_gate_open,
    input logic [NumGates-1:0][3:0] stream_gate_ipv,
    input logic [ NumLine-1:0]      rx_cut,

    output logic [NumLine-1:0] port_isolated,

    input  req_t            tbl_req,
    output rsp_t            tbl_rsp,
    output tsn_pkg::fault_t fault,
    output logic            init_done,

    input  tsn_pkg::scrub_req_t scrub_req,
    output tsn_pkg::scrub_rsp_t scrub_rsp
);

  import tsn_pkg::*;

  localparam int unsigned Streams = 1 << StreamW;
  localparam int unsigned Filters = 256;
  localparam int unsigned FilterW = 8;
  localparam int unsigned Meters = 256;
  localparam int unsigned MeterW = 8;
  localparam int unsigned GateW = 6;
  localparam int unsigned MapW = 9 * NumClasses;
  localparam int unsigned DescDepth = 8;
  localparam int unsigned DescW = $clog2(DescDepth);
  localparam int unsigned LastStage = 9;
  localparam int unsigned InjectLsb = 126;
  localparam int unsigned FaultSources = 8;

  // table selects
  localparam logic [3:0] SelMap = 4'd0;
  localparam logic [3:0] SelFilter = 4'd1;
  localparam logic [3:0] SelCountLow = 4'd2;
  localparam logic [3:0] SelCountHigh = 4'd3;
  localparam logic [3:0] SelStatus = 4'd4;
  localparam logic [3:0] SelMeter = 4'd5;
  localparam logic [3:0] SelMeterState = 4'd6;
  localparam logic [3:0] SelIsolation = 4'd7;

  // scrub tables
  localparam logic [3:0] ScrubMap = 4'd0;
  localparam logic [3:0] ScrubFilter = 4'd1;
  localparam logic [3:0] ScrubMeter = 4'd2;
  localparam logic [3:0] ScrubCount = 4'd3;

  // counter order in the counter word
  localparam int unsigned CntMatch = 0;
  localparam int unsigned CntGatePass = 1;
  localparam int unsigned CntGateFail = 2;
  localparam int unsigned CntSduPass = 3;
  localparam int unsigned CntSduFail = 4;
  localparam int unsigned CntRed = 5;

  typedef struct packed {
    logic [MeterW-1:0] meter;
    logic meter_enable;
    logic [GateW-1:0] gate;
    logic gate_enable;
    logic blocked_enable;
    logic [15:0] max_sdu;
  } filter_cfg_t;

  localparam int unsigned FilterCfgW = $bits(filter_cfg_t);

  typedef struct packed {
    logic active;
    logic stream_valid;
    logic [2:0] pcp;
    logic [PortW-1:0] port;
    logic [FrameLenW-1:0] length;
    logic yellow;
    logic matched;
    logic [FilterW-1:0] filter;
    logic counted;
    logic early_drop;
    logic meter_on;
    logic [5:0] counts;
    logic ipv_valid;
    logic [2:0] ipv;
  } ctx_t;

  typedef struct packed {
    logic apply;
    drop_e drop;
    logic ipv_valid;
    logic [2:0] ipv;
  } result_t;

  // step count and init walk
  logic [8:0] step_q;
  logic walk_q;
  logic [9:0] walk_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      walk_q <= 1'b1;
      walk_index_q <= '0;
      init_done <= 1'b0;
    end else begin
      step_q <= step_q + 1'b1;
      if (walk_q) begin
        walk_index_q <= walk_index_q + 1'b1;
        if (walk_index_q == '1) begin
          walk_q <= 1'b0;
        end
      end
      init_done <= !walk_q;
    end
  end

  // descriptor FIFO, results join at its head
  frame_desc_t desc_q[DescDepth];
  result_t [DescDepth-1:0] res_q;
  logic [DescW-1:0] desc_rd_q;
  logic [DescW-1:0] desc_wr_q;
  logic [DescW:0] desc_count_q;
  logic [DescW-1:0] res_wr_q;
  logic [DescW:0] res_count_q;
  logic accept;
  logic out_pop;
  logic res_push;
  result_t result;

  assign in_ready = init_done && !step_q[0] && 32'(desc_count_q) < DescDepth;
  assign accept = in_valid && in_ready;
  assign out_valid = desc_count_q != '0 && res_count_q != '0;
  assign out_pop = out_valid && out_ready;

  always_comb begin
    out_desc = desc_q[desc_rd_q];
    out_desc.ipv_valid = res_q[desc_rd_q].ipv_valid;
    out_desc.ipv = res_q[desc_rd_q].ipv;
    if (res_q[desc_rd_q].apply) begin
      out_desc.drop = res_q[desc_rd_q].drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_rd_q <= '0;
      desc_wr_q <= '0;
      desc_count_q <= '0;
      res_wr_q <= '0;
      res_count_q <= '0;
    end else begin
      if (accept) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (out_pop) begin
        desc_rd_q <= desc_rd_q + 1'b1;
      end
      if (res_push) begin
        res_wr_q <= res_wr_q + 1'b1;
      end
      desc_count_q <= desc_count_q + (DescW + 1)'(accept) - (DescW + 1)'(out_pop);
      res_count_q  <= res_count_q + (DescW + 1)'(res_push) - (DescW + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      desc_q[desc_wr_q] <= in_desc;
    end
    if (res_push) begin
      res_q[res_wr_q] <= result;
    end
  end

  // stage valid bits and contexts
  logic [LastStage:1] stage_valid;
  ctx_t captured;
  ctx_t s1, s2, s3, s4, s5, s6, s7, s8;
  // one context type for every stage, fields no longer needed are trimmed by synthesis
  // verilator lint_off UNUSEDSIGNAL
  ctx_t s9;
  // verilator lint_on UNUSEDSIGNAL
  ctx_t s3_next;
  ctx_t s5_next;

  always_comb begin
    captured = '0;
    captured.active = in_desc.drop == DropNone;
    captured.stream_valid = in_desc.stream_valid;
    captured.pcp = in_desc.parse.vlan_valid ? in_desc.parse.pcp :
        csr_cfg.default_pcp[in_desc.in_port];
    captured.port = in_desc.in_port;
    captured.length = in_desc.length;
    captured.yellow = in_desc.parse.vlan_valid && in_desc.parse.dei;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LastStage-1:1], accept};
    end
  end

  always_ff @(posedge clk) begin
    s1 <= captured;
    s2 <= s1;
    s3 <= s3_next;
    s4 <= s3;
    s5 <= s5_next;
    s6 <= s5;
    s7 <= s6;
    s8 <= s7;
    s9 <= s8;
  end

  // table request register
  logic tbl_pending_q;
  logic tbl_write_q;
  logic [3:0] tbl_sel_q;
  logic [15:0] tbl_index_q;
  // write data bits above the entries and below the inject field are ignored
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] tbl_wdata_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] tbl_inject;
  logic tbl_read_sent_q;
  logic [2:1] map_tbl_rd_q;
  logic [2:1] wild_tbl_rd_q;
  logic [2:1] filter_tbl_rd_q;
  logic tbl_map;
  logic tbl_wild;
  logic tbl_filter;
  logic tbl_count;
  logic tbl_status;
  logic tbl_meter;
  logic tbl_isolation;
  logic tbl_bad;
  logic tbl_ram_read;

  assign tbl_inject = tbl_wdata_q[InjectLsb+:2];
  assign tbl_map = tbl_sel_q == SelMap && 32'(tbl_index_q) < Streams;
  assign tbl_wild = tbl_sel_q == SelMap && 32'(tbl_index_q) == Streams;
  assign tbl_filter = tbl_sel_q == SelFilter && 32'(tbl_index_q) < Filters;
  assign tbl_count = (tbl_sel_q == SelCountLow || tbl_sel_q == SelCountHigh)
      && 32'(tbl_index_q) < Filters;
  assign tbl_status = tbl_sel_q == SelStatus && 32'(tbl_index_q) < Filters;
  assign tbl_meter = (tbl_sel_q == SelMeter || tbl_sel_q == SelMeterState)
      && 32'(tbl_index_q) < Meters;
  assign tbl_isolation = tbl_sel_q == SelIsolation && 32'(tbl_index_q) < 2 + NumLine;
  assign tbl_bad = !tbl_map && !tbl_wild && !tbl_filter && !tbl_count && !tbl_status
      && !tbl_meter && !tbl_isolation;

  // frame reads take even steps, so table reads go on odd ones
  assign tbl_ram_read = tbl_pending_q && !tbl_write_q && !tbl_read_sent_q && step_q[0]
      && (tbl_map || tbl_wild || tbl_filter);

  // scrubs of the map and filter words take the odd steps that table reads leave
  logic scrub_busy_q;
  logic scrub_map_read;
  logic scrub_wild_read;
  logic scrub_filter_read;
  logic scrub_ram_ready;
  logic [2:1] scrub_ram_q;

  assign scrub_ram_ready = init_done && step_q[0] && !tbl_ram_read;
  assign scrub_map_read = scrub_req.valid && scrub_rsp.ready && scrub_req.table_sel == ScrubMap
      && 32'(scrub_req.index) < Streams;
  assign scrub_wild_read = scrub_req.valid && scrub_rsp.ready && scrub_req.table_sel == ScrubMap
      && 32'(scrub_req.index) == Streams;
  assign scrub_filter_read = scrub_req.valid && scrub_rsp.ready &&
      scrub_req.table_sel == ScrubFilter;

  // stream map: one filter per priority for every handle, and a wildcard row
  logic map_rd_valid;
  logic [MapW-1:0] map_rdata;
  logic map_single;
  logic map_double;
  logic wild_rd_valid;
  logic [MapW-1:0] wild_rdata;
  logic wild_single;
  logic wild_double;
  logic [StreamW-1:0] map_raddr;
  logic [2:1][StreamW-1:0] map_raddr_q;

  assign map_raddr = accept ? in_desc.stream :
      (tbl_ram_read ? tbl_index_q[StreamW-1:0] : scrub_req.index[StreamW-1:0]);

  // corrected words are written back
  // A write-back is skipped when the port is taken or the word may have been written after it
  // was read, because the read data is then stale. The next read reports the word again.
  logic map_table_we;
  logic map_port_we;
  logic map_fix;
  logic [2:1] map_we_q;
  logic wild_table_we;
  logic wild_port_we;
  logic wild_fix;
  logic [2:1] wild_we_q;

  assign map_table_we = tbl_pending_q && tbl_write_q && tbl_map;
  assign map_port_we = walk_q || map_table_we;
  assign map_fix = map_rd_valid && map_single && !map_double && !map_port_we && map_we_q == '0;
  assign wild_table_we = tbl_pending_q && tbl_write_q && tbl_wild;
  assign wild_port_we = (walk_q && walk_index_q == '0) || wild_table_we;
  assign wild_fix = wild_rd_valid && wild_single && !wild_double && !wild_port_we
      && wild_we_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_we_q  <= '0;
      wild_we_q <= '0;
    end else begin
      map_we_q  <= {map_we_q[1], map_port_we};
      wild_we_q <= {wild_we_q[1], wild_port_we};
    end
  end

  tsn_ram_1r1w #(
      .Depth(Streams),
      .Width(MapW),
      .Ecc  (1'b1)
  ) u_map_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (map_port_we || map_fix),
      .waddr     (map_fix ? map_raddr_q[2] : (walk_q ? walk_index_q : tbl_index_q[StreamW-1:0])),
      .wdata     (map_fix ? map_rdata : (walk_q ? '0 : tbl_wdata_q[MapW-1:0])),
      .inject    ((walk_q || map_fix) ? 2'b00 : tbl_inject),
      .re        (accept || (tbl_ram_read && tbl_map) || scrub_map_read),
      .raddr     (map_raddr),
      .rd_valid  (map_rd_valid),
      .rdata     (map_rdata),
      .err_single(map_single),
      .err_double(map_double)
  );

  tsn_ram_1r1w #(
      .Depth(1),
      .Width(MapW),
      .Ecc  (1'b1)
  ) u_wild_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (wild_port_we || wild_fix),
      .waddr     ('0),
      .wdata     (wild_fix ? wild_rdata : (walk_q ? '0 : tbl_wdata_q[MapW-1:0])),
      .inject    ((walk_q || wild_fix) ? 2'b00 : tbl_inject),
      .re        (accept || (tbl_ram_read && tbl_wild) || scrub_wild_read),
      .raddr     ('0),
      .rd_valid  (wild_rd_valid),
      .rdata     (wild_rdata),
      .err_single(wild_single),
      .err_double(wild_double)
  );

  always_ff @(posedge clk) begin
    map_raddr_q <= {map_raddr_q[1], map_raddr};
  end

  // stage 2: the handle row first, then the wildcard row
  logic [8:0] map_slot;
  logic [8:0] wild_slot;

  always_comb begin
    map_slot  = map_rdata[9*s2.pcp+:9];
    wild_slot = wild_rdata[9*s2.pcp+:9];
    s3_next   = s2;
    if (s2.stream_valid && map_slot[8] && !map_double) begin
      s3_next.matched = 1'b1;
      s3_next.filter  = map_slot[FilterW-1:0];
    end else if (wild_slot[8] && !wild_double) begin
      s3_next.matched = 1'b1;
      s3_next.filter  = wild_slot[FilterW-1:0];
    end
  end

  // filter configuration, read in stage 2 for stage 4
  logic filter_rd_valid;
  filter_cfg_t filter_rdata;
  logic filter_single;
  logic filter_double;
  logic [FilterW-1:0] filter_raddr;
  logic [2:1][FilterW-1:0] filter_raddr_q;

  assign filter_raddr = stage_valid[2] ? s3_next.filter :
      (tbl_ram_read ? tbl_index_q[FilterW-1:0] : scrub_req.index[FilterW-1:0]);

  // corrected words are written back, as for the map
  logic filter_table_we;
  logic filter_port_we;
  logic filter_fix;
  logic [2:1] filter_we_q;

  assign filter_table_we = tbl_pending_q && tbl_write_q && tbl_filter;
  assign filter_port_we = (walk_q && 32'(walk_index_q) < Filters) || filter_table_we;
  assign filter_fix = filter_rd_valid && filter_single && !filter_double && !filter_port_we
      && filter_we_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_we_q <= '0;
    end else begin
      filter_we_q <= {filter_we_q[1], filter_port_we};
    end
  end

  tsn_ram_1r1w #(
      .Depth(Filters),
      .Width(FilterCfgW),
      .Ecc  (1'b1)
  ) u_filter_ram (
      .clk(clk),
      .rst_n(rst_n),
      .we(filter_port_we || filter_fix),
      .waddr(filter_fix ? filter_raddr_q[2] :
          (walk_q ? walk_index_q[FilterW-1:0] : tbl_index_q[FilterW-1:0])),
      .wdata(filter_fix ? filter_rdata : (walk_q ? '0 : tbl_wdata_q[FilterCfgW-1:0])),
      .inject((walk_q || filter_fix) ? 2'b00 : tbl_inject),
      .re(stage_valid[2] || (tbl_ram_read && tbl_filter) || scrub_filter_read),
      .raddr(filter_raddr),
      .rd_valid(filter_rd_valid),
      .rdata(filter_rdata),
      .err_single(filter_single),
      .err_double(filter_double)
  );

  always_ff @(posedge clk) begin
    filter_raddr_q <= {filter_raddr_q[1], filter_raddr};
  end

  // stage 4: isolation, maximum SDU, blocked state, gate, meter request
  logic [Filters-1:0] blocked_q;
  logic [NumLine-1:0] isolated;
  logic [MaxPorts-1:0] isolated_by_port;
  logic port_isolated_now;
  logic oversize;
  logic sdu_pass;
  logic gate_open;
  logic gate_pass;
  logic block_set;

  always_comb begin
    s5_next = s4;
    isolated_by_port = MaxPorts'(isolated);
    port_isolated_now = isolated_by_port[s4.port];
    oversize = filter_rdata.max_sdu != '0 && 16'(s4.length) > filter_rdata.max_sdu;
    sdu_pass = !oversize && !blocked_q[s4.filter];
    gate_open = !filter_rdata.gate_enable || stream_gate_open[filter_rdata.gate];
    gate_pass = sdu_pass && gate_open;
    s5_next.counted = s4.active && !port_isolated_now && s4.matched && !filter_double;
    s5_next.early_drop = s4.active && (port_isolated_now ||
        (s4.matched && (filter_double || !gate_pass)));
    s5_next.meter_on = s5_next.counted && gate_pass && filter_rdata.meter_enable;
    s5_next.counts = '0;
    s5_next.counts[CntMatch] = 1'b1;
    s5_next.counts[CntSduPass] = sdu_pass;
    s5_next.counts[CntSduFail] = !sdu_pass;
    s5_next.counts[CntGatePass] = gate_pass;
    s5_next.counts[CntGateFail] = sdu_pass && !gate_open;
    s5_next.ipv_valid = s5_next.counted && gate_pass && filter_rdata.gate_enable
        && stream_gate_ipv[filter_rdata.gate][3];
    s5_next.ipv = stream_gate_ipv[filter_rdata.gate][2:0];
    block_set = stage_valid[4] && s5_next.counted && oversize && filter_rdata.blocked_enable;
  end

  // meters, stage 4 to stage 9
  logic meter_res_valid;
  logic meter_res_discard;
  logic meter_tbl_done;
  logic meter_tbl_error;
  logic [127:0] meter_tbl_rdata;
  fault_t meter_fault;
  logic meter_scrub_ready;
  logic meter_scrub_done;
  logic meter_scrub_cancel;

  tsn_psfp_meter #(
      .Meters(Meters)
  ) u_meter (
      .clk(clk),
      .rst_n(rst_n),
      .step(step_q),
      .walk(walk_q),
      .walk_index(walk_index_q),
      .req_valid(stage_valid[4] && s5_next.meter_on),
      .req_meter(filter_rdata.meter),
      .req_bytes(s4.length),
      .req_yellow(s4.yellow),
      .res_valid(meter_res_valid),
      .res_discard(meter_res_discard),
      .tbl_valid(tbl_pending_q && tbl_meter),
      .tbl_write(tbl_write_q),
      .tbl_state(tbl_sel_q == SelMeterState),
      .tbl_index(tbl_index_q[MeterW-1:0]),
      .tbl_wdata(tbl_wdata_q[91:0]),
      .tbl_inject(tbl_inject),
      .tbl_done(meter_tbl_done),
      .tbl_error(meter_tbl_error),
      .tbl_rdata(meter_tbl_rdata),
      .scrub_valid (scrub_req.valid && !scrub_busy_q && scrub_req.table_sel == ScrubMeter &&
          init_done),
      .scrub_ready(meter_scrub_ready),
      .scrub_meter(scrub_req.index[MeterW-1:0]),
      .scrub_done(meter_scrub_done),
      .scrub_cancel(meter_scrub_cancel),
      .fault(meter_fault)
  );

  // stage 9: verdict, counters and red events
  logic meter_drop;
  logic [5:0] count_mask;

  always_comb begin
    meter_drop = s9.meter_on && meter_res_discard;
    count_mask = s9.counts;
    count_mask[CntRed] = meter_drop;
    result.apply = s9.active;
    result.drop = (s9.early_drop || meter_drop) ? DropFilter : DropNone;
    result.ipv_valid = s9.ipv_valid && !meter_drop;
    result.ipv = s9.ipv;
  end

  assign res_push = stage_valid[LastStage];

  // counters
  logic count_tbl_done;
  logic count_tbl_error;
  logic [5:0][31:0] count_tbl_rdata;
  fault_t count_fault;
  logic count_scrub_ready;
  logic count_scrub_done;

  tsn_psfp_count #(
      .Filters(Filters)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .walk(walk_q),
      .walk_index(walk_index_q),
      .inc_valid(stage_valid[9] && s9.counted),
      .inc_filter(s9.filter),
      .inc_mask(count_mask),
      .tbl_valid(tbl_pending_q && tbl_count),
      .tbl_clear(tbl_write_q),
      .tbl_index(tbl_index_q[FilterW-1:0]),
      .tbl_done(count_tbl_done),
      .tbl_error(count_tbl_error),
      .tbl_rdata(count_tbl_rdata),
      .scrub_valid (scrub_req.valid && !scrub_busy_q && scrub_req.table_sel == ScrubCount &&
          init_done),
      .scrub_ready(count_scrub_ready),
      .scrub_filter(scrub_req.index[FilterW-1:0]),
      .scrub_done(count_scrub_done),
      .fault(count_fault)
  );

  // babbling ports
  localparam int unsigned PolicyW = NumLine + 56;

  logic iso_policy_write;
  logic [PolicyW-1:0] iso_policy_wdata;
  logic [PolicyW-1:0] iso_policy;
  logic iso_policy_error;
  logic [NumLine-1:0] iso_release;
  logic [NumLine-1:0][7:0] iso_cut_count;
  logic [NumLine-1:0][15:0] iso_red_count;
  fault_t iso_fault;
  fault_t iso_policy_fault;

  assign iso_release = (tbl_pending_q && tbl_write_q && tbl_isolation && tbl_index_q == 16'd1) ?
      tbl_wdata_q[NumLine-1:0] : '0;
  assign iso_policy_write = tbl_pending_q && tbl_write_q && tbl_isolation && tbl_index_q == 16'd0;
  assign iso_policy_wdata = {
    tbl_wdata_q[95:64], tbl_wdata_q[47:32], tbl_wdata_q[23:16], tbl_wdata_q[NumLine-1:0]
  };

  tsn_psfp_isolate #(
      .Ports(NumLine)
  ) u_isolate (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_cut       (rx_cut),
      .red_valid    (stage_valid[9] && meter_drop && 32'(s9.port) < NumLine),
      .red_port     (s9.port),
      .policy_write (iso_policy_write),
      .policy_wdata (iso_policy_wdata),
      .policy_inject(tbl_inject),
      .policy       (iso_policy),
      .policy_error (iso_policy_error),
      .release_ports(iso_release),
      .isolated     (isolated),
      .cut_count    (iso_cut_count),
      .red_count    (iso_red_count),
      .fault        (iso_fault),
      .policy_fault (iso_policy_fault)
  );

  assign port_isolated = isolated;

  // blocked state, triplicated
  logic   status_write;
  fault_t blocked_fault;

  assign status_write = tbl_pending_q && tbl_write_q && tbl_status;

  tsn_psfp_blocked #(
      .Filters(Filters)
  ) u_blocked (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_valid    (block_set),
      .set_filter   (s4.filter),
      .clear_valid  (status_write && tbl_wdata_q[0]),
      .clear_filter (tbl_index_q[FilterW-1:0]),
      .inject_valid (status_write && tbl_inject != '0),
      .inject_filter(tbl_index_q[FilterW-1:0]),
      .blocked      (blocked_q),
      .fault        (blocked_fault)
  );

  // scrub answers, one request at a time
  // Map and filter words are answered three cycles after the request is taken, with the
  // cancel of a write-back that was skipped, meters five cycles after and counters three.
  logic scrub_ram_fix_skipped;

  assign scrub_ram_fix_skipped = (map_rd_valid && map_single && !map_double && !map_fix) ||
      (wild_rd_valid && wild_single && !wild_double && !wild_fix) ||
      (filter_rd_valid && filter_single && !filter_double && !filter_fix);

  always_comb begin
    scrub_rsp.ready = 1'b0;
    if (!scrub_busy_q && init_done) begin
      unique case (scrub_req.table_sel)
        ScrubMap: scrub_rsp.ready = scrub_ram_ready;
        ScrubFilter: scrub_rsp.ready = scrub_ram_ready;
        ScrubMeter: scrub_rsp.ready = meter_scrub_ready;
        ScrubCount: scrub_rsp.ready = count_scrub_ready;
        default: scrub_rsp.ready = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q <= 1'b0;
      scrub_ram_q <= '0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
    end else begin
      scrub_ram_q <= {
        scrub_ram_q[1],
        scrub_req.valid && scrub_rsp.ready &&
          scrub_req.table_sel != ScrubMeter && scrub_req.table_sel != ScrubCount
      };
      if (scrub_req.valid && scrub_rsp.ready) begin
        scrub_busy_q <= 1'b1;
      end else if (scrub_ram_q[2] || meter_scrub_done || count_scrub_done) begin
        scrub_busy_q <= 1'b0;
      end
      scrub_rsp.done <= scrub_ram_q[2] || meter_scrub_done || count_scrub_done;
      scrub_rsp.cancelled <= (scrub_ram_q[2] && scrub_ram_fix_skipped) || meter_scrub_cancel;
    end
  end

  // table responses
  logic tbl_local_done;
  logic [127:0] tbl_local_rdata;
  logic tbl_local_error;

  always_comb begin
    tbl_local_done  = 1'b0;
    tbl_local_error = 1'b0;
    tbl_local_rdata = '0;
    if (tbl_pending_q) begin
      if (tbl_bad) begin
        tbl_local_done  = 1'b1;
        tbl_local_error = 1'b1;
      end else if (tbl_write_q && (tbl_map || tbl_wild || tbl_filter || tbl_status)) begin
        tbl_local_done = 1'b1;
      end else if (tbl_status) begin
        tbl_local_done  = 1'b1;
        tbl_local_rdata = 128'(blocked_q[tbl_index_q[FilterW-1:0]]);
      end else if (tbl_isolation) begin
        tbl_local_done = 1'b1;
        if (tbl_index_q == 16'd0) begin
          tbl_local_error = !tbl_write_q && iso_policy_error;
          tbl_local_rdata = {
            32'b0,
            iso_policy[NumLine+24+:32],
            16'b0,
            iso_policy[NumLine+8+:16],
            8'b0,
            iso_policy[NumLine+:8],
            16'(iso_policy[NumLine-1:0])
          };
        end else if (tbl_index_q == 16'd1) begin
          tbl_local_rdata = 128'(isolated);
        end else begin
          tbl_local_rdata = {
            96'b0, iso_red_count[tbl_index_q-2], 8'b0, iso_cut_count[tbl_index_q-2]
          };
        end
      end else if (map_tbl_rd_q[2]) begin
        tbl_local_done  = 1'b1;
        tbl_local_error = map_double;
        tbl_local_rdata = 128'(map_rdata);
      end else if (wild_tbl_rd_q[2]) begin
        tbl_local_done  = 1'b1;
        tbl_local_error = wild_double;
        tbl_local_rdata = 128'(wild_rdata);
      end else if (filter_tbl_rd_q[2]) begin
        tbl_local_done  = 1'b1;
        tbl_local_error = filter_double;
        tbl_local_rdata = 128'(filter_rdata);
      end else if (count_tbl_done) begin
        tbl_local_done = 1'b1;
        tbl_local_error = count_tbl_error;
        tbl_local_rdata = (tbl_sel_q == SelCountLow) ? count_tbl_rdata[3:0] :
            128'(count_tbl_rdata[5:4]);
      end else if (meter_tbl_done) begin
        tbl_local_done  = 1'b1;
        tbl_local_error = meter_tbl_error;
        tbl_local_rdata = meter_tbl_rdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_pending_q <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_sel_q <= '0;
      tbl_index_q <= '0;
      tbl_read_sent_q <= 1'b0;
      map_tbl_rd_q <= '0;
      wild_tbl_rd_q <= '0;
      filter_tbl_rd_q <= '0;
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      map_tbl_rd_q <= {map_tbl_rd_q[1], tbl_ram_read && tbl_map};
      wild_tbl_rd_q <= {wild_tbl_rd_q[1], tbl_ram_read && tbl_wild};
      filter_tbl_rd_q <= {filter_tbl_rd_q[1], tbl_ram_read && tbl_filter};
      if (tbl_ram_read) begin
        tbl_read_sent_q <= 1'b1;
      end
      if (tbl_req.valid) begin
        tbl_write_q <= tbl_req.write;
        tbl_sel_q <= tbl_req.table_sel;
        tbl_index_q <= tbl_req.index;
        tbl_read_sent_q <= 1'b0;
        if (init_done) begin
          tbl_pending_q <= 1'b1;
        end else begin
          tbl_rsp.valid <= 1'b1;
          tbl_rsp.error <= 1'b1;
        end
      end else if (tbl_local_done) begin
        tbl_pending_q <= 1'b0;
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= tbl_local_error;
        tbl_rsp.rdata <= tbl_local_rdata;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req.valid) begin
      tbl_wdata_q <= tbl_req.wdata;
    end
  end

  // faults
  fault_t [FaultSources-1:0] fault_events;

  always_comb begin
    fault_events = '0;
    fault_events[0].valid = map_rd_valid && (map_single || map_double);
    fault_events[0].fault_class = map_double ? FaultUncorrectable : FaultCorrected;
    fault_events[0].unit = UnitPsfp;
    fault_events[0].index = {6'h0, map_raddr_q[2]};
    fault_events[1].valid = wild_rd_valid && (wild_single || wild_double);
    fault_events[1].fault_class = wild_double ? FaultUncorrectable : FaultCorrected;
    fault_events[1].unit = UnitPsfp;
    fault_events[1].index = 16'h0400;
    fault_events[2].valid = filter_rd_valid && (filter_single || filter_double);
    fault_events[2].fault_class = filter_double ? FaultUncorrectable : FaultCorrected;
    fault_events[2].unit = UnitPsfp;
    fault_events[2].index = {8'h10, filter_raddr_q[2]};
    fault_events[3] = meter_fault;
    fault_events[4] = count_fault;
    fault_events[5] = iso_fault;
    fault_events[6] = iso_policy_fault;
    fault_events[7] = blocked_fault;
  end

  tsn_fwd_fault #(
      .Sources(FaultSources)
  ) u_fault (
      .clk     (clk),
      .rst_n   (rst_n),
      .event_in(fault_events),
      .fault   (fault)
  );

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !accept);
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !step_q[0]);
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[9] |-> meter_res_valid == s9.meter_on);
  assert property (@(posedge clk) disable iff (!rst_n) res_push |-> res_count_q < desc_count_q);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(desc_count_q) <= DescDepth);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |-> !tbl_pending_q);
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_ram_read && (accept || stage_valid[2])));
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[2] |-> map_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[4] |-> filter_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ));

endmodule
