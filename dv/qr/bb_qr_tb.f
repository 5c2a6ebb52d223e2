-f dv/qr/bb_qr_rtl.f
dv/qr/bb_qr_tb.sv
dv/formal/bb_qr_props.sv
dv/formal/bb_qr_bind.sv
dv/formal/bb_cordic_vec_props.sv
dv/formal/bb_cordic_vec_bind.sv
dv/formal/bb_cordic_range_pkg.sv
dv/formal/bb_sort_range_props.sv
dv/formal/bb_step_range_props.sv
dv/formal/bb_vec_range_props.sv
dv/formal/bb_gain_range_props.sv
dv/formal/bb_rot_range_props.sv
dv/formal/bb_cordic_range_bind.sv
