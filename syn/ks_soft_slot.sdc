set clock_period [expr {1.0e6 / 600.0}]

# port budgets, as shares of the period
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks i_clk]

# The slot slice is a leaf block of the soft buffer. The parent balances its tree to the slice's
# clock pin and times the slice through its per-corner models, so the port delays count from the
# edge at that pin, not from a register behind it as in the units.
set_input_delay -clock i_clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock i_clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]

# No drive or load is set at the ports. The parent times them with its own drivers and wires
# through the block's models.

# The reset is synchronous and reaches only data pins, so it is timed as an input.
