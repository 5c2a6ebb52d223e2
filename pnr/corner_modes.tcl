# Layer values of the platform, then a timing mode for each corner

# The flow reads this file in place of the platform's setRC.tcl, right after
# load_design has read the constraints.
source $::env(SET_RC_TCL)

if {![info exists sdc_file]} {
  error "corner_modes.tcl: no constraints file, the file must be read by load_design"
}
set corner_sdc $::env(RESULTS_DIR)/$sdc_file

# libraries of BC, which the flow does not read without CORNERS
foreach lib $::env(BC_LIB_FILES) {
  if {$lib ni $::env(LIB_FILES)} {
    read_liberty $lib
  }
}

# In one mode the virtual port clock has one latency that spans the tree's
# arrivals at both corners, so hold repair at BC pads the outputs against
# the WC arrival and setup repair at WC times them against the BC arrival.
# A mode of its own gives each corner its own latency, as in the final
# timing of pnr/signoff.tcl.
set_mode WC
foreach corner {WC BC} {
  read_sdc -mode $corner $corner_sdc
}
foreach corner {WC BC} {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

# port clock in each mode; WC stays the mode of the flow's commands
foreach corner {BC WC} {
  set_mode $corner
  source $::env(PNR_PORT_CLOCKS_TCL)
}
