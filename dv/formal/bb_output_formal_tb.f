-f rtl/macros/bb_macros.f
rtl/bb_pkg.sv
rtl/bb_ram_1r1w.sv
rtl/bb_output.sv
dv/formal/bb_output_formal.sv
dv/formal/bb_output_formal_tb.sv
