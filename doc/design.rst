Butterbur-MIMO design
=====================

This is the microarchitecture behind ``doc/interface.rst``. It is meant for a
colleague who will change the RTL, so it explains why the pipeline looks the
way it does. The interface specification stays the authority on everything
seen at the ports.

Overview
--------

::

   s_axis_chan  --> ingest (channel side) --> sorted QR --> channel memory
                          |                                bank 0 | bank 1
                     descriptor queue                            |
   s_axis_rx    --> ingest (data side) ----------------> row read |
   s_axis_prior --/        |                                     v
                           |                                 rotation
                           |                        even cycle /      \ odd cycle
   APB4 <--> registers <---+                              lane 0        lane 1
   irq  <--'   time base --+                   K-best x8, survivors, LLR (both)
                                                                \      /
                                                    output merge, skid buffer
                                                                   |
                                                              m_axis_llr

Every vector takes the same path. A vector whose input cycle is c is joined
at c + 1, leaves the ingest in c + 3, has its channel-memory row in c + 5,
leaves the rotation in c + 13, leaves its lane in c + 133 and is presented on
``m_axis_llr`` in c + 136. Nothing after the join waits on data, so the
latency is the same for every channel, modulation, stream count and norm. The
lanes alternate by the parity of the join cycle, and since both have the same
latency the output never sees two lanes in one cycle.

.. list-table:: Latency budget, cycles
   :header-rows: 1

   * - Part
     - Plan
     - Built
   * - input slice
     - 1
     - 1
   * - ingest and context
     - 2
     - 2
   * - channel memory read
     - 2
     - 2
   * - rotation
     - 8
     - 8
   * - K-best, 8 levels
     - 112
     - 112 (14 per level)
   * - traceback, LLR, un-sort
     - 8
     - 8
   * - lane merge and output register
     - 3
     - 3
   * - total (limit 160)
     - 136
     - 136

All units live in ``rtl/`` and share ``rtl/bb_pkg.sv``. The configuration
struct ``bb_cfg_t`` holds K, the Schnorr-Euchner window, the level count, the
buffer depths and the level latency. The product configuration is
``BB_CFG_PRODUCT``. ``BB_CFG_REDUCED`` is the small build for proofs and for
layout at reduced size, and ``rtl/bb_mimo_top_reduced.sv`` wraps the top in
it. It keeps the word widths and the eight levels. Its K = 2 levels need only
10 cycles and run at that, which takes 32 cycles off the tree search and gives
L = 104, so the bounded proof of a whole packet is 32 cycles shorter. The
parts of L that follow the level latency (engine, lane, L itself and the
timestamp delay) are functions of the configuration in ``rtl/bb_pkg.sv``, and
every unit and bench takes them from its own configuration:

.. list-table:: Configurations
   :header-rows: 1

   * - Field
     - ``BB_CFG_PRODUCT``
     - ``BB_CFG_REDUCED``
   * - ``k``, survivors per level
     - 16
     - 2
   * - ``window``, children per parent
     - 16
     - 2
   * - ``levels``
     - 8
     - 8
   * - ``antennas``
     - 8
     - 8
   * - ``max_bits_axis``
     - 6
     - 6
   * - ``subcarriers``, rows per channel-memory bank
     - 4096
     - 16
   * - ``skid_depth``, output buffer data beats
     - 64
     - 4
   * - ``desc_depth``, descriptor queue entries
     - 4
     - 2
   * - ``level_latency``, cycles
     - 14
     - 10
   * - L, cycles
     - 136
     - 104

``make lint`` and ``make elab`` check both tops (``bb_mimo_top`` and
``bb_mimo_top_reduced``).

Input slices and the join
-------------------------

Each stream input enters through ``bb_axis_slice``, a two-entry register
slice with the struct of the beat as a type parameter. The head register
feeds the ingest and the skid register catches the beat that arrives in the
cycle the ingest does not take the head. TREADY at the port is the inverted
skid-full flop, gated only by the synchronized reset, so it is low in reset,
high in the first cycle after reset, and depends on nothing that enters in
the same cycle. The skid register loads whenever it is empty, which keeps
the ingest's late take signal off its enables. At full rate the skid stays
empty and a beat passes in one cycle.

All framing, lookup and join decisions are taken on the slice heads, so the
paths from the queue compare to the take signals start at flops. A vector is
joined at the edge where it leaves its slice, and its input cycle is the edge
before. For a vector that did not wait that is the edge of its port
transfer. Latency, timestamps and the lane parity all count from the join,
and every event of a vector is raised there. The readiness of a vector is
decided at the join from the bank state of that cycle, so NOT_READY and
INDEX_ERROR reach the register block in the join cycle, like the framing
and a-priori events.

The data side joins a flagged vector with the a-priori beat at the head of
its slice. The beat's TUSER names the packet, symbol and subcarrier of the
vector it belongs to. The vector's packet is the open one, or for an opening
vector the packet id in its own TUSER. A beat of that packet is compared in
(symbol, subcarrier) order. An older beat is dropped, and a newer one stays
for a later vector while this one goes alone. A beat of another packet is
taken as newer if the queue still holds that packet's descriptor ahead of the
data side, and as older otherwise. Beats wait at the head while no packet is
open, and the first flagged vector of the next packet sorts them out. A late
beat of a finished packet, or one that the decoder sends after a reset, is
therefore dropped by the next flagged vector and never joins it.

With no beat at the head, a 16-bit count runs while the flagged vector sits
at the join and stops at W (PRIOR_WAIT). At the edge where the count has
reached W and there is still no beat, the vector is joined alone with zero
a-priori LLRs and the a-priori error flag. The count starts again with every
vector. We compare the count with ``>=`` rather than ``==`` so that a write
that lowers W below a running count ends the wait at the next edge instead
of letting the count wrap. For example, with W = 3 and both slices empty, a
flagged vector taken at edge t is joined with a beat taken at t + 3 at edge
t + 4, and is joined alone at t + 4 if the beat comes at t + 4 or later.
That late beat is then older than the next flagged vector and is dropped
with APRIORI_ERROR.

A longer example shows the packet compare. With W = 4, packet A's last
vector (1, 2) is taken at edge t and joined alone at t + 5. Its beat comes
30 cycles later and waits at the head, because no packet is open. Packet B's
flagged vector (1, 0) meets it, drops it with APRIORI_ERROR (an edge that is
not counted in the wait) and is joined with B's own beat at the next edge.

The queue tells the data side whether it holds the beat's packet ahead of
it (``prior_ahead_hit``). It compares the beat's 8-bit packet id with every
descriptor the data side has not reached, all from flops, while the data
side compares the same id with its own packet.
Both compares run beside the 24-bit order compare and meet it in one
multiplexer, so the join gets no deeper. The queue is seen as it was before
the edge, so a descriptor counts from the cycle after its push. While an
opening vector waits at the join, the queue leaves out the descriptors ahead
of its match, which that vector will skip. Their beats are therefore older
at its join. For example, with A and B queued and B's flagged opening vector
at the join, a stray beat of A is dropped with APRIORI_ERROR and B's own
beat is joined at the next edge. The skipped descriptors come from the
queue's own lookup of the vector, which also starts at flops. An opening
vector that waits for its
descriptor or the enable with a beat at the head does not count its wait,
even if that beat will turn out older, because the comparison is only made
once the vector can open.

Packets and banks
-----------------

