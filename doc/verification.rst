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
  the configuration it runs (136 in the product, 104 in the reduced build);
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

Random test
-----------

``top_random_s1`` to ``top_random_s5`` run the same test on the seeds 1 to 5
(``+SEED``). Seeds 1 to 3 load the time base twice while vectors are in
flight. Seeds 4 and 5 load it only at the end, once the inputs are quiet,
and run 14 packets instead of 10. The test shuffles a list
of episodes and runs them with the sources, the sink and the host all
active:

* packets of random shape (4x1 to 4x4), per-stream modulation, N_sc from 1
  to 96 and one or two symbols, each with new settings (norm, LLR mode,
  shift, clip, a-priori scale) about a third of the time. The channel of the
  next packet is sent while the current one is detected. Stream 0 takes
  the five modulations in turn for every shape, the other streams draw
  theirs. Line pacing with gaps on every input, or full rate;
* iterative packets, whose second pass is flagged. Their a-priori beats are
  on time, late within PRIOR_WAIT, late past it, missing, or preceded by a
  stale beat, and the last one is sometimes missing. Faults are kept two
  beats apart, so the bench knows the outcome of every flagged vector and
  checks its flags against it;
* early TLAST, late TLAST, vectors past N_sc and early deadlines;
* five checked stalls per seed on full-rate packets of two symbols. Three
  are over the 64-beat tolerance, placed so that the 65th vector presented
  during the stall is the first of a symbol, one in its middle or its last.
  One stall is shorter than the tolerance and one is exactly 64 cycles. The
  bench counts the vectors presented during each stall from their input
  cycles. A marker must come exactly when there are more than 64, and its
  first dropped vector must be the 65th;
* random TREADY (50 to 100 percent) between the checked stalls;
* an error episode with a full queue: bad descriptors, a push to the full
  queue, a channel side skip, a data side skip, a channel that comes after
  its data, a stray channel packet and stray vectors;
* three resets in mid-traffic, at chosen places of a packet (idle, during
  its channel, in each third of its data, while its output drains), with
  the counters checked before and a register access in the first cycle
  after each;
* quiet points, where the counters, STATUS and ``irq`` are checked and
  STATUS is cleared, the counters cleared, and IRQ_ENABLE and PRIOR_WAIT
  written at random;
* two time base loads while a packet's vectors are under way, forward or
  back. The scoreboard follows each load, so the vectors joined before it
  keep their stamps and the later ones count from the loaded value;
* at the end, time base loads against three pending deadlines. The load
  passes the first, the counting then reaches the second and the third
  stays far ahead. TIME_LO, TIME_HI and DEADLINE_MISS are checked, then
  come a reset and one last packet.

Settings and PRIOR_WAIT are written only at safe points. SETTINGS is written
once every channel beat has been taken and before the next channel is
queued, because the copy into the packet context happens when the start beat
leaves its input slice, which can be some cycles after its port transfer.
PRIOR_WAIT is written only when no flagged vector is in flight.

A seed took three to four minutes in the simulator, on a machine that was
running other jobs. ``+PACKETS``, ``+STALLS``, ``+RESETS`` and
``+LOADS`` change the number of episodes, and ``+FIRST_RESET`` the place of
the first reset.

After the eight-antenna change the random test ran in the simulator on 60
seeds beyond the suite's (``+SEED=101`` to 160, with ``+FIRST_RESET``,
``+LOADS`` and ``+PACKETS`` varied as the suite's rows vary them), and the
eight-antenna tests on three further seeds each. Over the 60 seeds every
shape and modulation bin was hit, 8x1 QPSK at least 16 times, though no
single seed hits them all. Seeds 114 and 125 failed, both on the model. A
packet of one subcarrier (8x1 and 4x1) had both beats pass the port while
both banks were held, so its start beat waited in the input slice for a
bank, and the model counted the bound of 2 N_sc + 200 cycles from the port
and took a vector joined about 30 cycles after the claim as surely ready.
``doc/interface.rst`` now counts such a beat from the cycle before it
leaves the slice, and so does the model. Both seeds then passed, as did
``top_qr_time`` and ``top_qr_time_8rx``. The other 58 seeds were not run
again after the change.

The same review of the tests against the specification added three checks:
the bench holds L to the model's figure and the stamp delay to L - 2, and
``top_rx8_group_check`` sends a group-1 beat where group 0 is due and a
TLAST beat in the wrong group. ``top_rx8_reset_half_column`` now also
requires the rest of the cut channel to be dropped before any descriptor is
pushed. Two gaps were left. The R headroom of the mixed 50 dB packets and
the sort and zero-diagonal checks of ``top_rx8_rank_deficient`` and
``top_rx8_saturation`` are computed on the model's QR, so the RTL is held to
them only through bit-exact LLRs. Early and late TLAST on eight-antenna
packets are drawn only by the random test, and no cover bin records them.

Registers and events
--------------------

``top_registers`` reads every register after reset and writes every RW
register with ones, zeros and two patterns, so each field and each reserved
bit is seen both ways. It writes the read-only registers, the counters
included, and checks that nothing changes. Writes to DESC_PUSH and TIME_CMD
without bit 0 must neither push nor load. Every one of the 992 unmapped
words is read and written, with bits 1:0 of PADDR varied, and must answer
with PSLVERR and zero read data. All mapped registers are then read again
and compared. A descriptor staged with every reserved bit set runs as a
packet at the end, so the staging registers are checked through the
datapath too. A second reset, with every register away from its reset
value, must bring all of them back, IRQ_ENABLE, LAST_EVENT and TIME_HI at
zero, with TIME_HI read before any TIME_LO read. DESC_PUSH and TIME_CMD must
read zero, and a counter clear must leave STATUS and LAST_EVENT as they
were.

``top_events`` raises each event code alone, between quiet points, and
checks all eleven counters, STATUS and LAST_EVENT with the packet id of the
event: the refused descriptor for DESC_INVALID and QUEUE_OVERFLOW, the
TUSER packet id of a beat dropped for framing, and the packet of the
vector, channel or descriptor otherwise. A flagged vector past N_sc that
times out raises INDEX_ERROR and APRIORI_ERROR at one edge, so LAST_EVENT
must name code 4. An invalid push to a full queue must raise both
QUEUE_OVERFLOW and DESC_INVALID, with LAST_EVENT at code 8, and an older
a-priori beat dropped alone must name the packet of the vector at the join.
With every STATUS bit set, ``irq`` must follow each IRQ_ENABLE bit alone, and each W1C bit must clear only its own bit. A W1C
or counter clear at the edge of a dropped vector, or the edge before it,
must not lose the event.

``top_event_timing`` checks the cycle of each effect. We count edges as
the bench numbers cycles: edge J ends cycle J, in which the time base is J.
A vector dropped for framing at its join edge J sets STATUS, so a read set
up in cycle J + 1 shows it and one set up in J sees nothing yet, and
``irq`` rises in cycle J + 2. A W1C or counter clear whose access cycle is
J + 1 therefore clears that event. NOT_READY of a vector joined at J shows
to a read set up in J + 1, and PACKET_SKIPPED of a descriptor that the
vector skips to one set up in J + 2. DEADLINE_MISS of deadline D takes
effect two edges late and shows to a read set up in D + 3. The test
measures each of these cycles and prints it, then checks it. The model keeps its counts as
raised and as taken effect, and a W1C or counter clear in the bench and the
model removes only what took effect before its edge.

``top_settings_swap`` writes SETTINGS after a packet's channel start beat
and again in the middle of its data, with a plain and a flagged pass per
packet, and every packet must keep the settings of its own start.
``top_enable`` clears the enable inside a channel and inside a packet's
data. Both run on to their end, while the next start beats wait in their
slices until the enable is set again. ``top_tuser_unchecked`` sends a
channel whose beats after the first carry other subcarrier, column and
packet id fields, one of them those of a start beat, and vectors whose
symbol and packet id after the opening vector are random. Every vector must
be ready, with its own TUSER fields carried to the output, and no event may
be raised.

Edges of the event and queue rules
----------------------------------

These tests place one request at an exact edge and check what the
specification gives there, each in several runs that differ by one cycle.
Where a test needs a fresh queue between runs it resets the block.

``top_deadline_edge`` has a descriptor A of deadline D, whose channel is
skipped by the channel of the next packet, leave the queue when its own
one-vector packet is joined at D - 1, D or D + 1. Only the join at D + 1
leaves A in the queue in cycle D, so only that run may raise DEADLINE_MISS.
It must take effect at D + 2, after A's NOT_READY of D + 1, so STATUS shows
it to a read set up in D + 3 but not in D + 2, ``irq`` rises in D + 4 and
LAST_EVENT names code 3 for A. ``top_deadline_edge_skip`` does the same with
A finished by the opening vector of the next packet, which skips it. In the
run at D + 1 the miss (raised at D) and the skip (raised at D + 1) must both
take effect at D + 2, so a read set up in D + 3 shows both STATUS bits,
``irq`` rises in D + 4 and LAST_EVENT names code 3 for A.
``top_deadline_push`` pushes a descriptor with its push edge at D - 2 to
D + 1. It is in the queue from the cycle after the push, so ``irq`` must
rise in D + 4, D + 4, D + 5 and D + 6.

``top_event_order`` raises three misses at one deadline, and two skips by
one opening vector. They must take effect one per edge, the head of the
queue first, which the counters and LAST_EVENT show cycle by cycle.
``top_queue_leave`` reads QUEUE_STATUS in J, J + 1 and J + 2 around the join
J of the one vector that finishes a descriptor whose channel was skipped,
and pushes into the full queue with the push edge at J - 1, J and J + 1.
The descriptor leaves at J, so only the last push is taken, because
fullness is taken before the cycle. The test checks QUEUE_STATUS and
QUEUE_OVERFLOW against that rule, the model's verdict on the push against
the block's, and the counters against the model at the end of every run.
``top_queue_leave_skip`` does the same with the descriptor skipped at J by
the opening vector of the next packet.
``top_index_not_ready`` sends a vector beyond N_sc in a packet whose
channel never came, which must carry both flags and count both INDEX_ERROR
and NOT_READY, then one in a ready packet, which carries the index error
alone. The first packet and a second one of that kind are finished on the
data side first and leave together when the next channel skips them.
``top_event_edges`` measures by ``irq`` the effect edge of DESC_INVALID,
QUEUE_OVERFLOW, INDEX_ERROR, APRIORI_ERROR of a vector alone and of an older
beat, and OVERRUN of the 65th vector of a stall, whose effect comes one edge
after t + L. ``top_framing_same_edge`` drops a stray vector and a stray
channel beat for framing at one edge. The specification does not give the
edge at which a channel beat leaves its slice, so the test finds the one
transfer cycle that puts both drops at the vector's edge, from the counter
in J and J + 1, and there LAST_EVENT must name the vector's packet.

