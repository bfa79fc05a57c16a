# DESIGN
# The flow's run target gives its variables and loaders.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# PARASITICS
# The extracted file of the final step serves both corners.
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics extracted
} else {
  estimate_parasitics -global_routing
  set parasitics global_route
}

set reports $::env(REPORTS_DIR)
set block [ord::get_db_block]

# ROUTING
# A signal net with two pins or more must carry wires. Power and ground are
# laid by the grid and are left out.
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

# The router's own count of the violations left after its last pass.
set drc_count 0
set drc_file $reports/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  foreach line [split [read $channel] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $channel
}

# TIMING
# Setup at the slow corner and hold at the fast one; the other pair is kept
# for reference.
set setup_slow [worst_slack -max -corner WC]
set hold_fast [worst_slack -min -corner BC]
set setup_fast [worst_slack -max -corner BC]
set hold_slow [worst_slack -min -corner WC]
set tns_setup [total_negative_slack -max -corner WC]
set tns_hold [total_negative_slack -min -corner BC]

set fields {fanout capacitance slew}
report_checks -path_delay max -corner WC -group_path_count 5 -fields $fields \
  -digits 1 > $reports/wh_setup_slow.txt
report_checks -path_delay min -corner BC -group_path_count 5 -fields $fields \
  -digits 1 > $reports/wh_hold_fast.txt

# RESET RELEASE
# Recovery at the slow corner and removal at the fast one, at the
# asynchronous pins of the registers. They are part of the setup and hold
# figures above and are given apart here.
proc reset_slack {delay corner pins} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -to $pins -group_path_count 1]
  if {[llength $ends] == 0} {
    return none
  }
  return [expr {[[lindex $ends 0] slack] * 1e12}]
}
set async_pins [all_registers -async_pins]
set recovery_slow [reset_slack max WC $async_pins]
set removal_fast [reset_slack min BC $async_pins]
report_checks -path_delay max -corner WC -to $async_pins -fields $fields -digits 1 \
  > $reports/wh_recovery_slow.txt
report_checks -path_delay min -corner BC -to $async_pins -fields $fields -digits 1 \
  > $reports/wh_removal_fast.txt

# CLOCK INSERTION
# The routed tree at the register and macro clock pins of each corner, to set
# beside the source latency of the port clock.
foreach corner {WC BC} {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -corner $corner -digits 1
  set latency($corner) [sta::redirect_string_end]
  set insertion($corner) "? ?"
  if {[regexp {([-0-9.]+)\s+([-0-9.]+) latency\n} $latency($corner) -> early late]} {
    set insertion($corner) "$early $late"
  }
}
set channel [open $reports/wh_clock_latency.txt w]
foreach corner {WC BC} {
  puts $channel "corner $corner"
  puts $channel $latency($corner)
}
close $channel

# AREA
set std_area 0.0
set std_count 0
set macro_area 0.0
set macro_count 0
set logic_count 0
set logic_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macro_count
  } else {
    set std_area [expr {$std_area + $area}]
    incr std_count
    if {![$master isFiller] && ![string match "TAPCELL*" [$master getName]]
        && ![string match "DECAP*" [$master getName]]} {
      incr logic_count
      set logic_area [expr {$logic_area + $area}]
    }
  }
}
set units [expr {double([$block getDbUnitsPerMicron])}]
set scale [expr {$units * $units}]
set die [$block getDieArea]
set die_area [expr {([$die xMax] - [$die xMin]) * double([$die yMax] - [$die yMin]) / $scale}]

# SUMMARY
# Slacks come in the libraries' time unit, the picosecond.
proc ps {value} {
  return [format %.1f $value]
}
set out [open $reports/wh_signoff.txt w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "parasitics $parasitics"
puts $out "cells_logic $logic_count"
puts $out "cells_all $std_count"
puts $out "macros $macro_count"
puts $out "area_logic_um2 [format %.1f [expr {$logic_area / $scale}]]"
puts $out "area_std_um2 [format %.1f [expr {$std_area / $scale}]]"
puts $out "area_macro_um2 [format %.1f [expr {$macro_area / $scale}]]"
puts $out "area_die_um2 [format %.1f $die_area]"
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets [llength $unrouted]"
puts $out "drc_violations $drc_count"
puts $out "setup_ws_slow_ps [ps $setup_slow]"
puts $out "setup_tns_slow_ps [ps $tns_setup]"
puts $out "hold_ws_fast_ps [ps $hold_fast]"
puts $out "hold_tns_fast_ps [ps $tns_hold]"
puts $out "setup_ws_fast_ps [ps $setup_fast]"
puts $out "hold_ws_slow_ps [ps $hold_slow]"
foreach {key value} [list recovery_ws_slow_ps $recovery_slow removal_ws_fast_ps $removal_fast] {
  if {$value ne "none"} {
    set value [ps $value]
  }
  puts $out "$key $value"
}
puts $out "clock_insertion_slow_ps $insertion(WC)"
puts $out "clock_insertion_fast_ps $insertion(BC)"
foreach name [lrange $unrouted 0 19] {
  puts $out "unrouted $name"
}
close $out
