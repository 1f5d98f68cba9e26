# The read words leave on the top edge and every other port is on the bottom edge, both over the
# middle two fifths of the die, where the port registers, the write channel register and the output
# registers of the read tree are placed. The pins take every third M5 track, so an edge whose
# middle two fifths cannot hold its pins, as on the narrow die of four slices, gets a wider span.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {double([$die xMin] + [$die xMax]) / 2 / $micron}]
set width [expr {double([$die dx]) / $micron}]
set pin_pitch [expr {3 * 0.048}]

proc edge_span {middle width count pitch} {
  set half [expr {max($width / 5, 0.55 * $count * $pitch)}]
  set half [expr {min($half, $width / 2 - 1.0)}]
  return [format "%.3f-%.3f" [expr {$middle - $half}] [expr {$middle + $half}]]
}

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
set_io_pin_constraint -pin_names $read_ports \
  -region top:[edge_span $middle $width [llength $read_ports] $pin_pitch]
set_io_pin_constraint -pin_names $other_ports \
  -region bottom:[edge_span $middle $width [llength $other_ports] $pin_pitch]
