# The clock enters at the middle of the lower edge, below the logic between
# the banks, so the trunk to the tree's root is half the height. The banks
# fill the left and right edges, so no other pin is placed there.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr { ([$die xMin] + [$die xMax]) / 2.0 / $dbu }]
place_pin -pin_name clk_i -layer M5 -location [list $middle 0] -pin_size {0.048 0.192}
