rtl/pkg/tsn_pkg.sv
rtl/core/tsn_egress_permit_check.sv
rtl/core/tsn_egress_permit.sv
rtl/core/tsn_egress_shaper.sv
rtl/core/tsn_egress_sched_cfg.sv
dv/unit/sched/tb_sched.sv
