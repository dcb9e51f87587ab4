+incdir+dv/tb
dv/tb/tsn_tb_if.sv
dv/tb/tsn_tb_pkg.sv
dv/tb/tb_upset.sv
dv/tb/tb_top.sv
