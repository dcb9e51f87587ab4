rtl/pkg/tsn_pkg.sv
rtl/core/tsn_egress_pkg.sv
rtl/core/tsn_gate_pkg.sv
rtl/core/tsn_frer_pkg.sv
-y rtl/macros
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_1r1w.sv
rtl/common/tsn_counter_inc.sv
rtl/common/tsn_counter_ram.sv
rtl/core/tsn_csr_tmr.sv
rtl/core/tsn_csr_regs.sv
rtl/core/tsn_csr.sv
rtl/core/tsn_time_counter.sv
rtl/core/tsn_time_adjust.sv
rtl/core/tsn_time_rx_capture.sv
rtl/core/tsn_time_tx_record.sv
rtl/core/tsn_time.sv
rtl/core/tsn_fwd_fault.sv
rtl/core/tsn_safety_hold.sv
rtl/core/tsn_safety_marks.sv
rtl/core/tsn_safety_record.sv
rtl/core/tsn_safety_residence.sv
rtl/core/tsn_safety_wdg.sv
rtl/core/tsn_scrub.sv
rtl/core/tsn_stats.sv
rtl/core/tsn_safety.sv
dv/unit/csr/tb_csr.sv