The descriptor queue (``bb_desc_queue``) keeps up to four descriptors in push
order together with the progress of each side. An entry holds the whole
descriptor as it was staged, the QR mode included. The mode has no invalid
value, so the push checks leave it out. The channel side and the data
side each look up the first descriptor ahead of them whose packet id matches a
start beat. Entries ahead of the match are skipped, which is what lets the
block recover when a source was not reset with it. An entry leaves when both
sides are done, which can happen out of order, so the array is compacted every
cycle and the data side names its entry by a tag that moves with it.

An entry can be done while its PACKET_SKIPPED or DEADLINE_MISS still waits
for its turn, for example when the opening vector of the next packet skips a
descriptor whose channel was already skipped. The entry leaves at that edge
all the same and hands its pending flags and packet id to a list of departed
descriptors, as deep as the queue. The event issue takes the departed list
first. A full list would keep the entry in the queue until a record frees.
Pushes come at least two cycles apart, because an APB write takes a setup and
an access cycle, and with that the list never fills. ``a_gone_room`` states
it, and task ``room`` of ``dv/formal/bb_queue.sby`` proves it at both sizes.

Both sides need a later descriptor to finish with an entry, so a queue full of
descriptors whose packets will never come would refuse every push and stay
full until a reset. We therefore let a valid push into a full queue evict the
oldest stale entry and take its place. An entry is stale when it holds no bank
(its channel has not claimed one, or the bank was released), its data is not
open, no opening vector that matches it waits at the join, and one of these
holds:

* its data is finished, with its N_sym TLASTs or skipped by an opening vector,
* its channel was skipped, dropped or given up to a later packet,
* its deadline was missed before its channel started, and no start beat that
  matches it waits at the channel input.

The channel side reports a start beat at its slice head (``probe_start``)
and the data side an opening vector at the join (``probe_open``), whatever
the enable and the bank state, so a beat that waits for the enable, a bank or
an a-priori beat keeps its descriptor. The test uses the entry as the channel
and data updates of the push's own edge leave it. A start beat that takes the
entry at that edge keeps it, and a finish at that edge makes it stale. An
entry that both sides are done with leaves at that edge anyway and is never
evicted, so the push then evicts the oldest other stale entry or is refused
as before. The missed flag is set one edge after DEADLINE_MISS is raised (the
compare is registered), so a push at the edge where the miss is raised does
not yet see it. With no entry to evict, or for an invalid push, the push is
refused with QUEUE_OVERFLOW. An eviction raises no QUEUE_OVERFLOW.

The evicted entry leaves at the push's edge through the departed list, with a
skip of its own beside any PACKET_SKIPPED or DEADLINE_MISS it still had, so
PACKET_SKIPPED is raised for it once more than the sides raised. Its record
takes its place in the list in queue order with the entries that leave at
that edge. If the list had no room, the queue would refuse the push with
QUEUE_OVERFLOW and keep the entry. Because an evicted entry is never done,
it carries at most one skip of a side besides its own, and a descriptor
still raises at most two skips. With pushes two cycles apart the list then
always has room. ``a_evict_room`` states it, and tasks ``room`` and ``room_reduced``
prove it with ``a_gone_room``. Task ``prove`` leaves both out, because with a
push in every cycle the list can fill. For example, the host pushes four 4x1
descriptors whose data comes while their channels never do. Each is stale
once its data has finished, and the push of a fifth evicts the first. The
fifth's start beat then skips the other three, which leave because their data
is finished, and its data is detected.

The stale test and the pick of the oldest are four-bit terms on the path
from the take signals to the compaction, beside the test for leaving.
Descriptors without a channel whose deadlines lie far ahead are not stale
until their deadlines pass. A descriptor that holds a bank is never stale.

Two packets whose data has not come can hold both banks, and the start beat
of a third packet would then wait for good. We cannot tell a packet whose
data will never come from one whose data is merely late, so we wait until
the older holder is overdue: its bank has been READY for 2 N_sc + 256 cycles
(``BB_DATA_LATE``) and the data side has not reached it. A source that keeps
to the QR bound of 2 N_sc + 200 cycles from the last channel beat sends its
first vector well before that, so channels sent ahead of their data lose
nothing. The data side has reached an entry once it took or skipped it, and
an opening vector that waits at the join reaches its match and every entry
ahead of it. An entry keeps its bank while it holds one and has not been
given up.

When the channel side reports a start beat that waits for a bank
(``bank_wait``), two entries keep a bank, both banks are READY, the data
side has reached neither and the older one is overdue, the queue gives up
the older one. Its data is the one that is late, while the later holder may
have become READY in that very cycle with its data still on time. Because
the data side walks the queue in order, it is enough to test the older one
for being reached. The older entry gets its ``given_up`` flag and a channel
skip, which raises PACKET_SKIPPED through the usual issue.
It no longer counts as a keeper, so a start beat that goes on waiting gives
up no second bank. An opening vector of either holder, or of a later packet,
that waits in the same cycle prevents the give-up. A bank that is still
filling is never given up, so the QR never writes a bank that another packet
has claimed.

Each bank has an age counter that runs while the bank is READY and clears
when it is not. It runs only in cycles in which the data input is idle, with
no vector at the head of its slice (``data_head_valid``) and no data packet
open. Otherwise a packet whose data comes in time but waits behind a late
packet's data, for example a flagged vector that waits 256 cycles for its
a-priori beat, would become overdue meanwhile. The compare with 2 N_sc + 256
of the bank's holder is registered, so the give-up sees a flag and the
counter stays off the path to the queue's compaction. The counter saturates at 15 bits, above the
largest limit of 8,448 cycles.

The given-up entry then drives ``bank_data_done`` for its bank as if its data
were done, and the channel memory releases the bank. At that release the
entry sets its channel done and drops its bank, so it reads as a packet whose
channel was dropped and is stale from then on. From the give-up on, the data
side sees no bank for it, so its vectors are not ready if they come, and the
deadline compare never counts it as late, because PACKET_SKIPPED has
reported it. For example, with a bank given up at edge t,
``bank_data_done`` rises at edge t and the release at t + 1, the bank is
FREE at t + 2 and the waiting start beat claims it at t + 3.

In the reduced build the queue holds two entries, so when both hold banks no
third descriptor can be queued for a start beat to wait on. There a valid
push that finds no stale entry while both entries hold READY banks, the data
side has reached neither and the older one is overdue evicts the older
holder, as it would a stale entry. Its bank has no entry left to drive
``bank_data_done``, so a two-bit register in ``g_holder_evict`` keeps it high
until the bank's release, and the bank is FREE at the second edge after the
push. In the product at most two of the four entries hold a bank, so the
generate block is left out and the product has no logic for it.

A push takes the lowest tag that no queued entry holds, so the tags in the
queue are always distinct. With entries holding tags 0 and 2, for example,
the next push takes tag 1. The data side releases a finished packet by its
tag two cycles after the finish, and by then the entry may have left and its
tag gone to a new push. The new entry cannot have been finished that soon,
and a release only matches a finished entry that is not yet released, so the
late release matches nothing.

The channel side (``bb_ingest_chan``) claims a free bank at the start beat and
copies the shadowed settings into the bank's context in that cycle. It gathers
the beats of a subcarrier into one QR request, which also carries the
packet's N_rx, QR mode, g, its exponent and the modulations. With N_rx = 4
a column is one beat. With N_rx = 8 it is two, group 0 (antennas 0 to 3) and
then group 1 (antennas 4 to 7), so an 8x4 subcarrier takes eight beats. The
side keeps the beats of the subcarrier so far in a buffer placed by column
and group, and the beat that completes the subcarrier goes straight into the
request. Column 3, group 1 is always the completing beat, so the buffer has
seven places, not eight. Entries of absent antennas are zero in the request.

