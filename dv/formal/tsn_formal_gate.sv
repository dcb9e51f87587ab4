// Guard band of the permit unit at the formal size, against the closed-gate rule of its checker.
// Gate states, times left, frame lengths, start events and the preemption status are free, and
// the status may change in any cycle. The environment keeps only what the scheduler and the MAC
// promise: a permit goes to the frame at the head when it fits, at most one permit per MAC is
// unused, every start event uses one, a revoked permit is never used, and the head frame keeps
// its class and length until it is permitted. The ports share no state in the permit unit, so one
// proof takes one port and keeps the others idle.
module tsn_formal_gate #(
    parameter int unsigned GateLeftW = 16,
    parameter int unsigned Port = 0,
    localparam tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input logic [NP-1:0][7:0]                gate,
    input logic [NP-1:0][7:0]                gate_mii,
    input logic [NP-1:0][7:0][GateLeftW-1:0] gate_left,
    input logic [NP-1:0][7:0][GateLeftW-1:0] gate_opens,
    input logic [NP-1:0]                     gate_hold,
    input logic [NP-1:0][7:0]                preempt,
    input logic [NP-1:0]                     active,
    input logic [NP-1:0]                     pre_sending,
    input logic [NP-1:0][7:0]                margin,
    input logic [NP-1:0][9:0]                hold_lead,

    input logic [NP-1:0][1:0]                         pending,
    input logic [NP-1:0][1:0][   tsn_pkg::ClassW-1:0] pending_class,
    input logic [NP-1:0][1:0][tsn_pkg::FrameLenW-1:0] pending_length,
    input logic [NP-1:0][1:0]                         pending_ready,
    input logic [NP-1:0][1:0]                         started,
    input logic [NP-1:0][1:0]                         granted,
    input logic [NP-1:0][1:0]                         revoke
);

  // verilator lint_off UNUSEDSIGNAL
  logic [NP-1:0][7:0] opens_soon;
  logic [NP-1:0] hold;
  logic [NP-1:0] pre_open;
  // verilator lint_on UNUSEDSIGNAL
  logic [NP-1:0][1:0] fits;

  // the proof reads the permit unit on its own, at the formal size
  tsn_egress_permit #(
      .GateLeftW(GateLeftW)
  ) u_permit (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate          (gate),
      .gate_mii      (gate_mii),
      .gate_left     (gate_left),
      .gate_opens    (gate_opens),
      .gate_hold     (gate_hold),
      .preempt       (preempt),
      .active        (active),
      .pre_sending   (pre_sending),
      .margin        (margin),
      .hold_lead     (hold_lead),
      .pending       (pending),
      .pending_class (pending_class),
      .pending_length(pending_length),
      .pending_ready (pending_ready),
      .started       (started),
      .granted       (granted),
      .revoke        (revoke),
      .fits          (fits),
      .opens_soon    (opens_soon),
      .hold          (hold),
      .pre_open      (pre_open)
  );

  // previous head and permits
  logic [NP-1:0][1:0] pending_q;
  logic [NP-1:0][1:0] granted_q;
  logic [NP-1:0][1:0] owed_q;
  logic [NP-1:0][1:0][tsn_pkg::ClassW-1:0] class_q;
  logic [NP-1:0][1:0][tsn_pkg::FrameLenW-1:0] length_q;
  logic [NP-1:0][1:0] ready_q;
  logic [NP-1:0] active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      granted_q <= '0;
      owed_q <= '0;
      class_q <= '0;
      length_q <= '0;
      ready_q <= '0;
      active_q <= '0;
    end else begin
      active_q  <= active;
      pending_q <= pending;
      granted_q <= granted;
      class_q   <= pending_class;
      length_q  <= pending_length;
      ready_q   <= pending_ready;
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          if (granted[p][m]) begin
            owed_q[p][m] <= 1'b1;
          end else if (started[p][m] || revoke[p][m]) begin
            owed_q[p][m] <= 1'b0;
          end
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
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          assume (!granted[p][m] || (pending[p][m] && fits[p][m] && !owed_q[p][m]));
          assume (!started[p][m] || owed_q[p][m]);
          assume (!granted_q[p][m] || !pending[p][m]);
          if (p != Port) begin
            assume (!pending[p][m] && !granted[p][m] && !started[p][m] && !revoke[p][m]);
          end
          if (pending_q[p][m] && pending[p][m]) begin
            assume (pending_class[p][m] == class_q[p][m]);
            assume (pending_length[p][m] == length_q[p][m]);
            assume (pending_ready[p][m] || !ready_q[p][m]);
          end
        end
      end
    end
  end

  // the harness and the unit see the same permits, head frames and status
  always_comb begin
    if (rst_n) begin
      assert (owed_q[Port] == u_permit.owed_q[Port]);
      assert (pending_q[Port] == u_permit.pending_q[Port]);
      assert (class_q[Port] == u_permit.class_q[Port]);
      assert (active_q[Port] == u_permit.active_last_q[Port]);
    end
  end
`endif

endmodule
