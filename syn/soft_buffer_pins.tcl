# The read words leave on the top edge and every other port is on the bottom edge, both over the
# middle two fifths of the die, where the port registers, the write channel register and the output
# registers of the read trees are placed.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {double([$die xMin] + [$die xMax]) / 2 / $micron}]
set half [expr {double([$die dx]) / 5 / $micron}]
set span [format "%.3f-%.3f" [expr {$middle - $half}] [expr {$middle + $half}]]

set read_ports {}
set other_ports {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[string match o_*rd_data* $name]} {
    lappend read_ports $name
  } else {
    lappend other_ports $name
  }
}
if {$read_ports eq {}} {
  error "no read data ports"
}
set_io_pin_constraint -pin_names $read_ports -region top:$span
set_io_pin_constraint -pin_names $other_ports -region bottom:$span