``top_prior_wrap`` sends a-priori beats whose symbols differ from their
vectors' across the wrap of the 12-bit symbol (4095 against 0, 4094 against
0) and by 2047 and 2048, so the order is checked modulo 4096 with 2048
behind. ``top_prior_wait_write`` writes PRIOR_WAIT while a flagged vector
waits: lowered below the count, lowered to the count of the next edge,
raised in time and raised at the edge the old value ran out.
``top_time_wide`` loads the time base 600 cycles below the carry into bit
32. Vectors straddle the carry, TIME_HI must keep the upper half of the last
TIME_LO read, and two deadlines that differ from the time base in the upper
half only must be missed at once and 16 cycles after the carry.
``top_time_wrap`` does the same across the wrap of the time base to zero,
where a descriptor without its channel and with the deadline of all ones
must be missed in the last cycle before the wrap.
``top_reset_held`` resets the block with two beats held in each input
slice, a channel start beat and an opening vector waiting for a descriptor
and two a-priori beats waiting for a packet. After the reset none of them
may be used.

The bench follows the meeting rules exactly. The STATUS bases of a W1C are
taken before the events of the write's own edge, and a counter clear in the
model keeps the increments of its own edge. The model also holds a channel
start beat while both banks are claimed by packets whose data is not
finished, so ``top_settings_bank_wait`` can check that a start beat that
waits for a bank takes the settings of the cycle it claims one.

Cover points
------------

The random test samples these cover points from the bench's own view of the
traffic, never from RTL signals. Each is a covergroup in
``dv/tb/bb_tb_cov.svh``, which compiles in the simulator and in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Cover point
     - Bins
     - Sampled when
   * - ``shape_x_modulation``
     - 4x1 to 4x4 crossed with QPSK to 4096-QAM (24)
     - the first ready beat of a packet leaves, once per present stream
   * - ``norm_x_llr_mode``
     - l2 and l-infinity crossed with a-posteriori and extrinsic (4)
     - the first ready beat of a packet leaves
   * - ``event_code``
     - the 11 event codes
     - a counter read shows the event counted since the last check
   * - ``overrun_position``
     - ``symbol_start``, ``symbol_middle``, ``symbol_end``
     - a marker leaves, by the place of the first dropped vector
   * - ``reset_position``
     - ``idle``, ``channel``, ``data_first_third``, ``data_middle_third``,
       ``data_last_third``, ``output_drain``
     - a reset is asserted
   * - ``stall_length``
     - ``below``, ``equal``, ``above`` the tolerance of 64
     - the bench has checked a stall
   * - ``apriori_outcome``
     - ``used``, ``older_dropped``, ``newer_alone``, ``timeout``
     - a flagged vector leaves with the flags its plan predicts

Verilator returns nothing from ``get_coverage()``, so the bench also counts
the hits itself and prints one line per cover point when the simulation
ends. The simulator prints them after a failure too, Verilator does not::

   COVER stall_length below=1 equal=1 above=1

The rule for the coverage target is that the hits of a bin are summed over
the tests that passed, and every bin of every cover point must reach at
least one. A bin left at zero, or a cover point that no passing test
reports, fails the target. Known failures do not count. In the simulator
(``make test ONLY='top_random_s'``) the five seeds pass and hit every bin at
least twice between them, and ``top_random_s4`` and ``top_random_s5`` alone
hit every bin.

