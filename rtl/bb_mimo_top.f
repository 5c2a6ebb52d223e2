rtl/bb_pkg.sv
rtl/bb_qr_pkg.sv
rtl/bb_kbest_pkg.sv
rtl/bb_reset_sync.sv
rtl/bb_ram_1p.sv
rtl/bb_ram_1r1w.sv
rtl/bb_regs.sv
rtl/bb_timebase.sv
rtl/bb_axis_slice.sv
rtl/bb_desc_queue.sv
rtl/bb_ingest_chan.sv
rtl/bb_ingest_data.sv
rtl/bb_ingest.sv
rtl/bb_cordic_gain.sv
rtl/bb_cordic_vec.sv
rtl/bb_cordic_rot.sv
rtl/bb_qr_delay.sv
rtl/bb_qr_scale.sv
rtl/bb_qr_sort.sv
rtl/bb_qr_op.sv
rtl/bb_qr_row.sv
rtl/bb_qr.sv
rtl/bb_chan_mem.sv
rtl/bb_rotation_stream.sv
rtl/bb_rotation_side.sv
rtl/bb_rotation.sv
rtl/bb_kbest_expand.sv
rtl/bb_kbest_rank.sv
rtl/bb_kbest_merge.sv
rtl/bb_kbest_update.sv
rtl/bb_kbest_level.sv
rtl/bb_kbest_level_product.sv
rtl/bb_kbest_engine.sv
rtl/bb_survivor_mem.sv
rtl/bb_llr_unit.sv
rtl/bb_lane.sv
rtl/bb_output.sv
rtl/bb_mimo_top.sv
rtl/bb_mimo_top_reduced.sv
