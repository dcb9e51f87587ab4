rtl/pkg/tsn_pkg.sv
rtl/core/tsn_gate_pkg.sv
-y rtl/macros
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_1r1w.sv
rtl/core/tsn_time_cycle.sv
rtl/core/tsn_gate_add.sv
rtl/core/tsn_gate_list.sv
rtl/core/tsn_gate_scrub.sv
rtl/core/tsn_gate_walk.sv
rtl/core/tsn_ingress_rr.sv
rtl/core/tsn_gate_fault.sv
rtl/core/tsn_gate_left.sv
rtl/core/tsn_gate_core.sv
rtl/core/tsn_gate.sv
dv/unit/gate/tb_gate.sv