Features against tests
----------------------

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Feature or rule of the specification
     - Tests
     - Cover points
   * - shapes 4x1 to 4x4, modulation per stream, LLRs bit-exact
     - ``top_qpsk_4x2``, ``top_back_to_back``, ``top_all_modulations``,
       ``top_random_s*``; ``unit_qr``, ``unit_qr_exact``, ``unit_kbest``,
       ``unit_lane``
     - ``shape_x_modulation``
   * - norms, LLR modes, shift, clip, a-priori scale
     - ``top_all_modulations``, ``top_apriori``, ``top_random_s*``
     - ``norm_x_llr_mode``
   * - shadowed settings taken at the channel start, written while packets
       are under way
     - ``top_settings_swap``, ``top_settings_bank_wait``, ``top_random_s*``
     -
   * - latency L from the input cycle, order, timestamps
     - every top-level test; ``top_full_rate_4096`` over 4,096 vectors
     -
   * - input slices, TREADY, the join and the input cycle
     - every top-level test; ``unit_slice``
     -
   * - a-priori join (equal, older, newer) and PRIOR_WAIT, the wait of a
       flagged opening vector held for its descriptor or the enable
     - ``top_apriori``, ``top_prior_wait``, ``top_first_cycle``,
       ``top_all_modulations``, ``top_random_s*``
     - ``apriori_outcome``
   * - framing from TUSER, queue, skips, dropped channel, length and index
       errors
     - ``top_errors``, ``top_reset_mid_packet``, ``top_tuser_unchecked``,
       ``top_random_s*``; ``unit_front``
     - ``event_code``
   * - deadlines and the time base, loads included
     - ``top_errors``, ``top_random_s*``
     - ``event_code``
   * - output buffer, 64-beat stall tolerance, overrun markers
     - ``top_stall_tolerance``, ``top_random_s*``; ``unit_output``,
       ``unit_output_props``
     - ``stall_length``, ``overrun_position``
   * - reset in mid-traffic, access in the first cycle after reset, random
       start state
     - ``top_reset_mid_packet``, ``top_reduced_reset_mid_packet``,
       ``top_random_init``, ``top_first_cycle``, ``top_random_s*``
     - ``reset_position``
   * - registers, W1C, counter clear, ``irq``, PSLVERR
     - ``top_registers``, ``top_events``, ``top_errors``, ``top_random_s*``;
       ``unit_regs``
     - ``event_code``
   * - every register's reset value and fields, read-only and write-only
       registers, every unmapped word, PADDR bits 1:0, PSTRB and PPROT
     - ``top_registers``
     -
   * - every event code with its counter, STATUS bit and LAST_EVENT, the
       lowest code of one edge, ``irq`` per IRQ_ENABLE bit
     - ``top_events``
     -
   * - the cycle at which an event shows in STATUS, the counters and
       ``irq``, and W1C and counter clear one edge apart from an event
     - ``top_event_timing``
     -
   * - enable low: open packets run on, start beats wait
     - ``top_first_cycle``, ``top_enable``
     -
   * - QR within 2 N + 200 cycles, one matrix every second cycle
     - ``top_qr_time``
     -
   * - one vector per clock
     - ``top_full_rate_4096``
     -
   * - a READY bank released before any vector read it (data side skip,
       vectors past N_sc), one-vector symbols, modulation codes above 4 on
       present and absent streams
     - ``top_coverage_holes``, and ``top_coverage_holes_reduced`` on the
       reduced build with its packets cut to 16 subcarriers
     -
   * - queue tags: an entry that waits for its QR while eight later
       packets are pushed and leave, then two more pushes
     - ``top_queue_tag_reuse``
     -
   * - DEADLINE_MISS of a descriptor that leaves the queue at the edge
       that ends the cycle of its deadline, one edge before and one after
     - ``top_deadline_edge``, ``top_deadline_edge_skip``
     -
   * - DEADLINE_MISS of a descriptor pushed around its own deadline
     - ``top_deadline_push``
     -
   * - misses and skips pending together: one per edge, head of the
       queue first
     - ``top_event_order``
     -
   * - the edge at which a finished descriptor leaves the queue, and a push
       that meets it in a full queue
     - ``top_queue_leave``, ``top_queue_leave_skip``
     -
   * - a vector beyond N_sc in a packet that is not ready and in one that
       is, two descriptors leaving at one channel skip
     - ``top_index_not_ready``
     -
   * - the effect edge of DESC_INVALID, QUEUE_OVERFLOW, INDEX_ERROR,
       APRIORI_ERROR and OVERRUN
     - ``top_event_edges``
     -
   * - LAST_EVENT for a vector and a channel beat dropped at one edge
     - ``top_framing_same_edge``
     -
   * - a-priori order modulo 4096 across the symbol wrap
     - ``top_prior_wrap``
     -
   * - PRIOR_WAIT written while a flagged vector waits
     - ``top_prior_wait_write``
     -
   * - the time base across the carry into bit 32: TIME_HI, timestamps,
       64-bit deadlines
     - ``top_time_wide``
     -
   * - the time base across its wrap to zero, a deadline of all ones
     - ``top_time_wrap``
     -
   * - beats held in the input slices at a reset
     - ``top_reset_held``
     -
   * - 4096-QAM at 4x1 to 4x4 in both norms, and beside the other
       modulations
     - ``top_qam4096_shapes``, ``top_all_modulations``, ``top_random_s*``;
       ``unit_kbest``, ``unit_lane``
     - ``shape_x_modulation``
   * - a multi-user packet of QPSK and 4096-QAM users at 45 and 50 dB with
       no R entry saturated (checked on the model's R)
     - ``top_qam4096_multiuser``, ``top_shape_switch``
     -
   * - 4,096 vectors of 4096-QAM at one vector per clock, every one at the
       L of QPSK
     - ``top_full_rate_qam4096``
     -
   * - full-scale channel and vectors at 4096-QAM, g at its largest
       mantissa and exponent
     - ``top_qam4096_saturation``, ``top_g_max``
     -
   * - exact ties at 4096-QAM on the midpoints next to the outer points and
       at the centre, l2 and l-infinity
     - ``top_qam4096_ties``
     -
   * - iterative passes with a-priori LLRs at 4096-QAM, a strong contrary
       prior, the window rule on the reduced build
     - ``top_qam4096_apriori``, ``top_qam4096_reduced``
     -
   * - modulation codes 6 and 7 refused at the push
     - ``top_desc_codes``
     -
   * - 8x1 to 8x4 at every modulation, single- and multi-user, and 8x4
       at one vector per clock with every vector at the L of 4x1
     - ``top_rx8_shapes``, ``top_full_rate_8x4``, ``top_random_s*``
     - ``shape_x_modulation``
   * - 4- and 8-antenna packets back to back, so that each bank holds both
     - ``top_rx_alternate``
     -
   * - the QR time at N = 1 and N = 4096 for 4x1, 4x4, 8x1 and 8x4, and an
       8-antenna channel never held off
     - ``top_qr_time_8rx``
     -
   * - an 8x4 zero column at each position, rank-deficient 8x4 channels,
       full-scale 8-antenna inputs at the largest g with the saturated
       column sorted last
     - ``top_rx8_rank_deficient``, ``top_rx8_saturation``,
       ``top_rx8_corner_rank_deficient``, ``top_rx8_corner_saturation``
     -
   * - random entries 4 to 7 in the vectors of a 4-antenna packet, which
       must give the LLRs of zeros
     - ``top_absent_entries``
     -
   * - a reset right after the first beat of an 8x1 packet, the next
       packet whole
     - ``top_rx8_reset_half_column``
     -
   * - antenna groups out of order: 4-antenna beats to an 8-antenna
       descriptor, a missing group-1 beat, 8-antenna beats to a 4-antenna
       descriptor
     - ``top_rx8_group_check``
     -
   * - antenna count codes other than 4 and 8 refused at the push, DESC_NRX
       holding what was written
     - ``top_antenna_codes``, ``top_registers``
     -
   * - iterative passes at 8x4, and QPSK beside 4096-QAM at 8x4 and 50 dB
       with no R entry saturated (checked on the model's R)
     - ``top_apriori_8x4``, ``top_mixed_8x4_50db``, ``top_qam4096_rx8_mixed``
     -

Accuracy
--------

``make accuracy`` runs the RTL in the simulator on i.i.d. Rayleigh vectors,
one channel per vector, and compares its hard decisions with those of the
floating-point K-best. At every point the RTL's bit error rate must be within
10% relative of the float model's. By default the test runs 20,000 vectors at
each of its seven fixed points, and the README gives the figures.

.. list-table:: Accuracy points
   :header-rows: 1

   * - Shape
     - Modulation
     - SNR, dB
     - Float K-best bit error rate near
   * - 4x4
     - 16-QAM
     - 18.7, 22.0, 25.0
     - 1e-2, 1e-3, 1e-4
   * - 4x4
     - 4096-QAM
     - 44.0, 50.0
     - 1e-2, 1e-3
   * - 8x4
     - 16-QAM
     - 12.5, 15.5
     - 1e-2, 1e-3

The 8x4 points come from ``make accuracy-sweep MOD=1 NRX=8 SNRS="12.5 13.0
15.0 15.5"`` (20,000 vectors each), which gave 1.09e-2, 7.82e-3, 1.56e-3 and
9.31e-4 (3,474, 2,503, 499 and 298 bit errors). In the stimulus an 8x4
packet sends each column as two channel beats, antenna group 0 first, and
vectors of eight entries. On this version all seven points passed in one
run of 417 s with three simulators, the five 4x4 points with the same error
counts as on release 2.0 and the 8x4 points within -0.1% and -0.3%.
``ACCURACY_ARGS`` picks points and counts, as in ``make accuracy
ACCURACY_ARGS='--points 1:25.0 1:15.5:8 --vectors 200000'``, where a third
field of 8 names an 8x4 point. A point's vectors always come from its named
seed, so a larger count is a new draw, not the 20,000 and more. The script splits a point into simulator runs of at most 40,000
vectors (ten packets of 4,000 subcarriers), three at a time, each of about
580 MB.

At 16-QAM and 25.0 dB the 20,000 vectors give only 24 errors, so the 95%
interval of the difference reaches from -15.4% to +15.4%. With 200,000
vectors the float model made 235 errors (7.34e-5) and the RTL 232
(7.25e-5), a difference of -1.3% with a 95% interval of -3.8% to +1.3%, so
the point is met. That run was made on release 2.0 and not repeated. Every bit that the RTL got wrong the float model got wrong
as well. The run took 1,502 s on a shared machine.

Formal proofs
-------------

``make formal`` proves what a bench would reach only by chance. It runs the
17 tasks of four SymbiYosys files, each as a solver run of its own on one
core, longest first, so every timeout counts from its own task's start. A
task that fails, times out or ends undecided fails the target, and so does a
task of the files that is missing from the list. The tasks that prove the
stages of the CORDIC rotation cell and vectoring unit and the word ranges of
the CORDIC chain run outside CI in ``make formal-cordic`` (see CORDIC stages
and CORDIC word ranges below), and the vector path of the reduced top to
depth 141 runs outside CI in ``make formal-vector`` (see Reduced top). The
properties are written in checkers that are bound into the design, so every
top-level test checks them too. Each is a clocked assertion of one
expression over shadow state, with the synchronized reset in
``disable iff``. ``make formal-output``, ``make formal-top``,
``make formal-queue`` and ``make formal-qr-bank`` run one file each.

The times below are wall times on the 8-core development machine, most of
them while it ran other jobs.

Output unit
~~~~~~~~~~~

``dv/formal/bb_output.sby`` proves the output unit alone at skid depths 4
and 2: order, accounting by markers, latency and progress by bounded model
checking, and the stability of a beat while TREADY is low unbounded. The
bounded tasks run ABC's ``bmc3`` on the CaDiCaL solver (``-c``), because the
default solver takes about four times longer on ``latency2``. Times of the
bounded tasks, run one at a time at a load average of about 30:

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Result
     - Time
   * - ``order4``
     - 19
     - pass
     - 291 s
   * - ``latency4``
     - 19
     - pass
     - 76 s
   * - ``progress4``
     - 24
     - pass
     - 179 s
   * - ``order2``
     - 17
     - pass
     - 107 s
   * - ``progress2``
     - 21
     - pass
     - 322 s
   * - ``latency2``
     - 19
     - pass
     - 217 s

Reduced top
~~~~~~~~~~~

``dv/formal/bb_mimo.sby`` proves the reduced top (``bb_mimo_top_reduced``)
with every input free and a reset allowed in any cycle after the first. Its
checkers are in ``dv/formal/bb_props_bind.sv``.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Checker, bound into
     - Property
     - Proof
   * - ``bb_top_props``, ``bb_mimo_top``
     - Every vector joined at the data side reaches the output's arrival
       stage exactly L - 1 cycles after its join cycle (L after its input
       cycle), and nothing else arrives. It arrives with the subcarrier,
       symbol, packet id and TLAST of its TUSER. With the buffer empty (no
       beat held or presented) and no drop earlier in its symbol, it is on
       ``m_axis_llr`` in that cycle.
     - bounded, depth 124 in CI (``vector``) and 141 outside it
       (``vector_apb``)
   * - ``bb_bank_props``, ``bb_chan_mem``
     - A bank is claimed only when free and is released once per claim. It
       is held from its claim to its release, and vectors read it only in
       READY or ACTIVE.
     - unbounded, PDR (``bank_prove``)
   * - ``bb_bank_props``, ``bb_chan_mem``
     - The QR writes only a claimed bank, and never again once a vector has
       read it in that claim.
     - unbounded, k-induction (``fill_prove`` of ``bb_qr_bank.sby``)
   * - ``bb_queue_props``, ``bb_desc_queue``
     - A push into a queue that is not full is taken behind the older
       entries, and entries keep their descriptors. Each side reaches a
       descriptor once, by a take or a skip. An entry leaves only when both
       sides are done with it. A data release names at most one entry, and
       it lands on the entry the data side finished two cycles before, if
       that entry is still queued, and on no other.
     - unbounded, PDR (``queue_prove``, and ``bb_queue.sby`` at the
       product's size)
   * - ``bb_desc_queue`` (own assertions)
     - The tags of the queued entries are distinct. The count matches the
       valid entries, which are packed at the bottom, at most one entry is
       open on the data side and every bank has at most one holder. The
       list of departed descriptors is packed, and each of its records has
       an event still to raise.
     - unbounded, PDR (``bb_queue.sby``), and every simulation

The reduced build's L is 104, so a vector joined in cycle c arrives at the
output's arrival stage in cycle c + 103. Cycles are counted as the prover
counts its steps, from the reset in cycle 0. A proof to depth N checks every
cycle up to N - 1, and so every vector joined up to cycle N - 104.

The depth is set by a packet whose descriptor is pushed over APB after
reset, because the descriptor takes nine writes (the eight staging
registers and PUSH) and the bus needs two cycles for each. The count below
takes the fastest legal host and a data source that sends one vector per
cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - 0
     - reset asserted, the only cycle the harness fixes
   * - 3
     - setup phase of the first write, allowed in the last cycle of reset
   * - 4
     - synchronized reset released, first write completes
   * - 4 to 18
     - writes to DESC_ID, DESC_NSC, DESC_NSYM, DESC_STREAMS, DESC_G,
       DESC_DEADLINE_LO, DESC_DEADLINE_HI and DESC_NRX, one every two cycles
   * - 20
     - write to DESC_PUSH, the descriptor is queued at the end of the cycle
   * - 21
     - first vector joined, opening the packet
   * - 36
     - 16th and last vector of the reduced packet joined
   * - 139
     - last vector of the packet at the arrival stage (36 + 103)
   * - 140
     - a further vector, joined in cycle 37, at the arrival stage

A packet therefore needs depth 140, and 141 covers one vector of the next
packet as well. ``vector_apb`` runs to depth 141 in ``make formal-vector``,
outside CI, because it takes about 40 minutes of one core (below), which
the two-core CI run has no room for. A host that leaves DESC_NRX, the
deadline or the id at their reset values pushes sooner and is covered too.

Because the task leaves the queue's answers free, the proof also lets a
packet open without a descriptor, from cycle 5 on. ``vector``, the same
proof to depth 124, runs in ``make formal``. It covers such a packet whole
(its 16th vector is joined in cycle 20 and arrives in cycle 123), but not
one whose descriptor is pushed over APB first. The harness leaves APB
free and does not hold the bus to its protocol, so it also allows a write in
every cycle. A cover run with the queue's answers kept, made before DESC_NRX
was added, reached a push with all seven staging registers of that time
written in cycle 11 and the join that opens its packet in cycle 12, and the
synchronized reset was released in cycle 4, as counted above. It has not
been repeated with eight staging registers.

``vector_apb`` does not cover an arrival after cycle 140. A vector joined after
cycle 37, for example the rest of a second packet or a packet behind a
slower host or a long a-priori wait, is checked only in simulation, and the
vector path of the product build is not proved.

Before the eight-antenna change (L = 102), the same proof to depth 137 passed
with ``abc bmc3``. It was first run alone on two
cores, as ``sby -f -j 1`` on a copy of ``dv/formal/bb_mimo.sby`` whose task
``vector`` had depth 137, under ``taskset -c 2-3``. It took 3,362 s of wall time and 2,370 s of CPU time,
and its peak memory was 2.1 GB. The machine ran other
jobs at a load average of about 7, and the task got 70 % of a core. Reading
and preparing the design took 231 s. The steps are easy up to step 105,
and from there each costs more:

.. list-table::
   :header-rows: 1

   * - Steps
     - Time per step
   * - up to 105
     - under 1 s
   * - 106 to 121
     - 16 s to 83 s
   * - 122 to 136
     - 85 s to 217 s

The cost grows with the vectors in flight, because the solver has to relate
each lane's beat buffer pointers to the slot that holds the followed vector.
The K-best levels, survivor memories and LLR units need no cut of their own
for this task. Their only reader is the LLR word of each lane, which is
already cut, so none of their registers is left in the model handed to the
solver and cutting them would not change the step times.

Two attempts at an unbounded proof by induction were made and neither
decided, so the bounded proof is kept. Both added invariants to
``bb_top_props`` on the valid bits, lane bits and tags of every stage from
the join to the arrival, the lanes' vectors in flight against the joins
(with the lane given by the parity of the join cycle), the beat buffer
pointers (the write pointer leads the read pointer by the vectors written
and not yet read, modulo the depth of 43), and the slot of the followed
vector in its lane's beat buffer. Note that a clocked assertion is checked
one cycle after the values it samples, so induction needs at least three
frames here.

* The first attempt gave the slot as the read pointer plus the older
  vectors of the lane still unread. The valid, lane and flight invariants
  alone closed by 3-induction in ABC (``ind -F 3``) in under a second, and
  adding the pointer invariant took 80 s. With the tag and slot invariants
  the whole set did not decide. ``ind -F 3`` ran for 15 minutes and
  ``ind -F 4`` for 10, the k-induction of ``smtbmc yices`` at depth 2 for
  22 minutes, and ``abc pdr`` twice for about 5 and 7 minutes, all without
  a result.
* The second attempt also counted the followed vector and the younger ones
  of its lane, so that a write into its slot could be ruled out without
  relating counts over different windows. ``ind -F 3`` ran for 24 minutes
  and ``yosys-smtbmc`` with Yices at depth 3 for 25 minutes without a
  result. ``abc pdr``, which works on each property alone, proved the
  arrival, front valid, front lane and output valid properties within 7
  minutes and left the rest open. The set without the tags did not decide
  in 15 minutes of ``ind -F 3`` either, so the counting of the beat buffer
  is what the solvers could not close.

The invariants are not in the checker, because they did not make the proof
unbounded and would only add to the bounded one.

The proof follows one vector, picked freely among the joins, which stands for
every vector. Simulation checks every vector against a delay line of its
TUSER fields. Order and exactly-once delivery at the port follow from the
arrival property together with the output unit's own proofs, which take
every arrival from there: a kept beat leaves in order or is counted by
exactly one marker, and leaves within a bounded time while TREADY is high.

The datapath is cut with Yosys ``cutpoint``, which turns a net into a free
input in every cycle. The cuts are the QR's working matrices and output
row, the channel-memory read data, the rotation's y~ and the LLRs of both
lanes. No property reads arithmetic. Valid bits, lane choice, banks, row
addresses and TUSER fields travel beside the datapath in pipeline registers,
the lanes' metadata buffers and the output buffer, and all of those are kept.
What only fed the cut nets then drops out: the K-best engines, survivor
memories, LLR units, context buffers and channel rows. Some tasks cut more,
and a proof with a net left free holds for every value the real logic could
give it:

* ``vector`` leaves the queue's answers to the data side and the bank status
  free, so packets may open in any cycle.
* ``bank_prove`` and ``queue_prove`` leave the register block's outputs free
  (pushes, settings, enable, time base) and the QR's outputs (valid, row,
  bank and ready). The QR write properties need what the QR guarantees of
  its rows and are proved in ``bb_qr_bank.sby`` instead.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time
   * - ``vector``
     - abc bmc3 on Glucose, depth 124
     - pass
     - 207 s of CPU in ``make formal CORES=2``, beside other jobs at a
       load average of 6 to 9 on eight cores
   * - ``vector_apb``
     - abc bmc3 on Glucose, depth 141
     - pass
     - 507 s wall and 510 s CPU in ``make formal-vector``, beside other
       jobs at a load average falling from about 9 to 2 (2,220 s of CPU
       before the cheaper reading described under QR bank writes)
   * - ``bank_prove``
     - abc pdr
     - pass, unbounded
     - 9 s of CPU in the same run
   * - ``queue_prove``
     - abc pdr
     - pass, unbounded
     - 10 s of CPU in the same run

The timeout of ``vector_apb`` is two hours (``timeout 7200``), about three
times its wall time at depth 141 on a loaded machine. The other three tasks
keep 30 minutes.

Descriptor queue
~~~~~~~~~~~~~~~~

``dv/formal/bb_queue.sby`` proves the product's descriptor queue alone, with
four entries and eight tags, every input free and a reset allowed in any
cycle after the first. The reduced top has a two-entry queue, so this is
where the product's size is proved. The ingest's own guarantees are assumed:

* the data side opens a packet only on a hit and while no packet is open,
  and finishes only the packet it has open or opens in that cycle,
* the release of a finished packet comes exactly two cycles after the
  finish, with the tag the queue gave for it,
* the channel side takes an entry only on a hit, and claims a bank only
  when no entry holds it or its holder releases it in that cycle.

Each assumption is an assertion in ``bb_desc_queue`` or ``bb_queue_props``,
so every top-level simulation and ``queue_prove`` check it against the real
ingest. Against a tag counter in place of the lowest free tag, the ``prove``
task fails ``a_tags_distinct`` at step 17.

Two more tasks, ``room`` at the product's size and ``room_reduced`` at the
reduced build's, add one assumption, that pushes come at least two cycles
apart as an APB write makes them. They prove ``a_gone_room``: the list of
departed descriptors always has room for a finished entry with an event
still to raise, so none is held in the queue. The ``prove`` task leaves that
assertion out, because with a push in every cycle the list can fill (a run
without the assumption failed it at step 51). The spacing is an assertion of
``bb_regs`` (``desc_push |=> !desc_push``), checked in every simulation but
not proved, since it rests on the host keeping to the APB protocol.

In one ``make formal-queue`` with the list of departed descriptors, beside
other jobs, ``prove`` took 112 s, ``room`` 137 s and ``room_reduced`` 35 s.

QR bank writes
~~~~~~~~~~~~~~

``dv/formal/bb_qr_bank.sby`` proves that the QR writes a bank only while
it fills. It proves the QR alone first and then the reduced top with the QR
replaced by what was proved of it. Its checkers are bound as the others are,
``bb_qr_props`` into ``bb_qr`` in the QR's bench (``unit_qr``) and
``bb_fill_props`` into ``bb_mimo_top`` in every top-level simulation
(``dv/formal/bb_fill_bind.sv``). ``bb_fill_props`` holds its own instance of
``bb_qr_props`` on the QR's ports, so the top-level simulations check the
QR's properties too.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Checker, bound into
     - Property
     - Proof
   * - ``bb_qr_props``, ``bb_qr``
     - Every row leaves exactly QR_LATENCY (110) cycles after its request was
       accepted, with the bank and address of that request, and no other row
       leaves.
     - unbounded, PDR (``qr_prove``)
   * - ``bb_qr_props``, ``bb_qr``
     - The QR holds at most QR_LATENCY rows of a bank, and a row of a bank
       leaves only while the QR holds one of that bank (``a_out_counted``,
       ``a_occupancy_bound``).
     - unbounded, k-induction at depth 2 (``qr_count``)
   * - ``bb_fill_props``, ``bb_mimo_top``
     - The channel side sends rows only to the bank it claimed, which fills
       until the channel ends. A filling bank has written every row sent to
       it except those in the request register and inside the QR, and no
       other bank has a row on its way.
     - unbounded, k-induction at depth 2 (``fill_prove``)

``qr_prove`` cuts the QR's datapath as ``bb_mimo.sby`` does (scaled matrix,
norms, working matrices and output row). The valid bits, bank and address
travel beside it in their own registers, so the cut leaves them exact.
``qr_count`` assumes the latency and tags of ``qr_prove`` and leaves the
QR's outputs free. It keeps, for each bank, the number of its requests taken
in each window of the last i + 1 cycles, which relates each stage only to
the one before it. A single count over the whole delay line does not close
(it timed out after 15 minutes).

``fill_prove`` runs on the reduced top with the QR's outputs and ready free
and only ``a_out_counted`` and ``a_occupancy_bound`` assumed, so the rows may
leave in any order and after any time. The properties that ``bank_prove``
proved with the QR's outputs wholly free are assumed too (claim, release,
held and read in READY or ACTIVE), because asserted they need the state of
the queue and the induction fails on ``a_read_ready``. The cuts are those of
``bank_prove``. Neither the row data nor its address decides a bank's
state, so the proof holds for every value the cut logic could give. The
assumptions chain as follows, and none rests on the proof that uses it:

