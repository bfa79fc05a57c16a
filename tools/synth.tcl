# ---------------------------------------------------------------------------
# ARGUMENTS
# ---------------------------------------------------------------------------
# Words of the form name=value, for example
#   gatesyn tools/synth.tcl top=wh_ftq files=rtl/wh_ifu_large.f out=build/synth/wh_ftq
# The netlist is written as OUT/TOP.v beside the reports.
array set opt {
  top ""
  files ""
  out ""
  sdc syn/wh_ifu.sdc
  macros 1
  vt "RVT LVT"
  threads 2
  effort 2
  mem_max 4096
  stages ""
  params ""
}
set defines {}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: expected name=value, got '$word'"
  }
  if {$name eq "define"} {
    lappend defines $value
  } elseif {[info exists opt($name)]} {
    set opt($name) $value
  } else {
    error "synth.tcl: unknown setting '$name'"
  }
}
foreach name {top files out} {
  if {$opt($name) eq ""} {
    error "synth.tcl: $name= is required"
  }
}

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef
file mkdir $opt(out)

# ---------------------------------------------------------------------------
# FILE LIST
# ---------------------------------------------------------------------------
# The lists hold source files, nested lists (-F, relative to the list) and
# +define+ words, which is all the project uses.
proc read_file_list {path sources_var defines_var} {
  upvar $sources_var sources
  upvar $defines_var defs
  set base [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$} $text {} text
  regsub -all -line {#.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      set nested [lindex $words $i]
      if {$word eq "-F"} {
        set nested [file join $base $nested]
      }
      read_file_list $nested sources defs
    } elseif {[string match "+define+*" $word]} {
      foreach def [lrange [split $word +] 2 end] {
        if {$def ne ""} {
          lappend defs $def
        }
      }
    } elseif {[string match "+incdir+*" $word] || [string match "-*" $word]} {
      error "synth.tcl: $path: '$word' is not handled"
    } else {
      lappend sources [file join $base $word]
    }
  }
}

set sources {}
read_file_list $opt(files) sources defines
if {$opt(macros)} {
  lappend defines WH_ASAP7_MACROS
}

# ---------------------------------------------------------------------------
# LIBRARIES
# ---------------------------------------------------------------------------
# The sequential library goes first because it sets the time unit (ps).
# The first threshold named is the platform's primary one.
set libs {}
set vt_tags {}
foreach vt $opt(vt) {
  set tag [string map {VT ""} $vt]
  lappend vt_tags $tag
  lappend libs $lib_dir/asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib
  lappend libs $lib_dir/asap7sc7p5t_INVBUF_${vt}_SS_nldm_220122.lib.gz
  lappend libs $lib_dir/asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz
  lappend libs $lib_dir/asap7sc7p5t_AO_${vt}_SS_nldm_211120.lib.gz
  lappend libs $lib_dir/asap7sc7p5t_OA_${vt}_SS_nldm_211120.lib.gz
}
set primary [lindex $vt_tags 0]

# Macros last. Every shape is read: the wrappers pick the shapes.
set macro_names {}
if {$opt(macros)} {
  foreach path [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
    lappend libs $path
    lappend macro_names [file rootname [file tail $path]]
  }
}

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

read_lef $lef_dir/asap7_tech_1x_201209.lef
foreach tag $vt_tags {
  read_lef $lef_dir/asap7sc7p5t_28_${tag}_1x_220121a.lef
}
foreach name $macro_names {
  read_lef $lef_dir/$name.lef
}
flow_source $platform/setRC.tcl

# ---------------------------------------------------------------------------
# SETTINGS
# ---------------------------------------------------------------------------
set_thread_count $opt(threads)
set_tie_cells -high [list TIEHIx1_ASAP7_75t_$primary H] -low [list TIELOx1_ASAP7_75t_$primary L]
set_port_buffer BUFx2_ASAP7_75t_$primary
set_memory_limit $opt(mem_max)
set_reset_inputs rst_n

# Registers hold the source's value, never its complement, so that the
# equivalence check can pair them.
set_design_rules -same_polarity -no_loops

set rtl_args [list -top $opt(top) -ignore_assertions]
foreach def $defines {
  lappend rtl_args -define $def
}
# A unit alone takes its parameters' defaults, which are the large build's,
# so the small build names its configuration here.
foreach param $opt(params) {
  lappend rtl_args -parameter $param
}
read_rtl {*}$rtl_args $sources

read_sdc $opt(sdc)

# ---------------------------------------------------------------------------
# BUILD
# ---------------------------------------------------------------------------
# The inner stages only guide the equivalence checker; the netlist is the same
# with or without them.
set build_args [list -effort $opt(effort)]
if {$opt(stages) ne ""} {
  lappend build_args -stages $opt(stages)
}
synthesize {*}$build_args

# ---------------------------------------------------------------------------
# RESULTS
# ---------------------------------------------------------------------------
write_netlist $opt(out)/$opt(top).v
report_results > $opt(out)/results.txt
report_cell_usage > $opt(out)/cells.txt
report_memories > $opt(out)/memories.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_checks -path_count 20 > $opt(out)/setup_paths.txt
report_checks -path_count 200 -format end > $opt(out)/setup_ends.txt
report_check_types > $opt(out)/design_rules.txt
report_self_check > $opt(out)/self_check.txt

# ---------------------------------------------------------------------------
# PORT PATHS
# ---------------------------------------------------------------------------
# Worst setup slack of each port bus, for the port budgets of the SDC: inputs
# to the clocked cells, clocked cells to outputs, and each input to every
# output it reaches. The reset is timed apart.
proc port_bus {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

proc end_lines {path} {
  set channel [open $path r]
  set lines [split [string trim [read $channel]] "\n"]
  close $channel
  file delete $path
  return $lines
}

set buses {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [port_bus $port]
  if {$name ne "rst_n" && [lsearch -exact $buses $name] < 0} {
    lappend buses $name
  }
}

set scratch $opt(out)/port_scratch.txt
set ports_out [open $opt(out)/ports.txt w]
foreach name $buses {
  set bits [get_ports $name]
  if {[get_property [lindex $bits 0] direction] eq "input"} {
    report_checks -from $bits -to [get_clocks clk] -path_count 1 -format end > $scratch
    foreach line [end_lines $scratch] {
      if {[regexp {slack ([-0-9.e]+)} $line -> slack]} {
        puts $ports_out "in $name $slack"
      }
    }
    report_checks -from $bits -to [all_outputs] -path_count 100000 -format end > $scratch
    set through {}
    foreach line [end_lines $scratch] {
      if {[regexp {^Endpoint (\S+), slack ([-0-9.e]+)} $line -> end slack]} {
        set end [port_bus [get_ports $end]]
        if {![dict exists $through $end] || $slack < [dict get $through $end]} {
          dict set through $end $slack
        }
      }
    }
    dict for {end slack} $through {
      puts $ports_out "through $name $end $slack"
    }
  } else {
    report_checks -from [get_clocks clk] -to $bits -path_count 1 -format end > $scratch
    foreach line [end_lines $scratch] {
      if {[regexp {slack ([-0-9.e]+)} $line -> slack]} {
        puts $ports_out "out $name $slack"
      }
    }
  }
}
close $ports_out
