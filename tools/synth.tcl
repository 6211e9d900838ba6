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

# Automatic clock gating, for the gated copy of the flow only. The kit marks
# its gate cell dont_use, so it is released here. Parameter words, FIFO
# entries and TMR copies keep their hold multiplexer, because an upset gate
# latch would otherwise load a foreign value.
if {[info exists ::env(SYNTH_CLOCK_GATING)] && $::env(SYNTH_CLOCK_GATING) eq "1"} {
  unset_dont_use sg13g2_slgcp_1
  set_clock_gating -cells sg13g2_slgcp_1 -except {*bank_q* *storage_q* *copy_q*}
}

read_sdc $::env(SYNTH_SDC)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# Reference and stages for the equivalence checker. The stages guide it and
# leave the netlist as it is.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  file mkdir $::env(SYNTH_STAGES)
  write_reference -findings $out_dir/reference.findings $out_dir/reference.v
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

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

# ----------------------------------------------------------------------------
# Counts for the checks of syn/report.py
# ----------------------------------------------------------------------------

proc count_named {cells pattern} {
  set total 0
  foreach cell $cells {
    if {[string match $pattern [get_full_name $cell]]} {
      incr total
    }
  }
  return $total
}

set macros  [get_cells -hierarchical -filter "is_macro==true"]
set latches [all_registers -level_sensitive -cells]
set gates   [get_cells -hierarchical -filter "ref_name=~sg13g2_slgcp*"]
set flops   [all_registers -edge_triggered -cells]

# Bits of the record: TMR copies kept or merged, registers merged into a twin
# of the other datapath copy, and the clock gate of each bit. Parameter words,
# FIFO entries and TMR copies may sit only behind the gates of the source,
# which keep the hold multiplexer of every word.
array set fates {kept 0 merged 0}
set ungated_copies 0
set cross_merges 0
set foreign_gates 0
set tmr_gates [dict create]
set record [open $out_dir/registers.tsv]
foreach line [split [read $record] \n] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  lassign [split $line \t] source fate instance pin polarity detail
  set gate ""
  regexp {behind the clock gate (\S+)} $detail -> gate
  if {[regexp {(^|[./])copy_q\[(\d+)\]$} $source -> - bit]} {
    if {[info exists fates($fate)]} {
      incr fates($fate)
    }
    dict lappend tmr_gates [regsub {\[\d+\]$} $source ""] [list $bit $gate]
    if {$fate eq "kept" && $gate eq ""} {
      incr ungated_copies
    }
  }
  if {[regexp {bank_q\[|storage_q\[|copy_q\[} $source] && $gate ne ""
      && ![regexp {[./]u_(\w+_)?clock_gate(_\w+)?/u_cell$} $gate]} {
    incr foreign_gates
  }
  if {$fate eq "merged"
      && [regexp {g_copy\[(\d+)\]} $source -> from]
      && [regexp {g_copy\[(\d+)\]} $detail -> into]
      && $from != $into} {
    incr cross_merges
  }
}
close $record

# The three copies of a TMR register are bits 0 to 3W-1 of copy_q, one copy
# after the other, and never share a gate.
set shared_gates 0
dict for {register bits} $tmr_gates {
  set width [expr {[llength $bits] / 3}]
  set copies_of [dict create]
  foreach entry $bits {
    lassign $entry bit gate
    if {$gate ne "" && $width > 0} {
      dict lappend copies_of $gate [expr {$bit / $width}]
    }
  }
  dict for {gate copies} $copies_of {
    if {[llength [lsort -unique $copies]] > 1} {
      incr shared_gates
    }
  }
}

# Cells on the free clock: every pin that the net of the clock port reaches,
# with no gate between. A sink that is neither a flop, a clock gate nor a
# macro is listed as other, and syn/report.py refuses the run then.
set free_counts [dict create flop 0 gate 0 macro 0 other 0]
set free_list [open $out_dir/free_clock.rpt w]
puts $free_list "# kind cell reference"
foreach pin [get_pins -of_objects [get_nets -of_objects [get_ports clk_i]]] {
  set cell [get_cells -of_objects $pin]
  set reference [get_property $cell ref_name]
  if {[lsearch -exact $flops $cell] >= 0} {
    set kind flop
  } elseif {[string match sg13g2_slgcp* $reference]} {
    set kind gate
  } elseif {[get_property $cell is_macro]} {
    set kind macro
  } else {
    set kind other
  }
  dict incr free_counts $kind
  puts $free_list "$kind [get_full_name $cell] $reference"
}
close $free_list

set counts [open $out_dir/counts.rpt w]
puts $counts "macros [llength $macros]"
puts $counts "macros in the candidate queue [count_named $macros *u_candidate_queue*]"
puts $counts "latches [llength $latches]"
puts $counts "latches in clock gates [count_named $latches *clock_gate*]"
puts $counts "clock gates [llength $gates]"
puts $counts "edge-triggered cells [llength $flops]"
puts $counts "tmr copy flops [count_named $flops *copy_q\\\[*]"
puts $counts "tmr copy bits kept $fates(kept)"
puts $counts "tmr copy bits merged $fates(merged)"
puts $counts "registers merged across copies $cross_merges"
puts $counts "protected bits behind added gates $foreign_gates"
puts $counts "tmr copy bits behind no clock gate $ungated_copies"
puts $counts "tmr gates shared across copies $shared_gates"
puts $counts "free-clock flops [dict get $free_counts flop]"
puts $counts "free-clock clock gates [dict get $free_counts gate]"
puts $counts "free-clock macros [dict get $free_counts macro]"
puts $counts "free-clock other sinks [dict get $free_counts other]"
close $counts

write_netlist $out_dir/$top.v
