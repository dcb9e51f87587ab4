rtl/pkg/tsn_pkg.sv
rtl/core/tsn_frer_pkg.sv
-y rtl/macros
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_1r1w.sv
rtl/core/tsn_fwd_fault.sv
rtl/core/tsn_frer_recover.sv
rtl/core/tsn_frer_pipe.sv
rtl/core/tsn_frer.sv
dv/unit/frer/tb_frer.sv
