# Rows of the sorted QR and the channel-memory banks they fill
[tasks]
qr_prove qr
qr_count qr
fill_prove

[options]
qr_prove: mode prove
qr_count: mode prove
qr_count: depth 2
fill_prove: mode prove
fill_prove: depth 2
timeout 1800

[engines]
qr_prove: abc pdr
# Bitwuzla closes the induction of qr_count in about a third of the CPU time
# that Yices takes.
qr_count: smtbmc bitwuzla
fill_prove: smtbmc yices

[script]
# The CORDIC cells reach only the working matrices cut below, so they are
# read as black boxes with free outputs, which no property sees.
qr: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module bb_cordic_rot --blackboxed-module bb_cordic_vec --top bb_qr_formal bb_pkg.sv bb_qr_pkg.sv bb_qr_delay.sv bb_cordic_gain.sv bb_cordic_vec.sv bb_cordic_rot.sv bb_qr_scale.sv bb_qr_sort.sv bb_qr_op.sv bb_qr_row.sv bb_qr.sv bb_qr_props.sv bb_qr_bind.sv bb_qr_formal.sv
qr: hierarchy -top bb_qr_formal
qr: cutpoint -blackbox

# datapath: scaled matrix, norms, working matrices and output row
qr: cutpoint w:u_qr.scale_a w:u_qr.scale_norm w:u_qr.step_data w:u_qr.row

# The latency and tags of every row are proved on the pipeline itself. The
# row counts by bank follow from them alone, so qr_count assumes them and
# leaves the QR's outputs free.
qr_prove: chformal -remove c:*a_window c:*a_occupancy_count c:*a_out_counted c:*a_occupancy_bound
qr_count: cutpoint w:u_qr.out_valid w:u_qr.out_rsp
qr_count: chformal -remove c:*a_out_addr
qr_count: chformal -assert2assume c:*a_out_valid c:*a_out_bank
qr: opt_clean
qr: prep -top bb_qr_formal

# The latency proof reads only the valid, bank and address bits of the wide
# side words in the steps' delay lines. Mapping the memories to flops and the
# cells to gates here lets opt_clean drop the rest before the model is written.
qr_prove: memory_map -formal
qr_prove: opt_clean
qr_prove: simplemap
qr_prove: opt_clean

# The QR's stages reach only its cut outputs, and the K-best levels,
# survivor memories and LLR units only the cut LLRs, so they are read as
# black boxes with free outputs, which no property sees.
fill_prove: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module bb_qr_scale --blackboxed-module bb_qr_sort --blackboxed-module bb_qr_op --blackboxed-module bb_qr_row --blackboxed-module bb_kbest_level --blackboxed-module bb_survivor_mem --blackboxed-module bb_llr_unit --top bb_mimo_formal fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bb_pkg.sv bb_qr_pkg.sv bb_kbest_pkg.sv bb_reset_sync.sv bb_ram_1p.sv bb_ram_1r1w.sv bb_regs.sv bb_timebase.sv bb_axis_slice.sv bb_desc_queue.sv bb_ingest_chan.sv bb_ingest_data.sv bb_ingest.sv bb_cordic_gain.sv bb_cordic_vec.sv bb_cordic_rot.sv bb_qr_delay.sv bb_qr_scale.sv bb_qr_sort.sv bb_qr_op.sv bb_qr_row.sv bb_qr.sv bb_chan_mem.sv bb_rotation_stream.sv bb_rotation_side.sv bb_rotation.sv bb_kbest_expand.sv bb_kbest_rank.sv bb_kbest_merge.sv bb_kbest_update.sv bb_kbest_level.sv bb_kbest_engine.sv bb_survivor_mem.sv bb_llr_unit.sv bb_lane.sv bb_output.sv bb_mimo_top.sv bb_mimo_top_reduced.sv bb_top_props.sv bb_bank_props.sv bb_queue_props.sv bb_qr_props.sv bb_fill_props.sv bb_props_bind.sv bb_fill_bind.sv bb_mimo_formal.sv
fill_prove: hierarchy -top bb_mimo_formal
fill_prove: cutpoint -blackbox

# The QR is replaced by what qr_prove and qr_count proved of it. Its outputs
# and ready are free, and u_qr_flight assumes that a row of a bank leaves
# only while the QR holds one of that bank, and that the QR never holds more
# rows than its latency. The rest of the datapath and the register block are
# cut as in bank_prove of bb_mimo.sby, whose bank properties are assumed
# here, so the helpers of bb_fill_props are inductive at depth 2.
fill_prove: cutpoint w:u_dut.u_top.qr_out_valid w:u_dut.u_top.qr_out_rsp w:u_dut.u_top.qr_in_ready
fill_prove: cutpoint w:u_dut.u_top.u_chan_mem.rdata w:u_dut.u_top.u_rotation.g_stream*.u_stream.ytil_q w:u_dut.u_top.g_lane*.u_lane.llr
fill_prove: cutpoint w:u_dut.u_top.desc_push w:u_dut.u_top.desc w:u_dut.u_top.enable w:u_dut.u_top.settings w:u_dut.u_top.prior_wait w:u_dut.u_top.time_base
fill_prove: chformal -remove c:*u_top_props* c:*u_queue_props*
fill_prove: chformal -assert2assume c:*u_bank_props.*a_claim_free c:*u_bank_props.*a_release_held c:*u_bank_props.*a_read_held c:*u_bank_props.*a_held_busy c:*u_bank_props.*a_read_ready
fill_prove: chformal -remove c:*u_qr_flight.a_out_valid c:*u_qr_flight.a_out_bank c:*u_qr_flight.a_out_addr c:*u_qr_flight.*a_window c:*u_qr_flight.*a_occupancy_count
fill_prove: chformal -assert2assume c:*u_qr_flight.*a_out_counted c:*u_qr_flight.*a_occupancy_bound
fill_prove: opt_clean
fill_prove: prep -top bb_mimo_formal

[files]
rtl/bb_pkg.sv
rtl/bb_qr_pkg.sv
rtl/bb_qr_delay.sv
rtl/bb_cordic_gain.sv
rtl/bb_cordic_vec.sv
rtl/bb_cordic_rot.sv
rtl/bb_qr_scale.sv
rtl/bb_qr_sort.sv
rtl/bb_qr_op.sv
rtl/bb_qr_row.sv
rtl/bb_qr.sv
dv/formal/bb_qr_props.sv
dv/formal/bb_qr_bind.sv
dv/formal/bb_qr_formal.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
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
rtl/bb_chan_mem.sv
rtl/bb_rotation_stream.sv
rtl/bb_rotation_side.sv
rtl/bb_rotation.sv
rtl/bb_kbest_expand.sv
rtl/bb_kbest_rank.sv
rtl/bb_kbest_merge.sv
rtl/bb_kbest_update.sv
rtl/bb_kbest_level.sv
rtl/bb_kbest_engine.sv
rtl/bb_survivor_mem.sv
rtl/bb_llr_unit.sv
rtl/bb_lane.sv
rtl/bb_output.sv
rtl/bb_mimo_top.sv
rtl/bb_mimo_top_reduced.sv
dv/formal/bb_top_props.sv
dv/formal/bb_bank_props.sv
dv/formal/bb_queue_props.sv
dv/formal/bb_fill_props.sv
dv/formal/bb_props_bind.sv
dv/formal/bb_fill_bind.sv
dv/formal/bb_mimo_formal.sv
