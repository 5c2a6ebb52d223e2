Butterbur-MIMO verification
===========================

We verify the block from ``doc/interface.rst`` alone. The top-level testbench
(``dv/tb``) drives the four ports of ``bb_mimo_top`` with models of the
channel estimator, the FFT source, the LDPC decoder and the APB host, and
every expected value comes from the bit-exact reference model in
``dv/model`` (C++, called through DPI-C). The model was written from the
specification, without the RTL. A handful of units that are hard to reach
from the ports (QR, K-best level, lane, output buffer, registers, input
slice, RAM wrapper) also have a bench of their own.

Testbench
---------

Each input port has a source that plays a queue of beats, with a gap before
any beat and an optional earliest cycle. The sink drives ``m_axis_llr_tready``
from a ready percentage and a list of stalls. The host does APB4 accesses and
keeps the staged descriptor, STATUS bases and IRQ_ENABLE that the checks need.

A monitor at the falling clock edge passes every transfer and register write
to the model in the order the block sees them. The model steps the input
slices and the join once an edge, so it knows when each vector is joined and
what its input cycle is. The bench compares the data and a-priori TREADY
with the model's slice occupancy at every edge.

The scoreboard takes each joined vector from the model and checks every
output beat against it:

* order, framing (subcarrier, symbol, packet id, TLAST) and the timestamp;
* latency, which is L cycles from the input cycle when the output buffer is
  empty, else the cycle after the previous beat left. The bench takes L from
  the configuration it runs (136 in the product, 104 in the reduced build),
  and fails at the start unless the model gives the same L and the design
  stamps a beat L - 2 cycles after its input cycle;
* TDATA and TUSER bit-exact against the model's beat. Where the QR timing
  leaves a vector's readiness open, the model allows the not-ready form as
  well;
* overrun markers, whose count, first and last packet and symbol must match
  the vectors the scoreboard holds, with TUSER bits 39:33 zero.

At the end of a test the bench drains the output, checks that nothing is
left in the scoreboard or the model, and compares every event counter,
STATUS and ``irq`` with the model. The model leaves DEADLINE_MISS and
OVERRUN open, so tests that raise them check those counts themselves. A
vector whose readiness the model left open counts towards NOT_READY when it
came out in the not-ready form, so the bench adds those beats to the
model's count.

The bench also compares every row that the sorted QR writes into the
channel memory with the model's row, bit for bit (``dv/tb/bb_tb_rows.svh``).
It watches the QR's write port inside the top (``qr_out_valid`` with
``qr_out_rsp``) and checks the bank, the subcarrier, R, Q^H, ``perm``,
``mods`` and ``zero_diag``. The model queues the rows in the order the QR
takes the subcarriers, so a partial subcarrier after an early TLAST or a
group mismatch queues none, and neither does a dropped channel. A mismatch
fails the test at the write and names the packet, bank, subcarrier and first
differing field, and so does a write that no row was queued for.

The model can take a start beat some cycles before the block does, so it
holds the block to the claim rule (bank 0 if FREE, else bank 1) only where
neither bank can have changed state in between: no release within 8 cycles
before the claim, and the other bank still held 100 cycles before the
packet's first row. Otherwise every row of the packet must land in the bank
of its first row, and no earlier packet with data or rows unfinished may
hold that bank then. Each test prints how many rows were checked under each
rule. The second rule takes 4 to 16% of the rows of the random seeds and up
to 43% in ``top_rank_deficient``, ``top_saturation`` and ``top_ties``.

At the end of a test the bench waits for rows still in the QR, up to
2 N_sc + 200 cycles after their packet's last channel beat, and fails on any
row not written by then. A reset drops the rows in flight in the block and
in the model alike, and the test prints how many. A test in which rows were
due and none was seen fails. The R headroom checks of the mixed 50 dB
packets and the sort and zero-diagonal checks of the corner, rank-deficient
and saturation tests read the rows that the block wrote. The netlist bench
has no QR write port and runs without the row check.

The row check was tried on a copy of the repository with two planted
faults, each run with ``make test ONLY='^top_'``. A zero R entry (2,3)
failed 36 of the 71 top-level tests of the time, and a Q^H entry of 1 for
absent antennas failed 57, each first at the row check. The second fault
changes no LLR, because the rotation ignores absent antennas, so without the
row check no test fails on it.

The MMSE tests (``dv/tb/bb_tb_mmse.svh``) also hold every row they write to
the rules of the specification directly, without the model. The bench
scales each column by the integer formula, forms its sort key, and requires
the ``perm`` and ``mods`` that the keys give, a zero diagonal exactly where
an MMSE column is zero and a positive one elsewhere. The first diagonal is
the length of the first sorted column of [A; D], so it must lie within
8 + r / 4096 LSB of the square root of that column's key (3 LSB at most on
this version). Where d moves it further than that, the row shows its mode,
and ``top_mmse_desc_bit`` requires this for most of its low-SNR QPSK rows.
The MMSE case files
(``dv/tests/cases/corner_mmse_*.txt``) end their packet lines in N_rx and the
QR mode. ``dv/py/bb_corner_mmse.py`` writes them from the scaling formula
and the sort key alone, with no QR model, so it can build exact key ties.

The bench follows the meeting rules of the specification exactly. The
STATUS bases of a W1C are taken before the events of the write's own edge,
and a counter clear in the model keeps the increments of its own edge. The
model holds a channel start beat while both banks are claimed by packets
whose data is not finished. When both banks are READY, the data side has
reached neither packet and the earlier one is overdue, the model gives up
the earlier packet's channel at that edge and claims its bank three edges
later. It counts the overdue time in the cycles in which the bench saw the
data input slice empty and no data packet open. The model takes a bank's
first READY cycle from the QR's last row write that the bench saw, two cycles after it, because the specification
bounds the QR time but does not fix it. A packet whose rows were not seen
written (the netlist bench) never counts as READY for this.
``top_settings_bank_wait`` holds its third start beat behind two READY
packets whose data comes within the QR bound, so no channel is given up and
the beat takes the settings of the cycle it claims a bank.

The model also tracks the start beat that waits at the channel input and
the opening vector that waits at the join, because each keeps its
descriptor from being stale. A push into a full reduced queue of two such
bank holders evicts the earlier one, whose bank counts as held for two more
edges. The queue must hold both at the push's edge, so a push at the edge
at which the earlier one's data finishes is refused.

Random test
-----------

``top_random_s1`` to ``top_random_s5`` run the same test on the seeds 1 to 5
(``+SEED``). Seeds 1 to 3 load the time base twice while vectors are in
flight, and seeds 4 and 5 only at the end, with 14 packets instead of 10.
The test shuffles a list of episodes and runs them with the sources, the
sink and the host all active:

* packets on four or eight antennas with one to four streams, per-stream
  modulation, either QR mode, N_sc from 1 to 96 and one or two symbols, with new settings
  (norm, LLR mode, shift, clip, a-priori scale) about a third of the time,
  and the next channel sent while the current packet is detected. Stream 0
  takes the six modulations in turn for every shape, and half of the
  4-antenna packets fill the absent vector entries 4 to 7 at random. Inputs
  run with gaps or at full rate;
* iterative packets, whose a-priori beats are on time, late within
  PRIOR_WAIT, late past it, missing, or preceded by a stale beat, and the
  last one sometimes missing. Faults are kept two beats apart, so the bench
  knows the flags of every flagged vector;
* early and late TLAST, vectors past N_sc and early deadlines;
* five checked stalls per seed on full-rate packets of two symbols: three
  over the 64-beat tolerance, whose 65th vector presented is the first of a
  symbol, one in its middle or its last, one shorter and one of exactly 64
  cycles. A marker must come exactly when more than 64 vectors were
  presented (counted from their input cycles), and its first dropped vector
  must be the 65th;
* random TREADY (50 to 100 percent) between the checked stalls;
* an error episode with a full queue: bad descriptors (antenna count codes
  other than 4 and 8 among them), a push to the full queue, a skip on each
  side, a channel after its data, a stray channel packet and stray vectors;
* three resets in mid-traffic (idle, during the channel, in each third of
  the data, while the output drains), with the counters checked before and
  a register access in the first cycle after;
* quiet points, where the counters, STATUS and ``irq`` are checked, and
  STATUS and the counters are cleared and IRQ_ENABLE and PRIOR_WAIT written
  at random;
* time base loads, forward or back, under traffic. The vectors joined before
  a load keep their stamps and the later ones count from the loaded value;
* at the end, loads against three pending deadlines (one passed, one reached
  by counting, one far ahead) with TIME_LO, TIME_HI and DEADLINE_MISS
  checked, then a reset and one last packet.

The QR mode of each packet is drawn from a generator of its own, so the
other draws of a seed are those it made before the mode existed.

SETTINGS is written only once every channel beat has been taken and before
the next channel is queued, because the copy into the packet context happens
when the start beat leaves its input slice, some cycles after its port
transfer. PRIOR_WAIT is written only when no flagged vector is in flight.
``+PACKETS``, ``+STALLS``, ``+RESETS`` and ``+LOADS`` change the number of
episodes, and ``+FIRST_RESET`` the place of the first reset. A new seed is a
new line in ``dv/tb/bb_tests.txt``, for example ``random_s6 +SEED=6``.

Registers and events
--------------------

``top_registers`` reads every register after reset and writes every RW
register with ones, zeros and two patterns, so each field and reserved bit
is seen both ways. Writes to the read-only registers and the counters must
change nothing, and writes to DESC_PUSH and TIME_CMD without bit 0 must
neither push nor load. All 992 unmapped words, with PADDR bits 1:0 varied,
must answer with PSLVERR and zero read data, and then every mapped register
is read again and compared. A descriptor staged with every reserved bit set
runs as a packet, so the staging registers are checked through the datapath.
A second reset, with every register away from its reset value, must restore
all of them (IRQ_ENABLE, LAST_EVENT and TIME_HI at zero, TIME_HI read before
any TIME_LO read), DESC_PUSH and TIME_CMD must read zero, and a counter
clear must leave STATUS and LAST_EVENT as they were.

``top_events`` raises each event code alone between quiet points and checks
all eleven counters, STATUS and LAST_EVENT with the event's packet id: the
refused descriptor's for DESC_INVALID and QUEUE_OVERFLOW, the TUSER id of a
beat dropped for framing, and the packet of the vector, channel or
descriptor otherwise. A flagged vector past N_sc that times out raises
INDEX_ERROR and APRIORI_ERROR at one edge, so LAST_EVENT must name code 4.
An invalid push to a full queue must raise QUEUE_OVERFLOW and DESC_INVALID
with LAST_EVENT at code 8, and an older a-priori beat dropped alone must
name the packet of the vector at the join. With every STATUS bit set,
``irq`` must follow each IRQ_ENABLE bit alone and each W1C bit must clear
only its own bit. A W1C or counter clear at the edge of a dropped vector,
or the edge before, must not lose the event.

``top_event_timing`` measures and checks the cycle of each effect. Edge J
ends cycle J, in which the time base is J. A vector dropped for framing at
its join edge J shows in STATUS to a read set up in J + 1 but not in J, and
``irq`` rises in J + 2, so a W1C or counter clear with its access cycle in
J + 1 clears the event. NOT_READY of a vector joined at J shows to a read
set up in J + 1, and PACKET_SKIPPED of a descriptor it skips to one set up
in J + 2. DEADLINE_MISS of deadline D takes effect two edges late and shows
to a read set up in D + 3. The model keeps its counts as raised and as taken
effect, and a W1C or counter clear removes only what took effect before its
edge.

``top_settings_swap`` writes SETTINGS after a packet's channel start beat
and again in the middle of its data, with a plain and a flagged pass per
packet, and every packet must keep the settings of its own start.
``top_enable`` clears the enable inside a channel and inside a packet's
data. Both run on to their end, and the next start beats wait in their
slices until the enable is set again. ``top_tuser_unchecked`` sends channel
beats after the first with other subcarrier, column and packet id fields,
and vectors with random symbol and packet id after the opening one. Every
vector must come out ready with its own TUSER fields, and no event may be
raised.