* ``qr_prove`` assumes nothing of the QR's inputs.
* ``qr_count`` assumes ``a_out_valid`` and ``a_out_bank`` from ``qr_prove``.
* ``fill_prove`` assumes ``a_out_counted`` and ``a_occupancy_bound`` from
  ``qr_count``, and ``a_claim_free``, ``a_release_held``, ``a_read_held``,
  ``a_held_busy`` and ``a_read_ready`` from ``bank_prove``.

With the RTL changed so that a bank leaves FILL one row early, the induction
of ``fill_prove`` fails on ``a_fill_only``.

In ``make formal CORES=2``, beside other jobs at a load average of 6 to 9:

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - CPU
   * - ``qr_prove``
     - abc pdr
     - pass, unbounded
     - 105 s
   * - ``qr_count``
     - smtbmc bitwuzla, k-induction depth 2
     - pass, unbounded
     - 41 s
   * - ``fill_prove``
     - smtbmc yices, k-induction depth 2
     - pass, unbounded
     - 6 s

Most of the CPU of the top and QR proofs used to go into reading the
design, because the eight-row QR and the K-best lanes were elaborated whole
before the cuts removed them (reading alone took 230 s in ``fill_prove``).
A unit whose outputs reach only nets that the task cuts is therefore read
as a black box, and ``cutpoint -blackbox`` leaves its outputs free. These
are the CORDIC cells, the K-best levels, survivor memories and LLR units,
and the QR's stages where the QR's outputs are cut. Free outputs can only
widen what the solver explores, and after ABC's cleanup each model has the
inputs, latches and AND nodes it had before. ``vector`` and ``qr_prove``
also map memories and cells to gates before the model is written, because
their properties read only a few bits of wide buffer words and a register
would otherwise be kept whole. Their latches are the same as before, and
the AND nodes differ by a few (49,164 against 49,172 in ``vector``). A
``dsec`` of the two ``qr_prove`` models did not show them equal, which we
take to be the changed input order, but that was not confirmed. ``vector``
runs ``bmc3`` on Glucose and ``qr_count`` on Bitwuzla, each the fastest of
the engines tried on it. ``make formal CORES=2`` then passed all 17 tasks in
325 s of wall time and 644 s of CPU, against 1,861 s of CPU in the last
two-core CI run before the change.

