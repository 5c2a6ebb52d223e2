rtl/bb_axis_slice.sv
dv/slice/bb_axis_slice_tb.sv