Edges of the event and queue rules
----------------------------------

These tests place one request at an exact edge, in several runs that differ
by one cycle, and check what the specification gives there. A test that
needs a fresh queue between runs resets the block.

``top_deadline_edge`` has a descriptor A of deadline D, whose channel the
next packet's skips, leave the queue by its one-vector packet joined at
D - 1, D or D + 1. Only the run at D + 1 leaves A queued in cycle D and may
raise DEADLINE_MISS, which must take effect at D + 2 after A's NOT_READY of
D + 1: a read set up in D + 3 shows it and one in D + 2 does not, ``irq``
rises in D + 4 and LAST_EVENT names code 3 for A.
``top_deadline_edge_skip`` finishes A by the next packet's opening vector
instead, and at D + 1 the miss (raised at D) and the skip (raised at D + 1)
must both take effect at D + 2. ``top_deadline_push`` pushes with the push
edge at D - 2 to D + 1, and ``irq`` must rise in D + 4, D + 4, D + 5 and
D + 6.

``top_event_order`` raises three misses at one deadline and two skips by one
opening vector, which must take effect one per edge, head of the queue
first. ``top_queue_leave`` reads QUEUE_STATUS in J, J + 1 and J + 2 around
the join J that finishes a descriptor whose channel was skipped, and pushes
into the full queue at J - 1, J and J + 1. Fullness is taken before the
cycle and a descriptor that leaves at the push's edge is not evicted, so the
push at J is refused, the one at J + 1 is taken, and the one at J - 1 is
taken only where the descriptor is already stale, and the model's verdict on
each push must match the block's. ``top_queue_leave_skip`` does the same
with the descriptor skipped at J.

``top_queue_stale_data`` fills the queue with four descriptors whose data
comes and whose channels never do, and ``top_queue_stale_missed`` with four
whose packets never come and whose deadlines pass. A push must then evict
the oldest with PACKET_SKIPPED and no QUEUE_OVERFLOW, and the pushed
packet's channel and data must be detected. The ``_reduced`` versions do the
same with the reduced build's two descriptors. ``top_prior_late_beat`` sends
the a-priori beat of a packet's last vector after the packet has finished,
which must be dropped when the next packet's first flagged vector meets it,
and that packet's vectors must join their own beats.
``top_prior_late_beat_reset`` puts a reset of the block between the two
packets while the decoder runs on, and ``top_prior_later_packet`` sends
beats of the vector's own packet, of a packet not in the queue and of a
later queued packet.

``top_queue_random_s1`` to ``_s3`` (and ``top_queue_random_reduced_s1`` on
the reduced build) draw 24 descriptors in rounds from the seed. Among
ordinary packets, each of which must be detected whole, they push
descriptors whose channel, data or both never come, whose data comes before
the channel, whose deadline passes before the channel, and whose beats are
held back until a push finds the queue full. A-priori beats go missing,
come late as strong wrong beats after the next packet has started, or come
early from the next packet, with extrinsic LLRs and a nonzero a-priori
scale, so a join with another packet's beat changes the compared LLRs. The
bench keeps its own queue written from the specification (stale rule,
eviction of the oldest, skips on both sides, refusals) and checks
QUEUE_STATUS, all eleven counters and LAST_EVENT at every quiet point, the
flags of every vector, and that a packet whose descriptor has gone gives no
output. A wrong expectation in this model (the newest evicted instead of
the oldest) failed seed 3 on LAST_EVENT, APRIORI_ERROR and QUEUE_STATUS.
The rounds send each packet's data before the next channel and push only
while at most one bank is held, so no channel is given up and the bench's
queue needs no overdue time. They do not send a push at the same edge as a
channel or data event, a missed descriptor whose start beat waits for a
bank, or a beat of a descriptor that an opening vector skips. The tests
below cover the last two.

Banks taken from packets whose data has not come are checked by the tests
in this table. Each one compares every output vector with the model and
checks the counters, LAST_EVENT and QUEUE_STATUS that the specification
gives. Packets A and B are 4x1 with two subcarriers. Their channels are
READY for at least 300 cycles before the third packet comes, so A is
overdue (2 N_sc + 256 cycles), except in ``top_bank_give_up_deadline``. In
the two ``top_bank_give_up_on_time`` tests only A's channel is, and B's
comes just before N's, so only A is overdue when B's bank is READY.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it drives and checks
   * - ``top_bank_give_up``
     - A and B send no data. N (4x2, three subcarriers) sends its six
       channel beats back to back from edge t - 1. A's channel must be given
       up at t (``irq`` for PACKET_SKIPPED from t + 3, LAST_EVENT names A),
       and N's third beat must pass the port at t + 4, so N claimed A's bank
       at t + 3. N's rows go to bank 0. N's opening vector skips A and B, N
       is detected, and LAST_EVENT names B, whose skip takes effect last
       because A has left the queue. A packet M that follows is detected too
   * - ``top_bank_give_up_long``
     - the same with A and B READY for 40,000 cycles before N comes, longer
       than the queue's 15-bit age counter runs, so A must still be overdue
   * - ``top_bank_give_up_reduced``
     - the same on the reduced build. The push of N must evict A with no
       QUEUE_OVERFLOW (``irq`` from the push edge + 3), and N's start beat,
       sent one edge after the push, must claim A's bank at the push edge + 3.
       N's opening vector skips B
   * - ``top_bank_give_up_keep``
     - after N's channel has taken A's bank, A's data must come out not
       ready without another skip, and B's, whose bank B kept, must be
       detected. N is detected
   * - ``top_bank_wait_open``
     - A's data is open (first of two symbols) when C's start beat comes, so
       C waits for A's bank with no skip. C's deadline passes while it waits
       (DEADLINE_MISS), and a push into the full queue must be refused. Once
       D's deadline passes with no channel start, the next push must evict
       D, not C. C and the pushed packet are detected
   * - ``top_bank_give_up_deadline``
     - C's start beat (deadline 120 cycles after its push) comes once A and
       B are READY and waits until A is overdue, then takes A's bank. C
       misses its deadline while it waits. E's push must evict A, whose
       channel was given up, and A's data is dropped for framing while B's
       is detected. D then claims B's bank, and E's start beat must wait
       while D's bank fills and then take C's bank, because C is overdue by
       then although it has missed its deadline. C's vectors must be not
       ready, and so must E's, which come 246 cycles after its channel. D is
       detected
   * - ``top_bank_give_up_no_miss``
     - A and B share one deadline. In one run it passes while both banks
       are READY and A is given up later, and in the other A is given up
       first and the deadline passes while A is still queued. Neither may
       raise DEADLINE_MISS. N, whose start beat takes A's bank, misses its
       own deadline, so the counter must read one and ``irq`` must rise for
       N's miss alone
   * - ``top_bank_give_up_enable``
     - N's start beat comes while the enable is low, and no channel may be
       given up while it stays low. The CTRL write that sets it takes effect
       at edge w, so A's channel must be given up at w + 1 and N must claim
       A's bank at w + 4
   * - ``top_bank_give_up_drop``
     - N (4x3, one subcarrier, one symbol) gives up A at t, and N's only
       vector, sent at t, is joined at t + 1 and skips A and B. N's data is
       then finished before the claim, so its start beat must leave the
       slice at t + 2 with CHANNEL_DROP (named by LAST_EVENT in a read set
       up in t + 3) and claim nothing. Two packets that follow must each
       claim a bank without waiting
   * - ``top_bank_give_up_stale``
     - the queue holds A, B, N and X when N gives up A at t. A push at t + 1
       must be refused, and LAST_EVENT names its QUEUE_OVERFLOW because A's
       skip takes effect at the same edge. The next push, at t + 7, must
       evict A. In a second run the push at t + 2, where A's bank returns
       to FREE, must evict A. A has two PACKET_SKIPPED and N claims at t + 3
       in both runs, N's opening vector skips B, and N, X and the pushed
       packet are detected
   * - ``top_bank_give_up_on_time``
     - A claims bank 0 at edge 23 and sends no data. B, pushed at 525,
       claims bank 1 at 545, and N's two channel beats follow B's. B's bank
       is READY from 730, where A is overdue and B is not, so A's channel
       must be given up at 730 (``irq`` from 733) and N must claim bank 0 at
       733 (channel TREADY high again from 734). B's vectors, joined at 752
       and 753, must be detected and skip A a second time, and N is
       detected, with no NOT_READY, FRAMING_DROP or QUEUE_OVERFLOW. The
       bench also checks the row writes behind each READY cycle
   * - ``top_bank_give_up_on_time_reduced``
     - the reduced build's queue of A (bank 0, READY from 208) and B (bank
       1, READY from 712). The push of N at edge 729 must evict A (``irq``
       from 732), N's start beat must claim bank 0 at 732, and B's vectors,
       at B's bound, and N's must be detected with no FRAMING_DROP or
       NOT_READY
   * - ``top_bank_give_up_late_ahead``
     - the input of ``top_bank_give_up_on_time``, and then A's data comes
       late. A's first vector is joined at 741 (NOT_READY) and its second,
       flagged with no a-priori beat, waits at the join until 998
       (APRIORI_ERROR). B's vectors wait in the slice behind it, so B's
       overdue time stops, and no channel may be given up at 990, where B
       would be overdue if every READY cycle counted. B's vectors, joined
       at 999 and 1000, must be detected. A fourth packet M, whose start
       beat waits from 737, must claim B's bank at 1005, five edges after
       B's last join, and M and N are detected
   * - ``top_bank_give_up_late_ahead_reduced``
     - the reduced build's input of ``top_bank_give_up_on_time_reduced``,
       and then 300 vectors of the evicted A come back to back from edge
       740 (FRAMING_DROP each). A push at 1000, after B's bank has been
       READY for 288 cycles, must be refused (QUEUE_OVERFLOW), and B, whose
       vectors wait behind A's, and N are detected
   * - ``top_join_wait_keep``
     - a full queue whose head missed its deadline before any channel start.
       Its opening vector waits at the join, once for the enable and once
       for its a-priori beat with PRIOR_WAIT at 400, and a push meanwhile
       must be refused. Once its data is finished, the push evicts it
   * - ``top_prior_skipped_beat``
     - X and B are 4x2 with three subcarriers, PRIOR_WAIT is 20 and the LLRs
       extrinsic. The decoder sends X's three beats and X's data never
       comes. B's three flagged vectors follow with their beats behind X's.
       X's beats must be dropped as older at B's opening vector (three
       APRIORI_ERROR) and B's vectors must use their own beats.
       ``top_prior_skipped_beat_reduced`` does the same on the reduced build

``top_queue_tag_reuse`` sends its last channel only once the data of the two
packets ahead of it has come, because that data comes long after their
banks are READY and the first of them would be overdue.

``top_index_not_ready`` sends a vector beyond N_sc
in a packet whose channel never came, which must carry both flags and count
INDEX_ERROR and NOT_READY, and one in a ready packet, which carries the
index error alone. Two such packets then leave together when the next
channel skips them.

``top_event_edges`` measures by ``irq`` the effect edge of DESC_INVALID,
QUEUE_OVERFLOW, INDEX_ERROR, APRIORI_ERROR of a vector and of an older beat,
and OVERRUN of the 65th vector of a stall, one edge after t + L.
``top_framing_same_edge`` drops a stray vector and a stray channel beat at
one edge, and LAST_EVENT must name the vector's packet. The specification
does not give the edge at which a channel beat leaves its slice, so the test
finds the transfer cycle from the counter in J and J + 1.

