module tsn_fwd #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NumStreams = 1 << tsn_pkg::StreamW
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

    // only the forwarding fields of the shared configuration are read here
    // verilator lint_off UNUSEDSIGNAL
    input tsn_pkg::csr_cfg_t                         csr_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic              [tsn_pkg::MaxPorts-1:0] port_up,

    // replication list of the stream, answered by the FRER unit two cycles after the read
    output logic                         repl_re,
    output logic [ tsn_pkg::StreamW-1:0] repl_stream,
    input  logic [tsn_pkg::MaxPorts-1:0] repl_ports,

    input  req_t            tbl_req,
    output rsp_t            tbl_rsp,
    output tsn_pkg::fault_t fault,
    output logic            init_done,

    // fail-safe forwarding and scrubbing, from the safety unit
    input  logic                                 fail_safe,
    input  logic                [NumStreams-1:0] fail_safe_mark,
    output logic                                 fail_safe_drop,
    input  tsn_pkg::scrub_req_t                  scrub_req,
    output tsn_pkg::scrub_rsp_t                  scrub_rsp,

    // drops of this unit by ingress port, for the statistics
    output logic [tsn_pkg::num_ports(Cfg)-1:0] vlan_drop,
    output logic [tsn_pkg::num_ports(Cfg)-1:0] fail_safe_port_drop
);

  import tsn_pkg::num_ports;
  import tsn_pkg::fdb_entry_t;
  import tsn_pkg::host_port;
  import tsn_pkg::MaxPorts;
  import tsn_pkg::MacW;
  import tsn_pkg::VidW;
  import tsn_pkg::PortW;
  import tsn_pkg::ClassW;
  import tsn_pkg::drop_e;
  import tsn_pkg::DropNone;
  import tsn_pkg::DropFilter;
  import tsn_pkg::frame_desc_t;
  import tsn_pkg::fault_t;
  import tsn_pkg::FaultCorrected;
  import tsn_pkg::FaultUncorrectable;
  import tsn_pkg::UnitFwd;

  localparam int unsigned NumPorts = num_ports(Cfg);
  localparam int unsigned FdbSets = Cfg.fdb_sets;
  localparam int unsigned SetW = $clog2(FdbSets);
  localparam int unsigned FdbIndexW = SetW + 2;
  localparam int unsigned NumMcast = Cfg.num_mcast;
  localparam int unsigned McastW = $clog2(NumMcast);
  localparam int unsigned NumVlans = 1 << VidW;
  localparam int unsigned FdbEntryW = 72;
  localparam int unsigned VlanEntryW = 1 + 2 * MaxPorts;
  localparam int unsigned Slots = 6;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LastStage = 9;
  localparam int unsigned FaultSources = 6;
  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NumPorts) - 1);

  localparam logic [3:0] TableFdb = 4'd0;
  localparam logic [3:0] TableVlan = 4'd1;
  localparam logic [3:0] TableMcast = 4'd2;
  localparam int unsigned InjectLsb = 126;

  typedef struct packed {
    logic valid;
    logic [MaxPorts-1:0] untagged;
    logic [MaxPorts-1:0] member;
  } vlan_entry_t;

  typedef enum logic [1:0] {
    DestFlood  = 2'd0,
    DestPort   = 2'd1,
    DestGroup  = 2'd2,
    DestDirect = 2'd3
  } dest_e;

  // per frame context, filled in as the frame moves down the stages
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic active;
    logic direct;
    logic [PortW-1:0] port;
    logic [MaxPorts-1:0] host_mask;
    logic stream_valid;
    logic [tsn_pkg::StreamW-1:0] stream;
    logic blocked;
    logic [MacW-1:0] dmac;
    logic [MacW-1:0] smac;
    logic has_tag;
    logic [VidW-1:0] tag_vid;
    logic [2:0] tag_pcp;
    logic ipv_valid;
    logic [2:0] ipv;
    logic [VidW-1:0] vid;
    logic [2:0] pcp;
    logic [ClassW-1:0] tclass;
    logic [VidW-1:0] key_vid;
    logic [SetW-1:0] da_set;
    logic [SetW-1:0] sa_set;
    logic broadcast;
    logic learn_candidate;
    logic [MaxPorts-1:0] member;
    logic [MaxPorts-1:0] untag;
    logic filtered;
    dest_e dest;
    logic [MaxPorts-1:0] dest_port;
    logic repl_read;
    logic [MaxPorts-1:0] repl;
  } ctx_t;

  typedef struct packed {
    drop_e drop;
    logic [VidW-1:0] vid;
    logic [2:0] pcp;
    logic [ClassW-1:0] tclass;
    logic [MaxPorts-1:0] port_mask;
    logic [MaxPorts-1:0] untag_mask;
    logic apply;
  } result_t;

  // Set index: bit i is the parity of the key bits whose position is i modulo the index width,
  // over the key {vid, mac}.
  function automatic logic [SetW-1:0] fdb_hash(logic [MacW-1:0] mac, logic [VidW-1:0] vid);
    logic [VidW+MacW-1:0] key;
    logic [SetW-1:0] hash;
    key  = {vid, mac};
    hash = '0;
    for (int j = 0; j < VidW + MacW; j++) begin
      hash[j%SetW] ^= key[j];
    end
    return hash;
  endfunction

  function automatic logic [MaxPorts-1:0] port_bit(logic [7:0] port);
    return (port < 8'(NumPorts)) ? MaxPorts'(1) << port : '0;
  endfunction

  // initialisation walk of the VLAN and group tables
  logic            fdb_init_done;
  logic            walk_busy;
  logic [VidW-1:0] walk_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy  <= 1'b1;
      walk_index <= '0;
      init_done  <= 1'b0;
    end else begin
      if (walk_busy) begin
        walk_index <= walk_index + 1'b1;
        if (walk_index == VidW'(NumVlans - 1)) walk_busy <= 1'b0;
      end
      init_done <= !walk_busy && fdb_init_done;
    end
  end

  // frame slots: the descriptor waits here while its result is worked out
  logic                      accept;
  logic                      release_slot;
  logic        [  SlotW-1:0] wr_slot;
  logic        [  SlotW-1:0] rd_slot;
  logic        [    SlotW:0] slots_used;
  frame_desc_t [  Slots-1:0] slot_desc;
  result_t     [  Slots-1:0] slot_result;
  logic        [  Slots-1:0] slot_done;
  logic        [LastStage:1] stage_valid;
  ctx_t s1, s2, s3, s4, s5, s6, s7, s8;
  // one context type for every stage, fields no longer needed are trimmed by synthesis
  // verilator lint_off UNUSEDSIGNAL
  ctx_t    s9;
  // verilator lint_on UNUSEDSIGNAL
  result_t result;

  assign in_ready = init_done && !stage_valid[1] && slots_used < (SlotW + 1)'(Slots);
  assign accept = in_valid && in_ready;
  assign out_valid = slot_done[rd_slot];
  assign release_slot = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot <= '0;
      rd_slot <= '0;
      slots_used <= '0;
      slot_done <= '0;
    end else begin
      if (accept) wr_slot <= (wr_slot == SlotW'(Slots - 1)) ? '0 : wr_slot + 1'b1;
      if (release_slot) rd_slot <= (rd_slot == SlotW'(Slots - 1)) ? '0 : rd_slot + 1'b1;
      slots_used <= slots_used + (SlotW + 1)'(accept) - (SlotW + 1)'(release_slot);
      for (int i = 0; i < Slots; i++) begin
        if (stage_valid[LastStage] && s9.slot == SlotW'(i)) begin
          slot_done[i] <= 1'b1;
        end else if (release_slot && rd_slot == SlotW'(i)) begin
          slot_done[i] <= 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    always_ff @(posedge clk) begin
      if (accept && wr_slot == SlotW'(i)) slot_desc[i] <= in_desc;
      if (stage_valid[LastStage] && s9.slot == SlotW'(i)) slot_result[i] <= result;
    end
  end

  always_comb begin
    out_desc = slot_desc[rd_slot];
    if (slot_result[rd_slot].apply) begin
      out_desc.drop = slot_result[rd_slot].drop;
      out_desc.vid = slot_result[rd_slot].vid;
      out_desc.pcp = slot_result[rd_slot].pcp;
      out_desc.tclass = slot_result[rd_slot].tclass;
      out_desc.port_mask = slot_result[rd_slot].port_mask;
      out_desc.untag_mask = slot_result[rd_slot].untag_mask;
      out_desc.rtag_strip_mask = '0;
    end
  end

  // stage valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LastStage-1:1], accept};
    end
  end

  // capture
  ctx_t captured;

  always_comb begin
    captured = '0;
    captured.slot = wr_slot;
    captured.active = in_desc.drop == DropNone;
    captured.port = in_desc.in_port;
    captured.direct = in_desc.in_port == PortW'(host_port(Cfg)) && in_desc.host_mask != '0;
    captured.host_mask = in_desc.host_mask;
    captured.stream_valid = in_desc.stream_valid;
    captured.stream = in_desc.stream;
    captured.dmac = in_desc.parse.dmac;
    captured.smac = in_desc.parse.smac;
    captured.has_tag = in_desc.parse.vlan_valid;
    captured.tag_vid = in_desc.parse.vid;
    captured.tag_pcp = in_desc.parse.pcp;
    captured.ipv_valid = in_desc.ipv_valid;
    captured.ipv = in_desc.ipv;
    captured.repl_read = repl_re;
  end

  // replication list read
  ctx_t s2_next;

  assign repl_re = accept && in_desc.drop == DropNone && in_desc.stream_valid;
  assign repl_stream = in_desc.stream;

  always_comb begin
    s2_next = s2;
    s2_next.repl = s2.repl_read ? repl_ports : '0;
  end

  // stage 1: VLAN and class of the frame, set indices, VLAN table read
  ctx_t s1_next;
  logic [VidW-1:0] port_pvid;

  always_comb begin
    s1_next   = s1;
    port_pvid = csr_cfg.pvid[s1.port];
    if (csr_cfg.vlan_aware) begin
      s1_next.vid = (s1.has_tag && s1.tag_vid != '0) ? s1.tag_vid : port_pvid;
      s1_next.key_vid = s1_next.vid;
    end else begin
      s1_next.vid = s1.has_tag ? s1.tag_vid : port_pvid;
      s1_next.key_vid = '0;
    end
    s1_next.pcp = s1.has_tag ? s1.tag_pcp : csr_cfg.default_pcp[s1.port];
    // the stream gate's internal priority value replaces the priority for the class only, the
    // tag keeps its pcp
    s1_next.tclass = csr_cfg.pcp_class[s1.ipv_valid?s1.ipv : s1_next.pcp];
    s1_next.da_set = fdb_hash(s1.dmac, s1_next.key_vid);
    s1_next.sa_set = fdb_hash(s1.smac, s1_next.key_vid);
    s1_next.broadcast = &s1.dmac;
    s1_next.blocked = s1.active && fail_safe && !(s1.stream_valid && fail_safe_mark[s1.stream]);
    // the I/G bit is the least significant bit of the first address octet
    s1_next.learn_candidate = s1.active && !s1.direct && csr_cfg.learn_enable[s1.port]
        && !s1.smac[MacW-8];
  end

  // stage 3: membership and ingress filter from the VLAN entry, learning update issued
  ctx_t s3_next;
  vlan_entry_t vlan_rdata;
  logic vlan_rd_valid;
  logic vlan_single;
  logic vlan_double;
  logic vlan_usable;

  always_comb begin
    s3_next = s3;
    vlan_usable = vlan_rdata.valid && !vlan_double;
    if (csr_cfg.vlan_aware) begin
      s3_next.member = vlan_usable ? vlan_rdata.member : '0;
      s3_next.untag  = vlan_usable ? vlan_rdata.untagged : '0;
    end else begin
      s3_next.member = '1;
      s3_next.untag  = '0;
    end
    s3_next.filtered = s3.active && !s3.direct && csr_cfg.ingress_filter[s3.port]
        && !s3_next.member[s3.port];
  end

  // stage 7: destination from the lookup result, group table read
  ctx_t s7_next;
  logic lookup_valid;
  logic lookup_hit;
  // only the destination fields of the entry decide the port mask
  // verilator lint_off UNUSEDSIGNAL
  fdb_entry_t lookup_entry;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    s7_next = s7;
    s7_next.dest_port = port_bit(lookup_entry.dest);
    if (s7.direct) begin
      s7_next.dest = DestDirect;
    end else if (s7.broadcast || !lookup_hit) begin
      s7_next.dest = DestFlood;
    end else if (lookup_entry.mcast) begin
      s7_next.dest = DestGroup;
    end else begin
      s7_next.dest = DestPort;
    end
  end

  // stage 9: final port mask
  logic [MaxPorts-1:0] group_rdata;
  logic group_rd_valid;
  logic group_single;
  logic group_double;
  logic [MaxPorts-1:0] usable_ports;
  logic [MaxPorts-1:0] dest_mask;

  always_comb begin
    usable_ports = csr_cfg.port_enable & port_up & PortsPresent & ~port_bit(8'(s9.port));
    unique case (s9.dest)
      DestPort: dest_mask = s9.dest_port & s9.member;
      DestGroup: dest_mask = (group_double ? '1 : group_rdata) & s9.member;
      DestDirect: dest_mask = s9.host_mask;
      default: dest_mask = s9.member;
    endcase
    // a stream with a replication list goes to the ports of the list
    if (s9.repl != '0 && s9.dest != DestDirect) begin
      dest_mask = s9.repl & s9.member;
    end
    result.apply = s9.active;
    result.drop = (s9.filtered || s9.blocked) ? DropFilter : DropNone;
    result.vid = s9.vid;
    result.pcp = s9.pcp;
    result.tclass = s9.tclass;
    result.port_mask = (s9.filtered || s9.blocked) ? '0 : dest_mask & usable_ports;
    result.untag_mask = s9.untag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_safe_drop <= 1'b0;
      vlan_drop <= '0;
      fail_safe_port_drop <= '0;
    end else begin
      fail_safe_drop <= stage_valid[LastStage] && s9.blocked;
      for (int port = 0; port < NumPorts; port++) begin
        vlan_drop[port] <= stage_valid[LastStage] && s9.filtered && s9.port == PortW'(port);
        fail_safe_port_drop[port] <= stage_valid[LastStage] && s9.blocked && !s9.filtered &&
            s9.port == PortW'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    s1 <= captured;
    s2 <= s1_next;
    s3 <= s2_next;
    s4 <= s3_next;
    s5 <= s4;
    s6 <= s5;
    s7 <= s6;
    s8 <= s7_next;
    s9 <= s8;
  end

  // table access requests wait here for a free slot of their table
  logic                 req_valid;
  logic                 req_write;
  logic [          3:0] req_table;
  logic [         15:0] req_index;
  // write data bits above the entry and below the inject field are ignored
  // verilator lint_off UNUSEDSIGNAL
  logic [        127:0] req_wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic                 req_fdb;
  logic                 req_vlan;
  logic                 req_group;
  logic                 req_bad;
  logic                 fdb_tbl_ready;
  logic                 fdb_tbl_done;
  logic                 fdb_tbl_error;
  logic [FdbEntryW-1:0] fdb_tbl_rdata;
  logic                 vlan_tbl_read;
  logic                 vlan_tbl_write;
  logic                 group_tbl_read;
  logic                 group_tbl_write;
  logic                 req_taken;
  logic [          2:1] vlan_tbl_pending;
  logic [          2:1] group_tbl_pending;
  logic                 write_done;

  assign req_fdb = req_table == TableFdb && req_index < 16'(FdbSets * 4);
  assign req_vlan = req_table == TableVlan && req_index < 16'(NumVlans);
  assign req_group = req_table == TableMcast && req_index < 16'(NumMcast);
  assign req_bad = !req_fdb && !req_vlan && !req_group;

  assign vlan_tbl_read = init_done && req_valid && req_vlan && !req_write && !stage_valid[1];
  assign vlan_tbl_write = init_done && req_valid && req_vlan && req_write;
  assign group_tbl_read = init_done && req_valid && req_group && !req_write && !stage_valid[7];
  assign group_tbl_write = init_done && req_valid && req_group && req_write;
  assign req_taken = (req_valid && req_fdb && fdb_tbl_ready) || vlan_tbl_read || vlan_tbl_write
      || group_tbl_read || group_tbl_write || (init_done && req_valid && req_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      vlan_tbl_pending <= '0;
      group_tbl_pending <= '0;
      write_done <= 1'b0;
    end else begin
      if (tbl_req.valid) begin
        req_valid <= 1'b1;
      end else if (req_taken) begin
        req_valid <= 1'b0;
      end
      vlan_tbl_pending <= {vlan_tbl_pending[1], vlan_tbl_read};
      group_tbl_pending <= {group_tbl_pending[1], group_tbl_read};
      write_done <= vlan_tbl_write || group_tbl_write || (init_done && req_valid && req_bad);
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req.valid) begin
      req_write <= tbl_req.write;
      req_table <= tbl_req.table_sel;
      req_index <= tbl_req.index;
      req_wdata <= tbl_req.wdata;
    end
  end

  logic rsp_error_bad;

  always_ff @(posedge clk) begin
    rsp_error_bad <= req_bad;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (fdb_tbl_done) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= fdb_tbl_error;
        tbl_rsp.rdata <= 128'(fdb_tbl_rdata);
      end else if (vlan_tbl_pending[2]) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= vlan_double;
        tbl_rsp.rdata <= 128'(vlan_rdata);
      end else if (group_tbl_pending[2]) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= group_double;
        tbl_rsp.rdata <= 128'(group_rdata);
      end else if (write_done) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= rsp_error_bad;
      end
    end
  end

  // scrub requests, one at a time
  // FDB sets are answered five cycles after the request is taken, VLAN and group words three
  // cycles after, in a read slot that frames and table reads leave free.
  fault_t [       3:0] fdb_fault;
  logic                fdb_scrub_ready;
  logic                fdb_scrub_done;
  logic                fdb_scrub_cancel;
  logic                scrub_busy_q;
  logic                scrub_take;
  logic                vlan_scrub_read;
  logic                vlan_scrub_fix;
  logic   [  VidW-1:0] vlan_scrub_index;
  logic                vlan_scrub_done;
  logic                vlan_scrub_cancel;
  logic                group_scrub_read;
  logic                group_scrub_fix;
  logic   [McastW-1:0] group_scrub_index;
  logic                group_scrub_done;
  logic                group_scrub_cancel;
  logic                group_frame_read;

  always_comb begin
    scrub_rsp.ready = 1'b0;
    if (init_done && !scrub_busy_q) begin
      unique case (scrub_req.table_sel)
        TableFdb: scrub_rsp.ready = fdb_scrub_ready;
        TableVlan:
        scrub_rsp.ready = !stage_valid[1] && !vlan_tbl_read && scrub_req.index < 16'(NumVlans);
        TableMcast:
        scrub_rsp.ready = !group_frame_read && !group_tbl_read && scrub_req.index < 16'(NumMcast);
        default: scrub_rsp.ready = 1'b0;
      endcase
    end
  end

  assign scrub_take = scrub_req.valid && scrub_rsp.ready;
  assign vlan_scrub_read = scrub_take && scrub_req.table_sel == TableVlan;
  assign group_scrub_read = scrub_take && scrub_req.table_sel == TableMcast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q <= 1'b0;
    end else if (scrub_take) begin
      scrub_busy_q <= 1'b1;
    end else if (scrub_rsp.done) begin
      scrub_busy_q <= 1'b0;
    end
  end

  assign scrub_rsp.done = fdb_scrub_done || vlan_scrub_done || group_scrub_done;
  assign scrub_rsp.cancelled = fdb_scrub_cancel || vlan_scrub_cancel || group_scrub_cancel;

  tsn_fwd_scrub #(
      .IndexW(VidW)
  ) u_vlan_scrub (
      .clk        (clk),
      .rst_n      (rst_n),
      .read       (vlan_scrub_read),
      .read_index (scrub_req.index[VidW-1:0]),
      .rd_single  (vlan_single),
      .rd_double  (vlan_double),
      .write_valid(walk_busy || vlan_tbl_write),
      .write_index(walk_busy ? walk_index : req_index[VidW-1:0]),
      .fix_valid  (vlan_scrub_fix),
      .fix_index  (vlan_scrub_index),
      .done       (vlan_scrub_done),
      .cancelled  (vlan_scrub_cancel)
  );

  tsn_fwd_scrub #(
      .IndexW(McastW)
  ) u_group_scrub (
      .clk        (clk),
      .rst_n      (rst_n),
      .read       (group_scrub_read),
      .read_index (scrub_req.index[McastW-1:0]),
      .rd_single  (group_single),
      .rd_double  (group_double),
      .write_valid((walk_busy && walk_index < VidW'(NumMcast)) || group_tbl_write),
      .write_index(walk_busy ? walk_index[McastW-1:0] : req_index[McastW-1:0]),
      .fix_valid  (group_scrub_fix),
      .fix_index  (group_scrub_index),
      .done       (group_scrub_done),
      .cancelled  (group_scrub_cancel)
  );

  // learning and aging table

  tsn_fwd_fdb #(
      .Cfg(Cfg)
  ) u_fdb (
      .clk(clk),
      .rst_n(rst_n),
      .age_enable(csr_cfg.age_enable),
      .age_period(csr_cfg.age_period),
      .frame_valid(stage_valid[2] || stage_valid[3]),
      .frame_learn(stage_valid[3]),
      .frame_learn_ok(s3.learn_candidate && !s3_next.filtered),
      .frame_set(stage_valid[3] ? s3.sa_set : s2.da_set),
      .frame_mac(stage_valid[3] ? s3.smac : s2.dmac),
      .frame_vid(stage_valid[3] ? s3.key_vid : s2.key_vid),
      .frame_port(s3.port),
      .lookup_valid(lookup_valid),
      .lookup_hit(lookup_hit),
      .lookup_entry(lookup_entry),
      .tbl_valid(req_valid && req_fdb),
      .tbl_ready(fdb_tbl_ready),
      .tbl_write(req_write),
      .tbl_index(req_index[FdbIndexW-1:0]),
      .tbl_wdata(req_wdata[FdbEntryW-1:0]),
      .tbl_inject(req_wdata[InjectLsb+:2]),
      .tbl_done(fdb_tbl_done),
      .tbl_error(fdb_tbl_error),
      .tbl_rdata(fdb_tbl_rdata),
      .scrub_valid   (scrub_req.valid && scrub_req.table_sel == TableFdb && init_done &&
          !scrub_busy_q),
      .scrub_ready(fdb_scrub_ready),
      .scrub_set(scrub_req.index[SetW-1:0]),
      .scrub_done(fdb_scrub_done),
      .scrub_cancel(fdb_scrub_cancel),
      .init_done(fdb_init_done),
      .fault(fdb_fault)
  );

  // VLAN table, by VID
  logic [VidW-1:0] vlan_raddr;
  logic [2:1][VidW-1:0] vlan_raddr_delay;

  assign vlan_raddr = vlan_tbl_read ? req_index[VidW-1:0] :
      (vlan_scrub_read ? scrub_req.index[VidW-1:0] : s1_next.vid);

  tsn_ram_1r1w #(
      .Depth(NumVlans),
      .Width(VlanEntryW),
      .Ecc  (1)
  ) u_vlan_ram (
      .clk(clk),
      .rst_n(rst_n),
      .we(walk_busy || vlan_tbl_write || vlan_scrub_fix),
      .waddr(walk_busy ? walk_index : (vlan_scrub_fix ? vlan_scrub_index : req_index[VidW-1:0])),
      .wdata(walk_busy ? '0 : (vlan_scrub_fix ? vlan_rdata : req_wdata[VlanEntryW-1:0])),
      .inject(vlan_tbl_write ? req_wdata[InjectLsb+:2] : 2'b00),
      .re(stage_valid[1] || vlan_tbl_read || vlan_scrub_read),
      .raddr(vlan_raddr),
      .rd_valid(vlan_rd_valid),
      .rdata(vlan_rdata),
      .err_single(vlan_single),
      .err_double(vlan_double)
  );

  // multicast group table
  logic [McastW-1:0] group_raddr;
  logic [2:1][McastW-1:0] group_raddr_delay;

  assign group_frame_read = stage_valid[7] && s7_next.dest == DestGroup;
  assign group_raddr = group_tbl_read ? req_index[McastW-1:0] :
      (group_scrub_read ? scrub_req.index[McastW-1:0] : lookup_entry.dest[McastW-1:0]);

  tsn_ram_1r1w #(
      .Depth(NumMcast),
      .Width(MaxPorts),
      .Ecc  (1)
  ) u_group_ram (
      .clk(clk),
      .rst_n(rst_n),
      .we((walk_busy && walk_index < VidW'(NumMcast)) || group_tbl_write || group_scrub_fix),
      .waddr     (walk_busy ? walk_index[McastW-1:0] : (group_scrub_fix ? group_scrub_index :
          req_index[McastW-1:0])),
      .wdata(walk_busy ? '0 : (group_scrub_fix ? group_rdata : req_wdata[MaxPorts-1:0])),
      .inject(group_tbl_write ? req_wdata[InjectLsb+:2] : 2'b00),
      .re(group_frame_read || group_tbl_read || group_scrub_read),
      .raddr(group_raddr),
      .rd_valid(group_rd_valid),
      .rdata(group_rdata),
      .err_single(group_single),
      .err_double(group_double)
  );

  always_ff @(posedge clk) begin
    vlan_raddr_delay  <= {vlan_raddr_delay[1], vlan_raddr};
    group_raddr_delay <= {group_raddr_delay[1], group_raddr};
  end

  // fault events: four FDB ways, VLAN table, group table
  fault_t [FaultSources-1:0] fault_events;

  always_comb begin
    fault_events[3:0] = fdb_fault;
    fault_events[4].valid = vlan_rd_valid && (vlan_single || vlan_double);
    fault_events[4].fault_class = vlan_double ? FaultUncorrectable : FaultCorrected;
    fault_events[4].unit = UnitFwd;
    fault_events[4].index = {2'(TableVlan), 14'(vlan_raddr_delay[2])};
    fault_events[5].valid = group_rd_valid && (group_single || group_double);
    fault_events[5].fault_class = group_double ? FaultUncorrectable : FaultCorrected;
    fault_events[5].unit = UnitFwd;
    fault_events[5].index = {2'(TableMcast), 14'(group_raddr_delay[2])};
  end

  tsn_fwd_fault #(
      .Sources(FaultSources)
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

  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !in_ready);

  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= (SlotW + 1)'(Slots));

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[7] == lookup_valid);

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[9] |-> !slot_done[s9.slot]);

  assert property (@(posedge clk) disable iff (!rst_n)
      accept && in_desc.drop == DropNone |-> in_desc.in_port < PortW'(NumPorts));

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_desc.drop == DropNone |-> (out_desc.port_mask & ~PortsPresent) == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && slot_result[rd_slot].apply |->
      (out_desc.port_mask & MaxPorts'(1) << out_desc.in_port) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |-> !req_valid);

endmodule
