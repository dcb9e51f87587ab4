[tasks]
port0
port1
port2

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
port0: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0
port1: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1
port2: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2
prep -top tsn_formal_gate

[files]
../../rtl/pkg/tsn_pkg.sv
../../rtl/core/tsn_egress_permit.sv
tsn_formal_gate_rule.sv
tsn_formal_gate.sv
