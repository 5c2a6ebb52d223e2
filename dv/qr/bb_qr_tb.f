-f dv/qr/bb_qr_rtl.f
dv/qr/bb_qr_tb.sv
dv/formal/bb_qr_props.sv
dv/formal/bb_qr_bind.sv
dv/formal/bb_cordic_vec_props.sv
dv/formal/bb_cordic_vec_bind.sv
