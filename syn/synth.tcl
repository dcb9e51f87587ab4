yosys -import

lassign $argv filelist unit build_dir
source [file join [file dirname [info script]] asap7.tcl]
set out_dir [file join $build_dir $unit]
file mkdir $out_dir

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set abc_libs {}
foreach lib $std_libs {
  lappend abc_libs -liberty $lib
}
set stat_libs $abc_libs
foreach lib $macro_libs {
  lappend stat_libs -liberty $lib
}
set abc_constr [file join $out_dir abc.constr]
set constr [open $abc_constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# the macro models next to the wrappers are for simulation, the liberty views stand in here
foreach lib [concat $std_libs $macro_libs] {
  read_liberty -lib $lib
}
set slang_args [list -f $filelist --top tsn_switch_top --ignore-assertions --keep-hierarchy \
    -D SYNTHESIS]
foreach macro $macro_names {
  lappend slang_args --blackboxed-module $macro
}
read_slang {*}$slang_args
hierarchy -top tsn_switch_top

# Submodules that can be timed alone when their unit is too large for a quick run. They are
# not part of the full build, whose unit netlists already contain them.
set part_paths [dict create]
set parts_file [open [file join [file dirname [info script]] parts.txt]]
foreach line [split [string trim [read $parts_file]] "\n"] {
  lassign $line name path
  dict set part_paths $name $path
}
close $parts_file

# slang names every instance's module after its path, so a unit is found by its instance path
proc module_of {path} {
  set suffix "\$tsn_switch_top.$path"
  set length [string length $suffix]
  foreach name [split [tee -q -s result.string ls] "\n"] {
    set name [string trim $name]
    if {[string range $name end-[expr {$length - 1}] end] eq $suffix} {
      return $name
    }
  }
  error "no module for instance $path"
}

# selection patterns treat brackets as a class, so a question mark stands in for each
proc pattern_of {name} {
  return [string map {\[ ? \] ?} $name]
}

if {$unit eq "top"} {
  set modules [dict create]
  dict for {name path} $unit_paths {
    dict set modules $name [module_of $path]
  }
  dict for {name path} $unit_paths {
    set source [dict get $unit_sources $name]
    if {$source eq $name} {
      blackbox [pattern_of [dict get $modules $name]]
    } else {
      chtype -set [dict get $modules $source] tsn_switch_top/[pattern_of $path]
    }
  }
  set top tsn_switch_top
} elseif {[dict exists $unit_paths $unit]} {
  set top [module_of [dict get $unit_paths $unit]]
} else {
  set top [module_of [dict get $part_paths $unit]]
}
hierarchy -top $top

# generic synthesis
synth -top $top -flatten -noabc -extra-map $lcu_map
yosys rename -wire
opt_clean -purge

# mapping
techmap -map $latch_map
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero
abc -D $core_period -constr $abc_constr {*}$abc_libs {*}$dont_use_args
hilomap -singleton -hicell {*}$tie_high -locell {*}$tie_low
opt_clean -purge
check -mapped

# outputs
tee -o [file join $out_dir stat.txt] stat -top $top {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec [file join $out_dir netlist.v]
