rtl/bb_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/bb_ram_1p.sv
rtl/bb_survivor_mem.sv
rtl/bb_llr_unit.sv
rtl/bb_lane.sv
dv/lane_units/bb_lane_engine_stub.sv
dv/lane_units/bb_lane_units_tb.sv
