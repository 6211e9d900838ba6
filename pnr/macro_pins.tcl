# ============================================================================
# macro_pins.tcl : tie cells and output buffers at the pool macros
# ============================================================================

# Synthesis drives the constant pins of the pool macros through trees of
# buffers, and timing-driven global placement grows them into trees of
# buffers and inverters that span the die. The routed slews at the macro pins
# then broke their limit. Every tied macro pin is therefore cut from its tree
# here and given a tie cell of its own just outside the halo, and the trees
# that drive nothing else are removed.

# The flow clears its tie variables before this step, so the cells are named
# here.
set tie_cells [dict create 0 {sg13g2_tielo L_LO} 1 {sg13g2_tiehi L_HI}]
set macro     RM_IHPSG13_2P_256x32_c2_bm_bist
set pin_gap   45
set buffer    sg13g2_buf_4

# Constant of a pin behind buffers and inverters, or none
proc tied_value {pin} {
  set invert 0
  for {set depth 0} {$depth < 64} {incr depth} {
    set driver [lindex [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"] 0]
    if {$driver eq ""} {
      return ""
    }
    set cell [get_cells -of_objects $driver]
    switch -glob [get_property $cell ref_name] {
      sg13g2_tielo { return $invert }
      sg13g2_tiehi { return [expr {!$invert}] }
      sg13g2_buf_* { }
      sg13g2_inv_* { set invert [expr {!$invert}] }
      default      { return "" }
    }
    set pin [lindex [get_pins -of_objects $cell -filter "direction == input"] 0]
  }
  return ""
}

# Buffers, inverters and ties left without a load
proc prune_tree {net} {
  while {$net ne ""} {
    if {[llength [get_pins -of_objects $net -filter "direction == input"]] > 0} {
      return
    }
    set driver [lindex [get_pins -of_objects $net -filter "direction == output"] 0]
    if {$driver eq ""} {
      return
    }
    set cell [get_cells -of_objects $driver]
    if {![regexp {^sg13g2_(buf|inv|tie)} [get_property $cell ref_name]]} {
      return
    }
    set input [lindex [get_pins -of_objects $cell -filter "direction == input"] 0]
    set net [expr {$input eq "" ? "" : [get_nets -of_objects $input]}]
    delete_instance $cell
  }
}

# Place in microns gap beyond a macro pin, on the side of its edge
proc beside_pin {pin gap} {
  set block    [ord::get_db_block]
  set dbu      [$block getDbUnitsPerMicron]
  set instance [$block findInst [get_full_name [get_cells -of_objects $pin]]]
  set box      [$instance getBBox]
  set pin_name [lindex [split [get_full_name $pin] /] end]
  lassign [[$instance findITerm $pin_name] getAvgXY] found x y
  if {!$found} {
    error "no shape of macro pin [get_full_name $pin]"
  }
  if {$y - [$box yMin] <= [$box yMax] - $y} {
    set side -1
  } else {
    set side 1
  }
  return [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu + $side * $gap}]]
}

# Tie cells at the macro pins
set count 0
set cut   {}
foreach macro_cell [get_cells -hierarchical -filter "ref_name == $macro"] {
  foreach pin [get_pins -of_objects $macro_cell -filter "direction == input"] {
    set value [tied_value $pin]
    if {$value eq ""} {
      continue
    }
    lassign [dict get $tie_cells $value] cell port
    set old_net [get_nets -of_objects $pin]
    lappend cut $old_net
    disconnect_pin $old_net $pin

    set name lul_macro_tie_$count
    make_instance $name $cell
    make_net ${name}_net
    connect_pin ${name}_net $name/$port
    connect_pin ${name}_net $pin
    place_inst -name $name -location [beside_pin $pin $pin_gap]
    set_dont_touch [list $name ${name}_net]
    incr count
  }
}
foreach net $cut {
  prune_tree $net
}
puts "Tied $count macro pins to tie cells of their own"
if {$count == 0} {
  error "no tied macro pin found"
}

# The routed nets of some data outputs went past the capacitance limit of the
# macro (0.064 pF), because they detour around the halo. Every read output
# with a load therefore drives one buffer just outside the halo, and only
# that buffer drives the net beyond.
set buffered 0
foreach macro_cell [get_cells -hierarchical -filter "ref_name == $macro"] {
  foreach pin [get_pins -of_objects $macro_cell -filter "direction == output"] {
    set net [get_nets -of_objects $pin]
    if {$net eq "" || [llength [get_pins -of_objects $net -filter "direction == input"]] == 0} {
      continue
    }
    set name lul_macro_out_$buffered
    set cell [insert_buffer -buffer_cell $buffer -net $net -buffer_name $name -net_name ${name}_net \
                -location [beside_pin $pin $pin_gap]]
    set_dont_touch [list $cell [get_nets -of_objects $pin]]
    incr buffered
  }
}
puts "Buffered $buffered macro outputs next to the macros"
if {$buffered == 0} {
  error "no macro output buffered"
}
