`verilator_config
// The package serves every build and the testbenches, so one build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/bb_pkg.sv"
