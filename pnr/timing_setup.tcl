# Timing settings of every layout step, sourced by the flow as PLATFORM_TCL

source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# The constraints time reset assertion through the clear and preset arcs.
# That setting is a variable of the timer, not a constraint, so the SDC that
# each step writes for the next one drops it.
set sta_preset_clear_arcs_enabled 1
