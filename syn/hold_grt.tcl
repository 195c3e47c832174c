# hold left over on global-route wires, with the same hold buffers
set hold_cells {HB*xp67_ASAP7*}

unset_dont_use $hold_cells
global_route -start_incremental
repair_timing -hold -setup_margin 20 -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 80 -warn_on_max_buffer_count -verbose
detailed_placement
global_route -end_incremental
set_dont_use $hold_cells
estimate_parasitics -global_routing
