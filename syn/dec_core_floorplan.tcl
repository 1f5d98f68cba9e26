# The lane slices stand in two half rows with the spine's strip between them. The first half of
# the slices, in lane order, fills the lower row in R0 and the second half the upper row in MX, so
# that every slice turns its port edge toward the strip and lane i lies below lane i + 128. The
# spine's own macros stand in a line along the middle of the strip, pins to the left.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $micron}]
set core_y [expr {double([$core yMin]) / $micron}]
set core_width [expr {double([$core dx]) / $micron}]
set core_height [expr {double([$core dy]) / $micron}]
set site_width 0.054
set row_height 0.27
set margin 4.0
set min_channel 10.0
set min_strip 60.0
set leaf_blocks [expr {[info exists ::env(BLOCKS)] ? $::env(BLOCKS) : {}}]

set slices {}
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[$master getName] in $leaf_blocks} {
    lappend slices [$inst getName]
  } else {
    lappend macros [$inst getName]
  }
}
set slices [lsort -dictionary $slices]
set macros [lsort -dictionary $macros]

proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

# half rows
set master [[$block findInst [lindex $slices 0]] getMaster]
set slice_width [expr {double([$master getWidth]) / $micron}]
set slice_height [expr {double([$master getHeight]) / $micron}]
set per_row [expr {int(ceil([llength $slices] / 2.0))}]
set channel [expr {($core_width - $per_row * $slice_width) / $per_row}]
set strip [expr {$core_height - 2 * ($slice_height + $margin)}]
if {$channel < $min_channel} {
  error "$per_row slices to a half row leave channels of $channel um"
}
if {$strip < $min_strip} {
  error "two half rows leave a strip of $strip um"
}

set lower_y [snap [expr {$core_y + $margin}] $core_y $row_height]
set upper_y [snap [expr {$core_y + $core_height - $margin - $slice_height}] $core_y $row_height]
set index 0
foreach name $slices {
  set column [expr {$index % $per_row}]
  set x [snap [expr {$core_x + $channel / 2 + $column * ($slice_width + $channel)}] $core_x $site_width]
  if {$index < $per_row} {
    place_macro -macro_name $name -orientation R0 -location [list $x $lower_y]
  } else {
    place_macro -macro_name $name -orientation MX -location [list $x $upper_y]
  }
  incr index
}

# spine macros
if {$macros ne {}} {
  set pitch [expr {$core_width / [llength $macros]}]
  set x [expr {$core_x + $pitch / 2}]
  set middle [expr {$lower_y + $slice_height + $strip / 2}]
  foreach name $macros {
    set master [[$block findInst $name] getMaster]
    set height [expr {double([$master getHeight]) / $micron}]
    place_macro -macro_name $name -orientation R0 \
      -location [list [snap $x $core_x $site_width] [snap [expr {$middle - $height / 2}] $core_y $row_height]]
    set x [expr {$x + $pitch}]
  }
}
puts "placed [llength $slices] slices in two half rows with channels of [format %.1f $channel] um,\
  a strip of [format %.1f $strip] um and [llength $macros] spine macros"
