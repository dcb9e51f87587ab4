module tsn_frer_recover
  import tsn_frer_pkg::*;
(
    input  op_e                kind,
    input  logic               has_seq,
    input  logic        [15:0] seq,
    // the latent-error fields are used after the compare
    // verilator lint_off UNUSEDSIGNAL
    input  inst_cfg_t          cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  inst_state_t        state_in,
    output inst_state_t        state_out,
    output outcome_t           outcome
);

  logic [5:0] length;
  logic [HistW-1:0] window;
  logic signed [15:0] delta;
  logic [4:0] back;
  logic [4:0] ahead;
  logic rogue;
  logic seen;
  logic [HistW-1:0] shifted_out;
  logic [6:0] forward_limit;

  // history length clamped to 1 to 32
  always_comb begin
    if (cfg.history_length == '0) begin
      length = 6'd1;
    end else if (cfg.history_length > 6'd32) begin
      length = 6'd32;
    end else begin
      length = cfg.history_length;
    end
    window = (length == 6'd32) ? '1 : (HistW'(1) << length) - HistW'(1);
    forward_limit = (length < 6'd2) ? 7'd2 : 7'(length);
  end

  // distance from the recovered number
  assign delta = $signed(seq - state_in.recov_seq);
  assign back = 5'(-delta);
  assign ahead = 5'(delta);
  assign rogue = ($signed(
      {delta[15], delta}
  ) <= -$signed(
      17'(length)
  )) || ($signed(
      {delta[15], delta}
  ) >= $signed(
      17'(forward_limit)
  ));
  assign seen = state_in.history[back];

  // vector bits that leave the window on a forward step
  assign shifted_out = window & ~(window >> ahead);

  always_comb begin
    state_out = state_in;
    outcome = '0;
    outcome.pass = 1'b1;

    unique case (kind)
      OpFrame: begin
        if (!cfg.enable) begin
          outcome.pass = 1'b1;
        end else if (!has_seq) begin
          outcome.pass = cfg.take_no_sequence;
          outcome.tagless = 1'b1;
        end else if (state_in.take_any) begin
          outcome.passed = 1'b1;
          state_out.take_any = 1'b0;
          state_out.recov_seq = seq;
          state_out.history = HistW'(1);
          state_out.remaining = cfg.reset_msec;
        end else if (cfg.match) begin
          if (delta == 16'sd0) begin
            outcome.pass = 1'b0;
            outcome.discarded = 1'b1;
          end else begin
            outcome.passed = 1'b1;
            outcome.out_of_order = delta != 16'sd1;
            state_out.recov_seq = seq;
            state_out.remaining = cfg.reset_msec;
          end
        end else if (rogue) begin
          outcome.pass  = 1'b0;
          outcome.rogue = 1'b1;
        end else if (delta <= 16'sd0) begin
          if (seen) begin
            outcome.pass = 1'b0;
            outcome.discarded = 1'b1;
          end else begin
            outcome.passed = 1'b1;
            outcome.out_of_order = 1'b1;
            state_out.history = state_in.history | (HistW'(1) << back);
            state_out.remaining = cfg.reset_msec;
          end
        end else begin
          outcome.passed = 1'b1;
          outcome.out_of_order = delta != 16'sd1;
          // exactly ahead bits are shifted out, and the clear ones are counted at the commit
          outcome.lost = shifted_out & ~state_in.history;
          state_out.history = ((state_in.history << ahead) | HistW'(1)) & window;
          state_out.recov_seq = seq;
          state_out.remaining = cfg.reset_msec;
        end
      end

      OpTimer: begin
        if (cfg.enable && cfg.reset_msec != '0 && state_in.remaining != '0) begin
          state_out.remaining = state_in.remaining - 1'b1;
          if (state_in.remaining == MsecW'(1)) begin
            state_out.take_any = 1'b1;
            state_out.history = '0;
            outcome.reset = 1'b1;
          end
        end
      end

      OpReset: begin
        state_out = '0;
        state_out.take_any = 1'b1;
      end

      default: begin
      end
    endcase
  end

endmodule
