# Output unit: fixed places for the skid-buffer macros
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))bb_output_macros.tcl
