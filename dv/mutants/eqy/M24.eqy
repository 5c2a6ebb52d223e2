# M24: the stage-2 beat of the output block starts from ones
# The skid buffer's register-file macros are the same model on both sides and
# hold none of the block's logic, so they stay black boxes, as in the routed
# netlist's equivalence. Their pins are compared instead of 65,536 storage
# bits, and the stage-2 beat still reaches them as write data.
[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --blackboxed-module fakeregfile_128x64 --top bb_output rtl/bb_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/bb_ram_1r1w.sv rtl/bb_output.sv
prep -top bb_output

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --blackboxed-module fakeregfile_128x64 --top bb_output rtl/bb_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/bb_ram_1r1w.sv build/eqy/M24/rtl/bb_output.sv
prep -top bb_output

[strategy sat]
use sat
depth 5

[collect *]
join *
