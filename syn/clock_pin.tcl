# CLOCK PIN
# The clock enters at the middle of the top edge. Left to the pin placer it
# can land at a corner, and the longer root of the tree then delays the clock
# at every flop, which costs hold on every registered input and setup on
# every output.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set clock_x [expr { ([$die xMin] + [$die xMax]) / 2.0 / $dbu }]
set clock_y [expr { double([$die yMax]) / $dbu }]
place_pin -pin_name clk_i -layer M5 -location [list $clock_x $clock_y] \
  -pin_size {0.024 0.084} -force_to_die_boundary
