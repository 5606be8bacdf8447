# Procedures shared by the unit and the whole-build timing scripts

proc vt_read_libs {} {
  define_corners WC BC
  foreach lib $::env(VT_WC_LIBS) {
    read_liberty -corner WC $lib
  }
  foreach lib $::env(VT_BC_LIBS) {
    read_liberty -corner BC $lib
  }
}

# Leaf cells, their area and the RAM macros among them. Each leaf is also
# handed to the command prefix per_cell, if one is given, with its area.
proc vt_size { {per_cell {}} } {
  set count 0
  set macros 0
  set area 0.0
  foreach cell [get_cells -hierarchical *] {
    if { [get_property $cell is_hierarchical] } {
      continue
    }
    set liberty [get_property $cell liberty_cell]
    set cell_area [get_property $liberty area]
    incr count
    set area [expr {$area + $cell_area}]
    if { [string match fakeregfile_* [get_name $liberty]] } {
      incr macros
    }
    if { $per_cell != {} } {
      {*}$per_cell $cell $cell_area
    }
  }
  return [list $count $area $macros]
}

# Cells between start and end point
proc logic_depth { path_end } {
  set instances {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [$pin is_top_level_port] } {
      continue
    }
    set instance [get_full_name [get_cells -of_objects $pin]]
    if { [lsearch -exact $instances $instance] < 0 } {
      lappend instances $instance
    }
  }
  set depth [llength $instances]
  foreach pin [list [get_property $path_end startpoint] [get_property $path_end endpoint]] {
    if { ![$pin is_top_level_port] } {
      incr depth -1
    }
  }
  return $depth
}

proc path_line { rank path_end } {
  return [format "%4d %9.1f %9.1f %6d  %s -> %s" $rank \
    [get_property $path_end slack] \
    [get_property [lindex [get_property $path_end points] end] arrival] \
    [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

proc path_header { channel } {
  puts $channel [format "%4s %9s %9s %6s  %s" "rank" "slack" "arrival" "depth" "start -> end"]
}

# summary.txt, whose field names the make targets check
proc vt_write_summary { path design size slack lines } {
  lassign $size count area macros
  lassign $slack setup_wns setup_tns hold_wns hold_tns setup_bc_wns setup_bc_tns hold_wc_wns hold_wc_tns
  set summary [open $path w]
  puts $summary [format "%-24s %s" "design" $design]
  puts $summary [format "%-24s %d" "cells" $count]
  puts $summary [format "%-24s %.1f um^2" "area" $area]
  puts $summary [format "%-24s %d" "RAM macros" $macros]
  puts $summary [format "%-24s %.1f ps" "setup WNS (WC)" $setup_wns]
  puts $summary [format "%-24s %.1f ps" "setup TNS (WC)" $setup_tns]
  puts $summary [format "%-24s %.1f ps" "hold WNS (BC)" $hold_wns]
  puts $summary [format "%-24s %.1f ps" "hold TNS (BC)" $hold_tns]
  puts $summary [format "%-24s %.1f ps" "setup WNS (BC)" $setup_bc_wns]
  puts $summary [format "%-24s %.1f ps" "setup TNS (BC)" $setup_bc_tns]
  puts $summary [format "%-24s %.1f ps" "hold WNS (WC)" $hold_wc_wns]
  puts $summary [format "%-24s %.1f ps" "hold TNS (WC)" $hold_wc_tns]
  puts $summary ""
  puts $summary "worst setup paths (WC, slack and arrival in ps, depth in cells)"
  path_header $summary
  foreach line $lines {
    puts $summary $line
  }
  close $summary
}
