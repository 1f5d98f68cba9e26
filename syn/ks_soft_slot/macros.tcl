# The six macros are set in three columns, one for each plane, with replica 0 below and replica 1
# above, all in R0 with a channel of 36 um on the pin side. The two macros of a column share their
# write data, and every net of a column leaves through the channel or over the macros on M5 to the
# ports on the top edge.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $micron}]
set core_y [expr {double([$core yMin]) / $micron}]
set core_width [expr {double([$core dx]) / $micron}]
set core_height [expr {double([$core dy]) / $micron}]
set site_width 0.054
set row_height 0.27
set channel 36.0
set bottom [expr {15 * $row_height}]
set row_gap 10.0

proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

set placed {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {replica\\?\[(\d+)\\?\].*plane\\?\[(\d+)\\?\]} $name -> replica plane]} {
    error "macro $name names no replica and plane"
  }
  if {[dict exists $placed $replica,$plane]} {
    error "macros [dict get $placed $replica,$plane] and $name hold the same plane"
  }
  dict set placed $replica,$plane $name

  set width [expr {double([$master getWidth]) / $micron}]
  set height [expr {double([$master getHeight]) / $micron}]
  set x [expr {$core_x + $channel + $plane * ($width + $channel)}]
  set y [expr {$core_y + $bottom + $replica * ($height + $row_gap)}]
  if {$x + $width > $core_x + $core_width || $y + $height > $core_y + $core_height} {
    error "macro $name does not fit in the core"
  }
  place_macro -macro_name $name -orientation R0 \
    -location [list [snap $x $core_x $site_width] [snap $y $core_y $row_height]]
}
if {[dict size $placed] != 6} {
  error "[dict size $placed] macros placed, 6 expected"
}
