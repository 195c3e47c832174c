# Macros in columns with every pin edge facing a channel of standard cells:
# one column at each core edge and MACRO_COLUMN_PAIRS pairs back to back in
# between, filled in name order. Rows are on a 2.16 um grid so that the M4
# pins sit on M4 tracks. West pin edges lie midway between M5 tracks, because
# the router otherwise drops vias onto the pins, and their M4 enclosures short
# to the power straps just inside the macro edge.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set macros {}
set width 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [$inst getName]
    set width [expr {max($width, [$master getWidth] / double($dbu))}]
  }
}
set macros [lsort -dictionary $macros]

set x_grid 0.432
set y_grid 2.16
set west_pins 0.024
proc snap_down {value grid} { return [format %.3f [expr {floor($value / $grid + 1e-9) * $grid}]] }
proc snap_up {value grid} { return [format %.3f [expr {ceil($value / $grid - 1e-9) * $grid}]] }

# column: left x, orientation
set pairs $::env(MACRO_COLUMN_PAIRS)
set columns [list [list [snap_up $core_lx $x_grid] MY]]
for {set pair 1} {$pair <= $pairs} {incr pair} {
  set middle [expr {$core_lx + ($core_ux - $core_lx) * $pair / ($pairs + 1.0)}]
  set inner_left [format %.3f [expr {[snap_down [expr {$middle - $width}] $x_grid] + $west_pins}]]
  lappend columns [list $inner_left R0]
  lappend columns [list [snap_up [expr {$inner_left + $width}] $x_grid] MY]
}
lappend columns [list [format %.3f [expr {[snap_down [expr {$core_ux - $width - $west_pins}] $x_grid] + $west_pins}]] R0]

set rows [expr {int(ceil([llength $macros] / double([llength $columns])))}]
set step [expr {($core_uy - $core_ly) / $rows}]
set index 0
foreach column $columns {
  lassign $column column_x orientation
  for {set row 0} {$row < $rows && $index < [llength $macros]} {incr row} {
    set name [lindex $macros $index]
    set master [[$block findInst $name] getMaster]
    set w [expr {[$master getWidth] / double($dbu)}]
    set h [expr {[$master getHeight] / double($dbu)}]
    # narrower macros keep their pin edge on the channel side of the column
    set x [expr {$orientation eq "MY" ? [snap_up [expr {$column_x + $width - $w}] $x_grid] : $column_x}]
    set y [snap_down [expr {$core_ly + ($row + 0.5) * $step - $h / 2.0}] $y_grid]
    puts "macro $name at $x $y $orientation"
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
    [$block findInst $name] setPlacementStatus FIRM
    incr index
  }
}
