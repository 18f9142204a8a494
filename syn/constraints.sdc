# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

# PORTS
# The MAC clients, the lookup and the APB master sit in the same clock domain, so a quarter of the
# period is given to the logic outside each port.
set non_clock_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.25 * $clk_period}] $non_clock_inputs
set_input_delay -clock clk -min 0.5 $non_clock_inputs
set_output_delay -clock clk -max [expr {0.25 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