The fields of the request other than the matrix come from the side's own
packet context, which is loaded from the descriptor at the claim and held
until the next claim. A descriptor pushed while a packet fills, in either
QR mode, therefore cannot change that packet's requests, and the packets in
the two banks can have different modes. The start beat of a 4x1 packet
completes subcarrier 0 on its own, so that one request takes the fields
straight from the queue while the context still holds the previous packet.
The bank's context in the channel memory keeps only the detection settings.
The data side has no use for the QR mode, because the tree works on R and
yt alone in both modes.

The request is a single register, and the beat that completes a subcarrier
waits until the register is empty. The QR takes a matrix the cycle after it
is issued and is then busy for one cycle, so a 4x1 channel is paced to one
beat every second cycle. Every other shape sends at least two beats a
matrix, and an 8-antenna channel is never held off. The last beat of a
subcarrier that passes the port at edge t is issued at t + 1 and taken by
the QR at t + 2, as in release 2.0. For example, with the QR's constant
latency of 180 cycles from its acceptance to the row write, the last row of
an 8x1 packet with N_sc = 1 is written 182 cycles after its last beat, and
the specification allows 202.

A beat of group 1 never starts a packet. Without that rule, a source that
runs on across a reset could send the second half of column 0 of
subcarrier 0 first, and it would be taken for a start. Inside a packet the
side expects group n mod 2 for beat n with N_rx = 8, and group 0 with N_rx =
4. A beat with the other group ends the packet as an early TLAST would, but
the beat itself is discarded with the partial subcarrier, and the following
beats are dropped up to TLAST. For example, a source that sends 4-antenna
beats to an 8x2 descriptor gets CHANNEL_LENGTH at beat 1 and a bank of zero
rows.

The channel memory (``bb_chan_mem``) has two banks of 4096 rows of 1,384
bits. A row holds the ten R entries (21 bits, 10 fraction bits), the 32
entries of Q^H over eight antennas (16 bits per part), and the sorted
modulations, order and zero-diagonal bits. A packet with four antennas
writes zeros in the Q^H entries of antennas 4 to 7, so the row has one
layout for both antenna counts. Each bank is a ``bb_ram_1p`` that the wrapper
tiles from fakeram7_2048x39 macros, 36 columns of two, so the product has 144
macros. The reduced build's banks of 16 rows map to six fakeram7_64x256
macros each.

.. list-table:: Macros of the channel memory
   :header-rows: 1

   * - Build
     - Macro
     - Per bank
     - Total
     - Macro area
   * - product
     - fakeram7_2048x39 (20.33 x 166.6 um)
     - 2 rows x 36 columns
     - 144
     - 0.488 mm2
   * - reduced
     - fakeram7_64x256 (33.25 x 46.8 um)
     - 1 row x 6 columns
     - 12
     - 0.019 mm2

The 2048x39 macro is still the densest of the kit's list for a deep bank, at
0.042 um2 a bit, and the 36 columns leave only 20 of the 1,404 bits unused. The
256x256 macro has nearly the same density, but it would need 16 macro rows
and 6 columns a bank (192 macros, 0.536 mm2 with a tenth of the bits
unused) and a read select over 16 rows. The narrow macros (256x32, 256x34,
128x64) would need 650 or more a bank. In the reduced build the 64x21 to
64x28 macros would halve the area but take 100 to 132 macros, so the banks
keep the 64x256 macro of the other shallow arrays. Synthesis of the unit
alone at 480 MHz placed 144 macros in the product (14,342 cells, 5,458 of
them registers, 708 ps of slack by its layout estimate) and 12 in the
reduced build.

A bank is FREE, FILL, READY or ACTIVE. The QR writes only a bank in FILL and
the rotation reads only a bank in READY or ACTIVE, so one port is enough. A bank returns to FREE when all its rows are written and the queue reports
it done, because the data side has finished its packet or the queue gave the
packet's channel up. That covers a packet whose channel came late: its
vectors are all not ready, and its channel is dropped when it finally comes.

In the last layout of the full channel memory, still with the 88 macros of
the four-antenna row (``make pnr-bb_chan_mem``), the macros covered half of
the floorplan and the clock tree that reaches them all was 0.8 to 1.0 ns deep
at the slow corner. So no input of the unit drives a macro pin directly. ``bb_ram_1p`` is built with ``COLUMN_REGS``, which gives every
macro column its own copy of the enable, write enable and address registers.
The copies have the same inputs, and they carry a keep attribute so that
synthesis does not merge them back into one register with a fan-out of 72
macros. The write data comes from
one register in front of both banks (``wdata_q``), because each of its bits
feeds the same column in all four macro rows, and the placer keeps a column's
four macros together.

A QR row therefore reaches the macros one cycle after it leaves the QR. A
read cannot take that extra cycle without adding to L, so the data side sends
it one cycle ahead of its vector (``read_valid``, ``read_bank`` and
``read_addr``, from its readiness stage), and it reaches the macros in the
cycle the vector arrives at the memory. Assertions check that the early read
matches the vector. Writes land in FILL or in the cycle after it, and reads
start at least two cycles after READY, so a bank never sees both in one
cycle.

Each column also registers which of its macros was read and gives zeros after
a cycle without a read. A vector that was not ready or had an index error
therefore gets a row of zeros, and the rows of the two banks are simply ORed
into ``out_row``. No select signal has to reach all 1,384 bits.

The release (``bank_release``) leaves from a register too, so no path runs
from an input of the unit to an output. The bank computes it from
``bank_data_done`` and its state, and both the bank and the descriptor queue
act on it in the cycle it is high, so the bank is FREE from the next cycle.
The extra cycle only matters when the channel side waits for a free bank.

The data side (``bb_ingest_data``) checks each joined vector against N_sc
and the state of its bank in the join cycle, and tags the vector with its
bank and lane. It also zeroes entries 4 to 7 of every vector of a 4-antenna
packet in its capture stage, so the rotation never sees what a source left
there.

Sorted QR
---------

``bb_qr`` scales the columns, computes their exact sort keys and ranks the
present columns with six pairwise compares. The working matrix has 12 rows,
one per receive antenna and one per stream, and 12 complex columns, four of
H and eight of Q^H. In zero-forcing mode the four stream rows stay empty. In
MMSE mode the sort places the regularization d of sorted stream k at row
n_rx + k, column k, right below the antenna rows, so the array decomposes
[A; D] and the D rows pick up their Q^H part on the way (which is never
written out). The matrix goes through the 14 steps of the Givens schedule.
Each operation of a step is a CORDIC vectoring of 16 iterations with rotation
cells that apply the same directions along the row, followed by a shift-add
gain correction. A matrix takes ``QR_LATENCY`` cycles from its request to its
row, 8 for the scaling, 2 for the sort, ``QR_OP_LAT`` for each step and 2 for
the row. With steps of 12 stages that is 180 cycles, within the 190-cycle
limit, and the same in both modes and at every shape.

