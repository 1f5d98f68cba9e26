# The slot slices are set in two rows facing a channel across the core, the lower row in R0 and
# the upper row in MX, so that every slice has its ports on the channel. A read group takes two
# neighbouring columns, with slots 4g and 4g+1 above each other in the first and 4g+2 and 4g+3 in
# the second, because synthesis ORs these pairs first and so only one word crosses the middle of
# the group. The first half of the slots fills the left half of the rows, so each side's OR is
# taken on its own side. Neighbours are 4 um apart, two halos, which leaves no cell rows between
# them.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $micron}]
set core_y [expr {double([$core yMin]) / $micron}]
set core_width [expr {double([$core dx]) / $micron}]
set core_height [expr {double([$core dy]) / $micron}]
set site_width 0.054
set row_height 0.27
set gap 4.0
set margin 30.0
set group_slots 4

proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

set slices {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[$master getName] ne "ks_soft_slot"} {
    error "unexpected macro [$inst getName] of [$master getName]"
  }
  if {![regexp {\\?\[(\d+)\\?\]} [$inst getName] -> slot]} {
    error "slice [$inst getName] names no slot"
  }
  dict set slices $slot [$inst getName]
}
set count [dict size $slices]
if {$count == 0 || $count % $group_slots != 0} {
  error "$count slices do not make whole read groups"
}

set master [[$block findInst [dict get $slices 0]] getMaster]
set width [expr {double([$master getWidth]) / $micron}]
set height [expr {double([$master getHeight]) / $micron}]
set columns [expr {$count / 2}]
set row_length [expr {$columns * $width + ($columns - 1) * $gap}]
set left [expr {$core_x + ($core_width - $row_length) / 2}]
set lower [snap [expr {$core_y + $margin}] $core_y $row_height]
set upper [snap [expr {$core_y + $core_height - $margin - $height}] $core_y $row_height]
set channel [expr {$upper - $lower - $height}]
if {$left < $core_x || $channel < 200.0} {
  error "$count slices leave a channel of $channel um in the core"
}

dict for {slot name} $slices {
  set group [expr {$slot / $group_slots}]
  set member [expr {$slot % $group_slots}]
  set column [expr {2 * $group + $member / 2}]
  set x [snap [expr {$left + $column * ($width + $gap)}] $core_x $site_width]
  if {$member % 2 == 0} {
    place_macro -macro_name $name -orientation R0 -location [list $x $lower]
  } else {
    place_macro -macro_name $name -orientation MX -location [list $x $upper]
  }
}
puts "placed $count slices in two rows with a channel of [format %.1f $channel] um"
