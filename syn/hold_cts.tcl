# Repair after the clock tree, run in place of the flow's own. The kit's hold
# buffers (HB*xp67) are taken off the don't-use list for the hold repair
# alone, because each gives up to four times the delay of a BUFx2 in at most
# 1.4 times its area. Hold repair keeps 60 ps of setup in hand for the routed
# wires, since its buffers also land on ports' paths that are long to other
# registers.
set hold_cells {HB*xp67_ASAP7*}

repair_timing -setup -setup_margin $::env(SETUP_SLACK_MARGIN) -repair_tns 100 -verbose

unset_dont_use $hold_cells
repair_timing -hold -setup_margin 60 -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 80 -warn_on_max_buffer_count -verbose
set_dont_use $hold_cells

detailed_placement
check_placement -verbose
