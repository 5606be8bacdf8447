# Static timing of the synthesized netlist at the slow and fast corners

source [file join [file dirname [info script]] sta_common.tcl]

set design $::env(VT_DESIGN)
set reports $::env(VT_REPORTS)
set path_count 20

vt_read_libs
read_verilog $::env(VT_NETLIST)
link_design $design
read_sdc $::env(VT_SDC)

# The reset nets are not buffered before placement, so we leave out the
# recovery and removal checks and time data pins only.
set sta_recovery_removal_checks_enabled 0

set size [vt_size]
set slack {}
foreach {delay corner} {max WC min BC max BC min WC} {
  lappend slack [sta::worst_slack -$delay -corner $corner] [sta::total_negative_slack -$delay -corner $corner]
}

set worst_paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
set lines {}
set rank 0
foreach path_end [lrange $worst_paths 0 [expr {$path_count - 1}]] {
  lappend lines [path_line [incr rank] $path_end]
}
vt_write_summary $reports/summary.txt $design $size $slack $lines

# Full path reports
report_checks -path_delay max -scenes WC -sort_by_slack -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $reports/setup_wc.txt
report_checks -path_delay min -scenes BC -sort_by_slack -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $reports/hold_bc.txt
check_setup -verbose > $reports/check_setup.txt
