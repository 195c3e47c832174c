# Clock port in the middle of the left edge, on an M4 track, which halves the
# trunk of the tree against a port in a corner.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {([$die yMin] + [$die yMax]) / 2.0 / $dbu}]
set y [expr {0.012 + round(($middle - 0.012) / 0.048) * 0.048}]
place_pin -pin_name clk -layer M4 -location [list 0.042 $y] -pin_size {0.084 0.024}
