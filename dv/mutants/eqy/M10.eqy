# M10: idle rows of a Givens step drive their unread partner row with ones
# bb_qr builds bb_qr_op for every step of the product schedule. The CORDIC
# cells come from the same unchanged files on both sides, so we leave them as
# black boxes whose ports eqy matches by instance name.
[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --keep-hierarchy --top bb_qr rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_cordic_gain.sv rtl/bb_cordic_vec.sv rtl/bb_cordic_rot.sv rtl/bb_qr_delay.sv rtl/bb_qr_scale.sv rtl/bb_qr_sort.sv rtl/bb_qr_op.sv rtl/bb_qr_row.sv rtl/bb_qr.sv
blackbox bb_cordic*
prep -top bb_qr

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --keep-hierarchy --top bb_qr rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_cordic_gain.sv rtl/bb_cordic_vec.sv rtl/bb_cordic_rot.sv rtl/bb_qr_delay.sv rtl/bb_qr_scale.sv rtl/bb_qr_sort.sv build/eqy/M10/rtl/bb_qr_op.sv rtl/bb_qr_row.sv rtl/bb_qr.sv
blackbox bb_cordic*
prep -top bb_qr

[strategy sat]
use sat
depth 5
