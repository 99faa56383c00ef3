# CLOCK PIN
# The clock enters near the middle of the top edge. Left to the pin placer it
# can land at a corner, and the longer root of the tree then delays the clock
# at every flop, which costs hold on every registered input and setup on
# every output.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set clock_x [expr { ([$die xMin] + [$die xMax]) / 2.0 / $dbu }]
set_io_pin_constraint -pin_names {clk_i} \
  -region [format "top:%.3f-%.3f" [expr { $clock_x - 1.0 }] [expr { $clock_x + 1.0 }]]
