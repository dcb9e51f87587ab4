rtl/pkg/tsn_pkg.sv
-y rtl/macros
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_1r1w.sv
rtl/core/tsn_fwd_fault.sv
rtl/core/tsn_psfp_count.sv
rtl/core/tsn_psfp_blocked.sv
rtl/core/tsn_psfp_isolate.sv
rtl/core/tsn_psfp_meter.sv
rtl/core/tsn_psfp.sv
dv/unit/psfp/tb_psfp.sv