The schedule overlaps the columns. Row i works on columns 0 to min(i, 3) in
turn, and at each column it takes a phase vectoring and then waits for a
Givens pair that consumes it as the second row. Each step pairs, per column,
the rows that took their phase there in an earlier step, in ascending order,
and then gives every row that still needs one its phase vectoring. A row thus
moves to column 1 as soon as it has been paired at column 0, while column 0
is still being reduced. With 12 rows this gives the 14 steps of the table in
CORDIC QR of the specification, against the 16 that finishing each column
first needed for eight rows. Step 0 holds 12 phase vectorings and step 13 a
single pair. Every row takes part in at most one operation per step, so the
operations of a step run side by side in one ``bb_qr_op`` with a vectoring
unit each, at their own columns.

The schedule is not written out by hand. The constant function ``qr_plan`` in
``bb_qr_pkg`` runs the rule on ``QR_ROWS`` rows (the configuration's antennas
plus ``BB_STREAMS``) and gives ``QR_STEPS`` and the per-step tables
``OP_PHASE`` and ``OP_LEAD`` (rows that take a phase vectoring, rows that lead
a pair), ``OP_COL`` (the column of each row's operation) and ``OP_PARTNER``.
``bb_qr`` stops the elaboration if the result has the wrong shape: a row in
two operations of a step, a pair whose first row is not the lower one, or,
with 12 rows and 4 columns, anything but 14 steps, 42 phase vectorings, 38
pairs and the first three steps of the specification's table.

The D and D2 tables of the specification are functions of the modulation in
``bb_qr_pkg`` (``qr_mmse_d`` and ``qr_mmse_d2``). D enters the working matrix as it is, because the working words
have the 14 fraction bits of the table. Entries other than the D rows, the H
columns of present antennas and the identity on rows 0 to n_rx - 1 are zero,
and so are all absent rows.

The scaling front end (``bb_qr_scale``) has eight stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input register
   * - 2
     - column gains gc_j = g x NORM[m_j], rounded to 16 bits
   * - 3
     - h x gc_j as two half products, on the low and the high byte of gc_j
   * - 4
     - sum of the half products and the rounding constant of 13 + s_j - e
       places, shift, saturate to 20 bits
   * - 5
     - three partial products of every square
   * - 6
     - squares
   * - 7
     - sums over two antennas, low and high fields apart
   * - 8
     - keys, the sums of the four antenna pairs, and the zero-column flags

Stage 1 clears the entries of absent antennas (at or above n_rx), so they
add nothing to the norms and the rows of absent antennas enter the working
matrix as zeros. The scaled columns have 20 bits and R has 21 bits, both
with 10 fraction bits. The exponent e
of the noise scale and the five extra gain bits s_j of 4096-QAM only move the
rounding point of stage 4. Stage 3 multiplies each sample by the low and
the high byte of its column gain and keeps both half products, because the
whole product from the gain register, which drives every row, was one of the
longest paths of the top. Stage 4 adds the two with the rounding constant
2^(s-1) of the selected place s in one sum, then shifts and saturates, so e
and s_j only select the constant and the shift. This gives the same bits as
rounding the whole product. For example, a 16-QAM column at e = 2 rounds at
11 places, and a 4096-QAM column at e = 0 at 18.

A 20-bit square in one stage would be a 20x20 multiply. Each word is
therefore split as a = a_hi x 2^10 + a_lo, with a signed 10-bit high half and
an unsigned 10-bit low half. Stage 5 forms a_hi^2, a_hi x a_lo and a_lo^2,
each about a 10x10 multiply, and stage 6 adds them. The two outer products do
not overlap and are simply concatenated, so the only add is that of the
mixed term at bit 11, 28 bits wide. A norm is the sum of 16 squares of at
most 2^38 each and takes 43 bits. A column saturated at -2^19 in all 16 real
parts reaches 2^42 exactly, and it must still sort as the strongest, so no
bit can be dropped. The norm is kept as a 20-bit low field and a 23-bit high
field that are summed apart, so no adder of the norm is wider than 24 bits,
and the sort compares the two fields in parallel. Stage 7 sums the four
squares of each antenna pair, and stage 8 the four pair sums with the carry
of the low field.

In MMSE mode the key is norm_j + D2[m_j]. D2 is below 2^20 and joins the low
field as a fifth term of the first antenna pair's sum in stage 7, which
widens that sum by one bit, and its carry reaches the high field in stage 8
with the others. No adder grows and no compare spans the key, and a
saturated column still gives a high field of at most 2^22. The row needs to
know which streams have a norm of exactly zero. A norm is zero exactly when
every real part of the column is, so stage 8 flags a column whose scaled
entries are all zero, and the flag travels with the row order to the row
unit, which writes r_diag = 0 for such a stream in MMSE mode. The array's
diagonal there is about d, and the rule keeps ``zero_diag`` the one marker of
a zero stream in both modes.

We run up to two CORDIC iterations per pipeline stage. One iteration per
stage would make each of the 14 steps 18 stages long and the QR latency 264
cycles, over the 190-cycle limit. A step has ten CORDIC stages and two of
gain correction, 12 cycles (``QR_OP_LAT``):

.. list-table::
   :header-rows: 1

   * - Stage
     - Rotation cell
     - Vectoring unit
   * - 0
     - pre-rotation and iteration 0
     - pre-rotation and iteration 0
   * - 1
     - iteration 1
     - iteration 1
   * - 2
     - iteration 2
     - iteration 2
   * - 3
     - iteration 3
     - iterations 3 and 4
   * - 4 to 7
     - iterations 2s - 4 and 2s - 3
     - iterations 2s - 3 and 2s - 2
   * - 8
     - iterations 12 and 13
     - iterations 13 and 14, signs only
   * - 9
     - iterations 14 and 15
     - none
   * - 10, 11
     - gain correction
     - none

``qr_rot_count`` and ``qr_rot_first`` in ``bb_qr_pkg`` give this split from
``QR_STAGES``, and both cells follow them. Release 3.0 had nine CORDIC
stages, of which only stages 0 and 1 ran a single iteration, so a step took
11 cycles. The overlapped schedule has two steps fewer, and we spent the
cycle this frees in each step on the vectoring, which missed 480 MHz by
about 100 ps in the top's synthesis. Its early two-iteration stages were
the hardest to time when the unit was synthesized alone at a tighter clock,
so stages 2 and 3 now run one iteration each. A single-iteration stage is a
plain 28-bit add.

The vectoring cell runs one iteration ahead of the rotation cells, so each
rotation stage takes its direction bits from its own registers. Two
iterations in a row would chain two 28-bit carry-propagate adds in one cycle,
so each two-iteration stage forms its result in one sum instead. The first
iteration gives v1 = v + a + c, where a is u >>> s or its complement and c
its carry-in. As long as that sum does not wrap, v1 >>> (s+1) equals (v >>> (s+1)) +
(a >>> (s+1)) plus the carry out of the low s+1 bits of v + a + c. The
second iteration's u2 is therefore u plus four shifted words, each
complemented or not by the direction registers, plus a few single bits. Only
that carry comes late, from an add of at most 16 bits, and it joins the sum
as one bit (v2 likewise). Stage 0 folds the pre-rotation into iteration 0 in
the same way, as plus or minus u plus or minus v. The range assertion of
each stage guards the no-wrap condition, and a second assertion compares
every stage with one or two calls of ``qr_iter``.

The direction registers of each rotation cell carry a ``keep`` attribute.
Synthesis would otherwise join the equal copies of all cells of a step into
one register, whose fan-out set the stage's path.

The vectoring cell cannot do the same, because its second direction is the
sign of its first iteration. Each of its two-iteration stages forms the
second iteration for both possible directions at once, each as one sum of
the stage inputs, and the sign of the first iteration, one add, only picks
one of the two. The two candidates are kept apart by a ``keep`` attribute,
because synthesis would otherwise share one adder between them and put the
late choice in front of it. The last stage hands on signs alone, so it keeps
only the two candidate signs and no words.

The sign of the stage input sets the first direction, and it used to
complement both addends of every sum, 30 loads or more on one register bit.
A stage therefore now forms its first-iteration sign and both candidates
for each value of that sign, with the complements fixed, and the input's
sign only picks among the finished results at the end of the cycle. For
example, stage 4 (iterations 5 and 6) has four candidate pairs and two
first-iteration signs instead of two and one. This costs about 300 um2 per
unit and is the same arithmetic, so the results and directions of every
stage are unchanged.

The gain correction multiplies by 39797 / 2^16 with shifts and adds in two
stages. Its low sum is 36 bits wide with 28-bit words, wider than the 32-bit
add we otherwise allow in a stage. It is a carry-save sum of four terms that
ends in one carry-propagate add. After layout the rotation cell, this path
included, has 129 ps to spare at the slow corner (``make pnr-bb_cordic_rot``),
so we left it in one stage.

Because the QR only needs one matrix every second cycle, a matrix travels as
two half-matrices on consecutive cycles. Every rotation cell serves both
halves with directions that the vectoring cell holds for the two cycles. The
working matrix has 12 complex columns (4 of H and 8 of Q^H), so each half has
six: the lead half holds the H columns and Q^H columns 0 and 1, and the trail
half Q^H columns 2 to 7. Every vectored column is an H column, so it always
travels on the lead cycle. An even split needs the fewest cells. Sending the
four H columns alone on the lead cycle and the eight Q^H columns on the trail
would size every row of cells for eight columns, which is 944 rotation cells
instead of the 708 we have (252 in the 42 phase vectorings, 456 in the 38
Givens pairs), with 80 vectoring units. Each field of the output row is
loaded from the half that carries it.

Absent rows (at or above P, with P = n_rx, or n_rx + N_s in MMSE mode) must
come out of every step exactly as they went in, because a CORDIC vectoring
of (x, 0) is not an identity. Such a row is zero throughout, and a phase
vectoring of zeros gives zeros, so the phase vectorings need no select. A
pair with an absent second row would rotate its first row, though. The first
row of a pair is the lower one, so it can only be absent together with its
second row. The 32 pairs whose second row can be absent keep their first row
in a delay line of the step's length and select it, and zero for the second
row, when that row is absent.
The sort computes the mask of present rows, which travels with the row
order, the mode and the zero-column flags, and each step uses its copy at
the step's output. Rows 0 to 3 are always present, and the Q^H entries of
absent antennas stay exactly zero. Assertions in every step check that the
absent rows enter as zeros, that the present rows are a prefix, and that the
entries left of each operation's column are zero and a pair's entries at its
column are real.

The working words are 28 bits. They carry four guard bits below the 20-bit
scaled entries, and the rest is headroom for the CORDIC gain of 1.65 and a
column norm of up to sqrt(16) = 4 times the largest entry, which peaks at
about 6.6 x 2^23, below the 2^27 of the word. A D entry is below 2^14 and
adds next to nothing to a column's norm. In an earlier version
without guard bits, every flooring shift lost up to one LSB, small R entries
came out biased high, and the reference model's bit error rate on 4x4 16-QAM
was 12 percent above the floating-point K-best at 18 dB (5,000 vectors per
point, ``dv/py/bb_accuracy.py``). With the guard bits the gap is within 3
percent at 18, 20 and 22 dB.

Rotation
--------

``bb_rotation`` forms z = Q^H y with 128 products per clock, sums them over
the eight antennas, rounds and saturates, and multiplies by g. A packet with
four antennas needs no case of its own, because the ingest gives zeros for y
of antennas 4 to 7 and the QR writes zeros in their Q^H entries. The eight
stages of one sorted stream are:

.. list-table:: Rotation stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - copy of y and of the stream's Q^H row
   * - 2
     - 16x8 half products on the signed high and unsigned low byte of each
       Q^H entry
   * - 3
     - complex product per antenna, the four shifted halves of each part in
       one sum
   * - 4, 5
     - antenna pairs, then quads
   * - 6
     - z with the rounding constant, and the saturation flags of t
   * - 7
     - t x g, t chosen between the bits of z and its limits
   * - 8
     - y~ rounded at 12 - e places and saturated to 22 bits, zero past N_s

In the top, y comes from the channel memory's output register, and each of
its bits feeds 64 half products across the four streams. The first stage
therefore only copies y into every stream, and its copies carry a keep
attribute so that synthesis does not merge them. The multiply by g has the
same problem, so each of its eight multiplies takes g from its own kept
register, loaded one stage earlier. Without these copies synthesis of the
rotation missed 480 MHz by 163 ps on the multiply by g, and the input
paths were 69 ps short. With them the layout estimate of synthesis meets the
clock with 12 ps to spare (112,562 cells, 22,277 of them registers).

For y~ the product t x g is shifted by all but the last place first, as in
the QR's scaling, so the exponent only selects the shift. The rotation may only grow by an even number of cycles, because a
lane's two-cycle phase is fixed against the join cycle. Eight stages are the
six of the four-antenna design, one more level of the antenna tree and the
copy stage.

The rotation also gathers the 48 a-priori bits of every tree row in sorted
order, so each level receives exactly its own a-priori LLRs. Each sorted
stream has a datapath of its own (``bb_rotation_stream``, 32 products), and
the lane request with its a-priori bits travels beside them in
``bb_rotation_side``, which also delays g, its exponent and N_s to the stages
that use them. The four streams are identical, so layout takes one of them.

Word formats
------------

From the column scaling on, every value is in noise-normalized units, in which
the noise has unit variance per complex dimension and the constellation points
are odd integers. The word sizes therefore follow the SNR and not the input level.
4096-QAM needs the most. Its accuracy points are at 44 and 50 dB, and at 50 dB
1/sigma is about 2,000 at the test inputs' level, far beyond the 256 that UQ8.8
reaches. The descriptor therefore gives g as a UQ8.8 mantissa and a 3-bit
exponent e. The exponent only moves the rounding point of the column scaling
and of the multiply by g in the rotation, so no product grows beyond 16 x 16
bits. Our generators (``dv/py/bb_gen.py``) take the smallest exponent whose
rounded mantissa fits in 16 bits, which keeps the most mantissa bits, and they
raise an error for a 1/sigma that the register cannot hold.

The hard case is a packet in which QPSK and 4096-QAM users share a subcarrier.
At one g a QPSK column is about 37 times larger than a 4096-QAM column (the
ratio of their NORM values), so the QPSK column sets the integer bits and the
4096-QAM column sets the fraction bits.

.. list-table:: Word formats
   :header-rows: 1

   * - Value
     - Bits
     - Fraction bits
     - Magnitude limit, noise units
   * - gc
     - 16, unsigned
     - 8 - e, at 4096-QAM 13 - e
     - (a gain, not in noise units)
   * - scaled columns a
     - 20
     - 10
     - 512
   * - R
     - 21
     - 10
     - 1,024
   * - CORDIC working words
     - 28
     - 14
     - 8,192
   * - y~ and residuals b
     - 22
     - 10
     - 2,048
   * - q
     - 16, unsigned
     - 8
     - 256, larger ``|e|`` clips
   * - metrics c and a
     - 20, unsigned
     - 4
     - 65,536

At 4096-QAM gc keeps five more fraction bits. There gc = (g NORM + 2^10) >> 11
and a = sat20(round(h gc, 18 - e)). With the plain 16-bit gc of the other
modulations, the gc of 4096-QAM would only run from 627 to 1,254, and its
rounding would be a gain error of up to 8e-4 on the whole column. A gain error
eps costs eps^2 times the SNR, which is up to 1.7% of the noise variance
between 45 and 50 dB at the worst mantissa. With the five bits the largest gc
is 40,127, still 16 bits, and the loss is 0.002% (both ``make fixed-point``).

The table gives the sizes that ``make fixed-point`` measured at 50 dB in
packets with two QPSK and two 4096-QAM users, on four and on eight antennas
(20,000 i.i.d. Rayleigh vectors each, the residuals from the floating-point
K-best on the first 1,000).

.. list-table:: Sizes at 50 dB, QPSK and 4096-QAM users, noise units
   :header-rows: 1

   * - Value
     - 4x4, 99.99th percentile
     - 4x4, largest
     - 8x4, 99.99th percentile
     - 8x4, largest
     - Limit
   * - scaled columns
     - 294
     - 394
     - 295
     - 394
     - 512
   * - R diagonal
     - 325
     - 351
     - 467
     - 496
     - 1,024
   * - R off-diagonal, per part
     - 312
     - 374
     - 308
     - 358
     - 1,024
   * - y~, per part
     - 972
     - 1,206
     - 1,100
     - 1,295
     - 2,048
   * - residuals, per part
     - 1,126
     - 1,305
     - 1,337
     - 1,436
     - 2,048

The columns do not depend on the antenna count, but R and y~ collect the
energy of every antenna, so on eight antennas they grow by up to the square
root of two. The 21st bit of R covers that. In the 8x4 packet R keeps 6.3 dB
of headroom and would reach its limit at about 56.3 dB, and none of the
bit-exact R of 20,000 vectors was clipped. With ``--vectors 100000
--tree-vectors 500`` the study takes R to 507 and the residuals of the first
500 vectors to 1,681, so the residuals' headroom there is nearer 1.7 dB. The first limit is now the scaled
columns' (sat20), at about 52.3 dB for four users on either antenna count,
then y~ and the residuals (sat22) at about 53.1 dB on eight antennas and
53.9 dB on four. A 23rd bit in y~ and b would therefore gain nothing before
the columns clip.

Fewer users raise each one's power at the same SNR, because the SNR is the
received power per antenna. A lone QPSK user at 50 dB (4x1 or 8x1) reaches
779 in its scaled column, which clips above about 46.3 dB on either antenna
count, and on eight antennas its R reaches 1,104, over the 21-bit limit above
about 49.3 dB. With one QPSK and one 4096-QAM user (4x2 or 8x2) the columns
clip above about 49.4 dB, and on eight antennas the residuals reach 1,766, the
largest of every shape, with 1.3 dB of headroom.

The metric parts keep the rules they had. The square's input q clips ``|e|``
at 256, and c saturates at 65,536. Only children with the wrong QPSK point get
there (``|e|`` is then about twice a QPSK diagonal, up to about 1,200 at
50 dB), and at the reset LLR shift any key difference over 32 already gives
the largest LLR.

The rounding losses below are the error power that each step adds, as a share
of the noise variance, in packets of four 4096-QAM users at 50 dB, the worst
case (``make fixed-point``, 20,000 vectors each). The 10-bit columns show the
chosen formats, the 8-bit column the fraction bits of the earlier release on
four antennas for comparison.

.. list-table:: Rounding losses at 50 dB, 4096-QAM, percent of the noise variance
   :header-rows: 1

   * - Step
     - 4x4, 10 fraction bits
     - 8x4, 10 fraction bits
     - 4x4, 8 fraction bits
   * - column scaling
     - 0.17
     - 0.17
     - 2.77
   * - R
     - 0.09
     - 0.09
     - 1.39
   * - rotation (t at 14 fraction bits, then y~)
     - 0.27
     - 0.29
     - 0.27
   * - all three, floating-point QR
     - 0.52
     - 0.55
     - 4.44
   * - bit-exact QR and rotation, worst tree row
     - 0.68
     - 0.82
     - not measured

The rotation's share comes from t, whose 14 fraction bits of full scale are
multiplied by g, so it grows with the SNR and would reach 1% at about 56 dB.
On eight antennas t sums twice as many rounded Q^H entries, which adds a
little. The bit-exact row also holds what the CORDIC leaves. Its 16 iterations
resolve an angle to about 2^-15, so near the top of the range R is off by
several LSB, and the eight-row QR adds a Givens round to every column. The QR unit bench (``dv/qr/qr_ref.py``) allows for it with a term
of 1e-4 of the largest column norm in its R tolerance. In the mixed packets
the bit-exact share is 0.48% on four antennas and 0.58% on eight.

The study's bit-exact QR and rotation (``dv/py/bb_qr_fixed.py``) is our own
NumPy reading of the specification, which runs over all vectors at once.
``make fixed-point`` first holds its row fields against the C++ model on
6,800 subcarriers of four and eight antennas, random and full scale. Note
that on eight antennas a column equal after scaling to the one sorted below
it left 1 to 3 LSB on the diagonal in each of the few dozen cases the corner
generator drew, where on four antennas it finds exact zeros. The 8-antenna
corner packets therefore carry such subcarriers with their small diagonal,
and their zero diagonals come from zero columns.

The accuracy test runs 4096-QAM at 44.0 and 50.0 dB, where the floating-point
K-best gives bit error rates of 1.09e-2 and 9.02e-4 on 20,000 vectors each
(``make accuracy-sweep MOD=5``). The rate hardly moves between 49 and 49.5 dB
(1.22e-3 at both), and 50 dB is the first point we measured below 1e-3.

K-best lanes
------------

A lane (``bb_lane``) is the K-best engine, the survivor memory, the LLR unit
and two context buffers. A vector enters in a phase-low cycle and leaves 120
cycles later.

The engine (``bb_kbest_engine``) chains ``levels`` copies of
``bb_kbest_level`` with identical parameters. Everything row-specific (the row
number, R values, modulations, zero-diagonal bits and a-priori bits) travels
with the list, so every level is the same module. At the product's K, window
and level latency the engine places the levels through
``bb_kbest_level_product``, a copy without parameters and with flat ports,
which Verilator's hierarchical build compiles once for all sixteen. In the
product a level takes 14 cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - multiples r x 0 .. r x 63 of the row's diagonal
   * - 1, 2
     - parents 0..7, then 8..15, enter the expansion; the a-priori cost of
       every point is built in cycle 1
   * - 1 to 4
     - slice, residual and a-priori add, square, metric (``bb_kbest_expand``)
   * - 5, 6
     - all-pairs rank of each pair of parents' 32 candidates, keep 16
       (``bb_kbest_rank``)
   * - 7 to 10
     - two rank-merge rounds within each half (``bb_kbest_merge``)
   * - 11
     - the list of parents 0..7 waits one cycle for that of parents 8..15
   * - 12, 13
     - last merge round, with the residual update (``bb_kbest_update``)
       running beside its compare, then the one-hot select

Two points differ from the plan. The r multiples are built in the level's own
first cycle, because level 1 receives the request in the same cycle as its
list, so there is no earlier cycle to build them in. The update shares a cycle
with the last merge, so the select picks already updated survivors.

Neither the multiples nor the slice start with a row select. The previous
level (the engine, for level 1) hands over r of the row beside the diagonal,
and each parent's residual of the row is picked as the list arrives. A level
loads the next row and its r into its last context register, so both reach
the next level straight from a register.

The slice compares b with r x t for every integer t from -63 to 63, so one
count gives both the nearest point and the side of it on which b lies. Each
multiple keeps the 22 bits of a residual and one flag for its upper bits. A
flagged multiple lies beyond every residual and leaves ``|e|`` far above the limit
of q, so the flag alone settles its comparison and its q. The thresholds at
and beyond the outer points of
the row's own modulation are forced, so the count stays on the axis and no
clamp follows it. The nearest point is kept as its offset u from the centre
of the axis (-2^(m-1) to 2^(m-1) - 1). Its PAM index is u with bit m - 1
inverted, and ``|s|`` is 2u + 1 or -2u - 1, so the children, their signs and
their odd magnitudes need no adder beyond the zigzag step. Once the short
side runs out of points, child j is point j counted from the edge. For
example, a 4096-QAM row with b = 62r has the nearest point +61 and the
children +61, +63, +59, +57 and on down, because the tie between +61 and +63
goes to the lower point.

R entries have 21 bits. The multiples of r and the products of the update
(r_jk x s for every odd magnitude) are 28 bits wide, one bit more than
2^20 x 63 with its sign needs, so no product is cut. The update subtracts at
29 bits and saturates the result to the 22 bits of a residual.

The level is generic in K (a power of two from 2 to 16) and in the window W
(1 to K). Each half of the list is K/2 parents. They are ranked in groups of
two parents (one parent when K = 2), and a group shorter than K is filled up
with missing children. The group lists of a half are then merged in pairs,
which takes log2(K/4) rounds, none for K of 2 or 4. The work needs
10 + 2 x rounds cycles, and the half lists pass a plain register delay after
the last round that makes the level exactly ``level_latency`` cycles long.
The latency must be even, because the two halves keep their phases. The
product runs at 14 cycles and the reduced build at 10, with no delay. At
14 cycles the delays are:

.. list-table:: Level sizes
   :header-rows: 1

   * - K, W
     - Groups per half
     - Rank inputs, kept
     - Merge rounds
     - Delay at 14 cycles
   * - 16, 16 (product)
     - 4
     - 32, 16
     - 2
     - 0
   * - 8, 5
     - 2
     - 10, 8
     - 1
     - 2
   * - 4, 3
     - 1
     - 6, 4
     - 0
     - 4
   * - 2, 2 (reduced)
     - 1
     - 2, 2
     - 0
     - 4

Parent pointers are log2 K bits inside the level and in the survivor memory.
The record at the level's port (``bb_surv_rec_t``) keeps the four parent bits
of the largest K, and a smaller build leaves the upper ones zero.

Every comparator sees the 21-bit metric (the invalid flag above the key) and
takes the earlier list entry on a tie, so the order (key, parent position,
Schnorr-Euchner rank) comes from list order. Missing children get the largest
key, so every list that a rank or merge stage sees is sorted, valid or not.
Between vectors the level's list slots carry no valid parent.

The lane's ``phase`` (``cycle_parity`` of the top, inverted for lane 1) goes
into no logic of the level except registers of its own: ``phase_local``,
which enables the slot and stage registers, and one ``upper_half`` bit per
expansion, which selects the lower or upper half of the parents. They are
loaded with the phase of the next cycle. The phase holds in reset and
toggles from the first cycle after it, so that is the input itself in reset
and its inverse otherwise. The parent selection and the first expansion stage
take about 1.7 ns, which left no room for the 600 ps that a level alone sees
on its input, so these paths now start at a register inside the level. The
level asserts every cycle after reset that the copies match the input, and
a bench that drives ``phase`` must hold it in reset as the top does.

The survivor memory (``bb_survivor_mem``) keeps the K (parent, symbol)
records of levels 1 to 7 for every vector in flight, each level in its own
one-port RAM written in phase-low cycles and read in phase-high cycles. Depths
fall from 50 to 7 records toward the leaf, 28,656 bits per lane in the product.
The reduced build, with its shorter levels, keeps 36 to 5 records, 1,716 bits
per lane. At the leaf the K parent pointers are followed
back two levels per cycle. Histories are never moved.

The LLR unit (``bb_llr_unit``) turns the key distance of every leaf entry to
the best one into a magnitude while the paths are traced, then picks the first
entry that disagrees with the best path on each bit, sets the sign from the
best bit, removes the a-priori LLR in extrinsic mode and places the LLRs in
user slot order.

Output
------

``bb_output`` merges the lanes, forms the timestamp over two stages (one
32-bit carry chain each), and writes a 65-slot buffer (``bb_ram_1r1w``) that
is read one beat ahead behind two head registers. An arrival passes straight
through when the buffer is empty. That decision looks only at the arrival,
the drop span and the occupancy, because an empty buffer has nothing to pop,
so TVALID never depends on TREADY. A data beat is written only with two slots
free, so a slot is always left for a marker. The drop decision counts every
held beat, including the presented one, less a beat accepted in the same
cycle. The newest marker is extended wherever it sits unless it is the beat on
the port. The drop counts saturate at 2^32 - 1: each sum is one bit wider than
the count, and its carry forces all ones.

Registers and time base
-----------------------

``bb_regs`` decodes APB4 accesses, which complete in the cycle PENABLE is high.
Read data and PSLVERR are registered in the setup phase and are zero outside
the access cycle, so PRDATA, PSLVERR and PREADY are all flops. A read
therefore returns the value of the setup cycle, and a TIME_LO read captures
the upper half at the end of the setup cycle. The two capture flops have no
reset, because a host may place the setup phase in the last cycle of reset
and complete the access in the first cycle after it, and that read must
return the reset value. Writes still take effect at the
end of the access cycle. Events set sticky STATUS bits, update LAST_EVENT and
count in the cycle they arrive, so a W1C or a counter clear in the same cycle
loses to the event. Three events arrive late on purpose. The queue registers
the 64-bit deadline compare before it sets a miss pending, because the result
would otherwise run on into the leave condition and the compaction of the
queue. Missed and skipped descriptors wait in pending flags that are issued
one per cycle and code, so each gets its own count and packet id, and a miss
and a skip can be issued in the same cycle. OVERRUN is
registered in the output, because its drop decision depends on TREADY of the
same cycle. The specification lists the delay of each code. The time load
leaves as a registered pulse. The noise scale is written as one word (DESC_G), the mantissa g in bits 15:0
and the exponent e in bits 18:16, and both are held with the other descriptor
fields until the push. In the queue e stays beside g. The channel side copies
it into the QR request, where ``bb_qr_scale`` delays it to its rounding stage,
and the data side into every vector, where ``bb_rotation_side`` delays it to
the last stage of the rotation. The descriptor push is decoded in the access cycle, so the queue holds the new
descriptor from the end of that cycle and an opening vector that waits for it
is joined at the next edge. DESC_NRX is the one staging register that does
not reset to zero. It resets to 4, so a host written for release 2.0 still
describes its 4-antenna packets. The register keeps any 4-bit value, and the
queue refuses a push whose N_rx is neither 4 nor 8, like the other invalid
fields. Bit 8 of the same register is the QR mode (1 for MMSE). It resets
to 0, so a host that never sets it keeps the zero-forcing QR, and it is
staged and pushed like the other descriptor fields. PRIOR_WAIT goes
straight to the data side without a shadow copy, so a new value applies to
the vector that is waiting from the edge after the write. ``bb_timebase``
passes a load straight through, so the loaded value is seen in the cycle after
the APB write. ``include/bb_mimo_regs.h`` is the register map for software.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Mapping
   * - channel memory
     - 2 x 4096 x 1,384
     - ``bb_ram_1p`` with column registers, 72 macros fakeram7_2048x39 per
       bank
   * - survivor records, levels 1 to 3
     - 50, 43, 36 x 144 per lane
     - ``bb_ram_1p``, fakeram7_64x256
   * - survivor records, levels 4 to 7
     - 28, 21, 14, 7 x 144 per lane
     - flops (each under 4,096 bits)
   * - a-priori beat and metadata
     - 59 x 361 per lane
     - ``bb_ram_1p``, fakeram7_64x256
   * - lane context
     - 56 x 44 per lane
     - flops
   * - output buffer
     - 65 x 425
     - ``bb_ram_1r1w``, fakeregfile_128x64

Several flop arrays are not a power of two deep (survivor levels 4 to 7 hold
28 to 7 records, the lane context 56). The wrappers return zero for a read
past the end, so synthesis and simulation agree on addresses the design never
uses, and an assertion in each wrapper checks that no such address is used.

Verification
------------

The reference model (``dv/model``) is a bit-exact C++ model written from the
specification alone, called through DPI-C. It has unit entry points (QR,
rotation, one lane with its per-level lists) and a whole-block model that the
top-level scoreboard feeds with what the monitors see accepted. NumPy
(``dv/py``) generates channels and noise from named seeds and holds the
floating-point K-best, exhaustive ML and a floating-point sorted QR.

The top-level testbench (``dv/tb``) has line-paced sources with gaps for the
channel estimator and the FFT, a decoder sink with stalls and a-priori return,
and an APB host. Its scoreboard compares every output beat in order with the
model, checks markers against the vectors they account for, checks every
timestamp against its vector's input cycle and the latency of every vector,
and checks the event counters.

The corner-case tests read their packets from case files in
``dv/tests/cases`` (``corner_*.txt``), which ``dv/py/bb_corner_cases.py``
writes from named seeds and checks against the model's QR as it goes, for
example that a zero diagonal lands on the sorted position the case names.
The 8-antenna files (``corner_rx8_*.txt`` and
``corner_qam4096_rx8_mixed.txt``) end their packet lines in N_rx and give
eight antennas on every h and y line. Their checks use our NumPy bit-exact QR,
for example that a column at -32768 in every part sorts as the strongest and
that no R part clips in the QPSK and 4096-QAM packet at 50 dB.
Besides the scoreboard, these tests run the model's lane on every ready
vector again and take the best path from its final list. Every LLR must carry
that path's bit as its sign, and an exact key tie with the counter-hypothesis
must give magnitude 1.

Every unit ends with concurrent assertions on its handshakes, buffers and
invariants. They use the synchronized reset in ``disable iff`` and check
datapath values only where a valid bit that reset clears marks them, so they
hold from the first cycle after reset and from a random start state, and no
testbench switches them off. Most datapath registers have no reset, so the
valid bit carries the check. For example, the LLR sign check of
``bb_llr_unit`` only looks at a beat with ``out_valid`` high. The expansion,
rank and merge units have no reset at all, so their checks start at an input
and look at the matching output a fixed number of cycles later. A few checks
read values across the reset edge and take them from the first cycle after
reset: source stability, the QR input ready, the lane phase and the time
base.

Unit benches cover the hardest units: the input slice with random valid and
ready on both sides (``unit_slice``), the QR against a floating-point QR
(``unit_qr``) and bit-exactly against the model (``unit_qr_exact``), the
engine against a brute-force search at the product size and at K = 2, W = 2,
K = 4, W = 3, K = 8, W = 5 and K = 8, W = 3 (``unit_kbest``, ``unit_kbest_k2``,
``unit_kbest_k4_w3``, ``unit_kbest_k8_w5``, ``unit_kbest_k8_w3``), the lane
bit-exactly against the model with the survivor lists of every level, at the
product size and at K = 2 (``unit_lane``, ``unit_lane_k2``), the survivor
memory and LLR unit with a replayed engine (``unit_lane_units``), and the
front end, output and registers (``unit_front``, ``unit_output``,
``unit_regs``). At K = 8, W = 3 a ranking group holds fewer than K
candidates, so only that bench fills the rest of the group with invalid
entries.
The two K = 2 benches run at the reduced build's 10 cycles per level, with
no delay in the level, and the others at the product's 14.

.. list-table:: Test plan
   :header-rows: 1

   * - Requirement or case
     - Test
   * - 4x2 QPSK end to end, bit-exact
     - ``top_qpsk_4x2``
   * - second packet preprocessed while the first is detected; 4x2 then
       mixed-modulation 4x4
     - ``top_back_to_back``
   * - one vector per clock over 4096 subcarriers, latency of every vector
     - ``top_full_rate_4096``
   * - QR of N subcarriers within 2N + 200 cycles, 4x4 and 4x1
     - ``top_qr_time``
   * - reset in mid-packet with the sources running, access in the first
       cycle after reset, framing example, on the product and on the
       reduced build with 16 subcarriers
     - ``top_reset_mid_packet``, ``top_reduced_reset_mid_packet``
   * - random start state
     - ``top_random_init``, every unit bench
   * - drop count of a marker saturates at 2^32 - 1
     - ``unit_output``
   * - decoder stalls of 64 and 65 cycles, across short symbols, mid-symbol
       overrun
     - ``top_stall_tolerance``, ``unit_output``
   * - two-pass iterative packet, missing and stale a-priori beats
     - ``top_apriori``
   * - bounded a-priori wait: W = 0, a beat one cycle inside and one cycle
       past the limit, unflagged vectors never wait
     - ``unit_front``
   * - a-priori wait counted while a flagged opening vector waits for its
       descriptor or the enable, running out before and after the push or
       the enable write
     - ``top_first_cycle``
   * - no combinational path from an input port to an output port: TREADY
       and the APB outputs unchanged when the inputs move within a cycle
     - ``unit_slice``, ``unit_regs``
   * - error outcomes and event counters
     - ``top_errors``, ``unit_regs``
   * - every modulation, 1 to 4 streams, both norms, both LLR modes
     - ``top_all_modulations``, ``unit_lane``
   * - survivors exactly the 16 smallest, metrics never decrease, LLR signs
     - ``unit_lane``, ``unit_kbest``, assertions in the level and LLR unit
   * - the same selection at other K and windows, the reduced build
     - ``unit_kbest_k2``, ``unit_kbest_k4_w3``, ``unit_kbest_k8_w5``,
       ``unit_kbest_k8_w3``, ``unit_lane_k2``, ``top_reduced``
   * - zero column, rank-deficient and full-scale channels
     - ``unit_qr``, ``unit_qr_exact``, ``unit_lane``, ``top_rank_deficient``,
       ``top_saturation``
   * - exact distance ties in both norms, LLR signs against the best path
     - ``top_ties``, ``unit_lane``
   * - 4x2 packet directly followed by a multi-user 4x4 packet with mixed
       modulations
     - ``top_shape_switch``
