rtl/pkg/tsn_pkg.sv
rtl/core/tsn_egress_pkg.sv
rtl/core/tsn_gate_pkg.sv
rtl/core/tsn_egress_permit.sv
rtl/core/tsn_egress_shaper.sv
rtl/core/tsn_egress_sched_cfg.sv
rtl/core/tsn_egress_overrun.sv
rtl/core/tsn_ingress_rr.sv
rtl/core/tsn_egress_select.sv
rtl/core/tsn_egress_macs.sv
rtl/core/tsn_egress_copies.sv
dv/formal/tsn_formal_gate_rule.sv
dv/formal/tsn_formal_gate_bind.sv
dv/unit/sched/tb_sched.sv
