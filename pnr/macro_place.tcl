# ============================================================================
# macro_place.tcl : pool macros side by side, pins to the core
# ============================================================================

# The macro placer stacked the two pool macros with their pin edges facing, so
# the pins of one lay in the halo of the other and their wires ran around both.
# Both are placed at the foot of the core, side by side and 100 um apart, with
# the pins on their upper edge (MX).
set block  [ord::get_db_block]
set core   [$block getCoreArea]
set dbu    [$block getDbUnitsPerMicron]
set gap    100
set x      [expr {double([$core xMin]) / $dbu}]
set y      [expr {double([$core yMin]) / $dbu}]

set macros {}
foreach instance [$block getInsts] {
  if {[[$instance getMaster] isBlock]} {
    lappend macros [$instance getName]
  }
}
if {[llength $macros] != 2} {
  error "expected 2 pool macros, found [llength $macros]"
}

foreach name [lsort $macros] {
  set instance [$block findInst $name]
  place_macro -macro_name $name -location [list $x $y] -orientation MX
  $instance setPlacementStatus FIRM
  set x [expr {$x + double([[$instance getMaster] getWidth]) / $dbu + $gap}]
}
