# Return-stack macro placement: the shadow stack's register files in one row
# near the top of the core, each pin edge facing a channel of standard cells.
#
# The register files carry every signal pin on their left edge, on M4. Left
# to the macro placer, two of them stood back to back with one pin edge a few
# microns from the other's outline, and the router ended with 779 violations
# around them.

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {double([$core xMin]) / $units}]
set core_x1 [expr {double([$core xMax]) / $units}]
set core_y1 [expr {double([$core yMax]) / $units}]

set row_h 0.270
proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# The same x offset from the M5 tracks as the I-cache's register files, at
# which the router's M4 wires meet the pins clear of the macro's own M4
# obstruction.
set pin_grid 0.432
set pin_offset 0.270
proc snap_x {value} {
  return [expr {$::pin_offset + round(($value - $::pin_offset) / $::pin_grid) * $::pin_grid}]
}

# MACROS
# In name order, which is column order of the RAM wrapper
set macros {}
set macro_w 0.0
set macro_h 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  lappend macros [$inst getName]
  set macro_w [expr {double([$master getWidth]) / $units}]
  set macro_h [expr {double([$master getHeight]) / $units}]
}
set count [llength $macros]
if {$count == 0} {
  error "wh_ras_macros: no macro found"
}

# PLACEMENT
# Each macro sits in the middle of an equal share of the core width, as drawn,
# so its pins face left into a channel. A margin above keeps room for the
# wires of the top edge's ports.
set top_margin 6.0
set share [expr {($core_x1 - $core_x0) / $count}]
set channel [expr {$share - $macro_w}]
if {$channel < 12.0} {
  error "wh_ras_macros: channels of [format %.1f $channel] um are too narrow"
}
set y [snap [expr {$core_y1 - $top_margin - $macro_h}] $row_h]

set index 0
foreach name [lsort -dictionary $macros] {
  set x [snap_x [expr {$core_x0 + $index * $share + $channel / 2}]]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
