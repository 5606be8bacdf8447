# Routing check and timing of a routed unit at both corners, on the flow's
# extracted parasitics

source [file join [file dirname [info script]] sta_common.tcl]

set results $::env(VT_RESULTS)
set reports $::env(VT_REPORTS)

vt_read_libs
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Logic cells and RAM macros, without taps and fillers
set cells 0
set macros 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr macros
  } elseif { [$master getType] != "CORE" || [string match {TAPCELL*} [$master getName]] } {
    continue
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

set timing [open $reports/summary.txt w]
puts $timing [format "%-16s %d" "cells" $cells]
puts $timing [format "%-16s %d" "RAM macros" $macros]
puts $timing [format "%-16s %.1f" "area" $area]
puts $timing [format "%-16s %d" "unrouted nets" $unrouted]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts $timing [format "%-16s %10.1f %12.1f" "$check $corner" \
      [sta::worst_slack -$delay -corner $corner] [sta::total_negative_slack -$delay -corner $corner]]
  }
}
close $timing

foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 > $reports/setup_[string tolower $corner].txt
  report_checks -path_delay min -scenes $corner -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 > $reports/hold_[string tolower $corner].txt
}
