+incdir+dv/model
rtl/bb_pkg.sv
rtl/bb_kbest_pkg.sv
rtl/bb_kbest_level_product.sv
-y rtl
-y rtl/macros
+libext+.sv
dv/lane/bb_stim_pkg.sv
dv/lane/bb_lane_tb.sv
