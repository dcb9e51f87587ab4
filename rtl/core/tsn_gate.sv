module tsn_gate
  import tsn_gate_pkg::*;
#(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg)
) (
    input  logic                                                         clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                                         rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // only the increment fields of the configuration are used here
    input  tsn_pkg::csr_cfg_t                                            csr_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL
    // the nanosecond field stays below 2^30
    input  logic                [ tsn_pkg::PtpW-1:0]                     ptp_now,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                         step_announce,
    // port gates
    output logic                [            NP-1:0][7:0]                gate_open,
    output logic                [            NP-1:0][7:0]                gate_next,
    output logic                [            NP-1:0]                     gate_hold,
    output logic                [            NP-1:0][7:0][GateLeftW-1:0] gate_left,
    output logic                [            NP-1:0][7:0][GateLeftW-1:0] gate_until_open,
    output gate_window_t        [            NP-1:0]                     gate_window,
    // stream gates
    output logic                [NumStreamGates-1:0]                     stream_gate_open,
    output logic                [NumStreamGates-1:0][3:0]                stream_gate_ipv,
    input  req_t                                                         tbl_req,
    output rsp_t                                                         tbl_rsp,
    output tsn_pkg::fault_t     [tsn_pkg::NumGateReports-1:0]            fault,
    output logic                                                         init_done,
    input  tsn_pkg::scrub_req_t                                          scrub_req,
    output tsn_pkg::scrub_rsp_t                                          scrub_rsp
);

  localparam int unsigned NumLists = NP + NumStreamGates;
  localparam int unsigned ListW = $clog2(NumLists);
  localparam int unsigned AddrW = $clog2(PortEntries) + 1;
  localparam int unsigned NumXg = Cfg.num_xg;
  localparam int unsigned NumLine = tsn_pkg::line_ports(Cfg);
  localparam int unsigned InjectLsb = 126;
  localparam int unsigned PortIdxW = $clog2(NP);

  // The port lists run ahead of the PTP time by more than the gate synchronizer and output
  // pipeline of the transmit MAC (27 ns at 10G, 40 ns at 1G), so that its start check sees the
  // state at the MII, and by less than a permit sent at an open takes to the MII (about 57 and
  // 76 ns).
  localparam logic [31:0] LeadXgNs = 32'd44;
  localparam logic [31:0] LeadGNs = 32'd60;

  // ptp_now to the gate outputs, in core cycles
  localparam int unsigned PipeCycles = 4;
  localparam int unsigned StepSettle = 8;

  // table selects
  localparam logic [3:0] SelAdminEntry = 4'd0;
  localparam logic [3:0] SelOperEntry = 4'd1;
  localparam logic [3:0] SelAdminBase = 4'd2;
  localparam logic [3:0] SelAdminCycle = 4'd3;
  localparam logic [3:0] SelSwap = 4'd4;
  localparam logic [3:0] SelOperBase = 4'd5;
  localparam logic [3:0] SelOperCycle = 4'd6;
  localparam logic [3:0] SelWindow = 4'd7;

  typedef enum logic [1:0] {
    LeadXg,
    LeadG,
    LeadNone
  } lead_e;

  function automatic lead_e list_lead(input int unsigned l);
    if (l < NumXg) return LeadXg;
    if (l < NumLine) return LeadG;
    return LeadNone;
  endfunction

  function automatic int unsigned list_entries(input int unsigned l);
    return (l < NP) ? PortEntries : StreamEntries;
  endfunction

  // time with lead
  logic [39:0] incr_scaled;
  logic [31:0] comp_q;
  gtime_sum_t [2:0] lead_sum_q;
  gtime_t [2:0] lead_now_q;
  gtime_sum_t [2:0] resume_sum_q;
  gtime_t [2:0] resume_q;
  gtime_t ptp_time;

  assign ptp_time.sec = ptp_now[tsn_pkg::PtpW-1:32];
  assign ptp_time.ns  = ptp_now[NsW-1:0];
  assign incr_scaled  = 40'({csr_cfg.time_incr_ns, csr_cfg.time_incr_frac}) * 40'(PipeCycles);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_q       <= '0;
      lead_sum_q   <= '0;
      lead_now_q   <= '0;
      resume_sum_q <= '0;
    end else begin
      comp_q <= 32'(incr_scaled[39:32]) + 32'(incr_scaled[31:0] != '0);
      lead_sum_q[LeadXg] <= time_add_start(ptp_time, comp_q + LeadXgNs);
      lead_sum_q[LeadG] <= time_add_start(ptp_time, comp_q + LeadGNs);
      lead_sum_q[LeadNone] <= time_add_start(ptp_time, comp_q);
      for (int i = 0; i < 3; i++) begin
        lead_now_q[i]   <= time_add_finish(lead_sum_q[i]);
        resume_sum_q[i] <= time_add_start(lead_now_q[i], LookaheadNs);
      end
    end
  end

  // step: freeze now, resume one lookahead after the new time has settled
  logic [3:0] settle_q;
  logic arith_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
      resume_q <= '0;
    end else begin
      if (step_announce) begin
        settle_q <= 4'(StepSettle);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 4'd1;
      end
      if (settle_q == 4'd2) begin
        for (int i = 0; i < 3; i++) begin
          resume_q[i] <= time_add_finish(resume_sum_q[i]);
        end
      end
    end
  end

  assign arith_hold = settle_q != '0;

  // table request register
  logic req_valid_q;
  logic req_write_q;
  logic [3:0] req_sel_q;
  logic [15:0] req_index_q;
  // verilator lint_off UNUSEDSIGNAL
  // write data bits above the fields and below the inject field are ignored
  logic [127:0] req_wdata_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [ListW-1:0] req_list;
  logic [7:0] req_entry;
  logic req_list_ok;
  logic req_entry_ok;
  logic [IntervalW-1:0] req_interval;
  logic [1:0] req_op;
  logic req_entry_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= tbl_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req.valid) begin
      req_write_q <= tbl_req.write;
      req_sel_q   <= tbl_req.table_sel;
      req_index_q <= tbl_req.index;
      req_wdata_q <= tbl_req.wdata;
    end
  end

  assign req_list = ListW'(req_index_q[14:8]);
  assign req_entry = req_index_q[7:0];
  assign req_list_ok = req_index_q[15] == 1'b0 && 32'(req_index_q[14:8]) < NumLists;
  assign req_entry_ok = 32'(req_entry) < ((32'(req_index_q[14:8]) < NP) ? PortEntries :
      StreamEntries);
  assign req_interval = req_wdata_q[IntervalW-1:0];
  assign req_op = req_wdata_q[IntervalW+9:IntervalW+8];
  assign req_entry_valid = req_interval >= MinIntervalNs && req_interval <= MaxIntervalNs &&
      req_op != 2'd3;

  // cores and rams
  list_param_t [NumLists-1:0] admin_q;
  logic [NumLists-1:0] swap_req;
  list_view_t [NumLists-1:0] view_a;
  list_view_t [NumLists-1:0] view_b;
  logic [NumLists-1:0] rd_req_a;
  logic [NumLists-1:0] rd_req_b;
  logic [NumLists-1:0][AddrW-1:0] rd_addr_a;
  logic [NumLists-1:0][AddrW-1:0] rd_addr_b;
  gate_entry_t [NumLists-1:0] rd_data;
  gate_entry_t [NumLists-1:0] rd_data_b1_q;
  gate_entry_t [NumLists-1:0] rd_data_b2_q;
  logic [NumLists-1:0] bank_a;
  logic [NumLists-1:0] bank_b;
  gtime_t [NumLists-1:0] change_time;
  // verilator lint_off UNUSEDSIGNAL
  // copy B is checked through its views and reads only
  gtime_t [NumLists-1:0] change_time_b;
  logic [NumLists-1:0][7:0] change_errors_b;
  list_param_t [NumLists-1:0] oper_param_b;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumLists-1:0][7:0] change_errors;
  list_param_t [NumLists-1:0] oper_param;
  gtime_t [NumLists-1:0] now_a;
  gtime_t [NumLists-1:0] now_b;
  gtime_t [NumLists-1:0] resume_a;
  gtime_t [NumLists-1:0] resume_b;
  logic [NumLists-1:0] ram_single;
  logic [NumLists-1:0] ram_double;
  logic [NumLists-1:0] ram_rd_valid;

  // copy B sees every input two cycles late
  gtime_t [1:0][2:0] lead_now_d_q;
  gtime_t [1:0][2:0] resume_d_q;
  logic [1:0] step_d_q;
  logic [1:0] hold_d_q;
  logic [1:0][NumLists-1:0] swap_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_now_d_q <= '0;
      resume_d_q   <= '0;
      step_d_q     <= '0;
      hold_d_q     <= '0;
      swap_d_q     <= '0;
    end else begin
      lead_now_d_q <= {lead_now_d_q[0], lead_now_q};
      resume_d_q   <= {resume_d_q[0], resume_q};
      step_d_q     <= {step_d_q[0], step_announce};
      hold_d_q     <= {hold_d_q[0], arith_hold};
      swap_d_q     <= {swap_d_q[0], swap_req};
    end
  end

  always_ff @(posedge clk) begin
    rd_data_b1_q <= rd_data;
    rd_data_b2_q <= rd_data_b1_q;
  end

  for (genvar l = 0; l < NumLists; l++) begin : g_time
    assign now_a[l]    = lead_now_q[list_lead(l)];
    assign resume_a[l] = resume_q[list_lead(l)];
    assign now_b[l]    = lead_now_d_q[1][list_lead(l)];
    assign resume_b[l] = resume_d_q[1][list_lead(l)];
  end

  tsn_gate_core #(
      .NumPortLists  (NP),
      .NumStreamLists(NumStreamGates)
  ) u_core_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_a),
      .step         (step_announce),
      .arith_hold   (arith_hold),
      .resume_time  (resume_a),
      .admin        (admin_q),
      .swap_req     (swap_req),
      .rd_req       (rd_req_a),
      .rd_addr      (rd_addr_a),
      .rd_data      (rd_data),
      .bank         (bank_a),
      .change_time  (change_time),
      .change_errors(change_errors),
      .oper_param   (oper_param),
      .view         (view_a)
  );

  tsn_gate_core #(
      .NumPortLists  (NP),
      .NumStreamLists(NumStreamGates)
  ) u_core_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_b),
      .step         (step_d_q[1]),
      .arith_hold   (hold_d_q[1]),
      .resume_time  (resume_b),
      .admin        (admin_q),
      .swap_req     (swap_d_q[1]),
      .rd_req       (rd_req_b),
      .rd_addr      (rd_addr_b),
      .rd_data      (rd_data_b2_q),
      .bank         (bank_b),
      .change_time  (change_time_b),
      .change_errors(change_errors_b),
      .oper_param   (oper_param_b),
      .view         (view_b)
  );

  // table side of the rams
  typedef enum logic [1:0] {
    TblIdle,
    TblSlot,
    TblWait,
    TblData
  } tbl_state_e;

  tbl_state_e tbl_state_q;
  logic [AddrW:0] init_addr_q;
  logic init_busy;
  logic tbl_read_go;
  logic entry_write;
  logic [ListW-1:0] read_list_q;
  logic read_bank_q;
  logic [7:0] read_entry_q;

  assign init_busy = !init_addr_q[AddrW];
  assign init_done = !init_busy;
  assign tbl_read_go = tbl_state_q == TblSlot && !rd_req_a[read_list_q];
  assign entry_write = req_valid_q && req_write_q && req_sel_q == SelAdminEntry && req_list_ok &&
      req_entry_ok && !view_a[req_list].pending && req_entry_valid && !init_busy;

  // scrub of one word, in a read slot the list and the table access leave free
  logic [NumLists-1:0] list_read;
  logic scrub_read;
  logic [ListW-1:0] scrub_read_list;
  logic [AddrW-1:0] scrub_read_addr;
  logic scrub_fix;
  logic [ListW-1:0] scrub_fix_list;
  logic [AddrW-1:0] scrub_fix_addr;
  gate_entry_t scrub_fix_data;
  logic [AddrW-1:0] entry_addr;

  assign entry_addr = {!bank_a[req_list], req_entry};

  // walks of committed port lists, in read slots the lists and table reads leave free
  logic [NP-1:0] walk_busy;
  logic walk_read;
  logic [ListW-1:0] walk_read_list;
  logic [AddrW-1:0] walk_read_addr;
  walk_result_t [NP-1:0] walk_oper;
  walk_result_t [NP-1:0] walk_admin;
  logic [NP-1:0] walk_swapping;
  logic [NP-1:0] list_pending;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      walk_busy[p] = rd_req_a[p] || (tbl_read_go && read_list_q == ListW'(p));
      list_pending[p] = view_a[p].pending;
    end
  end

  tsn_gate_walk #(
      .NumPortLists(NP),
      .NumLists    (NumLists)
  ) u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .admin       (admin_q),
      .swap_req    (swap_req),
      .bank        (bank_a),
      .pending     (list_pending),
      .read_busy   (walk_busy),
      .read_valid  (walk_read),
      .read_list   (walk_read_list),
      .read_addr   (walk_read_addr),
      .rd_data     (rd_data),
      .rd_double   (ram_double),
      .oper        (walk_oper),
      .admin_result(walk_admin),
      .swapping    (walk_swapping)
  );

  always_comb begin
    list_read = rd_req_a;
    if (tbl_read_go) begin
      list_read[read_list_q] = 1'b1;
    end
    if (walk_read) begin
      list_read[walk_read_list] = 1'b1;
    end
  end

  tsn_gate_scrub #(
      .NumPortLists(NP)
  ) u_scrub (
      .clk        (clk),
      .rst_n      (rst_n),
      .scrub_req  (scrub_req),
      .scrub_rsp  (scrub_rsp),
      .init_busy  (init_busy),
      .list_read  (list_read),
      .write_valid(entry_write),
      .write_list (req_list),
      .write_addr (entry_addr),
      .rd_data    (rd_data),
      .rd_single  (ram_single),
      .rd_double  (ram_double),
      .read_valid (scrub_read),
      .read_list  (scrub_read_list),
      .read_addr  (scrub_read_addr),
      .fix_valid  (scrub_fix),
      .fix_list   (scrub_fix_list),
      .fix_addr   (scrub_fix_addr),
      .fix_data   (scrub_fix_data)
  );

  for (genvar l = 0; l < NumLists; l++) begin : g_ram
    localparam int unsigned Entries = list_entries(l);
    localparam int unsigned RamAddrW = $clog2(Entries) + 1;

    logic we;
    logic [RamAddrW-1:0] waddr;
    logic [EntryW-1:0] wdata;
    logic re;
    logic [RamAddrW-1:0] raddr;
    logic [EntryW-1:0] rdata;

    always_comb begin
      we    = 1'b0;
      waddr = RamAddrW'(init_addr_q);
      wdata = '0;
      if (init_busy) begin
        we = 32'(init_addr_q) < 2 * Entries;
      end else if (entry_write && req_list == ListW'(l)) begin
        we    = 1'b1;
        waddr = {!bank_a[l], req_entry[RamAddrW-2:0]};
        wdata = req_wdata_q[EntryW-1:0];
      end else if (scrub_fix && scrub_fix_list == ListW'(l)) begin
        we    = 1'b1;
        waddr = RamAddrW'(scrub_fix_addr);
        wdata = scrub_fix_data;
      end
    end

    assign re = rd_req_a[l] || (tbl_read_go && read_list_q == ListW'(l)) ||
        (walk_read && walk_read_list == ListW'(l)) || (scrub_read && scrub_read_list == ListW'(l));
    always_comb begin
      if (rd_req_a[l]) begin
        raddr = RamAddrW'(rd_addr_a[l]);
      end else if (tbl_read_go && read_list_q == ListW'(l)) begin
        raddr = {read_bank_q, read_entry_q[RamAddrW-2:0]};
      end else if (walk_read && walk_read_list == ListW'(l)) begin
        raddr = RamAddrW'(walk_read_addr);
      end else begin
        raddr = RamAddrW'(scrub_read_addr);
      end
    end

    tsn_ram_1r1w #(
        .Depth(2 * Entries),
        .Width(EntryW)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .we        (we),
        .waddr     (waddr),
        .wdata     (wdata),
        .inject    (entry_write && req_list == ListW'(l) ? req_wdata_q[InjectLsb+:2] : 2'b00),
        .re        (re),
        .raddr     (raddr),
        .rd_valid  (ram_rd_valid[l]),
        .rdata     (rdata),
        .err_single(ram_single[l]),
        .err_double(ram_double[l])
    );

    assign rd_data[l] = gate_entry_t'(rdata);
  end

  // table requests
  logic rsp_valid_q;
  logic rsp_error_q;
  logic [127:0] rsp_rdata_q;
  logic param_write_ok;
  logic cycle_write_ok;
  logic base_write_ok;
  logic swap_ok;
  list_param_t req_admin;
  list_param_t req_oper;
  logic req_pending;
  logic req_running;
  logic req_realigning;
  logic req_change_valid;

  assign req_admin = admin_q[req_list];
  assign req_oper = oper_param[req_list];
  assign req_pending = view_a[req_list].pending;
  assign req_running = view_a[req_list].running;
  assign req_realigning = view_a[req_list].realigning;
  assign req_change_valid = view_a[req_list].change_valid;

  // usable times of a port list
  logic [PortIdxW-1:0] req_port;
  logic req_window_ok;
  logic req_walk_oper;
  logic req_walk_admin;
  logic [127:0] req_window;

  assign req_port = PortIdxW'(req_list);
  assign req_window_ok = req_list_ok && 32'(req_list) < NP && req_entry[7:2] == '0;
  assign req_walk_oper = 32'(req_list) < NP && walk_oper[req_port].valid;
  assign req_walk_admin = 32'(req_list) < NP && req_pending && walk_admin[req_port].valid;
  always_comb begin
    case (req_entry[1:0])
      2'd0: req_window = 128'(walk_oper[req_port].usable);
      2'd1: req_window = 128'(walk_oper[req_port].preempt);
      2'd2: req_window = 128'(walk_admin[req_port].usable);
      default: req_window = 128'(walk_admin[req_port].preempt);
    endcase
  end
  assign param_write_ok = req_list_ok && !req_pending && !init_busy;
  assign base_write_ok = req_wdata_q[31:0] < NsPerSec;
  assign cycle_write_ok = req_wdata_q[31:0] >= MinIntervalNs &&
      req_wdata_q[31:0] <= MaxIntervalNs && req_wdata_q[63:32] <= MaxIntervalNs &&
      req_wdata_q[72:64] != '0 && 32'(req_wdata_q[72:64]) <= list_entries(
      32'(req_index_q[14:8])
  );
  assign swap_ok = param_write_ok && req_admin.cycle != '0;

  always_comb begin
    swap_req = '0;
    if (req_valid_q && req_write_q && req_sel_q == SelSwap && swap_ok) begin
      swap_req[req_list] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NumLists; l++) begin
        admin_q[l] <= '0;
      end
      init_addr_q  <= '0;
      tbl_state_q  <= TblIdle;
      read_list_q  <= '0;
      read_bank_q  <= 1'b0;
      read_entry_q <= '0;
      rsp_valid_q  <= 1'b0;
      rsp_error_q  <= 1'b0;
      rsp_rdata_q  <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (init_busy) begin
        init_addr_q <= init_addr_q + 1'b1;
      end

      case (tbl_state_q)
        TblSlot: begin
          if (tbl_read_go) begin
            tbl_state_q <= TblWait;
          end
        end

        TblWait: begin
          tbl_state_q <= TblData;
        end

        TblData: begin
          tbl_state_q <= TblIdle;
          rsp_valid_q <= 1'b1;
          rsp_error_q <= ram_double[read_list_q];
          rsp_rdata_q <= 128'(rd_data[read_list_q]);
        end

        default: begin
        end
      endcase

      if (req_valid_q) begin
        rsp_valid_q <= 1'b1;
        rsp_error_q <= 1'b1;
        rsp_rdata_q <= '0;
        case (req_sel_q)
          SelAdminEntry, SelOperEntry: begin
            if (req_write_q) begin
              rsp_error_q <= !entry_write;
            end else if (req_list_ok && req_entry_ok && !init_busy) begin
              // the answer comes from the ram once the lists leave it a read slot
              rsp_valid_q  <= 1'b0;
              read_list_q  <= req_list;
              read_bank_q  <= (req_sel_q == SelOperEntry) ~^ bank_a[req_list];
              read_entry_q <= req_entry;
              tbl_state_q  <= TblSlot;
            end
          end

          SelAdminBase: begin
            if (req_write_q) begin
              if (param_write_ok && base_write_ok) begin
                admin_q[req_list].base.sec <= req_wdata_q[79:32];
                admin_q[req_list].base.ns  <= req_wdata_q[NsW-1:0];
                rsp_error_q                <= 1'b0;
              end
            end else if (req_list_ok) begin
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= {48'd0, req_admin.base.sec, 2'b00, req_admin.base.ns};
            end
          end

          SelAdminCycle: begin
            if (req_write_q) begin
              if (param_write_ok && cycle_write_ok) begin
                admin_q[req_list].cycle     <= req_wdata_q[31:0];
                admin_q[req_list].extension <= req_wdata_q[63:32];
                admin_q[req_list].length    <= req_wdata_q[72:64];
                rsp_error_q                 <= 1'b0;
              end
            end else if (req_list_ok) begin
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= {55'd0, req_admin.length, req_admin.extension, req_admin.cycle};
            end
          end

          SelSwap: begin
            if (req_write_q) begin
              rsp_error_q <= !swap_ok;
            end else if (req_list_ok) begin
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= {
                31'd0,
                bank_a[req_list],
                change_errors[req_list],
                2'd0,
                req_walk_oper,
                req_walk_admin,
                req_realigning,
                req_running,
                req_change_valid,
                req_pending,
                change_time[req_list].sec,
                2'b00,
                change_time[req_list].ns
              };
            end
          end

          SelOperBase: begin
            if (!req_write_q && req_list_ok) begin
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= {48'd0, req_oper.base.sec, 2'b00, req_oper.base.ns};
            end
          end

          SelOperCycle: begin
            if (!req_write_q && req_list_ok) begin
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= {55'd0, req_oper.length, req_oper.extension, req_oper.cycle};
            end
          end

          SelWindow: begin
            if (!req_write_q && req_window_ok) begin
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= req_window;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  always_comb begin
    tbl_rsp = '0;
    tbl_rsp.valid = rsp_valid_q;
    tbl_rsp.error = rsp_error_q;
    tbl_rsp.rdata = rsp_rdata_q;
  end

  // outputs from copy A
  for (genvar p = 0; p < NP; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gate_open[p] <= '1;
        gate_next[p] <= '1;
        gate_hold[p] <= 1'b0;
      end else begin
        gate_open[p] <= view_a[p].open;
        gate_next[p] <= view_a[p].next_valid ? view_a[p].next_open : view_a[p].open;
        gate_hold[p] <= view_a[p].hold;
      end
    end

    // A class open in every entry never closes and one closed in every entry never opens,
    // unless a pending list may change that. The last values are kept as well, because the
    // operational result follows the swap a cycle late.
    logic [1:0][7:0] steady_now;
    logic [3:0][1:0][7:0] steady_q;
    logic [1:0][7:0] steady;

    always_comb begin
      steady_now = '0;
      for (int c = 0; c < 8; c++) begin
        steady_now[0][c] = walk_oper[p].valid && walk_oper[p].always_open[c];
        steady_now[1][c] = walk_oper[p].valid && walk_oper[p].usable[c] == '0;
        if (view_a[p].pending || walk_swapping[p]) begin
          steady_now[0][c] &= walk_admin[p].valid && walk_admin[p].always_open[c];
          steady_now[1][c] &= walk_admin[p].valid && walk_admin[p].usable[c] == '0;
        end
      end
      steady = steady_now;
      for (int k = 0; k < 4; k++) begin
        steady &= steady_q[k];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        steady_q <= '0;
      end else begin
        steady_q <= {steady_q[2:0], steady_now};
      end
    end

    // the cycle after a swap still counts as pending, because the old result is in place
    assign gate_window[p] = '{
            pending: view_a[p].pending || walk_swapping[p],
            oper: walk_oper[p],
            admin: walk_admin[p]
        };

    tsn_gate_left u_left (
        .clk            (clk),
        .rst_n          (rst_n),
        .now            (now_a[p]),
        .view           (view_a[p]),
        .never_close    (steady[0]),
        .never_open     (steady[1]),
        .gate_left      (gate_left[p]),
        .gate_until_open(gate_until_open[p])
    );
  end

  for (genvar s = 0; s < NumStreamGates; s++) begin : g_stream
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_gate_open[s] <= 1'b1;
        stream_gate_ipv[s]  <= '0;
      end else begin
        stream_gate_open[s] <= view_a[NP+s].open[0];
        stream_gate_ipv[s]  <= view_a[NP+s].ipv;
      end
    end
  end

  // comparator: copy A two cycles late against copy B
  typedef struct packed {
    logic [7:0] open;
    logic hold;
    logic [3:0] ipv;
    logic running;
    logic realigning;
    logic pending;
    logic bank;
    logic rd_req;
    logic [AddrW-1:0] rd_addr;
  } check_t;

  check_t [1:0][NumLists-1:0] check_a_q;
  check_t [NumLists-1:0] check_a;
  check_t [NumLists-1:0] check_b;
  logic [1:0] armed_q;
  logic [NumLists-1:0] differ;
  logic differ_q;
  logic [ListW-1:0] differ_list;

  for (genvar l = 0; l < NumLists; l++) begin : g_check
    assign check_a[l] = '{
            open: view_a[l].open,
            hold: view_a[l].hold,
            ipv: view_a[l].ipv,
            running: view_a[l].running,
            realigning: view_a[l].realigning,
            pending: view_a[l].pending,
            bank: bank_a[l],
            rd_req: rd_req_a[l],
            rd_addr: rd_req_a[l] ? rd_addr_a[l] : '0
        };
    assign check_b[l] = '{
            open: view_b[l].open,
            hold: view_b[l].hold,
            ipv: view_b[l].ipv,
            running: view_b[l].running,
            realigning: view_b[l].realigning,
            pending: view_b[l].pending,
            bank: bank_b[l],
            rd_req: rd_req_b[l],
            rd_addr: rd_req_b[l] ? rd_addr_b[l] : '0
        };
    assign differ[l] = armed_q[1] && check_a_q[1][l] != check_b[l];
  end

  // the delay line holds no copy A state for the first two cycles after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_a_q <= '0;
      armed_q   <= '0;
    end else begin
      check_a_q <= {check_a_q[0], check_a};
      armed_q   <= {armed_q[0], 1'b1};
    end
  end

  always_comb begin
    differ_list = '0;
    for (int l = NumLists - 1; l >= 0; l--) begin
      if (differ[l]) begin
        differ_list = ListW'(l);
      end
    end
  end

  // faults
  logic differ_start;

  assign differ_start = |differ && !differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= 1'b0;
    end else begin
      differ_q <= |differ;
    end
  end

  tsn_gate_fault #(
      .NumLists  (NumLists),
      .NumReports(tsn_pkg::NumGateReports)
  ) u_fault (
      .clk         (clk),
      .rst_n       (rst_n),
      .differ_start(differ_start),
      .differ_list (differ_list),
      .ram_single  (ram_single),
      .ram_double  (ram_double),
      .fault       (fault)
  );

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |=> !tbl_req.valid);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |-> tbl_state_q == TblIdle);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(swap_req));
  assert property (@(posedge clk) disable iff (!rst_n) tbl_state_q == TblData |-> ram_rd_valid[read_list_q]);

endmodule
