set unit $::env(TSN_SYN_UNIT)
set build_dir $::env(TSN_SYN_BUILD)
set syn_dir [file dirname [info script]]
source [file join $syn_dir asap7.tcl]
source [file join $syn_dir levels.tcl]
set out_dir [file join $build_dir $unit]

# unit netlist alone
foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
set netlist_file [file join $out_dir buffered.v]
read_verilog $netlist_file
set netlist [open $netlist_file]
regexp {^module \\?([^\s(]+)} [read $netlist] -> top
close $netlist
link_design [string map {[ \\[ ] \\]} $top]

# The layout constraints give every unit port its own delays. Recovery and removal wait for
# the buffered reset nets of layout, as in the full timing run.
read_sdc [file join $syn_dir .. pnr constraint.sdc]
set sta_recovery_removal_checks_enabled 0

# worst setup path between flip-flops, then the worst from or to a unit port
proc worst_path {args} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $path_ends] == 0} {
    return "none"
  }
  set path_end [lindex $path_ends 0]
  return [format "%.0f %d %s -> %s" [get_property $path_end slack] [path_levels $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
}

set stat [open [file join $out_dir buffered_stat.txt]]
set summary_values [read $stat]
close $stat
set summary [open [file join $out_dir unit_timing.txt] w]
puts $summary "$unit [string trim $summary_values]"
puts $summary "  internal [worst_path -from [all_registers -clock_pins] -to [all_registers -data_pins]]"

# a port wrapper also gives the worst path of each of its clocks
set clocks [all_clocks]
if {[llength $clocks] > 1} {
  foreach clock $clocks {
    set name [get_name $clock]
    puts $summary "  internal $name [worst_path -from [all_registers -clock $name -clock_pins] \
        -to [all_registers -clock $name -data_pins]]"
  }
}
puts $summary "  boundary [worst_path -from [all_inputs -no_clocks]]"
puts $summary "  boundary [worst_path -to [all_outputs]]"
close $summary
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1 \
    > [file join $out_dir worst_paths.txt]
