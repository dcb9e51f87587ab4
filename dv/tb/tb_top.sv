`timescale 1ps / 1ps

module tb_top;
  import tsn_pkg::*;
  import tsn_tb_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int NumXg = Cfg.num_xg;
  localparam int NumG = Cfg.num_g;
  localparam int NumLine = NumXg + NumG;
  localparam int HostPort = NumLine;
  localparam int NumClocks = 1 + 2 * NumLine;
  localparam int CorePs = 1875;
  localparam int XgPs = 6400;
  localparam int GPs = 8000;

  // run control
  string test_name;
  string out_dir;
  string plan;
  int seed;
  int verbose;
  longint max_cycles;
  longint core_cycles;
  realtime run_ns;
  int host_enable;
  realtime test_t0;

  // clocks, resets and link
  logic clk_core;
  logic [NumXg-1:0] xg_rx_clk;
  logic [NumXg-1:0] xg_tx_clk;
  logic [NumG-1:0] g_rx_clk;
  logic [NumG-1:0] g_tx_clk;
  int unsigned clock_shift[NumClocks];
  logic rst_core_n;
  logic [NumXg-1:0] xg_rx_rst_n;
  logic [NumXg-1:0] xg_tx_rst_n;
  logic [NumG-1:0] g_rx_rst_n;
  logic [NumG-1:0] g_tx_rst_n;
  logic [NumXg-1:0] xg_link_up;
  logic [NumG-1:0] g_link_up;

  // design ports
  logic [NumXg-1:0][63:0] xgmii_rxd;
  logic [NumXg-1:0][7:0] xgmii_rxc;
  logic [NumXg-1:0][63:0] xgmii_txd;
  logic [NumXg-1:0][7:0] xgmii_txc;
  logic [NumG-1:0][7:0] gmii_rxd;
  logic [NumG-1:0] gmii_rx_dv;
  logic [NumG-1:0] gmii_rx_er;
  logic [NumG-1:0][7:0] gmii_txd;
  logic [NumG-1:0] gmii_tx_en;
  logic [NumG-1:0] gmii_tx_er;
  host_rx_user_t host_rx_tuser;
  host_tx_user_t host_tx_tuser;
  logic wdg_service;
  logic [NumFaultClasses-1:0] fault_ack;
  logic [NumFaultClasses-1:0] fault_line;
  logic fault_rec_valid;
  fault_rec_t fault_rec;
  logic [NumLine-1:0] port_isolated;

  import "DPI-C" function string tsn_tb_fork_plan(
    input string plan,
    input string results
  );
  import "DPI-C" function string tsn_tb_fork_out();

  function automatic int unsigned phase_of(int k, int period);
    bit [31:0] h = (32'(seed) * 32'h9E37_79B9) ^ (32'(k + 1) * 32'h85EB_CA6B);
    h ^= h >> 15;
    h *= 32'h2C1B_3C6D;
    h ^= h >> 12;
    return h % 32'(period);
  endfunction

  function automatic int unsigned take_shift(int k);
    int unsigned s = clock_shift[k];
    clock_shift[k] = 0;
    return s;
  endfunction

  function automatic int unsigned period_of(int k);
    if (k == 0) return CorePs;
    return (k - 1) % NumLine < NumXg ? XgPs : GPs;
  endfunction

  // Every clock comes from this one process, and a port clock falls at the first core clock edge
  // after the middle of its period instead of at the middle. Only rising port clock edges are
  // used, and a fall of its own would cost a time step.
  initial begin
    longint unsigned rise_at[NumClocks];
    longint unsigned fall_at[NumClocks];
    longint unsigned now;
    longint unsigned next;
    logic [NumClocks-1:0] level;

    level = '0;
    clk_core = 0;
    xg_rx_clk = '0;
    xg_tx_clk = '0;
    g_rx_clk = '0;
    g_tx_clk = '0;

    // phases need the seed, which is read at time 0
    #1;
    for (int k = 0; k < NumClocks; k++) begin
      rise_at[k] = 1 + phase_of(k, period_of(k)) + (k == 0 ? 937 : period_of(k) / 2);
      fall_at[k] = '1;
    end

    forever begin
      next = level[0] ? fall_at[0] : rise_at[0];
      for (int k = 1; k < NumClocks; k++) if (!level[k] && rise_at[k] < next) next = rise_at[k];
      now = $time;
      #(next - now);

      for (int k = 1; k < NumClocks; k++) begin
        if (level[k] && fall_at[k] <= next) begin
          level[k] = 0;
          rise_at[k] = fall_at[k] + period_of(k) / 2 + take_shift(k);
        end else if (!level[k] && rise_at[k] == next) begin
          level[k] = 1;
          fall_at[k] = rise_at[k] + period_of(k) / 2;
        end
      end
      if (level[0] && fall_at[0] == next) begin
        level[0] = 0;
        rise_at[0] = next + 937 + take_shift(0);
      end else if (!level[0] && rise_at[0] == next) begin
        level[0] = 1;
        fall_at[0] = next + 938;
      end

      clk_core = level[0];
      for (int i = 0; i < NumXg; i++) begin
        xg_rx_clk[i] = level[1+i];
        xg_tx_clk[i] = level[1+NumLine+i];
      end
      for (int i = 0; i < NumG; i++) begin
        g_rx_clk[i] = level[1+NumXg+i];
        g_tx_clk[i] = level[1+NumLine+NumXg+i];
      end
    end
  end

  always @(posedge clk_core) core_cycles++;

  tsn_axil_if axil (.clk(clk_core));
  tsn_axis_if host_rx (.clk(clk_core));
  tsn_axis_if host_tx (.clk(clk_core));

  virtual tsn_xgmii_if xg_rx_vif[NumXg];
  virtual tsn_xgmii_if xg_tx_vif[NumXg];
  virtual tsn_gmii_if g_rx_vif[NumG];
  virtual tsn_gmii_if g_tx_vif[NumG];

  // short end words held in the transmit MAC behind the frame ahead, per port
  logic [NumLine-1:0] eof_held_behind;

  for (genvar i = 0; i < NumXg; i++) begin : g_xg
    logic rx_clk;
    logic tx_clk;
    assign eof_held_behind[i] = dut.g_xg[i].u_port.u_mm_tx.eof_held_behind;
    assign rx_clk = xg_rx_clk[i];
    assign tx_clk = xg_tx_clk[i];

    tsn_xgmii_if rx_if (.clk(rx_clk));
    tsn_xgmii_if tx_if (.clk(tx_clk));
    assign xgmii_rxd[i] = rx_if.d;
    assign xgmii_rxc[i] = rx_if.c;
    assign tx_if.d = xgmii_txd[i];
    assign tx_if.c = xgmii_txc[i];
    initial begin
      xg_rx_vif[i] = rx_if;
      xg_tx_vif[i] = tx_if;
    end
  end

  for (genvar i = 0; i < NumG; i++) begin : g_g
    logic rx_clk;
    logic tx_clk;
    assign eof_held_behind[NumXg+i] = dut.g_g[i].u_port.u_mm_tx.eof_held_behind;
    assign rx_clk = g_rx_clk[i];
    assign tx_clk = g_tx_clk[i];

    tsn_gmii_if rx_if (.clk(rx_clk));
    tsn_gmii_if tx_if (.clk(tx_clk));
    assign gmii_rxd[i] = rx_if.d;
    assign gmii_rx_dv[i] = rx_if.en;
    assign gmii_rx_er[i] = rx_if.er;
    assign tx_if.d = gmii_txd[i];
    assign tx_if.en = gmii_tx_en[i];
    assign tx_if.er = gmii_tx_er[i];
    initial begin
      g_rx_vif[i] = rx_if;
      g_tx_vif[i] = tx_if;
    end
  end

  assign host_rx_tuser = host_rx_user_t'(host_rx.tuser[$bits(host_rx_user_t)-1:0]);
  assign host_tx.tuser = 128'(host_tx_tuser);

  tsn_switch_top #(
      .Cfg(Cfg)
  ) dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .xg_rx_clk(xg_rx_clk),
      .xg_rx_rst_n(xg_rx_rst_n),
      .xgmii_rxd(xgmii_rxd),
      .xgmii_rxc(xgmii_rxc),
      .xg_tx_clk(xg_tx_clk),
      .xg_tx_rst_n(xg_tx_rst_n),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc),
      .xg_link_up(xg_link_up),
      .g_rx_clk(g_rx_clk),
      .g_rx_rst_n(g_rx_rst_n),
      .gmii_rxd(gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .g_tx_clk(g_tx_clk),
      .g_tx_rst_n(g_tx_rst_n),
      .gmii_txd(gmii_txd),
      .gmii_tx_en(gmii_tx_en),
      .gmii_tx_er(gmii_tx_er),
      .g_link_up(g_link_up),
      .host_rx_tvalid(host_rx.tvalid),
      .host_rx_tready(host_rx.tready),
      .host_rx_tdata(host_rx.tdata),
      .host_rx_tkeep(host_rx.tkeep),
      .host_rx_tlast(host_rx.tlast),
      .host_rx_tuser(host_rx_tuser),
      .host_tx_tvalid(host_tx.tvalid),
      .host_tx_tready(host_tx.tready),
      .host_tx_tdata(host_tx.tdata),
      .host_tx_tkeep(host_tx.tkeep),
      .host_tx_tlast(host_tx.tlast),
      .host_tx_tuser(host_tx_tuser),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .wdg_service(wdg_service),
      .fault_ack(fault_ack),
      .fault_line(fault_line),
      .fault_rec_valid(fault_rec_valid),
      .fault_rec_ready(1'b1),
      .fault_rec(fault_rec),
      .port_isolated(port_isolated)
  );

  // scoreboard between the monitors and the model
  class scoreboard;
    int errors;
    string first_error;
    int rx_frames[NumLine + 1];
    int rx_drops[NumLine + 1];
    int undefined_rx[NumLine + 1];
    longint rx_passed_bytes[NumLine + 1];  // frames the model passes to classification
    int tx_frames[NumLine + 1];
    int tx_errored[NumLine + 1];
    int forbidden_rx;
    int optional_rx;
    // reset windows
    realtime rx_reset_from[NumLine];
    realtime rx_reset_to[NumLine];  // 0 while in reset
    realtime core_reset_from;
    realtime core_reset_to;
    realtime core_accept_from;  // frames ending before this after a core reset are optional
    realtime err_ok_from[NumLine + 1];
    realtime err_ok_to[NumLine + 1];
    // latency
    int lat_in;
    int lat_out;
    int lat_count;
    real lat_max;
    real lat_sum;
    // utilization
    bit window_on;
    realtime window_from;
    realtime window_to;
    real wasted[NumLine];
    real egress_wire[NumLine];
    real ingress_wire[NumLine];
    // captures
    int pcap[NumLine + 1];
    int expect_fd[NumLine + 1];
    int capture_on;

    function new();
      lat_in = -1;
      lat_out = -1;
      foreach (pcap[i]) begin
        pcap[i] = -1;
        expect_fd[i] = 0;
      end
    endfunction

    function void fail(string msg);
      errors++;
      if (errors == 1) first_error = msg;
      if (errors <= 20) $display("[%0t] ERROR %s", $realtime, msg);
    endfunction

    function real byte_ps(int port);
      return port < NumXg ? 800.0 : 8000.0;
    endfunction

    function bit overlaps(realtime a0, realtime a1, realtime b0, realtime b1);
      // an interval [b0, b1] with b1 == 0 is still open
      return (b0 > 0) && (a1 >= b0) && ((b1 == 0) || (a0 <= b1));
    endfunction

    // A core reset cuts every frame that is still on the line when it is asserted and whose SFD
    // comes no later than its release (2). A frame whose SFD follows within the time the receive
    // side needs to see the release may be cut as well (1).
    function int core_cut(int port, tb_frame f);
      realtime sfd = f.t_sfd > 0 ? f.t_sfd : f.t_start;
      realtime period = port < NumXg ? real'(XgPs) : real'(GPs);
      realtime seen;
      if (core_reset_from == 0 || f.t_last < core_reset_from) return 0;
      if (core_reset_to == 0 || sfd <= core_reset_to) return 2;
      if (port >= NumLine) return 0;
      seen = core_reset_from + 3 * period;
      if (seen < core_reset_to) seen = core_reset_to;
      return sfd <= seen + 4 * 1875.0 + 3 * period ? 1 : 0;
    endfunction

    function void rx(int port, tb_frame f);
      int drop, egress, tclass, flags, id;
      // the port discards a frame with an undefined start code and counts an SMD error only
      if (port < NumLine && f.sfd != Sfd && !merge_code(f.sfd)) begin
        undefined_rx[port]++;
        return;
      end
      flags = 0;
      if (f.err || f.bad_preamble) flags |= RxfError;
      if (f.cut) flags |= RxfCut;
      if (port < NumLine && overlaps(f.t_start, f.t_last, rx_reset_from[port], rx_reset_to[port]))
        flags |= RxfForbidden;
      if (core_cut(port, f) == 2) flags |= RxfForbidden;
      else if (core_cut(port, f) == 1) flags |= RxfOptional;
      else if (core_reset_from > 0 && f.t_last < core_accept_from && f.t_last > core_reset_from)
        flags |= RxfOptional;
      if ((flags & RxfForbidden) != 0) forbidden_rx++;
      if ((flags & RxfOptional) != 0) optional_rx++;
      to_dpi(f.data);
      id = tsn_dpi_rx(port, dpi_buf, f.len(), flags, f.t_last / 1000.0, drop, egress, tclass);
      rx_frames[port]++;
      if (drop != ModelDropNone) rx_drops[port]++;
      if ((flags & RxfForbidden) == 0 &&
          (drop == ModelDropNone || drop == ModelDropFilter || drop == ModelDropAdmission))
        rx_passed_bytes[port] += f.len();
      if (port < NumLine && window_on) ingress_wire[port] += real'(f.wire_len + 20);
      if (verbose > 1)
        $display("[%0t] rx p%0d id %0d len %0d drop %0d egress %h class %0d flags %0d", $realtime,
                 port, id, f.wire_len, drop, egress, tclass, flags);
    endfunction

    function void start(int port, tb_frame f);
      real gap_start;
      real oldest;
      real nominal;
      if (!window_on || f.gap_before < 0) return;
      nominal  = port < NumXg ? 15.0 : 12.0;
      gap_start = f.t_start - real'(f.gap_before) * byte_ps(port);
      oldest = tsn_dpi_oldest_pending(port);
      if (oldest >= 0 && oldest * 1000.0 + 400000.0 < gap_start && real'(f.gap_before) > nominal)
        wasted[port] += real'(f.gap_before) - nominal;
    endfunction

    function void tx(int port, tb_frame f);
      int r, id, in_port, tclass, n;
      real t_in;
      string msg;
      if (f.err || f.no_end || f.bad_preamble) begin
        tx_errored[port]++;
        if (f.t_start >= err_ok_from[port] && f.t_start <= err_ok_to[port]) return;
        fail($sformatf("egress %s", f.describe()));
        return;
      end
      to_dpi(f.data);
      // a frame cut by a reset may end without an error mark on GMII
      if (tsn_dpi_fcs_ok(dpi_buf, f.len()) == 0 && f.t_start >= err_ok_from[port] &&
          f.t_start <= err_ok_to[port]) begin
        tx_errored[port]++;
        return;
      end
      r = tsn_dpi_tx(port, dpi_buf, f.len(), 0, f.t_last / 1000.0);
      tx_frames[port]++;
      if (port < NumLine && window_on && f.t_start >= window_from)
        egress_wire[port] += real'(f.wire_len + 20);
      if (r != MatchOk) begin
        fail($sformatf("%s at %0t", tsn_dpi_message(), $realtime));
        return;
      end
      tsn_dpi_last_match(id, in_port, tclass, t_in);
      if (verbose > 1)
        $display("[%0t] tx p%0d id %0d from p%0d class %0d len %0d", $realtime, port, id,
                 in_port, tclass, f.wire_len);
      if ((lat_in < 0 || lat_in == in_port) && (lat_out < 0 || lat_out == port) &&
          f.wire_len == 64) begin
        real l;
        l = (f.t_first - t_in * 1000.0) / 1000.0;
        lat_count++;
        lat_sum += l;
        if (l > lat_max) lat_max = l;
      end
      if (capture_on != 0 && pcap[port] >= 0) begin
        void'(tsn_dpi_pcap_write(pcap[port], dpi_buf, f.len(), f.t_start / 1000.0));
        n = tsn_dpi_expected(id, port, dpi_buf);
        $fdisplay(expect_fd[port], "%s", tsn_dpi_describe(dpi_buf, n));
      end
    endfunction
  endclass

  class probe extends frame_sink;
    scoreboard sb;
    int port;
    int kind;  // 0 receive, 1 transmit, 2 transmit start
    function new(scoreboard sb, int port, int kind);
      this.sb = sb;
      this.port = port;
      this.kind = kind;
    endfunction
    virtual function void put(tb_frame f);
      if (kind == 0) sb.rx(port, f);
      else if (kind == 1) sb.tx(port, f);
      else sb.start(port, f);
    endfunction
  endclass

  scoreboard sb;
  xgmii_driver xg_drv[NumXg];
  xgmii_monitor xg_rx_mon[NumXg];
  xgmii_monitor xg_tx_mon[NumXg];
  gmii_driver g_drv[NumG];
  gmii_monitor g_rx_mon[NumG];
  gmii_monitor g_tx_mon[NumG];
  axil_master csr;
  axis_source host_src;
  axis_sink host_sink;
  bit pause_port[NumLine];
  bit stop_traffic;
  int traffic_running;

  `include "tb_regs.svh"
  `include "tb_gate_check.svh"

  // frame helpers
  task automatic send_on(int port, bytes_t b, line_opts_t o = default_opts());
    if (port < NumXg) xg_drv[port].send(b, o);
    else g_drv[port-NumXg].send(b, o);
  endtask

  task automatic wait_port_idle(int port);
    if (port < NumXg) xg_drv[port].idle_until_empty();
    else g_drv[port-NumXg].idle_until_empty();
  endtask

  task automatic wait_ns(real ns);
    #(ns * 1000.0);
  endtask

  // wait fork would also wait for the monitors, so senders are counted instead
  int senders;

  task automatic learn_stations(int stations, int mask = (1 << NumLine) - 1);
    for (int p = 0; p < NumLine; p++) begin
      automatic int port = p;
      if (!mask[port]) continue;
      senders++;
      fork
        begin
          for (int k = 0; k < stations; k++) begin
            int n;
            n = tsn_dpi_gen_learn(port, k, dpi_buf);
            send_on(port, from_dpi(n));
          end
          wait_port_idle(port);
          senders--;
        end
      join_none
    end
    wait (senders == 0);
    wait_ns(2000);
  endtask

  // line-rate random traffic on every port of mask until stop_traffic or the end time
  task automatic traffic(int mask, realtime until_ps);
    for (int p = 0; p < NumLine; p++) begin
      automatic int port = p;
      if (!mask[port]) continue;
      fork
        begin
          traffic_running++;
          while (!stop_traffic && $realtime < until_ps) begin
            int n;
            if (pause_port[port]) begin
              @(posedge clk_core);
              continue;
            end
            n = tsn_dpi_gen_frame(port, dpi_buf);
            if (n == 0) break;
            send_on(port, from_dpi(n));
          end
          traffic_running--;
        end
      join_none
    end
  endtask

  task automatic drain(real max_ns);
    realtime limit = $realtime + max_ns * 1000.0;
    while (tsn_dpi_pending_all() > 0 && $realtime < limit) wait_ns(500);
    wait_ns(1000);
  endtask

  function automatic real utilization_xg_window(int p);
    return sb.egress_wire[p] * sb.byte_ps(p) / (sb.window_to - sb.window_from);
  endfunction

  task automatic start_window();
    for (int p = 0; p < NumLine; p++) begin
      sb.wasted[p] = 0;
      sb.egress_wire[p] = 0;
      sb.ingress_wire[p] = 0;
    end
    sb.window_from = $realtime;
    sb.window_on = 1;
  endtask

  task automatic stop_window();
    sb.window_on = 0;
    sb.window_to = $realtime;
  endtask

  // checks that every test ends with
  task automatic final_checks(bit protocol = 1);
    for (int p = 0; p <= NumLine; p++) begin
      if (p == HostPort && host_enable == 0) continue;
      if (tsn_dpi_pending(p) > 0) sb.fail(tsn_dpi_pending_report(p));
    end
    if (tsn_dpi_ambiguous() > 0)
      sb.fail($sformatf("stimulus made %0d forwarding decisions unpredictable", tsn_dpi_ambiguous()));
    if (!protocol) return;
    for (int p = 0; p < NumXg; p++) begin
      if (xg_tx_mon[p].lane_violations > 0) sb.fail($sformatf("port %0d start lane", p));
      if (xg_tx_mon[p].frames > 1 && xg_tx_mon[p].min_gap < 9)
        sb.fail($sformatf("port %0d gap of %0d bytes", p, xg_tx_mon[p].min_gap));
      if (xg_tx_mon[p].dic_violations > 0)
        sb.fail($sformatf("port %0d average gap outside the deficit idle count", p));
      if (xg_tx_mon[p].odd_chars > 0 || xg_tx_mon[p].data_outside > 0)
        sb.fail($sformatf("port %0d transmit characters between frames", p));
    end
    for (int p = 0; p < NumG; p++) begin
      if (g_tx_mon[p].frames > 1 && g_tx_mon[p].min_gap < 12)
        sb.fail($sformatf("port %0d gap of %0d bytes", NumXg + p, g_tx_mon[p].min_gap));
      if (g_tx_mon[p].preamble_violations > 0)
        sb.fail($sformatf("port %0d transmit preamble", NumXg + p));
    end
  endtask

  bit finished;

  // $finish lets the calling process run on, so a second call prints nothing
  task automatic finish(string figures = "");
    int rx_total, tx_total;
    if (finished) return;
    finished = 1;
    foreach (sb.rx_frames[i]) rx_total += sb.rx_frames[i];
    foreach (sb.tx_frames[i]) tx_total += sb.tx_frames[i];
    if (gate_check != null) gate_check.report();
    if (sb.errors == 0 && csr.errors == 0)
      $display("PASS %s seed %0d: %0d frames in, %0d out, %0.1f us simulated%s", test_name, seed,
               rx_total, tx_total, ($realtime - test_t0) / 1.0e6, figures);
    else
      $display("FAIL %s seed %0d: %0d errors, first: %s", test_name, seed, sb.errors + csr.errors,
               sb.first_error);
    for (int p = 0; p <= NumLine; p++) begin
      if (sb.pcap[p] >= 0) tsn_dpi_pcap_close(sb.pcap[p]);
      if (sb.expect_fd[p] != 0) $fclose(sb.expect_fd[p]);
    end
    $finish;
  endtask

  // bring up: resets, links, model, configuration
  task automatic bring_up();
    // resets fall after time zero, so every asynchronous reset sees its edge
    rst_core_n  = 1;
    xg_rx_rst_n = '1;
    xg_tx_rst_n = '1;
    g_rx_rst_n  = '1;
    g_tx_rst_n  = '1;
    #1;
    rst_core_n  = 0;
    xg_rx_rst_n = '0;
    xg_tx_rst_n = '0;
    g_rx_rst_n  = '0;
    g_tx_rst_n  = '0;
    xg_link_up  = '1;
    g_link_up   = '1;
    wdg_service = 0;
    fault_ack   = '0;
    csr.init();
    host_src.init();
    wait_ns(100);
    xg_rx_rst_n = '1;
    xg_tx_rst_n = '1;
    g_rx_rst_n  = '1;
    g_tx_rst_n  = '1;
    rst_core_n  = 1;
    tsn_dpi_reset();
    regs_wait_ready();
    regs_configure();
    clear_monitor_stats();
  endtask

  // what the transmitters drove before or during their reset is not checked
  function automatic void clear_monitor_stats();
    for (int p = 0; p < NumXg; p++) xg_tx_mon[p].clear_stats();
    for (int p = 0; p < NumG; p++) g_tx_mon[p].clear_stats();
  endfunction

  `include "tb_rate_defs.svh"

  // the tests are class methods because Verilator inlines module tasks into their caller, which
  // put every test into one coroutine that took gcc minutes to compile
  class test_set;
    `include "tb_tests.svh"
    `include "tb_tests_core.svh"
    `include "tb_tests_rate.svh"
    `include "tb_tests_reset.svh"
    `include "tb_tests_preempt.svh"
    `include "tb_tests_gate.svh"
    `include "tb_tests_release.svh"
    `include "tb_tests_psfp.svh"
    `include "tb_tests_frer.svh"
    `include "tb_tests_safety.svh"
    `include "tb_tests_host.svh"
    `include "tb_tests_ts.svh"
    `include "tb_tests_features.svh"
    `include "tb_tests_wire.svh"
  endclass

  test_set tests;

  // cycle watchdog
  initial begin
    wait (max_cycles > 0);
    wait (core_cycles >= max_cycles);
    $display("FAIL %s seed %0d: watchdog after %0d core cycles, %0d errors, pending %0d", test_name,
             seed, core_cycles, sb.errors, tsn_dpi_pending_all());
    $finish;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_10g";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = "build/dv";
    if ($system({"mkdir -p ", out_dir}) != 0) $display("FAIL cannot create %s", out_dir);
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("host=%d", host_enable)) host_enable = 0;
    if (!$value$plusargs("run_us=%f", run_ns)) run_ns = 0;
    else run_ns *= 1000.0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if ($test$plusargs("no_assert")) $assertoff;
    sb = new();
    rst_core_n  = 0;
    xg_rx_rst_n = '0;
    xg_tx_rst_n = '0;
    g_rx_rst_n  = '0;
    g_tx_rst_n  = '0;
    xg_link_up  = '0;
    g_link_up   = '0;
    #2;
    // The transmit monitors start after the first edge of their clock. A flop whose synchronized
    // reset is already low at time zero sees no falling edge and keeps its random initial value
    // up to that edge, where a monitor would sample it, while the reset holds it in silicon.
    for (int p = 0; p < NumXg; p++) begin
      automatic probe rxp = new(sb, p, 0);
      automatic probe txp = new(sb, p, 1);
      automatic probe stp = new(sb, p, 2);
      xg_drv[p] = new(xg_rx_vif[p]);
      xg_rx_mon[p] = new(xg_rx_vif[p], p, rxp);
      xg_tx_mon[p] = new(xg_tx_vif[p], p, txp);
      xg_tx_mon[p].start_sink = stp;
      xg_tx_mon[p].skip_first_edge = 1;
    end
    for (int p = 0; p < NumG; p++) begin
      automatic probe rxp = new(sb, NumXg + p, 0);
      automatic probe txp = new(sb, NumXg + p, 1);
      automatic probe stp = new(sb, NumXg + p, 2);
      g_drv[p] = new(g_rx_vif[p]);
      g_rx_mon[p] = new(g_rx_vif[p], NumXg + p, rxp);
      g_tx_mon[p] = new(g_tx_vif[p], NumXg + p, txp);
      g_tx_mon[p].start_sink = stp;
      g_tx_mon[p].skip_first_edge = 1;
    end
    gate_check_attach();
    begin
      automatic probe hp = new(sb, HostPort, 1);
      csr = new(axil);
      host_src = new(host_rx);
      host_sink = new(host_tx, HostPort, hp);
    end
    for (int p = 0; p < NumXg; p++) begin
      automatic int i = p;
      fork
        xg_drv[i].run();
        xg_rx_mon[i].run();
        xg_tx_mon[i].run();
      join_none
    end
    for (int p = 0; p < NumG; p++) begin
      automatic int i = p;
      fork
        g_drv[i].run();
        g_rx_mon[i].run();
        g_tx_mon[i].run();
      join_none
    end
    // the host sink runs every core cycle, so it is started only with the host port
    if (host_enable != 0) begin
      fork
        host_sink.run();
      join_none
    end else begin
      host_tx.tready = 1'b1;
    end
    tsn_dpi_gen_init(seed, PatUniform, 4, 64, 1522);
    $display("%s seed %0d, %0d cells, clock phases from the seed", test_name, seed, Cfg.num_cells);
    bring_up();

    // tests of a plan share this bring-up, each in its own copy of the simulator
    if ($value$plusargs("plan=%s", plan)) begin
      test_name = tsn_tb_fork_plan(plan, {plan, ".results"});
      if (test_name != "") begin
        out_dir = tsn_tb_fork_out();
        if ($system({"mkdir -p ", out_dir}) != 0) $display("FAIL cannot create %s", out_dir);
        $display("%s seed %0d, from the bring-up shared at %0t", test_name, seed, $realtime);
      end
    end

    if (test_name != "") begin
      test_t0 = $realtime;
      tests = new();
      tests.run_feature_test(test_name);
      finish();
    end else begin
      $finish;
    end
  end

endmodule
