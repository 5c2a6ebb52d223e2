# Timing of a routed unit at each corner, from the flow's final DEF and SPEF
set results $::env(PNR_RESULTS)
set report  [open $::env(PNR_REPORT) w]

# flow variables, one "NAME: value" line each
set vars [dict create]
set file [open $::env(PNR_VARS)]
foreach line [split [read $file] "\n"] {
  if {[regexp {^([A-Z_]+): (.*)$} $line -> name value]} {
    dict set vars $name $value
  }
}
close $file

read_lef [dict get $vars TECH_LEF]
read_lef [dict get $vars SC_LEF]
foreach lef [dict get $vars ADDITIONAL_LEFS] {
  read_lef $lef
}
define_corners WC BC
foreach corner {WC BC} {
  foreach lib [dict get $vars ${corner}_LIB_FILES] {
    read_liberty -corner $corner $lib
  }
}
read_def $results/6_final.def
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
source [dict get $vars SET_RC_TCL]
read_spef $results/6_final.spef

# The virtual port clock takes the tree's latency, as during layout. The
# command is the router's own, so the build names the script that holds it.
source $::env(PNR_PORT_CLOCKS_TCL)

# routing: every net with two or more pins has wires
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# setup at the slow corner, hold at the fast one, and each the other way
foreach {corner delay} {WC max BC min WC min BC max} {
  set scene [sta::find_scene $corner]
  set wns [sta::time_sta_ui [sta::worst_slack_scene $scene $delay]]
  set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $delay]]
  puts $report [format "slack %s %s wns %.1f tns %.1f" $corner $delay $wns $tns]
}

foreach {corner delay} {WC max BC min} {
  report_checks -corner $corner -path_delay $delay -format full_clock_expanded
  report_checks -corner $corner -path_delay $delay -group_path_count 10 -format end
}
report_check_types -max_slew -max_capacitance -violators

set design_area [sta::format_area [rsz::design_area] 0]
puts $report "area $design_area"
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ni {CORE_WELLTAP ENDCAP}} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "end"
close $report
