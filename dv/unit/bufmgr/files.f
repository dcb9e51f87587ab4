// the RAM backdoor loops run thousands of event handshakes in one time step
--converge-limit 1000000
rtl/pkg/tsn_pkg.sv
-y rtl/macros
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_sp.sv
rtl/common/tsn_ram_1r1w.sv
rtl/core/tsn_bufmgr_scrub.sv
rtl/core/tsn_bufmgr_pool.sv
rtl/core/tsn_bufmgr_cells.sv
rtl/core/tsn_bufmgr_drop.sv
rtl/core/tsn_bufmgr_adm.sv
rtl/core/tsn_bufmgr_release.sv
rtl/core/tsn_bufmgr_queue.sv
rtl/core/tsn_bufmgr.sv
dv/unit/bufmgr/tb_bufmgr_env.sv
dv/unit/bufmgr/tb_bufmgr.sv
dv/formal/tsn_formal_bufmgr_check.sv
dv/formal/tsn_formal_bufmgr_bind.sv