``top_prior_wrap`` sends a-priori symbols that differ from their vectors'
across the 12-bit wrap (4095 against 0, 4094 against 0) and by 2047 and
2048, so order is checked modulo 4096 with 2048 behind.
``top_prior_wait_write`` writes PRIOR_WAIT while a flagged vector waits:
lowered below the count, to the count of the next edge, raised in time and
raised at the edge the old value ran out. ``top_time_wide`` loads the time
base 600 cycles below the carry into bit 32. TIME_HI must keep the upper
half of the last TIME_LO read, and two deadlines that differ from the time
base in the upper half only must be missed at once and 16 cycles after the
carry. ``top_time_wrap`` does the same across the wrap to zero, where a
descriptor without its channel and with the deadline of all ones must be
missed in the last cycle before the wrap.
``top_reset_held`` resets the block with two beats held in each input slice
(a channel start beat and an opening vector waiting for a descriptor, two
a-priori beats waiting for a packet), and none of them may be used after.

Cover points
------------

The cover points are sampled from the bench's own view of the traffic,
never from RTL signals. Each is a covergroup in ``dv/tb/bb_tb_cov.svh``,
which compiles in the simulator and in Verilator. The random test samples
all of them but ``channel_length_x_antennas``, which only directed tests
sample, and ``top_all_modulations`` and ``top_rx8_shapes`` report the shape
bins as well. Those two hit the zero-forcing bins of ``qr_mode_x_shape``,
``top_mmse_shapes`` the MMSE bins and ``top_mmse_alternate`` some of each. ``top_errors`` hits the two 4-antenna TLAST bins of
``channel_length_x_antennas``, ``top_rx8_group_check`` both group bins and
``top_rx8_channel_length`` the three 8-antenna bins.

=============================  ==================================  ===================================
Cover point                    Bins                                Sampled when
=============================  ==================================  ===================================
``shape_x_modulation``         4 and 8 antennas crossed with 1 to  the first ready beat of a packet
                               4 streams and QPSK to 4096-QAM      leaves, once per present stream
                               (48)
``qr_mode_x_shape``            zero-forcing and MMSE crossed with  the first ready beat of a packet
                               4 and 8 antennas and 1 to 4         leaves
                               streams (16)
``norm_x_llr_mode``            l2 and l-infinity crossed with      the first ready beat of a packet
                               a-posteriori and extrinsic (4)      leaves
``event_code``                 the 11 event codes                  a counter read shows the event
                                                                   counted since the last check
``overrun_position``           ``symbol_start``,                   a marker leaves, by the place of
                               ``symbol_middle``, ``symbol_end``   the first dropped vector
``reset_position``             ``idle``, ``channel``,              a reset is asserted
                               ``data_first_third``,
                               ``data_middle_third``,
                               ``data_last_third``,
                               ``output_drain``
``stall_length``               ``below``, ``equal``, ``above``     the bench has checked a stall
                               the tolerance of 64
``apriori_outcome``            ``used``, ``older_dropped``,        a flagged vector leaves with the
                               ``newer_alone``, ``timeout``        flags its plan predicts
``channel_length_x_antennas``  early TLAST, late TLAST and group   a directed test has seen the
                               mismatch crossed with 4 and 8       packet's CHANNEL_LENGTH, by the
                               antennas (6)                        outcome that the sent beats and
                                                                   the descriptor give
=============================  ==================================  ===================================

Verilator returns nothing from ``get_coverage()``, so the bench also counts
the hits itself and prints one line per cover point when the simulation
ends. The simulator prints them after a failure too, Verilator does not::

   COVER stall_length below=1 equal=1 above=1

The hits of a bin are summed over the tests that passed, and every bin of
every cover point must reach at least one. A bin left at zero, or a cover
point that no passing test reports, fails ``make coverage``. Known failures
do not count.

Features against tests
----------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Feature or rule of the specification
     - Tests
   * - shapes 4x1 to 4x4, modulation per stream, LLRs bit-exact
     - ``top_qpsk_4x2``, ``top_back_to_back``, ``top_all_modulations``,
       ``top_random_s*``; ``unit_qr``, ``unit_qr_exact``, ``unit_kbest``,
       ``unit_lane`` (cover point ``shape_x_modulation``)
   * - norms, LLR modes, shift, clip, a-priori scale
     - ``top_all_modulations``, ``top_apriori``, ``top_random_s*`` (cover point
       ``norm_x_llr_mode``)
   * - shadowed settings taken at the channel start, written while packets are
       under way
     - ``top_settings_swap``, ``top_settings_bank_wait``, ``top_random_s*``
   * - latency L from the input cycle, order, timestamps
     - every top-level test; ``top_full_rate_4096`` over 4,096 vectors
   * - input slices, TREADY, the join and the input cycle
     - every top-level test; ``unit_slice``
   * - a-priori join (equal, older, newer) and PRIOR_WAIT, the wait of a
       flagged opening vector held for its descriptor or the enable
     - ``top_apriori``, ``top_prior_wait``, ``top_first_cycle``,
       ``top_all_modulations``, ``top_random_s*`` (cover point
       ``apriori_outcome``)
   * - framing from TUSER, queue, skips, dropped channel, length and index
       errors
     - ``top_errors``, ``top_reset_mid_packet``, ``top_tuser_unchecked``,
       ``top_random_s*``; ``unit_front`` (cover points ``event_code``,
       ``channel_length_x_antennas``)
   * - a start beat waiting for a bank, which takes the bank of the earlier
       holder, given up, once that one is overdue, and none while its data
       comes in time, also when the later holder turns READY just before
     - ``unit_front``
   * - deadlines and the time base, loads included
     - ``top_errors``, ``top_random_s*`` (cover point ``event_code``)
   * - output buffer, 64-beat stall tolerance, overrun markers
     - ``top_stall_tolerance``, ``top_random_s*``; ``unit_output``,
       ``unit_output_props`` (cover points ``stall_length``,
       ``overrun_position``)
   * - reset in mid-traffic, access in the first cycle after reset, random
       start state
     - ``top_reset_mid_packet``, ``top_reduced_reset_mid_packet``,
       ``top_random_init``, ``top_first_cycle``, ``top_random_s*`` (cover point
       ``reset_position``)
   * - registers, W1C, counter clear, ``irq``, PSLVERR
     - ``top_registers``, ``top_events``, ``top_errors``, ``top_random_s*``;
       ``unit_regs`` (cover point ``event_code``)
   * - every register's reset value and fields, read-only and write-only
       registers, every unmapped word, PADDR bits 1:0, PSTRB and PPROT
     - ``top_registers``
   * - every event code with its counter, STATUS bit and LAST_EVENT, the lowest
       code of one edge, ``irq`` per IRQ_ENABLE bit
     - ``top_events``
   * - the cycle at which an event shows in STATUS, the counters and ``irq``,
       and W1C and counter clear one edge apart from an event
     - ``top_event_timing``
   * - enable low: open packets run on, start beats wait
     - ``top_first_cycle``, ``top_enable``
   * - QR within 2 N + 200 cycles, one matrix every second cycle
     - ``top_qr_time``
   * - one vector per clock
     - ``top_full_rate_4096``
   * - a READY bank released before any vector read it (data side skip, vectors
       past N_sc), one-vector symbols, modulation codes above 4 on present and
       absent streams
     - ``top_coverage_holes``, and ``top_coverage_holes_reduced`` on the
       reduced build with its packets cut to 16 subcarriers
   * - queue tags: an entry that waits for its QR while eight later packets are
       pushed and leave, then two more pushes
     - ``top_queue_tag_reuse``
   * - DEADLINE_MISS of a descriptor that leaves the queue at the edge that
       ends the cycle of its deadline, one edge before and one after
     - ``top_deadline_edge``, ``top_deadline_edge_skip``
   * - DEADLINE_MISS of a descriptor pushed around its own deadline
     - ``top_deadline_push``
   * - misses and skips pending together: one per edge, head of the queue first
     - ``top_event_order``
   * - the edge at which a finished descriptor leaves the queue, and a push
       that meets it in a full queue
     - ``top_queue_leave``, ``top_queue_leave_skip``
   * - a full queue of descriptors whose packets can no longer come, and a
       push that evicts one
     - ``top_queue_stale_data``, ``top_queue_stale_missed`` and their
       ``_reduced`` versions
   * - a-priori beats of a finished packet, of an unknown packet and of a
       later packet, also after a reset with the decoder running
     - ``top_prior_late_beat``, ``top_prior_late_beat_reset``,
       ``top_prior_later_packet``
   * - random sequences of packets that never come, late and early a-priori
       beats and pushes into a full queue, each followed by a packet that
       must be detected
     - ``top_queue_random_s1`` to ``_s3``, ``top_queue_random_reduced_s1``
   * - a start beat that takes the earlier holder's bank once that holder
       is overdue, the claim three edges later, the later holder's bank
       kept and its data detected, a bank still FILL not taken, the reduced
       queue's eviction of the earlier holder, and an overdue time that
       stops while the data input is busy
     - ``top_bank_give_up``, ``top_bank_give_up_long``,
       ``top_bank_give_up_reduced``, ``top_bank_give_up_keep``,
       ``top_bank_give_up_deadline``, ``top_bank_give_up_on_time``,
       ``top_bank_give_up_on_time_reduced``,
       ``top_bank_give_up_late_ahead``,
       ``top_bank_give_up_late_ahead_reduced``
   * - no DEADLINE_MISS for a given-up descriptor, no give-up while the
       enable is low, a start beat dropped when its data finishes before the
       claim, and the edge from which a given-up descriptor can be evicted
     - ``top_bank_give_up_no_miss``, ``top_bank_give_up_enable``,
       ``top_bank_give_up_drop``, ``top_bank_give_up_stale``
   * - a start beat that waits for an open packet's bank, and a waiting start
       beat or opening vector that keeps a missed descriptor from eviction
     - ``top_bank_wait_open``, ``top_join_wait_keep``
   * - a-priori beats of a descriptor that an opening vector skips
     - ``top_prior_skipped_beat``, ``top_prior_skipped_beat_reduced``
   * - a vector beyond N_sc in a packet that is not ready and in one that is,
       two descriptors leaving at one channel skip
     - ``top_index_not_ready``
   * - the effect edge of DESC_INVALID, QUEUE_OVERFLOW, INDEX_ERROR,
       APRIORI_ERROR and OVERRUN
     - ``top_event_edges``
   * - LAST_EVENT for a vector and a channel beat dropped at one edge
     - ``top_framing_same_edge``
   * - a-priori order modulo 4096 across the symbol wrap
     - ``top_prior_wrap``
   * - PRIOR_WAIT written while a flagged vector waits
     - ``top_prior_wait_write``
   * - the time base across the carry into bit 32: TIME_HI, timestamps, 64-bit
       deadlines
     - ``top_time_wide``
   * - the time base across its wrap to zero, a deadline of all ones
     - ``top_time_wrap``
   * - beats held in the input slices at a reset
     - ``top_reset_held``
   * - 4096-QAM at 4x1 to 4x4 in both norms, and beside the other modulations
     - ``top_qam4096_shapes``, ``top_all_modulations``, ``top_random_s*``;
       ``unit_kbest``, ``unit_lane`` (cover point ``shape_x_modulation``)
   * - a multi-user packet of QPSK and 4096-QAM users at 45 and 50 dB with no R
       entry saturated (checked on the rows the block wrote)
     - ``top_qam4096_multiuser``, ``top_shape_switch``
   * - 4,096 vectors of 4096-QAM at one vector per clock, every one at the L of
       QPSK
     - ``top_full_rate_qam4096``
   * - full-scale channel and vectors at 4096-QAM, g at its largest mantissa
       and exponent
     - ``top_qam4096_saturation``, ``top_g_max``
   * - exact ties at 4096-QAM on the midpoints next to the outer points and at
       the centre, l2 and l-infinity
     - ``top_qam4096_ties``
   * - iterative passes with a-priori LLRs at 4096-QAM, a strong contrary
       prior, the window rule on the reduced build
     - ``top_qam4096_apriori``, ``top_qam4096_reduced``
   * - modulation codes 6 and 7 refused at the push
     - ``top_desc_codes``
   * - 8x1 to 8x4 at every modulation, single- and multi-user, and 8x4 at one
       vector per clock with every vector at the L of 4x1
     - ``top_rx8_shapes``, ``top_full_rate_8x4``, ``top_random_s*`` (cover
       point ``shape_x_modulation``)
   * - 4- and 8-antenna packets back to back, so that each bank holds both
     - ``top_rx_alternate``
   * - the QR time at N = 1 and N = 4096 for 4x1, 4x4, 8x1 and 8x4, and an
       8-antenna channel never held off
     - ``top_qr_time_8rx``
   * - an 8x4 zero column at each position, rank-deficient 8x4 channels,
       full-scale 8-antenna inputs at the largest g with the saturated column
       sorted last
     - ``top_rx8_rank_deficient``, ``top_rx8_saturation``,
       ``top_rx8_corner_rank_deficient``, ``top_rx8_corner_saturation``
   * - random entries 4 to 7 in the vectors of a 4-antenna packet, which must
       give the LLRs of zeros
     - ``top_absent_entries``
   * - a reset right after the first beat of an 8x1 packet, the rest of the cut
       channel dropped before any descriptor is pushed, the next packet whole
     - ``top_rx8_reset_half_column``
   * - antenna groups out of order: 4-antenna beats to an 8-antenna descriptor,
       a missing group-1 beat, a group-1 beat where group 0 is due, a TLAST
       beat in the wrong group, 8-antenna beats to a 4-antenna descriptor
     - ``top_rx8_group_check`` (cover point ``channel_length_x_antennas``)
   * - CHANNEL_LENGTH on 8-antenna packets: early TLAST after a column,
       inside a column, after a whole subcarrier and on the first beat, late
       TLAST by one and by three beats, either group in the wrong place, a
       dropped beat shaped as the next packet's start, each followed by a
       whole packet
     - ``top_rx8_channel_length`` (cover point ``channel_length_x_antennas``)
   * - antenna count codes other than 4 and 8 refused at the push, DESC_NRX
       holding what was written
     - ``top_antenna_codes``, ``top_registers``
   * - iterative passes at 8x4, and QPSK beside 4096-QAM at 8x4 and 50 dB with
       no R entry saturated (checked on the rows the block wrote)
     - ``top_apriori_8x4``, ``top_mixed_8x4_50db``, ``top_qam4096_rx8_mixed``
   * - MMSE at 4x1 to 8x4 at every modulation, single- and multi-user, with the
       sort key, zero diagonals and first diagonal checked on every row
     - ``top_mmse_shapes``, ``top_random_s*`` (cover point ``qr_mode_x_shape``)
   * - zero-forcing and MMSE packets back to back, so that each bank holds both
     - ``top_mmse_alternate``
   * - an MMSE zero column at each sorted position, a zero QPSK stream above a
       weak 1024-QAM stream, several zero columns ordered by d^2 alone
     - ``top_mmse_zero_column``
   * - QPSK and 16-QAM MMSE keys tied exactly (norms 419,434 apart) and one
       LSB apart either way, with either user lower, built by
       ``dv/py/bb_corner_mmse.py`` from the integer scaling
     - ``top_mmse_ties``
   * - rank-deficient 4x4 and 8x4 MMSE channels, every diagonal positive
     - ``top_mmse_rank_deficient``
   * - full-scale MMSE inputs at the largest g, the saturated column sorted last
     - ``top_mmse_saturation``
   * - the MMSE QR time at N = 1 and N = 4096 for 4x1, 4x4, 8x1 and 8x4, and
       the same row time after the last channel beat in both modes
     - ``top_mmse_qr_time``
   * - 4,096 vectors of 8x4 MMSE at one vector per clock, every one at L
     - ``top_mmse_full_rate_8x4``
   * - a reset in the data of an MMSE packet and one while an MMSE channel is
       in the QR, the next packets of both modes bit-exact
     - ``top_mmse_reset_mid_packet``
   * - iterative passes with a-priori LLRs at 8x4 MMSE
     - ``top_mmse_apriori_8x4``
   * - the QR mode bit of DESC_NRX: reset value, read-back, held across pushes,
       with a refused antenna count, and the mode of each packet
     - ``top_mmse_desc_bit``, ``top_registers``