``make formal`` starts all of these together: the output unit's tasks, the
three tasks of the reduced top, the three queue tasks and the three QR bank
tasks.

CORDIC stages
~~~~~~~~~~~~~

Each stage of the QR's rotation cell sums both of its CORDIC iterations in
one add (see Sorted QR in ``doc/design.rst``). ``dv/formal/bb_cordic.sby``
proves, one task per stage, that the stage's result equals the reference
iterations ``qr_pre`` and ``qr_iter`` of ``bb_qr_pkg`` applied in turn to
the stage's input and direction bits, wherever the reference's own range
checks hold. The checker reads the stage signals of ``bb_cordic_rot``
through a bind file that only this proof reads. The stage inputs are free,
so k-induction at depth 2 proves each property unbounded (depth 2 is the
least at which the sampled assertion can fail in the base case). In
simulation the cell's own assertion ``a_result`` checks the same equality
on every valid cycle of every test.

The vectoring unit (``bb_cordic_vec``) is proved stage by stage in the same
way by ``dv/formal/bb_cordic_vec.sby``. Its checker,
``dv/formal/bb_cordic_vec_props.sv``, is bound into the unit by
``dv/formal/bb_cordic_vec_bind.sv``, which the QR's unit bench
(``unit_qr``) also reads, so the simulator runs the same assertions on every
vectoring unit of the QR. For a stage s from 1 to 7 the checker applies
``qr_iter`` twice to the stage's own registers, with shifts 2s-1 and 2s,
each time in the direction given by the sign of v (d = 1 while v >= 0). It
compares both bits of ``dir_next[s+1]`` with the directions of iterations
2s and 2s+1, and the word that stages 1 to 6 hand on (``second``) with the
result of the second call. Stage 7 hands on its directions only.

Stage 0 is checked from the unit's inputs. The reference picks the
pre-rotation as ``dv/qr/qr_ref.py`` does (``pos`` for x < 0 and y >= 0,
``neg`` when both are negative) and applies ``qr_pre`` and iteration 0. The
checker compares ``dir0``, the word loaded into stage 1 and the first bit
of ``dir_next[1]`` with it on the lead cycle. On the trail cycle it compares
``dir0`` with the reference of the lead cycle, which a register of the
checker holds. For example, x = -3 and y = 5 give ``pos``, the pre-rotated
pair (5, 3), d = 1 for iteration 0 and the pair (8, -2) for stage 1.

Every assertion assumes only that the reference is defined, that is, that
none of its steps wraps. These are the conditions that the unit's own range
assertions check in every simulation:

.. list-table::
   :header-rows: 1

   * - Task and assertions
     - Condition assumed
   * - ``stage0``, lead cycle (``a_dir``, ``a_u``, ``a_v``)
     - ``lead[0]``, ``qr_pre_fits`` of (x, y) and ``qr_iter_fits`` of
       iteration 0 on the pre-rotated pair
   * - ``stage0``, trail cycle (``a_trail``)
     - ``lead[0]`` in the cycle before and not in this one, and the
       conditions of the lead cycle held in it
   * - ``stage1`` to ``stage7`` (``a_dir``, and ``a_u`` and ``a_v`` up to
       ``stage6``)
     - ``lead[s]``, ``qr_iter_fits`` of iteration 2s-1 on the stage's
       registers and of iteration 2s on its result

