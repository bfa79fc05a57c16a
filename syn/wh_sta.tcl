# INPUTS
# STA_TOP, STA_NETLIST, STA_SDC and STA_OUT come from the environment, and
# STA_VT lists the thresholds of the netlist. Clocks are ideal and wires are
# left out, so these figures sit beside the estimate of the synthesis log.

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set top $::env(STA_TOP)
set out $::env(STA_OUT)
set vt_list RVT
if {[info exists ::env(STA_VT)] && $::env(STA_VT) ne ""} {
  set vt_list $::env(STA_VT)
}

# CORNERS
proc corner_libs {lib_dir vt_list corner} {
  set libs {}
  foreach vt $vt_list {
    lappend libs $lib_dir/asap7sc7p5t_SEQ_${vt}_${corner}_nldm_220123.lib
    lappend libs $lib_dir/asap7sc7p5t_INVBUF_${vt}_${corner}_nldm_220122.lib.gz
    lappend libs $lib_dir/asap7sc7p5t_SIMPLE_${vt}_${corner}_nldm_211120.lib.gz
    lappend libs $lib_dir/asap7sc7p5t_AO_${vt}_${corner}_nldm_211120.lib.gz
    lappend libs $lib_dir/asap7sc7p5t_OA_${vt}_${corner}_nldm_211120.lib.gz
  }
  return $libs
}

# The macros have one Liberty view, used at both corners.
set macro_libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]

# Late paths take the slow libraries, early paths the fast ones.
foreach lib [corner_libs $lib_dir $vt_list SS] {
  read_liberty -max $lib
}
foreach lib [corner_libs $lib_dir $vt_list FF] {
  read_liberty -min $lib
}
foreach lib $macro_libs {
  read_liberty $lib
}

# DESIGN
read_verilog $::env(STA_NETLIST)
link_design $top
read_sdc $::env(STA_SDC)

# REPORTS
set fields {fanout capacitance slew}
report_checks -path_delay max -group_path_count 10 -fields $fields -digits 1 \
  > $out/sta_setup_slow.txt
report_checks -path_delay min -group_path_count 10 -fields $fields -digits 1 \
  > $out/sta_hold_fast.txt
report_worst_slack -max -digits 1 > $out/sta_summary.txt
report_tns -max -digits 1 >> $out/sta_summary.txt
report_worst_slack -min -digits 1 >> $out/sta_summary.txt
report_tns -min -digits 1 >> $out/sta_summary.txt

# WORST PATH BY CLASS
# Logic depth counts the cells that a path passes through, the launching
# register not included.
proc path_line {class from to} {
  set ends [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
  if {[llength $ends] == 0} {
    return [format "%-8s %10s" $class none]
  }
  set end [lindex $ends 0]
  set pins [[$end path] pins]
  set finish [lindex $pins 0]
  set depth 0
  foreach pin $pins {
    if {[$pin is_driver] && ![$pin is_top_level_port]} {
      incr depth
    }
  }
  if {[string match reg* $class]} {
    # Name the launching register, not the clock port, and leave its output
    # out of the depth.
    set start [lindex $pins end-1]
    incr depth -1
  } else {
    set start [lindex $pins end]
  }
  set slack [expr {[$end slack] * 1e12}]
  return [format "%-8s %10.1f  depth %3d  %s -> %s" $class $slack $depth \
    [get_full_name $start] [get_full_name $finish]]
}

set registers_in [all_registers -clock_pins]
set registers_out [all_registers -data_pins]
set inputs [all_inputs -no_clocks]
set classes [open $out/sta_classes.txt w]
puts $classes [path_line reg2reg $registers_in $registers_out]
puts $classes [path_line in2reg $inputs $registers_out]
puts $classes [path_line reg2out $registers_in [all_outputs]]
puts $classes [path_line in2out $inputs [all_outputs]]

# Reset release: recovery at the slow corner, removal at the fast one.
proc reset_line {class delay} {
  set ends [find_timing_paths -path_delay $delay -to [all_registers -async_pins] \
    -group_path_count 1]
  if {[llength $ends] == 0} {
    return [format "%-8s %10s" $class none]
  }
  set end [lindex $ends 0]
  set pins [[$end path] pins]
  return [format "%-8s %10.1f  %s -> %s" $class [expr {[$end slack] * 1e12}] \
    [get_full_name [lindex $pins end]] [get_full_name [lindex $pins 0]]]
}
puts $classes [reset_line recovery max]
puts $classes [reset_line removal min]
close $classes
