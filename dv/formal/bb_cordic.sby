# Rotation stages of the CORDIC cell against the reference arithmetic, one
# task per stage. Each property is combinational over the stage registers,
# which start free, so k-induction proves it unbounded. The assertion
# samples the cycle before, so depth 2 is the least at which the base case
# can fail.
[tasks]
stage0
stage1
stage2
stage3
stage4
stage5
stage6
stage7
stage8
stage9

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top bb_cordic_formal bb_pkg.sv bb_qr_pkg.sv bb_cordic_gain.sv bb_cordic_rot.sv bb_cordic_props.sv bb_cordic_bind.sv bb_cordic_formal.sv
hierarchy -top bb_cordic_formal

# Each task keeps its own stage's assertion alone. The cell's own range
# checks would fail on free inputs.
stage0: chformal -remove c:* c:*.u_cordic_props.g_stage?0?.* %d
stage1: chformal -remove c:* c:*.u_cordic_props.g_stage?1?.* %d
stage2: chformal -remove c:* c:*.u_cordic_props.g_stage?2?.* %d
stage3: chformal -remove c:* c:*.u_cordic_props.g_stage?3?.* %d
stage4: chformal -remove c:* c:*.u_cordic_props.g_stage?4?.* %d
stage5: chformal -remove c:* c:*.u_cordic_props.g_stage?5?.* %d
stage6: chformal -remove c:* c:*.u_cordic_props.g_stage?6?.* %d
stage7: chformal -remove c:* c:*.u_cordic_props.g_stage?7?.* %d
stage8: chformal -remove c:* c:*.u_cordic_props.g_stage?8?.* %d
stage9: chformal -remove c:* c:*.u_cordic_props.g_stage?9?.* %d
opt_clean
prep -top bb_cordic_formal

[files]
rtl/bb_pkg.sv
rtl/bb_qr_pkg.sv
rtl/bb_cordic_gain.sv
rtl/bb_cordic_rot.sv
dv/formal/bb_cordic_props.sv
dv/formal/bb_cordic_bind.sv
dv/formal/bb_cordic_formal.sv
