# CORE
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {double([$core xMin]) / $units}]
set core_y0 [expr {double([$core yMin]) / $units}]
set core_x1 [expr {double([$core xMax]) / $units}]
set core_y1 [expr {double([$core yMax]) / $units}]
set core_w [expr {$core_x1 - $core_x0}]
set core_h [expr {$core_y1 - $core_y0}]

# Row height of the standard cell site
set row_h 0.270
proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# The register files carry every signal pin on their left edge, on M4, as the
# I-cache's do. Their x goes on the site grid at the offset from the M5 tracks
# at which the I-cache columns routed with no violation at their pins.
set pin_grid 0.432
set pin_offset 0.270
proc snap_x {value} {
  return [expr {$::pin_offset + round(($value - $::pin_offset) / $::pin_grid) * $::pin_grid}]
}

# MACROS BY WAY
# Tiles in row and column order of the way's wrapper. The database keeps the
# brackets of the names escaped.
proc tile_rank {name} {
  set row 0
  set col 0
  regexp {g_row\\?\[([0-9]+)\\?\]} $name -> row
  regexp {g_col\\?\[([0-9]+)\\?\]} $name -> col
  return [expr {$row * 1000 + $col}]
}

array set way_macros {}
set macro_w 0.0
set macro_h 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_way\\?\[([0-9]+)\\?\]} $name -> way]} {
    error "wh_uop_cache_macros: no way in macro name $name"
  }
  lappend way_macros($way) [list [tile_rank $name] $name]
  set macro_w [expr {double([$master getWidth]) / $units}]
  set macro_h [expr {double([$master getHeight]) / $units}]
}

# COLUMNS
# A way takes as few columns as the core height allows, filled evenly.
set gap 2.0
set per_column [expr {int(($core_h + $gap) / ($macro_h + $gap))}]
set columns {}
foreach way [lsort -integer [array names way_macros]] {
  set tiles [lsort -integer -index 0 $way_macros($way)]
  set count [llength $tiles]
  set way_columns [expr {($count + $per_column - 1) / $per_column}]
  set height [expr {($count + $way_columns - 1) / $way_columns}]
  for {set first 0} {$first < $count} {incr first $height} {
    lappend columns [lrange $tiles $first [expr {$first + $height - 1}]]
  }
}

set tallest 0
foreach column $columns {
  set tallest [expr {max($tallest, [llength $column])}]
}
set stack_h [expr {$tallest * $macro_h + ($tallest - 1) * $gap}]
if {$stack_h > $core_h} {
  error "wh_uop_cache_macros: a column of $tallest macros does not fit the core"
}
set y_start [expr {$core_y0 + ($core_h - $stack_h) / 2}]

# CHANNELS
# An inner channel takes two pin edges and an outer one a single edge, so the
# outer channels are half as wide. The backs of a pair stay a micron apart
# because each macro is snapped to its own pin grid.
set back_gap 1.0
set pairs [expr {([llength $columns] + 1) / 2}]
set pair_w [expr {2 * $macro_w + $back_gap}]
set inner [expr {($core_w - $pairs * $pair_w) / $pairs}]
if {$inner < 20.0} {
  error "wh_uop_cache_macros: channels of [format %.1f $inner] um are too narrow"
}

# PLACEMENT
# The left column of a pair is placed as drawn and the right one mirrored, so
# that every pin edge faces a channel.
set index 0
foreach column $columns {
  set pair [expr {$index / 2}]
  set right [expr {$index % 2}]
  set pair_x [expr {$core_x0 + $inner / 2 + $pair * ($pair_w + $inner)}]
  set x [snap_x [expr {$pair_x + $right * ($macro_w + $back_gap)}]]
  set orientation [expr {$right ? "MY" : "R0"}]
  set y $y_start
  foreach entry $column {
    place_macro -macro_name [lindex $entry 1] -location [list $x [snap $y $row_h]] \
      -orientation $orientation
    set y [expr {$y + $macro_h + $gap}]
  }
  incr index
}
