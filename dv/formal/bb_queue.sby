# Descriptor queue of the product alone, 4 entries and 8 tags. Task room
# adds the APB spacing of pushes and proves that the departed list never
# holds an entry back or refuses an eviction, so that a valid push into a full
# queue with a stale entry is taken. room_reduced does so at the reduced
# build's size.
[tasks]
prove
room
room_reduced

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
prove: read_slang --no-synthesis-define -D FORMAL --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
room: read_slang --no-synthesis-define -D FORMAL -D QUEUE_PUSH_SPACED --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
room_reduced: read_slang --no-synthesis-define -D FORMAL -D QUEUE_PUSH_SPACED -D QUEUE_REDUCED --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
hierarchy -top bb_queue_formal

# The ingest's own guarantees are assumed here. Each is an assertion in
# every top-level simulation and in the proof of the reduced top.
chformal -assert2assume c:*a_ingest_* c:*a_take_needs_hit c:*a_finish_needs_open
prove: chformal -remove c:*a_gone_room c:*a_evict_room
opt_clean
prep -top bb_queue_formal

[files]
rtl/bb_pkg.sv
rtl/bb_desc_queue.sv
dv/formal/bb_queue_props.sv
dv/formal/bb_queue_formal.sv
