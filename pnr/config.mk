# Layout of one unit on ASAP7 at 480 MHz
export PLATFORM    = asap7
export DESIGN_NAME ?= bb_timebase
export DESIGN_NICKNAME = $(DESIGN_NAME)

# netlist and constraints; make pnr sets DESIGN_NAME, PNR_UNIT_DIR and
# CORE_UTILIZATION for each unit of pnr/units.txt
export SDC_FILE            = $(PNR_UNIT_DIR)/$(DESIGN_NAME).sdc
export SYNTH_NETLIST_FILES = $(PNR_UNIT_DIR)/$(DESIGN_NAME).v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)

# corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory macros
# The platform's power grid connects each macro's M4 rails to M5 straps
# inside the 2 um halo, which matches the halo set here.
MACRO_NAMES = fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 \
              fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Timing settings that the constraints need at every step. The platform's
# config, read after this file, sets its own, which timing_setup.tcl sources.
override export PLATFORM_TCL = $(dir $(DESIGN_CONFIG))timing_setup.tcl

# hold repair
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))repair_hold.tcl

# floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export CORE_MARGIN      ?= 2

# settings of one unit, where it has any
-include $(dir $(DESIGN_CONFIG))$(DESIGN_NAME).mk

# Most ports of the channel memory face a register or a macro pin, and the
# full size has about 5,500 registers among 144 macros under a deep clock
# tree, so the port paths need up to a few hundred ps of hold buffers each.
# The cells are spread more thinly so that these buffers find room beside
# their registers, and the hold budget is the largest the repair takes.
ifneq ($(filter bb_chan_mem bb_chan_mem_reduced,$(DESIGN_NAME)),)
export PLACE_DENSITY       = 0.35
export HOLD_BUFFER_PERCENT = 100
endif

# With the 1,384-bit row the detailed routes of the reduced channel memory
# took up to 6 ps of hold back from the repair on global routes, so that
# repair keeps 10 ps in hand.
ifeq ($(DESIGN_NAME),bb_chan_mem_reduced)
export HOLD_SLACK_MARGIN = 10
endif

# The full channel memory's tree reaches its registers about 0.3 ns later at
# WC than at BC, so it is laid out with a timing mode for each corner
# (pnr/corner_modes.tcl). The flow's own repair after the clock tree then runs
# in pnr/repair_hold.tcl, once both modes have the propagated clock. The
# flow's metrics reports are left out, because their power report names no
# corner, which fails with two scenes. Hold, slew and capacitance are
# repaired again on the extracted routes, where the macro pins had lost a few
# ps of hold and a few hold buffers had gone over the slew limit.
ifeq ($(DESIGN_NAME),bb_chan_mem)
export CORNERS                =
export LAYER_PARASITICS_FILE  = $(dir $(DESIGN_CONFIG))corner_modes.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export SKIP_REPORT_METRICS    = 1
export POST_DETAIL_ROUTE_TCL  = $(dir $(DESIGN_CONFIG))repair_hold_routed.tcl
endif
