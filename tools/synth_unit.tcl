# ============================================================================
# synth_unit.tcl : gatesyn script for one engine unit alone
# ============================================================================

lassign $argv top out_dir

set_thread_count $::env(SYNTH_THREADS)

foreach file $::env(SYNTH_LIBS) {
  read_liberty $file
}
foreach file $::env(SYNTH_LEFS) {
  read_lef $file
}

# the library's clock-gate cell in place of the latch and AND of the source
set sources {}
set list [open $::env(SYNTH_UNIT_LIST)]
foreach line [split [read $list] \n] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {$line eq "rtl/prim/lul_clock_gate.sv"} {
    set line syn/sg13g2/lul_clock_gate.sv
  }
  lappend sources $line
}
close $list

read_rtl -top $top {*}$sources

# The lanes and adder trees stay modules, so that their cells can be counted.
set_keep_hierarchy {*}$::env(SYNTH_UNIT_KEEP)
set_design_rules -same_polarity
read_sdc $::env(SYNTH_UNIT_SDC)

synthesize

report_checks -path_count 5 > $out_dir/timing.rpt
report_cell_usage           > $out_dir/cells.rpt
write_netlist $out_dir/$top.v
