rtl/pkg/tsn_pkg.sv
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/core/tsn_mm_regs.sv
dv/unit/merge/tb_merge.sv
