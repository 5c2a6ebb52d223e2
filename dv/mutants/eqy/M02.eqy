# M02: the descriptor queue hands out its first tag as ones
# The tag leaves bb_desc_queue on its ports, so we compare the whole ingest
# block, where the tag only goes to the data side and comes back for an
# equality test. Every tag register and the tag bits of the queue entries
# are left unmatched, and property-directed reachability must find that the
# mutant holds each tag less one, starting from reset.
[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_ingest rtl/bb_pkg.sv rtl/bb_axis_slice.sv rtl/bb_desc_queue.sv rtl/bb_ingest_chan.sv rtl/bb_ingest_data.sv rtl/bb_ingest.sv
prep -top bb_ingest
flatten
splitnets -format _ w:u_queue.entry_q w:u_queue.entry_upd w:u_queue.entry_next w:u_queue.pushed
splitcells

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --top bb_ingest rtl/bb_pkg.sv rtl/bb_axis_slice.sv build/eqy/M02/rtl/bb_desc_queue.sv rtl/bb_ingest_chan.sv rtl/bb_ingest_data.sv rtl/bb_ingest.sv
prep -top bb_ingest
flatten
splitnets -format _ w:u_queue.entry_q w:u_queue.entry_upd w:u_queue.entry_next w:u_queue.pushed
splitcells

# entry bits 19..17 hold the tag, entries are 152 bits wide
[match *]
gold-nomatch /.*tag(_q|_1q)?/
gold-nomatch /u_queue\.(entry_q|entry_upd|entry_next)_(17|18|19|169|170|171|321|322|323|473|474|475)/
gold-nomatch /u_queue\.pushed_(17|18|19)/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
