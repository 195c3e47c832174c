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
# chip clock tree, so its earliest arrival holds that unit's insertion delay
# and a clock-to-output delay. The earliest clock arrival measured in the
# layouts of the control unit, the derandomizer and the readout pipeline is
# 143 ps, at BC in the control unit. Less 30 ps for skew between the units'
# clock pins, plus 32 ps from CLK to QN of a DFFHQNx1 at BC, gives 145 ps.
# One value serves both corners, so hold at WC is checked against the BC
# arrival, which is earlier than a neighbour at WC would send.
set_input_delay -clock clk -min 145 $data_inputs
