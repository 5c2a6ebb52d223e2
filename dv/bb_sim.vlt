`verilator_config
// Keep the parts of the K-best level out of line. Inlined into the level,
// their wide one-hot selects are expanded once more for every instance.
no_inline -module "bb_kbest_expand"
no_inline -module "bb_kbest_rank"
no_inline -module "bb_kbest_merge"
no_inline -module "bb_kbest_update"