Accuracy
--------

``make accuracy`` runs the RTL in the simulator on i.i.d. Rayleigh vectors,
one channel per vector, and compares its hard decisions with those of the
floating-point K-best in the same QR mode. At every point the RTL's bit
error rate must be within 10% relative of the float model's, and its hard
decisions must equal the C++ model's. The points sit where the float K-best
reaches about 1e-2 and 1e-3, and 1e-4 as well for 4x4 zero-forcing 16-QAM.
They were placed with the float model alone on 20,000 vectors (``make
accuracy-sweep``, which runs ``dv/py/bb_accuracy_rtl.py --sweep``, with
``--mmse`` for the MMSE points) and are fixed in the script, each with a
seed of its own. An 8x4 packet sends each column as two channel beats,
antenna group 0 first, and vectors of eight entries.

In MMSE mode the float model decomposes [A; D] with D = diag(NORM[m] / 2^16)
in sorted order and sorts the columns by norm plus the D2 table, so it takes
the block's column order, ties included. Its tree keeps the biased metric,
as the block's does. The last column gives the zero-forcing float K-best on
the same vectors, for information only. At 16-QAM the biased metric costs
about 0.3 dB against it, and at 256-QAM the two are level near 1e-2 and
MMSE is slightly ahead near 1e-3.

On this version all eleven points passed with 20,000 vectors each, in one
run of 742 s (1,556 s of CPU) with three simulators beside other jobs:

=============  ====  =======  =========  =======  ==========================  ============
Shape          QR    SNR, dB  Float BER  RTL BER  Difference (95% interval)   ZF float BER
=============  ====  =======  =========  =======  ==========================  ============
4x4 16-QAM     ZF    18.7     1.05e-2    1.05e-2  0.0% (-1.2% to +1.2%)
4x4 16-QAM     ZF    22.0     9.34e-4    9.00e-4  -3.7% (-9.8% to +2.4%)
4x4 16-QAM     ZF    25.0     7.50e-5    7.50e-5  0.0% (-15.4% to +15.4%)
4x4 4096-QAM   ZF    44.0     1.09e-2    1.11e-2  +1.8% (+0.3% to +3.2%)
4x4 4096-QAM   ZF    50.0     9.02e-4    9.22e-4  +2.2% (-5.5% to +9.9%)
8x4 16-QAM     ZF    12.5     1.09e-2    1.08e-2  -0.5% (-1.1% to +0.2%)
8x4 16-QAM     ZF    15.5     9.31e-4    9.28e-4  -0.3% (-1.9% to +1.2%)
4x4 16-QAM     MMSE  19.0     1.05e-2    1.05e-2  +0.4% (-0.5% to +1.4%)      8.61e-3
4x4 16-QAM     MMSE  22.3     9.81e-4    9.78e-4  -0.3% (-3.8% to +3.2%)      7.16e-4
4x4 256-QAM    MMSE  32.0     1.07e-2    1.09e-2  +1.1% (-0.1% to +2.3%)      1.09e-2
4x4 256-QAM    MMSE  36.5     9.59e-4    9.41e-4  -2.0% (-9.1% to +5.2%)      1.06e-3
=============  ====  =======  =========  =======  ==========================  ============

At 25.0 dB the 20,000 vectors give only 24 errors, so the interval is wide.
With 200,000 vectors the float model made 235 errors (7.34e-5) and the RTL
232 (7.25e-5), a difference of -1.3% (-3.8% to +1.3%) (``make accuracy
ACCURACY_ARGS='--points 1:25.0 --vectors 200000'``, 338 s).

``ACCURACY_ARGS`` picks points and counts, as in ``make accuracy
ACCURACY_ARGS='--points 1:25.0 1:15.5:8 3:36.5:4:mmse --vectors 200000'``,
where a third field names the antenna count and a last field of ``mmse``
an MMSE point. A point's vectors always come from its named seed, so a
larger count is a new draw and not the 20,000 and more. The script splits a
point into simulator runs of at most 40,000 vectors, three at a time, each
of about 580 MB.

Fixed-point study
-----------------

``make fixed-point`` first holds the NumPy bit-exact QR
(``dv/py/bb_qr_fixed.py``) against the C++ model and then sizes the formats
at 50 dB (``dv/py/bb_fixed_point.py``). The NumPy QR is our own reading of
the specification, which runs over all subcarriers at once. It builds the
static schedule from the rule in CORDIC QR rather than from the table, and
refuses to run unless the rule gives 14 steps, 42 phase vectorings and 38
pairs. On this version its rows equal the model's on all 14,800
subcarriers: random and full-scale channels on four and eight antennas in
both QR modes, and in MMSE mode also packets with a zero column and with
QPSK and 16-QAM columns whose keys tie exactly, either user being the lower
one.

The table gives R against its limit of 1,024 noise units in packets of two
QPSK and two 4096-QAM users at 50 dB, the packets that the headroom check
covers, over 20,000 i.i.d. Rayleigh vectors each. The largest value is that of the float QR, and
the bit-exact R of the same vectors reached the same value to the first
decimal. The share is the error power that the bit-exact QR and rotation
add in the worst tree row, against a float QR of the unrounded columns in
the same QR mode, as a share of the noise variance.

========  ====  ==========  ========  ===========  =============
Packet    QR    R largest   Headroom  Share        Parts clipped
========  ====  ==========  ========  ===========  =============
4x4       ZF    373.6       8.8 dB    0.48%        0
8x4       ZF    495.5       6.3 dB    0.58%        0
8x4       MMSE  495.5       6.3 dB    0.62%        0
========  ====  ==========  ========  ===========  =============

In MMSE mode d is at most 0.71 noise units (QPSK), against columns of
hundreds at this SNR, so R and its headroom are those of zero-forcing. The
study passed: no R or y~ part of the bit-exact QR was clipped in either
mode, and the rounding stayed below 1% of the noise variance. The y~ and residual words
keep 1.3 dB of headroom, set by the 8x2 zero-forcing packet.

Formal proofs
-------------

The proofs cover what a bench would reach only by chance. The properties
are clocked assertions in checkers that are bound into the design, so every
top-level test checks them too, each of one expression over shadow state
with the synchronized reset in ``disable iff``. ``make formal`` runs the 21
tasks below, each as a solver run of its own on one core, longest first, so
every timeout counts from its own task's start. A task that fails, times out
or ends undecided fails the target, and so does a task of the ``.sby`` files
that is missing from the Makefile's lists.

``make formal-output``, ``formal-top``, ``formal-queue`` and
``formal-qr-bank`` run one file each. ``make formal-vector`` (the vector
path to depth 141) and ``make formal-cordic`` (the CORDIC stages and word
ranges) run outside CI, because the two-core run has no room for them. The
times below are from one ``make formal CORES=3`` on the version before the
bank give-up, which passed in 527 s of wall time and 1,070 s of CPU beside
other jobs (load average about 20 on eight cores). The rows of ``bb_queue``,
``bank_prove`` and ``queue_prove`` are from one run of those ten tasks on
this version, at most three at a time beside other jobs (load average about
3). PDR times vary by more than a half between runs, and ``skips`` took
421 s in an earlier run of the same model.

