rtl/bb_pkg.sv
rtl/bb_kbest_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/bb_ram_1p.sv
rtl/bb_kbest_rank.sv
rtl/bb_kbest_merge.sv
rtl/bb_kbest_update.sv
rtl/bb_kbest_expand.sv
rtl/bb_kbest_level.sv
rtl/bb_kbest_engine.sv
rtl/bb_survivor_mem.sv
rtl/bb_llr_unit.sv
rtl/bb_lane.sv
dv/lane_units/bb_lane_smoke_tb.sv
