# M20: the lower LLR clamp taken at equality as well
[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_llr_unit rtl/bb_pkg.sv rtl/bb_llr_unit.sv
prep -top bb_llr_unit

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_llr_unit rtl/bb_pkg.sv build/eqy/M20/rtl/bb_llr_unit.sv
prep -top bb_llr_unit

[strategy sat]
use sat
depth 5
