# Register files in four columns of three, every pin edge facing a channel of
# standard cells. The two outer columns stand at the core edges and the two
# inner ones back to back in the middle. Rows are on a 2.16 um grid so that
# the M4 pins sit on M4 tracks. Pin edges lie midway between M5 tracks,
# because the router otherwise drops vias onto the pins, and their M4
# enclosures short to the power straps just inside the macro edge.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if {[llength $macros] != 12} {
  error "expected 12 register-file macros, found [llength $macros]"
}

set inst0 [$block findInst [lindex $macros 0]]
set width [expr {[[$inst0 getMaster] getWidth] / double($dbu)}]
set height [expr {[[$inst0 getMaster] getHeight] / double($dbu)}]
set x_grid 0.432
set y_grid 2.16

proc snap_down {value grid} { return [expr {floor($value / $grid + 1e-9) * $grid}] }
proc snap_up {value grid} { return [expr {ceil($value / $grid - 1e-9) * $grid}] }

set middle [expr {($core_lx + $core_ux) / 2.0}]
set inner_left [snap_down [expr {$middle - $width}] $x_grid]
set west_pins 0.024
set columns [list \
  [list [snap_up $core_lx $x_grid] MY] \
  [list [expr {$inner_left + $west_pins}] R0] \
  [list [snap_up [expr {$inner_left + $west_pins + $width}] $x_grid] MY] \
  [list [expr {[snap_down [expr {$core_ux - $width - $west_pins}] $x_grid] + $west_pins}] R0]]

set rows 3
set step [expr {($core_uy - $core_ly) / $rows}]
set index 0
foreach column $columns {
  lassign $column x orientation
  for {set row 0} {$row < $rows} {incr row} {
    set y [snap_down [expr {$core_ly + ($row + 0.5) * $step - $height / 2.0}] $y_grid]
    set name [lindex $macros $index]
    puts "macro $name at $x $y $orientation"
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
    [$block findInst $name] setPlacementStatus FIRM
    incr index
  }
}
