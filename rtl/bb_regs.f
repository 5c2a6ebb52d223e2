rtl/bb_pkg.sv
rtl/bb_regs.sv
