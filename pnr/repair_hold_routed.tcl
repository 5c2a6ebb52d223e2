# Hold repair on the extracted wires of the routed unit

# Hold buffers go in on estimated wires, and the detailed routes of data and
# clock take some of that slack back (up to 8 ps at the macro pins of the
# full channel memory). The repaired nets are routed again after this
# timing, so the repair keeps 10 ps in hand for their new wires.
set hold_margin 10
set buffer_percent 80
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}

set block [ord::get_db_block]
set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
define_process_corner -ext_model_index 0 X

# parasitics of the routes
proc extract_routes {spef} {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
  set holds {}
  foreach corner {WC BC} {
    lappend holds [format "%s %.1f" $corner [sta::time_sta_ui [sta::worst_slack_scene [sta::find_scene $corner] min]]]
  }
  puts "routed hold repair: hold [join $holds {, }] ps, slew [sta::max_slew_violation_count],\
    capacitance [sta::max_capacitance_violation_count] on the extracted routes"
}

proc limits_met {} {
  expr {[sta::max_slew_violation_count] == 0 && [sta::max_capacitance_violation_count] == 0}
}

proc cell_states {block} {
  set states [dict create]
  foreach inst [$block getInsts] {
    dict set states [$inst getName] [list [$inst getLocation] [[$inst getMaster] getName] [$inst getOrient]]
  }
  return $states
}

# Every net on a cell that is new, moved or resized loses its wires, so that
# the router lays them again on the new pins. The router's DRC report is
# written again for the final routes.
proc route_changed {block before} {
  set touched [dict create]
  set cells 0
  foreach inst [$block getInsts] {
    set name [$inst getName]
    set now [list [$inst getLocation] [[$inst getMaster] getName] [$inst getOrient]]
    if {[dict exists $before $name] && [dict get $before $name] eq $now} {
      continue
    }
    incr cells
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net ne "NULL" && [$net getSigType] ni {POWER GROUND}} {
        dict set touched [$net getName] $net
      }
    }
  }
  dict for {name net} $touched {
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
    }
  }
  puts "routed hold repair: $cells cells new or changed, [dict size $touched] nets to route again"
  if {[dict size $touched] > 0} {
    detailed_route {*}$::all_args
  }
}

# The routes of the first repair took the full channel memory's hold at BC
# from 10 ps down to about 2 ps, so the repair runs a second time on the
# wires of the first, which changes a few hundred cells.
for {set round 1} {$round <= 2} {incr round} {
  extract_routes $spef
  set before [cell_states $block]
  global_route -start_incremental
  if {[catch {repair_timing -hold -hold_margin $hold_margin -max_buffer_percent $buffer_percent} message]} {
    puts "routed hold repair stopped: $message"
  }
  detailed_placement
  global_route -end_incremental

  # The new nets had no wires when the repair chose its cells, and the
  # weakest hold buffers then missed the slew limit at WC on their wires to
  # the macro pins. Slew and capacitance are repaired on the global routes.
  estimate_parasitics -global_routing
  global_route -start_incremental
  repair_design
  detailed_placement
  global_route -end_incremental
  route_changed $block $before
}

# A detailed route can still come out longer than its global route, which
# left two pins of the full channel memory up to 28 ps over the slew limit.
# Such nets are repaired on their extracted wires and routed again.
extract_routes $spef
if {![limits_met]} {
  set before [cell_states $block]
  global_route -start_incremental
  repair_design
  detailed_placement
  global_route -end_incremental
  route_changed $block $before
  extract_routes $spef
}
check_placement -verbose
