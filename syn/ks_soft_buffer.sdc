set clock_period [expr {1.0e6 / 600.0}]

# port budgets, as shares of the period
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

# The soft buffer spans 1.7 mm, and its own clock tree takes 700 to 963 ps from i_clk to its
# registers. The top balances its tree to the registers of every unit, so the neighbours launch
# and capture that much after the edge at this port. The port delays therefore count from a
# virtual clock with that insertion delay, taken in the middle of the range. It is a source
# latency, because an ideal latency of a virtual clock is dropped once the clocks are propagated.
# The same latency stands for the tree of i_clk until the tree is built.
set insertion_delay 830.0

create_clock -name i_clk -period $clock_period [get_ports i_clk]
create_clock -name top_clk -period $clock_period
set_clock_latency $insertion_delay [get_clocks i_clk]
set_clock_latency -source $insertion_delay [get_clocks top_clk]
set_clock_uncertainty -setup 50 [get_clocks {i_clk top_clk}]

set_input_delay -clock top_clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock top_clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock top_clk -max $output_max [all_outputs]
set_output_delay -clock top_clk -min $output_min [all_outputs]

# The reset is synchronous and reaches only data pins, so it is timed as an input.
