// closed-gate rule in every simulation of the permit unit that lists this file
bind tsn_egress_permit tsn_formal_gate_rule #(
    .Cfg      (Cfg),
    .GateLeftW(GateLeftW)
) u_rule (
    .clk           (clk),
    .rst_n         (rst_n),
    .gate_left     (gate_left),
    .active        (active),
    .pending       (pending),
    .pending_class (pending_class),
    .pending_length(pending_length),
    .pending_ready (pending_ready),
    .started       (started),
    .granted       (granted),
    .revoke        (revoke),
    .run           (run_q),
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
    .fits_stage    (fits_q)
);
