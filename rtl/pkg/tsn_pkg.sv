package tsn_pkg;

  // fixed sizes
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatBits = 256;
  localparam int unsigned CellBeats = 4;
  localparam int unsigned CellBytes = 128;
  localparam int unsigned CellBits = 1024;
  localparam int unsigned WordBits = 64;
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned MaxFrameBytes = 1522;
  localparam int unsigned CutBytes = 1536;
  localparam int unsigned MaxFrameCells = 12;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned MaxPorts = 13;
  localparam int unsigned MaxLinePorts = 12;
  localparam int unsigned MaxSources = 25;
  localparam int unsigned MaxContexts = 25;

  // field widths
  localparam int unsigned CellIdW = 13;
  localparam int unsigned CopyIdW = 14;
  localparam int unsigned FrameLenW = 11;
  localparam int unsigned PortW = 4;
  localparam int unsigned ClassW = 3;
  localparam int unsigned QueueW = 7;
  localparam int unsigned SourceW = 5;
  localparam int unsigned ContextW = 5;
  localparam int unsigned TagW = 4;
  localparam int unsigned PtpW = 80;
  localparam int unsigned MacW = 48;
  localparam int unsigned VidW = 12;
  localparam int unsigned StreamW = 10;
  localparam int unsigned SeqW = 16;
  localparam int unsigned CellCountW = 14;

  // build configuration
  typedef struct packed {
    int unsigned num_xg;
    int unsigned num_g;
    int unsigned num_cells;
    int unsigned num_copies;
    int unsigned stream_sets;
    int unsigned stream_cam;
    int unsigned fdb_sets;
    int unsigned num_mcast;
    int unsigned gcl_entries;
  } cfg_t;

  localparam cfg_t CfgFull = '{
    num_xg: 8,
    num_g: 4,
    num_cells: 8192,
    num_copies: 16384,
    stream_sets: 256,
    stream_cam: 16,
    fdb_sets: 1024,
    num_mcast: 256,
    gcl_entries: 256
  };

  localparam cfg_t CfgLayout = '{
    num_xg: 8,
    num_g: 4,
    num_cells: 512,
    num_copies: 1024,
    stream_sets: 256,
    stream_cam: 16,
    fdb_sets: 1024,
    num_mcast: 256,
    gcl_entries: 256
  };

  localparam cfg_t CfgFormal = '{
    num_xg: 2,
    num_g: 1,
    num_cells: 16,
    num_copies: 32,
    stream_sets: 4,
    stream_cam: 2,
    fdb_sets: 4,
    num_mcast: 4,
    gcl_entries: 4
  };

`ifdef TSN_CFG_LAYOUT
  localparam cfg_t CfgDefault = CfgLayout;
`elsif TSN_CFG_FORMAL
  localparam cfg_t CfgDefault = CfgFormal;
