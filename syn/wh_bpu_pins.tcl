# BPU clock pin at the middle of the top edge, so that the clock tree starts
# over the centre of the die instead of at a corner.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {double([$die xMin] + [$die xMax]) / 2 / $units}]
set reach 10.0
set_io_pin_constraint -pin_names {clk} \
  -region top:[format %.3f [expr {$middle - $reach}]]-[format %.3f [expr {$middle + $reach}]]
