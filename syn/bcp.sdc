# 400.8 MHz, times in picoseconds
set period 2495
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port budgets: a third of the period outside the block, separate early limits
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$period * 0.3}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {$period * 0.3}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
set_load 2 [all_outputs]
