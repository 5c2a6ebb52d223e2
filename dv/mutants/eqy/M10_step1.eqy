# Written by dv/mutants/eqy/M10_steps.py, do not edit.
# M10, step 1 of the Givens schedule (bb_qr.g_step[1].u_op)
# The CORDIC cells and delay lines are the same unchanged files on both sides,
# so they stay black boxes and only their inputs are compared. partner_row is
# internal and idle rows never read it, so it is no compare point. The outputs
# and every black-box input still are.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bb_qr_op -G PHASE=0 -G COL=0 -G LEAD=8'b01010101 -G PARTNER=24'h1c50c1 rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_cordic_gain.sv rtl/bb_cordic_vec.sv rtl/bb_cordic_rot.sv rtl/bb_qr_delay.sv rtl/bb_qr_op.sv
blackbox bb_cordic* bb_qr_delay*
prep -top bb_qr_op

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bb_qr_op -G PHASE=0 -G COL=0 -G LEAD=8'b01010101 -G PARTNER=24'h1c50c1 rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_cordic_gain.sv rtl/bb_cordic_vec.sv rtl/bb_cordic_rot.sv rtl/bb_qr_delay.sv build/eqy/M10/rtl/bb_qr_op.sv
blackbox bb_cordic* bb_qr_delay*
prep -top bb_qr_op

[match *]
gold-nomatch partner_row*
gate-nomatch partner_row*

# one partition, because the logic between the black boxes is small
[collect *]
group *

[strategy sat]
use sat
depth 5
