# Descriptor queue of the product alone, 4 entries and 8 tags
[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
hierarchy -top bb_queue_formal

# The ingest's own guarantees are assumed here. Each is an assertion in
# every top-level simulation and in the proof of the reduced top.
chformal -assert2assume c:*a_ingest_* c:*a_take_needs_hit c:*a_finish_needs_open
opt_clean
prep -top bb_queue_formal

[files]
rtl/bb_pkg.sv
rtl/bb_desc_queue.sv
dv/formal/bb_queue_props.sv
dv/formal/bb_queue_formal.sv
