`verilator_config

// the package holds constants and fields for every unit, and its size functions read only part of the struct
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tsn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/tsn_pkg.sv" -match "*function variable*"

// a field named queue only clashes with a C++ word in the generated model, not in the design
lint_off -rule SYMRSVDWORD -file "*" -match "*'queue'*"

// the synchronized reset is by design both the last data stage and the released asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*stage_q*"

// the next gate states serve the gate unit's own testbench, and the scheduler reads the time left instead
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/tsn_switch_top.sv" -match "*'gate_next'*"

// AXI4-Lite protection bits carry no meaning for this slave
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/tsn_switch_top.sv" -match "*_axil_*prot*"


