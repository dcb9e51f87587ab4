rtl/pkg/tsn_pkg.sv
-y rtl/macros
+incdir+rtl/common
rtl/common/tsn_crc32.sv
rtl/common/tsn_crc32_256.sv
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_1r1w.sv
rtl/common/tsn_counter_inc.sv
rtl/common/tsn_counter_ram.sv
rtl/core/tsn_egress_pkg.sv
rtl/core/tsn_gate_pkg.sv
rtl/core/tsn_ingress_rr.sv
rtl/core/tsn_egress_edit_in.sv
rtl/core/tsn_egress_edit_mon.sv
rtl/core/tsn_egress_edit_crc.sv
rtl/core/tsn_egress_editor.sv
rtl/core/tsn_egress_frame_info.sv
rtl/core/tsn_egress_select.sv
rtl/core/tsn_egress_permit.sv
rtl/core/tsn_egress_shaper.sv
rtl/core/tsn_egress_sched_cfg.sv
rtl/core/tsn_egress_overrun.sv
rtl/core/tsn_egress_read_arb.sv
rtl/core/tsn_egress_counters.sv
rtl/core/tsn_egress_copies.sv
rtl/core/tsn_egress_contexts.sv
rtl/core/tsn_egress_macs.sv
rtl/core/tsn_egress_sent.sv
rtl/core/tsn_egress_sched.sv
dv/unit/egress/tb_egress.sv
