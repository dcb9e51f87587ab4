// closed-gate rule in every simulation of the permit unit that lists this file

// The proof resets only at the start and assumes the permits, start events and head frames that
// the scheduler and the MAC allow. A core reset clears the rule together with the unit, so each
// reset starts both from the state the proof starts from, and the scheduler's rules are
// assertions of tsn_egress_macs and of the unit in the same run. A start event can still arrive
// after a flush has revoked its permit, because it crosses from the transmit clock after the MAC
// took the frame. The rule and the unit then both count the frame with the length of that permit,
// which is the length of the frame on the wire, so every group is asserted here as proved.
// OnlyPort keeps its default, so every line port is checked, each with the logic of a proved port
// of its speed, and the host port, whose stream has backpressure, is not.
bind tsn_egress_permit tsn_formal_gate_rule #(
    .Cfg      (Cfg),
    .GateLeftW(GateLeftW)
) u_rule (
    .clk           (clk),
    .rst_n         (rst_n),
    .gate          (gate),
    .gate_left     (gate_left),
    .gate_opens    (gate_opens),
    .gate_hold     (gate_hold),
    .preempt       (preempt),
    .hold_lead     (hold_lead),
    .active        (active),
    .pending       (pending),
    .pending_class (pending_class),
    .pending_length(pending_length),
    .pending_ready (pending_ready),
    .started       (started),
    .granted       (granted),
    .revoke        (revoke),
    .run           (run_q),
    .line          (line_q),
    .granted_length(granted_length_q),
    .owed          (owed_q),
    .rise          (rise_q),
    .cut_ok        (cut_ok_q),
    .left_ns       (left_ns_q),
    .left          (left_q),
    .pending_last  (pending_q),
    .active_last   (active_last_q),
    .settle        (settle_q),
    .ahead_next    (ahead_d),
    .need_next     (need_d),
    .ahead_stage   (ahead_q),
    .need_stage    (need_q),
    .total_stage   (total_q),
    .window_stage  (window_q),
    .fits_stage    (fits_q),
    .gate_first    (gate_ns_q),
    .gate_delayed  (gate_bytes_q),
    .opens_ns      (opens_ns_q),
    .opens_stage   (opens_q),
    .express_lead  (express_lead_q),
    .linger        (linger_q),
    .window_owed   (window_owed_q),
    .stall         (stall_q)
);
