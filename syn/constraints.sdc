# 425 MHz core clock, picoseconds
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port budgets: the SoC fabric registers both sides of every port
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -max [expr {0.40 * $clock_period}] $non_clock_inputs
set_input_delay  -clock clk -min 20 $non_clock_inputs
set_output_delay -clock clk -max [expr {0.40 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# pps_i is asynchronous and enters through the synchronizer wrapper
set_false_path -from [get_ports pps_i]
