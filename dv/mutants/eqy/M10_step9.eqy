# Written by dv/mutants/eqy/M10_steps.py, do not edit.
# M10, step 9 of the Givens schedule (bb_qr.g_step[9].u_op)
# The CORDIC cells and delay lines are the same unchanged files on both sides,
# so they stay black boxes and only their inputs are compared. partner_row is
# internal and idle rows never read it, so it is no compare point. The outputs
# and every black-box input still are.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bb_qr_op -G PHASE=12'b100000100000 -G LEAD=12'b001000001100 -G COL=24'hcc0ce0 -G PARTNER=48'h00a000004600 rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_cordic_gain.sv rtl/bb_cordic_vec.sv rtl/bb_cordic_rot.sv rtl/bb_qr_delay.sv rtl/bb_qr_op.sv
blackbox bb_cordic* bb_qr_delay*
prep -top bb_qr_op

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bb_qr_op -G PHASE=12'b100000100000 -G LEAD=12'b001000001100 -G COL=24'hcc0ce0 -G PARTNER=48'h00a000004600 rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_cordic_gain.sv rtl/bb_cordic_vec.sv rtl/bb_cordic_rot.sv rtl/bb_qr_delay.sv build/eqy/M10/rtl/bb_qr_op.sv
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
