# Place clk_i in the middle of the bottom edge, half a die from the middle of the clock tree.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [expr {double([$block getDefUnits])}]
set x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set y [expr {[$die yMin] / $dbu}]
place_pin -pin_name clk_i -layer Metal2 -location [list $x $y] -force_to_die_boundary
