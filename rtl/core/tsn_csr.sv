module tsn_csr #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NumTblPorts = tsn_pkg::NumTblPorts
) (
    input  logic                                  clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                  rst_n,
    // verilator lint_on SYNCASYNCNET
    // AXI4-Lite slave
    input  logic                                  s_axil_awvalid,
    output logic                                  s_axil_awready,
    input  logic                [           15:0] s_axil_awaddr,
    input  logic                                  s_axil_wvalid,
    output logic                                  s_axil_wready,
    input  logic                [           31:0] s_axil_wdata,
    input  logic                [            3:0] s_axil_wstrb,
    output logic                                  s_axil_bvalid,
    input  logic                                  s_axil_bready,
    output logic                [            1:0] s_axil_bresp,
    input  logic                                  s_axil_arvalid,
    output logic                                  s_axil_arready,
    input  logic                [           15:0] s_axil_araddr,
    output logic                                  s_axil_rvalid,
    input  logic                                  s_axil_rready,
    output logic                [           31:0] s_axil_rdata,
    output logic                [            1:0] s_axil_rresp,
    // configuration and table ports
    output tsn_pkg::csr_cfg_t                     csr_cfg,
    output tsn_pkg::tbl_req_t   [NumTblPorts-1:0] tbl_req,
    input  tsn_pkg::tbl_rsp_t   [NumTblPorts-1:0] tbl_rsp,
    input  logic                                  init_done,
    output tsn_pkg::fault_t                       fault,
    input  tsn_pkg::scrub_req_t                   scrub_req,
    output tsn_pkg::scrub_rsp_t                   scrub_rsp
);

  localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg);
  localparam int unsigned NumRegs = 10 + NumPorts;
  localparam int unsigned PortSelW = $clog2(NumTblPorts);
  localparam int unsigned DataWords = 4;

  // fixed registers
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrNumCells = 16'h0010;
  localparam logic [15:0] AddrNumCopies = 16'h0014;
  localparam logic [15:0] AddrTblAddr = 16'h0800;
  localparam logic [15:0] AddrTblCmd = 16'h0804;
  localparam logic [15:0] AddrTblData = 16'h0810;

  localparam logic [31:0] IdValue = 32'h5453_4E00;
  localparam logic [31:0] VersionValue = {8'd1, 8'd0, 8'(tsn_pkg::line_ports(Cfg)), 8'(Cfg.num_xg)};

  // a table command fails when no response arrives within this many cycles of the request
  localparam int unsigned TimeoutCycles = 1024;
  localparam int unsigned TimerW = $clog2(TimeoutCycles) + 1;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef enum logic [2:0] {
    WrIdle = 3'd0,
    WrHaveAddr = 3'd1,
    WrHaveData = 3'd2,
    WrExec = 3'd3,
    WrResp = 3'd4
  } wr_state_e;

  typedef enum logic [2:0] {
    RdIdle   = 3'd0,
    RdHold   = 3'd1,
    RdSettle = 3'd2,
    RdFetch  = 3'd3,
    RdResp   = 3'd4
  } rd_state_e;

  typedef enum logic {
    TblIdle = 1'b0,
    TblWait = 1'b1
  } tbl_state_e;

  typedef struct packed {
    logic active;
    wr_state_e wr;
    rd_state_e rd;
    tbl_state_e tbl;
  } fsm_t;

  localparam fsm_t FsmReset = '{active: 1'b0, wr: WrIdle, rd: RdIdle, tbl: TblIdle};

  fsm_t fsm_q;
  fsm_t fsm_d;
  logic [2:0] fsm_mismatch;

  logic aw_done;
  logic w_done;
  logic ar_done;

  // verilator lint_off UNUSEDSIGNAL
  // accesses are word wide, so the two low address bits are ignored
  logic [15:0] wr_addr_q;
  logic [15:0] rd_addr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] wr_data_q;
  logic [3:0] wr_strb_q;
  logic [31:0] byte_mask;
  logic exec;
  logic fetch;

  // configuration registers
  logic reg_wr_hit;
  logic reg_rd_hit;
  logic [31:0] reg_rd_data;
  logic [NumRegs-1:0] reg_corrected;
  logic [NumRegs-1:0] reg_uncorrectable;
  logic [NumRegs-1:0][15:0] reg_addr;

  // table window
  logic [31:0] tbl_addr_q;
  logic [DataWords-1:0][31:0] tbl_data_q;
  logic tbl_write_q;
  logic tbl_done_q;
  logic tbl_error_q;
  logic tbl_timeout_q;
  logic [NumTblPorts-1:0] stale_q;
  logic [TimerW-1:0] timer_q;
  logic [PortSelW-1:0] tbl_port;
  logic tbl_port_ok;
  logic tbl_cmd_hit;
  logic tbl_start;
  logic tbl_refuse;
  logic tbl_busy;
  tsn_pkg::tbl_rsp_t port_rsp;
  logic tbl_finish;
  logic tbl_expire;
  logic [NumTblPorts-1:0] req_valid_q;
  logic req_write_q;
  logic [3:0] req_sel_q;
  logic [15:0] req_index_q;
  logic [127:0] req_wdata_q;

  logic wr_window_hit;
  logic wr_ok;
  logic [1:0] bresp_q;
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;
  logic [31:0] fetch_data;
  logic fetch_ok;

  // faults
  logic [2:0] tmr_pend_q;
  logic timeout_pend_q;
  logic [PortSelW-1:0] timeout_port_q;
  logic [NumRegs-1:0] corr_pend_q;
  logic [NumRegs-1:0] unc_pend_q;
  tsn_pkg::fault_t fault_d;
  logic [2:0] tmr_take;
  logic timeout_take;
  logic [NumRegs-1:0] corr_take;
  logic [NumRegs-1:0] unc_take;

  // triplicated access state
  tsn_csr_tmr #(
      .Width     ($bits(fsm_t)),
      .ResetValue(FsmReset)
  ) u_fsm (
      .clk     (clk),
      .rst_n   (rst_n),
      .state_d (fsm_d),
      .state_q (fsm_q),
      .mismatch(fsm_mismatch)
  );

  assign s_axil_awready = fsm_q.active && (fsm_q.wr == WrIdle || fsm_q.wr == WrHaveData);
  assign s_axil_wready = fsm_q.active && (fsm_q.wr == WrIdle || fsm_q.wr == WrHaveAddr);
  assign s_axil_arready = fsm_q.active && fsm_q.rd == RdIdle;
  assign s_axil_bvalid = fsm_q.wr == WrResp;
  assign s_axil_rvalid = fsm_q.rd == RdResp;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

  assign aw_done = s_axil_awvalid && s_axil_awready;
  assign w_done = s_axil_wvalid && s_axil_wready;
  assign ar_done = s_axil_arvalid && s_axil_arready;
  assign exec = fsm_q.wr == WrExec;
  assign fetch = fsm_q.rd == RdFetch;

  always_comb begin
    fsm_d = fsm_q;
    fsm_d.active = 1'b1;

    unique case (fsm_q.wr)
      WrIdle: begin
        if (aw_done && w_done) begin
          fsm_d.wr = WrExec;
        end else if (aw_done) begin
          fsm_d.wr = WrHaveAddr;
        end else if (w_done) begin
          fsm_d.wr = WrHaveData;
        end
      end
      WrHaveAddr: begin
        if (w_done) begin
          fsm_d.wr = WrExec;
        end
      end
      WrHaveData: begin
        if (aw_done) begin
          fsm_d.wr = WrExec;
        end
      end
      WrExec: begin
        fsm_d.wr = WrResp;
      end
      WrResp: begin
        if (s_axil_bready) begin
          fsm_d.wr = WrIdle;
        end
      end
      default: begin
        fsm_d.wr = WrIdle;
      end
    endcase

    unique case (fsm_q.rd)
      RdIdle: begin
        if (ar_done) begin
          fsm_d.rd = RdHold;
        end
      end
      RdHold: begin
        fsm_d.rd = RdSettle;
      end
      RdSettle: begin
        fsm_d.rd = RdFetch;
      end
      RdFetch: begin
        fsm_d.rd = RdResp;
      end
      RdResp: begin
        if (s_axil_rready) begin
          fsm_d.rd = RdIdle;
        end
      end
      default: begin
        fsm_d.rd = RdIdle;
      end
    endcase

    if (fsm_q.tbl == TblIdle) begin
      if (tbl_start) begin
        fsm_d.tbl = TblWait;
      end
    end else if (tbl_finish || tbl_expire) begin
      fsm_d.tbl = TblIdle;
    end
  end

  // channel registers
  always_ff @(posedge clk) begin
    if (aw_done) begin
      wr_addr_q <= s_axil_awaddr;
    end
    if (w_done) begin
      wr_data_q <= s_axil_wdata;
      wr_strb_q <= s_axil_wstrb;
    end
    if (ar_done) begin
      rd_addr_q <= s_axil_araddr;
    end
  end

  assign byte_mask = {{8{wr_strb_q[3]}}, {8{wr_strb_q[2]}}, {8{wr_strb_q[1]}}, {8{wr_strb_q[0]}}};

  tsn_csr_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (exec),
      .wr_word      (wr_addr_q[15:2]),
      .wr_data      (wr_data_q),
      .wr_strb      (wr_strb_q),
      .wr_hit       (reg_wr_hit),
      .rd_word      (rd_addr_q[15:2]),
      .rd_hit       (reg_rd_hit),
      .rd_data      (reg_rd_data),
      .csr_cfg      (csr_cfg),
      .corrected    (reg_corrected),
      .uncorrectable(reg_uncorrectable),
      .reg_addr     (reg_addr),
      .scrub_req    (scrub_req),
      .scrub_rsp    (scrub_rsp)
  );

  // table window
  assign tbl_busy = fsm_q.tbl == TblWait;
  assign tbl_port = tbl_addr_q[24+:PortSelW];
  if (NumTblPorts >= 16) begin : g_all_ports
    assign tbl_port_ok = 1'b1;
  end else begin : g_some_ports
    assign tbl_port_ok = tbl_addr_q[27:24] < 4'(NumTblPorts);
  end
  assign tbl_cmd_hit = exec && wr_addr_q[15:2] == AddrTblCmd[15:2];
  assign tbl_refuse = tbl_busy || !init_done || !tbl_port_ok || stale_q[tbl_port];
  assign tbl_start = tbl_cmd_hit && wr_strb_q[0] && wr_data_q[0] && !tbl_refuse;
  assign port_rsp = tbl_rsp[tbl_port];
  assign tbl_finish = tbl_busy && port_rsp.valid;
  assign tbl_expire = tbl_busy && !port_rsp.valid && timer_q == TimerW'(TimeoutCycles);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_addr_q    <= '0;
      tbl_data_q    <= '0;
      tbl_write_q   <= 1'b0;
      tbl_done_q    <= 1'b0;
      tbl_error_q   <= 1'b0;
      tbl_timeout_q <= 1'b0;
      stale_q       <= '0;
      timer_q       <= '0;
    end else begin
      if (exec && !tbl_busy && wr_addr_q[15:2] == AddrTblAddr[15:2]) begin
        tbl_addr_q <= ((tbl_addr_q & ~byte_mask) | (wr_data_q & byte_mask)) & 32'h0F0F_FFFF;
      end
      for (int unsigned word = 0; word < DataWords; word++) begin
        if (exec && !tbl_busy && wr_addr_q[15:2] == 14'(AddrTblData[15:2] + word)) begin
          tbl_data_q[word] <= (tbl_data_q[word] & ~byte_mask) | (wr_data_q & byte_mask);
        end
      end

      if (tbl_start) begin
        tbl_write_q   <= wr_data_q[1];
        tbl_done_q    <= 1'b0;
        tbl_error_q   <= 1'b0;
        tbl_timeout_q <= 1'b0;
        timer_q       <= '0;
      end else if (tbl_finish) begin
        tbl_done_q  <= 1'b1;
        tbl_error_q <= port_rsp.error;
        if (!tbl_write_q && !port_rsp.error) begin
          tbl_data_q <= port_rsp.rdata;
        end
      end else if (tbl_expire) begin
        tbl_done_q    <= 1'b1;
        tbl_error_q   <= 1'b1;
        tbl_timeout_q <= 1'b1;
      end else if (tbl_busy) begin
        timer_q <= timer_q + 1'b1;
      end

      // A port that timed out stays refused until its late response arrives, so that the
      // late response is never taken for the answer to a later command.
      for (int unsigned port = 0; port < NumTblPorts; port++) begin
        if (tbl_expire && tbl_port == PortSelW'(port)) begin
          stale_q[port] <= 1'b1;
        end else if (tbl_rsp[port].valid) begin
          stale_q[port] <= 1'b0;
        end
      end
    end
  end

  // request, one cycle per command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumTblPorts; port++) begin
        req_valid_q[port] <= tbl_start && tbl_port == PortSelW'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_start) begin
      req_write_q <= wr_data_q[1];
      req_sel_q   <= tbl_addr_q[19:16];
      req_index_q <= tbl_addr_q[15:0];
      req_wdata_q <= tbl_data_q;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumTblPorts; port++) begin
      tbl_req[port].valid = req_valid_q[port];
      tbl_req[port].write = req_write_q;
      tbl_req[port].table_sel = req_sel_q;
      tbl_req[port].index = req_index_q;
      tbl_req[port].wdata = req_wdata_q;
    end
  end

  // write response
  assign wr_window_hit = (wr_addr_q[15:2] == AddrTblAddr[15:2] && !tbl_busy) ||
      (wr_addr_q[15:4] == AddrTblData[15:4] && !tbl_busy) ||
      (wr_addr_q[15:2] == AddrTblCmd[15:2] && !(wr_strb_q[0] && wr_data_q[0] && tbl_refuse));
  assign wr_ok = reg_wr_hit || wr_window_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_q <= RespOkay;
    end else if (exec) begin
      bresp_q <= wr_ok ? RespOkay : RespSlvErr;
    end
  end

  // read data
  always_comb begin
    fetch_ok   = 1'b1;
    fetch_data = '0;
    if (reg_rd_hit) begin
      fetch_data = reg_rd_data;
    end else if (rd_addr_q[15:4] == AddrTblData[15:4]) begin
      if (tbl_busy || tbl_error_q) begin
        fetch_ok = 1'b0;
      end else begin
        fetch_data = tbl_data_q[rd_addr_q[3:2]];
      end
    end else begin
      unique case (rd_addr_q[15:2])
        AddrId[15:2]: fetch_data = IdValue;
        AddrVersion[15:2]: fetch_data = VersionValue;
        AddrStatus[15:2]: fetch_data = {31'd0, init_done};
        AddrNumCells[15:2]: fetch_data = 32'(Cfg.num_cells);
        AddrNumCopies[15:2]: fetch_data = 32'(Cfg.num_copies);
        AddrTblAddr[15:2]: fetch_data = tbl_addr_q;
        AddrTblCmd[15:2]: begin
          fetch_data = {
            16'(stale_q),
            7'd0,
            init_done,
            3'd0,
            tbl_write_q,
            tbl_timeout_q,
            tbl_error_q,
            tbl_done_q,
            tbl_busy
          };
        end
        default: fetch_ok = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      rresp_q <= RespOkay;
    end else if (fetch) begin
      rdata_q <= fetch_data;
      rresp_q <= fetch_ok ? RespOkay : RespSlvErr;
    end
  end

  // Faults wait in pending flags and leave one per cycle: uncorrectable first, then timing,
  // then voter disagreements, then corrected codewords.
  always_comb begin
    fault_d = '0;
    tmr_take = '0;
    timeout_take = 1'b0;
    corr_take = '0;
    unc_take = '0;
    fault_d.unit = tsn_pkg::UnitCsr;
    for (int unsigned i = NumRegs; i > 0; i--) begin
      if (corr_pend_q[i-1]) begin
        fault_d.valid = 1'b1;
        fault_d.fault_class = tsn_pkg::FaultCorrected;
        fault_d.index = reg_addr[i-1];
        corr_take = '0;
        corr_take[i-1] = 1'b1;
      end
    end
    for (int unsigned i = 3; i > 0; i--) begin
      if (tmr_pend_q[i-1]) begin
        fault_d.valid = 1'b1;
        fault_d.fault_class = tsn_pkg::FaultCorrected;
        fault_d.index = 16'hFFF0 + 16'(i - 1);
        corr_take = '0;
        tmr_take = '0;
        tmr_take[i-1] = 1'b1;
      end
    end
    if (timeout_pend_q) begin
      fault_d.valid = 1'b1;
      fault_d.fault_class = tsn_pkg::FaultTiming;
      fault_d.index = 16'(timeout_port_q);
      corr_take = '0;
      tmr_take = '0;
      timeout_take = 1'b1;
    end
    for (int unsigned i = NumRegs; i > 0; i--) begin
      if (unc_pend_q[i-1]) begin
        fault_d.valid = 1'b1;
        fault_d.fault_class = tsn_pkg::FaultUncorrectable;
        fault_d.index = reg_addr[i-1];
        corr_take = '0;
        tmr_take = '0;
        timeout_take = 1'b0;
        unc_take = '0;
        unc_take[i-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_pend_q     <= '0;
      timeout_pend_q <= 1'b0;
      timeout_port_q <= '0;
      corr_pend_q    <= '0;
      unc_pend_q     <= '0;
      fault          <= '0;
    end else begin
      tmr_pend_q  <= (tmr_pend_q & ~tmr_take) | fsm_mismatch;
      corr_pend_q <= (corr_pend_q & ~corr_take) | reg_corrected;
      unc_pend_q  <= (unc_pend_q & ~unc_take) | reg_uncorrectable;
      if (tbl_expire) begin
        timeout_pend_q <= 1'b1;
        timeout_port_q <= tbl_port;
      end else if (timeout_take) begin
        timeout_pend_q <= 1'b0;
      end
      fault <= fault_d;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> $stable(
      s_axil_bresp
  ) && s_axil_bvalid);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> $stable(
      {s_axil_rdata, s_axil_rresp}
  ) && s_axil_rvalid);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid_q));
  assert property (@(posedge clk) disable iff (!rst_n) |req_valid_q |-> tbl_busy);
  assert property (@(posedge clk) disable iff (!rst_n) |req_valid_q |=> !(|req_valid_q));
  assert property (@(posedge clk) disable iff (!rst_n) tbl_busy |-> timer_q <= TimerW'(
                   TimeoutCycles));
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_q.active |-> !s_axil_awready &&
                   !s_axil_wready && !s_axil_arready);

endmodule
