+incdir+dv/model
rtl/bb_pkg.sv
rtl/bb_qr_pkg.sv
-y rtl
-y rtl/macros
+libext+.sv
dv/lane/bb_stim_pkg.sv
dv/qr_exact/bb_qr_exact_tb.sv
