set build_dir $::env(TSN_SYN_BUILD)
set syn_dir [file dirname [info script]]
source [file join $syn_dir asap7.tcl]
source [file join $syn_dir levels.tcl]

# design
foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
set units [dict keys $unit_paths]
foreach unit [concat $units top] {
  if {$unit eq "top" || [dict get $unit_sources $unit] eq $unit} {
    read_verilog [file join $build_dir $unit buffered.v]
  }
}
link_design tsn_switch_top
read_sdc [file join $syn_dir tsn_switch_top.sdc]

# The reset nets reach every flop unbuffered until placement, so recovery and removal checks
# are left to the layout run and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 20 -fields {fanout cap slew} -digits 1 \
    > [file join $build_dir worst_paths.txt]
check_setup -verbose > [file join $build_dir check_setup.txt]
report_tns > [file join $build_dir tns.txt]
report_wns >> [file join $build_dir tns.txt]

# instance names hold brackets, so units are found by walking the top level, not by pattern
proc unit_cells {path} {
  foreach cell [get_cells *] {
    if {[string map {\\ ""} [get_full_name $cell]] eq $path} {
      set cells {}
      set children [$cell child_iterator]
      while {[$children has_next]} {
        lappend cells [$children next]
      }
      $children finish
      return $cells
    }
  }
  error "no instance $path"
}

proc unit_stat {unit} {
  if {$unit ne "top"} {
    set unit [dict get $::unit_sources $unit]
  }
  set stat [open [file join $::build_dir $unit buffered_stat.txt]]
  set values [read $stat]
  close $stat
  return $values
}

# worst setup paths ending in each unit, the top level glue counted under top
set summary [open [file join $build_dir summary.txt] w]
puts $summary [format "%-14s %9s %12s %9s %6s  %s" unit cells area_um2 slack_ps levels "start -> end"]
set total_cells 0
set total_area 0.0
foreach unit [concat $units top] {
  if {$unit eq "top"} {
    set endpoints {}
    foreach cell [get_cells *] {
      if {[$cell is_leaf]} {
        lappend endpoints $cell
      }
    }
  } else {
    set endpoints [unit_cells [dict get $unit_paths $unit]]
  }
  set stat [unit_stat $unit]
  set cells [dict get $stat cells]
  set area [dict get $stat area]
  set macros [dict get $stat macros]
  set total_cells [expr {$total_cells + $cells}]
  set total_area [expr {$total_area + $area}]
  set path_ends [find_timing_paths -to $endpoints -path_delay max -group_path_count 3 \
      -endpoint_path_count 1 -sort_by_slack]
  set first 1
  foreach path_end [lsort -command {apply {{a b} {
        expr {[$a slack] < [$b slack] ? -1 : ([$a slack] > [$b slack] ? 1 : 0)}}}} $path_ends] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set slack [format %.0f [get_property $path_end slack]]
    if {$first} {
      puts $summary [format "%-14s %9d %12.1f %9s %6d  %s -> %s" $unit $cells $area $slack \
          [path_levels $path_end] $start $end]
      set first 0
    } else {
      puts $summary [format "%-14s %9s %12s %9s %6d  %s -> %s" "" "" "" $slack \
          [path_levels $path_end] $start $end]
    }
  }
  if {$first} {
    puts $summary [format "%-14s %9d %12.1f %9s" $unit $cells $area none]
  }
}
puts $summary [format "%-14s %9d %12.1f" total $total_cells $total_area]
close $summary
