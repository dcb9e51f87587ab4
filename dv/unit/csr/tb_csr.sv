module tb_csr;
  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgFull;
  localparam int NL = line_ports(Cfg);
  localparam int NP = num_ports(Cfg);
  localparam int NumXg = Cfg.num_xg;

  // values from the register chapter
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam int TimeoutCycles = 1024;
  localparam int SetLatency = 4;
  localparam int StepLatency = 6;
  localparam int SnapshotDelay = 1;
  localparam int LineLatency = 1;
  // timestamp offsets of the interface specification in 2^-16 ns: port pipeline plus a crossing of
  // 4.6875 ns, the 10G ones for an SFD in lane 0
  localparam longint Crossing16 = 4_6875 * 65536 / 1_0000;
  localparam longint RxOffsetXg16 = 25_6 * 65536 / 10 + Crossing16;
  localparam longint RxOffsetG16 = 24 * 65536 + Crossing16;
  localparam longint TxOffsetXg16 = Crossing16;
  localparam longint TxOffsetG16 = Crossing16;
  localparam int LaneStep16 = 52429;
  localparam int RecordCapacity = 66;
  localparam int GateBurst = 20;
  localparam longint NsPerSec = 1_000_000_000;
  localparam int MaxCycles = 400_000;

  localparam logic [15:0] AddrTblAddr = 16'h0800;
  localparam logic [15:0] AddrTblCmd = 16'h0804;
  localparam logic [15:0] AddrTblData = 16'h0810;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // axi4-lite
  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;

  csr_cfg_t csr_cfg;
  tbl_req_t [NumTblPorts-1:0] tbl_req;
  tbl_rsp_t [NumTblPorts-1:0] tbl_rsp;
  tbl_rsp_t [NumTblPorts-1:0] tb_rsp = '0;
  logic init_done = 1'b0;
  fault_t csr_fault;
  scrub_req_t scrub_req = '0;
  scrub_rsp_t scrub_rsp;

  // scrub requests taken and answered, sampled at the clock edge
  int scrub_takes = 0;
  int scrub_dones = 0;
  int scrub_take_cycle;
  int scrub_done_cycle;
  bit scrub_done_cancelled;

  always @(posedge clk) begin
    if (rst_n && scrub_req.valid && scrub_rsp.ready) begin
      scrub_takes++;
      scrub_take_cycle = cyc;
    end
    if (rst_n && scrub_rsp.done) begin
      scrub_dones++;
      scrub_done_cycle = cyc;
      scrub_done_cancelled = scrub_rsp.cancelled;
    end
  end

  fault_t time_fault;
  fault_t safety_fault;

  logic [PtpW-1:0] ptp_now;
  logic [NL-1:0] rx_ts_valid = '0;
  logic [NL-1:0] rx_ts_ready;
  ts_event_t [NL-1:0] rx_ts_event = '0;
  logic ts_query_valid = 1'b0;
  logic [PortW-1:0] ts_query_port = '0;
  logic ts_query_preempt = 1'b0;
  logic [TagW-1:0] ts_query_tag = '0;
  logic ts_result_valid;
  logic ts_result_found;
  logic [PtpW-1:0] ts_result;
  logic [NL-1:0] tx_sfd_valid = '0;
  ts_event_t [NL-1:0] tx_sfd_event = '0;
  scrub_req_t time_scrub_req = '0;
  scrub_rsp_t time_scrub_rsp;
  fault_t time_events[$];

  fault_t [NumFaultSources-1:0] fault_in;
  fault_t [NumFaultSources-1:0] tb_fault = '0;
  logic [NumFaultClasses-1:0] fault_ack = '0;
  logic wdg_service = 1'b0;
  fault_t safety_events[$];
  logic fail_safe;
  logic [1023:0] fail_safe_mark;
  logic [NumFaultClasses-1:0] fault_line;
  logic rec_valid;
  logic rec_ready = 1'b1;
  fault_rec_t rec;

  tsn_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .csr_cfg       (csr_cfg),
      .tbl_req       (tbl_req),
      .tbl_rsp       (tbl_rsp),
      .init_done     (init_done),
      .fault         (csr_fault),
      .scrub_req     (scrub_req),
      .scrub_rsp     (scrub_rsp)
  );

  tsn_time #(
      .Cfg(Cfg)
  ) u_time (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfg         (csr_cfg),
      .ptp_now         (ptp_now),
      .rx_ts_valid     (rx_ts_valid),
      .rx_ts_ready     (rx_ts_ready),
      .rx_ts_event     (rx_ts_event),
      .ts_query_valid  (ts_query_valid),
      .ts_query_port   (ts_query_port),
      .ts_query_preempt(ts_query_preempt),
      .ts_query_tag    (ts_query_tag),
      .ts_result_valid (ts_result_valid),
      .ts_result_found (ts_result_found),
      .ts_result       (ts_result),
      .tx_sfd_valid    (tx_sfd_valid),
      .tx_sfd_event    (tx_sfd_event),
      .tbl_req         (tbl_req[TblTime]),
      .tbl_rsp         (tbl_rsp[TblTime]),
      .fault           (time_fault),
      .scrub_req       (time_scrub_req),
      .scrub_rsp       (time_scrub_rsp)
  );

  tsn_safety #(
      .Cfg(Cfg)
  ) u_safety (
      .clk           (clk),
      .rst_n         (rst_n),
      .fault_in      (fault_in),
      .ptp_now       (ptp_now),
      .fault_ack     (fault_ack),
      .fault_line    (fault_line),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec           (rec),
      .wdg_service   (wdg_service),
      .tbl_req       (tbl_req[TblSafety]),
      .tbl_rsp       (tbl_rsp[TblSafety]),
      .fault_out     (safety_fault),
      .fail_safe     (fail_safe),
      .fail_safe_mark(fail_safe_mark),
      .fail_safe_drop(1'b0),
      .deq_fire      (1'b0),
      .deq_queue     ('0),
      .deq_rsp_valid (1'b0),
      .deq_ts        ('0),
      .deq_ts_valid  (1'b0),
      .rx_valid      (1'b0),
      .rx_port       ('0),
      .rx_length     ('0),
      .rx_drop       (DropNone),
      .tx_frames     ('0),
      .tx_bytes      ('0),
      .tx_underrun   ('0),
      .late_drop     ('0),
      .stats_tbl_req ('0),
      .stats_tbl_rsp (),
      .scrub_req     (),
      .scrub_rsp     ('0)
  );

  always_comb begin
    fault_in = tb_fault;
    fault_in[UnitCsr] = csr_fault;
    fault_in[UnitTime] = time_fault;
  end

  for (genvar port = 0; port < NumTblPorts; port++) begin : g_rsp
    if (port != TblTime && port != TblSafety) begin : g_tb
      assign tbl_rsp[port] = tb_rsp[port];
    end
  end

  // ------------------------------------------------------------------ checks
  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %0d: %s", cyc, what);
    end
  endfunction

  initial begin
    wait (cyc == MaxCycles);
    $display("FAIL watchdog: simulation did not finish in %0d cycles", MaxCycles);
    $finish;
  end

  // per cycle history of the clock, sampled mid cycle
  logic [PtpW-1:0] ptp_hist[int];
  logic [31:0] frac_hist[int];
  always @(negedge clk) begin
    ptp_hist[cyc]  = ptp_now;
    frac_hist[cyc] = u_time.ptp_frac;
  end

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ------------------------------------------------------------------ axi bfm
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, input int aw_delay = 0, input int w_delay = 0);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, input int r_delay = 0);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    repeat (r_delay) @(negedge clk);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [1:0] expect_resp = Okay);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == expect_resp, $sformatf("write %h resp %0d expected %0d", addr, resp, expect_resp
          ));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data,
                    input logic [1:0] expect_resp = Okay);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == expect_resp, $sformatf("read %h resp %0d expected %0d", addr, resp, expect_resp));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expect_data);
    logic [31:0] data;
    rd(addr, data);
    check(data == expect_data, $sformatf("read %h = %h expected %h", addr, data, expect_data));
  endtask

  // last write handshake, for the documented latencies
  int aw_done_cyc;
  int w_done_cyc;
  always @(negedge clk) begin
    if (awvalid && awready) aw_done_cyc = cyc;
    if (wvalid && wready) w_done_cyc = cyc;
  end

  function automatic int write_cyc();
    return aw_done_cyc > w_done_cyc ? aw_done_cyc : w_done_cyc;
  endfunction

  // ------------------------------------------------------------------ register table
  typedef struct {
    string name;
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    bit is_config;
    bit read_only;
  } reg_info_t;

  reg_info_t regs[$];
  logic [31:0] shadow[logic [15:0]];

  function automatic void add_reg(input string name, input logic [15:0] addr,
                                  input logic [31:0] reset, input logic [31:0] mask,
                                  input bit is_config, input bit read_only);
    reg_info_t info;
    info.name = name;
    info.addr = addr;
    info.reset = reset;
    info.mask = mask;
    info.is_config = is_config;
    info.read_only = read_only;
    regs.push_back(info);
  endfunction

  initial begin
    add_reg("ID", 16'h0000, 32'h5453_4E00, 32'h0, 0, 1);
    add_reg("VERSION", 16'h0004, 32'h0100_0C08, 32'h0, 0, 1);
    add_reg("SCRATCH", 16'h0008, 32'h0, 32'hFFFF_FFFF, 1, 0);
    add_reg("NUM_CELLS", 16'h0010, 32'd8192, 32'h0, 0, 1);
    add_reg("NUM_COPIES", 16'h0014, 32'd16384, 32'h0, 0, 1);
    add_reg("SWITCH_CTRL", 16'h0100, 32'h2, 32'h3, 1, 0);
    add_reg("PCP_CLASS", 16'h0104, 32'h00FA_C688, 32'h00FF_FFFF, 1, 0);
    add_reg("AGE_PERIOD", 16'h0108, 32'd533_333, 32'hFFFF_FFFF, 1, 0);
    add_reg("QUEUE_CELL_LIMIT", 16'h0200, 32'd2048, 32'h3FFF, 1, 0);
    add_reg("PORT_CELL_LIMIT", 16'h0204, 32'd4096, 32'h3FFF, 1, 0);
    add_reg("TOTAL_CELL_LIMIT", 16'h0208, 32'd7792, 32'h3FFF, 1, 0);
    add_reg("COPY_RESERVE", 16'h020C, 32'd16, 32'h7FFF, 1, 0);
    add_reg("TIME_INCR_NS", 16'h0300, 32'd1, 32'hFF, 1, 0);
    add_reg("TIME_INCR_FRAC", 16'h0304, 32'hE000_0000, 32'hFFFF_FFFF, 1, 0);
    for (int port = 0; port < NP; port++) begin
      add_reg($sformatf("PORT_CTRL%0d", port), 16'(16'h0400 + 4 * port),
              (port == NP - 1) ? 32'h0001_0002 : 32'h0001_0003, 32'h0FFF_0077, 1, 0);
    end
    add_reg("TBL_ADDR", AddrTblAddr, 32'h0, 32'h0F0F_FFFF, 0, 0);
    for (int word = 0; word < 4; word++) begin
      add_reg($sformatf("TBL_DATA%0d", word), 16'(AddrTblData + 4 * word), 32'h0, 32'hFFFF_FFFF, 0,
              0);
    end
  end

  // expected configuration from the register values, field by field as documented
  function automatic csr_cfg_t expected_cfg();
    csr_cfg_t expect_cfg;
    expect_cfg = '0;
    expect_cfg.vlan_aware = shadow[16'h0100][0];
    expect_cfg.age_enable = shadow[16'h0100][1];
    for (int pcp = 0; pcp < 8; pcp++) begin
      expect_cfg.pcp_class[pcp] = shadow[16'h0104][3*pcp+:3];
    end
    expect_cfg.age_period = shadow[16'h0108];
    expect_cfg.queue_cell_limit = shadow[16'h0200][13:0];
    expect_cfg.port_cell_limit = shadow[16'h0204][13:0];
    expect_cfg.total_cell_limit = shadow[16'h0208][13:0];
    expect_cfg.copy_reserve = shadow[16'h020C][14:0];
    expect_cfg.time_incr_ns = shadow[16'h0300][7:0];
    expect_cfg.time_incr_frac = shadow[16'h0304];
    for (int port = 0; port < NP; port++) begin
      logic [31:0] value;
      value = shadow[16'(16'h0400+4*port)];
      expect_cfg.port_enable[port] = value[0];
      expect_cfg.learn_enable[port] = value[1];
      expect_cfg.ingress_filter[port] = value[2];
      expect_cfg.default_pcp[port] = value[6:4];
      expect_cfg.pvid[port] = value[27:16];
    end
    return expect_cfg;
  endfunction

  // ------------------------------------------------------------------ table responders
  int rsp_delay[NumTblPorts];
  bit rsp_pending[NumTblPorts];
  int rsp_due[NumTblPorts];
  tbl_req_t rsp_req[NumTblPorts];
  int req_count[NumTblPorts];
  tbl_req_t last_req[NumTblPorts];
  int last_req_cyc[NumTblPorts];
  bit late_fire[NumTblPorts];

  function automatic logic [127:0] responder_data(input int port, input tbl_req_t req);
    return {
      req.wdata[127:64] ^ 64'h0123_4567_89AB_CDEF,
      16'hBEEF,
      8'(port),
      req.table_sel,
      3'd0,
      req.write,
      req.index,
      16'h5A5A
    };
  endfunction

  always @(negedge clk) begin
    for (int port = 0; port < NumTblPorts; port++) begin
      if (tbl_req[port].valid) begin
        req_count[port]++;
        last_req[port] = tbl_req[port];
        last_req_cyc[port] = cyc;
      end
      if (port == TblTime || port == TblSafety) continue;
      tb_rsp[port] = '0;
      if (tbl_req[port].valid && rsp_delay[port] >= 0) begin
        rsp_pending[port] = 1'b1;
        rsp_due[port] = cyc + rsp_delay[port];
        rsp_req[port] = tbl_req[port];
      end
      if (late_fire[port]) begin
        late_fire[port] = 1'b0;
        tb_rsp[port].valid = 1'b1;
      end
      if (rsp_pending[port] && rsp_due[port] == cyc) begin
        rsp_pending[port]  = 1'b0;
        tb_rsp[port].valid = 1'b1;
        tb_rsp[port].error = rsp_req[port].table_sel == 4'hF;
        tb_rsp[port].rdata = responder_data(port, rsp_req[port]);
      end
    end
  end

  // ------------------------------------------------------------------ fault monitors
  typedef struct {
    int cyc;
    fault_t fault;
  } fault_seen_t;

  fault_seen_t csr_faults[$];
  fault_rec_t records[$];
  int record_cyc[$];

  always @(negedge clk) begin
    if (rst_n && csr_fault.valid) begin
      fault_seen_t seen;
      seen.cyc   = cyc;
      seen.fault = csr_fault;
      csr_faults.push_back(seen);
    end
    if (rst_n && rec_valid && rec_ready) begin
      records.push_back(rec);
      record_cyc.push_back(cyc);
    end
  end

  function automatic int count_csr_faults(input fault_class_e fault_class,
                                          input logic [15:0] index);
    int n = 0;
    foreach (csr_faults[i]) begin
      if (csr_faults[i].fault.fault_class == fault_class && csr_faults[i].fault.index == index &&
          csr_faults[i].fault.unit == UnitCsr) begin
        n++;
      end
    end
    return n;
  endfunction

  // ------------------------------------------------------------------ table helpers
  task automatic tbl_start(input int port, input int sel, input int index, input bit write,
                           input logic [127:0] data, output logic [1:0] resp);
    logic [1:0] r;
    axi_write(AddrTblAddr, {4'd0, 4'(port), 4'd0, 4'(sel), 16'(index)}, 4'hF, r);
    check(r == Okay, "table address write");
    if (write) begin
      for (int word = 0; word < 4; word++) begin
        axi_write(16'(AddrTblData + 4 * word), data[32*word+:32], 4'hF, r);
        check(r == Okay, "table data write");
      end
    end
    axi_write(AddrTblCmd, {30'd0, write, 1'b1}, 4'hF, resp);
  endtask

  task automatic tbl_wait(output logic [31:0] status, input int limit = 3000);
    logic [1:0] r;
    int polls = 0;
    do begin
      axi_read(AddrTblCmd, status, r);
      check(r == Okay, "status read");
      polls++;
    end while (status[0] && polls < limit);
    check(!status[0], "table command still busy");
  endtask

  task automatic tbl_data(output logic [127:0] data, output logic [1:0] worst);
    logic [1:0] r;
    worst = Okay;
    for (int word = 0; word < 4; word++) begin
      axi_read(16'(AddrTblData + 4 * word), data[32*word+:32], r);
      if (r != Okay) worst = r;
    end
  endtask

  // complete command; returns status and data
  task automatic tbl_op(input int port, input int sel, input int index, input bit write,
                        input logic [127:0] wdata_in, output logic [31:0] status,
                        output logic [127:0] data);
    logic [1:0] r;
    logic [1:0] data_resp;
    tbl_start(port, sel, index, write, wdata_in, r);
    check(r == Okay, $sformatf("table command to port %0d refused", port));
    tbl_wait(status);
    tbl_data(data, data_resp);
    check((data_resp == Okay) == !status[2], "data response follows the error bit");
  endtask

  // ------------------------------------------------------------------ time model
  typedef struct {
    longint sec;
    longint ns;
    longint frac;
  } tm_t;

  function automatic tm_t tm_add(input tm_t t, input longint incr_ns, input longint incr_frac);
    tm_t r = t;
    r.frac = r.frac + incr_frac;
    r.ns   = r.ns + incr_ns + (r.frac >> 32);
    r.frac = r.frac & 64'hFFFF_FFFF;
    while (r.ns >= NsPerSec) begin
      r.ns -= NsPerSec;
      r.sec = (r.sec + 1) & 64'hFFFF_FFFF_FFFF;
    end
    while (r.ns < 0) begin
      r.ns += NsPerSec;
      r.sec = (r.sec - 1) & 64'hFFFF_FFFF_FFFF;
    end
    return r;
  endfunction

  function automatic logic [79:0] tm_bits(input tm_t t);
    return {t.sec[47:0], t.ns[31:0]};
  endfunction

  bit model_on = 0;
  tm_t model;
  longint model_incr_ns;
  longint model_incr_frac;
  int model_start_cyc;
  int model_step_cyc = -1;
  longint model_step_ns;
  int model_checked = 0;
  int model_rollovers = 0;

  int model_cyc;

  // Runs after the history sampler of the same negedge and catches up cycle by cycle.
  always @(negedge clk) begin
    #1;
    while (model_on && model_cyc < cyc) begin
      tm_t prior;
      prior = model;
      model_cyc++;
      model = tm_add(model, model_incr_ns, model_incr_frac);
      if (model_cyc == model_step_cyc) begin
        model = tm_add(model, model_step_ns, 0);
      end
      if (model.sec != prior.sec) model_rollovers++;
      model_checked++;
      if (ptp_hist[model_cyc] != tm_bits(model) || frac_hist[model_cyc] != model.frac[31:0]) begin
        check(0, $sformatf(
              "time %h.%h expected %h.%h at %0d",
              ptp_hist[model_cyc],
              frac_hist[model_cyc],
              tm_bits(
                  model
              ),
              model.frac[31:0],
              model_cyc
              ));
        model_on = 0;
      end
    end
  end

  // set the clock through the table window and start the model at the documented cycle
  task automatic set_time(input longint sec, input longint ns, input longint frac);
    logic [31:0] status;
    logic [127:0] data;
    int prior;
    model_on = 0;
    prior = req_count[TblTime];
    tbl_op(TblTime, 0, 0, 1, {16'd0, sec[47:0], ns[31:0], frac[31:0]}, status, data);
    check(status[2:1] == 2'b01, $sformatf("set time status %h", status));
    check(req_count[TblTime] == prior + 1, "one request for the set");
    check(ptp_hist[last_req_cyc[TblTime]+SetLatency] == {sec[47:0], ns[31:0]}, $sformatf(
          "set value on ptp_now %h at request + %0d",
          ptp_hist[last_req_cyc[TblTime]+SetLatency],
          SetLatency
          ));
    check(ptp_hist[last_req_cyc[TblTime]+SetLatency-1] != {sec[47:0], ns[31:0]},
          "set value not early");
    model.sec = sec;
    model.ns = ns;
    model.frac = frac;
    model_incr_ns = shadow[16'h0300];
    model_incr_frac = shadow[16'h0304];
    model_start_cyc = last_req_cyc[TblTime] + SetLatency;
    model_cyc = model_start_cyc;
    model_step_cyc = -1;
    model_on = 1;
  endtask

  // expected capture: floor(time - offset + lane * 0.8 ns) at 2^-16 ns resolution
  function automatic logic [79:0] expect_capture(input logic [79:0] t, input logic [31:0] frac,
                                                 input longint offset16, input int lane);
    logic [127:0] total;
    logic [127:0] offset;
    logic [127:0] whole;
    total  = (128'(t[79:32]) * 128'(NsPerSec) + 128'(t[31:0])) * 128'd65536 + 128'(frac[31:16]);
    offset = 128'(offset16 - longint'(lane) * longint'(LaneStep16));
    whole  = (total - offset) / 128'd65536;
    return {48'(whole / 128'(NsPerSec)), 32'(whole % 128'(NsPerSec))};
  endfunction

  // ------------------------------------------------------------------ tests
  // upset patterns, static because force takes no automatic variables
  localparam int NumCfgRegs = 10 + NP;
  localparam int CodeW = 39;
  logic [7:0] upset;
  logic [NumCfgRegs*CodeW-1:0] codes;

  task automatic test_reset();
    logic [1:0] resp;
    logic [31:0] data;
    int released;
    int wrong;
    rst_n = 1'b0;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid, "ready low in reset");
      check(rx_ts_ready == '0, "timestamp ready low in reset");
    end
    rst_n = 1'b1;
    released = cyc;
    // an access presented in the first cycle after reset
    axi_write(16'h0008, 32'hC0DE_0001, 4'hF, resp);
    check(resp == Okay, "first write after reset");
    rd_check(16'h0008, 32'hC0DE_0001);
    axi_write(16'h0008, 32'h0, 4'hF, resp);

    // the clock starts from zero at the reset increment, with a few cycles of pipeline fill
    cycles(600);
    wrong = 0;
    for (int c = released; c < cyc; c++) begin
      longint elapsed_ps;
      longint ns;
      elapsed_ps = longint'(c - released) * 1875;
      ns = longint'(ptp_hist[c][31:0]);
      if (ptp_hist[c][79:32] != '0 || ns * 1000 > elapsed_ps || ns * 1000 < elapsed_ps - 16_000) begin
        if (wrong == 0) $display("clock %h in cycle %0d after reset", ptp_hist[c], c - released);
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("clock off in %0d cycles after reset", wrong));
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    foreach (regs[i]) begin
      rd(regs[i].addr, data);
      check(data == regs[i].reset, $sformatf(
            "%s reset %h expected %h", regs[i].name, data, regs[i].reset));
      shadow[regs[i].addr] = regs[i].reset;
    end
    rd_check(16'h000C, 32'h0);
    rd_check(AddrTblCmd, 32'h0);
    check(csr_cfg == expected_cfg(), "csr_cfg reset value");
    check(csr_cfg.port_enable == 13'h0FFF, "port_enable out of reset");
    check(csr_cfg.learn_enable == 13'h1FFF, "learn_enable out of reset");
    check(!csr_cfg.vlan_aware && csr_cfg.age_enable, "vlan and age out of reset");
    for (int port = 0; port < NP; port++) begin
      check(csr_cfg.pvid[port] == 12'd1, "pvid out of reset");
    end
    for (int pcp = 0; pcp < 8; pcp++) begin
      check(csr_cfg.pcp_class[pcp] == 3'(pcp), "pcp_class identity");
    end
    check(csr_cfg.time_incr_ns == 8'd1 && csr_cfg.time_incr_frac == 32'hE000_0000,
          "time increment reset");
  endtask

  task automatic test_readback();
    logic [31:0] value;
    logic [31:0] data;
    logic [ 1:0] resp;
    foreach (regs[i]) begin
      if (regs[i].read_only) continue;
      value = $urandom();
      wr(regs[i].addr, value);
      shadow[regs[i].addr] = value & regs[i].mask;
      rd(regs[i].addr, data);
      check(data == (value & regs[i].mask), $sformatf(
            "%s readback %h expected %h", regs[i].name, data, value & regs[i].mask));
    end
    cycles(3);
    check(csr_cfg == expected_cfg(), "csr_cfg follows written registers");

    // csr_cfg follows three cycles after the last handshake
    fork
      wr(16'h0108, 32'h0000_1234);
      begin
        int changed;
        @(negedge clk);
        while (csr_cfg.age_period != 32'h0000_1234) @(negedge clk);
        changed = cyc;
        @(negedge clk);
        check(changed == write_cyc() + 3, $sformatf(
              "csr_cfg changed %0d cycles after the write", changed - write_cyc()));
      end
    join
    shadow[16'h0108] = 32'h0000_1234;

    // byte strobes
    wr(16'h0008, 32'hFFFF_FFFF);
    axi_write(16'h0008, 32'h1122_3344, 4'b0101, resp);
    check(resp == Okay, "strobed write");
    rd_check(16'h0008, 32'hFF22_FF44);
    axi_write(16'h0400, 32'h0AB0_0000, 4'b0100, resp);
    shadow[16'h0400] = (shadow[16'h0400] & 32'hFF00_FFFF) | 32'h00B0_0000;
    rd_check(16'h0400, shadow[16'h0400]);

    // back to reset values
    foreach (regs[i]) begin
      if (regs[i].read_only) continue;
      wr(regs[i].addr, regs[i].reset);
      shadow[regs[i].addr] = regs[i].reset;
    end
    cycles(3);
    check(csr_cfg == expected_cfg(), "csr_cfg after restore");
  endtask

  task automatic test_decode_errors();
    logic [31:0] data;
    logic [15:0] unmapped[6] = '{16'h0018, 16'h00FC, 16'h0434, 16'h0440, 16'h0820, 16'hFFFC};
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, SlvErr);
      check(data == 32'h0, "unmapped read data is zero");
      wr(unmapped[i], 32'hFFFF_FFFF, SlvErr);
    end
    wr(16'h0000, 32'h1234_5678, SlvErr);
    wr(16'h0004, 32'h1234_5678, SlvErr);
    wr(16'h000C, 32'h1234_5678, SlvErr);
    wr(16'h0010, 32'h1234_5678, SlvErr);
    rd_check(16'h0000, 32'h5453_4E00);
    rd_check(16'h0010, 32'd8192);
    cycles(2);
    check(csr_cfg == expected_cfg(), "csr_cfg unchanged by refused writes");
  endtask

  task automatic test_ordering();
    logic [1:0] resp;
    logic [31:0] data;
    int start;
    int aw_cyc;
    int ar_cyc;

    // address and data in either order, with gaps
    axi_write(16'h0008, 32'hA000_0001, 4'hF, resp, 3, 0);
    check(resp == Okay, "w before aw");
    rd_check(16'h0008, 32'hA000_0001);
    axi_write(16'h0008, 32'hA000_0002, 4'hF, resp, 0, 4);
    check(resp == Okay, "aw before w");
    rd_check(16'h0008, 32'hA000_0002);

    // back to back, a write stream and a read stream at once
    start = cyc;
    fork
      begin
        for (int i = 0; i < 8; i++) begin
          axi_write(16'h0008, 32'hB000_0000 + i, 4'hF, resp);
          check(resp == Okay, "back-to-back write");
        end
      end
      begin
        for (int i = 0; i < 8; i++) begin
          axi_read(16'h0104, data, resp);
          check(resp == Okay && data == 32'h00FA_C688, "back-to-back read");
        end
      end
    join
    check(cyc - start < 8 * 8, $sformatf("back-to-back accesses took %0d cycles", cyc - start));
    rd_check(16'h0008, 32'hB000_0007);

    // a read and a write to the same address accepted in the same cycle see the write
    for (int round = 0; round < 2; round++) begin
      logic [15:0] addr;
      logic [31:0] value;
      addr  = round == 0 ? 16'h0008 : 16'h0108;
      value = round == 0 ? 32'h5A5A_0001 : 32'h0001_2345;
      fork
        begin
          axi_write(addr, value, 4'hF, resp);
          check(resp == Okay, "same cycle write");
        end
        begin
          axi_read(addr, data, resp);
          check(resp == Okay && data == value, $sformatf(
                "same cycle read of %h returned %h, expected the new %h", addr, data, value));
        end
        begin
          @(posedge clk);
          while (!(awvalid && awready)) @(posedge clk);
          aw_cyc = cyc;
        end
        begin
          @(posedge clk);
          while (!(arvalid && arready)) @(posedge clk);
          ar_cyc = cyc;
        end
      join
      check(aw_cyc == ar_cyc, "read and write accepted in the same cycle");
    end
    wr(16'h0108, 32'd533_333);
    wr(16'h0008, 32'h0);
  endtask

  task automatic test_table();
    logic [1:0] resp;
    logic [31:0] status;
    logic [127:0] data;
    logic [127:0] wdata_in;
    int prior;
    int issue;

    foreach (rsp_delay[i]) rsp_delay[i] = 3;

    // refused until the table walk is done
    prior = req_count[TblFwd];
    tbl_start(TblFwd, 2, 16'h1234, 0, '0, resp);
    check(resp == SlvErr, "command before init_done refused");
    cycles(5);
    check(req_count[TblFwd] == prior, "no request before init_done");
    rd_check(AddrTblCmd, 32'h0);
    init_done = 1'b1;
    rd_check(16'h000C, 32'h1);

    // read
    tbl_start(TblFwd, 2, 16'h1234, 0, '0, resp);
    check(last_req_cyc[TblFwd] == write_cyc() + 2, "request two cycles after the command write");
    tbl_wait(status);
    tbl_op(TblFwd, 2, 16'h1234, 0, '0, status, data);
    check(status[3:0] == 4'b0010, $sformatf("read status %h", status));
    check(status[8], "init_done in status");
    check(
        last_req[TblFwd].table_sel == 4'd2 && last_req[TblFwd].index == 16'h1234 &&
          !last_req[TblFwd].write,
        "read request fields");
    check(data == responder_data(TblFwd, last_req[TblFwd]), "read data");

    // write
    wdata_in = {$urandom(), $urandom(), $urandom(), $urandom()};
    tbl_op(TblStreamId, 3, 16'h0007, 1, wdata_in, status, data);
    check(status[4:0] == 5'b10010, $sformatf("write status %h", status));
    check(
        last_req[TblStreamId].write && last_req[TblStreamId].wdata == wdata_in &&
          last_req[TblStreamId].table_sel == 4'd3 && last_req[TblStreamId].index == 16'h7,
        "write request fields");
    check(data == wdata_in, "data registers keep the written entry");

    // slow, and both sides of the bound
    rsp_delay[TblBufmgr] = 1000;
    tbl_op(TblBufmgr, 0, 0, 0, '0, status, data);
    check(status[3:0] == 4'b0010, "slow response accepted");
    rsp_delay[TblBufmgr] = TimeoutCycles;
    tbl_op(TblBufmgr, 1, 5, 0, '0, status, data);
    check(status[3:0] == 4'b0010, "response at the bound accepted");
    check(data == responder_data(TblBufmgr, last_req[TblBufmgr]), "data at the bound");
    rsp_delay[TblBufmgr] = TimeoutCycles + 1;
    tbl_op(TblBufmgr, 1, 6, 0, '0, status, data);
    check(status[3:0] == 4'b1110, $sformatf("response past the bound times out %h", status));
    cycles(10);
    check(count_csr_faults(FaultTiming, 16'(TblBufmgr)) == 1, "timing fault for the bound");
    rd_check(AddrTblCmd, 32'h0000_010E);

    // unit error response
    tbl_op(TblStreamId, 4'hF, 0, 0, '0, status, data);
    check(status[3:0] == 4'b0110, $sformatf("error response status %h", status));

    // never answered
    rsp_delay[TblSched] = -1;
    tbl_start(TblSched, 1, 2, 0, '0, resp);
    check(resp == Okay, "command to a silent port accepted");
    issue = last_req_cyc[TblSched];
    tbl_wait(status);
    check(status[3:0] == 4'b1110, $sformatf("time-out status %h", status));
    check(status[16+TblSched], "silent port marked stale");
    tbl_data(data, resp);
    check(resp == SlvErr, "data read after a time-out gets SLVERR");
    cycles(10);
    check(count_csr_faults(FaultTiming, 16'(TblSched)) == 1, "timing fault raised");
    foreach (csr_faults[i]) begin
      if (csr_faults[i].fault.fault_class == FaultTiming &&
          csr_faults[i].fault.index == 16'(TblSched)) begin
        check(
            csr_faults[i].cyc - issue >= TimeoutCycles && csr_faults[i].cyc - issue <=
              TimeoutCycles + 4,
            $sformatf("time-out reported %0d cycles after the request", csr_faults[i].cyc - issue));
      end
    end
    check(fault_line[FaultTiming], "timing line raised");
    prior = req_count[TblSched];
    tbl_start(TblSched, 1, 2, 0, '0, resp);
    check(resp == SlvErr && req_count[TblSched] == prior, "stale port refused");
    tbl_op(TblFwd, 0, 1, 0, '0, status, data);
    check(status[3:0] == 4'b0010, "other port still served");
    // the late answer frees the port
    late_fire[TblSched] = 1'b1;
    cycles(2);
    rsp_delay[TblSched] = 2;
    tbl_op(TblSched, 1, 3, 0, '0, status, data);
    check(status[3:0] == 4'b0010 && status[31:16] == 16'h0, "port served after its late answer");

    // refusals while busy
    rsp_delay[TblEditor] = 300;
    tbl_start(TblEditor, 0, 0, 0, '0, resp);
    check(resp == Okay, "slow command started");
    rd(AddrTblCmd, status);
    check(status[0], "busy while waiting");
    wr(AddrTblCmd, 32'h1, SlvErr);
    wr(AddrTblAddr, 32'h0, SlvErr);
    wr(AddrTblData, 32'h0, SlvErr);
    rd(AddrTblData, status, SlvErr);
    tbl_wait(status);
    check(status[3:0] == 4'b0010 && last_req[TblEditor].table_sel == 0, "slow command finished");

    // the highest port number is a port
    rsp_delay[15] = 2;
    tbl_start(15, 2, 7, 0, '0, resp);
    check(resp == Okay, "command to port 15 started");
    tbl_wait(status);
    check(status[3:0] == 4'b0010 && last_req[15].table_sel == 2 && last_req[15].index == 7,
          "command to port 15 served");
    wr(AddrTblAddr, 32'h0);

    fault_ack[FaultTiming] = 1'b1;
    @(negedge clk);
    fault_ack[FaultTiming] = 1'b0;
    @(negedge clk);
    check(!fault_line[FaultTiming], "timing line acknowledged");
  endtask

  task automatic test_tmr();
    logic [1:0] resp;
    logic [31:0] data;
    int prior;

    prior = count_csr_faults(FaultCorrected, 16'hFFF1);
    @(negedge clk);
    upset = u_csr.u_fsm.copy1_q ^ 8'b0001_0100;
    force u_csr.u_fsm.copy1_q = upset;
    #1;
    release u_csr.u_fsm.copy1_q;
    cycles(4);
    check(count_csr_faults(FaultCorrected, 16'hFFF1) == prior + 1, "upset in copy 1 reported");
    wr(16'h0008, 32'h7777_0001);
    rd_check(16'h0008, 32'h7777_0001);

    // an upset in the middle of a read
    prior = count_csr_faults(FaultCorrected, 16'hFFF2);
    fork
      begin
        axi_read(16'h0008, data, resp);
        check(resp == Okay && data == 32'h7777_0001, "read survives an upset");
      end
      begin
        cycles(2);
        upset = u_csr.u_fsm.copy2_q ^ 8'b0000_1110;
        force u_csr.u_fsm.copy2_q = upset;
        #1;
        release u_csr.u_fsm.copy2_q;
      end
    join
    cycles(4);
    check(count_csr_faults(FaultCorrected, 16'hFFF2) == prior + 1, "upset in copy 2 reported");
    wr(16'h0008, 32'h0);
  endtask

  task automatic test_secded();
    int prior;
    int reg_age = 3;
    int reg_pcp = 2;
    int reg_scratch = 0;

    // single data bit
    prior = count_csr_faults(FaultCorrected, 16'h0108);
    @(negedge clk);
    codes = u_csr.u_regs.code_q;
    codes[reg_age*CodeW+5] = ~codes[reg_age*CodeW+5];
    force u_csr.u_regs.code_q = codes;
    #1;
    release u_csr.u_regs.code_q;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      check(csr_cfg.age_period == 32'd533_333, "configuration held through a single error");
    end
    check(count_csr_faults(FaultCorrected, 16'h0108) == prior + 1, "single error reported once");
    check(!u_csr.u_regs.single[reg_age], "codeword written back");
    rd_check(16'h0108, 32'd533_333);

    // single check bit
    prior = count_csr_faults(FaultCorrected, 16'h0104);
    codes = u_csr.u_regs.code_q;
    codes[reg_pcp*CodeW+35] = ~codes[reg_pcp*CodeW+35];
    force u_csr.u_regs.code_q = codes;
    #1;
    release u_csr.u_regs.code_q;
    cycles(6);
    check(count_csr_faults(FaultCorrected, 16'h0104) == prior + 1, "check bit error reported");
    check(!u_csr.u_regs.single[reg_pcp], "check bit written back");
    check(csr_cfg == expected_cfg(), "configuration after check bit error");

    // double error, reported once, cleared by a write
    prior = count_csr_faults(FaultUncorrectable, 16'h0008);
    codes = u_csr.u_regs.code_q;
    codes[reg_scratch*CodeW+0] = ~codes[reg_scratch*CodeW+0];
    codes[reg_scratch*CodeW+1] = ~codes[reg_scratch*CodeW+1];
    force u_csr.u_regs.code_q = codes;
    #1;
    release u_csr.u_regs.code_q;
    cycles(50);
    check(count_csr_faults(FaultUncorrectable, 16'h0008) == prior + 1,
          "double error reported once");
    wr(16'h0008, 32'h0000_5555);
    rd_check(16'h0008, 32'h0000_5555);
    cycles(10);
    check(count_csr_faults(FaultUncorrectable, 16'h0008) == prior + 1, "no error after rewrite");
    wr(16'h0008, 32'h0);
  endtask

  // scrub of one register, answered two cycles after the request is taken
  task automatic scrub_reg(input int index, output bit cancelled);
    int takes;
    int dones;
    takes = scrub_takes;
    dones = scrub_dones;
    scrub_req.valid = 1'b1;
    scrub_req.table_sel = 4'd0;
    scrub_req.index = 16'(index);
    @(negedge clk);
    while (scrub_takes == takes) @(negedge clk);
    scrub_req = '0;
    while (scrub_dones == dones) @(negedge clk);
    check(scrub_done_cycle - scrub_take_cycle == 2,
          $sformatf("scrub of register %0d answered %0d cycles after it was taken", index,
                    scrub_done_cycle - scrub_take_cycle));
    cancelled = scrub_done_cancelled;
  endtask

  task automatic test_scrub();
    bit cancelled;
    int prior;
    int faults_before;
    int reg_age = 3;
    int reg_scratch = 0;
    logic [NumCfgRegs*CodeW-1:0] clean_codes;

    // a pass over clean registers changes nothing
    @(negedge clk);
    clean_codes = u_csr.u_regs.code_q;
    faults_before = csr_faults.size();
    for (int i = 0; i < NumCfgRegs; i++) begin
      scrub_reg(i, cancelled);
      check(!cancelled, $sformatf("clean scrub of register %0d cancelled", i));
    end
    cycles(4);
    check(u_csr.u_regs.code_q == clean_codes, "clean pass changed a codeword");
    check(csr_faults.size() == faults_before, "clean pass reported a fault");

    // an error that appears after the request is taken is corrected by the rewrite
    prior = count_csr_faults(FaultCorrected, 16'h0108);
    fork
      scrub_reg(reg_age, cancelled);
      begin
        while (!(scrub_req.valid && scrub_rsp.ready)) @(negedge clk);
        @(negedge clk);
        codes = u_csr.u_regs.code_q;
        codes[reg_age*CodeW+5] = ~codes[reg_age*CodeW+5];
        force u_csr.u_regs.code_q = codes;
        #1;
        release u_csr.u_regs.code_q;
      end
    join
    cycles(8);
    check(!cancelled, "scrub of a single error cancelled");
    check(count_csr_faults(FaultCorrected, 16'h0108) == prior + 1, "scrubbed error reported once");
    check(!u_csr.u_regs.single[reg_age], "scrubbed codeword written back");
    check(u_csr.u_regs.code_q == clean_codes, "scrubbed codeword differs from the original");
    rd_check(16'h0108, 32'd533_333);

    // a double error is not rewritten
    prior = count_csr_faults(FaultUncorrectable, 16'h0008);
    @(negedge clk);
    codes = u_csr.u_regs.code_q;
    codes[reg_scratch*CodeW+0] = ~codes[reg_scratch*CodeW+0];
    codes[reg_scratch*CodeW+1] = ~codes[reg_scratch*CodeW+1];
    force u_csr.u_regs.code_q = codes;
    #1;
    release u_csr.u_regs.code_q;
    cycles(3);
    scrub_reg(reg_scratch, cancelled);
    cycles(4);
    check(cancelled, "scrub of a double error not cancelled");
    check(u_csr.u_regs.double[reg_scratch], "double error rewritten by a scrub");
    check(count_csr_faults(FaultUncorrectable, 16'h0008) == prior + 1,
          "double error reported once");
    wr(16'h0008, 32'h0);

    // a write in the cycle the request is taken cancels the rewrite
    fork
      wr(16'h0008, 32'h0000_A5A5);
      begin
        while (!u_csr.u_regs.write_hit[reg_scratch]) @(negedge clk);
        scrub_reg(reg_scratch, cancelled);
      end
    join
    check(cancelled, "scrub with a write in its window not cancelled");
    rd_check(16'h0008, 32'h0000_A5A5);
    wr(16'h0008, 32'h0);
  endtask

  task automatic time_step(input longint offset_ns, input bit expect_ok);
    logic [ 31:0] status;
    logic [127:0] data;
    logic [  1:0] resp;
    tbl_start(TblTime, 1, 0, 1, {96'd0, 32'(offset_ns)}, resp);
    check(resp == Okay, "step command");
    if (expect_ok) begin
      model_step_cyc = last_req_cyc[TblTime] + StepLatency;
      model_step_ns  = offset_ns;
    end
    tbl_wait(status);
    check(status[2] == !expect_ok, $sformatf("step %0d status %h", offset_ns, status));
  endtask

  task automatic test_time();
    logic [31:0] status;
    logic [127:0] data;
    int checked;
    int req;

    // nanosecond rollover at the reset increment of 1.875 ns
    set_time(48'h1234_5678_9ABC, 999_998_000, 0);
    checked = model_checked;
    cycles(2500);
    check(model_checked - checked >= 2400 && model_rollovers >= 1 && model_on, $sformatf(
          "time followed for %0d cycles, %0d rollovers", model_checked - checked, model_rollovers));

    // snapshot read
    tbl_op(TblTime, 0, 0, 0, '0, status, data);
    req = last_req_cyc[TblTime];
    check(data[111:32] == ptp_hist[req+SnapshotDelay] && data[31:0] == frac_hist[req+SnapshotDelay],
          $sformatf("snapshot %h expected %h", data[111:0], ptp_hist[req+SnapshotDelay]));
    check(data[127:112] == '0, "snapshot upper bits");

    // steps forward and back
    time_step(123_456_789, 1);
    cycles(20);
    time_step(-987_654, 1);
    cycles(20);
    check(model_on, "steps applied exactly");

    // a step back across a second boundary
    set_time(5, 100, 32'h8000_0000);
    cycles(5);
    time_step(-1000, 1);
    cycles(30);
    check(model_on && model.sec == 4, "step back borrows a second");

    // refused requests leave the clock running
    time_step(600_000_000, 0);
    time_step(-536_870_912, 0);
    tbl_start(TblTime, 0, 0, 1, {16'd0, 48'd7, 32'd1_000_000_000, 32'd0}, status[1:0]);
    tbl_wait(status);
    check(status[2], "set with ns out of range refused");
    tbl_start(TblTime, 5, 0, 0, '0, status[1:0]);
    tbl_wait(status);
    check(status[2], "unknown time table refused");
    cycles(10);
    check(model_on, "clock unchanged by refused requests");

    // seconds wrap
    set_time(48'hFFFF_FFFF_FFFF, 999_999_000, 32'hF000_0000);
    cycles(700);
    check(model_on && model.sec == 0, "seconds wrap to zero");

    // another increment, with a fraction carry in most cycles
    model_on = 0;
    fork
      wr(16'h0300, 32'd6);
      begin
        int changed;
        @(negedge clk);
        while (csr_cfg.time_incr_ns != 8'd6) @(negedge clk);
        changed = cyc;
        cycles(8);
        check(
            ptp_hist[changed+4][31:0] - ptp_hist[changed+3][31:0] <= 2 &&
              ptp_hist[changed+5][31:0] - ptp_hist[changed+4][31:0] >= 6,
            "new increment from csr_cfg cycle + 5");
      end
    join
    shadow[16'h0300] = 32'd6;
    wr(16'h0304, 32'hF234_5679);
    shadow[16'h0304] = 32'hF234_5679;
    cycles(4);
    set_time(48'h0000_0001_0000, 999_990_000, 32'h1234_0000);
    cycles(3000);
    check(model_on && model.sec == 48'h0000_0001_0001, "rollover at 6.95 ns per cycle");
    time_step(-400_000_000, 1);
    cycles(20);
    check(model_on, "step at another increment");

    model_on = 0;
    wr(16'h0300, 32'd1);
    shadow[16'h0300] = 32'd1;
    wr(16'h0304, 32'hE000_0000);
    shadow[16'h0304] = 32'hE000_0000;
    cycles(4);
    set_time(48'h0000_0000_2000, 999_999_500, 0);
    cycles(600);
    check(model_on && model.sec == 48'h2001, "back at the reset increment");
  endtask

  // ------------------------------------------------------------------ timestamp captures
  task automatic push_rx(input int port, input bit preempt, input int lane, input int tag,
                         output int pop_cyc);
    rx_ts_valid[port] = 1'b1;
    rx_ts_event[port].preempt = preempt;
    rx_ts_event[port].lane = 3'(lane);
    rx_ts_event[port].tag = 4'(tag);
    while (!rx_ts_ready[port]) @(negedge clk);
    pop_cyc = cyc;
    @(negedge clk);
    rx_ts_valid[port] = 1'b0;
    check(!rx_ts_ready[port], "ready low while the holding register is full");
  endtask

  task automatic query(input int port, input bit preempt, input int tag, output bit found,
                       output logic [79:0] result);
    ts_query_valid = 1'b1;
    ts_query_port = 4'(port);
    ts_query_preempt = preempt;
    ts_query_tag = 4'(tag);
    check(!ts_result_valid, "no result before the query");
    @(negedge clk);
    ts_query_valid = 1'b0;
    check(!ts_result_valid, "no result one cycle after the query");
    @(negedge clk);
    check(ts_result_valid, "result two cycles after the query");
    found  = ts_result_found;
    result = ts_result;
    @(negedge clk);
    check(!ts_result_valid, "result valid for one cycle");
  endtask

  function automatic logic [79:0] rx_expect(input int port, input int lane, input int pop_cyc);
    if (port < NumXg) begin
      return expect_capture(ptp_hist[pop_cyc], frac_hist[pop_cyc], RxOffsetXg16, lane);
    end
    return expect_capture(ptp_hist[pop_cyc], frac_hist[pop_cyc], RxOffsetG16, 0);
  endfunction

  task automatic expect_query(input int port, input bit preempt, input int tag, input bit found,
                              input logic [79:0] expect_time);
    bit got_found;
    logic [79:0] got;
    query(port, preempt, tag, got_found, got);
    check(got_found == found, $sformatf(
          "query port %0d stream %0d tag %0d found %0d", port, preempt, tag, got_found));
    if (found && got_found) begin
      check(got == expect_time, $sformatf(
            "capture port %0d tag %0d = %h expected %h", port, tag, got, expect_time));
    end
  endtask

  task automatic test_capture();
    int pop[16];
    int all_pop;
    logic [31:0] status;
    logic [127:0] data;

    // a dropped frame leaves tag 1 behind; tag 2 takes its own capture and discards tag 1
    push_rx(0, 0, 3, 1, pop[1]);
    cycles(3);
    push_rx(0, 0, 0, 2, pop[2]);
    cycles(7);
    push_rx(0, 0, 7, 3, pop[3]);
    push_rx(0, 1, 2, 5, pop[5]);
    cycles(8);
    expect_query(0, 0, 2, 1, rx_expect(0, 0, pop[2]));
    expect_query(0, 0, 1, 0, '0);
    expect_query(0, 0, 3, 1, rx_expect(0, 7, pop[3]));
    expect_query(0, 1, 5, 1, rx_expect(0, 2, pop[5]));
    expect_query(0, 0, 3, 0, '0);

    // a repeated tag takes the oldest capture first
    push_rx(3, 1, 1, 7, pop[7]);
    cycles(3);
    push_rx(3, 1, 2, 8, pop[8]);
    cycles(3);
    push_rx(3, 1, 3, 7, pop[9]);
    cycles(8);
    expect_query(3, 1, 7, 1, rx_expect(3, 1, pop[7]));
    expect_query(3, 1, 8, 1, rx_expect(3, 2, pop[8]));
    expect_query(3, 1, 7, 1, rx_expect(3, 3, pop[9]));
    expect_query(3, 1, 7, 0, '0);

    // a 1G port ignores the lane
    push_rx(9, 0, 5, 11, pop[11]);
    cycles(8);
    expect_query(9, 0, 11, 1, rx_expect(9, 0, pop[11]));

    // a full fifo loses its oldest capture
    for (int tag = 1; tag <= 5; tag++) begin
      push_rx(2, 0, tag, tag, pop[tag]);
      cycles(2);
    end
    cycles(8);
    expect_query(2, 0, 1, 0, '0);
    expect_query(2, 0, 2, 1, rx_expect(2, 2, pop[2]));
    expect_query(2, 0, 5, 1, rx_expect(2, 5, pop[5]));
    expect_query(2, 0, 3, 0, '0);
    tbl_op(TblTime, 3, 0, 0, '0, status, data);
    check(data[31:0] == 32'd1, $sformatf("capture drop count %0d", data[31:0]));
    tbl_op(TblTime, 3, 0, 1, '0, status, data);
    tbl_op(TblTime, 3, 0, 0, '0, status, data);
    check(data[31:0] == 32'd0, "capture drop count cleared");

    // every port in the same cycle
    for (int port = 0; port < NL; port++) begin
      rx_ts_valid[port] = 1'b1;
      rx_ts_event[port] = '{preempt: 1'b0, lane: 3'(port), tag: 4'(port)};
    end
    check(&rx_ts_ready, "all ports ready");
    all_pop = cyc;
    @(negedge clk);
    rx_ts_valid = '0;
    cycles(NL + 8);
    for (int port = 0; port < NL; port++) begin
      expect_query(port, 0, port, 1, rx_expect(port, port, all_pop));
    end

    // a query of the host port finds nothing
    expect_query(NL, 0, 0, 0, '0);
  endtask

  // ------------------------------------------------------------------ egress records
  task automatic read_record(output bit valid, output int port, output bit preempt, output int tag,
                             output logic [79:0] stamp, output int level);
    logic [ 31:0] status;
    logic [127:0] data;
    tbl_op(TblTime, 2, 0, 0, '0, status, data);
    check(status[2:1] == 2'b01, "record read status");
    valid = data[127];
    level = data[102:96];
    port = data[88:85];
    preempt = data[84];
    tag = data[83:80];
    stamp = data[79:0];
  endtask

  task automatic test_egress();
    int sfd_cyc;
    int ports[3] = '{1, 4, 10};
    int lanes[3] = '{4, 0, 6};
    int tags[3] = '{9, 3, 12};
    bit seen[3];
    bit valid;
    int port;
    bit preempt;
    int tag;
    int level;
    logic [79:0] stamp;
    logic [31:0] status;
    logic [127:0] data;

    for (int i = 0; i < 3; i++) begin
      tx_sfd_valid[ports[i]] = 1'b1;
      tx_sfd_event[ports[i]] = '{preempt: 1'(i == 1), lane: 3'(lanes[i]), tag: 4'(tags[i])};
    end
    sfd_cyc = cyc;
    @(negedge clk);
    tx_sfd_valid = '0;
    cycles(20);
    for (int n = 0; n < 3; n++) begin
      read_record(valid, port, preempt, tag, stamp, level);
      check(valid && level == 3 - n, $sformatf("record %0d valid %0d level %0d", n, valid, level));
      for (int i = 0; i < 3; i++) begin
        if (port == ports[i]) begin
          logic [79:0] expect_time;
          expect_time = port < NumXg ?
              expect_capture(ptp_hist[sfd_cyc], frac_hist[sfd_cyc], TxOffsetXg16, lanes[i]) :
              expect_capture(ptp_hist[sfd_cyc], frac_hist[sfd_cyc], TxOffsetG16, 0);
          check(!seen[i] && tag == tags[i] && preempt == (i == 1) && stamp == expect_time,
                $sformatf(
                "record port %0d tag %0d time %h expected %h", port, tag, stamp, expect_time));
          seen[i] = 1;
        end
      end
    end
    check(seen[0] && seen[1] && seen[2], "one record per event");
    read_record(valid, port, preempt, tag, stamp, level);
    check(!valid, "empty record fifo reads invalid");

    // every port in two cycles: the second events find their holding register full
    for (int cycle = 0; cycle < 2; cycle++) begin
      for (int p = 0; p < NL; p++) begin
        tx_sfd_valid[p] = 1'b1;
        tx_sfd_event[p] = '{preempt: 1'b0, lane: 3'd0, tag: 4'(cycle)};
      end
      @(negedge clk);
    end
    tx_sfd_valid = '0;
    cycles(30);
    tbl_op(TblTime, 3, 1, 0, '0, status, data);
    check(data[31:0] == NL - 1, $sformatf("egress events lost %0d expected %0d", data[31:0], NL - 1
          ));
    for (int n = 0; n < NL + 1; n++) begin
      read_record(valid, port, preempt, tag, stamp, level);
      check(valid && level == NL + 1 - n, "records of the double burst");
    end
    read_record(valid, port, preempt, tag, stamp, level);
    check(!valid, "burst drained");
    tbl_op(TblTime, 3, 1, 1, '0, status, data);

    // records that find the fifo full are lost and counted
    for (int n = 0; n < 70; n++) begin
      tx_sfd_valid[7] = 1'b1;
      tx_sfd_event[7] = '{preempt: 1'b0, lane: 3'd0, tag: 4'(n)};
      @(negedge clk);
      tx_sfd_valid[7] = 1'b0;
      @(negedge clk);
    end
    cycles(10);
    tbl_op(TblTime, 3, 2, 0, '0, status, data);
    check(data[31:0] == 6, $sformatf("egress records lost %0d expected 6", data[31:0]));
    tbl_op(TblTime, 3, 1, 0, '0, status, data);
    check(data[31:0] == 0, "no egress event lost at the holding register");
    for (int n = 0; n < 64; n++) begin
      read_record(valid, port, preempt, tag, stamp, level);
      check(valid && port == 7 && tag == n % 16 && level == 64 - n, "records of the full fifo");
    end
    read_record(valid, port, preempt, tag, stamp, level);
    check(!valid, "full fifo drained");
    tbl_op(TblTime, 3, 2, 1, '0, status, data);
  endtask

  // ------------------------------------------------------------------ safety
  task automatic raise(input int source, input fault_class_e fault_class, input logic [15:0] index);
    tb_fault[source].valid = 1'b1;
    tb_fault[source].fault_class = fault_class;
    tb_fault[source].unit = unit_e'(source);
    tb_fault[source].index = index;
  endtask

  function automatic int find_record(input unit_e unit, input logic [15:0] index);
    foreach (records[i]) begin
      if (records[i].unit == unit && records[i].index == index) return i;
    end
    return -1;
  endfunction

  task automatic safety_status(output logic [127:0] data);
    logic [31:0] status;
    tbl_op(TblSafety, 0, 0, 0, '0, status, data);
    check(status[2:1] == 2'b01, "safety status read");
  endtask

  task automatic test_safety();
    int event_cyc;
    int found;
    logic [127:0] data;
    logic [31:0] status;

    fault_ack = '1;
    @(negedge clk);
    fault_ack = '0;
    @(negedge clk);
    check(fault_line == '0, "all lines acknowledged");

    // line latency, acknowledge and record of every class
    for (int class_id = 0; class_id < NumFaultClasses; class_id++) begin
      raise(UnitFwd, fault_class_e'(class_id), 16'(16'h0100 + class_id));
      event_cyc = cyc;
      check(!fault_line[class_id], "line low before the event");
      @(negedge clk);
      tb_fault = '0;
      for (int lat = 1; lat < LineLatency; lat++) begin
        check(!fault_line[class_id], "line not early");
        @(negedge clk);
      end
      check(fault_line[class_id], $sformatf(
            "class %0d line up %0d cycles after the event", class_id, LineLatency));
      cycles(3);
      check(fault_line[class_id], "line held");
      fault_ack[class_id] = 1'b1;
      @(negedge clk);
      fault_ack[class_id] = 1'b0;
      check(!fault_line[class_id], "acknowledge clears the line");
      cycles(3);
      found = find_record(UnitFwd, 16'(16'h0100 + class_id));
      check(found >= 0, "record present");
      if (found >= 0) begin
        check(
            records[found].fault_class == fault_class_e'(class_id) &&
              records[found].time_stamp == ptp_hist[event_cyc],
            $sformatf(
            "record %p time %h expected %h",
            records[found],
            records[found].time_stamp,
            ptp_hist[event_cyc]
            ));
      end
    end

    // an event in the cycle of the acknowledge keeps the line high without a gap
    raise(UnitSched, FaultStream, 16'h0200);
    @(negedge clk);
    tb_fault = '0;
    check(fault_line[FaultStream], "line up");
    raise(UnitSched, FaultStream, 16'h0201);
    fault_ack[FaultStream] = 1'b1;
    @(negedge clk);
    tb_fault = '0;
    fault_ack[FaultStream] = 1'b0;
    check(fault_line[FaultStream], "event of the acknowledge cycle keeps the line");
    cycles(3);
    check(fault_line[FaultStream], "still held");
    fault_ack[FaultStream] = 1'b1;
    @(negedge clk);
    fault_ack[FaultStream] = 1'b0;
    check(!fault_line[FaultStream], "cleared by the second acknowledge");

    // a level acknowledge leaves a one-cycle pulse per event
    fault_ack[FaultWatchdog] = 1'b1;
    cycles(2);
    raise(UnitEditor, FaultWatchdog, 16'h0300);
    @(negedge clk);
    tb_fault = '0;
    check(fault_line[FaultWatchdog], "pulse under a level acknowledge");
    @(negedge clk);
    check(!fault_line[FaultWatchdog], "pulse ends under a level acknowledge");
    fault_ack[FaultWatchdog] = 1'b0;

    // the other sources in one cycle, none lost
    records.delete();
    for (int source = 0; source < NumFaultSources; source++) begin
      if (source == UnitCsr || source == UnitTime) continue;
      raise(source, FaultCorrected, 16'(16'h0400 + source));
    end
    event_cyc = cyc;
    @(negedge clk);
    tb_fault = '0;
    cycles(2 * NumFaultSources + 10);
    for (int source = 0; source < NumFaultSources; source++) begin
      if (source == UnitCsr || source == UnitTime) continue;
      found = find_record(unit_e'(source), 16'(16'h0400 + source));
      check(found >= 0 && records[found].time_stamp == ptp_hist[event_cyc], $sformatf(
            "record of source %0d", source));
    end
    safety_status(data);
    check(data[15:0] == 0 && !data[16], "no overflow so far");
    fault_ack = '1;
    @(negedge clk);
    fault_ack = '0;

    // three sources in two consecutive cycles: every second event waits in its queue
    records.delete();
    for (int cycle = 0; cycle < 2; cycle++) begin
      raise(UnitArb, FaultStream, 16'(16'h0500 + cycle));
      raise(UnitFwd, FaultStream, 16'(16'h0600 + cycle));
      raise(UnitSched, FaultStream, 16'(16'h0700 + cycle));
      @(negedge clk);
    end
    tb_fault = '0;
    cycles(30);
    check(records.size() == 6, $sformatf("%0d records from the double event", records.size()));
    for (int cycle = 0; cycle < 2; cycle++) begin
      check(find_record(UnitArb, 16'(16'h0500 + cycle)) >= 0 &&
                find_record(UnitFwd, 16'(16'h0600 + cycle)) >= 0 &&
                find_record(UnitSched, 16'(16'h0700 + cycle)) >= 0,
            $sformatf("records of the double event, cycle %0d", cycle));
    end
    safety_status(data);
    check(data[15:0] == 0 && !data[16], $sformatf("holding overflow count %0d", data[15:0]));

    // both gate sources in every cycle of a burst, none lost, each with its own event time
    records.delete();
    event_cyc = cyc;
    for (int n = 0; n < GateBurst; n++) begin
      raise(UnitGate, FaultCorrected, 16'(n));
      raise(SourceGateUpper, FaultCorrected, 16'(16'h0100 + n));
      tb_fault[SourceGateUpper].unit = UnitGate;
      @(negedge clk);
    end
    tb_fault = '0;
    cycles(4 * GateBurst + 20);
    check(records.size() == 2 * GateBurst, $sformatf("%0d records from the gate burst",
                                                     records.size()));
    for (int n = 0; n < GateBurst; n++) begin
      for (int upper = 0; upper < 2; upper++) begin
        found = find_record(UnitGate, 16'(upper * 16'h0100 + n));
        check(found >= 0 && records[found].time_stamp == ptp_hist[event_cyc+n], $sformatf(
              "gate burst record %0d of source %0d", n, upper));
      end
    end
    safety_status(data);
    check(data[15:0] == 0 && !data[16], $sformatf("gate burst overflow count %0d", data[15:0]));
    fault_ack = '1;
    @(negedge clk);
    fault_ack = '0;

    // two writes a cycle into a fifo that fills: the second write of the last cycle is lost
    records.delete();
    rec_ready = 1'b0;
    for (int n = 0; n < RecordCapacity / 2 + 1; n++) begin
      raise(UnitGate, FaultCorrected, 16'(n));
      raise(SourceGateUpper, FaultCorrected, 16'(16'h0100 + n));
      tb_fault[SourceGateUpper].unit = UnitGate;
      @(negedge clk);
    end
    tb_fault = '0;
    cycles(20);
    safety_status(data);
    check(data[15:0] == 2 && data[16] && data[38:32] == 64, $sformatf(
          "two-write fifo overflow count %0d level %0d", data[15:0], data[38:32]));
    rec_ready = 1'b1;
    cycles(4 * RecordCapacity);
    check(records.size() == RecordCapacity, $sformatf("%0d records drained after two writes a cycle",
                                                      records.size()));
    foreach (records[i]) begin
      if (i >= 2) begin
        check(records[i].index == records[i-2].index + 16'd1, $sformatf(
              "two-write record %0d index %h after %h", i, records[i].index, records[i-2].index));
      end
    end
    tbl_op(TblSafety, 0, 0, 1, '0, status, data);
    fault_ack = '1;
    @(negedge clk);
    fault_ack = '0;

    // record fifo overflow while the island does not read
    records.delete();
    rec_ready = 1'b0;
    for (int n = 0; n < RecordCapacity + 4; n++) begin
      raise(UnitPort, FaultCorrected, 16'(n));
      @(negedge clk);
    end
    tb_fault = '0;
    cycles(20);
    safety_status(data);
    check(data[15:0] == 4 && data[16] && data[38:32] == 64, $sformatf(
          "fifo overflow count %0d level %0d", data[15:0], data[38:32]));
    check(data[64+FaultCorrected], "corrected line in the status");
    rec_ready = 1'b1;
    cycles(4 * RecordCapacity);
    check(records.size() == RecordCapacity, $sformatf("%0d records drained", records.size()));
    foreach (records[i]) begin
      check(records[i].unit == UnitPort && records[i].index == 16'(i), "records in order");
    end
    tbl_op(TblSafety, 0, 0, 1, '0, status, data);
    fault_ack = '1;
    @(negedge clk);
    fault_ack = '0;
  endtask

  always @(posedge clk) if (safety_fault.valid) safety_events.push_back(safety_fault);

  task automatic wdg_pulse(output int service_cyc);
    @(negedge clk);
    wdg_service = 1'b1;
    service_cyc = cyc;
    @(negedge clk);
    wdg_service = 1'b0;
  endtask

  task automatic wait_safety_event(input int limit, output int event_cyc);
    event_cyc = -1;
    for (int n = 0; n < limit && event_cyc < 0; n++) begin
      @(negedge clk);
      if (safety_fault.valid) event_cyc = cyc;
    end
  endtask

  // watchdog window, fail-safe, mark table and the triplicated state, seen at the unit outputs
  task automatic test_safety_monitors();
    localparam int Open = 20;
    localparam int Close = 60;
    logic [127:0] data;
    logic [127:0] window;
    logic [31:0] status;
    int service_cyc;
    int event_cyc;

    window = '0;
    window[31:0] = 32'(Open);
    window[63:32] = 32'(Close);
    window[64] = 1'b1;
    tbl_op(TblSafety, 2, 0, 1, window, status, data);
    check(status[2:1] == 2'b01, "watchdog armed");
    for (int k = 0; k < 4; k++) begin
      cycles(Open + 10);
      wdg_pulse(service_cyc);
    end
    wait_safety_event(Close + 20, event_cyc);
    check(event_cyc - service_cyc == Close + 4,
          $sformatf("late watchdog event %0d cycles after the service", event_cyc - service_cyc));
    check(safety_fault.fault_class == FaultWatchdog && safety_fault.unit == UnitSafety &&
          safety_fault.index == 16'd1, "late watchdog event");
    check(fail_safe, "fail-safe after a missed service");
    tbl_op(TblSafety, 2, 0, 0, '0, status, data);
    check(!data[64] && data[72] && data[95:80] == 16'd1, "watchdog entry after the expiry");

    // leave and arm in one write with a wider window, then serve early
    window[31:0] = 32'd400;
    window[63:32] = 32'd800;
    window[65] = 1'b1;
    tbl_op(TblSafety, 2, 0, 1, window, status, data);
    check(!fail_safe, "fail-safe left by software");
    cycles(10);
    wdg_pulse(service_cyc);
    wait_safety_event(20, event_cyc);
    check(event_cyc - service_cyc == 3 && safety_fault.index == 16'd0,
          $sformatf("early watchdog event %0d cycles after the service", event_cyc - service_cyc));
    check(fail_safe, "fail-safe after an early service");
    window = '0;
    window[65] = 1'b1;
    tbl_op(TblSafety, 2, 0, 1, window, status, data);
    check(!fail_safe, "fail-safe left with the watchdog off");

    // marks reach the forwarding output two cycles after the write
    data = '0;
    data[63:0] = 64'h8000_0000_0000_0001;
    tbl_op(TblSafety, 3, 15, 1, data, status, data);
    cycles(2);
    check(fail_safe_mark[960] && fail_safe_mark[1023] && $countones(fail_safe_mark) == 2,
          "mark bits of word 15");
    tbl_op(TblSafety, 3, 16, 0, '0, status, data);
    check(status[2], "mark index 16 refused");
    tbl_op(TblSafety, 3, 15, 1, '0, status, data);

    // one flipped copy of the watchdog state is outvoted and reported
    data = '0;
    data[1:0] = 2'b01;
    data[7:4] = 4'd1;
    safety_events.delete();
    tbl_op(TblSafety, 6, 0, 1, data, status, data);
    cycles(10);
    check(safety_events.size() == 1 && safety_events[0].fault_class == FaultCorrected &&
          safety_events[0].index == 16'h0010, "copy mismatch reported once as corrected");
    check(!fail_safe, "flipped copy outvoted");
  endtask

  // ------------------------------------------------------------------ scrub owners
  always @(posedge clk) if (time_fault.valid) time_events.push_back(time_fault);

  // one request held until it is taken; latency counts from the taking edge to done
  task automatic time_scrub(input int index, output int latency, output bit cancelled);
    int taken_cyc;
    @(negedge clk);
    time_scrub_req = '{valid: 1'b1, table_sel: 4'd0, index: 16'(index)};
    do @(posedge clk); while (!time_scrub_rsp.ready);
    taken_cyc = cyc;
    @(negedge clk);
    time_scrub_req = '0;
    while (!time_scrub_rsp.done) @(negedge clk);
    latency = cyc - taken_cyc;
    cancelled = time_scrub_rsp.cancelled;
  endtask

  task automatic residence_scrub(input int index, output int latency, output bit cancelled);
    int taken_cyc;
    @(negedge clk);
    force u_safety.u_residence.scrub_req = '{valid: 1'b1, table_sel: 4'd0, index: 16'(index)};
    do @(posedge clk); while (!u_safety.u_residence.scrub_rsp.ready);
    taken_cyc = cyc;
    @(negedge clk);
    release u_safety.u_residence.scrub_req;
    while (!u_safety.u_residence.scrub_rsp.done) @(negedge clk);
    latency = cyc - taken_cyc;
    cancelled = u_safety.u_residence.scrub_rsp.cancelled;
  endtask

  task automatic test_scrub_owners();
    int base;
    int latency;
    bit cancelled;
    int events;
    bit valid;
    int port;
    bit preempt;
    int tag;
    int level;
    logic [79:0] stamp;
    logic [31:0] status;
    logic [127:0] data;

    // egress records: a flipped bit in the second of three records is corrected and written back
    base = int'(u_time.u_tx_record.wr_ptr_q[5:0]);
    for (int n = 0; n < 3; n++) begin
      tx_sfd_valid[7] = 1'b1;
      tx_sfd_event[7] = '{preempt: 1'b0, lane: 3'd0, tag: 4'(n)};
      @(negedge clk);
      tx_sfd_valid[7] = 1'b0;
      @(negedge clk);
    end
    cycles(20);
    u_time.u_tx_record.u_ram.flip_stored_bit((base + 1) % 64, 7);
    time_events.delete();
    time_scrub((base + 1) % 64, latency, cancelled);
    cycles(4);
    check(latency == 3 && !cancelled, $sformatf("record scrub done after %0d cycles, cancelled %0d",
                                                latency, cancelled));
    check(time_events.size() == 1 && time_events[0].fault_class == FaultCorrected &&
          time_events[0].index == 16'((base + 1) % 64), "record scrub reports the corrected bit");
    time_scrub((base + 1) % 64, latency, cancelled);
    cycles(4);
    check(time_events.size() == 1, "record written back corrected");
    time_scrub((base + 10) % 64, latency, cancelled);
    cycles(4);
    check(latency == 3 && !cancelled && time_events.size() == 1,
          "record outside the fifo answered without a read");
    for (int n = 0; n < 3; n++) begin
      read_record(valid, port, preempt, tag, stamp, level);
      check(valid && port == 7 && tag == n, $sformatf("record %0d after the scrub", n));
    end
    cycles(4);
    check(time_events.size() == 1, "no error on the records read after the scrub");

    // residence thresholds: a single error injected by the table write is scrubbed away
    data = '0;
    data[63:32] = 32'd123;
    data[127:126] = 2'b01;
    tbl_op(TblSafety, 4, 17, 1, data, status, data);
    cycles(4);
    events = safety_events.size();
    residence_scrub(17, latency, cancelled);
    cycles(4);
    check(latency == 3 && !cancelled, $sformatf("threshold scrub done after %0d cycles, cancelled %0d",
                                                latency, cancelled));
    check(safety_events.size() == events + 1 && safety_events[events].fault_class == FaultCorrected &&
          safety_events[events].index == 16'h0211, "threshold scrub reports the corrected bit");
    residence_scrub(17, latency, cancelled);
    tbl_op(TblSafety, 4, 17, 0, '0, status, data);
    cycles(4);
    check(safety_events.size() == events + 1 && data[63:32] == 32'd123 && status[2:1] == 2'b01,
          "threshold written back corrected");

    // a table write of the queue between the scrub read and its write-back cancels it
    data = '0;
    data[63:32] = 32'd55;
    fork
      tbl_op(TblSafety, 4, 18, 1, data, status, data);
      begin
        @(posedge clk iff u_safety.u_residence.tbl_valid);
        residence_scrub(18, latency, cancelled);
      end
    join
    check(cancelled, "threshold scrub cancelled by a table write of its queue");
    tbl_op(TblSafety, 4, 18, 0, '0, status, data);
    check(data[63:32] == 32'd55, "the table write survives the cancelled scrub");
    tbl_op(TblSafety, 4, 17, 1, '0, status, data);
    tbl_op(TblSafety, 4, 18, 1, '0, status, data);
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    cycles(2);
    test_reset();
    test_reset_values();
    test_readback();
    test_decode_errors();
    test_ordering();
    test_table();
    test_tmr();
    test_secded();
    test_scrub();
    test_time();
    test_capture();
    test_egress();
    test_safety();
    test_safety_monitors();
    test_scrub_owners();
    cycles(10);
    if (errors == 0 && checks > 500) begin
      $display("PASS tb_csr: %0d checks", checks);
    end else begin
      $display("FAIL tb_csr: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
