[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions tsn_pkg.sv tsn_frer_pkg.sv tsn_frer_recover.sv --top tsn_frer_recover
read_slang -D FORMAL tsn_pkg.sv tsn_frer_pkg.sv tsn_formal_recover.sv --top tsn_formal_recover
prep -top tsn_formal_recover

[files]
../../rtl/pkg/tsn_pkg.sv
../../rtl/core/tsn_frer_pkg.sv
../../rtl/core/tsn_frer_recover.sv
tsn_formal_recover.sv
