rtl/bb_pkg.sv
rtl/bb_kbest_pkg.sv
rtl/bb_kbest_expand.sv
rtl/bb_kbest_rank.sv
rtl/bb_kbest_merge.sv
rtl/bb_kbest_update.sv
rtl/bb_kbest_level.sv
rtl/bb_kbest_level_product.sv
rtl/bb_kbest_engine.sv
dv/kbest/bb_kbest_engine_tb.sv
