`verilator_config
// The shared package serves every unit; most of its constants are unused here.
lint_off -rule UNUSEDPARAM -file "*rtl/bb_pkg.sv"
// Assertions use the reset in disable iff while the design uses it asynchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/bb_qr*.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/bb_cordic_*.sv"
