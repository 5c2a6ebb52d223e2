`verilator_config
// Keep the parts of the K-best level out of line. Inlined into the level,
// their wide one-hot selects are expanded once more for every instance.
no_inline -module "bb_kbest_expand"
no_inline -module "bb_kbest_rank"
no_inline -module "bb_kbest_merge"
no_inline -module "bb_kbest_update"
// The output bench deposits two counts by a force and an immediate release,
// which Verilator takes for a second driver of the registers.
lint_off -rule MULTIDRIVEN -file "*rtl/bb_output.sv" -match "*'symbol_drops'"
lint_off -rule MULTIDRIVEN -file "*rtl/bb_output.sv" -match "*'marker'"
