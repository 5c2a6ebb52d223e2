rtl/bb_pkg.sv
dv/model/test/bb_model_layout_tb.sv
