# Hold repair after the clock tree, with a larger buffer budget

# The 50 ps clock uncertainty holds at the fast corner too, so the wide
# register-to-register pipelines need more hold buffers than the flow's
# default budget of 20 % of the instances. A unit can set another budget, up
# to 100 %, in HOLD_BUFFER_PERCENT.
#
# A repair that runs out of buffers is reported and the flow goes on, so
# that the routed unit is timed and the report check fails on what is left.
set buffer_percent 80
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}

# a budget the repair would refuse stops the run here instead of passing by
if {![string is integer -strict $buffer_percent] || $buffer_percent < 0 || $buffer_percent > 100} {
  error "HOLD_BUFFER_PERCENT must be an integer from 0 to 100, not $buffer_percent"
}

# With a mode for each corner (pnr/corner_modes.tcl) the flow has set the
# clock as propagated in the mode of its commands only, so the other mode
# gets it here. Such a unit skips the flow's own repair after the tree, which
# would have run with the BC clock still ideal, and makes it here instead.
if {[llength [get_modes]] > 1} {
  foreach corner {BC WC} {
    set_mode $corner
    set_propagated_clock [get_clocks clk]
  }
  estimate_parasitics -placement
  if {$::env(SKIP_CTS_REPAIR_TIMING)} {
    repair_timing_helper
    detailed_placement
  }
}

# A unit can ask for hold slack in hand (HOLD_SLACK_MARGIN, in ps), which the
# flow's repair after global routing takes as well.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

if {[catch {repair_timing -hold -hold_margin $hold_margin -max_buffer_percent $buffer_percent} message]} {
  puts "hold repair stopped: $message"
}
detailed_placement
check_placement -verbose
