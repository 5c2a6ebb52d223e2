# Descriptor queue alone, with every input free. prove, skips, room, release
# and overdue are at the product's size (4 entries, 8 tags), room_reduced,
# release_reduced and overdue_reduced at the reduced build's. The room tasks
# add the APB spacing of pushes and prove that the departed list never holds
# an entry back or refuses an eviction, so that a valid push into a full
# queue with a stale entry is taken. The release tasks also model the channel
# memory's release of a bank, so that a start beat that takes a bank from a
# packet whose data has not come is proved not to wait for ever. At the
# product's size the order of PACKET_SKIPPED takes two to three times as long
# as the rest of a task, so there it is a task of its own, skips. The
# overdue checks are inductive within three steps, which k-induction proves
# in seconds and PDR had not after 8 minutes, so they have the tasks overdue
# and overdue_reduced. a_open_follows tripled the time of prove, so prove
# leaves it to room and release.
[tasks]
prove pdr
skips pdr
room pdr
room_reduced pdr
release pdr
release_reduced pdr
overdue induction
overdue_reduced induction

[options]
mode prove
timeout 900
skips: timeout 1800
induction: depth 3

[engines]
pdr: abc pdr
induction: smtbmc yices

[script]
prove: read_slang --no-synthesis-define -D FORMAL --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
skips: read_slang --no-synthesis-define -D FORMAL --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
overdue: read_slang --no-synthesis-define -D FORMAL --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
room: read_slang --no-synthesis-define -D FORMAL -D QUEUE_PUSH_SPACED --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
room_reduced: read_slang --no-synthesis-define -D FORMAL -D QUEUE_PUSH_SPACED -D QUEUE_REDUCED --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
release: read_slang --no-synthesis-define -D FORMAL -D QUEUE_PUSH_SPACED -D QUEUE_BANK_MODEL --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
release_reduced: read_slang --no-synthesis-define -D FORMAL -D QUEUE_PUSH_SPACED -D QUEUE_BANK_MODEL -D QUEUE_REDUCED --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
overdue_reduced: read_slang --no-synthesis-define -D FORMAL -D QUEUE_REDUCED --top bb_queue_formal bb_pkg.sv bb_desc_queue.sv bb_queue_props.sv bb_queue_formal.sv
hierarchy -top bb_queue_formal

# The ingest's and the channel memory's own guarantees are assumed here.
# Each is an assertion in every top-level simulation and in the proof of the
# reduced top. Without the release of the channel memory a bank can stay
# asked for ever, so only the release tasks keep a_give_up_progress.
chformal -assert2assume c:*a_ingest_* c:*a_mem_* c:*a_take_needs_hit c:*a_finish_needs_open

# a_overdue, a_overdue_kept and a_age_busy prove the overdue flags, and the
# other tasks take them free, which drops the age counters from their proofs
pdr: chformal -remove c:*a_overdue c:*a_overdue_kept c:*a_age_busy
pdr: cutpoint w:u_queue.overdue_q
prove: chformal -remove c:*a_open_follows c:*a_gone_room c:*a_evict_room c:*a_give_up_progress c:*a_skip_order
skips: chformal -assert -remove c:* c:*a_skip_order %d
induction: chformal -assert -remove c:* c:*a_overdue c:*a_overdue_kept %u c:*a_age_busy %u %d
room: chformal -remove c:*a_give_up_progress c:*a_skip_order
room_reduced: chformal -remove c:*a_give_up_progress
release: chformal -remove c:*a_skip_order
opt_clean
prep -top bb_queue_formal

[files]
rtl/bb_pkg.sv
rtl/bb_desc_queue.sv
dv/formal/bb_queue_props.sv
dv/formal/bb_queue_formal.sv