The trail check leaves out a lead cycle right after another, which the
unit's ``a_lead_spacing`` rules out. The stage registers start free, so
k-induction at depth 2 proves stages 1 to 7 unbounded, as for the rotation
cell. Stage 0 runs to depth 4, because its trail check can fail only after
the reset, a lead cycle and its trail. The formal top holds the reset in the
first cycle and leaves it free after that. A fault planted in a copy of the
checker (the held d[0] inverted, and one added to stage 1's u word) gave a
counterexample in ``stage0`` and ``stage1``.

All 17 stage tasks passed in ``taskset -c 2-7 make formal-cordic CORES=3``
before the range tasks joined the target, in 565 s of wall time and
1,109 s of CPU, with other jobs running on the machine, so they run outside
CI. With the range tasks, all 36 tasks of ``make formal-cordic`` passed on
this version in a clean clone, on one core beside other jobs
(``taskset -c 5 make formal-cordic CORES=1``), in 1,667 s of wall time and
1,276 s of CPU. The eight vectoring tasks
took 218 s of it. The CPU time of each task, as the runner gives it:

.. list-table::
   :header-rows: 1

   * - Stage
     - Rotation (Bitwuzla)
     - Vectoring (Yices)
   * - 0
     - 8.5 s
     - 4.7 s
   * - 1
     - 1.4 s
     - 55.6 s
   * - 2
     - 345.5 s
     - 56.4 s
   * - 3
     - 111.1 s
     - 49.0 s
   * - 4
     - 113.9 s
     - 19.8 s
   * - 5
     - 111.0 s
     - 17.2 s
   * - 6
     - 86.9 s
     - 12.3 s
   * - 7
     - 70.6 s
     - 3.3 s
   * - 8
     - 47.5 s
     - none

We chose Yices for the vectoring tasks by measurement, running single tasks
of stages 0, 1, 4 and 7 with sby and only the engine changed. Stage 4 took
Yices 26 s of CPU and Bitwuzla 51 s, and Boolector had not finished within
300 s. Stage 0 took 4, 12 and 10 s, and stage 7 took 4, 5 and 6 s. Yices
proved stage 1 in 103 s, where Bitwuzla had not decided its base case after
12 minutes and Boolector had not decided the u word alone after 10 minutes.
An earlier sequential equivalence check of the whole unit against its
version before the merged sums had not decided after 15 minutes either,
which is why the unit is now proved stage by stage.

CORDIC word ranges
~~~~~~~~~~~~~~~~~~

The one-sum stages above equal the reference iterations only while no
iteration wraps, so we bound every word of the CORDIC chain, from the scaled
columns to the gain correction of each step. The bounds are the constants of
``dv/formal/bb_cordic_range_pkg.sv``, in LSBs of the 28-bit working word
(largest value 2^27 - 1 = 134,217,727):

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Constant
     - Value
     - Derivation
   * - ``RANGE_A``
     - 2^19
     - The scaling saturates every word to 20 bits (``qr_sat_a``), whatever
       the channel, the noise gain and its exponent.
   * - ``RANGE_SORTED``
     - 2^23
     - The sort shifts a scaled word up by the four guard bits.
   * - ``RANGE_NORM``
     - 35,790,848
     - Euclidean norm of a column of the working matrix at the input of
       every step: sqrt(2 x 8) x 2^23 = 33,554,432 from the sort with eight
       rows, and a sixteenth more for the drift of the steps (below).
   * - ``RANGE_SUM``
     - 50,615,903
     - Bound of \|u\| + \|v\| of a pair at a cell's input, sqrt(2) x
       ``RANGE_NORM`` rounded up, because both words belong to one column.
   * - ``range_after(n)``
     - 35,790,848 for n = 0, 50,615,903 for n = 1, up to 120,676,331
     - Bound of either word of a pair after the pre-rotation and n
       iterations. Iteration 0 adds or subtracts the two words, so
       ``range_after(1)`` is ``RANGE_SUM``. Every later iteration of shift s
       adds at most ceil(bound / 2^s).
   * - ``RANGE_ROTATED``
     - 120,676,331
     - ``range_after(16)``, the gain correction's input, 90% of the largest
       working word.
   * - ``RANGE_GAIN``
     - 73,281,189
     - ``RANGE_ROTATED`` x 39797 / 2^16, rounded up.

With four rows the box bound started from ``RANGE_NORM`` at iteration 0 as
well, and iteration 0 doubled it. Eight rows raise the column norm to
4 x 2^23, and that bound then passes the word after three iterations,
although no word comes near it (the CORDIC gain of 1.65 gives at most
6.6 x 2^23). Iteration 0 adds the two words, so its result is bounded by
their sum of magnitudes, and ``RANGE_SUM`` bounds that sum with sqrt(2)
instead of 2. From there the box bound closes at 90% of the word. The input
checks of stage 0 (``range_input_within``) test both words and their sum.
We also tried bounds of the pair norm, compared as u^2 + v^2 against the
bound squared. The proofs of ``rot0`` and ``rot8`` then had not finished
their base case after 4 minutes each, and we stopped them.

The chain starts at the scaling's output, which is a 20-bit word and so
needs no proof. Task ``sort`` takes the scaled matrix free and proves that
every word of the sorted working matrix is within ``RANGE_SORTED``. The
Q^H half starts as 2^20 (``QR_ONE``) times the identity.

Every cell of a step takes two words of one column, and a word is never
larger than its column's norm, so ``RANGE_NORM`` bounds both inputs of
every vectoring and rotation cell and ``RANGE_SUM`` their sum of
magnitudes. For the first step this follows from task ``sort`` (a sum of
at most 2^24), and for the later ones from the column norm (below). From
there each task covers one stage.
It assumes the bound that the task of the stage before proves, and proves
that the pre-rotation and both reference iterations fit (``qr_pre_fits`` and
``qr_iter_fits``) and that the stage's result is within the next bound.
Stage s of a rotation cell takes ``range_after(qr_rot_first(s))``. The
vectoring unit runs one iteration ahead, so its stage s takes
``range_after(2s - 1)``. The directions and the pre-rotation are free
inputs, so every choice the vectoring unit could make is covered. Task
``gain`` proves that each corrected word is exactly floor(39797 z / 2^16),
or zero where it is cleared, and within ``RANGE_GAIN``. Every word a step
hands on is either such a corrected word or a word of an idle row that
passed the delay line unchanged, and the partner rows of a Givens step are
only wired to their new places, so these links need no proof of their own.

From one step's output to the next step's input the chain rests on the
column norm, and that link is derived, not proved. A step rotates disjoint
pairs of a column's words and passes the others, and the cleared entries
only shorten the column. On the reference arithmetic a pair leaves a cell
at most 1.0000018 times as long as it came in, plus 14.4 LSB. The 16
iterations multiply its length by K = 1.64676, the floors of iterations 1
to 15 add less than 21.3 LSB to it, and the gain correction multiplies by
39797 / 2^16 and floors each word once. A column has at most eight pairs in
a step (the phase step of column 0), so its norm grows at most by the same
factor plus 40.7 per step, to about 33,556,000 at the input of the last of
the 16 steps, 6% below ``RANGE_NORM``. The rotation stages equal the
reference iterations (CORDIC stages above), so this holds for the RTL.

A proof of this link needs the sums of squares of 28-bit words, and neither
of two attempts at one decided. The
link is therefore checked in simulation only, by ``a_norm_in`` and
``a_norm_out`` of ``bb_step_range_props`` at the input and output of every
step, on both halves.

The first attempt put one iteration at shift 3 into a single query (the
squared length grows by at most 65/64 plus 2^35). Bitwuzla had not decided
after 5 minutes.

The second attempt split each iteration of ``qr_iter`` into its rounding
and the exact rotation, so that the paper derivation above would only
combine proved facts. Both parts were stated on a scratch harness with the
words u and v free and run by hand with ``sby -f -j 1`` on one core, not
through a make target. With the scaled exact iteration written as
U = 2^i u + v and V = 2^i v - u (for d = 1, signs swapped for d = 0):

.. list-table::
   :header-rows: 1
   :widths: 34 26 20 20

   * - Fact, at shift 15
     - Engine
     - Result
     - Time
   * - 2^i u' - U and 2^i v' - V lie within 2^i - 1 wherever
       ``qr_iter_fits`` holds (linear)
     - ``smtbmc yices``, k-induction
     - pass
     - 2.7 s wall, 2.4 s user
   * - U^2 + V^2 = (2^2i + 1)(u^2 + v^2), in 96-bit words
     - ``smtbmc yices``
     - undecided
     - 300 s, 120 s, 60 s and 60 s of wall time (timeouts)
   * - the same identity
     - ``smtbmc bitwuzla``
     - undecided
     - 120 s (timeout)

The four Yices runs differed in how the identity reached the solver. The
first went through ``prep``, which narrows the words of the products. The
others kept every product at 96 bits, then wrote the scaling by 2^i as a
difference of two products by constants that are not powers of two
(the optimizer turns a product by a power of two into a shift, which the
solver cannot expand), and finally gave each direction its own assertion,
so that no product takes a multiplexer. The last form did not decide at
shift 1 either, within 120 s.

The rounding fact alone does not close the link, so no task of this
attempt is kept in ``make formal-cordic``. A further attempt would need the
identity from a solver that normalizes polynomials over bit-vectors, or a
proof of it outside the bit-vector solvers.

Every property is a concurrent assertion of a checker in ``dv/formal/``,
bound by ``bb_cordic_range_bind.sv`` into ``bb_qr_sort``, ``bb_qr_op``,
``bb_cordic_vec`` and ``bb_cordic_rot`` (whose checker holds one
``bb_gain_range_props`` per word). The QR's bench and the top-level bench
read the bind file, so each test checks every stage's ``a_in`` and
``a_out``. A proof task keeps only its own stage's pair and turns ``a_in``
into an assumption. ``dv/formal/bb_cordic_range.sby`` holds the 19 tasks,
which ``make formal-cordic`` runs after the stage tasks. The engine is
``smtbmc bitwuzla`` with k-induction at depth 2. Task ``gain`` proves one
correction unit alone (``dv/formal/bb_gain_range_formal.sv``) at depth 3,
because its check compares the result with an expected word that follows
the unit's two registers. The check writes 39797 as 39 x 2^10 - 139 (an
elaboration check confirms the sum), so the solver compares two small
products with the unit's shift-and-add sums. Written as one product by
39797, the same task did not decide within its 900 s timeout in ``make
formal-cordic``.

With the eight-row bounds, all 19 range tasks passed again, each run alone
with the target's own ``sby -f -j 1`` command and two at a time, in 78 s of
wall time for ``gain`` and 1 to 3 s for every other task. The stage tasks of
CORDIC stages were not run again, because the cells did not change. With
``range_after(1)`` lowered by 1,000 LSB below ``RANGE_SUM`` for one run,
``rot0`` and ``vec0`` failed, so the sum bound is tight where it is used.
The times in the table below are those of the four-row bounds.

With the four-row bounds,
all 19 tasks passed in ``make formal-cordic``, together 136 s of CPU,
with the nine rotation stage tasks alongside
(``taskset -c 2-7 make formal-cordic CORES=3``: 28 tasks passed in 384 s of
wall time and 979 s of CPU), and again in the run of all 36 tasks given in
CORDIC stages. The times are each task's CPU as the target
reports it:

.. list-table::
   :header-rows: 1
   :widths: 14 30 36 20

   * - Task
     - Assumes
     - Proves
     - CPU
   * - ``sort``
     - none (scaled words free)
     - ``RANGE_SORTED``
     - 2.1 s
   * - ``rot0``
     - ``range_after(0)``
     - ``range_after(1)``
     - 2.2 s
   * - ``rot1``
     - ``range_after(1)``
     - ``range_after(2)``
     - 2.1 s
   * - ``rot2``
     - ``range_after(2)``
     - ``range_after(4)``
     - 2.3 s
   * - ``rot3``
     - ``range_after(4)``
     - ``range_after(6)``
     - 2.4 s
   * - ``rot4``
     - ``range_after(6)``
     - ``range_after(8)``
     - 2.4 s
   * - ``rot5``
     - ``range_after(8)``
     - ``range_after(10)``
     - 2.2 s
   * - ``rot6``
     - ``range_after(10)``
     - ``range_after(12)``
     - 3.1 s
   * - ``rot7``
     - ``range_after(12)``
     - ``range_after(14)``
     - 3.1 s
   * - ``rot8``
     - ``range_after(14)``
     - ``range_after(16)``
     - 3.2 s
   * - ``gain``
     - ``RANGE_ROTATED``
     - exact, ``RANGE_GAIN``
     - 90.3 s
   * - ``vec0``
     - ``range_after(0)``
     - ``range_after(1)``
     - 2.5 s
   * - ``vec1``
     - ``range_after(1)``
     - ``range_after(3)``
     - 2.4 s
   * - ``vec2``
     - ``range_after(3)``
     - ``range_after(5)``
     - 2.4 s
   * - ``vec3``
     - ``range_after(5)``
     - ``range_after(7)``
     - 2.5 s
   * - ``vec4``
     - ``range_after(7)``
     - ``range_after(9)``
     - 2.8 s
   * - ``vec5``
     - ``range_after(9)``
     - ``range_after(11)``
     - 3.2 s
   * - ``vec6``
     - ``range_after(11)``
     - ``range_after(13)``
     - 2.8 s
   * - ``vec7``
     - ``range_after(13)``
     - iterations fit (sign only)
     - 2.3 s

After the change to eight rows, ``make test ONLY='^unit_qr$'`` passed with
every checker of the chain bound, on 934 matrices of all shapes from 4x1 to
8x4, saturated eight-antenna columns at the largest g included. Its first
run, still with the four-row ``RANGE_NORM`` of 3 x 2^23, failed
``a_norm_in`` and ``a_norm_out`` of the steps and ``a_in0`` of the
vectoring units, which shows that these checkers are live.

Before that change,
``make test ONLY='unit_qr|top_saturation|top_qam4096_saturation|top_g_max'``
passed all five tests it selects (the pattern also takes ``unit_qr_exact``,
whose bench binds none of these checkers), in 19 s of wall time and 72 s of
CPU with ``JOBS=3``. To see that the checkers are live, we lowered
``RANGE_NORM`` to 1.25 x 2^23 for one run. ``unit_qr`` and
``top_saturation`` then failed on ``a_norm_in`` of the first step and on
the stage bounds of the rotation cells. A wrong expected word in
``bb_gain_range_props`` failed ``unit_qr`` on ``a_out`` of every gain
correction. In the proofs, output bounds lowered by 1% failed ``rot0``,
``rot3`` and ``rot8``, one lowered by 0.3% failed ``vec3``, and
``RANGE_SORTED`` lowered by one LSB failed ``sort``.

Mutation check
--------------

