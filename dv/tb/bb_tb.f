+incdir+dv/tb
+incdir+dv/model
dv/tb/bb_tb_pkg.sv
dv/tb/bb_tb_source.sv
dv/tb/bb_tb.sv
dv/tb/bb_tb_reduced.sv
