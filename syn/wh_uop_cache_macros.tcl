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

# MACROS BY TILE
# A column holds one tile of the data word in every way, so each slice of the
# write data and of the way multiplexer stays beside its own column. In columns
# of one way each data bit crossed the core to all the ways, and the global
# route of the large build stayed far short of tracks. The database keeps the
# brackets of the names escaped.
array set tile_macros {}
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
  set row 0
  set col 0
  regexp {g_row\\?\[([0-9]+)\\?\]} $name -> row
  regexp {g_col\\?\[([0-9]+)\\?\]} $name -> col
  lappend tile_macros([expr {$row * 1000 + $col}]) [list $way $name]
  set macro_w [expr {double([$master getWidth]) / $units}]
  set macro_h [expr {double([$master getHeight]) / $units}]
}

set columns {}
foreach tile [lsort -integer [array names tile_macros]] {
  lappend columns [lsort -integer -index 0 $tile_macros($tile)]
}

set gap 2.0
set tallest 0
foreach column $columns {
  set tallest [expr {max($tallest, [llength $column])}]
}
set stack_h [expr {$tallest * $macro_h + ($tallest - 1) * $gap}]

# TIERS AND CHANNELS
# The columns go in as few tiers as leave every channel wide enough. An inner
# channel takes two pin edges and an outer one a single edge, so the outer
# channels are half as wide. The backs of a pair stay a micron apart because
# each macro is snapped to its own pin grid.
set back_gap 1.0
set min_channel 24.0
set min_tier_gap 20.0
set pair_w [expr {2 * $macro_w + $back_gap}]
set tiers 0
for {set count 1} {$count <= [llength $columns]} {incr count} {
  set per_tier [expr {([llength $columns] + $count - 1) / $count}]
  set pairs [expr {($per_tier + 1) / 2}]
  set inner [expr {($core_w - $pairs * $pair_w) / $pairs}]
  if {$count * $stack_h + ($count - 1) * $min_tier_gap > $core_h} {
    break
  }
  if {$inner >= $min_channel} {
    set tiers $count
    break
  }
}
if {$tiers == 0} {
  error "wh_uop_cache_macros: [llength $columns] columns of $tallest macros do not fit the core"
}
set tier_h [expr {$core_h / $tiers}]

# PLACEMENT
# The left column of a pair is placed as drawn and the right one mirrored, so
# that every pin edge faces a channel.
set index 0
foreach column $columns {
  set tier [expr {$index / $per_tier}]
  set slot [expr {$index % $per_tier}]
  set pair [expr {$slot / 2}]
  set right [expr {$slot % 2}]
  set pair_x [expr {$core_x0 + $inner / 2 + $pair * ($pair_w + $inner)}]
  set x [snap_x [expr {$pair_x + $right * ($macro_w + $back_gap)}]]
  set orientation [expr {$right ? "MY" : "R0"}]
  set y [expr {$core_y0 + $tier * $tier_h + ($tier_h - $stack_h) / 2}]
  foreach entry $column {
    place_macro -macro_name [lindex $entry 1] -location [list $x [snap $y $row_h]] \
      -orientation $orientation
    set y [expr {$y + $macro_h + $gap}]
  }
  incr index
}
