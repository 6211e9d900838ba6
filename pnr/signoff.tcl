# ============================================================================
# signoff.tcl : routed timing at the slow and fast corners
# ============================================================================

set results $::env(PNR_RESULTS)
set kit     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set macro   RM_IHPSG13_2P_256x32_c2_bm_bist

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

define_corners slow fast
read_liberty -corner slow $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner slow $kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
read_liberty -corner fast $kit/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
read_liberty -corner fast $kit/sg13g2_sram/lib/${macro}_fast_1p32V_m55C.lib

read_verilog $results/6_final.v
link_design $::env(PNR_TOP)
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
# Antenna diodes are physical cells that the netlist leaves out, so the
# extraction's warnings about their pins are expected.
read_spef -corner slow $results/6_final.spef
read_spef -corner fast $results/6_final.spef

# ----------------------------------------------------------------------------
# Figures, one per line for the reader
# ----------------------------------------------------------------------------

foreach corner {slow fast} {
  puts "figure setup_$corner"
  report_checks -path_delay max -scenes $corner -format slack_only -digits 3
  puts "figure hold_$corner"
  report_checks -path_delay min -scenes $corner -format slack_only -digits 3
}
report_checks -path_delay max -scenes slow -format end -group_path_count 5
report_checks -path_delay min -scenes fast -format end -group_path_count 5

# Electrical limits of the cells and macro pins, counted over both corners. The
# violators follow for the log.
puts "figure max_slew_violations [sta::max_slew_violation_count]"
puts "figure max_capacitance_violations [sta::max_capacitance_violation_count]"
# The fanout violation count crashes this analyzer, so the worst fanout slack
# stands for it.
puts "figure max_fanout_slack [sta::max_fanout_check_slack]"
report_check_types -max_slew -max_capacitance -max_fanout -violators
