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

# The loop search of check copies a cell's whole port for every bit pair it follows, so its time
# grows with the product of the port widths. Read ports drop the address bits above their depth,
# as synthesis does, and wide multiplexers are split into one cell per bit.
wreduce t:\$memrd_v2
simplemap t:\$mux t:\$bwmux %u r:WIDTH>=256 %i
check -assert -noinit
