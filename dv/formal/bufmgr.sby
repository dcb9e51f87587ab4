[tasks]
bmc
cells_bmc
cells_scrub
cells_prove

[options]
bmc: mode bmc
bmc: depth 44
cells_bmc: mode bmc
cells_bmc: depth 42
cells_scrub: mode bmc
cells_scrub: depth 42
cells_prove: mode prove

[engines]
bmc: abc bmc3
cells_bmc: smtbmc yices
cells_scrub: smtbmc yices
cells_prove: abc pdr

[script]
read_slang -D FORMAL tsn_formal_props.sv --top tsn_formal_assert --top tsn_formal_assume
bmc: read_slang --ignore-assertions -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_sp.sv tsn_ram_1r1w.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv tsn_bufmgr_release.sv tsn_bufmgr_cells.sv tsn_bufmgr_drop.sv tsn_bufmgr_adm.sv tsn_bufmgr_queue.sv tsn_bufmgr.sv tsn_formal_bufmgr_check.sv tsn_formal_bufmgr_bind.sv tsn_formal_bufmgr.sv --top tsn_formal_bufmgr
cells_bmc: read_slang --ignore-assertions -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_sp.sv tsn_ram_1r1w.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv tsn_bufmgr_release.sv tsn_bufmgr_cells.sv tsn_formal_bufmgr_check.sv tsn_formal_cells.sv --top tsn_formal_cells
cells_scrub: read_slang --ignore-assertions -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_sp.sv tsn_ram_1r1w.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv tsn_bufmgr_release.sv tsn_bufmgr_cells.sv tsn_formal_bufmgr_check.sv tsn_formal_cells.sv --top tsn_formal_cells -G Scrub=1
cells_prove: read_slang --ignore-assertions -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_secded_enc.sv tsn_secded_dec.sv tsn_ram_sp.sv tsn_ram_1r1w.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv tsn_bufmgr_scrub.sv tsn_bufmgr_pool.sv tsn_bufmgr_release.sv tsn_bufmgr_cells.sv tsn_formal_bufmgr_check.sv tsn_formal_cells.sv --top tsn_formal_cells
bmc: prep -top tsn_formal_bufmgr
~bmc: prep -top tsn_formal_cells
flatten
# only the logic that the properties read is kept, so that the data banks leave the model
select -set coi t:$check t:$assert t:$assume %u %u %ci*
delete c:* @coi %d
opt_clean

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
tsn_formal_cells.sv