``make mutants`` applies the planted faults of ``dv/mutants/mutants.tsv``,
each a one-line change in a copy of the repository, and runs each against
the test that must catch it, for the units listed in
``dv/mutants/ci_units.txt``. The mutants of a test start as soon as that
test's own baseline has passed, those of the longest tests first.
``make mutants-prove`` first runs the eqy proofs that the check counts for
the survivors listed in ``dv/mutants/proved.txt``, two at once, each with a
partition job on every core. Each proof must decide within 1,200 s of wall
time, which under CI includes the time its partitions wait for a free core. The M24 proof keeps the skid buffer's register-file macros as black
boxes, as the equivalence of the routed netlists does, so their pins are
compared instead of every storage bit, and the M20 proof takes each LLR word
as one partition. Alone on two cores
(``taskset -c 2-3 python3 dv/mutants/prove.py --ids M24 --jobs 1 --eqy-jobs 2``,
and the same for M20 and M10), M24 took 39 s of wall time and 71 s of CPU,
M20 took 138 s and 257 s, and the nine M10 steps of the four-row schedule
took 60 s and 60 s together. ``taskset -c 2-3 make mutants-prove`` then
passed in 179 s with 354 s of CPU.

The eight-row QR has sixteen Givens steps, so M10 is now proved in sixteen
jobs, one for each step's parameters, which ``dv/mutants/eqy/M10_steps.py``
writes. The proof script run as
``python3 dv/mutants/prove.py --jobs 1 --eqy-jobs 2``, beside other jobs at
a load average of about 20, passed all 18 jobs in 617 s of wall time and
715 s of CPU. M20 took 102 s, M24 26 s and each M10 step 18 s to 49 s.

Of the 36 faults, 32 are killed by their tests, M10, M20 and M24 are proved
equivalent, and M32 is waived as equivalent on reading, with its reason in
``dv/mutants/waivers.txt``. M02 left the table
with the tag counter it faulted, and a later draw of ``dv/mutants/draw.py``
added M34 in the same unit.

After the eight-antenna change every one of the first 30 rows still stood on
its line, where the owners of the units had moved it, and every mutant
built, so no row left the table. Only M05 of them lay in code written for
eight antennas (the rotation's sum over eight antennas), so a seventh draw
(seed ``butterbur-mutants-7``) placed one fault in each of six parts of that
code: the group check (M37), the masking of absent antennas (M38), the
antenna count check of the descriptor (M39), the QR's hold of absent rows
(M40), the eight-row Givens table (M41) and the rotation's eight-antenna sum
(M42). ``dv/mutants/draw.py --lines`` limits a draw to named files or line
ranges, packages included, and gives each range its own test, which is the
cheapest bench that kills its fault. Lines that continue a statement are
drawn like its first line, so the third line of the antenna count check
could be drawn. A first draw in the same seed fell on two lines older than
the change, so those two ranges were narrowed and the draw was made again.
The schedule rule of ``bb_qr_pkg`` (``qr_rounds`` to ``qr_op_partner``)
has no fault, because every fault the draw can make there also changes the
four-row schedule, which the elaboration check of ``bb_qr`` refuses, so the
mutant would not build. The eight-row table lies outside that check.

``python3 dv/mutants/run.py --ids M37,M38,M39,M40,M41,M42 --jobs 1`` killed
all six, beside other jobs at a load average of about 20, in 109 s of wall
time and 56 s of CPU. M39 is killed by the bench's cycle watchdog, after the
refused four-antenna descriptors leave their streams undrained. On one core
and beside the same load, ``make mutants-prove`` then passed in 774 s
(600 s of CPU) and ``make mutants`` in 784 s (480 s of CPU).

Running the suite
-----------------

``make test`` runs every unit bench and top-level test in the simulator, in
parallel, and prints a summary. Every unit bench starts from a random state
of the units it tests, and ``top_random_init`` from a random state of the
block. The design's assertions are on in every test from its first cycle.
``make test ONLY='top_random_s'`` runs the five seeds alone, ``JOBS=n`` runs
n tests at once (one per core by default), and ``SEED=n`` changes the
simulator's seed, not the bench's. Tests listed in ``dv/known_failures.txt``
are reported but do not fail the run (the list is empty today). A new seed
is a new line in ``dv/tb/bb_tests.txt``, for example ``random_s6 +SEED=6``.

``make lint`` runs Verilator ``-Wall`` and slang on the shipped build
(``rtl/bb_mimo_top.f`` with the macro models of ``rtl/macros``) and on the
reduced build, and checks the register header, all at once. Verilator skips its statement
split and reorder there (``-fno-split -fno-reorder``), which only arrange
the C++ that lint does not write. ``make elab`` has synthesis read the whole
design and refuse latches, combinational loops and undriven or multiply
driven nets. It also fails on any warning that ``tools/elab_accepted.txt``
does not accept with its reason (the list is empty today).

Verilator builds
~~~~~~~~~~~~~~~~

``make coverage`` and ``make test-verilator`` build every unit bench and
the top-level benches in Verilator, the first with coverage and the second
without, and hand their builds and tests to ``dv/run_suite.py``. It starts
each test as soon as its bench is built and keeps ``VLT_CORES`` cores busy,
by default the cores present (``nproc``, which honours taskset). Under a make
job server, as in CI, it takes a token for every job instead. The jobs start
in the order of the suite's list: the long top-level tests first
(``top_prior_wait``, with its two waits of 65,535 cycles, ahead of them),
then the tests of the reduced bench and the unit tests, largest build
first, and the many short top-level tests last. A bench's build goes ahead
of its first test, so the builds of the reduced bench and the units run
beside the build of the product bench, and the short tests fill the cores
at the end. Verilator's run-time files, which are the same in every bench,
go through ccache when ``VLT_OBJCACHE`` names it (CI keeps the cache in
``build/ccache``, so it works with an empty HOME). The reduced bench in
Verilator holds only the four tests that ``dv/tb/bb_tests.txt`` marks
``reduced`` (the define ``BB_TB_REDUCED_TESTS``), so its build does not
compile the product's tests that never run on it. A test newly marked
``reduced`` must be added to that list in ``run_test``.

The build is hierarchical, so the product's K-best level
(``rtl/bb_kbest_level_product.sv``) is compiled once in each bench as a
library for its sixteen instances. In the product bench
``dv/vlt_compile.sh`` compiles that library at ``VLT_BLOCK_OPT`` (-O2), the
rest of the design at ``VLT_OPT`` (-O1) and the bench's processes at
``VLT_BENCH_OPT`` (-O0). The unit tests and the four tests of the reduced
bench run for far less time than their builds take, so those benches
compile at ``VLT_QUICK_OPT`` (-O0) throughout, the product's K-best level of
``unit_kbest`` and ``unit_lane`` included, and Verilator leaves their loops
as loops (``VLT_QUICK_FLAGS``, ``--unroll-count 1``). The product bench is
verilated without Verilator's gate optimization (``-fno-gate``).
``VLT_OPT_<bench>``, ``VLT_BLOCK_OPT_<bench>`` and ``VLT_DEFINES_<bench>``
set the levels and options of one bench.

Every top-level test runs in a process of its own (the ``fork`` of each test
in ``run_test``). Verilator then writes each test as a coroutine of its own,
and they compile side by side in about twenty files. Called directly, the
tests are inlined into one coroutine of about 280,000 lines, which keeps one
compiler job busy for about four minutes at -O0.

Profile of the coverage builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The options above were chosen from a profile of ``make coverage``. It ran
on release 2.0 as it stood before them, in a clean clone with an empty HOME,
as ``taskset -c 2-7 make coverage`` on six cores of the eight-core
development machine while other jobs ran (load average about 20), with
each build's three steps timed by ``/usr/bin/time`` in that scratch copy.
Coverage took 3,915 s of wall time and 7,227 s of CPU: 5,162 s in the 18
builds and 2,060 s in the 72 tests. Figures are CPU seconds.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 10 14 12

   * - Bench
     - Verilate
     - C++ compile
     - Link
     - Tests
     - Test run
   * - ``top`` (product)
     - 547
     - 1,449
     - 4
     - 52
     - 1,889
   * - ``unit_lane``
     - 41
     - 669
     - 3
     - 1
     - 66
   * - ``top_reduced``
     - 54
     - 407
     - 2
     - 4
     - 27
   * - ``unit_kbest_k8_w5``
     - 32
     - 249
     - 1
     - 1
     - 10
   * - ``unit_kbest_k8_w3``
     - 30
     - 246
     - 2
     - 1
     - 9
   * - ``unit_qr_exact``
     - 29
     - 237
     - 1
     - 1
     - 1
   * - ``unit_lane_k2``
     - 19
     - 230
     - 1
     - 1
     - 3
   * - ``unit_kbest``
     - 25
     - 179
     - 1
     - 1
     - 36
   * - ``unit_qr``
     - 23
     - 144
     - 1
     - 1
     - 6
   * - ``unit_kbest_k4_w3``
     - 14
     - 136
     - 1
     - 1
     - 4
   * - ``unit_kbest_k2``
     - 9
     - 82
     - 1
     - 1
     - 2
   * - the other seven unit benches
     - 14
     - 263
     - 3
     - 7
     - 6

The builds, not the runs, were most of the cost, and in every bench but the
product one the build took from about 5 to several hundred times as long as
its tests. We
measured the following, each alone on free cores unless said otherwise:

* The product bench spent 683 s of one thread in Verilator, and Verilator's
  own statistics put 780 of its 984 s of wall time in the gate
  optimization. The design alone (``bb_mimo_top``) verilates in 45 s, so
  the cost comes from the design and the bench's processes together. With
  ``-fno-gate`` the bench verilated in 212 s, and ``top_full_rate_4096``
  ran in 124.7 s against 118.7 s, 5% longer, with the same result.
* Verilator unrolls loops of up to 64 passes. Without that
  (``--unroll-count 1``) ``unit_lane``'s C++ fell from 48.5 MB to 8.6 MB for
  the bench and from 50.9 MB to 6.2 MB for the K-best level, its compile
  from 669 s to 172 s, and its test ran in 59 s against 66 s, with the same
  773 coverage points of which the same 694 were hit.
  ``unit_kbest_k8_w5``'s C++ fell from 80.7 MB to 20.4 MB and
  ``unit_qr_exact``'s from 93.5 MB to 77.7 MB. The product bench compiled
  in 960 s instead of about 1,450 s without unrolling, but
  ``top_full_rate_4096`` then ran in 325 s against 134 s, so the product
  bench keeps it.
* The K-best level alone compiled in 432 s at -O2 and 346 s at -O1 (two
  jobs beside each other on two cores). Its run time at -O1 was not
  measured, so the product bench keeps -O2.
* clang 14 compiled one 2.6 MB bench file of the product bench at -O0 in
  over 100 s, where gcc took 28 s, so gcc stays.
* A K-best level shared by the three benches that hold it (``top``,
  ``unit_kbest`` and ``unit_lane``) was not built: Verilator's hierarchical
  library of the level carries the bench's own package (``bb_tb_pkg`` in the
  product bench), so it differs from bench to bench.
