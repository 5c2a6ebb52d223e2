# M20: the lower LLR clamp taken at equality as well
# The LLR words, the fault's own included, are one partition each instead of
# one per bit, which halves the number of runs. The counters stay split,
# because a whole counter word takes far longer to prove.
[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_llr_unit rtl/bb_pkg.sv rtl/bb_llr_unit.sv
prep -top bb_llr_unit

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_llr_unit rtl/bb_pkg.sv build/eqy/M20/rtl/bb_llr_unit.sv
prep -top bb_llr_unit

[collect *]
join llr
join llr_d
join llr_q

[strategy sat]
use sat
depth 5
