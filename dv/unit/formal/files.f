rtl/pkg/tsn_pkg.sv
-y rtl/macros
rtl/core/tsn_frer_pkg.sv
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_sp.sv
rtl/common/tsn_ram_1r1w.sv
rtl/core/tsn_bufmgr_scrub.sv
rtl/core/tsn_bufmgr_pool.sv
rtl/core/tsn_bufmgr_release.sv
rtl/core/tsn_bufmgr_cells.sv
rtl/core/tsn_frer_recover.sv
dv/formal/tsn_formal_pool.sv
dv/formal/tsn_formal_recover.sv
dv/formal/tsn_formal_bufmgr_check.sv
dv/formal/tsn_formal_cells.sv
dv/unit/formal/tb_formal.sv
