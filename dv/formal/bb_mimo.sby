# Vector path, bank ownership and descriptor queue of the reduced top
# vector_apb is bounded to depth 141, so that a packet whose descriptor is
# pushed over APB after reset, and one vector more, reach the arrival stage.
# At depth 137 it took about 40 minutes of one core, and it runs outside CI
# (make formal-vector). vector is the same proof to depth 124 and runs in CI.
[tasks]
vector vector_path
vector_apb vector_path
bank_prove qr_cut
queue_prove qr_cut

[options]
mode bmc
vector: depth 124
vector: timeout 1800
vector_apb: depth 141
vector_apb: timeout 7200
bank_prove: mode prove
queue_prove: mode prove
bank_prove: timeout 1800
queue_prove: timeout 1800

[engines]
# bmc3 runs on Glucose (-g), which takes vector to depth 124 in about two
# thirds of the CPU time of the default solver. CaDiCaL (-c) is slower here.
vector_path: abc bmc3 -g
bank_prove: abc pdr
queue_prove: abc pdr

[script]
# Units whose outputs reach only nets cut below are read as black boxes
# with free outputs, so they are never elaborated and no property sees the
# change. These are the CORDIC cells (QR matrices), the K-best levels,
# survivor memories and LLR units (LLRs), and in qr_cut the QR's stages.
vector_path: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module bb_cordic_rot --blackboxed-module bb_cordic_vec --blackboxed-module bb_kbest_level --blackboxed-module bb_survivor_mem --blackboxed-module bb_llr_unit --top bb_mimo_formal fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bb_pkg.sv bb_qr_pkg.sv bb_kbest_pkg.sv bb_reset_sync.sv bb_ram_1p.sv bb_ram_1r1w.sv bb_regs.sv bb_timebase.sv bb_axis_slice.sv bb_desc_queue.sv bb_ingest_chan.sv bb_ingest_data.sv bb_ingest.sv bb_cordic_gain.sv bb_cordic_vec.sv bb_cordic_rot.sv bb_qr_delay.sv bb_qr_scale.sv bb_qr_sort.sv bb_qr_op.sv bb_qr_row.sv bb_qr.sv bb_chan_mem.sv bb_rotation_stream.sv bb_rotation_side.sv bb_rotation.sv bb_kbest_expand.sv bb_kbest_rank.sv bb_kbest_merge.sv bb_kbest_update.sv bb_kbest_level.sv bb_kbest_engine.sv bb_survivor_mem.sv bb_llr_unit.sv bb_lane.sv bb_output.sv bb_mimo_top.sv bb_mimo_top_reduced.sv bb_top_props.sv bb_bank_props.sv bb_queue_props.sv bb_props_bind.sv bb_mimo_formal.sv
qr_cut: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module bb_qr_scale --blackboxed-module bb_qr_sort --blackboxed-module bb_qr_op --blackboxed-module bb_qr_row --blackboxed-module bb_kbest_level --blackboxed-module bb_survivor_mem --blackboxed-module bb_llr_unit --top bb_mimo_formal fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bb_pkg.sv bb_qr_pkg.sv bb_kbest_pkg.sv bb_reset_sync.sv bb_ram_1p.sv bb_ram_1r1w.sv bb_regs.sv bb_timebase.sv bb_axis_slice.sv bb_desc_queue.sv bb_ingest_chan.sv bb_ingest_data.sv bb_ingest.sv bb_cordic_gain.sv bb_cordic_vec.sv bb_cordic_rot.sv bb_qr_delay.sv bb_qr_scale.sv bb_qr_sort.sv bb_qr_op.sv bb_qr_row.sv bb_qr.sv bb_chan_mem.sv bb_rotation_stream.sv bb_rotation_side.sv bb_rotation.sv bb_kbest_expand.sv bb_kbest_rank.sv bb_kbest_merge.sv bb_kbest_update.sv bb_kbest_level.sv bb_kbest_engine.sv bb_survivor_mem.sv bb_llr_unit.sv bb_lane.sv bb_output.sv bb_mimo_top.sv bb_mimo_top_reduced.sv bb_top_props.sv bb_bank_props.sv bb_queue_props.sv bb_props_bind.sv bb_mimo_formal.sv
hierarchy -top bb_mimo_formal
cutpoint -blackbox

# datapath: QR matrices and rows, channel rows, rotation, K-best search and LLRs
vector_path: cutpoint w:u_dut.u_top.u_qr.scale_a w:u_dut.u_top.u_qr.scale_norm w:u_dut.u_top.u_qr.step_data w:u_dut.u_top.u_qr.row
cutpoint w:u_dut.u_top.u_chan_mem.rdata w:u_dut.u_top.u_rotation.g_stream*.u_stream.ytil_q w:u_dut.u_top.g_lane*.u_lane.llr

# The vector path is checked for every answer of the queue and the banks,
# so the data side may open a packet at any time.
vector_path: cutpoint w:u_dut.u_top.u_ingest.data_ahead w:u_dut.u_top.u_ingest.data_hit w:u_dut.u_top.u_ingest.data_hit_desc w:u_dut.u_top.u_ingest.data_hit_has_bank w:u_dut.u_top.u_ingest.data_hit_bank w:u_dut.u_top.u_ingest.data_hit_tag w:u_dut.u_top.u_ingest.data_open_has_bank w:u_dut.u_top.u_ingest.data_open_bank w:u_dut.u_top.u_ingest.data_open_tag w:u_dut.u_top.u_ingest.prior_ahead_hit
vector_path: cutpoint w:u_dut.u_top.bank_ready w:u_dut.u_top.bank_rows w:u_dut.u_top.bank_settings

# Banks and queue are checked for every push, setting and time base, so the
# register block is cut. The queue is also checked for every row stream of the QR.
bank_prove: cutpoint w:u_dut.u_top.desc_push w:u_dut.u_top.desc w:u_dut.u_top.enable w:u_dut.u_top.settings w:u_dut.u_top.prior_wait w:u_dut.u_top.time_base
queue_prove: cutpoint w:u_dut.u_top.desc_push w:u_dut.u_top.desc w:u_dut.u_top.enable w:u_dut.u_top.settings w:u_dut.u_top.prior_wait w:u_dut.u_top.time_base
queue_prove: cutpoint w:u_dut.u_top.qr_out_valid w:u_dut.u_top.qr_out_rsp w:u_dut.u_top.qr_in_ready
bank_prove: cutpoint w:u_dut.u_top.qr_out_valid w:u_dut.u_top.qr_out_rsp w:u_dut.u_top.qr_in_ready

vector_path: chformal -remove c:*u_bank_props* c:*u_queue_props*
bank_prove: chformal -remove c:*u_top_props* c:*u_queue_props* c:*a_write_held c:*a_no_write_after_read
queue_prove: chformal -remove c:*u_top_props* c:*u_bank_props*
opt_clean
prep -top bb_mimo_formal

# The vector path reads a few bits of the wide beat, side and output words.
# Mapping the memories to flops and the cells to gates here lets opt_clean
# drop the unread bits, which the model would otherwise carry whole.
vector_path: memory_map -formal
vector_path: opt_clean
vector_path: simplemap
vector_path: opt_clean

[files]
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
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
dv/formal/bb_props_bind.sv
dv/formal/bb_mimo_formal.sv
