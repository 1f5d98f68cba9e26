# The soft buffer's repair after global routing. The flow's own repair (left out by
# SKIP_INCREMENTAL_REPAIR) buffers the nets that run into and over the slices for slew and length,
# and at the full size its buffers overfilled the routing. Here slews and loads are repaired only
# on the nets that come within the margin of a library limit, every other net being held by
# set_dont_touch for that repair, and timing is repaired on the parasitics of the global routes.
# The moved cells are routed again.
set limit_margin 20
# The last repair keeps 30% in hand, because the extracted wires of the final layout slow the
# edges at the inputs of the buffers that the timing repair adds beyond the global routes' estimate.
set final_margin 30

# nets whose driver or load pins come within the margin of their slew or capacitance limit
proc nets_near_limits {margin} {
  set nets [dict create]
  set unknown 0
  foreach corner {WC BC} {
    set file $::env(REPORTS_DIR)/5_1_grt_limits_[string tolower $corner].rpt
    report_check_types -scenes $corner -max_slew -max_capacitance -max_count 1000000 -digits 2 \
      > $file
    set channel [open $file]
    set lines [split [read $channel] \n]
    close $channel
    foreach line $lines {
      if {![regexp {^(\S+)\s+([-0-9.]+)\s+([-0-9.]+)\s+[-0-9.]+ \((MET|VIOLATED)\)$} $line -> \
          name limit value]} {
        continue
      }
      if {$value <= $limit * (100 - $margin) / 100.0} {
        continue
      }
      set pin [get_pins -quiet $name]
      if {$pin eq ""} {
        set pin [get_ports -quiet $name]
      }
      if {$pin eq ""} {
        incr unknown
        continue
      }
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne ""} {
        dict set nets [get_full_name $net] 1
      }
    }
  }
  if {$unknown > 0} {
    puts "WARNING: $unknown pins of the limit reports not found, their nets left out of the repair"
  }
  return [dict keys $nets]
}

proc repair_near_limits {margin} {
  set nets [nets_near_limits $margin]
  puts "slew and load repair on [llength $nets] nets within $margin% of a limit"
  if {[llength $nets] == 0} {
    return
  }
  set others [get_nets *]
  set_dont_touch $others
  unset_dont_touch [get_nets $nets]
  repair_design -slew_margin $margin -cap_margin $margin
  unset_dont_touch $others
}

# each repair is routed before the next one is timed, so that its new nets have wires
proc route_repairs {} {
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
}

estimate_parasitics -global_routing
repair_near_limits $limit_margin
route_repairs

repair_timing -setup_margin 20 -hold_margin 0 -repair_tns 100 -verbose
route_repairs

# timing repair can move a net back over the margin
repair_near_limits $final_margin
route_repairs
write_guides $::env(RESULTS_DIR)/route.guide
