rtl/pkg/tsn_pkg.sv
-y rtl/macros
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_1r1w.sv
rtl/core/tsn_fwd_fault.sv
rtl/core/tsn_fwd_fdb.sv
rtl/core/tsn_fwd_scrub.sv
rtl/core/tsn_fwd.sv
dv/unit/fwd/tb_fwd.sv
