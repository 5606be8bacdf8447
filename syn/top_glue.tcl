# Glue of the large build, with every unit instance left as a black box
yosys -import

set work $::env(VT_WORK)

# slang can't black-box a module with interface ports, so we elaborate the
# whole build with its hierarchy and empty the unit modules afterwards. The
# processes are lowered only once the units are gone, which saves most of
# the elaboration time.
read_liberty -lib $::env(VT_MACRO_LIB)
read_slang -D SYNTHESIS -D VT_ASAP7 --compat=vcs --ignore-assertions --keep-hierarchy --no-proc \
  --unroll-limit=65536 -f rtl/vt_dmc_large.f --top vt_dmc_large
hierarchy -check -top vt_dmc_large

# One black box per unit
# read_slang makes one module per instance. Their ports are the same, so every
# instance of a unit is pointed at one black box named after the unit's
# netlist. rename and proc must go through yosys because Tcl has its own.
foreach unit $::env(VT_UNITS) {
  set modules [tee -q -s result.string select -list-mod "vt_${unit}\$*"]
  if { [llength $modules] == 0 } {
    error "no instance of vt_$unit in vt_dmc_large"
  }
  blackbox "vt_${unit}\$*"
  yosys rename [lindex $modules 0] vt_large_$unit
  foreach module $modules {
    chtype -map $module vt_large_$unit
  }
  if { [llength $modules] > 1 } {
    delete "=vt_${unit}\$*"
  }
}
hierarchy -check -top vt_dmc_large

# The flow takes the macro from its own library
delete =fakeregfile_64x64

# Glue logic
yosys proc
flatten
opt_clean
bwmuxmap

write_verilog -noattr $work/elab.v
write_verilog -noattr -blackboxes $work/units.v
