# logic cells between the launching and the capturing pin, buffers left out
proc path_levels {path_end} {
  set levels 0
  set pins [[$path_end path] pins]
  set start [get_property $path_end startpoint]
  set launch [expr {[$start is_top_level_port] ? "" : [get_full_name [$start instance]]}]
  foreach pin $pins {
    if {[$pin is_driver] && ![$pin is_top_level_port] && \
        [get_full_name [$pin instance]] ne $launch} {
      set cell [get_property [$pin instance] ref_name]
      if {![string match BUF* $cell] && ![string match HB* $cell]} {
        incr levels
      }
    }
  }
  return $levels
}
