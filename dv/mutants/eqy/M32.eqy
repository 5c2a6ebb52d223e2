# M32: a missing child leaves the expansion with key zero
[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_kbest_expand rtl/bb_pkg.sv rtl/bb_kbest_pkg.sv rtl/bb_kbest_expand.sv
prep -top bb_kbest_expand

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_kbest_expand rtl/bb_pkg.sv rtl/bb_kbest_pkg.sv build/eqy/M32/rtl/bb_kbest_expand.sv
prep -top bb_kbest_expand

[strategy sat]
use sat
depth 5
