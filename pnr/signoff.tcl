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

# The constraints time reset assertion through the clear arcs, a setting of
# the timer that the final SDC does not hold (see pnr/timing_setup.tcl).
set sta_preset_clear_arcs_enabled 1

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
# Paths from the reset port by the check at their end: recovery and removal
# where it clears registers, setup and hold where it is data, and outputs.
# A unit with rst_n and no recovery or removal check has its reset untimed.
set reset [get_ports -quiet rst_n]
if {[llength $reset] == 0} {
  puts $report "reset none"
}
foreach {corner delay} {WC max BC min} {
  if {[llength $reset] == 0} {
    break
  }
  set loads [llength [get_pins -quiet -of_objects [get_nets -of_objects $reset]]]
  set counts [dict create async 0 data 0 output 0]
  set worst none
  foreach end [find_timing_paths -from $reset -corner $corner -path_delay $delay \
                 -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    if {[$end is_output_delay]} {
      dict incr counts output
    } elseif {[$end check_role] in {recovery removal}} {
      dict incr counts async
    } else {
      dict incr counts data
    }
    set slack [sta::time_sta_ui [$end slack]]
    if {$worst eq "none" || $slack < $worst} {
      set worst [format %.1f $slack]
    }
  }
  puts $report "reset $corner $delay loads $loads async [dict get $counts async]\
    data [dict get $counts data] output [dict get $counts output] wns $worst"
}

# The block's outputs that reset lowers at once (PNR_RESET_OUTPUTS), each of
# them that the unit has, with its worst slack from rst_n or none.
if {![info exists ::env(PNR_RESET_OUTPUTS)]} {
  error "signoff.tcl: PNR_RESET_OUTPUTS must name the outputs that reset lowers"
}
set lowered {}
foreach name $::env(PNR_RESET_OUTPUTS) {
  if {[llength [get_ports -quiet $name]]} {
    lappend lowered $name
  }
}
foreach {corner delay} {WC max BC min} {
  puts $report "lowered_ports $corner $delay [llength $lowered]"
  foreach name $lowered {
    set port [get_ports $name]
    set slack none
    if {[llength $reset]} {
      set path [find_timing_paths -from $reset -to $port -corner $corner -path_delay $delay]
      if {[llength $path]} {
        set slack [format %.1f [sta::time_sta_ui [[lindex $path 0] slack]]]
      }
    }
    puts $report "lowered $corner $delay $name $slack"
  }
}

# Drive and load of the ports, as the final constraints set them. A port
# that has none is timed with a zero slew or no load.
set constrained [dict create set_driving_cell {} set_input_transition {} set_load {}]
set file [open $results/6_final.sdc]
foreach command [split [string map {"\\\n" " "} [read $file]] "\n"] {
  if {[regexp {^(set_driving_cell|set_input_transition|set_load) } $command -> name]} {
    foreach {- ports} [regexp -all -inline {get_ports \{([^\}]*)\}} $command] {
      foreach port $ports {
        dict set constrained $name $port 1
      }
    }
  }
}
close $file
set undriven 0
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {![dict exists $constrained set_driving_cell $name] && ![dict exists $constrained set_input_transition $name]} {
    incr undriven
  }
}
set unloaded 0
foreach port [all_outputs] {
  if {![dict exists $constrained set_load [get_full_name $port]]} {
    incr unloaded
  }
}
puts $report "drive inputs [llength [all_inputs -no_clocks]] without $undriven"
puts $report "load outputs [llength [all_outputs]] without $unloaded"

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
