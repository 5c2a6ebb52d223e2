rtl/bb_pkg.sv
rtl/bb_axis_slice.sv
rtl/bb_desc_queue.sv
rtl/bb_ingest_chan.sv
rtl/bb_ingest_data.sv
rtl/bb_ingest.sv
