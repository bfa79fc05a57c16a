# Output bits that each input bit of a unit reaches without a register.

# INPUTS
# STA_TOP, STA_NETLIST and PORT_BITS_DIR (the unit's synthesis folder,
# holding ports.txt) come from the environment.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set top $::env(STA_TOP)
set dir $::env(PORT_BITS_DIR)

# LIBRARIES
# Connectivity is the same at every corner, so the slow libraries of every
# threshold do.
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_{RVT,LVT,SLVT}_SS_nldm_2*.lib*]] {
  read_liberty $lib
}
foreach lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $top

# THROUGH PATHS
set ports_file [open $dir/ports.txt]
set throughs [dict create]
foreach line [split [read $ports_file] "\n"] {
  if {[lindex $line 0] eq "through"} {
    dict lappend throughs [lindex $line 2] [lindex $line 1]
  }
}
close $ports_file

proc bit_ports {bus} {
  set bits [get_ports -quiet "${bus}\\\[*\\\]"]
  if {[llength $bits] == 0} {
    set bits [get_ports $bus]
  }
  return $bits
}

proc bit_index {name} {
  if {[regexp {\[(\d+)\]$} $name -> index]} {
    return $index
  }
  return 0
}

# Bit numbers as ranges from the top, 7:7,3:0
proc ranges {indices} {
  set parts {}
  set start -1
  set last -2
  foreach index [lsort -integer -unique $indices] {
    if {$index != $last + 1} {
      if {$start >= 0} {
        set parts [linsert $parts 0 $last:$start]
      }
      set start $index
    }
    set last $index
  }
  if {$start >= 0} {
    set parts [linsert $parts 0 $last:$start]
  }
  return [join $parts ,]
}

# FANIN OF EVERY OUTPUT BIT
# One line per output bit and input bus that reaches it, written as
#   OUT_BUS OUT_RANGES IN_BUS IN_RANGES
# where output bits of the same fanin share a line.
set out [open $dir/port_bits.txt w]
foreach output [lsort [dict keys $throughs]] {
  set inputs [lsort -unique [dict get $throughs $output]]
  set rows {}
  foreach bit [bit_ports $output] {
    set reached [dict create]
    foreach start [get_fanin -to $bit -flat -startpoints_only] {
      set name [get_full_name $start]
      regexp {^([^\[]+)} $name -> bus
      if {$bus in $inputs} {
        dict lappend reached $bus [bit_index $name]
      }
    }
    set index [bit_index [get_full_name $bit]]
    foreach input $inputs {
      if {[dict exists $reached $input]} {
        lappend rows [list $input [ranges [dict get $reached $input]] $index]
      }
    }
  }
  set merged [dict create]
  foreach row $rows {
    dict lappend merged [lrange $row 0 1] [lindex $row 2]
  }
  dict for {key indices} $merged {
    lassign $key input bits
    puts $out "$output [ranges $indices] $input $bits"
  }
}
close $out
