module tsn_time_cycle
  import tsn_gate_pkg::*;
(
    input  logic                   clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                   abort,
    input  logic                   start,
    input  logic                   realign,
    input  gtime_t                 target,
    input  gtime_t                 base,
    input  logic   [IntervalW-1:0] cycle,
    output logic                   busy,
    output logic                   done,
    output logic                   done_realign,
    output gtime_t                 change_time,
    output logic                   moved,
    output logic   [IntervalW-1:0] offset
);

  localparam int unsigned RemW = IntervalW + 1;
  localparam int unsigned NsBits = 30;

  typedef enum logic [2:0] {
    Idle,
    Compare,
    Diff,
    Reduce,
    Fold,
    Sum,
    AddStart,
    AddFinish
  } state_e;

  state_e state_q;
  logic realign_q;
  gtime_t target_q;
  gtime_t base_q;
  logic [IntervalW-1:0] cycle_q;
  logic after_q;
  logic [SecW-1:0] sec_diff_q;
  logic [NsW-1:0] ns_diff_q;
  logic [5:0] bit_q;
  logic [RemW-1:0] ns_rem_q;
  logic [RemW-1:0] sec_rem_q;
  logic [RemW-1:0] fold_q;
  logic [IntervalW-1:0] rem_q;
  gtime_sum_t sum_q;

  gtime_t later;
  gtime_t earlier;
  logic [NsW:0] ns_plain;
  // verilator lint_off UNUSEDSIGNAL
  // the borrowed difference is below one second, so its top bit is always clear
  logic [NsW:0] ns_borrow;
  // verilator lint_on UNUSEDSIGNAL
  logic [RemW-1:0] ns_step;
  logic [RemW-1:0] sec_step;
  logic [RemW+1:0] fold_plain;
  logic [RemW+1:0] fold_one;
  logic [RemW+1:0] fold_two;
  logic [RemW-1:0] rem_sum;
  logic [RemW-1:0] rem_less;
  logic [IntervalW-1:0] rem_final;
  logic [IntervalW-1:0] to_boundary;

  // one restoring step: shift in a bit and take the divisor out once if it fits
  function automatic logic [RemW-1:0] restore(input logic [RemW-1:0] rem, input logic next_bit,
                                              input logic [IntervalW-1:0] divisor);
    logic [RemW:0] shifted;
    logic [RemW:0] less;
    shifted = {rem, next_bit};
    less = shifted - (RemW + 1)'(divisor);
    return less[RemW] ? RemW'(shifted) : RemW'(less);
  endfunction

  assign later = after_q ? target_q : base_q;
  assign earlier = after_q ? base_q : target_q;
  assign ns_plain = (NsW + 1)'(later.ns) - (NsW + 1)'(earlier.ns);
  assign ns_borrow = ns_plain + (NsW + 1)'(NsPerSec);

  assign ns_step = restore(ns_rem_q, ns_diff_q[bit_q[4:0]], cycle_q);
  assign sec_step = restore(sec_rem_q, NsPerSec[bit_q[4:0]], cycle_q);

  // Fold the seconds in, 2f + bit * (1e9 mod C) stays below 3C. The seconds are shifted up a
  // bit per step to keep a 48-way bit select out of the fold adder.
  assign fold_plain = {fold_q, 1'b0} + (sec_diff_q[SecW-1] ? (RemW + 2)'(sec_rem_q) : '0);
  assign fold_one = fold_plain - (RemW + 2)'(cycle_q);
  assign fold_two = fold_plain - (RemW + 2)'({cycle_q, 1'b0});

  assign rem_sum = fold_q + ns_rem_q;
  assign rem_less = rem_sum - RemW'(cycle_q);
  assign rem_final = rem_q;
  assign to_boundary = (rem_final == '0) ? '0 : cycle_q - rem_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= Idle;
      realign_q    <= 1'b0;
      target_q     <= '0;
      base_q       <= '0;
      cycle_q      <= '0;
      after_q      <= 1'b0;
      sec_diff_q   <= '0;
      ns_diff_q    <= '0;
      bit_q        <= '0;
      ns_rem_q     <= '0;
      sec_rem_q    <= '0;
      fold_q       <= '0;
      rem_q        <= '0;
      sum_q        <= '0;
      done         <= 1'b0;
      done_realign <= 1'b0;
      change_time  <= '0;
      moved        <= 1'b0;
      offset       <= '0;
    end else begin
      done <= 1'b0;
      if (abort) begin
        state_q <= Idle;
      end else begin
        case (state_q)
          Idle: begin
            if (start) begin
              realign_q <= realign;
              target_q  <= target;
              base_q    <= base;
              cycle_q   <= cycle;
              state_q   <= Compare;
            end
          end

          Compare: begin
            after_q <= time_ge(target_q, base_q);
            state_q <= Diff;
          end

          // a base in the future is the change time itself
          Diff: begin
            if (!after_q && !realign_q) begin
              done         <= 1'b1;
              done_realign <= 1'b0;
              change_time  <= base_q;
              moved        <= 1'b0;
              state_q      <= Idle;
            end else begin
              if (ns_plain[NsW]) begin
                ns_diff_q  <= NsW'(ns_borrow);
                sec_diff_q <= later.sec - earlier.sec - 48'd1;
              end else begin
                ns_diff_q  <= NsW'(ns_plain);
                sec_diff_q <= later.sec - earlier.sec;
              end
              ns_rem_q  <= '0;
              sec_rem_q <= '0;
              bit_q     <= 6'(NsBits - 1);
              state_q   <= Reduce;
            end
          end

          // nanoseconds mod C and one second mod C, side by side
          Reduce: begin
            ns_rem_q  <= ns_step;
            sec_rem_q <= sec_step;
            if (bit_q == '0) begin
              fold_q  <= '0;
              bit_q   <= 6'(SecW - 1);
              state_q <= Fold;
            end else begin
              bit_q <= bit_q - 6'd1;
            end
          end

          Fold: begin
            sec_diff_q <= sec_diff_q << 1;
            if (!fold_two[RemW+1]) begin
              fold_q <= RemW'(fold_two);
            end else if (!fold_one[RemW+1]) begin
              fold_q <= RemW'(fold_one);
            end else begin
              fold_q <= RemW'(fold_plain);
            end
            if (bit_q == '0) begin
              state_q <= Sum;
            end else begin
              bit_q <= bit_q - 6'd1;
            end
          end

          Sum: begin
            rem_q   <= IntervalW'(rem_less[RemW-1] ? rem_sum : rem_less);
            state_q <= AddStart;
          end

          AddStart: begin
            sum_q   <= time_add_start(target_q, to_boundary);
            state_q <= AddFinish;
          end

          AddFinish: begin
            done         <= 1'b1;
            done_realign <= realign_q;
            change_time  <= time_add_finish(sum_q);
            moved        <= time_add_finish(sum_q) != base_q;
            offset       <= after_q ? rem_final : to_boundary;
            state_q      <= Idle;
          end

          default: begin
            state_q <= Idle;
          end
        endcase
      end
    end
  end

  assign busy = state_q != Idle;

  assert property (@(posedge clk) disable iff (!rst_n) start && !abort |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == Compare |-> cycle_q != '0 && cycle_q <= MaxIntervalNs);
  assert property (@(posedge clk) disable iff (!rst_n) state_q == Sum |-> fold_q < RemW'(cycle_q));
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

endmodule
