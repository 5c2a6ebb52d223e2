+incdir+dv/tb
+incdir+dv/model
dv/tb/bb_tb_pkg.sv
dv/tb/bb_tb_source.sv
dv/tb/bb_tb.sv
dv/tb/bb_tb_reduced.sv
dv/formal/bb_top_props.sv
dv/formal/bb_bank_props.sv
dv/formal/bb_queue_props.sv
dv/formal/bb_qr_props.sv
dv/formal/bb_fill_props.sv
dv/formal/bb_props_bind.sv
dv/formal/bb_fill_bind.sv
dv/formal/bb_cordic_range_pkg.sv
dv/formal/bb_sort_range_props.sv
dv/formal/bb_step_range_props.sv
dv/formal/bb_vec_range_props.sv
dv/formal/bb_gain_range_props.sv
dv/formal/bb_rot_range_props.sv
dv/formal/bb_cordic_range_bind.sv