`else
  localparam cfg_t CfgDefault = CfgFull;
`endif

  function automatic int unsigned line_ports(cfg_t cfg);
    return cfg.num_xg + cfg.num_g;
  endfunction

  function automatic int unsigned num_ports(cfg_t cfg);
    return cfg.num_xg + cfg.num_g + 1;
  endfunction

  function automatic int unsigned host_port(cfg_t cfg);
    return cfg.num_xg + cfg.num_g;
  endfunction

  function automatic int unsigned num_queues(cfg_t cfg);
    return (cfg.num_xg + cfg.num_g + 1) * NumClasses;
  endfunction

  // Beats a TX FIFO of the given depth holds before its MAC starts a frame that is not yet whole.
  // The MAC frees no room before the start, and a cell read waits for room for all of its beats,
  // five for the last cell of a frame with added tags. The threshold is therefore met by the cells
  // that fit ahead of such a read: k cells write 4k beats with tags added and 4k - 1 with a tag
  // removed, which leaves one beat reserved.
  function automatic int unsigned tx_start_beats(input int unsigned depth);
    int unsigned grown;
    int unsigned shrunk;
    int unsigned beats;
    grown = (depth + CellBeats - 1) / CellBeats - 1;
    shrunk = depth / CellBeats;
    if (grown < 1) grown = 1;
    if (shrunk < 1) shrunk = 1;
    beats = 2 * CellBeats;
    if (grown * CellBeats < beats) beats = grown * CellBeats;
    if (shrunk * CellBeats - 1 < beats) beats = shrunk * CellBeats - 1;
    return beats;
  endfunction

  // sources and read contexts: port p express is 2p, preemptable is 2p+1, host last
  function automatic int unsigned num_sources(cfg_t cfg);
    return 2 * (cfg.num_xg + cfg.num_g) + 1;
  endfunction

  // receive side
  typedef enum logic [1:0] {
    RxOk = 2'd0,
    RxFcsErr = 2'd1,
    RxPhyErr = 2'd2,
    RxCut = 2'd3
  } rx_status_e;

  // one RX FIFO entry: a whole cell of one stream, byte 0 in data[7:0]
  typedef struct packed {
    logic [CellBits-1:0] data;
    logic [6:0] last_byte;
    logic sof;
    logic eof;
    logic preempt;
    logic [TagW-1:0] tag;
    rx_status_e status;
  } rx_cell_t;

  // SFD event from a port domain; lane is the byte offset of the SFD after the launching edge
  typedef struct packed {
    logic preempt;
    logic [2:0] lane;
    logic [TagW-1:0] tag;
  } ts_event_t;

  // MAC merge configuration of one line port, static while preempt_enable is set
  typedef struct packed {
    logic preempt_enable;
    logic verify_disable;
    logic [7:0] verify_time;
    logic [1:0] add_frag_size;
  } mm_cfg_t;

  typedef enum logic [2:0] {
    MmVerifyDisabled = 3'd0,
    MmVerifyInitial = 3'd1,
    MmVerifyVerifying = 3'd2,
    MmVerifySucceeded = 3'd3,
    MmVerifyFailed = 3'd4
  } verify_state_e;

  // MAC merge counter events of one line port, one-cycle pulses in the core domain
  typedef struct packed {
    logic assembly_error;
    logic smd_error;
    logic reassembled;
    logic fragment_received;
    logic fragment_sent;
    logic hold_rise;
    logic abandoned;
    logic tmr_mismatch;
  } mm_events_t;

  // transmit side, byte 0 in data[7:0]
  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic [4:0] last_byte;
    logic sof;
    logic eof;
    logic err;
    logic ts_req;
    logic [TagW-1:0] tag;
  } tx_beat_t;

  // parser result
  typedef struct packed {
    logic [MacW-1:0] dmac;
    logic [MacW-1:0] smac;
    logic vlan_valid;
    logic [VidW-1:0] vid;
    logic [2:0] pcp;
    logic dei;
    logic vlan2_valid;
    logic [VidW-1:0] vid2;
    logic rtag_valid;
    logic [6:0] rtag_offset;
    logic [SeqW-1:0] seq;
    logic [15:0] ethertype;
    logic ipv4;
    logic ipv6;
    logic [127:0] sip;
    logic [127:0] dip;
    logic [7:0] proto;
    logic [5:0] dscp;
    logic l4_valid;
    logic [15:0] sport;
    logic [15:0] dport;
    logic ptp_event;
    logic [3:0] ptp_type;
  } parse_t;

  typedef enum logic [2:0] {
    DropNone = 3'd0,
    DropRxError = 3'd1,
    DropLength = 3'd2,
    DropFilter = 3'd3,
    DropAdmission = 3'd4,
    DropFrer = 3'd5,
    DropAbort = 3'd6
  } drop_e;

  // frame pipeline descriptor, extended unit by unit
  typedef struct packed {
    // arbiter
    logic [SourceW-1:0] source;
    logic [PortW-1:0] in_port;
    logic preempt;
    logic [FrameLenW-1:0] length;
    logic [3:0] num_cells;
    logic [MaxFrameCells-1:0][CellIdW-1:0] cells;
    logic [PtpW-1:0] ts;
    logic ts_valid;
    logic [MaxPorts-1:0] host_mask;
    logic host_ts_req;
    drop_e drop;
    parse_t parse;
    // stream identification
    logic stream_valid;
    logic [StreamW-1:0] stream;
    // per-stream filtering and policing
    logic ipv_valid;
    logic [2:0] ipv;
    // forwarding
    logic [VidW-1:0] vid;
    logic [2:0] pcp;
    logic [ClassW-1:0] tclass;
    logic [MaxPorts-1:0] port_mask;
    logic [MaxPorts-1:0] untag_mask;
    logic [MaxPorts-1:0] rtag_strip_mask;
    // admission
    logic [MaxPorts-1:0] admit_mask;
    // recovery
    logic seq_valid;
    logic [MaxPorts-1:0] rtag_insert_mask;
  } frame_desc_t;

  // forwarding table entry, also the table access data word
  typedef struct packed {
    logic valid;
    logic is_static;
    logic age;
    logic mcast;
    logic [7:0] dest;
    logic [VidW-1:0] vid;
    logic [MacW-1:0] mac;
  } fdb_entry_t;

  // per-frame record stored by head cell, read back at dequeue
  typedef struct packed {
    logic [FrameLenW-1:0] length;
    logic [3:0] num_cells;
    logic [PortW-1:0] in_port;
    logic [PtpW-1:0] ts;
    logic ts_valid;
    logic stream_valid;
    logic [StreamW-1:0] stream;
    logic [SeqW-1:0] seq;
    logic [3:0] copy_count;
    logic tag_in;
    logic [VidW-1:0] vid;
    logic [2:0] pcp;
    logic [MaxPorts-1:0] untag_mask;
    logic rtag_in;
    logic [6:0] rtag_offset;
    logic [MaxPorts-1:0] rtag_strip_mask;
    logic [MaxPorts-1:0] rtag_insert_mask;
    logic ts_req;
  } frame_rec_t;

  // egress side of the buffer manager
  typedef struct packed {
    logic [QueueW-1:0] queue;
  } deq_req_t;

  typedef struct packed {
    logic [CopyIdW-1:0] copy;
    logic [CellIdW-1:0] head_cell;
    frame_rec_t frame;
  } deq_rsp_t;

  typedef struct packed {
    logic [ContextW-1:0] context_id;
    logic [CellIdW-1:0] cell_id;
    logic [3:0] copy_count;
    logic discard;
    logic last;
  } cell_rd_req_t;

  typedef struct packed {
    logic [ContextW-1:0] context_id;
    logic [CellBits-1:0] data;
    logic [CellIdW-1:0] next_cell;
    logic uncorrectable;
    logic discard;
    logic last;
  } cell_rd_rsp_t;

  typedef struct packed {
    logic [CopyIdW-1:0] copy;
    logic [QueueW-1:0] queue;
    logic [3:0] num_cells;
  } copy_done_t;

  // end of a frame in a TX FIFO, reported by the transmit MAC once per frame start written
  typedef enum logic [1:0] {
    ReportSent,
    ReportAborted,
    ReportDiscarded,
    ReportWithdrawn
  } tx_report_e;

  // release of one copy's cells, sent by the scheduler once per copy; the cell and copy counts
  // are those of the frame record read at dequeue
  typedef struct packed {
    logic [CopyIdW-1:0] copy;
    logic [QueueW-1:0] queue;
    logic [CellIdW-1:0] head_cell;
    logic [3:0] num_cells;
    logic [3:0] copy_count;
  } release_req_t;

  // table access from the CSR block; valid is a one-cycle request, at most one outstanding
  typedef struct packed {
    logic valid;
    logic write;
    logic [3:0] table_sel;
    logic [15:0] index;
    logic [127:0] wdata;
  } tbl_req_t;

  typedef struct packed {
    logic valid;
    logic error;
    logic [127:0] rdata;
  } tbl_rsp_t;

  // table ports of the CSR block, one per unit
  typedef enum logic [3:0] {
    TblStreamId = 4'd0,
    TblFwd = 4'd1,
    TblBufmgr = 4'd2,
    TblSched = 4'd3,
    TblEditor = 4'd4,
    TblTime = 4'd5,
    TblSafety = 4'd6,
    TblArb = 4'd7,
    TblPsfp = 4'd8,
    TblFrer = 4'd9,
    TblGate = 4'd10,
    TblHost = 4'd11,
    TblStats = 4'd12,
    TblMerge = 4'd13
  } tbl_port_e;

  localparam int unsigned NumTblPorts = 16;

  // scrub request to a table owner; valid is held until the owner is ready
  typedef struct packed {
    logic valid;
    logic [3:0] table_sel;
    logic [15:0] index;
  } scrub_req_t;

  // done is a one-cycle pulse per taken request, cancelled when the write-back was dropped
  typedef struct packed {
    logic ready;
    logic done;
    logic cancelled;
  } scrub_rsp_t;

  // Scrub owners, in the order of the scrubber's request ports. An owner with several tables
  // selects one with table_sel, numbered from 0 in the owner's own order.
  typedef enum logic [3:0] {
    ScrubStream = 4'd0,
    ScrubFwd = 4'd1,
    ScrubBufmgr = 4'd2,
    ScrubArb = 4'd3,
    ScrubEditor = 4'd4,
    ScrubTime = 4'd5,
    ScrubSafety = 4'd6,
    ScrubGate = 4'd7,
    ScrubPsfp = 4'd8,
    ScrubFrer = 4'd9,
    ScrubCsr = 4'd10,
    ScrubHost = 4'd11
  } scrub_owner_e;

  localparam int unsigned NumScrubOwners = 12;

  // fault events
  typedef enum logic [2:0] {
    FaultCorrected = 3'd0,
    FaultUncorrectable = 3'd1,
    FaultTiming = 3'd2,
    FaultStream = 3'd3,
    FaultWatchdog = 3'd4
  } fault_class_e;

  localparam int unsigned NumFaultClasses = 5;

  typedef enum logic [4:0] {
    UnitCsr = 5'd0,
    UnitArb = 5'd1,
    UnitStreamId = 5'd2,
    UnitPsfp = 5'd3,
    UnitFwd = 5'd4,
    UnitBufmgr = 5'd5,
    UnitFrer = 5'd6,
    UnitSched = 5'd7,
    UnitEditor = 5'd8,
    UnitTime = 5'd9,
    UnitSafety = 5'd10,
    UnitPort = 5'd11,
    UnitGate = 5'd12,
    UnitHost = 5'd13,
    UnitMerge = 5'd14
  } unit_e;

  // The gate unit reports the upper half of its lists on a source of its own after the last
  // unit, which has its own write port into the record FIFO.
  localparam int unsigned NumGateReports = 2;
  localparam int unsigned SourceGateUpper = 15;
  localparam int unsigned NumFaultSources = 16;

  typedef struct packed {
    logic valid;
    fault_class_e fault_class;
    unit_e unit;
    logic [15:0] index;
  } fault_t;

  typedef struct packed {
    fault_class_e fault_class;
    unit_e unit;
    logic [15:0] index;
    logic [PtpW-1:0] time_stamp;
  } fault_rec_t;

  // host port sidebands
  typedef struct packed {
    logic ts_req;
    logic direct;
    logic [MaxLinePorts-1:0] dest_mask;
    logic [2:0] pcp;
  } host_rx_user_t;

  typedef struct packed {
    logic [PortW-1:0] in_port;
    logic [PtpW-1:0] ts;
  } host_tx_user_t;

  // run-time configuration decoded from the CSR block
  typedef struct packed {
    logic [MaxPorts-1:0] port_enable;
    logic [MaxPorts-1:0] learn_enable;
    logic [MaxPorts-1:0] ingress_filter;
    logic [MaxPorts-1:0][VidW-1:0] pvid;
    logic [MaxPorts-1:0][2:0] default_pcp;
    logic vlan_aware;
    logic [NumClasses-1:0][ClassW-1:0] pcp_class;
    logic age_enable;
    logic [31:0] age_period;
    logic [CellCountW-1:0] queue_cell_limit;
    logic [CellCountW-1:0] port_cell_limit;
    logic [CellCountW-1:0] total_cell_limit;
    logic [CopyIdW:0] copy_reserve;
    logic [7:0] time_incr_ns;
    logic [31:0] time_incr_frac;
  } csr_cfg_t;

endpackage
