# per-corner slack and routing completeness, read by make pnr

set out [open $::env(REPORTS_DIR)/bcp_route.rpt w]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $out "setup_slack $corner [format %.1f $setup]"
  puts $out "hold_slack $corner [format %.1f $hold]"
}

set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"

# Buffers that hold repair inserted (named holdN) and are left in the routed
# netlist, whatever cell a later repair gave them, and cells of the PDK's hold
# buffer type, which also count buffers that hold repair resized to one.
set hold_buffers 0
set hold_cells 0
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} { incr hold_buffers }
  if {[string match {HB*xp67_ASAP7*} [[$inst getMaster] getName]]} { incr hold_cells }
}
puts $out "hold_buffers $hold_buffers"
puts $out "hold_cells $hold_cells"
close $out

# earliest and latest clock arrival at the register and macro clock pins
foreach corner $::env(CORNERS) {
  set out [open $::env(REPORTS_DIR)/bcp_route.rpt a]
  puts $out "clock_latency $corner"
  close $out
  report_clock_latency -corner $corner -digits 1 >> $::env(REPORTS_DIR)/bcp_route.rpt
}
