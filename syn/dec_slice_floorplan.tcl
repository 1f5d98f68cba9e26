# The lane slice's register files stand in columns that face standard-cell regions. Each region
# has a column on either side with its pin edge turned toward it: the outer columns are mirrored
# (MY) to face inward, and the inner ones stand back to back. Every memory is split between the
# regions in order of its macros' bit columns, so that each region holds the memories of one
# group of lanes. Masters and instances are read from the netlist, so a memory that packs into
# fewer macros needs no change here.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $micron}]
set core_y [expr {double([$core yMin]) / $micron}]
set core_width [expr {double([$core dx]) / $micron}]
set core_height [expr {double([$core dy]) / $micron}]
set site_width 0.054
set row_height 0.27
set regions 2
set stack_gap [expr {8 * $row_height}]
set back_gap 1.08
set bottom_margin 4.32
set min_region 30.0

proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

# macros by memory, in order of bit column and then row
set memories [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  set memory [regsub {\.?g_macros\..*$} $name {}]
  set column 0
  set row 0
  regexp {g_columns\\?\[(\d+)\\?\]} $name -> column
  regexp {g_rows\\?\[(\d+)\\?\]} $name -> row
  dict lappend memories $memory [list $column $row $name \
    [expr {double([$master getWidth]) / $micron}] [expr {double([$master getHeight]) / $micron}]]
}

# Each memory is cut into equal parts in order, one part a region. Where the macros do not
# divide evenly, the larger parts go to the regions with the least macro height so far.
set shares [lrepeat $regions {}]
set loads [lrepeat $regions 0.0]
# memories of the tallest macros first, so that the short ones even out the columns at the end
set ranked {}
foreach memory [lsort -dictionary [dict keys $memories]] {
  lappend ranked [list $memory [lindex [dict get $memories $memory] 0 4]]
}
foreach entry [lsort -real -decreasing -index 1 $ranked] {
  set memory [lindex $entry 0]
  set macros [lsort -integer -index 1 [dict get $memories $memory]]
  set macros [lsort -integer -index 0 $macros]
  set count [llength $macros]
  set order {}
  for {set region 0} {$region < $regions} {incr region} {
    lappend order [list $region [lindex $loads $region]]
  }
  set larger {}
  foreach entry [lrange [lsort -real -index 1 $order] 0 [expr {$count % $regions - 1}]] {
    lappend larger [lindex $entry 0]
  }
  set first 0
  for {set region 0} {$region < $regions} {incr region} {
    set size [expr {$count / $regions + ($region in $larger ? 1 : 0)}]
    foreach macro [lrange $macros $first [expr {$first + $size - 1}]] {
      lset shares $region [concat [lindex $shares $region] [list $macro]]
      lset loads $region [expr {[lindex $loads $region] + [lindex $macro 4]}]
    }
    incr first $size
  }
}

# Within a region each macro goes to the shorter of its two columns, so the rows of one bit
# column face each other across the region.
set columns {}
set max_width 0.0
set max_height 0.0
foreach share $shares {
  set stacks [list {} {}]
  set heights [list 0.0 0.0]
  foreach macro $share {
    set side [expr {[lindex $heights 1] < [lindex $heights 0] ? 1 : 0}]
    lset stacks $side [concat [lindex $stacks $side] [list $macro]]
    lset heights $side [expr {[lindex $heights $side] + [lindex $macro 4] + $stack_gap}]
  }
  foreach stack $stacks height $heights {
    lappend columns $stack
    set max_height [expr {max($max_height, $height - $stack_gap)}]
    foreach macro $stack {
      set max_width [expr {max($max_width, [lindex $macro 3])}]
    }
  }
}
if {$max_height > $core_height - $bottom_margin} {
  error "macro columns of $max_height um do not fit in a core of $core_height um"
}

# Columns are as wide as their widest macro, with the pin edges in line. The regions share
# what is left of the core width.
set region_width [expr {($core_width - 2 * $regions * $max_width - ($regions - 1) * $back_gap) \
  / $regions}]
if {$region_width < $min_region} {
  error "$regions regions of $region_width um are too narrow"
}

# columns hang from a common top, so the memories placed first lie nearest the ports
set top [expr {$core_y + $bottom_margin + $max_height}]
set x $core_x
set index 0
foreach stack $columns {
  if {$index % 2 == 0} {
    set orient MY
    set pin_x [expr {$x + $max_width}]
    set next_x $pin_x
  } else {
    set orient R0
    set pin_x [expr {$x + $region_width}]
    set next_x [expr {$pin_x + $max_width + $back_gap}]
  }
  set y $top
  foreach macro $stack {
    lassign $macro column row name width height
    set y [expr {$y - $height}]
    set left [expr {$orient eq "MY" ? $pin_x - $width : $pin_x}]
    place_macro -macro_name $name -orientation $orient \
      -location [list [snap $left $core_x $site_width] [snap $y $core_y $row_height]]
    set y [expr {$y - $stack_gap}]
  }
  set x $next_x
  incr index
}
puts "placed [llength $columns] macro columns, regions of [format %.1f $region_width] um,\
  columns up to [format %.1f $max_height] um"
