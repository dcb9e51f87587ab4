// Vector recovery of one instance with its state fed back, as the pipeline commits it. For one
// free sequence number, no frame passes twice while the number stays inside the history window
// and no recovery reset intervenes, and a frame whose number is inside the window and has not
// passed is never discarded. Sequence numbers, the history length and the timer are free, so
// the window straddles zero on some traces.
module tsn_formal_recover
  import tsn_frer_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input op_e                          kind,
    input logic                         has_seq,
    input logic      [tsn_pkg::SeqW-1:0] seq,
    input inst_cfg_t                    cfg,
    input logic      [tsn_pkg::SeqW-1:0] watched
);

  inst_state_t state_q;
  inst_state_t state_next;
  outcome_t outcome;

  tsn_frer_recover u_recover (
      .kind     (kind),
      .has_seq  (has_seq),
      .seq      (seq),
      .cfg      (cfg),
      .state_in (state_q),
      .state_out(state_next),
      .outcome  (outcome)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      state_q.take_any <= 1'b1;
    end else begin
      state_q <= state_next;
    end
  end

  // shadow of the watched number
  logic passed_q;
  logic watched_frame;
  logic [5:0] length;
  logic signed [16:0] delta;
  logic in_window;
  logic signed [16:0] delta_next;
  logic left_window;
  logic signed [16:0] delta_watched;
  logic [4:0] watched_bit;
  logic recorded;

  assign watched_frame = kind == OpFrame && has_seq && seq == watched;
  assign length = (cfg.history_length == '0) ? 6'd1 :
      (cfg.history_length > 6'd32) ? 6'd32 : cfg.history_length;
  assign delta = 17'($signed(seq - state_q.recov_seq));
  assign in_window = !state_q.take_any && delta > -$signed(17'(length)) &&
      delta < $signed(17'(length));

  // a number that has fallen behind the window is rogue until the counter wraps back to it
  assign delta_next = 17'($signed(watched - state_next.recov_seq));
  assign left_window = delta_next <= -$signed(17'(length));

  // a number is recorded in the history exactly while it counts as passed
  assign delta_watched = 17'($signed(watched - state_q.recov_seq));
  assign watched_bit = 5'(-delta_watched);
  assign recorded = !state_q.take_any && delta_watched <= 0 &&
      delta_watched > -$signed(17'(length)) && state_q.history[watched_bit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= 1'b0;
    end else if (state_next.take_any || left_window) begin
      passed_q <= 1'b0;
    end else if (watched_frame && outcome.pass) begin
      passed_q <= 1'b1;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // vector recovery, configuration fixed for the trace
  always_comb begin
    assume (rst_n == !init_q);
    assume (cfg.enable && !cfg.match);
    assume (kind == OpFrame || kind == OpTimer || kind == OpReset);
  end

  inst_cfg_t cfg_first_q;
  logic [tsn_pkg::SeqW-1:0] watched_first_q;

  always_ff @(posedge clk) begin
    cfg_first_q <= cfg;
    watched_first_q <= watched;
  end

  always_comb begin
    if (!init_q) begin
      assume (cfg == cfg_first_q);
      assume (watched == watched_first_q);
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      assert (passed_q == recorded);
    end
    if (rst_n && !init_q && watched_frame) begin
      assert (!(passed_q && outcome.pass));
      assert (passed_q || !in_window || outcome.pass);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) passed_q == recorded);
  assert property (@(posedge clk) disable iff (!rst_n) watched_frame |-> !(passed_q && outcome.pass));
  assert property (@(posedge clk) disable iff (!rst_n)
                   watched_frame |-> passed_q || !in_window || outcome.pass);
`endif

endmodule
