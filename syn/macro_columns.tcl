# The decoder core has 291 small register-file macros of two sizes, too many for the macro placer
# to finish in time, so they are stacked here in full-height columns, one size to a column and in
# order of name, which keeps the macros of one memory together. Every macro is in R0 with its pins
# on the left, facing a channel of standard cells as wide as the core allows. Macros in a column
# are 2.16 um apart, less than the two row halos, so no row is left between them without a strap.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $micron}]
set core_y [expr {double([$core yMin]) / $micron}]
set core_width [expr {double([$core dx]) / $micron}]
set core_height [expr {double([$core dy]) / $micron}]
set site_width 0.054
set row_height 0.27
set gap [expr {8 * $row_height}]
set min_channel 12.0
set margin 6.0

# macros by master
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend groups [$master getName] [$inst getName]
  }
}

# columns, largest macros first
set sizes {}
dict for {name instances} $groups {
  set master [[ord::get_db] findMaster $name]
  set width [expr {double([$master getWidth]) / $micron}]
  set height [expr {double([$master getHeight]) / $micron}]
  lappend sizes [list $name $width $height [expr {$width * $height}]]
}
set columns {}
set used_width 0.0
foreach size [lsort -real -decreasing -index 3 $sizes] {
  lassign $size name width height
  set instances [lsort -dictionary [dict get $groups $name]]
  set per_column [expr {int(($core_height - 2 * $margin + $gap) / ($height + $gap))}]
  set count [expr {int(ceil(double([llength $instances]) / $per_column))}]
  set per_column [expr {int(ceil(double([llength $instances]) / $count))}]
  for {set first 0} {$first < [llength $instances]} {incr first $per_column} {
    set last [expr {$first + $per_column - 1}]
    lappend columns [list $width $height [lrange $instances $first $last]]
    set used_width [expr {$used_width + $width}]
  }
}

# a channel on the left of every column and one more on the right
set channel [expr {($core_width - $used_width) / ([llength $columns] + 1)}]
if {$channel < $min_channel} {
  error "[llength $columns] macro columns leave channels of $channel um"
}

set x [expr {$core_x + $channel}]
foreach column $columns {
  lassign $column width height instances
  set column_height [expr {[llength $instances] * ($height + $gap) - $gap}]
  set y [expr {$core_y + ($core_height - $column_height) / 2}]
  set x_snapped [expr {$core_x + round(($x - $core_x) / $site_width) * $site_width}]
  foreach name $instances {
    set y_snapped [expr {$core_y + round(($y - $core_y) / $row_height) * $row_height}]
    place_macro -macro_name $name -location [list $x_snapped $y_snapped] -orientation R0
    set y [expr {$y + $height + $gap}]
  }
  set x [expr {$x + $width + $channel}]
}
puts "placed [llength $columns] macro columns with channels of [format %.1f $channel] um"
