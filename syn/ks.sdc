set clock_period [expr {1.0e6 / 600.0}]

# port budgets, as shares of the period
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks i_clk]

set_input_delay -clock i_clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock i_clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]

# The reset is synchronous. i_rst_n ends at one register, which resets the units, and at the gates
# of the port handshakes, so it is timed with the other inputs, before placement as well. No
# register has a reset pin, so there is no recovery check to leave out while the reset net is
# still unbuffered, and no exception is needed.
