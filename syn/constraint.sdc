set clock_period 2222
set input_delay_max [expr {0.25 * $clock_period}]
# Inputs come from flops on the same clock tree, so the minimum covers their insertion delay.
set input_delay_min [expr {0.1 * $clock_period}]
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

set inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
