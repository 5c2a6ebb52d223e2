`verilator_config
// The package serves every build and the testbenches, so one build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/bb_pkg.sv"
// Keep the parts of the K-best level out of line, as the simulation builds
// do, so that lint writes their C++ for the module and not for every
// instance (product build 712 MB instead of 1,079 MB, 189 s of CPU instead
// of 205 s). Lint without any inlining reports a false SYNCASYNCNET on the
// reset synchronizer.
no_inline -module "bb_kbest_expand"
no_inline -module "bb_kbest_rank"
no_inline -module "bb_kbest_merge"
no_inline -module "bb_kbest_update"
