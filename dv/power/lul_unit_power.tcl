# ============================================================================
# lul_unit_power.tcl : power of one unit netlist over its dumped run
# ============================================================================

foreach name {POWER_LIBS_TYP POWER_NETLIST POWER_TOP POWER_SDC POWER_VCD POWER_SCOPE POWER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "lul_unit_power.tcl: $name is not set"
    exit 1
  }
}

foreach file $::env(POWER_LIBS_TYP) {
  read_liberty $file
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)
report_activity_annotation > $::env(POWER_OUT).annotation.txt

# instances of the top level, lanes and trees among them, and every flop
report_power -digits 6 > $::env(POWER_OUT).groups.txt
report_power -instances [get_cells *] -digits 6 -format json > $::env(POWER_OUT).top.json
report_power -instances [all_registers -cells] -digits 6 -format json > $::env(POWER_OUT).flops.json
