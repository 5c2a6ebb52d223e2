rtl/bb_pkg.sv
rtl/bb_ram_1r1w.sv
rtl/bb_output.sv
-f rtl/macros/bb_macros.f
dv/back/bb_output_tb.sv
