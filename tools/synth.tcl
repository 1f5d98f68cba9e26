lassign $argv top file_list sdc out_dir platform_dir threads
if {$threads eq ""} {
  set threads 4
}
set block_files [lrange $argv 6 end]
set block_libs [lsearch -all -inline -glob $block_files *.lib]
set block_lefs [lsearch -all -inline -glob $block_files *.lef]
set lib_dir $platform_dir/lib/NLDM

# slow corner cells first, since the first library sets the units
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
set macro_libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
read_liberty {*}$cell_libs {*}$macro_libs {*}$block_libs

read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}[lsort [glob $platform_dir/lef/fakeram*.lef $platform_dir/lef/fakeregfile*.lef]]
if {$block_lefs ne {}} {
  read_lef {*}$block_lefs
}
flow_source $platform_dir/setRC.tcl

# the platform's own exclusions, so that the layout takes the netlist as it is
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs i_rst_n

set sources {}
set list_channel [open $file_list]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_channel
# leaf blocks stay instances, timed by their slow models
set block_names [lmap lef $block_lefs {file rootname [file tail $lef]}]
set box_options {}
foreach name $block_names {
  lappend box_options -blackbox $name
}
# a unit laid out below its full size gets the parameters of that size
set parameter_options {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend parameter_options -parameter $parameter
  }
}
read_rtl -top $top -ignore_assertions {*}$box_options {*}$parameter_options {*}$sources

read_sdc $sdc
synthesize -stages $out_dir/stages

write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 20 -digits 1 > $out_dir/timing.rpt
report_checks -path_count 500 -format end -digits 1 > $out_dir/endpoints.rpt

set area 0
set results_channel [open $out_dir/results.rpt]
regexp -line {^area (\S+)$} [read $results_channel] -> area
close $results_channel

set macros 0
set blocks 0
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  if {[string match fake* $ref]} {
    incr macros
  } elseif {$ref in $block_names} {
    incr blocks
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
if {$parameter_options ne {}} {
  puts $summary "parameters [join $::env(SYNTH_PARAMETERS) { }]"
}
puts $summary "cells [llength [get_cells *]]"
puts $summary "macros $macros"
puts $summary "blocks $blocks"
puts $summary "registers [llength [all_registers -cells]]"
puts $summary "area $area"
puts $summary "slack_ideal_clock [format %.1f [worst_slack -max]]"
close $summary

report_checks -from [get_ports i_rst_n] -digits 1 > $out_dir/reset.rpt
