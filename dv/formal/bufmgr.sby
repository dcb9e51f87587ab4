[tasks]
bmc
bw
abc

[options]
mode bmc
depth 50

[engines]
bmc: smtbmc yices
bw: smtbmc bitwuzla
abc: abc bmc3

[script]
read_slang -D FORMAL tsn_formal_props.sv --top tsn_formal_assert --top tsn_formal_assume
~abc: read_slang --ignore-assertions -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_sp.sv tsn_ram_1r1w.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv  tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv tsn_bufmgr_cells.sv tsn_bufmgr_drop.sv tsn_bufmgr_adm.sv tsn_bufmgr_release.sv tsn_bufmgr_queue.sv tsn_bufmgr.sv tsn_formal_bufmgr_check.sv tsn_formal_bufmgr_bind.sv tsn_formal_bufmgr.sv --top tsn_formal_bufmgr
abc: read_slang --ignore-assertions -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_sp.sv tsn_ram_1r1w.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv  tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv tsn_bufmgr_cells.sv tsn_bufmgr_drop.sv tsn_bufmgr_adm.sv tsn_bufmgr_release.sv tsn_bufmgr_queue.sv tsn_bufmgr.sv tsn_formal_bufmgr_check.sv tsn_formal_bufmgr_bind.sv tsn_formal_bufmgr.sv --top tsn_formal_bufmgr -G Scrub=0
prep -top tsn_formal_bufmgr
abc: flatten
abc: select -set coi t:$check t:$assert t:$assume %u %u %ci*
abc: delete c:* @coi %d
abc: opt_clean
abc: stat

[files]
../../rtl/pkg/tsn_pkg.sv
../../rtl/common/tsn_secded_enc.sv
../../rtl/common/tsn_secded_dec.sv
../../rtl/common/tsn_ram_sp.sv
../../rtl/common/tsn_ram_1r1w.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/core/tsn_bufmgr_scrub.sv
../../rtl/core/tsn_bufmgr_pool.sv
../../rtl/core/tsn_bufmgr_cells.sv
../../rtl/core/tsn_bufmgr_drop.sv
../../rtl/core/tsn_bufmgr_adm.sv
../../rtl/core/tsn_bufmgr_release.sv
../../rtl/core/tsn_bufmgr_queue.sv
../../rtl/core/tsn_bufmgr.sv
tsn_formal_props.sv
tsn_formal_bufmgr_check.sv
tsn_formal_bufmgr_bind.sv
tsn_formal_bufmgr.sv
