package tsn_egress_pkg;

  // editor input buffer, in cells
  localparam int unsigned EditDepth = 8;
  localparam int unsigned BeatCountW = 6;

  // first output beat with a VLAN tag and an R-TAG inserted, in bytes
  localparam int unsigned HeadBytes = tsn_pkg::BeatBytes + 10;

  // beats reserved in a TX FIFO by reads not yet written
  localparam int unsigned InflightW = 7;

  // read contexts: two per port, express first
  function automatic int unsigned ctx_port(input int unsigned c);
    return c / 2;
  endfunction

  function automatic int unsigned ctx_mac(input int unsigned c);
    return c % 2;
  endfunction

  // gate part of the start check, the guard band is added by tsn_egress_permit
  function automatic logic start_allowed(input logic open);
    return open;
  endfunction

  // Guard band terms as tsn_egress_permit counts them, for the queue-head test of frames too long
  // for their windows. The two must change together.
  localparam int unsigned GuardHeadBytes = 8;
  localparam int unsigned GuardStageFast = 15;
  localparam int unsigned GuardStageSlow = 2;
  localparam int unsigned GuardResumeBytes = 24;

  // byte times in a time of ns, rounded down; the host port counts as a fast port
  function automatic logic [17:0] guard_bytes(input logic [15:0] ns, input logic slow);
    if (slow) begin
      return 18'(ns >> 3);
    end
    return 18'(ns) + 18'(ns >> 2);
  endfunction

  // per cell record that the scheduler hands to the editor with every returned cell
  typedef struct packed {
    logic [tsn_pkg::ContextW-1:0] context_id;
    logic close;
    logic [3:0] cell_index;
    logic last_cell;
    logic [2:0] resv;
    logic edited;
    logic insert;
    logic vlan_strip;
    logic rtag_strip;
    // received r-tag for a strip, output position for an insert
    logic [4:0] rtag_offset;
    logic rtag_insert;
    logic [15:0] seq;
    logic [15:0] tci;
    logic ts_req;
    logic [5:0] head_bytes;
    logic [BeatCountW-1:0] in_beats;
    logic [BeatCountW-1:0] out_beats;
    logic [5:0] last_count;
    logic [BeatCountW-1:0] data_end_beat;
    logic [5:0] data_end_count;
    logic [3:0] pad_count;
    logic [tsn_pkg::FrameLenW-1:0] pad_pos;
    logic [tsn_pkg::FrameLenW-1:0] fcs_pos;
    logic extra_beat;
  } edit_desc_t;

  // frame end report from the editor output stage
  typedef struct packed {
    logic [tsn_pkg::ContextW-1:0] context_id;
    logic sof_written;
    logic drop;
    logic [BeatCountW-1:0] refund;
  } edit_fin_t;

  typedef enum logic [1:0] {
    PassData,
    PassFlush,
    PassClose
  } pass_kind_e;

  // one editor pass: a buffered beat, the flush of a residue, or a close marker
  typedef struct packed {
    pass_kind_e kind;
    logic [tsn_pkg::ContextW-1:0] context_id;
    edit_desc_t desc;
    logic [BeatCountW-1:0] beat;
    logic first;
    logic last_in;
    logic data_end;
    logic before_end;
    logic cell_start;
    logic fin;
    logic bad;
  } pass_t;

  // crc state after a run of zero bytes from the all-ones start
  function automatic logic [31:0] crc_ones_after_zeros(input int unsigned bytes);
    logic [31:0] crc;
    crc = '1;
    for (int unsigned i = 0; i < 8 * bytes; i++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

endpackage
