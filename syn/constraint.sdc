set clock_period 2222
set input_delay_max [expr {0.25 * $clock_period}]
set input_delay_min [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min [expr {-$input_delay_min}]

create_clock -name clk -period $clock_period [get_ports clk]

# Inputs come from flops on the same clock tree, so both input delays count from the clock arrival
# at a register of the unit. With the clock propagated after clock tree synthesis, that arrival
# carries the insertion delay (266 to 525 ps in ugr_out), which a delay from the ideal edge misses.
set inputs [all_inputs -no_clocks]
set reference [lindex [all_registers -clock_pins -edge_triggered] 0]
set_input_delay -max $input_delay_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference $inputs

# Every output holds its old value until the minimum input delay after the clock arrival, which is
# what the receiving unit's input hold check assumes. OpenSTA keeps one reference pin for both
# delays of a port, so it is named on both lines to keep the minimum from falling back to the
# ideal edge when the lines are reordered.
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference [all_outputs]
