# Repair on global-route wires, run in place of the flow's own. With BUFx2
# cells the flow's hold repair spent its whole buffer limit (22,016) on the
# derandomizer and cut its hold TNS by 5%, so hold takes the kit's hold
# buffers here too.
set hold_cells {HB*xp67_ASAP7*}

global_route -start_incremental
repair_design -verbose
repair_timing -setup -setup_margin $::env(SETUP_SLACK_MARGIN) -repair_tns 100 -verbose

# Routed wires took about 70 ps of setup from the global-route estimate on
# ports' paths that carry hold buffers, so hold repair keeps 80 ps in hand.
unset_dont_use $hold_cells
repair_timing -hold -setup_margin 80 -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 80 -warn_on_max_buffer_count -verbose
set_dont_use $hold_cells

detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
