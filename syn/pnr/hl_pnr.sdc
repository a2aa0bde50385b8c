set clock_period 1875
set input_max [expr {0.2 * $clock_period}]
set output_max [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min 0 [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
