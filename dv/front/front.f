rtl/bb_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/bb_ram_1p.sv
rtl/bb_axis_slice.sv
rtl/bb_desc_queue.sv
rtl/bb_ingest_chan.sv
rtl/bb_ingest_data.sv
rtl/bb_ingest.sv
rtl/bb_chan_mem.sv
rtl/bb_rotation_stream.sv
rtl/bb_rotation_side.sv
rtl/bb_rotation.sv
dv/front/bb_front_tb_pkg.sv
dv/front/bb_front_qr_stub.sv
dv/front/bb_front_tb.sv
