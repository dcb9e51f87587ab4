[tasks]
port0_hold
port0_state
port0_part
port0_above0
port0_above1
port0_falls
port0_read
port0_sum
port0_fits
port0
port1_hold
port1_state
port1_part
port1_above0
port1_above1
port1_falls
port1_read
port1_sum
port1_fits
port1
port2_hold
port2_state
port2_part
port2_above0
port2_above1
port2_falls
port2_read
port2_sum
port2_fits
port2

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
port0_hold: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=512 -G Assume=0
port0_state: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=1 -G Assume=512
port0_part: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=2 -G Assume=1
port0_above0: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=4 -G Assume=3
port0_above1: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=8 -G Assume=1
port0_falls: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=16 -G Assume=1
port0_read: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=32 -G Assume=31
port0_sum: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=64 -G Assume=63
port0_fits: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=128 -G Assume=127
port0: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=0 -G Prove=256 -G Assume=255
port1_hold: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=512 -G Assume=0
port1_state: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=1 -G Assume=512
port1_part: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=2 -G Assume=1
port1_above0: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=4 -G Assume=3
port1_above1: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=8 -G Assume=1
port1_falls: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=16 -G Assume=1
port1_read: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=32 -G Assume=31
port1_sum: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=64 -G Assume=63
port1_fits: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=128 -G Assume=127
port1: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=1 -G Prove=256 -G Assume=255
port2_hold: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=512 -G Assume=0
port2_state: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=1 -G Assume=512
port2_part: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=2 -G Assume=1
port2_above0: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=4 -G Assume=3
port2_above1: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=8 -G Assume=1
port2_falls: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=16 -G Assume=1
port2_read: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=32 -G Assume=31
port2_sum: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=64 -G Assume=63
port2_fits: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=128 -G Assume=127
port2: read_slang -D TSN_CFG_FORMAL -D FORMAL tsn_pkg.sv tsn_egress_permit.sv tsn_formal_gate_rule.sv tsn_formal_gate.sv --top tsn_formal_gate -G Port=2 -G Prove=256 -G Assume=255
prep -top tsn_formal_gate

[files]
../../rtl/pkg/tsn_pkg.sv
../../rtl/core/tsn_egress_permit.sv
tsn_formal_gate_rule.sv
tsn_formal_gate.sv
