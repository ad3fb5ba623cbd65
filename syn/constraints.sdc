# 425 MHz core clock, picoseconds
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT BUDGETS
# The SoC fabric registers both sides of every port, the straps, irq_i and
# the reset included, and takes 40% of the cycle at the slow corner. The
# minimum figures credit no wire delay: an input can change 30 ps after the
# edge (clock-to-Q of the fastest ASAP7 flop at the fast corner), and an
# output must hold for 20 ps after it (hold time of the receiving flop).
set fabric_share [expr {0.40 * $clock_period}]
set input_hold 30
set output_hold 20

set_input_delay  -clock clk -max $fabric_share [all_inputs -no_clocks]
set_input_delay  -clock clk -min $input_hold [all_inputs -no_clocks]
set_output_delay -clock clk -max $fabric_share [all_outputs]
set_output_delay -clock clk -min [expr {-$output_hold}] [all_outputs]

# ASYNCHRONOUS INPUT
# pps_i is not timed into the first flops of its synchronizer (meta_q in
# gs_sync), because it has no phase relation to clk_i and the second flop
# resolves it. Every other load of pps_i stays timed against the budget above,
# so logic that bypasses the synchronizer shows up as a failing path.
set pps_first_flops [get_cells -hierarchical -quiet *meta_q*]
if {[llength $pps_first_flops] > 0} {
  set_false_path -from [get_ports pps_i] -to $pps_first_flops \
      -comment "pps_i is asynchronous, synchronized by gs_sync"
}
