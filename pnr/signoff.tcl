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

# One mode for each corner, each with its own copy of the constraints, so
# that the virtual port clock takes the latency of the tree at that corner.
# In the top a port faces registers of the same tree at the same corner, and
# one latency for both corners would read the ports worse by up to the
# difference between the trees at WC and BC.
set libs {}
foreach corner {WC BC} {
  foreach lib [dict get $vars ${corner}_LIB_FILES] {
    if {$lib ni $libs} {
      lappend libs $lib
      read_liberty $lib
    }
  }
}
read_def $results/6_final.def
set_mode WC
foreach corner {WC BC} {
  read_sdc -mode $corner $results/6_final.sdc
}
source [dict get $vars SET_RC_TCL]
read_spef -name final $results/6_final.spef
foreach corner {WC BC} {
  define_scene $corner -mode $corner -liberty [dict get $vars ${corner}_LIB_FILES] -spef final
}

# The virtual port clock takes the tree's latency in each mode. During
# layout it has one latency that spans both corners. The command is the
# router's own, so the build names the script that holds it.
foreach corner {WC BC} {
  set_mode $corner
  set_propagated_clock [get_clocks clk]
  source $::env(PNR_PORT_CLOCKS_TCL)
}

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
puts $report "limits slew [sta::max_slew_violation_count] capacitance [sta::max_capacitance_violation_count]"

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
