yosys -import

set filelist [lindex $argv 0]
# concurrent assertions are checked in simulation, so elaboration skips them
read_slang -f $filelist --top tsn_switch_top --ignore-assertions
hierarchy -check -top tsn_switch_top
yosys proc

# the clock gate model holds the only intended latch
select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u a:src=*tsn_clk_gate.sv* %d

flatten
opt_clean
check -assert -noinit
