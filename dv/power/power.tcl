# ============================================================================
# power.tcl : power of one activity window on the synthesized netlist
# ============================================================================

foreach name {POWER_LIBS POWER_NETLIST POWER_TOP POWER_SDC POWER_VCD POWER_SCOPE POWER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "power.tcl: $name is not set"
    exit 1
  }
}

# ----------------------------------------------------------------------------
# Design and activity
# ----------------------------------------------------------------------------

foreach file $::env(POWER_LIBS) {
  read_liberty $file
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

# Units by instance, every flop on its own, and the whole design. The flop
# entries let the reader split a unit into register groups.
set units {}
foreach cell [get_cells u_top/*] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
  }
}
if {[llength $units] == 0} {
  puts stderr "power.tcl: no unit below u_top"
  exit 1
}

report_power -digits 6 > $::env(POWER_OUT).groups.txt
report_power -instances $units -digits 6 -format json > $::env(POWER_OUT).units.json
report_power -instances [all_registers -cells] -digits 6 -format json > $::env(POWER_OUT).flops.json
report_power -instances [get_cells *] -digits 6 -format json > $::env(POWER_OUT).top.json
