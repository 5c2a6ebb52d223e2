rtl/bb_pkg.sv
rtl/bb_rotation_stream.sv
rtl/bb_rotation_side.sv
rtl/bb_rotation.sv
dv/front/bb_front_tb_pkg.sv
dv/front/bb_rotation_tb.sv
