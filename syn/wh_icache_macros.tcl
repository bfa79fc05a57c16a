# I-cache macro placement: one column of register files per way, the columns
# paired back to back, and channels of standard cells between the pairs.
#
# The register files carry every signal pin on their left edge, on M4. A pin
# edge that faces another macro leaves the router only the gap between them
# to climb to M5, with over two hundred nets a macro. Here every pin edge
# faces a channel of standard cells instead: the left column of a pair is
# placed as drawn and the right one mirrored.

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {double([$core xMin]) / $units}]
set core_y0 [expr {double([$core yMin]) / $units}]
set core_x1 [expr {double([$core xMax]) / $units}]
set core_y1 [expr {double([$core yMax]) / $units}]

# Row height of the standard cell site
set row_h 0.270
proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# Every macro's x is put on the site grid at the one offset from the M5
# tracks (0.030 um past a track) at which a column routed with no violation
# at its pins. At other offsets the router ends its M4 wires at the pin edge
# too close to the macro's own M4 obstruction, a fixed-spacing violation at
# every pin. The site grid and the M5 pitch meet every 0.432 um.
set pin_grid 0.432
set pin_offset 0.270
proc snap_x {value} {
  return [expr {$::pin_offset + round(($value - $::pin_offset) / $::pin_grid) * $::pin_grid}]
}

# COLUMNS
# A column holds one way: the lower-half data bank, then the upper-half data
# bank, each in column order of its wrapper. The tag banks, the probe copy's
# included, are under the macro limit and stay flops. The database keeps the
# brackets of the names escaped.
proc macro_rank {name} {
  set bank 0
  if {[string match "*u_hi.*" $name]} {
    set bank 1
  }
  set col 0
  regexp {g_col\\?\[([0-9]+)\\?\]} $name -> col
  return [expr {$bank * 100 + $col}]
}

array set column {}
set macro_w 0.0
set macro_h 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_way\\?\[([0-9]+)\\?\]} $name -> way]} {
    error "wh_icache_macros: no way in macro name $name"
  }
  lappend column($way) [list [macro_rank $name] $name]
  set macro_w [expr {double([$master getWidth]) / $units}]
  set macro_h [expr {double([$master getHeight]) / $units}]
}
set ways [lsort -integer [array names column]]
set pairs [expr {([llength $ways] + 1) / 2}]

# CHANNELS
# The inner channels take two pin edges each and the outer ones one, so an
# outer channel is half as wide as an inner one.
# The backs of a pair stay a micron apart, because the placer snaps each
# macro to its own pin grid and abutted outlines would then overlap.
set back_gap 1.0
set pair_w [expr {2 * $macro_w + $back_gap}]
set core_w [expr {$core_x1 - $core_x0}]
set core_h [expr {$core_y1 - $core_y0}]
set inner [expr {($core_w - $pairs * $pair_w) / $pairs}]
if {$inner < 20.0} {
  error "wh_icache_macros: channels of [format %.1f $inner] um are too narrow"
}

set gap 2.0
set tallest 0
foreach way $ways {
  set tallest [expr {max($tallest, [llength $column($way)])}]
}
set stack_h [expr {$tallest * $macro_h + ($tallest - 1) * $gap}]
if {$stack_h > $core_h} {
  error "wh_icache_macros: a column of $tallest macros does not fit the core"
}
set y_start [expr {$core_y0 + ($core_h - $stack_h) / 2}]

# PLACEMENT
set index 0
foreach way $ways {
  set pair [expr {$index / 2}]
  set right [expr {$index % 2}]
  set pair_x [expr {$core_x0 + $inner / 2 + $pair * ($pair_w + $inner)}]
  set x [snap_x [expr {$pair_x + $right * ($macro_w + $back_gap)}]]
  set orientation [expr {$right ? "MY" : "R0"}]
  set y $y_start
  foreach entry [lsort -integer -index 0 $column($way)] {
    set name [lindex $entry 1]
    place_macro -macro_name $name -location [list $x [snap $y $row_h]] \
      -orientation $orientation
    set y [expr {$y + $macro_h + $gap}]
  }
  incr index
}
