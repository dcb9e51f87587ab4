package tsn_gate_pkg;

  localparam int unsigned SecW = 48;
  localparam int unsigned NsW = 30;
  localparam int unsigned IntervalW = 32;
  localparam logic [31:0] NsPerSec = 32'd1_000_000_000;

  // list limits
  localparam int unsigned PortEntries = 256;
  localparam int unsigned StreamEntries = 32;
  localparam int unsigned NumStreamGates = 64;
  localparam int unsigned LengthW = 9;
  localparam logic [31:0] MinIntervalNs = 32'd64;
  localparam logic [31:0] MaxIntervalNs = 32'd1_000_000_000;

  // change times and realignment look this far ahead of the time unit
  localparam logic [31:0] LookaheadNs = 32'd16_384;

  // width and unit of the time-left outputs, ns, saturating
  localparam int unsigned GateLeftW = 16;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [NsW-1:0]  ns;
  } gtime_t;

  typedef enum logic [1:0] {
    OpSet = 2'd0,
    OpSetHold = 2'd1,
    OpSetRelease = 2'd2
  } gate_op_e;

  // ipv[3] marks a valid internal priority value in ipv[2:0]
  typedef struct packed {
    logic [3:0] ipv;
    gate_op_e op;
    logic [7:0] states;
    logic [IntervalW-1:0] interval;
  } gate_entry_t;

  localparam int unsigned EntryW = $bits(gate_entry_t);

  // hold request after an entry with this operation starts
  function automatic logic hold_after(input logic hold, input gate_op_e op);
    case (op)
      OpSetHold: return 1'b1;
      OpSetRelease: return 1'b0;
      default: return hold;
    endcase
  endfunction

  typedef struct packed {
    gtime_t base;
    logic [IntervalW-1:0] cycle;
    logic [IntervalW-1:0] extension;
    logic [LengthW-1:0] length;
  } list_param_t;

  // first half of a time add: the nanosecond sum before it is brought below one second
  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [IntervalW:0] sum;
  } gtime_sum_t;

  // the offset must stay below 2^31 ns
  function automatic gtime_sum_t time_add_start(input gtime_t t, input logic [IntervalW-1:0] x);
    gtime_sum_t s;
    s.sec = t.sec;
    s.sum = (IntervalW + 1)'(t.ns) + (IntervalW + 1)'(x);
    return s;
  endfunction

  function automatic gtime_t time_add_finish(input gtime_sum_t s);
    gtime_t t;
    if (s.sum >= 33'd3_000_000_000) begin
      t.sec = s.sec + 48'd3;
      t.ns  = NsW'(s.sum - 33'd3_000_000_000);
    end else if (s.sum >= 33'd2_000_000_000) begin
      t.sec = s.sec + 48'd2;
      t.ns  = NsW'(s.sum - 33'd2_000_000_000);
    end else if (s.sum >= 33'(NsPerSec)) begin
      t.sec = s.sec + 48'd1;
      t.ns  = NsW'(s.sum - 33'(NsPerSec));
    end else begin
      t.sec = s.sec;
      t.ns  = NsW'(s.sum);
    end
    return t;
  endfunction

  function automatic logic time_ge(input gtime_t a, input gtime_t b);
    return (a.sec > b.sec) || (a.sec == b.sec && a.ns >= b.ns);
  endfunction

  function automatic gtime_t time_min(input gtime_t a, input gtime_t b);
    return time_ge(a, b) ? b : a;
  endfunction

  // a - b in ns, saturated to the time-left width, zero when b is not earlier
  function automatic logic [GateLeftW-1:0] time_left(input gtime_t a, input gtime_t b);
    logic [SecW-1:0] sec_diff;
    logic [ NsW+1:0] ns_diff;
    sec_diff = a.sec - b.sec;
    ns_diff  = (NsW + 2)'(a.ns) - (NsW + 2)'(b.ns);
    if (!time_ge(a, b)) begin
      return '0;
    end else if (sec_diff == '0) begin
      return (ns_diff[NsW-1:0] > NsW'({GateLeftW{1'b1}})) ? '1 : GateLeftW'(ns_diff);
    end else if (sec_diff == 48'd1 && !ns_diff[NsW+1]) begin
      return '1;
    end else if (sec_diff == 48'd1) begin
      ns_diff = ns_diff + (NsW + 2)'(NsPerSec);
      return (ns_diff > (NsW + 2)'({GateLeftW{1'b1}})) ? '1 : GateLeftW'(ns_diff);
    end
    return '1;
  endfunction

  // what a list shows to the scheduler and the time-left logic
  typedef struct packed {
    logic [7:0] open;
    logic hold;
    logic [3:0] ipv;
    logic running;
    logic realigning;
    logic pending;
    logic change_valid;
    // next list event and the states after it
    logic next_valid;
    logic next_known;
    gtime_t next_time;
    logic [7:0] next_open;
    // every time at which the event after that can fall
    logic [7:0] later_valid;
    gtime_t [7:0] later_time;
  } list_view_t;

  // usable times of each class of a port list, from the walk of the list at its swap request
  typedef struct packed {
    logic valid;
    logic [7:0] always_open;
    logic [7:0][GateLeftW-1:0] usable;
    logic [7:0][GateLeftW-1:0] preempt;
  } walk_result_t;

  // what the scheduler needs to judge a copy against the windows of its class
  typedef struct packed {
    logic pending;
    walk_result_t oper;
    walk_result_t admin;
  } gate_window_t;

endpackage
