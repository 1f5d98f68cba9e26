set clock_period [expr {1.0e6 / 600.0}]

# port budgets, as shares of the period
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks i_clk]

# The top balances its clock tree to the registers of every unit, so a unit's neighbours are
# clocked as late as its own registers. The port delays therefore count from the clock at one
# register of the unit, the first flip-flop by name, which follows the unit's tree at each corner
# once it is built and is the ideal edge before. Macros and leaf blocks are passed over, because
# their clock pins are balanced without the tree inside them.
set registers [dict create]
foreach register [all_registers -cells -edge_triggered] {
  if {![get_property $register is_macro] && ![get_property $register is_memory]} {
    dict set registers [get_full_name $register] $register
  }
}
if {[dict size $registers] == 0} {
  error "no flip-flop to count the port delays from"
}
set reference_register [dict get $registers [lindex [lsort [dict keys $registers]] 0]]
set reference_pin [get_pins -of_objects $reference_register -filter "is_register_clock"]

set_input_delay -clock i_clk -reference_pin $reference_pin -max $input_max [all_inputs -no_clocks]
set_input_delay -clock i_clk -reference_pin $reference_pin -min $input_min [all_inputs -no_clocks]
set_output_delay -clock i_clk -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock i_clk -reference_pin $reference_pin -min $output_min [all_outputs]

# Every input is driven by an x2 buffer of the library, and every output drives 10 fF, about a
# 50 um wire to the neighbouring unit and its input gate.
set input_driver BUFx2_ASAP7_75t_R
set output_load 10.0
set_driving_cell -lib_cell $input_driver -pin Y [all_inputs -no_clocks]
set_load $output_load [all_outputs]

# The reset is synchronous. i_rst_n ends at one register, which resets the units, and at the gates
# of the port handshakes, so it is timed with the other inputs, before placement as well. No
# register has a reset pin, so there is no recovery check to leave out while the reset net is
# still unbuffered, and no exception is needed.
