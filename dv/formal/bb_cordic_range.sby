# Word bounds of the QR's CORDIC chain, one task per stage or link. Each
# task assumes the bound that the task of the stage before proves (a_in) and
# proves its own stage's outputs and iterations (a_out). The stage registers
# start free, so k-induction decides each property unbounded. The gain
# correction is proved alone, and its check reads its input two cycles back.
[tasks]
rot0 rot_cell
rot1 rot_cell
rot2 rot_cell
rot3 rot_cell
rot4 rot_cell
rot5 rot_cell
rot6 rot_cell
rot7 rot_cell
rot8 rot_cell
rot9 rot_cell
gain gain_unit
vec0 vec_cell
vec1 vec_cell
vec2 vec_cell
vec3 vec_cell
vec4 vec_cell
vec5 vec_cell
vec6 vec_cell
vec7 vec_cell
vec8 vec_cell
sort sort_unit

[options]
mode prove
~gain: depth 2
gain: depth 3
timeout 900

[engines]
smtbmc bitwuzla

[script]
rot_cell: read_slang -D SYNTHESIS -D FORMAL --top bb_cordic_rot bb_pkg.sv bb_qr_pkg.sv bb_qr_delay.sv bb_cordic_gain.sv bb_cordic_rot.sv bb_cordic_vec.sv bb_qr_sort.sv bb_qr_op.sv bb_cordic_range_pkg.sv bb_rot_range_props.sv bb_vec_range_props.sv bb_sort_range_props.sv bb_step_range_props.sv bb_gain_range_props.sv bb_gain_range_formal.sv bb_cordic_range_bind.sv
gain_unit: read_slang -D SYNTHESIS -D FORMAL --top bb_gain_range_formal bb_pkg.sv bb_qr_pkg.sv bb_qr_delay.sv bb_cordic_gain.sv bb_cordic_rot.sv bb_cordic_vec.sv bb_qr_sort.sv bb_qr_op.sv bb_cordic_range_pkg.sv bb_rot_range_props.sv bb_vec_range_props.sv bb_sort_range_props.sv bb_step_range_props.sv bb_gain_range_props.sv bb_gain_range_formal.sv bb_cordic_range_bind.sv
vec_cell: read_slang -D SYNTHESIS -D FORMAL --top bb_cordic_vec bb_pkg.sv bb_qr_pkg.sv bb_qr_delay.sv bb_cordic_gain.sv bb_cordic_rot.sv bb_cordic_vec.sv bb_qr_sort.sv bb_qr_op.sv bb_cordic_range_pkg.sv bb_rot_range_props.sv bb_vec_range_props.sv bb_sort_range_props.sv bb_step_range_props.sv bb_gain_range_props.sv bb_gain_range_formal.sv bb_cordic_range_bind.sv
sort_unit: read_slang -D SYNTHESIS -D FORMAL --top bb_qr_sort bb_pkg.sv bb_qr_pkg.sv bb_qr_delay.sv bb_cordic_gain.sv bb_cordic_rot.sv bb_cordic_vec.sv bb_qr_sort.sv bb_qr_op.sv bb_cordic_range_pkg.sv bb_rot_range_props.sv bb_vec_range_props.sv bb_sort_range_props.sv bb_step_range_props.sv bb_gain_range_props.sv bb_gain_range_formal.sv bb_cordic_range_bind.sv

# only the task's own pair of checks, its input bound assumed
rot0: chformal -remove c:* c:u_rot_range.g_stage?0?.* %d
rot0: chformal -assert2assume c:u_rot_range.g_stage?0?.a_in
rot1: chformal -remove c:* c:u_rot_range.g_stage?1?.* %d
rot1: chformal -assert2assume c:u_rot_range.g_stage?1?.a_in
rot2: chformal -remove c:* c:u_rot_range.g_stage?2?.* %d
rot2: chformal -assert2assume c:u_rot_range.g_stage?2?.a_in
rot3: chformal -remove c:* c:u_rot_range.g_stage?3?.* %d
rot3: chformal -assert2assume c:u_rot_range.g_stage?3?.a_in
rot4: chformal -remove c:* c:u_rot_range.g_stage?4?.* %d
rot4: chformal -assert2assume c:u_rot_range.g_stage?4?.a_in
rot5: chformal -remove c:* c:u_rot_range.g_stage?5?.* %d
rot5: chformal -assert2assume c:u_rot_range.g_stage?5?.a_in
rot6: chformal -remove c:* c:u_rot_range.g_stage?6?.* %d
rot6: chformal -assert2assume c:u_rot_range.g_stage?6?.a_in
rot7: chformal -remove c:* c:u_rot_range.g_stage?7?.* %d
rot7: chformal -assert2assume c:u_rot_range.g_stage?7?.a_in
rot8: chformal -remove c:* c:u_rot_range.g_stage?8?.* %d
rot8: chformal -assert2assume c:u_rot_range.g_stage?8?.a_in
rot9: chformal -remove c:* c:u_rot_range.g_stage?9?.* %d
rot9: chformal -assert2assume c:u_rot_range.g_stage?9?.a_in
gain: chformal -assert2assume c:u_gain_range.a_in
vec0: chformal -remove c:* c:u_vec_range.a_in0 c:u_vec_range.a_out0 %u %d
vec0: chformal -assert2assume c:u_vec_range.a_in0
vec1: chformal -remove c:* c:u_vec_range.g_stage?1?.* %d
vec1: chformal -assert2assume c:u_vec_range.g_stage?1?.a_in
vec2: chformal -remove c:* c:u_vec_range.g_stage?2?.* %d
vec2: chformal -assert2assume c:u_vec_range.g_stage?2?.a_in
vec3: chformal -remove c:* c:u_vec_range.g_stage?3?.* %d
vec3: chformal -assert2assume c:u_vec_range.g_stage?3?.a_in
vec4: chformal -remove c:* c:u_vec_range.g_stage?4?.* %d
vec4: chformal -assert2assume c:u_vec_range.g_stage?4?.a_in
vec5: chformal -remove c:* c:u_vec_range.g_stage?5?.* %d
vec5: chformal -assert2assume c:u_vec_range.g_stage?5?.a_in
vec6: chformal -remove c:* c:u_vec_range.g_stage?6?.* %d
vec6: chformal -assert2assume c:u_vec_range.g_stage?6?.a_in
vec7: chformal -remove c:* c:u_vec_range.g_stage?7?.* %d
vec7: chformal -assert2assume c:u_vec_range.g_stage?7?.a_in
vec8: chformal -remove c:* c:u_vec_range.g_stage?8?.* %d
vec8: chformal -assert2assume c:u_vec_range.g_stage?8?.a_in
sort: chformal -remove c:* c:u_sort_range.* %d
opt_clean
rot_cell: prep -top bb_cordic_rot
gain_unit: prep -top bb_gain_range_formal
vec_cell: prep -top bb_cordic_vec
sort_unit: prep -top bb_qr_sort

[files]
rtl/bb_pkg.sv
rtl/bb_qr_pkg.sv
rtl/bb_qr_delay.sv
rtl/bb_cordic_gain.sv
rtl/bb_cordic_rot.sv
rtl/bb_cordic_vec.sv
rtl/bb_qr_sort.sv
rtl/bb_qr_op.sv
dv/formal/bb_cordic_range_pkg.sv
dv/formal/bb_rot_range_props.sv
dv/formal/bb_vec_range_props.sv
dv/formal/bb_sort_range_props.sv
dv/formal/bb_step_range_props.sv
dv/formal/bb_gain_range_props.sv
dv/formal/bb_gain_range_formal.sv
dv/formal/bb_cordic_range_bind.sv
