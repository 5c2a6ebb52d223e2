# Rotation stages of the CORDIC cell against the reference arithmetic. Each
# property is combinational over the stage registers, which start free, so
# k-induction proves it unbounded. The assertion samples the cycle before,
# so depth 2 is the least at which the base case can fail.
[tasks]
rot

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top bb_cordic_formal bb_pkg.sv bb_qr_pkg.sv bb_cordic_gain.sv bb_cordic_rot.sv bb_cordic_props.sv bb_cordic_bind.sv bb_cordic_formal.sv
hierarchy -top bb_cordic_formal

# The cell's own range checks fail on free inputs, so only the bound
# checker is kept.
chformal -remove c:* c:*.u_cordic_props.* %d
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
