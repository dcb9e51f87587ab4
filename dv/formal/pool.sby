[tasks]
prove4
bmc16

[options]
prove4: mode prove
bmc16: mode bmc
bmc16: depth 20

[engines]
prove4: abc pdr
bmc16: smtbmc yices

[script]
prove4: read_slang --ignore-assertions tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_1r1w.sv tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv --top tsn_bufmgr_pool -G Depth=4
prove4: read_slang -D FORMAL tsn_formal_pool.sv --top tsn_formal_pool -G Depth=4
bmc16: read_slang --ignore-assertions tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_1r1w.sv tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv --top tsn_bufmgr_pool -G Depth=16
bmc16: read_slang -D FORMAL tsn_formal_pool.sv --top tsn_formal_pool -G Depth=16
prep -top tsn_formal_pool
prove4: memory_map
prove4: opt -fast

[files]
../../rtl/pkg/tsn_pkg.sv
../../rtl/common/tsn_secded_enc.sv
../../rtl/common/tsn_secded_dec.sv
../../rtl/common/tsn_ram_1r1w.sv
../../rtl/core/tsn_bufmgr_scrub.sv
../../rtl/core/tsn_bufmgr_pool.sv
tsn_formal_pool.sv
