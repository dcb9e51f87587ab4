package tsn_frer_pkg;

  localparam int unsigned NumInstances = 1024;
  localparam int unsigned InstW = 10;
  localparam int unsigned HistW = 32;
  localparam int unsigned MsecW = 16;
  localparam int unsigned CountW = 32;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned SlotW = 3;

  // counter positions
  localparam int unsigned CountPassed = 0;
  localparam int unsigned CountDiscarded = 1;
  localparam int unsigned CountOutOfOrder = 2;
  localparam int unsigned CountRogue = 3;
  localparam int unsigned CountLost = 4;
  localparam int unsigned CountTagless = 5;
  localparam int unsigned CountResets = 6;
  localparam int unsigned CountLatentResets = 7;

  typedef enum logic [2:0] {
    OpFrame = 3'd0,
    OpTimer = 3'd1,
    OpReset = 3'd2,
    OpRead  = 3'd3,
    OpClear = 3'd4
  } op_e;

  // table select 1, enable in bit 0
  typedef struct packed {
    logic [MsecW-1:0] latent_reset_msec;
    logic [MsecW-1:0] latent_period_msec;
    logic [31:0] latent_difference;
    logic [3:0] latent_paths;
    logic latent_enable;
    logic take_no_sequence;
    logic [MsecW-1:0] reset_msec;
    logic [5:0] history_length;
    logic match;
    logic enable;
  } inst_cfg_t;

  // table select 2, recov_seq in bits 15:0
  typedef struct packed {
    logic [MsecW-1:0] remaining;
    logic take_any;
    logic [HistW-1:0] history;
    logic [tsn_pkg::SeqW-1:0] recov_seq;
  } inst_state_t;

  typedef struct packed {
    logic [NumCounters-1:0][CountW-1:0] count;
    logic [31:0] latent_diff;
    logic [31:0] latent_base;
    logic [MsecW-1:0] period_left;
    logic [MsecW-1:0] reset_left;
  } inst_count_t;

  typedef struct packed {
    logic pass;
    logic passed;
    logic discarded;
    logic out_of_order;
    logic rogue;
    logic [HistW-1:0] lost;
    logic tagless;
    logic reset;
  } outcome_t;

  function automatic logic [5:0] count_ones(logic [HistW-1:0] bits);
    logic [ HistW/2-1:0][1:0] pairs;
    logic [ HistW/4-1:0][2:0] quads;
    logic [ HistW/8-1:0][3:0] octets;
    logic [HistW/16-1:0][4:0] halves;

    for (int i = 0; i < HistW / 2; i++) begin
      pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < HistW / 4; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    for (int i = 0; i < HistW / 8; i++) begin
      octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    end
    for (int i = 0; i < HistW / 16; i++) begin
      halves[i] = 5'(octets[2*i]) + 5'(octets[2*i+1]);
    end
    return 6'(halves[0]) + 6'(halves[1]);
  endfunction

  typedef struct packed {
    op_e kind;
    logic [InstW-1:0] entry;
    logic has_seq;
    logic [tsn_pkg::SeqW-1:0] seq;
    logic [SlotW-1:0] slot;
    logic [tsn_pkg::PortW-1:0] port;
    logic [1:0] clear;
    logic table_op;
  } op_t;

  // stream entry of table select 0 without the replication list
  typedef struct packed {
    logic [InstW-1:0] first_instance;
    logic [tsn_pkg::MaxPorts-1:0] recovery_ports;
    logic generate_seq;
  } stream_cfg_t;

  typedef enum logic [1:0] {
    RuleKeep   = 2'd0,
    RuleStrip  = 2'd1,
    RuleInsert = 2'd2
  } rtag_rule_e;

endpackage
