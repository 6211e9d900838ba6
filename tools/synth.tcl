# ============================================================================
# synth.tcl : gatesyn script for one build on SG13G2
# ============================================================================

lassign $argv build out_dir
set top lul_$build

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

set_thread_count $::env(SYNTH_THREADS)

# The macros' Liberty comes last because the first file sets the units.
foreach file $::env(SYNTH_LIBS) {
  read_liberty $file
}
foreach file $::env(SYNTH_LEFS) {
  read_lef $file
}

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# The library's clock-gate cell stands in for the latch and AND of the source.
# The cell is marked dont_use, which only keeps synthesis from choosing it.
set substitutes [dict create \
  rtl/prim/lul_clock_gate.sv syn/sg13g2/lul_clock_gate.sv \
]

set sources {}
set list [open $::env(SYNTH_FILE_LIST)]
foreach line [split [read $list] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[dict exists $substitutes $line]} {
    set original $line
    set line [dict get $substitutes $original]
    dict unset substitutes $original
  }
  lappend sources $line
}
close $list
if {[dict size $substitutes]} {
  error "not in the file list: [dict keys $substitutes]"
}
lappend sources rtl/$top.sv

read_rtl -top $top -define LUL_SRAM_MACROS {*}$sources

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

# Units stay modules, which keeps the datapath copies apart and lets every
# cell be counted to its unit.
set_keep_hierarchy {*}$::env(SYNTH_UNITS)
set_design_rules -same_polarity

read_sdc $::env(SYNTH_SDC)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

synthesize

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

report_results                                  > $out_dir/results.rpt
report_checks -path_count 10                    > $out_dir/timing.rpt
report_checks -path_count 1000000 -format end   > $out_dir/endpoints.rpt
report_estimate -path_count 4                   > $out_dir/estimate.rpt
report_cell_usage                               > $out_dir/cells.rpt
report_memories                                 > $out_dir/memories.rpt
write_register_record $out_dir/registers.tsv

write_netlist $out_dir/$top.v
