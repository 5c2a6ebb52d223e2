rtl/bb_pkg.sv
rtl/bb_qr_pkg.sv
rtl/bb_qr_delay.sv
rtl/bb_cordic_gain.sv
rtl/bb_cordic_rot.sv
rtl/bb_cordic_vec.sv
rtl/bb_qr_scale.sv
rtl/bb_qr_sort.sv
rtl/bb_qr_op.sv
rtl/bb_qr_row.sv
rtl/bb_qr.sv
