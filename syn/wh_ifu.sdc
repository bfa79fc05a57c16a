# 400 MHz, ASAP7 time unit is the picosecond.
set clock_period 2500

# Port budgets. A port is given 40% of the period on the far side, so a
# combinational path from an input to an output keeps 20% of the period.
# The same file constrains the top and each unit, and several unit ports
# (the flush broadcast, the FTQ write pointer) are combinational through
# their neighbours by the interface specification, so 60% would leave such
# paths no time at all.
set input_max [expr {0.4 * $clock_period}]
set input_min 50
set output_max [expr {0.4 * $clock_period}]
set output_min 50

# Clock insertion delay of the neighbouring flops. On the chip the flops on
# the far side of a port hang on the same balanced tree as the block's own,
# so port delays are taken from a virtual clock that arrives as late as that
# tree. Every unit uses one figure, 200 ps, because the units are each
# other's neighbours. It lies at the early end of the arrivals measured on the
# routed units at the slow corner (158 to 365 ps), where the RAM macros and
# the smaller units sit.
set clock_insertion 200

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period

# The source latency stays after the clock tree is built. Before it, the
# block's own clock is given the same figure as ideal latency, which is
# replaced by the propagated tree, so that synthesis sees the port budgets
# as the layout will.
set_clock_latency -source $clock_insertion [get_clocks clk_port]
set_clock_latency $clock_insertion [get_clocks clk]

# Setup keeps room for skew and jitter. Hold takes less, because launch and
# capture share one edge and the routed clock tree is timed as built.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_port}]

# Ports other than the clock and the asynchronous reset are timed against the
# port clock with separate minimum and maximum delays.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max $input_max -clock clk_port $data_inputs
set_input_delay -min $input_min -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]

# RESET
# In a unit, rst_n is the synchronizer's output. It is timed like a data
# input, with 40% of the period for the synchronizer and the reset tree of
# the top level, so that recovery and removal are checked at every register
# and each unit leaves reset at the same edge. At the top, rst_n is the
# asynchronous reset into the synchronizer and is not timed.
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}
if {$design ne "wh_ifu"} {
  set_input_delay -max $input_max -clock clk_port [get_ports rst_n]
  set_input_delay -min $input_min -clock clk_port [get_ports rst_n]
} else {
  set_false_path -from [get_ports rst_n]
}
