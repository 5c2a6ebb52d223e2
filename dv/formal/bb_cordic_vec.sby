# Vectoring stages of the CORDIC unit against the reference arithmetic, one
# task per stage. Stage 0 is checked from the unit's inputs, every later
# stage from its own registers, which start free, so k-induction proves each
# property unbounded.
[tasks]
stage0
stage1 later
stage2 later
stage3 later
stage4 later
stage5 later
stage6 later
stage7 later
stage8 later

# The assertions sample the cycle before. Depth 2 is the least at which a
# stage's base case can fail, and 4 for the trail check of stage 0, which
# needs the reset, a lead cycle and its trail first.
[options]
mode prove
stage0: depth 4
later: depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top bb_cordic_vec_formal bb_pkg.sv bb_qr_pkg.sv bb_cordic_vec.sv bb_cordic_vec_props.sv bb_cordic_vec_bind.sv bb_cordic_vec_formal.sv
hierarchy -top bb_cordic_vec_formal

# Each task keeps its own stage's assertions and the reset assumption.
stage0: chformal -assert -remove c:* c:*.u_vec_props.g_stage?0?.* %d
stage1: chformal -assert -remove c:* c:*.u_vec_props.g_stage?1?.* %d
stage2: chformal -assert -remove c:* c:*.u_vec_props.g_stage?2?.* %d
stage3: chformal -assert -remove c:* c:*.u_vec_props.g_stage?3?.* %d
stage4: chformal -assert -remove c:* c:*.u_vec_props.g_stage?4?.* %d
stage5: chformal -assert -remove c:* c:*.u_vec_props.g_stage?5?.* %d
stage6: chformal -assert -remove c:* c:*.u_vec_props.g_stage?6?.* %d
stage7: chformal -assert -remove c:* c:*.u_vec_props.g_stage?7?.* %d
stage8: chformal -assert -remove c:* c:*.u_vec_props.g_stage?8?.* %d
opt_clean
prep -top bb_cordic_vec_formal

[files]
rtl/bb_pkg.sv
rtl/bb_qr_pkg.sv
rtl/bb_cordic_vec.sv
dv/formal/bb_cordic_vec_props.sv
dv/formal/bb_cordic_vec_bind.sv
dv/formal/bb_cordic_vec_formal.sv
