rtl/bb_pkg.sv
rtl/bb_timebase.sv
rtl/bb_regs.sv
dv/back/bb_regs_tb.sv
