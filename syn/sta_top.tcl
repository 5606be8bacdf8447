# Static timing of the large build stitched from its unit netlists

source [file join [file dirname [info script]] sta_common.tcl]

set design $::env(VT_DESIGN)
set reports $::env(VT_REPORTS)
set path_count 20
set started [clock seconds]

proc step { name } {
  puts [format "%4d s  %s" [expr {[clock seconds] - $::started}] $name]
}

vt_read_libs

# The make target fails on any warning between these two lines, because a
# port name that does not match only gives a warning when the design links.
puts "link: begin"
foreach netlist $::env(VT_NETLISTS) {
  read_verilog $netlist
}
if { ![link_design $design] } {
  error "link_design $design failed"
}
puts "link: end"
read_sdc $::env(VT_SDC)

# The reset nets are not buffered before placement, so we leave out the
# recovery and removal checks and time data pins only.
set sta_recovery_removal_checks_enabled 0

# The unit instance that holds a leaf cell or pin, or glue
proc unit_of { name } {
  set slash [string first / $name]
  if { $slash < 0 } {
    return glue
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

# Size, by unit instance
step size
array set unit_cells {}
array set unit_area {}

proc count_unit { cell cell_area } {
  set unit [unit_of [get_full_name $cell]]
  if { ![info exists ::unit_cells($unit)] } {
    set ::unit_cells($unit) 0
    set ::unit_area($unit) 0.0
  }
  incr ::unit_cells($unit)
  set ::unit_area($unit) [expr {$::unit_area($unit) + $cell_area}]
}

set size [vt_size count_unit]

# Slack
step setup
set setup_wns [sta::worst_slack -max -corner WC]
set setup_tns [sta::total_negative_slack -max -corner WC]
step hold
set hold_wns [sta::worst_slack -min -corner BC]
set hold_tns [sta::total_negative_slack -min -corner BC]
step "other corners"
set other_slack {}
foreach {delay corner} {max BC min WC} {
  lappend other_slack [sta::worst_slack -$delay -corner $corner] [sta::total_negative_slack -$delay -corner $corner]
}

proc pin_unit { pin } {
  if { [$pin is_top_level_port] } {
    return port
  }
  return [unit_of [get_full_name [get_cells -of_objects $pin]]]
}

# Units a path runs through, in order
proc path_units { path_end } {
  set units {}
  foreach point [get_property $path_end points] {
    set unit [pin_unit [get_property $point pin]]
    if { [lindex $units end] != $unit } {
      lappend units $unit
    }
  }
  return $units
}

# A search frees the path ends of the one before, so every set of paths is
# written out before the next search.
proc path_lines { path_ends with_units } {
  set lines {}
  set rank 0
  foreach path_end $path_ends {
    incr rank
    lappend lines [path_line $rank $path_end]
    if { $with_units } {
      lappend lines "                                 via [join [path_units $path_end] { -> }]"
    }
  }
  return $lines
}

# Failing endpoints by the unit that holds them, with their total slack and
# the worst path into each unit
proc failing_by_unit { min_max scene } {
  set failing {}
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $scene -slack_max 0 \
                      -group_path_count 1000000 -endpoint_path_count 1] {
    set unit [pin_unit [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    if { ![dict exists $failing $unit] } {
      dict set failing $unit [list 0 0.0 $slack ""]
    }
    lassign [dict get $failing $unit] count total worst line
    if { $line == "" || $slack < $worst } {
      set worst $slack
      set line "[get_full_name [get_property $path_end startpoint]] -> [get_full_name [get_property $path_end endpoint]]"
    }
    dict set failing $unit [list [expr {$count + 1}] [expr {$total + $slack}] $worst $line]
  }
  return $failing
}

proc put_failing { channel failing } {
  puts $channel [format "%-40s %9s %11s %9s  %s" "unit" "endpoints" "TNS" "WNS" "worst path"]
  foreach unit [lsort [dict keys $failing]] {
    lassign [dict get $failing $unit] count total worst line
    puts $channel [format "%-40s %9d %11.1f %9.1f  %s" $unit $count $total $worst $line]
  }
}

# Worst setup paths
step "worst paths"
set worst_paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
set worst_lines [path_lines [lrange $worst_paths 0 [expr {$path_count - 1}]] 0]
report_checks -path_delay max -scenes WC -sort_by_slack -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $reports/setup_wc.txt

# Crossings between units
# A leaf load whose driver sits in another unit instance or in the glue marks
# a crossing, and its own worst slack is that of the worst path crossing
# there. We take it from the slacks already found, because a search with
# -through every unit port took about 20 minutes. Nets driven by a top-level
# port are left out, since they have the same input budget as in the unit runs.
step crossings
set unit_instances {}
foreach cell [get_cells *] {
  if { [get_property $cell is_hierarchical] } {
    lappend unit_instances $cell
  }
}
array set seen_nets {}
array set pair_slack {}
array set pair_failing {}
array set pair_load {}
set crossings {}
foreach instance $unit_instances {
  foreach boundary_pin [get_pins -of_objects $instance] {
    # An open unit output has a NULL net
    set net [get_nets -of_objects $boundary_pin]
    if { $net == "" || $net == "NULL" } {
      continue
    }
    set net_name [get_full_name $net]
    if { [info exists seen_nets($net_name)] } {
      continue
    }
    set seen_nets($net_name) 1

    set driver ""
    set loads {}
    set pins [$net connected_pin_iterator]
    while { [$pins has_next] } {
      set pin [$pins next]
      if { [$pin is_top_level_port] } {
        if { [get_property $pin direction] == "input" } {
          set driver $pin
        }
      } elseif { [$pin is_leaf] } {
        if { [get_property $pin direction] == "output" } {
          set driver $pin
        } else {
          lappend loads $pin
        }
      }
    }
    $pins finish
    if { $driver == "" || [$driver is_top_level_port] } {
      continue
    }

    set from [pin_unit $driver]
    foreach load $loads {
      set to [pin_unit $load]
      if { $to == $from } {
        continue
      }
      set slack [get_property $load slack_max]
      if { $slack == "INF" } {
        continue
      }
      lappend crossings [list $slack $load]
      set pair "$from -> $to"
      if { ![info exists pair_slack($pair)] } {
        set pair_slack($pair) $slack
        set pair_failing($pair) 0
        set pair_load($pair) $load
      } elseif { $slack < $pair_slack($pair) } {
        set pair_slack($pair) $slack
        set pair_load($pair) $load
      }
      if { $slack < 0 } {
        incr pair_failing($pair)
      }
    }
  }
}
set crossings [lsort -real -index 0 $crossings]

# Full paths through the worst crossings
step "crossing paths"
set crossing_pins {}
foreach crossing [lrange $crossings 0 [expr {$path_count - 1}]] {
  lappend crossing_pins [lindex $crossing 1]
}
set cross_lines {}
set cross_paths {}
if { [llength $crossing_pins] > 0 } {
  set cross_paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
    -through $crossing_pins -group_path_count $path_count -endpoint_path_count 1]
  set cross_paths [lrange $cross_paths 0 [expr {$path_count - 1}]]
  set cross_lines [path_lines $cross_paths 1]
}
sta::redirect_file_begin $reports/across_wc.txt
sta::report_path_ends $cross_paths
sta::redirect_file_end

# Failing endpoints
step "failing endpoints"
set setup_failing [failing_by_unit max WC]
set hold_failing [failing_by_unit min BC]

# Worst hold paths
step "hold paths"
set hold_paths [find_timing_paths -path_delay min -scenes BC -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
set hold_lines [path_lines [lrange $hold_paths 0 [expr {$path_count - 1}]] 1]
report_checks -path_delay min -scenes BC -sort_by_slack -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $reports/hold_bc.txt

step reports
vt_write_summary $reports/summary.txt $design $size \
  [list $setup_wns $setup_tns $hold_wns $hold_tns {*}$other_slack] $worst_lines

# Crossings and hold, with the units each path runs through
set across [open $reports/across.txt w]
puts $across "failing setup endpoints by unit (WC, ps)"
put_failing $across $setup_failing
puts $across ""
puts $across "failing hold endpoints by unit (BC, ps)"
put_failing $across $hold_failing
puts $across ""
puts $across "worst setup slack by unit crossing (WC, ps), with the failing loads and the worst load"
puts $across [format "%9s %7s  %s" "slack" "failing" "driver unit -> load unit: load pin"]
set pairs {}
foreach pair [array names pair_slack] {
  lappend pairs [list $pair_slack($pair) $pair]
}
foreach entry [lsort -real -index 0 $pairs] {
  set pair [lindex $entry 1]
  puts $across [format "%9.1f %7d  %s: %s" $pair_slack($pair) $pair_failing($pair) $pair \
    [get_full_name $pair_load($pair)]]
}
puts $across ""
puts $across "worst setup paths through the $path_count worst crossing loads (WC, slack and arrival in ps, depth in cells)"
path_header $across
foreach line $cross_lines {
  puts $across $line
}
puts $across ""
puts $across "worst hold paths (BC, slack and arrival in ps, depth in cells)"
path_header $across
foreach line $hold_lines {
  puts $across $line
}
close $across

# Cells by unit instance
set by_unit [open $reports/units.txt w]
puts $by_unit [format "| %-40s | %9s | %11s |" "unit instance" "cells" "area (um^2)"]
puts $by_unit [format "|%s|%s:|%s:|" [string repeat - 42] [string repeat - 10] [string repeat - 12]]
foreach unit [lsort [array names unit_cells]] {
  puts $by_unit [format "| %-40s | %9d | %11.1f |" $unit $unit_cells($unit) $unit_area($unit)]
}
close $by_unit

check_setup -verbose > $reports/check_setup.txt
step done
