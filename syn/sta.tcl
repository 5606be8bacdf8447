# Static timing of the synthesized netlist, slow corner for setup, fast for hold

set design $::env(VT_DESIGN)
set reports $::env(VT_REPORTS)
set path_count 20

define_corners WC BC
foreach lib $::env(VT_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(VT_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(VT_NETLIST)
link_design $design
read_sdc $::env(VT_SDC)

# The reset nets are not buffered before placement, so we leave out the
# recovery and removal checks and time data pins only.
set sta_recovery_removal_checks_enabled 0

# Size
set cell_count 0
set macro_count 0
set area 0.0
foreach cell [get_cells -hierarchical *] {
  if { [get_property $cell is_hierarchical] } {
    continue
  }
  set liberty [get_property $cell liberty_cell]
  incr cell_count
  set area [expr {$area + [get_property $liberty area]}]
  if { [string match fakeregfile_* [get_name $liberty]] } {
    incr macro_count
  }
}

# Slack
set setup_wns [sta::worst_slack -max -corner WC]
set setup_tns [sta::total_negative_slack -max -corner WC]
set hold_wns [sta::worst_slack -min -corner BC]
set hold_tns [sta::total_negative_slack -min -corner BC]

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

set worst_paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
set worst_paths [lrange $worst_paths 0 [expr {$path_count - 1}]]

# Summary
set summary [open $reports/summary.txt w]
puts $summary [format "%-24s %s" "design" $design]
puts $summary [format "%-24s %d" "cells" $cell_count]
puts $summary [format "%-24s %.1f um^2" "area" $area]
puts $summary [format "%-24s %d" "RAM macros" $macro_count]
puts $summary [format "%-24s %.1f ps" "setup WNS (WC)" $setup_wns]
puts $summary [format "%-24s %.1f ps" "setup TNS (WC)" $setup_tns]
puts $summary [format "%-24s %.1f ps" "hold WNS (BC)" $hold_wns]
puts $summary [format "%-24s %.1f ps" "hold TNS (BC)" $hold_tns]
puts $summary ""
puts $summary "worst setup paths (WC, slack and arrival in ps, depth in cells)"
puts $summary [format "%4s %9s %9s %6s  %s" "rank" "slack" "arrival" "depth" "start -> end"]
set rank 0
foreach path_end $worst_paths {
  incr rank
  puts $summary [format "%4d %9.1f %9.1f %6d  %s -> %s" $rank \
    [get_property $path_end slack] \
    [get_property [lindex [get_property $path_end points] end] arrival] \
    [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $summary

# Full path reports
report_checks -path_delay max -scenes WC -sort_by_slack -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $reports/setup_wc.txt
report_checks -path_delay min -scenes BC -sort_by_slack -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $reports/hold_bc.txt
check_setup -verbose > $reports/check_setup.txt
