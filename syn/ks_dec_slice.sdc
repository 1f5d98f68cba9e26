set clock_period [expr {1.0e6 / 600.0}]

# The slice is a leaf block of the decoder core, and every net between it and the spine starts
# and ends at a register of one of the two blocks. The parent's clock tree is balanced to the
# slice's clock pin, so the slice's own tree (about 300 to 570 ps at WC) delays every output and
# makes every input path hold that long. Half the period on each side leaves room for both.
set input_max [expr {0.50 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.50 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks i_clk]

set_input_delay -clock i_clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock i_clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]

# No drive or load is set at the ports. The parent times them with its own drivers and wires
# through the block's models.

# The stop loop crosses the boundary twice: the flip and parity bits leave their W5 registers
# for the spine's verdict, and the spine's commit register (one copy per slice) drives the
# posterior write register (W7). Both keep the budgets above, and are named here so that a
# change of the common figures does not move them unseen.
set stop_loop_input_max [expr {0.50 * $clock_period}]
set stop_loop_output_max [expr {0.50 * $clock_period}]
set_input_delay -clock i_clk -max $stop_loop_input_max [get_ports {i_commit_valid i_commit_column*}]
set_output_delay -clock i_clk -max $stop_loop_output_max [get_ports {o_flip o_parity}]

# The reset is synchronous and reaches only data pins, so it is timed as an input.
