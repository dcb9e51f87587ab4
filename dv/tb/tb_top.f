+incdir+dv/tb
dv/formal/tsn_formal_gate_rule.sv
dv/formal/tsn_formal_gate_bind.sv
dv/tb/tsn_tb_if.sv
dv/tb/tsn_tb_pkg.sv
dv/tb/tb_upset.sv
dv/tb/tb_top.sv
