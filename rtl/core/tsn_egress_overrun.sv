module tsn_egress_overrun #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned MarginW = 8,
    parameter int unsigned LeadW = 10,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned CtxIdxW = $clog2(tsn_pkg::num_sources(Cfg)),
    localparam int unsigned GateLeftW = tsn_gate_pkg::GateLeftW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // limits
    input tsn_gate_pkg::gate_window_t [NP-1:0]                    window,
    input logic                       [NP-1:0][        7:0][15:0] max_sdu,
    input logic                       [NP-1:0][MarginW-1:0]       margin,
    input logic                       [NP-1:0][  LeadW-1:0]       hold_lead,
    input logic                       [NP-1:0][        7:0]       preempt,
    input logic                       [NP-1:0]                    active,

    // copy to judge, and the verdict a cycle later
    input  logic                          judge_valid,
    input  logic [           CtxIdxW-1:0] judge_ctx,
    input  logic [   tsn_pkg::ClassW-1:0] judge_class,
    input  logic [tsn_pkg::FrameLenW-1:0] judge_length,
    output logic                          too_long
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned NumXg = Cfg.num_xg;
  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned ByteW = 18;
  localparam int unsigned KeepW = ByteW + 1;
  localparam logic [GateLeftW-1:0] Unbounded = '1;

  // gate_left is 16 ns short of the window, and its first sample in a window is counted from a
  // whole-ns time 1 to 3 ns past the open
  localparam logic [GateLeftW-1:0] OpenLossNs = 19;

  // the SDU leaves out the addresses and the FCS
  localparam int unsigned SduOverhead = 16;

  // limit kinds: usable and preemptable time of the operational and the admin list
  localparam int unsigned NumKinds = 4;

  function automatic logic slow_port(input int unsigned port);
    return port >= NumXg && port < NL;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the pending flag travels with the valid flags instead
  function automatic logic [GateLeftW-1:0] kind_time(
      input tsn_gate_pkg::gate_window_t w, input int unsigned kind, input int unsigned tclass);
    case (kind)
      0: return w.oper.usable[tclass];
      1: return w.oper.preempt[tclass];
      2: return w.admin.usable[tclass];
      default: return w.admin.preempt[tclass];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // window to byte times, then to the longest egress length kept, one add per stage
  logic [NP-1:0][7:0][NumKinds-1:0] limited_q;
  logic [NP-1:0][7:0][NumKinds-1:0][GateLeftW-1:0] time_q;
  logic [NP-1:0][7:0][NumKinds-1:0][ByteW-1:0] bytes_q;
  logic [NP-1:0][7:0][NumKinds-1:0] limited2_q;
  logic [NP-1:0][7:0][NumKinds-1:0][KeepW-1:0] keep_q;
  logic [NP-1:0][7:0][NumKinds-1:0] limited3_q;
  logic [NP-1:0][1:0][ByteW-1:0] need_q;
  logic [NP-1:0][2:0][2:0] flags_q;
  logic [NP-1:0][7:0][ByteW-1:0] sdu_keep_q;
  logic [NP-1:0][7:0] sdu_limited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limited_q <= '0;
      time_q <= '0;
      bytes_q <= '0;
      limited2_q <= '0;
      keep_q <= '0;
      limited3_q <= '0;
      need_q <= '0;
      flags_q <= '0;
      sdu_keep_q <= '0;
      sdu_limited_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        need_q[p][0] <= ByteW'(GuardHeadBytes) + ByteW'(margin[p]) + ByteW'(slow_port(
            p
        ) ? GuardStageSlow : GuardStageFast);
        need_q[p][1] <= ByteW'(GuardHeadBytes) + ByteW'(margin[p]) + ByteW'(slow_port(
            p
        ) ? GuardStageSlow : GuardStageFast) + ByteW'(hold_lead[p]) + ByteW'(GuardResumeBytes);
        // pending, operational valid and admin valid, delayed with the limits
        flags_q[p] <= {
          flags_q[p][1:0], {window[p].pending, window[p].oper.valid, window[p].admin.valid}
        };
        for (int unsigned k = 0; k < 8; k++) begin
          sdu_keep_q[p][k] <= ByteW'(max_sdu[p][k]) + ByteW'(SduOverhead);
          sdu_limited_q[p][k] <= max_sdu[p][k] != '0;
          for (int unsigned n = 0; n < NumKinds; n++) begin
            logic [GateLeftW-1:0] t;
            t = kind_time(window[p], n, k);
            limited_q[p][k][n] <= t != '0 && t != Unbounded;
            time_q[p][k][n] <= (t > OpenLossNs) ? t - OpenLossNs : '0;
            bytes_q[p][k][n] <= guard_bytes(time_q[p][k][n], slow_port(p));
            keep_q[p][k][n] <= KeepW'(bytes_q[p][k][n]) - KeepW'(need_q[p][n%2]);
          end
        end
        limited2_q[p] <= limited_q[p];
        limited3_q[p] <= limited2_q[p];
      end
    end
  end

  // verdict
  logic [PortW-1:0] port;
  logic [NumKinds-1:0] fail;
  logic pre_on;
  logic oper_fail;
  logic admin_fail;
  logic window_fail;
  logic sdu_fail;
  logic [2:0] flags;

  assign port   = PortW'(ctx_port(32'(judge_ctx)));
  assign flags  = flags_q[port][2];
  assign pre_on = preempt[port][judge_class] && active[ctx_port(32'(judge_ctx))];

  always_comb begin
    for (int unsigned n = 0; n < NumKinds; n++) begin
      fail[n] = limited3_q[port][judge_class][n] &&
          ($signed({1'b0, KeepW'(judge_length)}) >
           $signed({keep_q[port][judge_class][n][KeepW-1], keep_q[port][judge_class][n]}));
    end
  end

  assign oper_fail = fail[0] || (pre_on && fail[1]);
  assign admin_fail = fail[2] || (pre_on && fail[3]);

  // while a swap is pending the copy must be too long for both lists
  assign window_fail = flags[1] && oper_fail && (!flags[2] || (flags[0] && admin_fail));
  assign sdu_fail = sdu_limited_q[port][judge_class] &&
      (ByteW'(judge_length) > sdu_keep_q[port][judge_class]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      too_long <= 1'b0;
    end else begin
      too_long <= judge_valid && (window_fail || sdu_fail);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) judge_valid |-> 32'(port) < NP);

endmodule
