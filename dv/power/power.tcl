# ============================================================================
# power.tcl : power of one activity window on a netlist
# ============================================================================

foreach name {POWER_LIBS_TYP POWER_LIBS_SLOW POWER_NETLIST POWER_TOP POWER_SDC POWER_VCD
              POWER_SCOPE POWER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "power.tcl: $name is not set"
    exit 1
  }
}

# ----------------------------------------------------------------------------
# Design, corners and activity
# ----------------------------------------------------------------------------

set corners {typ slow}
foreach corner $corners {
  set names($corner) {}
  foreach file $::env(POWER_LIBS_[string toupper $corner]) {
    read_liberty $file
    lappend names($corner) [file rootname [file tail $file]]
  }
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# A routed netlist brings its extracted wires and its clock tree. The one
# extraction of the layout serves both corners.
set routed [expr {[info exists ::env(POWER_SPEF)] && $::env(POWER_SPEF) ne ""}]
if {$routed} {
  set_propagated_clock [all_clocks]
  read_spef -name routed $::env(POWER_SPEF)
}

# The activity belongs to the mode, so one reading of the dump serves both.
foreach corner $corners {
  if {$routed} {
    define_scene $corner -mode default -liberty $names($corner) -spef routed
  } else {
    define_scene $corner -mode default -liberty $names($corner)
  }
}
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)
report_activity_annotation > $::env(POWER_OUT).annotation.txt

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

# Units by instance, every flop on its own, and the whole design. The flop
# entries let the reader split a unit into register groups. The routed netlist
# is flat, so power.py sums its units from the cells of the whole design.
set units {}
if {!$routed} {
  foreach cell [get_cells u_top/*] {
    if {[get_property $cell is_hierarchical]} {
      lappend units $cell
    }
  }
  if {[llength $units] == 0} {
    puts stderr "power.tcl: no unit below u_top"
    exit 1
  }
}

foreach corner $corners {
  set out $::env(POWER_OUT).$corner
  report_power -scene $corner -digits 6 > $out.groups.txt
  if {!$routed} {
    report_power -scene $corner -instances $units -digits 6 -format json > $out.units.json
  }
  report_power -scene $corner -instances [all_registers -cells] -digits 6 -format json \
    > $out.flops.json
  report_power -scene $corner -instances [get_cells *] -digits 6 -format json > $out.top.json
}