================  ===================  ===================  =========  ======  =====
File              Task                 Engine               Depth      Wall    CPU
================  ===================  ===================  =========  ======  =====
``bb_mimo``       ``vector``           abc bmc3 -g          124        404 s   287 s
``bb_mimo``       ``bank_prove``       abc pdr              unbounded  23 s    24 s
``bb_mimo``       ``queue_prove``      abc pdr              unbounded  146 s   147 s
``bb_qr_bank``    ``qr_prove``         abc pdr              unbounded  208 s   183 s
``bb_qr_bank``    ``qr_count``         smtbmc bitwuzla      unbounded  94 s    75 s
``bb_qr_bank``    ``fill_prove``       smtbmc yices         unbounded  15 s    8 s
``bb_queue``      ``prove``            abc pdr              unbounded  170 s   172 s
``bb_queue``      ``skips``            abc pdr              unbounded  695 s   696 s
``bb_queue``      ``room``             abc pdr              unbounded  177 s   178 s
``bb_queue``      ``release``          abc pdr              unbounded  125 s   127 s
``bb_queue``      ``room_reduced``     abc pdr              unbounded  13 s    14 s
``bb_queue``      ``release_reduced``  abc pdr              unbounded  15 s    16 s
``bb_queue``      ``overdue``          smtbmc yices         unbounded  3 s     4 s
``bb_queue``      ``overdue_reduced``  smtbmc yices         unbounded  2 s     2 s
``bb_output``     ``order4``           abc bmc3 -c          19         161 s   88 s
``bb_output``     ``latency4``         abc bmc3 -c          19         33 s    19 s
``bb_output``     ``progress4``        abc bmc3 -c          24         100 s   95 s
``bb_output``     ``hold4``            abc pdr              unbounded  19 s    11 s
``bb_output``     ``order2``           abc bmc3 -c          17         63 s    37 s
``bb_output``     ``latency2``         abc bmc3 -c          19         113 s   61 s
``bb_output``     ``progress2``        abc bmc3 -c          21         97 s    52 s
``bb_output``     ``hold2``            abc pdr              unbounded  17 s    10 s
================  ===================  ===================  =========  ======  =====

``vector_apb`` of ``bb_mimo`` (abc bmc3 -g, depth 141) passed in 718 s of
wall time and 723 s of CPU in ``make formal-vector`` on this version, beside
a run of planted faults in its first minutes, with a peak of 1.18 GB. Its timeout is two hours, that of the queue tasks other than ``skips`` 15
minutes and that of the others 30 minutes. The bounded tasks of
``bb_output`` run on CaDiCaL (``-c``), which was about five times faster
than the default solver on ``latency2``.

Output unit
~~~~~~~~~~~

``dv/formal/bb_output.sby`` proves the output unit alone at skid depths 4
and 2: order, accounting by markers, latency and progress by bounded model
checking, and the stability of a beat while TREADY is low unbounded
(``hold4``, ``hold2``).

Reduced top
~~~~~~~~~~~

``dv/formal/bb_mimo.sby`` proves the reduced top (``bb_mimo_top_reduced``)
with every input free and a reset allowed in any cycle after the first. Its
checkers are bound by ``dv/formal/bb_props_bind.sv``.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Checker, bound into
     - Property
     - Proof
   * - ``bb_top_props``, ``bb_mimo_top``
     - Every vector joined at the data side reaches the output's arrival
       stage exactly L - 1 cycles after its join cycle (L after its input
       cycle) with the subcarrier, symbol, packet id and TLAST of its TUSER,
       and nothing else arrives. With the buffer empty (no beat held or
       presented) and no drop earlier in its symbol, it is on
       ``m_axis_llr`` in that cycle.
     - ``vector`` (depth 124), ``vector_apb`` (depth 141)
   * - ``bb_bank_props``, ``bb_chan_mem``
     - A bank is claimed only when free and released once per claim, held
       from claim to release, and read by vectors only in READY or ACTIVE.
     - ``bank_prove``
   * - ``bb_bank_props``, ``bb_chan_mem``
     - The QR writes only a claimed bank, and never again once a vector has
       read it in that claim.
     - ``fill_prove`` (``bb_qr_bank.sby``)
   * - ``bb_queue_props``, ``bb_desc_queue``
     - A push into a queue that is not full is taken behind the older
       entries, and entries keep their descriptors. Each side reaches a
       descriptor once, by a take or a skip, and an entry leaves only when
       both sides are done with it. A data release names at most one entry,
       the one the data side finished two cycles before if it is still
       queued. Evictions, the bank give-up, ``bank_data_done``,
       PACKET_SKIPPED and ``prior_ahead_hit`` follow the rules of Descriptor
       queue below.
     - ``queue_prove``, and ``bb_queue.sby`` at both sizes
   * - ``bb_desc_queue`` (own assertions)
     - The tags of the queued entries are distinct. The count matches the
       valid entries, which are packed at the bottom, at most one entry is
       open on the data side and every bank has at most one holder. The
       list of departed descriptors is packed, and each of its records has
       an event still to raise.
     - ``bb_queue.sby``, and every simulation

The proof follows one vector, picked freely among the joins, so it stands
for every vector, and simulation checks every vector against a delay line of
its TUSER fields. Order and exactly-once delivery at the port follow from
the arrival property and the output unit's own proofs.

The reduced build's L is 104, so a vector joined in cycle c arrives at the
arrival stage in cycle c + 103. Cycles are counted as the prover counts its
steps, from the reset in cycle 0, and a proof to depth N checks every cycle
up to N - 1. The depth is set by a packet whose descriptor is pushed over
APB after reset, by the fastest legal host. Its first write is set up in
cycle 3, the last cycle of reset, and completes in cycle 4, when the
synchronized reset is released. The eight staging registers (DESC_ID to
DESC_NRX) are written one every two cycles up to cycle 18 and DESC_PUSH in
cycle 20, so the first vector is joined in cycle 21 and the 16th and last
vector of the reduced packet in cycle 36. It arrives in cycle 139, and a
further vector, joined in cycle 37, in cycle 140. ``vector_apb`` therefore
runs to depth 141, which covers the packet and one vector of the next. A
host that leaves DESC_NRX, the deadline or the id at their reset values
pushes sooner and is covered too.

``vector`` leaves the queue's answers free, so a packet may open without a
descriptor from cycle 5 on, and at depth 124 it covers such a packet whole
(its 16th vector arrives in cycle 123) but not one pushed over APB first.
The harness does not hold APB to its protocol, so it also allows a write in
every cycle. A vector that arrives after cycle 140 (the rest of a second
packet, or a packet behind a slower host or a long a-priori wait) is checked
only in simulation, and the vector path of the product build is not proved.

Two attempts at an unbounded proof by induction did not decide. Both added
invariants on the valid bits, lanes and tags of every stage, the vectors in
flight per lane, the beat buffer pointers and the slot of the followed
vector in its lane's beat buffer. Without the slot they closed by
3-induction in ABC. With it, neither ``abc ind``, ``abc pdr`` nor the
k-induction of ``smtbmc`` with Yices decided within 5 to 25 minutes, so the
bounded proof is kept, without the invariants.

The datapath is cut with Yosys ``cutpoint``, which turns a net into a free
input in every cycle: the QR's working matrices and output row, the
channel-memory read data, the rotation's y~ and the LLRs of both lanes. No
property reads arithmetic, and the valid bits, lane choice, banks, row
addresses and TUSER fields that travel beside the datapath are all kept. A
unit whose outputs reach only cut nets (the CORDIC cells, K-best levels,
survivor memories and LLR units, and the QR's stages where the QR's outputs
are cut) is read as a black box with free outputs (``cutpoint -blackbox``),
so the eight-row QR and the lanes are never elaborated whole. ``vector`` and
``qr_prove`` also map memories and cells to gates before the model is
written, because their properties read only a few bits of wide buffer
words. A proof with a net left free holds for every value the real logic
could give it. ``vector`` also leaves the queue's answers and the bank
status free, and ``bank_prove`` and ``queue_prove`` the outputs of the
register block and the QR, so the QR's writes are proved in
``bb_qr_bank.sby`` instead.

Descriptor queue
~~~~~~~~~~~~~~~~

``dv/formal/bb_queue.sby`` proves the descriptor queue alone, with every
input free and a reset allowed in any cycle after the first. ``prove``,
``skips``, ``room``, ``release`` and ``overdue`` take the product's size
(four entries and eight tags), and ``room_reduced``, ``release_reduced``
and ``overdue_reduced`` the reduced build's (two entries and four tags).
The reduced top has a two-entry queue, so this is where the product's size
is proved. The checker keeps its own
record of every queued descriptor, built from the pushes, takes, skips,
finishes, releases and evictions, and holds the queue's outputs to the rules
of Packets and descriptors, Channel input and A-priori input in the interface
specification. The ingest's and the channel memory's own guarantees are
assumed:

* the data side opens a packet only on a hit and while no packet is open,
  and finishes only the packet it has open or opens in that cycle,
* an opening vector is shown at the join (``data_probe_open``) only while no
  packet is open, and also in the cycle of its take,
* the release of a finished packet comes exactly two cycles after the
  finish, with the tag the queue gave for it,
* the channel side takes an entry only on a hit, and claims a bank only
  when no entry holds it or its holder releases it in that cycle, and never
  a bank that an eviction handed back before its release,
* a start beat waits for a bank (``chan_bank_wait``) only at the head of the
  channel input (``chan_probe_start``), untaken, on a hit whose data is not
  finished, and while both banks are held or handed back,
* the channel memory releases a bank only in the cycle after
  ``bank_data_done`` asked for it, and once for each request, and shows a
  bank READY only while an entry holds it or an eviction handed it back,
  never in the cycle after its release.

Each assumption is an assertion in ``bb_desc_queue`` or ``bb_queue_props``,
so every top-level simulation and ``queue_prove`` check it against the real
ingest and channel memory. The head of the data slice (``data_head_valid``)
is left free with no assumption, so the overdue time is proved for any
pattern of vectors in the slice, and ``queue_prove`` takes it from the real
slice. On an earlier version, a tag counter put in place
of the lowest free tag made ``prove`` fail ``a_tags_distinct`` at step 17.

The checker proves these rules of the bank give-up, the waiting beats and
the events:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_bank_done``
     - ``bank_data_done`` is high for a bank exactly while its holder's data
       is released, its holder's channel is given up or its holder was
       evicted, until the bank's release. A channel is given up at the
       first edge at which a start beat waits for a bank while both banks
       are READY for two holders that keep their banks, the data side has
       reached neither, and the earlier one is overdue. It is the earlier
       holder's.
   * - ``a_overdue``
     - The queue's age of a bank counts the cycles before this one in which
       the bank was READY and the data input was idle (no vector at the head
       of the data slice and no packet open), and saturates. The bank's
       overdue flag is set exactly when that age reaches 2 N_sc + 256 of its
       holder. The other assertions take the flag from the queue.
   * - ``a_age_busy``, ``a_overdue_kept``
     - A cycle in which the data input is not idle does not advance the age.
       Once set, the overdue flag stays set while the bank is READY for the
       same holder.
   * - ``a_open_follows``
     - The queue's open flag of every entry follows the checker's record.
       ``a_overdue`` takes the open packet from the queue, so this ties its
       idle cycles to the packet the data side really has open.
   * - ``a_give_up_done``, ``a_done_held``
     - In the cycle after a give-up the given-up holder's bank is asked
       back, and a bank stays asked back until its release.
   * - ``a_ask_overdue_holder``, ``a_evict_overdue_holder``
     - A bank whose holder's data is not released is asked back only after
       that holder was the earlier of two holders that the data side had not
       reached, with its data overdue, or after that holder was evicted. An
       evicted holder is always such an earlier holder.
   * - ``a_later_keeper_kept``
     - The later of two holders that keep their banks is neither given up
       nor evicted while the earlier one keeps its own. A queue of two has no
       room for the descriptor of a start beat that waits behind two
       holders, so at that size it is the eviction that this checks.
   * - ``a_give_up_no_bank``
     - The data side sees no bank for a packet whose channel was given up.
   * - ``a_give_up_progress``
     - A start beat that gives up a bank, or waits while the data side has
       reached neither holder and a READY bank is on its way back after a
       give-up or an eviction, waits at most three cycles in all.
   * - ``a_skip_order``
     - PACKET_SKIPPED is raised once for every skip, eviction and give-up,
       at one edge after another while any is owed, in the order that Time
       base and events gives and with the packet id of its descriptor.
   * - ``a_evict_rule``, ``a_evict_progress``
     - A valid push into a full queue evicts the oldest stale descriptor.
       With none, a queue of two that is full of holders the data side has
       not reached, both READY and the earlier one overdue, evicts the
       earlier one. The holders and the staleness are judged with the edge's
       own events applied.
   * - ``a_evict_keeps_waiting``
     - No eviction takes the descriptor that a waiting opening vector
       matches, nor one whose data is not finished that a waiting start
       beat matches.
   * - ``a_prior_skipped``, ``a_prior_later``
     - ``prior_ahead_hit`` is high exactly when a descriptor with the
       a-priori beat's packet id has not been reached by the data side. The
       descriptors that an opening vector at the join skips count as
       reached. A beat of the opening vector's own packet is ordered by
       symbol and subcarrier, so it is not checked there.

