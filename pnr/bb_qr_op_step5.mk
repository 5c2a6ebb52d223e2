# hold settings of the last step
include $(dir $(DESIGN_CONFIG))bb_qr_op_last.mk

# Hold is repaired once more on the extracted routes, which keeps 10 ps in
# hand. With only the repair on global routes, the detailed routes left one
# end of a gain correction 2.8 ps short of hold at BC.
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))repair_hold_routed.tcl
