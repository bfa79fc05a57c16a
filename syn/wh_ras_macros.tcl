# Return-stack macro placement: the shadow stack's register files in rows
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
# so its pins face left into a channel. A row takes as many macros as leave
# channels of 12 um, and further rows go below it, with their top and bottom
# edges, which carry no pins, facing each other across a gap. A margin above
# keeps room for the wires of the top edge's ports.
set top_margin 6.0
set row_gap 4.0
set min_channel 12.0
set core_w [expr {$core_x1 - $core_x0}]
set row_max [expr {int(floor($core_w / ($macro_w + $min_channel)))}]
if {$row_max < 1} {
  error "wh_ras_macros: a core of [format %.1f $core_w] um holds no macro with its channel"
}
set rows [expr {($count + $row_max - 1) / $row_max}]
set per_row [expr {($count + $rows - 1) / $rows}]
set share [expr {$core_w / $per_row}]
set channel [expr {$share - $macro_w}]
set y0 [expr {$core_y1 - $top_margin - $macro_h}]
if {$y0 - ($rows - 1) * ($macro_h + $row_gap) < [expr {double([$core yMin]) / $units}]} {
  error "wh_ras_macros: $rows rows of macros do not fit the core height"
}

set index 0
foreach name [lsort -dictionary $macros] {
  set row [expr {$index / $per_row}]
  set column [expr {$index % $per_row}]
  set x [snap_x [expr {$core_x0 + $column * $share + $channel / 2}]]
  set y [snap [expr {$y0 - $row * ($macro_h + $row_gap)}] $row_h]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
