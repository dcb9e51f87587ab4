// The ports share no state in the permit unit, so one proof takes one port and ties the inputs of
// the others to zero. The environment keeps only what the scheduler and the MAC promise: a permit
// goes to the frame at the head when it fits, at most one permit per MAC is unused, every start
// event uses one, and the head frame keeps its class and length until it is permitted.
module tsn_formal_gate #(
    parameter int unsigned GateLeftW = 16,
    parameter int unsigned Port = 0,
    parameter logic [9:0] Prove = '1,
    parameter logic [9:0] Assume = '0,
    localparam tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0]                gate,
    input logic [7:0]                gate_mii,
    input logic [7:0][GateLeftW-1:0] gate_left,
    input logic [7:0][GateLeftW-1:0] gate_opens,
    input logic                      gate_hold,
    input logic [7:0]                preempt,
    input logic                      active,
    input logic                      pre_sending,
    input logic [7:0]                margin,
    input logic [9:0]                hold_lead,

    input logic [1:0]                         pending,
    input logic [1:0][   tsn_pkg::ClassW-1:0] pending_class,
    input logic [1:0][tsn_pkg::FrameLenW-1:0] pending_length,
    input logic [1:0]                         pending_ready,
    input logic [1:0]                         started,
    input logic [1:0]                         granted,
    input logic [1:0]                         revoke
);

  // checked port
  logic [NP-1:0][7:0] gate_all;
  logic [NP-1:0][7:0] gate_mii_all;
  logic [NP-1:0][7:0][GateLeftW-1:0] gate_left_all;
  logic [NP-1:0][7:0][GateLeftW-1:0] gate_opens_all;
  logic [NP-1:0] gate_hold_all;
  logic [NP-1:0][7:0] preempt_all;
  logic [NP-1:0] active_all;
  logic [NP-1:0] pre_sending_all;
  logic [NP-1:0][7:0] margin_all;
  logic [NP-1:0][9:0] hold_lead_all;
  logic [NP-1:0][1:0] pending_all;
  logic [NP-1:0][1:0][tsn_pkg::ClassW-1:0] class_all;
  logic [NP-1:0][1:0][tsn_pkg::FrameLenW-1:0] length_all;
  logic [NP-1:0][1:0] ready_all;
  logic [NP-1:0][1:0] started_all;
  logic [NP-1:0][1:0] granted_all;
  logic [NP-1:0][1:0] revoke_all;

  always_comb begin
    gate_all = '0;
    gate_mii_all = '0;
    gate_left_all = '0;
    gate_opens_all = '0;
    gate_hold_all = '0;
    preempt_all = '0;
    active_all = '0;
    pre_sending_all = '0;
    margin_all = '0;
    hold_lead_all = '0;
    pending_all = '0;
    class_all = '0;
    length_all = '0;
    ready_all = '0;
    started_all = '0;
    granted_all = '0;
    revoke_all = '0;

    gate_all[Port] = gate;
    gate_mii_all[Port] = gate_mii;
    gate_left_all[Port] = gate_left;
    gate_opens_all[Port] = gate_opens;
    gate_hold_all[Port] = gate_hold;
    preempt_all[Port] = preempt;
    active_all[Port] = active;
    pre_sending_all[Port] = pre_sending;
    margin_all[Port] = margin;
    hold_lead_all[Port] = hold_lead;
    pending_all[Port] = pending;
    class_all[Port] = pending_class;
    length_all[Port] = pending_length;
    ready_all[Port] = pending_ready;
    started_all[Port] = started;
    granted_all[Port] = granted;
    revoke_all[Port] = revoke;
  end

  // verilator lint_off UNUSEDSIGNAL
  logic [NP-1:0][7:0] opens_soon;
  logic [NP-1:0] hold;
  logic [NP-1:0] pre_open;
  // verilator lint_on UNUSEDSIGNAL
  logic [NP-1:0][1:0] fits;

  tsn_egress_permit #(
      .GateLeftW(GateLeftW)
  ) u_permit (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate          (gate_all),
      .gate_mii      (gate_mii_all),
      .gate_left     (gate_left_all),
      .gate_opens    (gate_opens_all),
      .gate_hold     (gate_hold_all),
      .preempt       (preempt_all),
      .active        (active_all),
      .pre_sending   (pre_sending_all),
      .margin        (margin_all),
      .hold_lead     (hold_lead_all),
      .pending       (pending_all),
      .pending_class (class_all),
      .pending_length(length_all),
      .pending_ready (ready_all),
      .started       (started_all),
      .granted       (granted_all),
      .revoke        (revoke_all),
      .fits          (fits),
      .opens_soon    (opens_soon),
      .hold          (hold),
      .pre_open      (pre_open)
  );

  tsn_formal_gate_rule #(
      .Cfg      (Cfg),
      .GateLeftW(GateLeftW),
      .OnlyPort (Port),
      .Prove    (Prove),
      .Assume   (Assume)
  ) u_rule (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate          (gate_all),
      .gate_left     (gate_left_all),
      .gate_opens    (gate_opens_all),
      .gate_hold     (gate_hold_all),
      .preempt       (preempt_all),
      .hold_lead     (hold_lead_all),
      .active        (active_all),
      .pending       (pending_all),
      .pending_class (class_all),
      .pending_length(length_all),
      .pending_ready (ready_all),
      .started       (started_all),
      .granted       (granted_all),
      .revoke        (revoke_all),
      .run           (u_permit.run_q),
      .line          (u_permit.line_q),
      .granted_length(u_permit.granted_length_q),
      .owed          (u_permit.owed_q),
      .rise          (u_permit.rise_q),
      .cut_ok        (u_permit.cut_ok_q),
      .left_ns       (u_permit.left_ns_q),
      .left          (u_permit.left_q),
      .pending_last  (u_permit.pending_q),
      .active_last   (u_permit.active_last_q),
      .settle        (u_permit.settle_q),
      .ahead_next    (u_permit.ahead_d),
      .need_next     (u_permit.need_d),
      .ahead_stage   (u_permit.ahead_q),
      .need_stage    (u_permit.need_q),
      .total_stage   (u_permit.total_q),
      .window_stage  (u_permit.window_q),
      .fits_stage    (u_permit.fits_q),
      .gate_first    (u_permit.gate_ns_q),
      .gate_delayed  (u_permit.gate_bytes_q),
      .opens_ns      (u_permit.opens_ns_q),
      .opens_stage   (u_permit.opens_q),
      .express_lead  (u_permit.express_lead_q),
      .linger        (u_permit.linger_q),
      .window_owed   (u_permit.window_owed_q),
      .stall         (u_permit.stall_q)
  );

  // previous head and permits
  logic [1:0] pending_q;
  logic [1:0] granted_q;
  logic [1:0] owed_q;
  logic [1:0][tsn_pkg::ClassW-1:0] class_q;
  logic [1:0][tsn_pkg::FrameLenW-1:0] length_q;
  logic [1:0] ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      granted_q <= '0;
      owed_q <= '0;
      class_q <= '0;
      length_q <= '0;
      ready_q <= '0;
    end else begin
      pending_q <= pending;
      granted_q <= granted;
      class_q   <= pending_class;
      length_q  <= pending_length;
      ready_q   <= pending_ready;
      for (int unsigned m = 0; m < 2; m++) begin
        if (granted[m]) begin
          owed_q[m] <= 1'b1;
        end else if (started[m] || revoke[m]) begin
          owed_q[m] <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // environment
  always_comb begin
    assume (rst_n == !init_q);
    if (rst_n) begin
      for (int unsigned m = 0; m < 2; m++) begin
        assume (!granted[m] || (pending[m] && fits[Port][m] && !owed_q[m]));
        assume (!started[m] || owed_q[m]);
        assume (!granted_q[m] || !pending[m]);
        if (pending_q[m] && pending[m]) begin
          assume (pending_class[m] == class_q[m]);
          assume (pending_length[m] == length_q[m]);
          assume (pending_ready[m] || !ready_q[m]);
        end
      end
    end
  end

  // the harness and the unit see the same permits and head frames
  always_comb begin
    if (rst_n) begin
      assert (owed_q == u_permit.owed_q[Port]);
      assert (pending_q == u_permit.pending_q[Port]);
      assert (class_q == u_permit.class_q[Port]);
    end
  end
`endif

endmodule