* The simulator compiles every run on its own, also when runs share their
  sources (its batch mode compiled each row again), so ``make test`` was
  left as it is.

With the options above, ``taskset -c 2-7 make coverage`` in a clean clone
of this version, beside the two-core CI run and three proof jobs on the same
machine, passed in 1,792 s of wall time with 6,522 s of CPU: 4,111 s in the
builds and 2,406 s in the tests. The unit benches that hold the K-best
engine or the lane fell to between a quarter and a half of their build time
(``unit_lane`` 169 s, ``unit_kbest_k8_w5`` 101 s, ``unit_lane_k2`` 113 s,
``unit_kbest`` 81 s), and the product bench verilated in 257 s instead of
547 s. Some of the gain went to the checkers of the CORDIC stages and word
ranges, which came with this version: ``unit_qr`` took 372 s against 169 s,
the reduced bench 543 s against 464 s, and the product bench's build 2,023 s
of CPU as before, its compile having grown by about the time its
verilation lost. These figures were taken beside other jobs, so they are
higher than on an idle machine.

Code coverage
~~~~~~~~~~~~~

``make coverage`` collects line, branch and covergroup coverage (no toggle
coverage), runs every test of ``make test`` under coverage, merges the data
with ``verilator_coverage`` and checks the lines and branches of ``rtl/``
against 90% each. Verilator counts procedural statements only, so the line
figure leaves out every ``assign``. The cover points must meet the rule of
Cover points above. Lines that no test can reach are left out in
``dv/coverage/exclusions.txt``, each with its reason. The annotated sources
are written to ``build/coverage/report/annotated``.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs what is missing (ccache among it) and starts the seven
targets of the test command at once: ``make lint``, ``elab``, ``test``,
``coverage``, ``formal``, ``mutants-prove`` and ``mutants``, where
``mutants`` waits for ``mutants-prove`` because it reads the markers that
the proofs leave. The targets share one make job server with a token for
each core that ``nproc`` reports, so taskset and a container's limits are
honoured. Every job holds a token for as long as it runs: a Verilator build
(whose compiler jobs take further tokens), a simulation, a proof task, a
mutant, an eqy run with its partitions, and each lint and elab command. The
scripts that hand out the jobs hold none while they wait, so the cores are
never given more jobs than they have, and a proof task has a core of its
own, so its timeout acts as a budget of CPU time. Coverage and formal start
first, and the other targets start once the build of the top-level bench
and the vector proof hold their tokens. Each target writes its own log
(``build/ci_<target>.log``), which is printed whole at the end, every target
runs to its end, and the run fails when any of them fails. The simulator
runs on one thread and loads the C++ model as a DPI library compiled once
per build folder. Its self-check of its own build is turned off, for the
reason given in ``tools/README.rst``. The check forked twin runs beside
every test, so a test also took part of a second core, and in
``top_qr_time_8rx``, ``top_event_order`` and ``top_apriori_8x4`` it made the
run three to six times as long. It checks the simulator's compile and not
the design, and assertions, ``$error`` and ``$fatal`` still fail a run.
On one core, with other jobs on the machine, ``make test`` took 856 s of
CPU instead of 1,155 s, and all 88 tests passed in both runs. Lint skips the
Verilator passes that only shape the C++ and keeps the parts of the K-best
level out of line, and took 248 s of CPU instead of 275 s with the same
report.

Each run below was made in a clean clone with an empty HOME. A target's wall
time includes the time its jobs waited for a token.

.. list-table::
   :header-rows: 1
   :widths: 30 26 12 12 20

   * - Version
     - Command
     - Wall
     - CPU
     - Result
   * - before 4096-QAM
     - ``taskset -c 0,1 bash .ci/run``
     - 3,607 s
     - 7,110 s
     - passed
   * - release 2.0
     - ``bash .ci/run``, eight cores
     - 1,271 s
     - 9,680 s
     - passed
   * - release 2.0
     - ``taskset -c 0,1 bash .ci/run``, other jobs on the other cores
     - 9,239 s
     - 11,620 s
     - failed, the M24 proof ran out of its 600 s while its partitions
       waited for the two cores (since then a smaller proof with 1,200 s)
   * - release 2.0 with the shorter QR and rotation stages
     - ``taskset -c 2-7 bash .ci/run``, six cores
     - 2,032 s
     - 12,047 s
     - passed
   * - the same
     - ``bash .ci/run``, eight cores
     - 1,116 s
     - 8,731 s
     - passed
   * - release 2.0 with the cheaper coverage builds
     - ``taskset -c 0,1 bash .ci/run``, other jobs on the other cores
     - 5,940 s
     - 11,526 s
     - passed, past 90 minutes
   * - the same
     - ``taskset -c 0,1 bash .ci/run``, nothing else on the machine
     - 3,170 s
     - 6,281 s
     - passed
   * - the same
     - ``bash .ci/run``, eight cores, nothing else on the machine
     - 1,014 s
     - 7,632 s
     - passed
   * - eight receive antennas, before the cuts below
     - ``taskset -c 0,1 bash .ci/run``, nothing else on the machine
     - over 5,412 s
     - not measured
     - stopped unfinished, elab, lint, formal, mutants-prove and mutants passed, test 56 and coverage 36 of 88 tests started
   * - this version, with the cheaper proofs, simulator runs and lint
     - ``taskset -c 0,1 bash .ci/run``, nothing else on the machine
     - 4,399 s
     - 8,711 s
     - passed
   * - the same
     - ``bash .ci/run``, eight cores, nothing else on the machine
     - 1,198 s
     - 9,157 s
     - passed

The two-core commands ran as ``HOME=$(mktemp -d) taskset -c 0,1 bash
.ci/run``, with ``nproc`` reporting 2. CPU is user plus system time. With
other jobs on the machine it rose by about four fifths (compare the two
two-core runs of the same version), because the jobs then share caches and
memory bandwidth with the others, so only runs on an otherwise idle machine
are comparable. On such a machine the version with the cheaper coverage
builds took 6,281 s of CPU on two cores (coverage 3,549 s, formal 1,172 s,
test 784 s, mutants 374 s, mutants-prove 200 s, lint 197 s) and passed in
3,170 s, inside the 90 minutes we keep as a margin under CI's limit of 120.

The two-core run of this version, by target (a target's CPU is that of its
own jobs, its wall time includes their waits for a token):

.. list-table::
   :header-rows: 1

   * - Target
     - Wall
     - CPU
     - Done after
   * - ``make lint``
     - 1,967 s
     - 191 s
     - 2,029 s
   * - ``make elab``
     - 2,178 s
     - 4 s
     - 2,240 s
   * - ``make test``
     - 4,129 s
     - 941 s
     - 4,191 s
   * - ``make coverage``
     - 4,399 s
     - 6,226 s
     - 4,399 s
   * - ``make formal``
     - 2,935 s
     - 566 s
     - 2,937 s
   * - ``make mutants-prove``
     - 2,808 s
     - 371 s
     - 2,870 s
   * - ``make mutants``
     - 936 s
     - 412 s
     - 3,806 s

The eight receive antennas first took the run past 90 minutes: the eight-row
QR has about four times the cells of the four-row one, and every bench and
proof that holds it builds and reads it whole. Three cuts brought it back,
each measured on its own before it went in. The proofs read the units that
reach only cut nets as black boxes (1,861 s of CPU down to 566 s, see QR
bank writes), the simulator runs without its self-check of its own build,
and lint skips the passes that only shape the C++ (see above). Coverage is
now 72% of the CPU. Its product bench writes about 655 MB of C++, most of
it the rotation cells of the sixteen Givens steps, each with its own copy
of the stage assertions, and took about 25 minutes of the run to build. Two
cuts of it were measured and not taken. Keeping the CORDIC cells out of line
(``no_inline``) shrank the C++ by a fifth but made ``top_all_modulations``
run 37% longer, because Verilator still writes the cells' code once for each
instance. Turning coverage off in the cells, whose every line and branch the
QR benches cover, and in the range checkers saved only another 4% of the
C++. Both were measured beside other jobs, the run times with the two
builds side by side. The two longest tests
under coverage, ``top_prior_wait`` and ``top_qr_time_8rx``, take about
550 s of CPU each and ran side by side right after the product build.

What is run and what is not
---------------------------

On this version the two-core run of ``.ci/run`` above passed: all 88 tests
in the simulator and again under coverage in Verilator, lines and branches
of ``rtl/`` at 100% (1,229 lines, 534 branch arms), every bin of the cover
points hit (the 48 shape and modulation bins among them), lint and the
whole-design read clean, all 17 proof tasks, and the 36 planted faults with
32 killed, 3 proved equivalent and 1 waived. Outside CI, ``make
formal-vector`` passed at depth 141 after the cheaper reading, and ``make
accuracy`` passed at all seven points before it (the RTL of the datapath has
not changed since). Of ``make formal-cordic`` the 19 word-range tasks passed
on the eight-antenna RTL, each run alone with its own sby command, and the
stage proofs were not run again, because the CORDIC cells did not change.

``make test-verilator``, which runs the same builds without coverage, has
not run the whole suite on this version. Its one whole run, of the 49 tests
of the time, passed. It came before the reduced build's shorter level
latency, the queue's list of departed descriptors and the 14 top-level tests
of ``dv/tb/bb_tb_spec.svh``.

In Verilator the unit benches start from zero, and ``top_random_init`` from
a random state of the whole bench, so the random start state of the units
alone is checked in the simulator only.
