module tsn_frer #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t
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

    // replication list lookup of the forwarding unit, answered two cycles later
    input  logic                         repl_re,
    input  logic [ tsn_pkg::StreamW-1:0] repl_stream,
    output logic [tsn_pkg::MaxPorts-1:0] repl_ports,

    // the seconds of the time are not used
    // verilator lint_off UNUSEDSIGNAL
    input logic [tsn_pkg::PtpW-1:0] ptp_now,
    // verilator lint_on UNUSEDSIGNAL

    input  req_t            tbl_req,
    output rsp_t            tbl_rsp,
    output tsn_pkg::fault_t fault,
    output logic            init_done,

    input  tsn_pkg::scrub_req_t scrub_req,
    output tsn_pkg::scrub_rsp_t scrub_rsp
);

  import tsn_pkg::*;
  import tsn_frer_pkg::*;

  localparam int unsigned NumPorts = num_ports(Cfg);
  localparam int unsigned NumStreams = 1 << StreamW;
  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NumPorts) - 1);
  localparam int unsigned InjectLsb = 126;
  localparam logic [29:0] MsecNs = 30'd1_000_000;
  localparam logic [29:0] SecondNs = 30'd1_000_000_000;

  localparam logic [3:0] SelStream = 4'd0;
  localparam logic [3:0] SelConfig = 4'd1;
  localparam logic [3:0] SelState = 4'd2;
  localparam logic [3:0] SelCountLow = 4'd3;
  localparam logic [3:0] SelCountHigh = 4'd4;
  localparam logic [3:0] SelSequence = 4'd5;
  localparam logic [3:0] SelRule = 4'd6;
  localparam logic [3:0] SelLatent = 4'd7;

  localparam logic [3:0] ScrubStreams = 4'd0;
  localparam logic [3:0] ScrubSequence = 4'd1;
  localparam logic [3:0] ScrubInstances = 4'd2;

  // post-reset walk of the stream tables
  logic walk_busy;
  logic [StreamW-1:0] walk_index;
  logic pipe_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy  <= 1'b1;
      walk_index <= '0;
      init_done  <= 1'b0;
    end else begin
      if (walk_busy) begin
        walk_index <= walk_index + 1'b1;
        if (walk_index == StreamW'(NumStreams - 1)) walk_busy <= 1'b0;
      end
      init_done <= !walk_busy && pipe_init_done;
    end
  end

  // table requests wait here until taken
  logic req_valid;
  logic req_write;
  logic [3:0] req_sel;
  logic [15:0] req_index;
  // write data bits above the widest entry and below the inject field are ignored
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] req_wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic req_bad;
  logic req_quiet;
  logic req_pipe;
  logic req_cfg_written;
  logic req_op_issued;
  logic tbl_stream_read;
  logic tbl_stream_write;
  logic tbl_seq_read;
  logic tbl_seq_write;
  logic tbl_rule;
  logic tbl_cfg_write;
  logic tbl_op_valid;
  logic tbl_op_taken;
  logic tbl_immediate;
  logic [2:1] stream_read_pending;
  logic [2:1] seq_read_pending;
  logic f1_valid;
  logic f2_valid;

  always_comb begin
    unique case (req_sel)
      SelStream, SelSequence: req_bad = req_index >= 16'(NumStreams);
      SelConfig, SelState, SelCountLow, SelCountHigh: req_bad = req_index >= 16'(NumInstances);
      SelLatent: req_bad = req_write || req_index >= 16'(NumInstances);
      SelRule: req_bad = req_index >= 16'(NumPorts);
      default: req_bad = 1'b1;
    endcase
  end

  assign req_quiet = req_valid && !req_bad && (req_sel == SelStream || req_sel == SelSequence);
  assign req_pipe = req_valid && !req_bad && !req_quiet && req_sel != SelRule;
  assign tbl_stream_read = init_done && req_quiet && req_sel == SelStream && !req_write &&
      !repl_re && !f1_valid;
  assign tbl_stream_write = init_done && req_quiet && req_sel == SelStream && req_write;
  assign tbl_seq_read = init_done && req_quiet && req_sel == SelSequence && !req_write &&
      !f1_valid && !f2_valid;
  assign tbl_seq_write = init_done && req_quiet && req_sel == SelSequence && req_write &&
      !f1_valid && !f2_valid;
  assign tbl_rule = init_done && req_valid && !req_bad && req_sel == SelRule;
  assign tbl_cfg_write = init_done && req_pipe && req_sel == SelConfig && req_write &&
      !req_cfg_written;
  assign tbl_op_valid = init_done && req_pipe && !req_op_issued &&
      (req_sel != SelConfig || !req_write || req_cfg_written);
  assign tbl_immediate = tbl_stream_write || tbl_seq_write || tbl_rule ||
      (init_done && req_valid && req_bad);

  logic pipe_done_valid;
  // results carry the whole operation, of which the slot and port are read here
  // verilator lint_off UNUSEDSIGNAL
  op_t pipe_done_op;
  // verilator lint_on UNUSEDSIGNAL
  logic pipe_done_pass;
  logic pipe_done_error;
  inst_cfg_t pipe_done_cfg;
  inst_state_t pipe_done_state;
  inst_count_t pipe_done_count;
  logic tbl_op_done;
  logic pipe_done_scrub_cancel;

  assign tbl_op_done = pipe_done_valid && pipe_done_op.table_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_cfg_written <= 1'b0;
      req_op_issued <= 1'b0;
      stream_read_pending <= '0;
      seq_read_pending <= '0;
    end else begin
      if (tbl_req.valid) begin
        req_valid <= 1'b1;
      end else if (tbl_stream_read || tbl_seq_read || tbl_immediate || tbl_op_done) begin
        req_valid <= 1'b0;
      end
      if (tbl_req.valid || tbl_op_done) begin
        req_cfg_written <= 1'b0;
        req_op_issued   <= 1'b0;
      end else begin
        if (tbl_cfg_write) req_cfg_written <= 1'b1;
        if (tbl_op_taken) req_op_issued <= 1'b1;
      end
      stream_read_pending <= {stream_read_pending[1], tbl_stream_read};
      seq_read_pending <= {seq_read_pending[1], tbl_seq_read};
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req.valid) begin
      req_write <= tbl_req.write;
      req_sel   <= tbl_req.table_sel;
      req_index <= tbl_req.index;
      req_wdata <= tbl_req.wdata;
    end
  end

  // egress r-tag rule per port
  rtag_rule_e [MaxPorts-1:0] port_rule;
  logic [MaxPorts-1:0] strip_ports;
  logic [MaxPorts-1:0] insert_ports;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rule <= '0;
    end else if (tbl_rule && req_write) begin
      port_rule[req_index[PortW-1:0]] <= rtag_rule_e'(req_wdata[1:0]);
    end
  end

  always_comb begin
    for (int p = 0; p < MaxPorts; p++) begin
      strip_ports[p]  = port_rule[p] == RuleStrip;
      insert_ports[p] = port_rule[p] == RuleInsert;
    end
  end

  // stream tables: replication list, recovery binding, generation counter
  logic accept;
  logic [StreamW-1:0] accept_stream;
  logic [2:0] front_valid;
  logic [2:0] front_single;
  logic [2:0] front_double;
  logic [MaxPorts-1:0] repl_rdata;
  stream_cfg_t stream_rdata;
  logic [SeqW-1:0] seq_rdata;
  logic seq_we;
  logic [StreamW-1:0] seq_waddr;
  logic [SeqW-1:0] seq_wdata;
  stream_cfg_t stream_wdata;

  assign stream_wdata = stream_cfg_t'(req_wdata[36:13]);

  // scrub of the stream tables and generation counters
  // A stream is read in a cycle with no other read of these RAMs and written back two cycles
  // later, unless a table write or a generated number has written it since the read.
  logic scrub_front_read;
  logic scrub_stream_read;
  logic scrub_seq_read;
  logic [StreamW-1:0] scrub_stream;
  logic [2:1] scrub_stream_q;
  logic [2:1] scrub_seq_q;
  logic [StreamW-1:0] scrub_stream_index_q;
  logic scrub_written_q;
  logic scrub_write_hit;
  logic scrub_stream_fix;
  logic scrub_seq_fix;
  logic scrub_front_cancel;

  assign scrub_stream = StreamW'(scrub_req.index);
  assign scrub_stream_read = scrub_front_read && scrub_req.table_sel == ScrubStreams;
  assign scrub_seq_read = scrub_front_read && scrub_req.table_sel == ScrubSequence;
  assign scrub_write_hit = (scrub_stream_q != '0 && tbl_stream_write &&
      req_index[StreamW-1:0] == scrub_stream_index_q) ||
      (scrub_seq_q != '0 && seq_we && seq_waddr == scrub_stream_index_q);

  logic scrub_stream_wanted;
  logic scrub_seq_wanted;

  assign scrub_stream_wanted = scrub_stream_q[2] && |(front_single[1:0]) &&
      !(|front_double[1:0]) && !scrub_written_q && !scrub_write_hit;
  assign scrub_seq_wanted = scrub_seq_q[2] && front_single[2] && !front_double[2] &&
      !scrub_written_q && !scrub_write_hit;
  assign scrub_stream_fix = scrub_stream_wanted && !walk_busy && !tbl_stream_write;
  assign scrub_seq_fix = scrub_seq_wanted && !walk_busy && !seq_we;
  assign scrub_front_cancel = ((scrub_stream_q[2] || scrub_seq_q[2]) &&
      (scrub_written_q || scrub_write_hit)) || (scrub_stream_wanted && !scrub_stream_fix) ||
      (scrub_seq_wanted && !scrub_seq_fix);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_stream_q <= '0;
      scrub_seq_q <= '0;
      scrub_stream_index_q <= '0;
      scrub_written_q <= 1'b0;
    end else begin
      scrub_stream_q <= {scrub_stream_q[1], scrub_stream_read};
      scrub_seq_q <= {scrub_seq_q[1], scrub_seq_read};
      if (scrub_front_read) begin
        scrub_stream_index_q <= scrub_stream;
        scrub_written_q <= (scrub_stream_read && tbl_stream_write &&
            req_index[StreamW-1:0] == scrub_stream) ||
            (scrub_seq_read && seq_we && seq_waddr == scrub_stream);
      end else begin
        scrub_written_q <= scrub_written_q || scrub_write_hit;
      end
    end
  end

  tsn_ram_1r1w #(
      .Depth(NumStreams),
      .Width(MaxPorts),
      .Ecc  (1'b1)
  ) u_repl_ram (
      .clk(clk),
      .rst_n(rst_n),
      .we(walk_busy || tbl_stream_write || scrub_stream_fix),
      .waddr     (walk_busy ? walk_index : (scrub_stream_fix ? scrub_stream_index_q :
          req_index[StreamW-1:0])),
      .wdata(walk_busy ? '0 : (scrub_stream_fix ? repl_rdata : req_wdata[MaxPorts-1:0])),
      .inject(tbl_stream_write ? req_wdata[InjectLsb+:2] : 2'b00),
      .re(repl_re || tbl_stream_read || scrub_stream_read),
      .raddr(repl_re ? repl_stream : (tbl_stream_read ? req_index[StreamW-1:0] : scrub_stream)),
      .rd_valid(front_valid[0]),
      .rdata(repl_rdata),
      .err_single(front_single[0]),
      .err_double(front_double[0])
  );

  assign repl_ports = front_double[0] ? '0 : repl_rdata & PortsPresent;

  tsn_ram_1r1w #(
      .Depth(NumStreams),
      .Width($bits(stream_cfg_t)),
      .Ecc  (1'b1)
  ) u_stream_ram (
      .clk(clk),
      .rst_n(rst_n),
      .we(walk_busy || tbl_stream_write || scrub_stream_fix),
      .waddr     (walk_busy ? walk_index : (scrub_stream_fix ? scrub_stream_index_q :
          req_index[StreamW-1:0])),
      .wdata(walk_busy ? '0 : (scrub_stream_fix ? stream_rdata : stream_wdata)),
      .inject(tbl_stream_write ? req_wdata[InjectLsb+:2] : 2'b00),
      .re(accept || tbl_stream_read || scrub_stream_read),
      .raddr(accept ? accept_stream : (tbl_stream_read ? req_index[StreamW-1:0] : scrub_stream)),
      .rd_valid(front_valid[1]),
      .rdata(stream_rdata),
      .err_single(front_single[1]),
      .err_double(front_double[1])
  );

  tsn_ram_1r1w #(
      .Depth(NumStreams),
      .Width(SeqW),
      .Ecc  (1'b1)
  ) u_seq_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (walk_busy || seq_we || scrub_seq_fix),
      .waddr     (walk_busy ? walk_index : (seq_we ? seq_waddr : scrub_stream_index_q)),
      .wdata     (walk_busy ? '0 : (seq_we ? seq_wdata : seq_rdata)),
      .inject    (tbl_seq_write ? req_wdata[InjectLsb+:2] : 2'b00),
      .re        (accept || tbl_seq_read || scrub_seq_read),
      .raddr     (accept ? accept_stream : (tbl_seq_read ? req_index[StreamW-1:0] : scrub_stream)),
      .rd_valid  (front_valid[2]),
      .rdata     (seq_rdata),
      .err_single(front_single[2]),
      .err_double(front_double[2])
  );

  // frame slots, in arrival order
  frame_desc_t [NumSlots-1:0] slot_desc;
  stream_cfg_t [NumSlots-1:0] slot_stream;
  logic [NumSlots-1:0][MaxPorts-1:0] slot_issue;
  logic [NumSlots-1:0][MaxPorts-1:0] slot_open;
  logic [NumSlots-1:0] slot_loaded;
  logic [NumSlots-1:0] slot_issued;
  logic [SlotW-1:0] wr_slot;
  logic [SlotW-1:0] rd_slot;
  logic [SlotW-1:0] issue_slot;
  logic [SlotW:0] slots_used;
  logic release_slot;
  frame_desc_t f1_desc;
  frame_desc_t f2_desc;
  logic [SlotW-1:0] f1_slot;
  logic [SlotW-1:0] f2_slot;

  assign in_ready = init_done && !f1_valid && slots_used < (SlotW + 1)'(NumSlots) && !req_quiet;
  assign accept = in_valid && in_ready;
  assign accept_stream = in_desc.stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
    end else begin
      f1_valid <= accept;
      f2_valid <= f1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      f1_desc <= in_desc;
      f1_slot <= wr_slot;
    end
    f2_desc <= f1_desc;
    f2_slot <= f1_slot;
  end

  // sequence number, generated or received, and the egress r-tag masks
  logic gen_forward_valid;
  logic [StreamW-1:0] gen_forward_stream;
  logic [SeqW-1:0] gen_forward_value;
  logic stream_known;
  logic generate_now;
  logic [SeqW-1:0] gen_value;
  frame_desc_t f2_next;
  stream_cfg_t f2_stream;

  assign stream_known = f2_desc.stream_valid && !front_double[1];
  assign f2_stream = stream_known ? stream_rdata : '0;
  assign generate_now = f2_valid && stream_known && stream_rdata.generate_seq &&
      !f2_desc.parse.rtag_valid && !front_double[2];
  assign gen_value = (gen_forward_valid && gen_forward_stream == f2_desc.stream) ?
      gen_forward_value : seq_rdata;

  always_comb begin
    f2_next = f2_desc;
    f2_next.seq_valid = generate_now || f2_desc.parse.rtag_valid;
    if (generate_now) f2_next.parse.seq = gen_value;
    f2_next.rtag_strip_mask  = f2_desc.parse.rtag_valid ? strip_ports : '0;
    f2_next.rtag_insert_mask = generate_now ? insert_ports : '0;
  end

  assign seq_we = generate_now || tbl_seq_write;
  assign seq_waddr = generate_now ? f2_desc.stream : req_index[StreamW-1:0];
  assign seq_wdata = generate_now ? gen_value + 1'b1 : req_wdata[SeqW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_forward_valid <= 1'b0;
    end else if (tbl_seq_write) begin
      gen_forward_valid <= 1'b0;
    end else if (generate_now) begin
      gen_forward_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (generate_now) begin
      gen_forward_stream <= f2_desc.stream;
      gen_forward_value  <= gen_value + 1'b1;
    end
  end

  // recovery operations of the frame at the issue pointer, lowest port first
  logic [MaxPorts-1:0] issue_mask;
  logic [PortW-1:0] issue_port;
  logic [3:0] issue_rank;
  logic frame_op_valid;
  logic frame_op_taken;
  logic issue_advance;
  op_t frame_op;

  assign issue_mask = slot_issue[issue_slot];

  // the rank counts the recovery ports below the lowest issuing one, marked by a prefix OR
  logic [MaxPorts-1:0] issue_seen;
  logic [MaxPorts-1:0] issue_below;

  always_comb begin
    logic seen;

    issue_port = '0;
    for (int p = MaxPorts - 1; p >= 0; p--) begin
      if (issue_mask[p]) issue_port = PortW'(p);
    end

    seen = 1'b0;
    for (int p = 0; p < MaxPorts; p++) begin
      seen = seen || issue_mask[p];
      issue_seen[p] = seen;
    end
    issue_below = ~issue_seen & {MaxPorts{issue_seen[MaxPorts-1]}};
    issue_rank  = 4'(count_ones(HistW'(slot_stream[issue_slot].recovery_ports & issue_below)));
  end

  assign frame_op_valid = slot_loaded[issue_slot] && !slot_issued[issue_slot] && issue_mask != '0;

  always_comb begin
    frame_op = '0;
    frame_op.kind = OpFrame;
    frame_op.entry = slot_stream[issue_slot].first_instance + InstW'(issue_rank);
    frame_op.has_seq = slot_desc[issue_slot].seq_valid;
    frame_op.seq = slot_desc[issue_slot].parse.seq;
    frame_op.slot = issue_slot;
    frame_op.port = issue_port;
  end

  assign issue_advance = slot_loaded[issue_slot] && !slot_issued[issue_slot] &&
      (issue_mask == '0 || (frame_op_taken && (issue_mask & ~(MaxPorts'(1) << issue_port)) == '0));

  // timer walk, started at every millisecond of the time
  logic [29:0] ns_q;
  logic [29:0] boundary_q;
  logic tick;
  logic tick_pending;
  logic timer_busy;
  logic [InstW-1:0] timer_index;
  logic timer_op_taken;

  assign tick = ptp_now[29:0] < ns_q || (ptp_now[29:0] >= boundary_q && boundary_q < SecondNs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_q <= '0;
      boundary_q <= MsecNs;
      tick_pending <= 1'b0;
      timer_busy <= 1'b0;
      timer_index <= '0;
    end else begin
      ns_q <= ptp_now[29:0];
      if (ptp_now[29:0] < ns_q) begin
        boundary_q <= MsecNs;
      end else if (tick) begin
        boundary_q <= boundary_q + MsecNs;
      end
      if (!timer_busy && tick_pending && init_done) begin
        timer_busy   <= 1'b1;
        timer_index  <= '0;
        tick_pending <= tick;
      end else if (tick) begin
        tick_pending <= 1'b1;
      end
      if (timer_op_taken) begin
        timer_index <= timer_index + 1'b1;
        if (timer_index == InstW'(NumInstances - 1)) timer_busy <= 1'b0;
      end
    end
  end

  // one operation a cycle: table, then frame, then timer, then scrub
  logic scrub_pipe_valid;
  logic scrub_pipe_issue;
  logic pipe_ready;
  logic pipe_valid;
  op_t  pipe_op;
  op_t  table_op;

  always_comb begin
    table_op = '0;
    table_op.entry = req_index[InstW-1:0];
    table_op.table_op = 1'b1;
    table_op.clear = (req_sel == SelCountLow) ? 2'b01 : 2'b10;
    if (!req_write) begin
      table_op.kind = OpRead;
    end else if (req_sel == SelCountLow || req_sel == SelCountHigh) begin
      table_op.kind = OpClear;
    end else begin
      table_op.kind = OpReset;
    end
  end

  always_comb begin
    tbl_op_taken = 1'b0;
    frame_op_taken = 1'b0;
    timer_op_taken = 1'b0;
    pipe_valid = 1'b0;
    pipe_op = '0;
    if (tbl_op_valid) begin
      pipe_valid = 1'b1;
      pipe_op = table_op;
      tbl_op_taken = pipe_ready;
    end else if (frame_op_valid) begin
      pipe_valid = 1'b1;
      pipe_op = frame_op;
      frame_op_taken = pipe_ready;
    end else if (timer_busy) begin
      pipe_valid = 1'b1;
      pipe_op = '0;
      pipe_op.kind = OpTimer;
      pipe_op.entry = timer_index;
      timer_op_taken = pipe_ready;
    end else if (scrub_pipe_valid) begin
      pipe_valid = 1'b1;
      pipe_op = '0;
      pipe_op.kind = OpRead;
      pipe_op.entry = InstW'(scrub_req.index);
    end
  end

  fault_t [2:0] pipe_fault;

  tsn_frer_pipe u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (pipe_valid),
      .op_ready         (pipe_ready),
      .op               (pipe_op),
      .cfg_we           (tbl_cfg_write),
      .cfg_waddr        (req_index[InstW-1:0]),
      .cfg_wdata        (inst_cfg_t'(req_wdata[$bits(inst_cfg_t)-1:0])),
      .cfg_inject       (req_wdata[InjectLsb+:2]),
      .done_valid       (pipe_done_valid),
      .done_op          (pipe_done_op),
      .done_pass        (pipe_done_pass),
      .done_error       (pipe_done_error),
      .done_cfg         (pipe_done_cfg),
      .done_state       (pipe_done_state),
      .done_count       (pipe_done_count),
      .done_scrub_cancel(pipe_done_scrub_cancel),
      .fault_events     (pipe_fault),
      .init_done        (pipe_init_done)
  );

  // scrub requests, one at a time
  // Streams and generation counters are answered three cycles after the request is taken,
  // recovery instances six cycles after, when their operation has committed.
  logic scrub_busy_q;
  logic scrub_front_free;
  logic scrub_pipe_free;
  logic scrub_pipe_done;

  assign scrub_front_free = init_done && !repl_re && !accept && !tbl_stream_read && !tbl_seq_read;
  assign scrub_pipe_free = init_done && pipe_ready && !tbl_op_valid && !frame_op_valid &&
      !timer_busy;
  assign scrub_pipe_valid = scrub_req.valid && !scrub_busy_q &&
      scrub_req.table_sel == ScrubInstances && scrub_pipe_free;

  always_comb begin
    scrub_rsp.ready = 1'b0;
    if (!scrub_busy_q) begin
      unique case (scrub_req.table_sel)
        ScrubStreams, ScrubSequence: scrub_rsp.ready = scrub_front_free;
        ScrubInstances: scrub_rsp.ready = scrub_pipe_free;
        default: scrub_rsp.ready = init_done;
      endcase
    end
  end

  assign scrub_front_read = scrub_req.valid && scrub_rsp.ready &&
      (scrub_req.table_sel == ScrubStreams || scrub_req.table_sel == ScrubSequence);
  assign scrub_pipe_issue = scrub_pipe_valid;
  assign scrub_pipe_done = pipe_done_valid && pipe_done_op.kind == OpRead && !pipe_done_op.table_op;

  logic [2:1] scrub_other_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q <= 1'b0;
      scrub_other_q <= '0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
    end else begin
      scrub_other_q <= {
        scrub_other_q[1],
        scrub_req.valid && scrub_rsp.ready && !scrub_front_read && !scrub_pipe_issue
      };
      if (scrub_req.valid && scrub_rsp.ready) begin
        scrub_busy_q <= 1'b1;
      end else if (scrub_stream_q[2] || scrub_seq_q[2] || scrub_other_q[2] || scrub_pipe_done) begin
        scrub_busy_q <= 1'b0;
      end
      scrub_rsp.done <= scrub_stream_q[2] || scrub_seq_q[2] || scrub_other_q[2] || scrub_pipe_done;
      scrub_rsp.cancelled <= scrub_front_cancel || (scrub_pipe_done && pipe_done_scrub_cancel);
    end
  end

  // slot bookkeeping
  logic frame_done;

  assign frame_done = pipe_done_valid && pipe_done_op.kind == OpFrame;
  assign out_valid = slot_loaded[rd_slot] && slot_issued[rd_slot] && slot_open[rd_slot] == '0;
  assign release_slot = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot <= '0;
      rd_slot <= '0;
      issue_slot <= '0;
      slots_used <= '0;
      slot_loaded <= '0;
      slot_issued <= '0;
      slot_issue <= '0;
      slot_open <= '0;
    end else begin
      if (accept) wr_slot <= wr_slot + 1'b1;
      if (release_slot) rd_slot <= rd_slot + 1'b1;
      if (issue_advance) issue_slot <= issue_slot + 1'b1;
      slots_used <= slots_used + (SlotW + 1)'(accept) - (SlotW + 1)'(release_slot);
      if (f2_valid) begin
        slot_loaded[f2_slot] <= 1'b1;
        slot_issued[f2_slot] <= 1'b0;
        slot_issue[f2_slot]  <= f2_stream.recovery_ports & f2_desc.admit_mask & PortsPresent;
        slot_open[f2_slot]   <= '0;
      end
      if (frame_op_taken) begin
        slot_issue[issue_slot][issue_port] <= 1'b0;
        slot_open[issue_slot][issue_port]  <= 1'b1;
      end
      if (issue_advance) slot_issued[issue_slot] <= 1'b1;
      if (frame_done) slot_open[pipe_done_op.slot][pipe_done_op.port] <= 1'b0;
      if (release_slot) slot_loaded[rd_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (f2_valid) begin
      slot_desc[f2_slot]   <= f2_next;
      slot_stream[f2_slot] <= f2_stream;
    end
    if (frame_done && !pipe_done_pass) begin
      slot_desc[pipe_done_op.slot].admit_mask[pipe_done_op.port] <= 1'b0;
    end
  end

  always_comb begin
    out_desc = slot_desc[rd_slot];
    if (out_desc.drop == DropNone && out_desc.admit_mask == '0) begin
      out_desc.drop = DropFrer;
    end
  end

  // table responses
  logic [127:0] op_rdata;

  always_comb begin
    unique case (req_sel)
      SelConfig: op_rdata = 128'(pipe_done_cfg);
      SelState: op_rdata = 128'(pipe_done_state);
      SelCountLow: op_rdata = pipe_done_count.count[3:0];
      SelCountHigh: op_rdata = pipe_done_count.count[7:4];
      default:
      op_rdata = {
        32'd0,
        pipe_done_count.reset_left,
        pipe_done_count.period_left,
        pipe_done_count.latent_base,
        pipe_done_count.latent_diff
      };
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (tbl_op_done) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= pipe_done_error;
        tbl_rsp.rdata <= req_write ? '0 : op_rdata;
      end else if (stream_read_pending[2]) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= front_double[0] || front_double[1];
        tbl_rsp.rdata <= 128'({stream_rdata, repl_rdata});
      end else if (seq_read_pending[2]) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= front_double[2];
        tbl_rsp.rdata <= 128'(seq_rdata);
      end else if (tbl_immediate) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= req_bad;
        tbl_rsp.rdata <= (tbl_rule && !req_write) ? 128'(port_rule[req_index[PortW-1:0]]) : '0;
      end
    end
  end

  // faults
  fault_t [3:0] fault_events;
  logic [StreamW-1:0] front_raddr_q[2:1];
  logic [2:0] front_error;

  always_ff @(posedge clk) begin
    front_raddr_q[1] <= accept ? accept_stream : (repl_re ? repl_stream :
        (scrub_front_read ? scrub_stream : req_index[StreamW-1:0]));
    front_raddr_q[2] <= front_raddr_q[1];
  end

  assign front_error = front_valid & (front_single | front_double);

  always_comb begin
    fault_events[2:0] = pipe_fault;
    fault_events[3] = '0;
    fault_events[3].valid = |front_error;
    fault_events[3].fault_class = |(front_valid & front_double) ? FaultUncorrectable :
        FaultCorrected;
    fault_events[3].unit = UnitFrer;
    fault_events[3].index = {2'd2, 4'(front_error), front_raddr_q[2]};
  end

  tsn_fwd_fault #(
      .Sources(4)
  ) u_fault (
      .clk     (clk),
      .rst_n   (rst_n),
      .event_in(fault_events),
      .fault   (fault)
  );

  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_desc
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ));

  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !in_ready);

  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= (SlotW + 1)'(NumSlots));

  assert property (@(posedge clk) disable iff (!rst_n) f2_valid |-> !slot_loaded[f2_slot]);

  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done |-> slot_open[pipe_done_op.slot][pipe_done_op.port]);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_desc.admit_mask & ~slot_desc[rd_slot].admit_mask) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |-> !req_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_stream_fix |-> !tbl_stream_write && !walk_busy);

  assert property (@(posedge clk) disable iff (!rst_n) scrub_seq_fix |-> !seq_we && !walk_busy);

  assert property (@(posedge clk) disable iff (!rst_n) scrub_pipe_issue |-> pipe_ready);

endmodule
