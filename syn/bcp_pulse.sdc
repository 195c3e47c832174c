# 400.8 MHz, times in picoseconds
set period 2495
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The pulse processor is a block of its own on Burnisher-CP's clock. Its ports
# take the 30% port budget of a Burnisher-CP unit, because its link outputs
# land on Burnisher-CP's link pins, which keep that budget as input delay.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$period * 0.3}] $data_inputs
set_output_delay -clock clk -max [expr {$period * 0.3}] [all_outputs]
set_load 2 [all_outputs]

# Every input comes from outside both blocks' layouts (the shared timing
# fan-out, the sample source and the register bus), so it takes the 145 ps
# that Burnisher-CP gives its chip pins.
set chip_pins 145
set_input_delay -clock clk -min $chip_pins $data_inputs

# Burnisher-CP times hold at its link pins with that same 145 ps, so the link
# outputs must not change earlier. A minimum output delay of -145 ps holds
# them until then, with the hold uncertainty on top. The register bus outputs
# take the same value, which is more than a Burnisher-CP unit gives (-20 ps).
set_output_delay -clock clk -min [expr {-$chip_pins}] [all_outputs]
