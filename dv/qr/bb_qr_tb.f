-f dv/qr/bb_qr_rtl.f
dv/qr/bb_qr_tb.sv
