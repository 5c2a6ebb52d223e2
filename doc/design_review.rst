Design review
=============

The plan was reviewed before design work, by working concrete cases through
it and keeping only the faults that could be shown. A second reading of the
plan against the requirements added the cases S1 to S5. A review of the
landed RTL and benches added the cases C1 to C20, and the code review of
release 1.0 the cases C21 and C22. The review of the 4096-QAM change added
R12, the review of the eight-antenna change R13 to R16, and the review
of the MMSE-regularized QR R17 to R19, and the review of the rules for
packets whose data does not come R20 to R30, and a second review of those
rules R31 to R33. The cases C3 to
C5 were found by the tests written for C2 and the first-cycle accesses, C13
by the constrained-random test, C14 by the gate-level reset check, C17 by a
proof, C18 by the event timing test, C19 by the synthesis of one K-best
level and C20 by the tests of the event and queue edges. The table keeps each
finding, its severity, what we did about it and the test or run that covers
it. Test names are those of ``make test`` (``top_*`` are top-level tests,
``unit_*`` unit benches), and every test named here passes on this version.
Runs that have not been made are said so in their row.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - A level built from per-parent sorts and four bitonic merge rounds
       takes 18 cycles once the second half of the parents is counted, and
       28 if two compare levels do not fit one cycle, so the latency ends
       between 165 and 245 cycles against the limit of 160.
     - high
     - Rank-based selection: all-pairs rank over each pair of parents, then
       three rank-merge rounds of two cycles, comparators on the metric only
       with the tie-break carried by list order. A level takes 14 cycles and
       the block 133, 134 with the input slices of C1.
     - ``top_full_rate_4096`` and ``top_all_modulations`` measure the latency
       of every vector; ``unit_lane`` measures 14 cycles per level;
       ``make synth-level`` synthesizes one level at 480 MHz.
   * - R2
     - In a 4x2 packet the two absent columns have zero norm and sort to the
       bottom of the tree, so the pass-through stages land on the real
       streams and every packet with fewer than four streams is wrong.
     - high
     - Only the N_s present columns are sorted. Absent streams occupy the
       top stages, which pass survivors through.
     - ``top_qpsk_4x2``, ``top_all_modulations`` (1 to 4 streams) against the
       reference model; ``unit_qr`` and ``unit_qr_exact`` for 4x1 to 4x4.
   * - R3
     - A packet whose channel comes late has only not-ready vectors, none of
       which reads the memory, so a release on the last read never fires and
       the bank leaks. Releasing at the last vector instead frees a bank the
       QR is still writing.
     - high
     - A bank is freed when its QR rows are written and its data is
       finished. A channel whose packet data finished first is dropped to
       TLAST without claiming a bank.
     - ``top_errors`` (deadline-miss packet with its channel after its data,
       then two normal packets bit-exact).
   * - R4
     - Reset in mid-packet while the FFT source and channel estimator keep
       going: their remainders are taken as the next packet and framing
       stays shifted.
     - high
     - Framing from TUSER. With no packet open, beats are dropped and counted
       until a packet start, and the a-priori input resynchronizes after a
       mismatch. See also S1.
     - ``top_reset_mid_packet`` (sources not reset, an APB access and a new
       packet in the first cycle after reset, the next packet bit-exact).
   * - R5
     - A decoder stall past the tolerance that crosses symbols leaves one
       owed marker naming one symbol, its count misses later drops, and the
       marker competes with data for the write port.
     - high
     - Drop spans end at the TLAST of the last affected symbol, one marker
       per span with first and last packet and symbol and the exact count,
       written into a slot kept free for it. See S4 and S5.
     - ``top_stall_tolerance`` (64 and 65 cycles, eight short symbols, a
       mid-symbol overrun in a 4096-vector symbol); ``unit_output``;
       ``unit_output_props`` and ``make formal`` (order and marker accounting
       at skid depths 4 and 2, bounded to depths 19 and 17).
   * - R6
     - With iterative detection the bank is freed after N_sym symbols, so a
       second pass has no QR and is detected with the next packet's channel.
     - medium
     - N_sym counts every delivered symbol, repeated passes included.
       A-priori presence is a flag per vector.
     - ``top_apriori`` (two-pass packet, second pass with a-priori LLRs,
       bit-exact).
   * - R7
     - Exact ties (b = 2r in 16-QAM) and the l-infinity norm give LLR
       magnitude 0, so the output loses the best path's sign.
     - medium
     - A-posteriori magnitudes are raised to at least 1.
     - ``unit_lane`` (tie cases in both norms with the sign check);
       ``unit_kbest`` (exact-lattice ties); ``top_ties`` (vectors on
       midpoints and points in both norms, sign and magnitude checked
       against the model's best path).
   * - R8
     - With a-priori LLRs at 1024-QAM a point outside a survivor's 16
       nearest can have the smaller total metric.
     - medium
     - None. Expansions are the 16 Schnorr-Euchner children and selection is
       exact over them. Evaluating all 32 points would double the 1024-QAM
       candidate logic for a case that only arises when priors contradict
       the channel. The specification states the rule, and the models
       follow it.
     - ``unit_lane`` (1024-QAM with a strong contrary prior, against the
       reference model).
   * - R9
     - The per-level a-priori tables had no storage. Ten accesses per vector
       and lane cannot come from one RAM, and carrying the tables costs about
       108 kbit per lane.
     - medium
     - Each level gets its 40 raw a-priori bits as sideband and builds its
       table in its first stage.
     - ``top_apriori``; ``unit_lane`` with a-priori LLRs.
   * - R10
     - The channel-memory row is 792 bits at 16-bit words, not 730, so the
       macros were sized 8.5 percent short.
     - low
     - Sized from 792 bits. Each bank is one 792 x 4096 array, tiled from
       2048x39 macros.
     - ``make elab`` reads the wrapper mapping; ``make synth`` maps the
       channel memory alone to 84 macros.
   * - R11
     - A timestamp taken as the time base at buffer write minus L is one or
       two cycles early.
     - low
     - The output subtracts the fixed delay from input to buffer write.
     - Every top-level test checks every timestamp against the cycle its
       vector was accepted.
   * - R12
     - 4x4 4096-QAM needs about 44 dB for a BER of 1e-2 and 50 dB for 1e-3,
       where 1/sigma is about 1,000 to 2,000 at the test inputs' level, but
       the UQ8.8 noise scale stops at 256. A clamped g shrinks every metric
       and LLR, over-weights the a-priori part, and R's 8 fraction bits add
       up to half the noise variance. At such g a QPSK column of the same
       packet is about 37 times larger than a 4096-QAM column and saturates
       R's range of +-128.
     - high
     - g gains a three-bit power-of-two exponent (DESC_G bits 18:16),
       applied as a shift after the 16x16 products of the column scaling and
       the rotation. Scaled columns and R are 20 bits, y~ and residuals 22
       bits, all with 10 fraction bits, the CORDIC words 28 bits, and the
       4096-QAM column gain keeps five more bits. The stimulus generators
       refuse a g that the register cannot hold.
     - ``make fixed-point`` sizes the formats at 50 dB (no saturation, R at
       most 374 of 512, rounding at most 0.68% of the noise variance);
       ``top_qam4096_multiuser`` (QPSK and 4096-QAM users at 45 and 50 dB,
       bit-exact, a bench check that no R entry saturates); ``top_g_max``;
       ``make accuracy`` at 44 and 50 dB.
   * - R13
     - Reset just after the first beat of an 8x1 packet's subcarrier 0,
       column 0, with the source running: the second beat (antennas 4 to
       7) also carries subcarrier 0 and column 0, so it would be taken as
       a packet start, every later column would be built from the wrong
       halves, and an early TLAST would keep a scrambled subcarrier 0
       without a flag. A source sending 4-antenna beats to an 8-antenna
       descriptor scrambles half the subcarriers in the same way.
     - high
     - An antenna-group bit in the channel TUSER (bit 22). Only a beat of
       group 0 starts a packet, and every beat's group is checked against
       its count. A mismatch takes the early-TLAST outcome at that beat,
       with CHANNEL_LENGTH.
     - ``top_rx8_reset_half_column`` (reset after the first half-column of
       an 8x1 packet with the source running, the next packet bit-exact);
       ``top_rx8_group_check`` (4-antenna beats to an 8-antenna
       descriptor, CHANNEL_LENGTH and the not-ready vectors checked);
       ``unit_front``.
   * - R14
     - The sum over eight antennas adds a rotation cycle. A vector joined in
       an even cycle then reaches lane 0 on its other phase, so the level
       takes its two halves of parents a cycle apart and the survivor
       memory's writes and reads collide, corrupting every vector.
     - high
     - The rotation grows only by an even number of cycles. It takes 8
       cycles (6 before), and L grows from 134 to 136 for every vector.
     - ``unit_rotation`` (8 cycles, lane and side fields); every top-level
       test measures every vector at L = 136, ``top_full_rate_8x4`` among
       them at one vector per clock.
   * - R15
     - An 8x2 QPSK packet at the largest g with one column at -32768 in
       every part: the scaled parts saturate at -2^19, the column's norm is
       2^42 and wraps to 0 in a 42-bit norm, so the strongest column is
       sorted as the weakest and R, Q^H and every LLR are wrong. A study at
       50 dB would not see it.
     - high
     - Norms are 43 bits, sized from the saturated bound over sixteen real
       parts, and the CORDIC word-range checkers use the eight-row bound.
       The fixed-point study sizes only the words that saturate by design
       (R gains a 21st bit).
     - ``top_rx8_saturation`` (full-scale saturated 8-antenna channel and
       vector inputs at the largest g, the saturated column sorting as the
       strongest, bit-exact); ``unit_qr`` (saturated columns sort
       strongest, every CORDIC word within 28 bits); ``make fixed-point``
       (mixed QPSK and 4096-QAM 8x4 at 50 dB, no R saturation, 6.3 dB of
       headroom).
   * - R16
     - A 4x1 packet of three subcarriers: the beats pass in consecutive
       cycles but the QR accepts one matrix every second cycle, so the
       latency from each last beat is X, X + 1, X + 2, not one constant,
       and the unit table's 150 cycles conflicts with the 190 of the
       eight-row QR.
     - low
     - The QR's constant latency is stated from its acceptance of a matrix:
       188 cycles at every shape (180 in both QR modes since the MMSE
       change), against a limit of 190, so the last row
       of N subcarriers is written within 2N + 200 cycles of the last
       channel beat. A later run of random seeds found that a beat can pass
       the port while its start beat waits in the input slice for a bank,
       so the bound of such a beat now counts from the cycle before it
       leaves the slice, in the specification and the model.
     - ``top_qr_time_8rx`` (N = 1 and 4096 at 4x1, 4x4, 8x1 and 8x4,
       vectors sent at 2N + 200 all ready); ``unit_qr`` (the latency
       assertion and one matrix every second cycle at every shape); the
       random test at seeds 114 and 125 (``+SEED``, outside the suite).
   * - R17
     - MMSE 4x2 with user 0 QPSK and an all-zero estimate and user 1
       1024-QAM of norm 0.3: the augmented keys are 0.5 and 0.3015, so the
       zero stream sorts on top with the array's diagonal d (724 LSBs), not
       zero. A level that keys its single child and zero a-priori cost to
       r = 0 expands four equal parents, and user 1's LLRs collapse to a few
       hypotheses, mostly clipped. Two readings of the specification differ
       bit for bit.
     - high
     - A stream whose unaugmented norm is zero gets r_diag = 0 written in
       MMSE mode too, so zero_diag = (r_diag = 0) stays the one rule for the
       tree and the LLR unit. The QR carries a zero-norm flag per sorted
       stream from the scaling to the row.
     - ``top_mmse_zero_column`` (a zero column at each sorted position, a
       zero QPSK stream above a weak 1024-QAM stream, the written row
       holding r_diag = 0 and zero_diag), ``unit_qr``.
   * - R18
     - The sort key norm + d^2 is not representable at the norm's 20
       fraction bits (QPSK 524,289.13, 16-QAM 104,854.54, 256-QAM
       6,167.16), so a QPSK and a 16-QAM column whose norms differ by
       419,434 or 419,435 tie or not depending on the rounding, which
       changes perm, R and where the LLRs land.
     - medium
     - The specification fixes an integer table D2 at the norm's scale for
       the sort, beside the array's D in the working word's format, and the
       model and the RTL use it.
     - ``top_mmse_ties`` (norms 419,434 apart and one LSB either way, from
       the integer scaling in ``dv/py/bb_corner_mmse.py``), ``unit_qr``.
   * - R19
     - One static schedule of 12 rows changes the order of rotations for
       zero-forcing packets too, so a release 3.0 zero-forcing packet's R
       and Q^H change bit by bit and the QR latency drops. The per-column
       round table of the specification and its latency would be wrong.
     - low
     - Release 3.1 states that its zero-forcing rows are not bit-exact with
       release 3.0. The CORDIC QR section of the specification was
       rewritten as the 14-step table before the models, and the
       zero-forcing accuracy points are run again.
     - Every zero-forcing top-level test against the new model;
       ``make accuracy`` at every earlier point.
   * - R20
     - A third packet's start beat that gave up a bank at the first edge it
       waited would take B's bank although A's data comes one edge later,
       and in a burst of channels sent ahead of their data only the first
       and last packets would keep their channels.
     - high
     - A channel is given up only while both banks are READY, the data side
       has reached neither packet and the earlier one is overdue, its bank
       READY for 2 N_sc + 256 cycles, and it is the earlier one's. A source
       that keeps to the QR bound starts its data long before, so channels
       sent ahead lose nothing. The rule and its cost to a late source are
       in Known issues.
     - ``unit_front`` (the third start beat waits up to the overdue edge
       and the first data then keeps every bank, and the give-up one edge
       later), ``top_bank_give_up``, and the 24 other top-level tests that
       send channels ahead of their data (``top_errors``, ``top_events``,
       ``top_random_s1`` and others), which pass with their stimulus
       unchanged.
   * - R21
     - In the reduced build a push into a queue full of the two bank holders
       evicts the later one although its data comes in order.
     - high
     - The eviction needs both banks READY and the earlier packet overdue,
       as for a give-up, and evicts the earlier, overdue packet, so the
       later one is detected. The rule is listed in Known issues.
     - ``top_bank_give_up_reduced``, ``top_bank_give_up_on_time_reduced``;
       ``room_reduced`` of ``dv/formal/bb_queue.sby``.
   * - R22
     - A packet whose bank was READY at its deadline and whose channel is
       given up later would raise DEADLINE_MISS once its bank is FREE,
       against "deadline reached before the bank is READY".
     - high
     - A descriptor whose channel has been given up raises no DEADLINE_MISS
       from the give-up on, which PACKET_SKIPPED already reports.
     - ``top_bank_give_up_no_miss`` (both orders).
   * - R23
     - In the reduced build, a start beat that waits one edge after a push
       evicted a holder could give up the evicted packet's bank a second
       time.
     - medium
     - The rule counts only the banks of two queued packets. The evicted
       packet's bank is on its way back, and the start beat claims it.
     - ``top_bank_give_up_reduced`` (claim at the push edge + 3, one
       PACKET_SKIPPED).
   * - R24
     - The example placed the give-up at the edge at which N's start beat
       arrives, one edge before it can wait at the slice head.
     - medium
     - The example now has the start beat at the head in the cycle before
       edge t.
     - ``top_bank_give_up`` (give-up at t, claim at t + 3).
   * - R25
     - Whether a start beat gives up a bank while the enable is low was not
       said.
     - medium
     - The give-up needs the enable high.
     - ``top_bank_give_up_enable``.
   * - R26
     - A missed descriptor whose start beat waits for the QR's pacing, not
       for a bank or the enable, was not covered by the rule that a waiting
       start beat keeps its descriptor.
     - medium
     - A start beat held at the slice head has started its channel, whatever
       it waits for.
     - ``prove`` of ``dv/formal/bb_queue.sby`` (``a_evict_waiting`` for every
       input), ``top_bank_wait_open``.
   * - R27
     - The opening vector of the start beat's own packet can finish its data
       between the give-up and the claim, and the text said both that the
       beat claims the bank and that a finished packet's channel is dropped.
     - medium
     - The channel is then dropped (CHANNEL_DROP) instead of claiming.
     - ``top_bank_give_up_drop``.
   * - R28
     - The edge at which a given-up descriptor leaves the queue, and from
       which a push may evict it, was not fixed.
     - medium
     - It is stale from the edge at which its bank returns to FREE and
       leaves at the later of that edge and the edge at which its data is
       finished.
     - ``top_bank_give_up_stale``.
   * - R29
     - A reduced-build push could evict a holder whose channel is still
       coming in, and the READY edge of its bank would then be undefined.
     - medium
     - The eviction needs both banks READY, so a filling bank is never
       taken, and the same holds for a give-up.
     - ``room_reduced`` of ``dv/formal/bb_queue.sby`` (``a_evict_rule``).
   * - R30
     - Wording: an opening vector was said to start a channel, the a-priori
       rule for skipped descriptors read as circular, and LAST_EVENT did not
       name a given-up descriptor.
     - low
     - Reworded in the specification.
     - ``top_prior_skipped_beat`` and ``top_bank_give_up`` (LAST_EVENT).
   * - R31
     - A's data never comes and A is overdue. B's bank turns READY while N's
       start beat waits, and N takes B's bank at that edge, so B's vectors,
       sent at B's QR bound, are not ready. In the reduced build a push at
       that point evicts B, whose vectors are then dropped for framing.
     - high
     - The give-up and the reduced build's eviction take the earlier,
       overdue packet, whose data is the late one, and the later packet
       keeps its bank.
     - ``top_bank_give_up_on_time``, ``top_bank_give_up_on_time_reduced``,
       ``unit_front``; ``a_later_keeper_kept`` in ``release`` and
       ``release_reduced`` of ``dv/formal/bb_queue.sby``.
   * - R32
     - After A is given up, A's data comes late and its last vector waits
       256 cycles at the join for an a-priori beat. B's first vector comes
       at B's QR bound but waits in the slice behind it, B becomes overdue
       meanwhile, and a fourth packet's start beat takes B's bank.
     - high
     - The overdue time counts only cycles in which the data input is idle,
       with no vector in its slice and no data packet open.
     - ``top_bank_give_up_late_ahead``,
       ``top_bank_give_up_late_ahead_reduced``; ``a_age_busy`` in
       ``overdue`` of ``dv/formal/bb_queue.sby``.
   * - R33
     - The specification gives neither the edge of the CHANNEL_DROP of a
       start beat whose data finishes between the give-up and the claim,
       nor the claim edge when the enable is cleared in that window.
     - low
     - Not changed. Both are listed in Known issues.
     - ``top_bank_give_up_drop`` covers a finish one edge after the
       give-up. No test clears the enable in the window.
   * - S1
     - After a mid-traffic reset, channel 7 is the next channel to start, so
       it takes descriptor 6, and data 6 is detected with channel 7 without
       any flag, and so on until the next reset.
     - high
     - Both inputs carry the packet id in TUSER. Each side takes the first
       descriptor ahead of it with that id and skips those before it
       (PACKET_SKIPPED). A start beat with an id that matches none is
       dropped.
     - ``top_reset_mid_packet`` (the framing example of the specification:
       data 6 not ready, packet 7 bit-exact); ``unit_front``.
   * - S2
     - One missing a-priori beat makes the join drop every later beat, and
       the received-vector input stays blocked.
     - high
     - The join is ordered by (symbol, subcarrier). A matching beat joins,
       an older beat is dropped, and a newer beat is held while the vector
       passes with zero a-priori LLRs and the error flag. The wait for a beat
       that never comes is bounded by PRIOR_WAIT (C2).
     - ``top_apriori`` (missing beat, stale beat); ``unit_front``.
   * - S3
     - A zero column sits on the last two levels with r = 0, so every child
       of a parent ties, the leaf list holds 16 copies of one path for the
       healthy streams, and all their LLRs get the clip magnitude.
     - medium
     - At a zero-diagonal level each survivor has exactly one child (s = +1,
       e = b, no a-priori term), so the healthy streams keep 16 distinct
       paths.
     - ``unit_lane`` and ``unit_kbest`` (zero-diagonal cases);
       ``unit_qr`` (zero column); ``top_rank_deficient`` (zero diagonal at
       every sorted position in 4x2, 4x3 and 4x4 packets).
   * - S4
     - A second overrun finds the only marker slot still holding the first
       marker, so one of the two markers, with its count, is lost.
     - high
     - The 65 slots are one pool. A data beat is written only with two slots
       free, so a slot is always left for the next marker, and the 64-beat
       tolerance is unchanged.
     - ``unit_output``; ``top_stall_tolerance``.
   * - S5
     - Extending a marker that is already presented on ``m_axis_llr`` changes
       the beat while TVALID waits for TREADY.
     - high
     - A presented marker is never extended. A new marker goes into a free
       slot instead.
     - ``unit_output`` (marker held on the port while a later symbol
       overruns); the AXI stability assertion of the output.
   * - C1
     - ``s_axis_rx_tready`` was computed in the same cycle from
       ``s_axis_rx_tuser`` and from ``s_axis_prior_tvalid`` and its TUSER,
       the other two TREADYs from their own TUSER and the queue match, and
       ``prdata`` from ``paddr``. With 600 ps input and output delays these
       paths chain the neighbours' timing through the block.
     - high
     - Every stream input enters through a two-entry register slice whose
       TREADY is a flop (gated by the synchronized reset). APB read data and
       PSLVERR are captured in the setup phase. The slice adds one cycle, so
       L is 134.
     - ``unit_slice`` (random valid and ready on both sides, full rate,
       TREADY unchanged when the inputs move within a cycle); ``unit_regs``;
       every top-level test at L = 134 (102 on the reduced build);
       ``top_full_rate_4096``; the input-to-output path list of
       ``make synth``.
   * - C2
     - A flagged vector waits without limit for an a-priori beat that never
       comes, so one decoder fault hangs the data input and every packet
       behind it.
     - high
     - PRIOR_WAIT (0x00C, reset 256) bounds the wait. When it runs out the
       vector is joined alone with zero a-priori LLRs, the a-priori error
       flag and APRIORI_ERROR, and the late beat is then dropped as older.
     - ``top_prior_wait`` (last beat never sent, beat one cycle before and
       after the limit, W = 0 and W = 65535, unflagged vectors never wait);
       ``unit_front``.
   * - C3
     - With W = 0, at the edge where an older a-priori beat is dropped the
       count is already at W, so the vector went alone instead of joining its
       own beat at the next edge, and every later vector of the symbol was
       flagged.
     - medium
     - The wait only runs out at an edge with no beat at the join.
     - ``top_prior_wait``; ``unit_front``.
   * - C4
     - A read whose setup phase falls in the last cycle of reset returned
       zero without PSLVERR in the first cycle after reset.
     - medium
     - The read-data and PSLVERR capture flops run in reset too (they have
       no reset, and reset values are what they capture).
     - ``unit_regs`` (reads across reset); ``top_first_cycle``.
   * - C5
     - DESC_PUSH reached the queue one cycle after the write took effect, so
       an opening vector waiting for its descriptor was joined and stamped one
       cycle late.
     - low
     - The push is decoded in the access cycle.
     - ``top_first_cycle``; ``unit_regs``.
   * - C6
     - The top-level bench switched every design assertion off from reset
       until 32 cycles after it, exactly where the first-cycle accesses are
       tested. With them on, the rank, merge, expansion, CORDIC and RAM checks
       fired from a random start, and the lane phase check at each reset
       release.
     - high
     - Every check uses the synchronized reset in ``disable iff`` and checks
       datapath values only where a valid bit that reset clears marks them.
       Units without reset check from an input to its output a fixed number of
       cycles later. No bench switches assertions off, and the unit benches
       run from a random start state.
     - ``top_random_init``, ``top_reset_mid_packet``, ``top_first_cycle``
       and every other test with all assertions on.
   * - C7
     - The overrun marker's 32-bit drop count wraps after 2^32 drops.
     - low
     - The count saturates at 2^32 - 1, for new and extended markers.
     - ``unit_output`` (boundary cases: exact, one over, far over).
   * - C8
     - Reads of the flop arrays of non-power-of-two depth in the RAM wrappers
       could pass the array end, and ``make elab`` only warned.
     - low
     - The read is guarded by the depth. ``make elab`` fails on any warning
       that is not accepted with its reason, and none is accepted.
     - ``make elab``.
   * - C9
     - Only one K-best level had been synthesized. The QR's CORDIC stages
       chain two 24-bit iterations, and the rotation's adder tree, the
       ingest join, the channel-memory read and the output merge had never
       been timed at 480 MHz, and TREADY of the LLR output reached its TVALID
       through the output bypass.
     - high
     - Every distinct unit synthesized alone at full size and the top with
       the K-best levels as black boxes, because the whole block does not fit
       the 24 GB machine in one run. Every unit meets 480 MHz by the
       synthesis estimate of the layout. The output bypass no longer reads
       TREADY, so no input-to-output path remains.
     - ``make synth`` (Synthesis in ``doc/implementation.rst``,
       input-to-output path list empty); ``make synth-level``.
   * - C10
     - The K-best level refused any configuration but K = 16, so the reduced
       build did not elaborate, and no proof or reduced-size layout could
       cover the lanes.
     - medium
     - The level, its parts, the engine, the survivor memory and the lane
       take K (2 to 16) and the window (1 to K) from the configuration, with
       the level latency fixed by it. The product is unchanged bit for bit.
     - ``unit_kbest_k2``, ``unit_kbest_k4_w3``, ``unit_kbest_k8_w5``,
       ``unit_lane_k2``, ``top_reduced``; ``make lint`` and ``make elab`` on
       both builds.
   * - C11
     - No proof covered the block beyond the output unit, so ordering,
       exactly-once delivery, bank ownership and the descriptor queue rested
       on simulation alone.
     - high
     - Checkers bound into the top, the channel memory and the descriptor
       queue, each a clocked assertion of one expression over shadow state,
       run in every top-level test and proved on the reduced top with its
       datapath cut. Bank claims and reads and the queue are proved
       unbounded. At the reduced build's L of 104 the vector path is proved
       to depth 124 in CI, which covers a whole reduced packet, and to depth
       141 outside CI, which covers one whose descriptor is pushed over APB
       after reset and one vector more (137 at the L of 102 of release
       2.0). It is not proved unbounded, which
       is listed as a known issue. The QR write rules of the banks are proved
       unbounded in two steps, the QR alone and then the reduced top with
       the QR replaced by what was proved of it.
     - ``make formal`` (``vector``, ``bank_prove``, ``queue_prove``,
       ``qr_prove``, ``qr_count``, ``fill_prove`` and the output unit's
       tasks); ``make formal-vector`` (``vector_apb``); every top-level
       test.
   * - C12
     - The corner cases of the requirements (rank-deficient and zero-column
       channels, full-scale inputs, exact ties, a 4x2 packet followed by a
       mixed multi-user 4x4 packet) ran only in unit benches.
     - medium
     - Top-level tests bit-exact against the model, with the LLR signs checked
       against the model's best path.
     - ``top_rank_deficient``, ``top_saturation``, ``top_ties``,
       ``top_shape_switch``.
   * - C13
     - A time base load while vectors are in flight gave them a timestamp in
       the loaded count, while the specification asked for the time base of
       their input cycle, which would take a 64-bit register per vector in
       every lane stage.
     - low
     - The specification now defines the timestamp as formed at the output
       buffer write, 132 cycles after the input cycle, minus 132, which is
       what the architecture planned. The testbench follows loads with that
       rule.
     - ``top_random_s1`` to ``top_random_s3`` (time base loads under
       traffic).
   * - C14
     - After a reset from X, ``m_axis_llr_tlast`` stayed unknown while the
       output was idle, because the output buffer has no reset.
     - medium
     - TLAST is gated by TVALID. TDATA and TUSER stay unknown until the
       first beat, while TVALID is low.
     - ``make gls`` (``gls_reset_x`` on the reduced netlist,
       ``gls_rtl_reset_x`` on the RTL).
   * - C15
     - No random test ran at the top level, so mixes of shapes, settings
       written under traffic, late and missing a-priori beats, stalls,
       errors, time base loads and resets were never seen together.
     - medium
     - A constrained-random top-level test on five named seeds with cover
       points for the test plan (``doc/verification.rst``).
     - ``top_random_s1`` to ``top_random_s5``.
   * - C16
     - Several regions of the RTL were reached by no test: a READY bank
       released before any vector read it, a packet whose opening vector is
       also its symbol's TLAST.
     - low
     - Directed phases that reach them, checked bit-exact.
     - ``top_coverage_holes``.
   * - C17
     - The descriptor queue's tags can repeat among live entries: an entry
       waiting for its QR can stay while later descriptors are pushed and
       leave, and the eighth push after it takes its tag again.
     - low
     - A push takes the lowest tag that no queued entry holds, in place of
       the counter, and ``a_tags_distinct`` checks the queued tags. The
       proof of the product's queue alone shows the tags distinct and that
       a release lands only on the entry finished two cycles before.
     - ``make formal`` (``bb_queue.sby``, ``a_tags_distinct``,
       ``a_release_own``), ``top_queue_tag_reuse``.
   * - C18
     - Events reached the registers later than the specification gave. The
       data side registered its framing and a-priori events and raised
       NOT_READY and INDEX_ERROR two stages after the join, so a vector
       dropped at edge J showed to a read set up in J + 2, and a W1C or
       counter clear at J + 1 met the drop and left the bit and the count
       set. DEADLINE_MISS showed two edges late, which the specification
       did not say.
     - low
     - The data side raises all its events at the join, with the readiness
       decided there. These paths start at the same slice and queue flops as
       the channel side's events, which already reached the counters in
       their own cycle. DEADLINE_MISS, PACKET_SKIPPED and OVERRUN keep their
       registers for timing and for one event per cycle, and the
       specification gives the delay of every code and how a W1C or counter
       clear meets it. The model and the bench follow that rule.
     - ``top_event_timing``, ``top_events``, ``top_registers``.
   * - C19
     - One K-best level missed 480 MHz by 261 ps at the slow corner. Its
       ``phase`` input, which a level alone sees 600 ps after the clock,
       drove the parent selection of every expansion, and about 1.7 ns of
       logic followed it into the first expansion stage. In the top the input
       comes from ``cycle_parity``, and that path was timed in no run because
       the levels are black boxes in the top's synthesis.
     - medium
     - The level registers the next cycle's phase from its input, once for
       its enables and once for the parent selection, so these paths start
       at a register of the level. Every cycle of the pipeline stays the
       same, and assertions check the registers against the input and the
       list slots against them every cycle after reset. The K-best and lane
       benches hold the phase in reset, as the top does.
     - ``make synth-level`` (met with 22 ps to spare), ``unit_kbest``,
       ``unit_kbest_k8_w3``, ``unit_lane``, ``top_qpsk_4x2``,
       ``top_all_modulations``, ``top_reduced``, ``top_random_init``,
       ``top_random_s1``.
   * - C20
     - A descriptor whose channel was skipped, and which the opening vector
       of the next packet then skipped at edge J, left the queue at J + 1,
       because a pending PACKET_SKIPPED held it there until its turn.
       QUEUE_STATUS showed it in J + 1, a push into the full queue in J + 1
       was refused with QUEUE_OVERFLOW, and with J at its deadline edge it
       raised a DEADLINE_MISS that the specification rules out. A pending
       DEADLINE_MISS held a finished descriptor the same way.
     - medium
     - An entry leaves as soon as both sides are done and hands its pending
       flags to a list of departed descriptors, as deep as the queue, whose
       events are issued first. With pushes two cycles apart the list
       always has room, which a proof shows. The specification now names
       the leave edge and the order of departed descriptors' events, and
       that a miss and a skip can take effect at one edge. The model takes
       a push's fullness before the cycle, as the specification does.
     - ``top_queue_leave_skip``, ``top_deadline_edge_skip``,
       ``top_queue_leave`` (now against the model), ``top_index_not_ready``,
       ``top_event_order``, ``make formal`` (``queue_prove``, and
       ``bb_queue.sby`` with its tasks ``room`` and ``room_reduced``).
   * - C21
     - The README had grown to about 1,230 lines with the history of the
       builds, so a reader could not find the results.
     - low
     - A short README with the block diagram, features, results, known issues
       and repository, and the synthesis, layout and netlist figures moved
       to ``doc/implementation.rst``.
     - The README's Results, whose CI row gives this version's two-core run
       with its command, and Known issues, and ``doc/implementation.rst``.
   * - C22
     - CI needed about 216 minutes of CPU, so on a two-core machine it could
       not finish within 120 minutes.
     - medium
     - CI cut in CPU and in idle waiting, without dropping any test, proof
       or check of the design. From
       a profile of the coverage builds, the product bench is verilated
       without gate optimization, and the unit and reduced benches are
       built without loop unrolling. The reduced and unit builds start
       beside the product build, and the short tests run last. With these
       cuts, before the eight antennas, the two-core run passed in 3,170 s
       with 6,281 s of CPU on an otherwise idle machine. The eight-antenna
       version first ran past our 90-minute margin (unfinished after
       5,412 s). The proofs then read units that reach only cut nets as
       black boxes, the simulator runs without its self-check, and lint
       skips the passes that only shape the C++, and the two-core run
       passed in 4,399 s with 8,711 s of CPU on an otherwise idle machine.
       With the row check of every top-level test it passed in 5,354 s
       with 10,604 s of CPU, 46 s inside the margin.
     - A clean-clone ``HOME=$(mktemp -d) taskset -c 0,1 bash .ci/run``
       (figures in Continuous integration and the build options in
       Verilator builds, ``doc/verification.rst``).
