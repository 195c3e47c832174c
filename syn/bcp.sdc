# 400.8 MHz, times in picoseconds
set period 2495
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# port budgets: 30% of the period outside the block, separate early limits
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$period * 0.3}] $data_inputs
set_output_delay -clock clk -max [expr {$period * 0.3}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
set_load 2 [all_outputs]

# Every unit input is driven by a register of a neighbouring unit on the same
# clock tree, so its earliest arrival holds that tree's insertion delay and a
# clock-to-output delay (about 80 ps and 40 ps). Without this the router pads
# every input with hold buffers against an ideal source clock.
set_input_delay -clock clk -min 100 $data_inputs
