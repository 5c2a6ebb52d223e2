rtl/bb_pkg.sv
rtl/bb_ram_1p.sv
rtl/bb_ram_1r1w.sv
-f rtl/macros/bb_macros.f
dv/ram/bb_ram_tb.sv