``release`` and ``release_reduced`` model the channel memory as
``bb_chan_mem`` answers the queue. A claimed bank fills until the prover
ends the fill, stays READY until its release, and is released in the cycle
after ``bank_data_done`` once it is READY or ends its fill. In the other
tasks ``bank_ready`` and ``bank_release`` are free apart from the guarantee
above, so a bank may stay asked for ever, and they leave
``a_give_up_progress`` out. The bound of three cycles is the request, the
release and the cycle that ends with the bank FREE, after which the start
beat no longer waits. The end of the fill is an undriven net that the
prover drives freely. It must not be a variable, which the frontend reads as
x and the optimizer folds to a constant, so that no bank ever becomes READY
and the give-up checks hold vacuously. On this version a cover run of
``release`` reached a give-up of the earlier holder in step 7 and the
waiting start beat's claim of its bank in step 10. No cover was run on
``release_reduced`` on this version, and the covers are not in CI.

``a_skip_order`` also holds the checker's record (packet ids, the take,
bank and give-up flags, and the skips that queued and departed descriptors
still owe) to the queue's own flags. The prover takes each assertion alone,
and at the product's size it did not close the order within 15 minutes
without them, so they are one assertion. Even so the order takes two to
three times as long as the rest of a task at that size, so there it is the
task ``skips`` alone, with a timeout of 30 minutes, and ``prove``, ``room``
and ``release`` leave it out. The reduced tasks keep it.

``a_overdue``, ``a_age_busy`` and ``a_overdue_kept`` compare the queue's age
and overdue flag of each bank with their values one and two cycles before,
so they hold by induction over three steps, which the induction of
``smtbmc`` with Yices proves in seconds. PDR had not closed ``a_overdue``
after 8 minutes, so the three have the tasks ``overdue`` and
``overdue_reduced`` of their own. The induction does not know that a READY
bank keeps its holder, so ``a_overdue_kept`` takes a holder with the same
2 N_sc + 256 for the same one. Faults put into a copy of the queue (the age
counted in every READY cycle, the open packet left out of the idle test, the
age cleared by a busy cycle, the compare one cycle early after a busy cycle)
each failed ``overdue``. ``a_open_follows`` took ``prove`` from about 4
minutes to 11, so ``prove`` leaves it to ``room``, ``release`` and the
reduced tasks. The other tasks leave it out and cut the
overdue flags free (``cutpoint``), which drops the age counters from their
proofs and took ``skips`` from 20 minutes to 5 to 7 minutes.

``room``, ``release``, ``room_reduced`` and ``release_reduced`` assume that
pushes come at least two cycles apart, as APB writes make them, and ``room``
and ``room_reduced`` prove ``a_gone_room``: the list of departed descriptors
always has room for a finished entry with an event still to raise, so none
is held in the queue. ``prove``, ``skips`` and the overdue tasks allow a
push in every cycle, so ``prove`` leaves that assertion out, because the
list can then fill. The spacing is asserted in ``bb_regs``
(``desc_push |=> !desc_push``) in every simulation but not proved, since it
rests on the host keeping to the APB protocol.

QR bank writes
~~~~~~~~~~~~~~

``dv/formal/bb_qr_bank.sby`` proves that the QR writes a bank only while it
fills, first for the QR alone and then for the reduced top with the QR
replaced by what was proved of it. ``bb_qr_props`` is bound into ``bb_qr``
in ``unit_qr``, and ``bb_fill_props`` into ``bb_mimo_top`` in every
top-level simulation (``dv/formal/bb_fill_bind.sv``), with its own instance
of ``bb_qr_props`` on the QR's ports.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Checker, bound into
     - Property
     - Proof
   * - ``bb_qr_props``, ``bb_qr``
     - Every row leaves exactly QR_LATENCY (110) cycles after its request was
       accepted, with the bank and address of that request, and no other row
       leaves.
     - ``qr_prove``
   * - ``bb_qr_props``, ``bb_qr``
     - The QR holds at most QR_LATENCY rows of a bank, and a row of a bank
       leaves only while the QR holds one of that bank (``a_out_counted``,
       ``a_occupancy_bound``).
     - ``qr_count``
   * - ``bb_fill_props``, ``bb_mimo_top``
     - The channel side sends rows only to the bank it claimed, which fills
       until the channel ends. A filling bank has written every row sent to
       it except those in the request register and inside the QR, and no
       other bank has a row on its way.
     - ``fill_prove``

``qr_prove`` cuts the QR's datapath, and the valid bits, bank and address
travel beside it in their own registers, so the cut leaves them exact.
``qr_count`` leaves the QR's outputs free and counts, for each bank, its
requests taken in each window of the last i + 1 cycles, which relates each
stage only to the one before (a single count over the whole delay line does
not close). ``fill_prove`` runs on the reduced top with the cuts of
``bank_prove`` and the QR's outputs and ready free, so rows may leave in any
order and after any time. The bank properties are assumed there, because
asserted they need the state of the queue and the induction fails on
``a_read_ready``. None of the assumptions rests on the proof that uses it:

* ``qr_prove`` assumes nothing of the QR's inputs.
* ``qr_count`` assumes ``a_out_valid`` and ``a_out_bank`` from ``qr_prove``.
* ``fill_prove`` assumes ``a_out_counted`` and ``a_occupancy_bound`` from
  ``qr_count``, and ``a_claim_free``, ``a_release_held``, ``a_read_held``,
  ``a_held_busy`` and ``a_read_ready`` from ``bank_prove``.

On an earlier version, with the RTL changed so that a bank left FILL one row
early, ``fill_prove`` failed on ``a_fill_only``.

CORDIC stages
~~~~~~~~~~~~~

Each stage of the QR's rotation cell sums both of its CORDIC iterations in
one add (see Sorted QR in ``doc/design.rst``). ``dv/formal/bb_cordic.sby``
proves, one task per stage, that the stage's result equals the reference
iterations ``qr_pre`` and ``qr_iter`` of ``bb_qr_pkg`` applied in turn to
the stage's input and direction bits, wherever the reference's own range
checks hold. In simulation the cell's assertion ``a_result`` checks the same
equality on every valid cycle.

``dv/formal/bb_cordic_vec.sby`` proves the vectoring unit
(``bb_cordic_vec``) in the same way, with a checker bound by
``bb_cordic_vec_bind.sv``, which ``unit_qr`` also reads. For a stage s from
1 to 8 the checker applies ``qr_iter`` to the stage's registers once or
twice, for the iterations that the stage table in Sorted QR in
``doc/design.rst`` gives, each time in the direction given by the sign of v
(d = 1 while v >= 0). It compares the bits of ``dir_next[s+1]`` that
rotation stage s + 1 reads and the word handed on (``result``, stages 1 to
7). Stage 0 is checked from the unit's inputs. The reference picks the
pre-rotation as ``dv/qr/qr_ref.py`` does (``pos`` for x < 0 and y >= 0,
``neg`` when both are negative) and applies ``qr_pre`` and iteration 0. For
example, x = -3 and y = 5 give ``pos``, the pair (5, 3), d = 1 for iteration
0 and the pair (8, -2) for stage 1. The checker compares ``dir0``, the word
loaded into stage 1 and the first bit of ``dir_next[1]`` on the lead cycle,
and ``dir0`` against the held reference on the trail cycle.

