module tsn_safety #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NumSources = tsn_pkg::NumFaultSources,
    localparam int unsigned NumClasses = tsn_pkg::NumFaultClasses,
    localparam int unsigned NumStreams = 1 << tsn_pkg::StreamW,
    localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NumOwners = tsn_pkg::NumScrubOwners
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  tsn_pkg::fault_t     [   NumSources-1:0] fault_in,
    input  logic                [tsn_pkg::PtpW-1:0] ptp_now,
    // safety island
    input  logic                [   NumClasses-1:0] fault_ack,
    output logic                [   NumClasses-1:0] fault_line,
    output logic                                    rec_valid,
    input  logic                                    rec_ready,
    output tsn_pkg::fault_rec_t                     rec,
    input  logic                                    wdg_service,
    // verilator lint_off UNUSEDSIGNAL
    // unused write data bits of the smaller tables
    input  req_t                                    tbl_req,
    // verilator lint_on UNUSEDSIGNAL
    output rsp_t                                    tbl_rsp,
    output tsn_pkg::fault_t                         fault_out,

    // fail-safe forwarding
    output logic                  fail_safe,
    output logic [NumStreams-1:0] fail_safe_mark,
    input  logic                  fail_safe_drop,

    // residence time
    input logic                       deq_fire,
    input logic [tsn_pkg::QueueW-1:0] deq_queue,
    input logic                       deq_rsp_valid,
    input logic [  tsn_pkg::PtpW-1:0] deq_ts,
    input logic                       deq_ts_valid,

    // statistics
    input  logic                                                          rx_valid,
    input  logic           [    tsn_pkg::PortW-1:0]                       rx_port,
    input  logic           [tsn_pkg::FrameLenW-1:0]                       rx_length,
    input  tsn_pkg::drop_e                                                rx_drop,
    input  logic           [          NumPorts-1:0][                 1:0] tx_frames,
    input  logic           [          NumPorts-1:0][tsn_pkg::FrameLenW:0] tx_bytes,
    input  logic           [          NumPorts-1:0]                       tx_underrun,
    input  logic           [                   3:0][        NumPorts-1:0] late_drop,
    input  req_t                                                          stats_tbl_req,
    output rsp_t                                                          stats_tbl_rsp,

    // scrubbing, one port per owner in the order of scrub_owner_e
    output tsn_pkg::scrub_req_t [NumOwners-1:0] scrub_req,
    input  tsn_pkg::scrub_rsp_t [NumOwners-1:0] scrub_rsp
);

  localparam int unsigned PtpW = tsn_pkg::PtpW;
  localparam int unsigned Depth = 64;
  localparam int unsigned LevelW = $clog2(Depth) + 1;
  localparam int unsigned AddrW = $clog2(Depth);
  // external sources plus the record ram of this unit
  localparam int unsigned NumHolds = NumSources + 1;
  // this source has a write port of its own into the record fifo
  localparam int unsigned DirectSource = tsn_pkg::SourceGateUpper;
  localparam logic [NumHolds-1:0] DirectHold = NumHolds'(1) << DirectSource;
  localparam int unsigned RecW = $bits(tsn_pkg::fault_rec_t);
  localparam int unsigned GateLists = tsn_pkg::num_ports(Cfg) + tsn_gate_pkg::NumStreamGates;
  localparam int unsigned CountW = 16;
  localparam int unsigned LostW = $clog2(NumHolds + 1) + 1;

  localparam logic [3:0] TblStatus = 4'd0;
  localparam logic [3:0] TblWatchdog = 4'd2;
  localparam logic [3:0] TblMarks = 4'd3;
  localparam logic [3:0] TblResidence = 4'd4;
  localparam logic [3:0] TblScrub = 4'd5;
  localparam logic [3:0] TblInject = 4'd6;
  localparam int unsigned MarkWords = NumStreams / 64;
  localparam int unsigned NumQueues = tsn_pkg::num_queues(Cfg);
  localparam int unsigned InjectLsb = 126;
  localparam logic [3:0] TargetRecord = 4'd0;
  localparam logic [3:0] TargetWatchdog = 4'd1;
  localparam int unsigned NumEvents = 6;

  // queue depth of each source, its budget of events in any 128 cycles
  function automatic logic [NumHolds-1:0][7:0] hold_depths();
    logic [NumHolds-1:0][7:0] depth;
    depth = '{default: 8'd1};
    depth[tsn_pkg::UnitCsr] = 8'd3;
    depth[tsn_pkg::UnitArb] = 8'd4;
    depth[tsn_pkg::UnitStreamId] = 8'd9;
    depth[tsn_pkg::UnitPsfp] = 8'd8;
    depth[tsn_pkg::UnitFwd] = 8'd6;
    depth[tsn_pkg::UnitBufmgr] = 8'd8;
    depth[tsn_pkg::UnitFrer] = 8'd4;
    depth[tsn_pkg::UnitSched] = 8'd2;
    depth[tsn_pkg::UnitEditor] = 8'd5;
    depth[tsn_pkg::UnitTime] = 8'd2;
    depth[tsn_pkg::UnitSafety] = 8'd6;
    depth[tsn_pkg::UnitPort] = 8'd3;
    depth[tsn_pkg::UnitGate] = 8'((GateLists + tsn_pkg::NumGateReports - 1) /
        tsn_pkg::NumGateReports + 1);
    depth[tsn_pkg::UnitHost] = 8'd2;
    depth[tsn_pkg::UnitMerge] = 8'd2;
    depth[NumSources] = 8'd2;
    return depth;
  endfunction

  localparam logic [NumHolds-1:0][7:0] HoldDepth = hold_depths();

  // every owner has all of its protected tables on its request port
  localparam logic [NumOwners-1:0] ScrubConnected = '1;
  localparam logic [NumOwners-1:0] ScrubComplete = '1;
  localparam logic [NumOwners-1:0] ScrubPartial = ~ScrubComplete;
  localparam logic [15:0] Unscrubbed = 16'(ScrubPartial);
  localparam int unsigned ScrubMaxTables = 8;

  // last table and last index of each table, by owner
  function automatic logic [NumOwners-1:0][3:0] scrub_last_table();
    logic [NumOwners-1:0][3:0] last;
    last = '0;
    last[tsn_pkg::ScrubStream] = 4'd1;
    last[tsn_pkg::ScrubFwd] = 4'd2;
    last[tsn_pkg::ScrubBufmgr] = 4'd7;
    last[tsn_pkg::ScrubGate] = 4'd1;
    last[tsn_pkg::ScrubPsfp] = 4'd3;
    last[tsn_pkg::ScrubFrer] = 4'd2;
    return last;
  endfunction

  function automatic logic [NumOwners-1:0][ScrubMaxTables-1:0][15:0] scrub_last_index();
    logic [NumOwners-1:0][ScrubMaxTables-1:0][15:0] last;
    last = '0;

    // hash sets, overflow CAM
    last[tsn_pkg::ScrubStream][0] = 16'(Cfg.stream_sets - 1);
    last[tsn_pkg::ScrubStream][1] = 16'(Cfg.stream_cam - 1);

    // FDB sets, VLAN table, multicast groups
    last[tsn_pkg::ScrubFwd][0] = 16'(Cfg.fdb_sets - 1);
    last[tsn_pkg::ScrubFwd][1] = 16'(4096 - 1);
    last[tsn_pkg::ScrubFwd][2] = 16'(Cfg.num_mcast - 1);

    // cell banks, cell link, release count, free cell FIFO, frame descriptor, copy descriptor,
    // free copy FIFO, queue state
    for (int unsigned t = 0; t < 5; t++) begin
      last[tsn_pkg::ScrubBufmgr][t] = 16'(Cfg.num_cells - 1);
    end
    last[tsn_pkg::ScrubBufmgr][5] = 16'(Cfg.num_copies - 1);
    last[tsn_pkg::ScrubBufmgr][6] = 16'(Cfg.num_copies - 1);
    last[tsn_pkg::ScrubBufmgr][7] = 16'(NumQueues - 1);

    // arbiter frame records, two words a source
    last[tsn_pkg::ScrubArb][0] = 16'(2 * (2 * tsn_pkg::line_ports(Cfg) + 1) - 1);

    // editor input RAM, a word per beat
    last[tsn_pkg::ScrubEditor][0] = 16'(4 * tsn_egress_pkg::EditDepth - 1);

    // transmit timestamp records of the time unit and of the host port
    last[tsn_pkg::ScrubTime][0] = 16'(64 - 1);
    last[tsn_pkg::ScrubHost][0] = 16'(64 - 1);

    // residence thresholds
    last[tsn_pkg::ScrubSafety][0] = 16'(NumQueues - 1);

    // port lists and stream-gate lists, both banks
    last[tsn_pkg::ScrubGate][0] = 16'(tsn_pkg::num_ports(Cfg) * 2 * Cfg.gcl_entries - 1);
    last[tsn_pkg::ScrubGate][1] = 16'(tsn_gate_pkg::NumStreamGates * 64 - 1);

    // stream map with its wildcard row, filters, meters, filter counters
    last[tsn_pkg::ScrubPsfp][0] = 16'(1024);
    last[tsn_pkg::ScrubPsfp][1] = 16'(256 - 1);
    last[tsn_pkg::ScrubPsfp][2] = 16'(256 - 1);
    last[tsn_pkg::ScrubPsfp][3] = 16'(256 - 1);

    // streams, generation counters, recovery instances
    for (int unsigned t = 0; t < 3; t++) begin
      last[tsn_pkg::ScrubFrer][t] = 16'(tsn_frer_pkg::NumInstances - 1);
    end

    // configuration registers
    last[tsn_pkg::ScrubCsr][0] = 16'(10 + tsn_pkg::num_ports(Cfg) - 1);
    return last;
  endfunction

  // the residence thresholds are scrubbed here, so their request never leaves the unit
  tsn_pkg::scrub_req_t [NumOwners-1:0] scrub_req_all;
  tsn_pkg::scrub_rsp_t [NumOwners-1:0] scrub_rsp_all;
  tsn_pkg::scrub_rsp_t residence_scrub_rsp;

  always_comb begin
    scrub_rsp_all = scrub_rsp;
    scrub_rsp_all[tsn_pkg::ScrubSafety] = residence_scrub_rsp;
    scrub_req = scrub_req_all;
    scrub_req[tsn_pkg::ScrubSafety] = '0;
  end

  logic [NumSources-1:0] in_valid_q;
  tsn_pkg::fault_t [NumSources-1:0] in_q;
  logic [PtpW-1:0] in_time_q;
  logic internal_valid_q;
  tsn_pkg::fault_t internal_q;

  logic [NumHolds-1:0] event_valid;
  tsn_pkg::fault_t [NumHolds-1:0] event_fault;
  logic [NumClasses-1:0] class_event;

  logic [NumHolds-1:0] hold_valid;
  logic [NumHolds-1:0] hold_valid_next;
  tsn_pkg::fault_rec_t [NumHolds-1:0] hold_head;
  logic [NumHolds-1:0] hold_taken;
  logic [NumHolds-1:0] hold_lost;
  logic direct_valid;

  logic [NumHolds-1:0] request;
  logic [NumHolds-1:0] request_after;
  logic [NumHolds-1:0] after_last;
  logic [NumHolds-1:0] first_after;
  logic [NumHolds-1:0] first_any;
  logic [NumHolds-1:0] grant_next;
  logic [NumHolds-1:0] last_now;
  logic [NumHolds-1:0] last_q;
  logic [NumHolds-1:0] grant_q;
  logic grant_valid_q;
  logic [RecW-1:0] grant_rec;

  logic record_first;
  logic [1:0] fifo_lost;
  logic [LevelW-1:0] fifo_level;
  logic ram_single;
  logic ram_double;
  logic [AddrW-1:0] ram_addr;
  logic [1:0] record_inject;

  logic [LostW-1:0] lost_sum;
  logic [LostW-1:0] lost_q;
  logic [CountW-1:0] overflow_count_q;
  logic [CountW:0] overflow_sum;
  logic overflow_flag_q;
  logic clear;

  logic rsp_valid_q;
  logic rsp_error_q;
  logic [127:0] rsp_rdata_q;

  // input register, with the time of the event cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      for (int unsigned source = 0; source < NumSources; source++) begin
        in_valid_q[source] <= fault_in[source].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    in_q      <= fault_in;
    in_time_q <= ptp_now;
  end

  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      event_valid[source] = in_valid_q[source];
      event_fault[source] = in_q[source];
    end
    event_valid[NumSources] = internal_valid_q;
    event_fault[NumSources] = internal_q;
  end

  // Class lines take the events straight from fault_in, so an event in the cycle of an
  // acknowledge of its class keeps the line high without a gap.
  always_comb begin
    class_event = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (fault_in[source].valid) begin
        class_event[fault_in[source].fault_class] = 1'b1;
      end
    end
    if (internal_valid_q) begin
      class_event[internal_q.fault_class] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_line <= '0;
    end else begin
      fault_line <= (fault_line & ~fault_ack) | class_event;
    end
  end

  // holding queues and round robin into the record fifo
  // The grant of a cycle is chosen one cycle ahead from the queues that will hold a record
  // then, so that only a one-hot select lies between the queue heads and the record RAM.
  assign direct_valid = hold_valid[DirectSource];
  assign request = hold_valid_next & ~DirectHold;
  assign last_now = grant_valid_q ? grant_q : last_q;
  assign request_after = request & after_last;

  for (genvar source = 0; source < NumHolds; source++) begin : g_grant
    if (source == 0) begin : g_first
      assign after_last[source]  = 1'b0;
      assign first_after[source] = request_after[source];
      assign first_any[source]   = request[source];
    end else begin : g_rest
      assign after_last[source]  = |last_now[source-1:0];
      assign first_after[source] = request_after[source] && !(|request_after[source-1:0]);
      assign first_any[source]   = request[source] && !(|request[source-1:0]);
    end
  end

  assign grant_next = (request_after != '0) ? first_after : first_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
      grant_valid_q <= 1'b0;
      last_q <= NumHolds'(1);
    end else begin
      grant_q <= grant_next;
      grant_valid_q <= request != '0;
      last_q <= last_now;
    end
  end

  always_comb begin
    grant_rec = '0;
    for (int unsigned source = 0; source < NumHolds; source++) begin
      grant_rec = grant_rec | (hold_head[source] & {RecW{grant_q[source]}});
    end
    for (int unsigned source = 0; source < NumHolds; source++) begin
      hold_taken[source] = DirectHold[source] ? hold_valid[source] : grant_q[source];
    end
  end

  for (genvar source = 0; source < NumHolds; source++) begin : g_hold
    tsn_pkg::fault_rec_t event_rec;

    always_comb begin
      event_rec.fault_class = event_fault[source].fault_class;
      event_rec.unit = event_fault[source].unit;
      event_rec.index = event_fault[source].index;
      event_rec.time_stamp = in_time_q;
    end

    tsn_safety_hold #(
        .Depth(int'(HoldDepth[source]))
    ) u_hold (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (event_valid[source]),
        .push_rec  (event_rec),
        .pop       (hold_taken[source]),
        .valid     (hold_valid[source]),
        .valid_next(hold_valid_next[source]),
        .head      (hold_head[source]),
        .lost      (hold_lost[source])
    );
  end

  tsn_safety_record #(
      .Depth(Depth)
  ) u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   ({direct_valid, grant_valid_q}),
      .wr_rec     ({hold_head[DirectSource], grant_rec}),
      .wr_inject  (record_inject),
      .wr_first   (record_first),
      .wr_lost    (fifo_lost),
      .level      (fifo_level),
      .rec_valid  (rec_valid),
      .rec_ready  (rec_ready),
      .rec        (rec),
      .read_single(ram_single),
      .read_double(ram_double),
      .read_addr  (ram_addr)
  );

  // errors in the record ram come back as events of this unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      internal_valid_q <= 1'b0;
      internal_q <= '0;
    end else begin
      internal_valid_q <= ram_single || ram_double;
      internal_q.valid <= ram_single || ram_double;
      internal_q.fault_class <= ram_double ? tsn_pkg::FaultUncorrectable : tsn_pkg::FaultCorrected;
      internal_q.unit <= tsn_pkg::UnitSafety;
      internal_q.index <= 16'(ram_addr);
    end
  end

  // overflow count: lost events of one cycle are summed first, added in the next
  always_comb begin
    lost_sum = LostW'(fifo_lost);
    for (int unsigned source = 0; source < NumHolds; source++) begin
      lost_sum = lost_sum + LostW'(hold_lost[source]);
    end
  end

  assign overflow_sum = {1'b0, overflow_count_q} + (CountW + 1)'(lost_q);

  assign clear = tbl_req.valid && tbl_req.write && tbl_req.table_sel == TblStatus &&
      tbl_req.index == '0;

  // watchdog and fail-safe state, triplicated
  logic wdg_write;
  logic wdg_inject;
  logic wdg_armed;
  logic [31:0] wdg_open;
  logic [31:0] wdg_close;
  logic [15:0] wdg_expiries;
  logic wdg_early;
  logic wdg_late;
  logic wdg_mismatch;

  assign wdg_write = tbl_req.valid && tbl_req.write && tbl_req.table_sel == TblWatchdog &&
      tbl_req.index == '0;

  tsn_safety_wdg u_wdg (
      .clk       (clk),
      .rst_n     (rst_n),
      .service   (wdg_service),
      .cfg_write (wdg_write),
      .cfg_enable(tbl_req.wdata[64]),
      .cfg_open  (tbl_req.wdata[31:0]),
      .cfg_close (tbl_req.wdata[63:32]),
      .leave     (wdg_write && tbl_req.wdata[65]),
      .enter     (wdg_write && tbl_req.wdata[66]),
      .inject    (wdg_inject),
      .armed     (wdg_armed),
      .fail_safe (fail_safe),
      .open_time (wdg_open),
      .close_time(wdg_close),
      .expiries  (wdg_expiries),
      .early     (wdg_early),
      .late      (wdg_late),
      .mismatch  (wdg_mismatch)
  );

  logic [15:0] fail_safe_drops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_safe_drops_q <= '0;
    end else if (fail_safe_drop && fail_safe_drops_q != '1) begin
      fail_safe_drops_q <= fail_safe_drops_q + 1'b1;
    end
  end

  // fail-safe marks, 64 stream handles per word
  logic [63:0] mark_rdata;
  logic mark_double;
  tsn_pkg::fault_t mark_fault;

  tsn_safety_marks #(
      .Words(MarkWords)
  ) u_marks (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid (tbl_req.valid && tbl_req.write && tbl_req.table_sel == TblMarks &&
                 32'(tbl_req.index) < MarkWords),
      .wr_index($clog2(MarkWords)'(tbl_req.index)),
      .wr_data(tbl_req.wdata[63:0]),
      .wr_inject(tbl_req.wdata[InjectLsb+:2]),
      .rd_index($clog2(MarkWords)'(tbl_req.index)),
      .rd_data(mark_rdata),
      .rd_double(mark_double),
      .marks(fail_safe_mark),
      .fault(mark_fault)
  );

  // residence maxima and thresholds
  logic residence_valid;
  logic residence_done;
  logic residence_error;
  logic [63:0] residence_rdata;
  tsn_pkg::fault_t residence_fault;

  assign residence_valid = tbl_req.valid && tbl_req.table_sel == TblResidence &&
      32'(tbl_req.index) < NumQueues;

  tsn_safety_residence #(
      .NumQueues(NumQueues)
  ) u_residence (
      .clk          (clk),
      .rst_n        (rst_n),
      .ptp_now      (ptp_now),
      .deq_fire     (deq_fire),
      .deq_queue    (deq_queue),
      .deq_rsp_valid(deq_rsp_valid),
      .deq_ts       (deq_ts),
      .deq_ts_valid (deq_ts_valid),
      .tbl_valid    (residence_valid),
      .tbl_write    (tbl_req.write),
      .tbl_queue    (tsn_pkg::QueueW'(tbl_req.index)),
      .tbl_threshold(tbl_req.wdata[63:32]),
      .tbl_inject   (tbl_req.wdata[InjectLsb+:2]),
      .tbl_done     (residence_done),
      .tbl_error    (residence_error),
      .tbl_rdata    (residence_rdata),
      .fault        (residence_fault),
      .scrub_req    (scrub_req_all[tsn_pkg::ScrubSafety]),
      .scrub_rsp    (residence_scrub_rsp)
  );

  // scrubber
  logic scrub_enable_q;
  logic [15:0] scrub_interval_q;
  logic scrub_clear;
  logic [15:0] scrub_passes;
  logic [15:0] scrub_cancelled;
  logic [20:0] scrub_last_pass;
  logic scrub_overrun;
  logic scrub_overrun_event;

  assign scrub_clear = tbl_req.valid && tbl_req.write && tbl_req.table_sel == TblScrub &&
      tbl_req.index == '0 && tbl_req.wdata[32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= 16'd8;
    end else if (tbl_req.valid && tbl_req.write && tbl_req.table_sel == TblScrub &&
                 tbl_req.index == '0) begin
      scrub_enable_q   <= tbl_req.wdata[0];
      scrub_interval_q <= tbl_req.wdata[31:16];
    end
  end

  tsn_scrub #(
      .NumOwners(NumOwners),
      .MaxTables(ScrubMaxTables),
      .Connected(ScrubConnected),
      .LastTable(scrub_last_table()),
      .LastIndex(scrub_last_index())
  ) u_scrub (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (scrub_enable_q),
      .interval     (scrub_interval_q),
      .scrub_req    (scrub_req_all),
      .scrub_rsp    (scrub_rsp_all),
      .clear        (scrub_clear),
      .passes       (scrub_passes),
      .cancelled    (scrub_cancelled),
      .last_pass    (scrub_last_pass),
      .overrun      (scrub_overrun),
      .overrun_event(scrub_overrun_event)
  );

  // statistics on their own table port
  tsn_pkg::fault_t stats_fault;

  tsn_stats #(
      .NumPorts(NumPorts),
      .req_t   (req_t),
      .rsp_t   (rsp_t)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_valid   (rx_valid),
      .rx_port    (rx_port),
      .rx_length  (rx_length),
      .rx_drop    (rx_drop),
      .tx_frames  (tx_frames),
      .tx_bytes   (tx_bytes),
      .tx_underrun(tx_underrun),
      .late_drop  (late_drop),
      .tbl_req    (stats_tbl_req),
      .tbl_rsp    (stats_tbl_rsp),
      .fault      (stats_fault)
  );

  // diagnostic injection
  logic [1:0] record_arm_q;
  logic inject_write;

  assign inject_write = tbl_req.valid && tbl_req.write && tbl_req.table_sel == TblInject &&
      tbl_req.index == '0;
  assign wdg_inject = inject_write && tbl_req.wdata[7:4] == TargetWatchdog &&
      tbl_req.wdata[1:0] != '0;
  assign record_inject = record_arm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_arm_q <= '0;
    end else if (inject_write && tbl_req.wdata[7:4] == TargetRecord) begin
      record_arm_q <= tbl_req.wdata[1:0];
    end else if (record_first) begin
      record_arm_q <= '0;
    end
  end

  // events of this unit, sent out and taken back on fault_in like those of any other unit
  tsn_pkg::fault_t [NumEvents-1:0] unit_events;

  always_comb begin
    unit_events = '0;
    for (int source = 0; source < NumEvents; source++) begin
      unit_events[source].unit = tsn_pkg::UnitSafety;
    end
    unit_events[0].valid = wdg_early || wdg_late;
    unit_events[0].fault_class = tsn_pkg::FaultWatchdog;
    unit_events[0].index = wdg_late ? 16'd1 : 16'd0;
    unit_events[1].valid = wdg_mismatch;
    unit_events[1].fault_class = tsn_pkg::FaultCorrected;
    unit_events[1].index = 16'h0010;
    unit_events[2] = mark_fault;
    unit_events[3] = residence_fault;
    unit_events[4] = stats_fault;
    unit_events[5].valid = scrub_overrun_event;
    unit_events[5].fault_class = tsn_pkg::FaultTiming;
    unit_events[5].index = 16'h0500;
  end

  tsn_fwd_fault #(
      .Sources(NumEvents)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .event_in(unit_events),
      .fault   (fault_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
      overflow_count_q <= '0;
      overflow_flag_q <= 1'b0;
    end else begin
      lost_q <= lost_sum;
      if (clear) begin
        overflow_count_q <= '0;
        overflow_flag_q  <= 1'b0;
      end else if (lost_q != '0) begin
        overflow_flag_q <= 1'b1;
        if (overflow_sum[CountW]) begin
          overflow_count_q <= '1;
        end else begin
          overflow_count_q <= overflow_sum[CountW-1:0];
        end
      end
    end
  end

  // table port; residence entries answer later, everything else in the next cycle
  logic single_word;
  logic known;

  assign single_word = tbl_req.index == '0;
  always_comb begin
    unique case (tbl_req.table_sel)
      TblStatus, TblWatchdog, TblScrub, TblInject: known = single_word;
      TblMarks: known = 32'(tbl_req.index) < MarkWords;
      default: known = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= (tbl_req.valid && !residence_valid) || residence_done;
      if (residence_done) begin
        rsp_error_q <= residence_error;
        rsp_rdata_q <= 128'(residence_rdata);
      end else if (tbl_req.valid) begin
        rsp_error_q <= !known;
        rsp_rdata_q <= '0;
        unique case (tbl_req.table_sel)
          TblStatus: begin
            rsp_rdata_q[CountW-1:0] <= overflow_count_q;
            rsp_rdata_q[16] <= overflow_flag_q;
            rsp_rdata_q[32+:LevelW] <= fifo_level;
            rsp_rdata_q[64+:NumClasses] <= fault_line;
            rsp_rdata_q[72] <= fail_safe;
            rsp_rdata_q[73] <= wdg_armed;
          end
          TblWatchdog: begin
            rsp_rdata_q[31:0] <= wdg_open;
            rsp_rdata_q[63:32] <= wdg_close;
            rsp_rdata_q[64] <= wdg_armed;
            rsp_rdata_q[72] <= fail_safe;
            rsp_rdata_q[95:80] <= wdg_expiries;
            rsp_rdata_q[111:96] <= fail_safe_drops_q;
          end
          TblMarks: begin
            rsp_rdata_q[63:0] <= mark_rdata;
            rsp_error_q <= !known || (!tbl_req.write && mark_double);
          end
          TblScrub: begin
            rsp_rdata_q[0] <= scrub_enable_q;
            rsp_rdata_q[31:16] <= scrub_interval_q;
            rsp_rdata_q[47:32] <= scrub_passes;
            rsp_rdata_q[63:48] <= scrub_cancelled;
            rsp_rdata_q[84:64] <= scrub_last_pass;
            rsp_rdata_q[85] <= scrub_overrun;
            rsp_rdata_q[111:96] <= Unscrubbed;
          end
          TblInject: begin
            rsp_rdata_q[1:0] <= record_arm_q;
          end
          default: ;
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

  // assertions
  for (genvar source = 0; source < NumSources; source++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fault_in[source].valid));
    assert property (@(posedge clk) disable iff (!rst_n) fault_in[source].valid |-> 32'(
                     fault_in[source].fault_class) < NumClasses);
  end
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid && !residence_valid |=>
                   tbl_rsp.valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_req.valid && residence_done));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fault_ack));
  for (genvar source = 0; source < NumHolds; source++) begin : g_assert_hold
    assert property (@(posedge clk) disable iff (!rst_n) !hold_lost[source]);
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_q));
  assert property (@(posedge clk) disable iff (!rst_n) (grant_q & ~hold_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_q == (grant_q != '0));
  for (genvar class_id = 0; class_id < NumClasses; class_id++) begin : g_assert_line
    assert property (@(posedge clk) disable iff (!rst_n) class_event[class_id] |=>
                     fault_line[class_id]);
  end

endmodule
