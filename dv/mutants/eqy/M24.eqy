# M24: the stage-2 beat of the output block starts from ones
[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_output rtl/bb_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/bb_ram_1r1w.sv rtl/bb_output.sv
prep -top bb_output

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_output rtl/bb_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/bb_ram_1r1w.sv build/eqy/M24/rtl/bb_output.sv
prep -top bb_output

[strategy sat]
use sat
depth 5
