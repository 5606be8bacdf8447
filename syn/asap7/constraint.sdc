# vetiver-dmc timing constraints, ASAP7 (ps, fF)

set clk_period 2500
set pclk_period 2500

create_clock -name clk -period $clk_period [get_ports clk]

# No APB clock frequency is fixed, so we time the bridge with pclk as fast as
# clk, which covers any slower APB clock.
create_clock -name pclk -period $pclk_period [get_ports pclk]

# Uncertainty
# Setup keeps 50 ps for the jitter of the 400 MHz clock source and for the
# skew and on-chip variation that the ideal clocks of synthesis and the two
# library corners do not model. Hold keeps 20 ps for the skew between the
# clock trees of units laid out on their own.
set setup_uncertainty 50
set hold_uncertainty 20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk pclk}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk pclk}]

# Crossings
# pclk has no phase relation to clk. The APB bridge holds its payload stable
# while its request crosses through vt_sync, and captures the payload one
# destination cycle after the synchronizer output rises. The payload must
# therefore settle within one period of the capturing clock, so every path
# between the two clocks is bounded to that period with clock latency
# ignored. Hold is not checked on them, because the handshake keeps the
# payload stable for two destination cycles around the capture.
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $pclk_period
set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $clk_period
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]

# Port groups
set apb_input_names {paddr psel penable pwrite pwdata pstrb pprot}
set apb_output_names {pready prdata pslverr}
set reset_names {rst_n presetn}
set clock_names {clk pclk}

proc vt_port_base { port } {
  regsub {\[[0-9]+\]$} [get_name $port] {} base
  return $base
}

set apb_inputs {}
set clk_inputs {}
foreach port [all_inputs] {
  set base [vt_port_base $port]
  if { [lsearch -exact $apb_input_names $base] >= 0 } {
    lappend apb_inputs $port
  } elseif { [lsearch -exact [concat $reset_names $clock_names] $base] < 0 } {
    lappend clk_inputs $port
  }
}

set apb_outputs {}
set clk_outputs {}
foreach port [all_outputs] {
  if { [lsearch -exact $apb_output_names [vt_port_base $port]] >= 0 } {
    lappend apb_outputs $port
  } else {
    lappend clk_outputs $port
  }
}

# Input and output budgets
# The AXI masters, the PHY and the APB master are registered on the same
# clock as the port. Their launch or capture flop and the wire take 40% of
# the period at the slow corner, so our own logic gets 60%. The earliest
# input change is one upstream clock-to-output (50 ps), and outputs must
# not change before the capturing edge (min 0).
set input_max_fraction 0.4
set output_max_fraction 0.4
set input_min 50
set output_min 0

# Reference of the budgets in layout
# A unit laid out on its own will sit under the top's clock tree, which is
# balanced against the other units' trees, so its neighbours' flops are
# clocked when its own are. In a unit's layout run the budgets are therefore
# counted from the clock at one of the unit's own flops, not from the clock
# port. Before clock tree synthesis the two are the same.
proc vt_io_reference { clock } {
  if { ![info exists ::env(VT_LAYOUT_UNIT)] || [llength [get_clocks -quiet $clock]] == 0 } {
    return {}
  }
  set flops {}
  foreach pin [all_registers -clock [get_clocks $clock] -clock_pins] {
    if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
      lappend flops [get_full_name $pin]
    }
  }
  if { [llength $flops] == 0 } {
    return {}
  }
  return [list -reference_pin [get_pins [lindex [lsort $flops] 0]]]
}
set clk_reference [vt_io_reference clk]
set pclk_reference [vt_io_reference pclk]

set_input_delay -clock clk {*}$clk_reference -max [expr {$clk_period * $input_max_fraction}] $clk_inputs
set_input_delay -clock clk {*}$clk_reference -min $input_min $clk_inputs
set_output_delay -clock clk {*}$clk_reference -max [expr {$clk_period * $output_max_fraction}] $clk_outputs
set_output_delay -clock clk {*}$clk_reference -min $output_min $clk_outputs

set_input_delay -clock pclk {*}$pclk_reference -max [expr {$pclk_period * $input_max_fraction}] $apb_inputs
set_input_delay -clock pclk {*}$pclk_reference -min $input_min $apb_inputs
set_output_delay -clock pclk {*}$pclk_reference -max [expr {$pclk_period * $output_max_fraction}] $apb_outputs
set_output_delay -clock pclk {*}$pclk_reference -min $output_min $apb_outputs

# Resets
# rst_n and presetn are asserted asynchronously and released through
# vt_sync_reset, so their arrival has no timing relation to either clock.
set_input_delay -clock clk -max [expr {$clk_period * $input_max_fraction}] [get_ports rst_n]
set_input_delay -clock clk -min $input_min [get_ports rst_n]
set_input_delay -clock pclk -max [expr {$pclk_period * $input_max_fraction}] [get_ports presetn]
set_input_delay -clock pclk -min $input_min [get_ports presetn]
set_false_path -from [get_ports {rst_n presetn}]

# Drive and load as assumed by the flow during mapping
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# Unit outputs in layout
# A layout run of one unit times its inputs as arriving no earlier than
# input_min after the edge, so the driving unit's outputs must hold that
# long. This closes the hold paths that cross units with no logic between,
# such as vt_qos into the write data buffer RAMs of vt_txq and vt_ecc into
# the read data queue RAMs of vt_rdret. It assumes the units' clock trees
# are balanced against each other at the top. Synthesis runs keep min 0,
# because their clocks are ideal and their outputs are not yet buffered.
if { [info exists ::env(VT_LAYOUT_UNIT)] } {
  set_output_delay -clock clk {*}$clk_reference -min [expr {-$input_min}] $clk_outputs
}