Every assertion assumes only that the reference is defined, that is, that
none of its steps wraps, as the unit's own range assertions check in every
simulation. On the lead cycle of stage 0 that is ``qr_pre_fits`` of (x, y)
and ``qr_iter_fits`` of iteration 0, and the trail cycle assumes them of the
cycle before. Stage s assumes ``qr_iter_fits`` of each of its iterations.
The trail check leaves out a lead cycle right after another, which
``a_lead_spacing`` rules out. The stage inputs and registers start free, so
k-induction at depth 2, the least at which a sampled assertion can fail,
proves every stage unbounded. Stage 0 of the vectoring unit runs to depth 4,
because its trail check needs the reset, a lead cycle and its trail first.
Every task runs on Bitwuzla, in which the vectoring stages that form both
sign outcomes prove in about a minute at most (stage 3 in 62 s), where Yices
had not finished stage 3 after 12 minutes. On an earlier version, faults planted in a copy of
the checker (the held d[0] inverted, and one added to stage 1's u word) gave
counterexamples in ``stage0`` and ``stage1``.

All 40 tasks of ``make formal-cordic`` passed on this version in 460 s of
wall time on one core, beside other jobs.
The rotation stages took 205 s of CPU (stage 4 the longest, 41 s), the
vectoring stages 69 s and the word-range tasks 74 s, of which ``gain`` took
47 s and every other task 1 to 3 s. A one-iteration stage proves in under a
second, because its RTL is a call of ``qr_iter``.

CORDIC word ranges
~~~~~~~~~~~~~~~~~~

The one-sum stages equal the reference iterations only while no iteration
wraps, so we bound every word of the CORDIC chain, from the scaled columns
to the gain correction of each step. The bounds are the constants of
``dv/formal/bb_cordic_range_pkg.sv``, in LSBs of the 28-bit working word
(largest value 2^27 - 1 = 134,217,727):

===================  ================  ==================================================
Constant             Value             Derivation
===================  ================  ==================================================
``RANGE_A``          2^19              The scaling saturates every word to 20 bits
                                       (``qr_sat_a``), whatever the channel, the noise
                                       gain and its exponent.
``RANGE_SORTED``     2^23              The sort shifts a scaled word up by the four
                                       guard bits.
``RANGE_D``          11,585            The largest regularization entry D, that of QPSK
                                       (d^2 of about 0.5 in the norm's units).
``RANGE_NORM``       35,651,586        Euclidean norm of a column of the working matrix
                                       at the input of every step. Eight antennas give
                                       16 parts of at most 2^23, and an MMSE column adds
                                       one D entry, so the column starts within
                                       sqrt(16 x 2^46 + 11,585^2) = 33,554,434 (rounded
                                       up). We add a sixteenth for the drift of the
                                       steps.
``RANGE_SUM``        50,418,957        Bound of \|u\| + \|v\| of a pair at a cell's
                                       input, sqrt(2) x ``RANGE_NORM`` rounded up,
                                       because both words belong to one column.
``range_after(n)``   35,651,586 (n =   Bound of either word of a pair after the
                     0) to             pre-rotation and n iterations. Iteration 0 adds or
                     120,206,782       subtracts the two words, so ``range_after(1)`` is
                                       ``RANGE_SUM``. Every later iteration of shift s
                                       adds at most ceil(bound / 2^s).
``RANGE_ROTATED``    120,206,782       ``range_after(16)``, the gain correction's input,
                                       89.6% of the largest working word.
``RANGE_GAIN``       72,996,053        ``RANGE_ROTATED`` x 39797 / 2^16, rounded up.
===================  ================  ==================================================

Note that a bound of twice ``RANGE_NORM`` after iteration 0 would pass the
working word after three iterations with eight rows, although no word comes
near it (the CORDIC gain of 1.65 gives at most 6.6 x 2^23). ``RANGE_SUM``
takes sqrt(2) instead, and the input checks of stage 0
(``range_input_within``) test both words and their sum.

The chain starts at the scaling's 20-bit output. Task ``sort`` takes the
scaled matrix free and proves every word of the sorted working matrix
within ``RANGE_SORTED``, and the Q^H half starts as 2^20 (``QR_ONE``) times
the identity. A word is never larger than its column's norm, so
``RANGE_NORM`` bounds both inputs of every cell and ``RANGE_SUM`` their sum,
from task ``sort`` for the first step and from the column norm (below) for
the later ones. Each further task covers one stage: it assumes the bound
that the stage before proves, and proves that the pre-rotation and each
reference iteration fit and that the result is within the next bound. The
directions and the pre-rotation are free inputs, so every choice of the
vectoring unit is covered. Task ``gain`` proves each corrected word exactly
floor(39797 z / 2^16), or zero where it is cleared, and within
``RANGE_GAIN``. A step hands on only such words or words of idle rows that
passed its delay line unchanged, so these links need no proof of their own.

The tasks, with s the stage of the cell:

======================  ==========================  ==============================
Task                    Assumes                     Proves
======================  ==========================  ==============================
``sort``                none (scaled words free)    ``RANGE_SORTED``
``rot0`` to ``rot3``    ``range_after(s)``          ``range_after(s + 1)``
``rot4`` to ``rot9``    ``range_after(2s - 4)``     ``range_after(2s - 2)``
``vec0`` to ``vec2``    ``range_after(s)``          ``range_after(s + 1)``
``vec3`` to ``vec7``    ``range_after(2s - 3)``     ``range_after(2s - 1)``
``vec8``                ``range_after(13)``         iterations fit (sign only)
``gain``                ``RANGE_ROTATED``           exact, ``RANGE_GAIN``
======================  ==========================  ==============================

The checkers are bound by ``dv/formal/bb_cordic_range_bind.sv`` into
``bb_qr_sort``, ``bb_qr_op``, ``bb_cordic_vec`` and ``bb_cordic_rot``, and
the QR's bench and the top-level bench read the bind file, so each test
checks every stage's ``a_in`` and ``a_out``. A proof task keeps only its own
stage's pair and turns ``a_in`` into an assumption. The tasks of
``dv/formal/bb_cordic_range.sby`` run on ``smtbmc bitwuzla`` with
k-induction at depth 2, except ``gain``, which proves one correction unit
alone at depth 3 because its expected word follows the unit's two
registers. Its check writes 39797 as 39 x 2^10 - 139 (an elaboration check
confirms the sum), because written as one product the task did not decide
within its 900 s timeout. With ``range_after(1)`` lowered 1,000 LSB below
``RANGE_SUM`` for one run, ``rot0`` and ``vec0`` failed, so the sum bound is
tight where it is used. With the four-row ``RANGE_NORM`` of 3 x 2^23,
``unit_qr`` failed ``a_norm_in``, ``a_norm_out`` and the vectoring units'
``a_in0``, so these checkers are live. With the real bounds it passes on 934
matrices of all shapes from 4x1 to 8x4, saturated eight-antenna columns
included.

The link from one step's output to the next step's input rests on the
column norm, and it is derived, not proved. A step rotates disjoint pairs of
a column's words and passes the others, and the cleared entries only
shorten the column. On the reference arithmetic a pair leaves a cell at
most 1.0000018 times as long as it came in, plus 14.4 LSB. The 16 iterations
multiply its length by K = 1.64676, the floors of iterations 1 to 15 add
less than 21.3 LSB, and the gain correction multiplies by 39797 / 2^16 and
floors each word once. A column has at most twelve pairs in a step (the
phase vectorings of step 0 and the six pairs of step 1 on twelve rows), so
its norm grows at most by the same factor plus 14.4 x sqrt(12) = 49.9 per
step. From 33,554,434 it reaches about 33,555,900 at the input of the last
of the 14 steps and 33,556,000 at its output, 5.9% below ``RANGE_NORM``.
The rotation stages equal the reference iterations, so this holds for the
RTL.

This link is checked in simulation only, by ``a_norm_in`` and
``a_norm_out`` at the input and output of every step, on both halves. Two
attempts at a proof, which needs sums of squares of 28-bit words, did not
decide. The rounding of an iteration was proved in seconds, but the
identity U^2 + V^2 = (2^2i + 1)(u^2 + v^2) of the exact rotation did not
decide in Yices or Bitwuzla within 60 s to 300 s, nor did a whole iteration
on squared lengths.

Mutation check
--------------

``make mutants`` applies the planted faults of ``dv/mutants/mutants.tsv``,
each a one-line change in a copy of the repository, and runs each against
the test that must catch it, for the units listed in
``dv/mutants/ci_units.txt``. The mutants of a test start as soon as that
test's own baseline has passed, those of the longest tests first. A mutant
that survives must be proved equivalent or waived with its reason in
``dv/mutants/waivers.txt``, and at most two may be waived.

``make mutants-prove`` runs the eqy proofs of the survivors listed in
``dv/mutants/proved.txt``, two at once with a partition job on every core,
and leaves the markers that ``make mutants`` counts. Each proof must decide
within 1,200 s of wall time, which under CI includes the time its partitions
wait for a core. The M24 proof keeps the skid buffer's register-file macros
as black boxes, as the equivalence of the routed netlists does, and the M20
proof takes each LLR word as one partition. M10 is proved in fourteen jobs,
one for each step of the twelve-row Givens schedule.
``dv/mutants/eqy/M10_steps.py`` writes them from the schedule that it derives
as ``qr_plan`` in ``bb_qr_pkg`` does, and it stops unless that schedule has
the 14 steps, 42 phase vectorings and 38 pairs that the package's own check
requires.

Of the 50 faults, 45 are killed by their tests, M10, M20 and M24 are proved
equivalent, and M32 and M48 are waived as equivalent on reading:

======  ====  =======  ======  ======  ======
Unit    Rows  Control  Killed  Proved  Waived
======  ====  =======  ======  ======  ======
front   21    5        20      0       1
kbest   5     3        4       0       1
lane    5     2        4       1       0
output  5     3        4       1       0
qr      9     3        8       1       0
top     5     3        5       0       0
all     50    19       45      3       2
======  ====  =======  ======  ======  ======

Five lie in the code for eight antennas: M05 (the rotation's sum over eight
antennas) and M37, M38, M39 and M42, which a draw with the seed
``butterbur-mutants-7`` (``dv/mutants/draw.py --lines``) placed in the group
check, the masking of absent antennas, the antenna count check of the
descriptor and the rotation's eight-antenna sum. M39 is killed by the
bench's cycle watchdog, after the refused four-antenna descriptors leave
their streams undrained. M40 and M41 of the same draw, in the QR's hold of
absent rows and the eight-row Givens table, left the table when the
twelve-row working matrix replaced both lines.

A draw with the seed ``butterbur-mutants-8`` placed six faults in the MMSE
and schedule code, one from each of six pools. Ranges joined with ``+`` in
``--lines`` form one pool, so the QR mode bit of ``bb_regs`` and
``bb_ingest_chan`` is one pool, and the absent rows of ``bb_qr_op`` and the
diagonal of ``bb_qr_row`` are another. ``unit_qr`` kills M44 (the present
rows in MMSE mode), M45 (the zero-column flag), M46 (the D rows of the
sort) and M47 (the partner row of a pair whose second row can be absent),
three of them through the design's own assertions. M43 in ``qr_plan`` does
not build, because every step then counts as busy, so the schedule runs to
48 steps and fails both the shape check and the latency check of
``bb_qr``. That is the usual outcome in ``qr_plan``. Of the 23 faults that
a draw can make there, 20 fail elaboration, and the other three (a busy
flag left clear) give the same schedule. M48 changes the reset value of the
QR mode register in ``bb_ingest_chan``. That register is read only inside a
packet, and the cycle that opens a packet loads it from the descriptor, so
no test can see the fault. eqy cannot prove it either, because its
partitions start from any state, and M48 is waived.

A draw with the seed ``butterbur-mutants-9`` placed six faults in the bank
give-up and the waiting beats, one from each of six pools: the give-up rule
with the data side's reach, the banks' age counters, the a-priori probe, the
keep of a descriptor whose opening vector waits at the join, the keep of one
whose start beat waits at the channel input, and the probes of the channel
and data sides. ``unit_front`` never pushes into a full queue while a beat
waits, so the two keeps name the top-level tests that do
(``top_join_wait_keep`` and ``top_bank_wait_open``). All six are killed:

* M49 gives up every entry while the give-up rule does not hold, and the
  queue's assertion that only the earlier, overdue keeper is given up fails.
* M50 sets the age of a bank that is not READY to all ones, so the count
  starts saturated. M54 reports a start beat only outside CHAN_IDLE. In both
  the bank is never given up, and ``unit_front`` finds no claim and no skip
  at the edges it expects.
* M51 lets an a-priori beat count as newer for any other packet ahead of
  the data side, and ``unit_front`` finds the wrong flags on a vector.
* M52 and M53 widen the stale test, and the queue's assertion that a
  waiting beat keeps its descriptor fails, beside the bound queue checks.

A draw with the seed ``butterbur-mutants-10`` placed M55 and M56 in the
reduced build's eviction of the overdue holder (the pick of entry 0 and the
bank it hands back), and one with ``butterbur-mutants-11`` placed M57 to
M59 in the idle test and the age counter. ``top_bank_give_up_on_time_reduced``
kills M55 (the eviction misses its edge and N never claims) and M56 (B is
not detected and N's rows go to the wrong bank).
``top_bank_give_up_late_ahead_reduced`` kills M57, which counts a cycle
with a vector in the slice as idle, so the push at 1000 evicts B.
``top_bank_give_up_late_ahead`` kills M58 (the age counts every READY
cycle, and B is given up at 995) and M59 (every READY bank is overdue at
once). The queue's bound checks (``a_overdue``, ``a_age_busy``) fail in all
three. The give-up pick itself (``give_up = keep_first``) holds no operator
or constant that the fault list can change, so no row lies on it.

Every row in ``bb_desc_queue``, ``bb_ingest_chan`` and ``bb_ingest_data``,
and every row whose test is ``unit_front`` or a give-up or queue test, was
run again on this version (``dv/mutants/run.py --all --ids ...``): all are
killed but the waived M48. The changed lines moved the rows of
``bb_desc_queue`` and ``bb_ingest_chan`` and two exclusions, and they were
moved with them.

Running the suite
-----------------

``make test`` runs every unit bench and top-level test in the simulator, in
parallel, and prints a summary. Every unit bench starts from a random state
of the units it tests, and ``top_random_init`` from a random state of the
block. The design's assertions are on in every test from its first cycle.
``make test ONLY='top_random_s'`` runs the five seeds alone, ``JOBS=n`` runs
n tests at once (one per core by default), and ``SEED=n`` changes the
simulator's seed, not the bench's. Tests listed in ``dv/known_failures.txt``
are reported but do not fail the run (the list is empty today). The
simulator runs without its self-check of its own build (see
``tools/README.rst``), which checks the simulator and not the design.
Assertions, ``$error`` and ``$fatal`` still fail a run.

``make lint`` runs Verilator ``-Wall`` and slang on the shipped build
(``rtl/bb_mimo_top.f`` with the macro models of ``rtl/macros``) and on the
reduced build, and checks the register header. Verilator skips the passes
that only arrange the C++, which lint does not write, and keeps the parts of
the K-best level out of line (``rtl/bb_lint.vlt``). ``make elab`` has
synthesis read the whole design and refuse latches, combinational loops and
undriven or multiply driven nets, and fails on any warning that
``tools/elab_accepted.txt`` does not accept with its reason (the list is
empty today).

Verilator builds
~~~~~~~~~~~~~~~~

``make coverage`` and ``make test-verilator`` build every bench in
Verilator, with and without coverage. ``dv/run_suite.py`` starts each build
ahead of its bench's tests and each test once its build is done, on
``VLT_CORES`` cores (``nproc`` by default) or with a token per job under a
make job server. The long top-level tests go first, then the reduced and
unit benches, largest build first, and the short top-level tests fill the
cores at the end. The build is hierarchical, so the product's K-best level
(``rtl/bb_kbest_level_product.sv``) is compiled once in each bench that
holds it, as a library for its sixteen instances, and cannot be shared
because it carries the bench's own package. In the product bench
``dv/vlt_compile.sh`` compiles it at ``VLT_BLOCK_OPT`` (-O2), the rest of
the design at ``VLT_OPT`` (-O1) and the bench's processes at
``VLT_BENCH_OPT`` (-O0), the level of the slow files (constructors and
set-up), so that they share its precompiled header instead of parsing the
verilated header text, about 20 s of CPU a file. In every bench the other files are
compiled in groups of about 8 MB of C++ per level, because the compiler
spends about half a second on each file's start, loading the precompiled
header. The bench is verilated without gate
optimization (``-fno-gate``), which on release 2.0 cut its verilation from
683 s to 212 s of one thread for a 4,096-vector test about 5% slower. The
unit benches and the reduced bench run for far less time than they take to
build, so they compile at ``VLT_QUICK_OPT`` (-O0) throughout, with their
loops left as loops and in files of 100,000 statements instead of 20,000
(``VLT_QUICK_FLAGS``). At -O0 the start of each file, which loads the
precompiled header of up to 200 MB, weighs about as much as its code. The reduced bench holds only the
four tests that ``dv/tb/bb_tests.txt`` marks ``reduced``
(``BB_TB_REDUCED_TESTS``), so a test newly marked ``reduced`` must be added
to that list in ``run_test`` too. Each top-level test is forked in
``run_test``, so Verilator writes it as a coroutine of its own and the bench
compiles in about twenty files instead of one very long one. Verilator's
run-time files go through ccache when ``VLT_OBJCACHE`` names it. The
coverage builds give the benches and the checkers that ``dv/`` binds into
the design no line or branch points (``dv/coverage/coverage.vlt``), because
only ``rtl/`` is counted. Their covergroups and cover properties stay.
``VLT_OPT_<bench>``, ``VLT_BLOCK_OPT_<bench>`` and ``VLT_DEFINES_<bench>``
set the levels and options of one bench. ``make coverage`` makes only the
builds of benches that still have a test in it, so ``unit_qr``,
``unit_qr_exact`` and the reduced bench are built there by ``make
test-verilator`` alone (see Code coverage).

Keeping the CORDIC cells (``bb_cordic_rot``, ``bb_cordic_vec`` and
``bb_cordic_gain``) out of line in ``dv/bb_sim.vlt`` was measured on the
coverage builds of this version and not taken. ``unit_qr`` then built in
713 s of CPU instead of 831 s and the product bench in 2,189 s instead of
2,324 s, but ``top_rx8_shapes`` ran in 60 s instead of 50 s, which costs
more than it saves over the product bench's tests. With coverage on,
Verilator still wrote the cells' code once for each instance.

Code coverage
~~~~~~~~~~~~~

``make coverage`` collects line, branch and covergroup coverage (no toggle
coverage) over the tests of ``make test`` less those of ``COV_LEAVE_OUT``
in the ``Makefile`` (see below), merges the data with
``verilator_coverage`` and checks the lines and branches of ``rtl/``
against 90% each and the cover points against the rule of Cover points
above. Verilator counts procedural statements only, so the line figure
leaves out every ``assign``. Lines that no test can reach are left out in
``dv/coverage/exclusions.txt``, each with its reason, and the annotated
sources are written to ``build/coverage/report/annotated``. On this version,
in the CI run with its 103 tests:

=====================  ===========  =========================================
Figure                 Target       Measured
=====================  ===========  =========================================
lines of ``rtl/``      90%          100.0% (1,293 of 1,293)
branches of ``rtl/``   90%          100.0% (564 of 564 arms)
cover points           every bin    every bin of the 9 cover points hit
=====================  ===========  =========================================

A bank's age counter in ``bb_desc_queue`` saturates after 32,767 idle
cycles of READY, which only ``top_bank_give_up_long`` reaches, holding both
banks for 40,000 cycles with the data input idle. That test found the count plus one in the overdue compare wrapping
to zero at saturation, and it passes since the compare was widened.

The holder eviction of the reduced queue (``g_holder_evict``) is built only
in the reduced build, whose bench is not built for coverage, so none of its
points is counted. ``top_bank_give_up_reduced`` runs it in the simulator.

The coverage run leaves out 25 of the 128 tests. On the data of a run of all
100 tests of an earlier version they added no line, branch arm or bin to
what the others hit, and together they cost 61% of its CPU. The 28 tests
added since (the stale-queue, late a-priori, random queue, bank give-up and
waiting-beat tests) were not checked this way, and their seven on the
reduced bench are left out as every reduced test is. We checked the 100
tests one file a test, by merging every subset below and comparing the
points, hits and bins with the whole. ``make test`` still runs every one of
them in the simulator.
The CPU below is from that run (three jobs at a time beside other work),
which took 9,962 s of CPU in all:

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Left out
     - CPU
     - Why
   * - ``top_prior_wait``, ``top_mmse_qr_time``, ``top_qr_time_8rx``,
       ``top_qr_time``, ``top_full_rate_8x4``, ``top_mmse_full_rate_8x4``,
       ``top_full_rate_4096``, ``top_full_rate_qam4096``,
       ``top_stall_tolerance``
     - 2,998 s
     - long runs of vectors or waits through code that the short tests
       cover. They are there for their latency and rate figures
   * - ``top_random_s1`` to ``top_random_s3``
     - 381 s
     - seeds 4 and 5 hit every point and every COVER bin of the random test
   * - ``unit_qr``
     - 934 s
     - the product bench covers the whole QR. The build is 831 s of it
   * - ``unit_qr_exact``
     - 521 s
     - as ``unit_qr``, with a build of 512 s
   * - the four tests marked ``reduced``
     - 1,226 s
     - the reduced top has no procedural code of its own, and its units
       run in the product bench. The build is 1,084 s of it

The benches of ``unit_qr``, ``unit_qr_exact`` and the reduced top then have
no test in ``make coverage``, so their coverage builds are not made. The
same data show that 12 tests alone would hit every point, but the short
tests cost about 1,100 s together and a set that small leaves no margin
for changes of the RTL, so we leave out only the expensive ones.
A test that gains a point of its own must come off the list, so when the
figures drop after a change, run the left-out tests under coverage first
(``make coverage COV_LEAVE_OUT=``).

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs what is missing and starts the seven targets of the
test command together under one make job server, with a token for each core
that ``nproc`` reports, so taskset and a container's limits are honoured.
Every build, simulation, proof task, mutant, eqy run and lint or elab
command holds a token while it runs, and the scripts that hand out the jobs
hold none while they wait, so a proof's timeout acts as a budget of CPU
time. Coverage and formal take the first tokens, for the top-level build
and the vector proof, and ``mutants`` waits for ``mutants-prove``. Each
target writes its own log (``build/ci_<target>.log``) and runs to its end,
the logs are printed whole at the end, and the run fails when any target
fails. It must finish within 120 minutes on two cores, and we keep 90
minutes as our margin. On this version it passed in 6,405 s (107 minutes,
past the margin, see Known issues in the README) with 12,773 s of CPU, run as ``HOME=$(mktemp -d) taskset -c 0,1 bash
.ci/run`` in a clean clone with nothing else on the machine. A target's
wall time includes the time its jobs waited for a token, and its CPU is the
user and system time of its own jobs.

======================  ========  ========
Target                  Wall      CPU
======================  ========  ========
``make coverage``       6,240 s   6,377 s
``make test``           6,342 s   2,496 s
``make formal``         3,582 s   1,733 s
``make mutants-prove``  3,024 s   519 s
``make mutants``        1,651 s   1,266 s
``make elab``           270 s     5 s
``make lint``           685 s     377 s
whole run               6,405 s   12,773 s
======================  ========  ========

Memory is shared out beside the tokens. A job that can take more than about
a gigabyte gives its measured peak in the Makefile, and ``dv/memory.py``
starts it only once that peak fits beside the peaks of the jobs already
running. The budget is the machine's memory, or the cgroup's limit when that
is lower, less 1 GB and 0.5 GB per core for the jobs that give no peak, and
``BB_MEMORY_GB`` sets it by hand. A job also leaves room for those that
began waiting before it, so the compiler calls cannot hold off the 5.6 GB
lint for ever, and a job larger than the whole budget runs alone. Each
reservation is a file in a folder of the temporary directory, locked by its
job, so the file of a job that died is removed by the next job that looks. A
waiting job keeps its token, which on eight cores can leave a core idle for a
while. With two cores and 24 GB the budget is 21.5 GB, and the two largest
jobs need 11 GB, so nothing waits. With eight cores, where the lint of the
product was once killed for want of memory, the budget is 18.5 GB. The
mutants' tests reserve through the test command of their own copy.

The peaks below are the largest resident size that ``/usr/bin/time -v``
reported, one job at a time, in GB of 2^30 bytes. The top-level bench's
Verilator step is its own 4.9 GB and the 0.4 GB of the Verilator process
that starts it for the hierarchy. The compiler call is that of the
top-level bench's largest group (14.5 MB of C++ at -O1, 22 s), above its
precompiled headers (0.9 GB) and the K-best level at -O2 (0.7 GB). The
other tasks of ``bb_mimo.sby`` are given the peak of ``vector``, although
``queue_prove`` and ``bank_prove`` took 0.5 GB and ``vector_apb`` of ``make
formal-vector``, which goes deeper, took 1.19 GB, more than the 1.0 GB it is
given. Jobs that give no peak stay well below 1 GB: a unit
bench in the simulator (``unit_lane`` 0.4 GB), slang (0.15 GB), the
synthesis read of ``make elab`` (0.25 GB) and eqy on the output block
(0.2 GB). The link of a Verilator build, the runs of the verilated benches
and the Verilator step of the smaller unit benches were not measured.

==================================================  ======
Job                                                 Peak
==================================================  ======
Verilator lint of ``bb_mimo_top``                   5.6 GB
Verilator lint of ``bb_mimo_top_reduced``           2.7 GB
Verilator, top-level bench under coverage           5.4 GB
Verilator, reduced bench under coverage             4.5 GB
Verilator, ``unit_qr`` under coverage               4.5 GB
Verilator, ``unit_qr_exact`` under coverage         2.6 GB
one compiler call of a Verilator build              1.0 GB
simulator, product bench (``top_full_rate_8x4``)    1.1 GB
simulator, reduced bench (``top_reduced``)          0.9 GB
proof task ``bb_mimo:vector``                       1.0 GB
one eqy run of ``make mutants-prove`` (``M10``)     1.6 GB
==================================================  ======

What is run and what is not
---------------------------

On this version CI ran as above: all 128 tests in the simulator and 103 of
them again under coverage in Verilator, lint and the whole-design read, all
21 proof tasks and the 50 planted faults. Outside CI, ``make
formal-vector`` and ``make gls`` (five tests) passed on this version.
``make formal-cordic`` (40 tasks), ``make fixed-point`` and ``make
accuracy`` passed on the version before the bank give-up and were not run
again, because the changes since touch only the descriptor queue and the
ingest. The random test was not run on further seeds on this version.

These checks are missing or weaker than they look:

* The bank of a row write is held to the claim rule only where the model
  can be sure of both banks' states (see Testbench), and otherwise to the
  bank of the packet's first row. The limits of 8 and 100 cycles there are
  the bench's choice, not the specification's, and the second relies on the
  QR writing a row 180 cycles after it takes the matrix. A packet that
  writes no row has its bank checked only when bank 0 was clearly free.
* The model takes a bank's first READY cycle from the block's own last row
  write, so the edge at which a holder becomes overdue is held to the
  specification only as far as the QR bound checks that write.
* ``make test-verilator`` has not run the whole suite on this version.
  ``make coverage`` runs 103 of the 128 tests in Verilator in each CI run,
  and the 25 of ``COV_LEAVE_OUT`` run in the simulator only (see Code
  coverage). Its one whole run, of the 49 tests of the time, passed. It came before
  the reduced build's shorter level latency, the queue's list of departed
  descriptors and the 14 top-level tests of ``dv/tb/bb_tb_spec.svh``.
* In Verilator the unit benches start from zero, and ``top_random_init``
  from a random state of the whole bench, so the random start state of the
  units alone is checked in the simulator only.
* The unit benches compile the product's K-best level at -O0 with its loops
  not unrolled, which has not been timed against -O2.
