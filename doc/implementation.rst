Butterbur-MIMO implementation
=============================

We implement the block on ASAP7 at 480 MHz. The whole block is over
eighteen million cells, because one K-best level alone synthesizes to about
864,000, the two lanes hold eight levels each, and the QR of twelve rows is
about five million. No single synthesis or layout run on our 24 GB machines
takes that much. Synthesis therefore runs unit by unit, with the top taking
the K-best levels as black boxes, and layout runs unit by unit, some units
at the reduced size or by their submodules. The routed netlists are proved
equal to their RTL, and the netlist of the reduced build is simulated.

None of these targets is part of CI, and ``tools/README.rst`` names the tool
behind each step. This version's QR has twelve rows (the eight antennas and
the four D rows of MMSE mode) and a Givens schedule of 14 steps of 12 cycles
each. Every layout unit was laid out on this version with the constraints
below, and every synthesis figure is of this version with them.

Constraints
-----------

Every run is timed at 480 MHz with 50 ps of clock uncertainty, and every
port has a minimum delay of 50 ps and a maximum of 600 ps. Two files hold
the constraints, and they differ in what ``rst_n`` is.

.. list-table::
   :header-rows: 1

   * - File
     - ``rst_n``
     - Make targets
   * - ``syn/bb_unit.sdc``
     - the synchronized reset, timed as any other input
     - ``synth-units``, ``synth-unit-NAME``, ``synth-level``,
       ``synth-boxes``, ``synth-ingest``, ``synth-regs``, ``pnr-UNIT``
   * - ``syn/bb_mimo_top.sdc``
     - the top's reset port, in front of the reset synchronizer
     - ``synth-top``, ``synth-reset``, and the synthesis of ``gls``

A unit run alone sees the port delays on its own ports, which is stricter
than the register-to-register paths that most units have inside the top.
The port delays count from a virtual clock that layout keeps aligned with
the arrival of the clock tree at the registers, because inside the top
every port of a unit faces registers of the same tree at the same corner.

Every input but the clock is driven by a ``BUFx2_ASAP7_75t_R`` (pin ``Y``)
and every output drives 3.898 fF. These are the ASAP7 platform's own
settings of a typical neighbour in the OpenROAD flow scripts
(``ABC_DRIVER_CELL`` and ``ABC_LOAD_IN_FF`` in ``platforms/asap7/config.mk``).
The lines name no library, so each corner takes the buffer of its own.

The block's reset is asynchronous, and the interface requires it to be
asserted in step with ``clk`` whenever a neighbour is not reset with the
block (see Reset in ``doc/interface.rst``). Its assertion clears the two flops of ``bb_reset_sync`` at once, and
their output, which clears every register and gates ``in_ready`` of the
input slices and ``pready``, lowers every ``TREADY``, ``PREADY``,
``m_axis_llr_tvalid`` and ``irq`` within the cycle. So ``rst_n`` has the
port delays of every input, and the timer follows the clear and preset arcs
of the registers (OpenSTA's variable ``sta_preset_clear_arcs_enabled``, off
by default). Synthesis accepts the variable and times the clear arcs too.
The router's timer honours it, but each layout step writes the constraints
for the next one without it, so ``pnr/timing_setup.tcl`` sets it again at
every step (as the flow's ``PLATFORM_TCL``, after the platform's own file)
and ``pnr/signoff.tcl`` for the final timing.

Inside a unit, ``rst_n`` is the synchronizer's output, which leaves a
register on ``clk``. A unit's layout therefore times the release by the
recovery and removal checks of the registers it clears, and its paths as
data (``in_ready`` of the input slices, the register block's access decode
and ``pready``, the K-best level's phase registers), to the block's outputs
that the unit drives, and to its other outputs where ``rst_n`` is data
(``desc_push`` of the register block).

The constraints cut these paths, and no others:

.. list-table::
   :header-rows: 1

   * - Paths
     - File
     - Reason
   * - release of ``rst_n`` (``-rise_from``) into the asynchronous pins of
       the registers
     - top only
     - The release may come at any time, and the synchronizer takes it in
       one cycle after the edge it follows, so the recovery and removal of
       its two flops are not timed. A rising ``rst_n`` reaches no other
       register, because the clear arcs carry only the assertion.
   * - ``rst_n`` through a clear arc (a register's output pin) into a
       register's or memory's data pin
     - both
     - That register is cleared by the same reset, holds no defined value
       until it is written after reset, or takes new data at every edge in
       reset (``prdata_q``, ``pslverr_q``, the K-best level's phase
       registers). Its last capture in reset comes at the release edge,
       more than a cycle after the assertion has settled, so what it takes
       in at the assertion is lost. The timer also counts the asynchronous
       pins as data pins here, but the assertion has no check at them.
   * - ``rst_n`` through a clear arc to an output of a unit that is not
       one of the block's ports
     - unit only
     - Every output of the block is formed from registers and memories of
       the unit that drives it and from that unit's own ``rst_n`` (the
       input slices' ``in_ready``, ``pready``). Any other output of a unit
       therefore ends, inside the top, at registers' data pins or memory
       pins, which the previous row covers. We traced every output of every
       layout unit through the top's RTL, and none reaches a block port or
       an asynchronous pin. Outputs named as block ports
       (``prdata``, ``pready``, ``pslverr``, ``irq``, the three ``TREADY``\ s
       and ``m_axis_llr_*``) stay timed.

The reset tree of the whole block has no layout, because the block is never
laid out whole. The synchronized reset fans out from ``u_reset_sync`` to
about a million registers in every unit, and each unit's layout takes it at
its port 600 ps after the edge. Whether the tree reaches every unit within
that time, and the recovery, removal and assertion paths that run through
it, are timed by no run, and the README lists this among the known issues.
Only ``make synth-reset`` times the assertion from ``rst_n`` to the outputs
of the top (see below), by the synthesis estimate.

Synthesis
---------

``make synth`` synthesizes every distinct unit alone at full size, and the
top with the sixteen K-best levels as black boxes, at the ASAP7 slow corner
(RVT cells, fakeram macros). ``make synth-level`` synthesizes one K-best
level, which stands for all sixteen, and ``make synth-top`` the top alone.
``make synth-unit-NAME`` synthesizes one module alone, with its layout
wrapper from ``pnr/units.txt`` if it has one (``make
synth-unit-bb_qr_op_step3`` for a Givens step of the QR). ``make
synth-table`` prints the figures of the last runs.

``make synth-reset`` synthesizes the top with the top's constraints and its
large units as black boxes (the K-best level, the Givens steps, the scaling,
the rotation streams and the survivor memory), which hold none of the reset
paths to the ports. It fails unless each output that reset lowers within the
cycle has a timed path from ``rst_n`` that meets the clock.

.. list-table::
   :header-rows: 1

   * - Output
     - Slack from ``rst_n`` (ps)
   * - ``s_axis_chan_tready``
     - 186.8
   * - ``s_axis_rx_tready``
     - 285.4
   * - ``s_axis_prior_tready``
     - 304.0
   * - ``pready``
     - 523.5
   * - ``m_axis_llr_tvalid``
     - 178.7
   * - ``irq``
     - 382.3

``make synth`` also lists every combinational path from an input port of the
top to an output port, and fails if it finds one or if the list is missing.
It finds none (``make synth-ports``). The check stays on the top's own run.
The assertion of ``rst_n`` reaches the outputs only through the
synchronizer's clear arcs, which the list does not follow, and the interface
asks for exactly that path, so it is no fault. ``syn/box_model.py`` reads
the unit constraints, because the K-best level's model keeps the port
delays of the level synthesized alone.

The slack in the table is the synthesis estimate of the layout, which counts
wires, the clock tree and port buffers. Synthesis trades spare time for
area, so a unit that meets the clock shows only a few picoseconds of slack
whatever its logic depth. The plain timing report of the same netlists,
with ideal clocks and no buffers, is negative in most large units (-740 ps
in the top and -387 ps in the whole QR, -433 ps in the K-best
level and -318 ps in Givens step 5). Layout
has to buffer and resize these paths, and only a layout can settle them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Cells
     - Registers
     - Area (um2)
     - Worst setup slack (ps)
   * - ``bb_mimo_top``, K-best levels as black boxes with their timing
       model, each Givens step built once
     - ``make synth-top SYNTH_KEEP=bb_qr_op``
     - 5,403,623
     - 1,002,901
     - 1,305,841
     - -99
   * - ``bb_qr``, the whole QR of twelve rows
     - ``make synth-unit-bb_qr``
     - 4,826,871
     - 805,734
     - 711,569
     - -78
   * - ``bb_kbest_level``, one of sixteen
     - ``make synth-level``
     - 863,615
     - 95,448
     - 119,080
     - -8
   * - ``bb_qr_scale``
     - ``make synth-unit-bb_qr_scale``
     - 135,003
     - 19,209
     - 18,737
     - 8
   * - ``bb_qr_op``, step 0
     - ``make synth-unit-bb_qr_op_step0``
     - 456,576
     - 60,156
     - 66,138
     - 35
   * - ``bb_qr_op``, step 1
     - ``make synth-unit-bb_qr_op_step1``
     - 435,513
     - 73,572
     - 64,748
     - 11
   * - ``bb_qr_op``, step 2
     - ``make synth-unit-bb_qr_op_step2``
     - 444,002
     - 66,864
     - 65,125
     - 7
   * - ``bb_qr_op``, step 3
     - ``make synth-unit-bb_qr_op_step3``
     - 416,732
     - 69,518
     - 61,587
     - 21
   * - ``bb_qr_op``, step 4
     - ``make synth-unit-bb_qr_op_step4``
     - 446,142
     - 70,444
     - 65,612
     - 14
   * - ``bb_qr_op``, step 5
     - ``make synth-unit-bb_qr_op_step5``
     - 392,175
     - 69,044
     - 58,321
     - 5
   * - ``bb_qr_op``, step 6
     - ``make synth-unit-bb_qr_op_step6``
     - 355,744
     - 64,086
     - 52,882
     - 8
   * - ``bb_qr_op``, step 7
     - ``make synth-unit-bb_qr_op_step7``
     - 363,447
     - 68,118
     - 54,321
     - 18
   * - ``bb_qr_op``, step 8
     - ``make synth-unit-bb_qr_op_step8``
     - 363,286
     - 68,118
     - 54,302
     - 26
   * - ``bb_qr_op``, step 9
     - ``make synth-unit-bb_qr_op_step9``
     - 333,166
     - 67,192
     - 50,170
     - 19
   * - ``bb_qr_op``, step 10
     - ``make synth-unit-bb_qr_op_step10``
     - 304,188
     - 66,266
     - 46,022
     - 25
   * - ``bb_qr_op``, step 11
     - ``make synth-unit-bb_qr_op_step11``
     - 185,890
     - 55,402
     - 28,950
     - 11
   * - ``bb_qr_op``, step 12
     - ``make synth-unit-bb_qr_op_step12``
     - 157,045
     - 54,475
     - 24,909
     - 25
   * - ``bb_qr_op``, step 13, the last
     - ``make synth-unit-bb_qr_op_last``
     - 157,523
     - 54,475
     - 24,942
     - 29
   * - ``bb_qr_sort``
     - ``make synth-unit-bb_qr_sort``
     - 13,783
     - 2,997
     - 1,833
     - 36
   * - ``bb_qr_row``
     - ``make synth-unit-bb_qr_row``
     - 8,013
     - 1,398
     - 969
     - 225
   * - ``bb_cordic_vec``, vectoring unit
     - ``make synth-unit-bb_cordic_vec``
     - 7,712
     - 451
     - 1,035
     - 24
   * - ``bb_cordic_rot``, rotation cell
     - ``make synth-unit-bb_cordic_rot``
     - 4,795
     - 751
     - 706
     - 3
   * - ``bb_cordic_gain``, gain correction of the rotation cell
     - ``make synth-unit-bb_cordic_gain``
     - 513
     - 88
     - 76
     - -9
   * - ``bb_rotation``
     - ``make synth-units``
     - 112,216
     - 22,285
     - 16,994
     - -25
   * - ``bb_chan_mem``, 144 macros
     - ``make synth-units``
     - 14,416
     - 5,458
     - 485,231
     - 2
   * - ``bb_survivor_mem``, one lane
     - ``make synth-units``
     - 48,489
     - 11,324
     - 13,052
     - -9
   * - ``bb_llr_unit``, one lane
     - ``make synth-units``
     - 21,553
     - 2,995
     - 2,865
     - 20
   * - ``bb_ingest``, with the input slices and the queue
     - ``make synth-unit-bb_ingest``
     - 20,618
     - 6,032
     - 3,122
     - -6
   * - ``bb_output``
     - ``make synth-units``
     - 10,042
     - 2,610
     - 3,699
     - -9
   * - ``bb_desc_queue``
     - ``make synth-unit-bb_desc_queue``
     - 4,508
     - 724
     - 688
     - -1
   * - ``bb_regs``
     - ``make synth-units``
     - 3,194
     - 690
     - 491
     - -6
   * - ``bb_timebase``
     - ``make synth-units``
     - 374
     - 64
     - 50
     - -3

Every Givens step meets the clock by the estimate, step 12 with 25 ps and
step 13 with 29 ps (``make synth-unit-bb_qr_op_step12``, ``make
synth-unit-bb_qr_op_last``). Each of these two holds one Givens pair, and
the rest of the step is delay lines. Synthesis builds nearly every CORDIC
add of a step as a ripple-carry chain just long enough for its own
estimate, so the latest path of a step moves between cells from one build
to the next. Every step meets after layout (see Layout).

The whole QR misses 480 MHz by 78 ps by the estimate (``make
synth-unit-bb_qr``, on two threads), on a vectoring stage of step 6
(``g_step[6].u_op.g_row[6].g_givens.u_vec``, ``state_q[3][31]`` to
``state_q[4][55]``), although that step meets alone. A step built alone is
timed against the port delays of the constraints, and inside the QR against
the registers of its neighbours, so the two runs need not agree. The gain
correction of the rotation cell alone misses by 9 ps, from its input ``z``
to ``high_q[32]``, and the rotation unit by 25 ps (``pair_im_q[33]`` to
``half_im_q[32]`` of a stream), each within the 3% by which, as the tool
reports, layouts part from its estimate. The rotation stream meets after
layout.

Seven of the small units (the channel memory, survivor memory, ingest,
output, queue, register block and time base) have their latest path on the
recovery of a register from ``rst_n``, which arrives 600 ps after the edge,
and six of them miss by 1 to 9 ps. The queue's next path, from an entry
through the channel side's match to ``ev_queue_overflow``, meets with
4.2 ps (``make synth-unit-bb_desc_queue``). Every one of these units
meets after layout (the survivor memory at K = 2), with 97 ps or more to
spare at WC.

Not run at all: the whole block in one run, which ran out of memory on a
24 GB machine, the flat top with the level's timing model (below), hold
timing and the fast corner.

The top and the K-best levels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top takes the K-best levels as black boxes with a timing model that
``syn/box_model.py`` writes from ``syn/bb_kbest_level.pins`` (``make
synth-boxes``). Every output of the level leaves a register, so these pins
switch one clock-to-output delay of the kit's DFFHQx4 after the edge. Every
input passes logic inside the level, so it keeps the port delay that the
level alone is synthesized against, and no path between two levels is cut.

The paths at a level's pins have not been read from the top's run with the
present constraints. Without a model, synthesis would take a box's outputs
to arrive 0.4 of the period after the edge.

Each level hands the next one its row and the diagonal r of that row's
stream (``out_ctx`` bits 766:764 and 656:636). The next level uses them at
once, the row to pick each parent's residual and r to build its multiples,
which is the longest path from the level's inputs. The last list slot of a
level loads the decremented row and its r, so they leave registers and the
level alone times the whole path, with its input taken 600 ps after the
edge. ``make synth-level`` reports the worst paths from and to these bits
(``slack_from_named`` and ``slack_to_named`` in its summary, by ideal
clocks).

.. list-table::
   :header-rows: 1

   * - Path between levels, ideal clocks
     - Slack
     - Make target
   * - row and r at the output, after the edge
     - 139 ps
     - ``make synth-level``
   * - r at the input to the multiples (``thresh``), with the input at 600 ps
     - -22 ps
     - ``make synth-level``
   * - whole path, sum of both halves
     - +439 ps
     - ``make synth-level``

The level's ``phase`` input feeds only two registers, which hold the next
cycle's phase for the enables and for the parent selection (see
``doc/design.rst``). A level run alone sees ``phase`` 600 ps after the clock
edge, and in the top it comes from the register ``cycle_parity``, so the
path is short in both.

The top with the model has not finished as one flat run, which passed
9.7 GB beside other jobs and was stopped for lack of memory. With each
Givens step built once, the top misses 480 MHz by 99 ps by the estimate
(``make synth-top SYNTH_KEEP=bb_qr_op``). Its latest path runs from a
step's input ``in_lead`` into the first rotation stage of Givens step 3
(``g_row[2].g_phase.g_col[0].u_rot``, ``stage_q[1][23]``), a path that the
step meets alone. A module built apart is optimized for its own estimate
but timed with the wires of the whole design. Note that synthesis does not know the slack of a
path that crosses the border of a module built apart, so this run says
nothing of the paths between the Givens steps.

Note that ``make synth`` and ``make synth-top`` run the flat top unless
``SYNTH_KEEP`` is given, and ``make synth SYNTH_KEEP=bb_qr_op`` passes it on
to the top's run.

Layout
------

``make pnr`` lays out every unit of ``pnr/units.txt`` on ASAP7 at 480 MHz
with the stock OpenROAD flow scripts (``$FLOW_HOME``), from one
``pnr/config.mk`` and the unit constraints. ``make pnr-UNIT`` lays out
one unit. Each unit is synthesized at the slow corner first. The flow
optimizes at the slow corner (WC, 0.63 V, 100 C) and also repairs hold at
the fast corner (BC, 0.77 V, 25 C). Hold is repaired after the clock tree
with a larger buffer budget than the flow's default
(``pnr/repair_hold.tcl``), because the clock uncertainty holds at the fast
corner too and the wide pipelines need several thousand hold buffers.

The routed unit is then timed at both corners from the extracted parasitics
(``pnr/signoff.tcl``), each corner in a timing mode of its own with its own
port-clock latency. A single mode would give the virtual clock one latency,
from the first arrival of the tree at BC to the last at WC, and read the
ports worse than the top sees them. ``pnr/check_reports.py`` reads this
final timing and the router's DRC report. It fails on an unrouted net, a DRC
violation, a pin over its slew or capacitance limit, negative setup or hold
slack at either corner, or a missing report or figure. It also fails when an
input other than the clock has no driving cell or input transition in the
final constraints, when an output has no load, when a unit's ``rst_n``
drives pins but the final timing has no recovery or removal check from it
at either corner, and when one of the outputs that reset lowers at once
(the three ``TREADY``\ s, ``pready``, ``m_axis_llr_tvalid`` and ``irq``, where
the unit has them) has no timed path from ``rst_n``.

For example, ``bb_regs`` passes with 657 recovery or removal ends and 644
data ends timed from ``rst_n``, and ``pready`` and ``irq`` timed from it
with 569.3 ps and 427.7 ps to spare at WC (``make pnr-bb_regs``).

Once the reports of a unit are read, ``make pnr-UNIT`` removes the flow's
databases, DEF, SPEF, GDS and intermediate netlists (``pnr/prune.py``). It
keeps the logs, the reports, the final timing report, the routed netlist and
the synthesis stages that ``make equivalence`` reads. A unit that fails keeps
every file unless ``PNR_KEEP_FAILED=0`` is given, and ``PNR_KEEP=1`` keeps
every file of every unit, as a GDS merge or a new timing run needs. This
takes the folder of ``bb_desc_queue`` from 170 MB to 8.7 MB, as
``pnr/prune.py`` counts them in ``make pnr-bb_desc_queue``, and that of
``bb_timebase`` from 29 MB to 1 MB (``make pnr-bb_timebase`` with and
without ``PNR_KEEP=1``). A passing ``make equivalence-UNIT`` also removes
its copies of the netlists.

``make equivalence`` proves every routed netlist equal to its RTL, with the
memory macros compared at their pins, and fails unless every unit passed.
``make equivalence-UNIT`` runs one unit.

Units and sizes
~~~~~~~~~~~~~~~

Units under about 40,000 cells in synthesis are laid out whole. The larger
ones are handled as follows:

* The K-best level and the survivor memory run in the reduced configuration
  (K = 2, 10 cycles per level) through the wrappers in ``pnr/``, which set
  ``BB_CFG_REDUCED``. The level at K = 2 synthesizes to 76,308 cells and
  still runs whole.
* The channel memory runs whole with its 144 fakeram7_2048x39 macros, and
  also at 16 subcarriers with twelve fakeram7_64x256 macros.
* The sorted QR is laid out by its submodules. The scaling front end
  (``bb_qr_scale``), the sort (``bb_qr_sort``) and the row assembly
  (``bb_qr_row``) run whole. The scaling front end is over three times the
  usual size, but it has neither submodules nor a width parameter and runs
  whole at 45% utilization. With twelve rows the sort has 5,579 pins and the
  row assembly 5,487, and the pin placement needs a die perimeter of 536 um
  and 527 um for them. The sort therefore runs at 10% utilization and the
  row assembly at 5%.
* The Givens schedule of twelve rows has 14 steps (``bb_qr_op``), of 155,000
  to 436,000 cells each in synthesis. Every step is laid out whole through a
  wrapper that sets its index (``pnr/bb_qr_op_stepN.sv``, and
  ``pnr/bb_qr_op_last.sv`` for step 13), and the first line of each wrapper
  names the step's operations. The steps are built from the same two CORDIC
  modules, which have no parameters, and the rotation cell
  (``bb_cordic_rot``) and the vectoring unit (``bb_cordic_vec``) also run on
  their own.
* The rotation is laid out by its submodules. Its four sorted streams are
  the same module, so ``bb_rotation_stream`` runs once, and
  ``bb_rotation_side`` carries the lane request beside them.
  ``bb_rotation`` only wires these five instances.

The operations of each Givens step are listed below, a pair as (first row,
second row). Every row that is in no operation of a step passes through the
step's delay line, so the steps with few operations are mostly registers.

.. list-table::
   :header-rows: 1

   * - Step
     - Phase vectorings
     - Givens pairs
     - Layout unit
   * - 0
     - rows 0 to 11 at column 0
     - none
     - ``bb_qr_op_step0``
   * - 1
     - none
     - (0,1), (2,3), (4,5), (6,7), (8,9), (10,11) at column 0
     - ``bb_qr_op_step1``
   * - 2
     - rows 1, 3, 5, 7, 9, 11 at column 1
     - (0,2), (4,6), (8,10) at column 0
     - ``bb_qr_op_step2``
   * - 3
     - rows 2, 6, 10 at column 1
     - (0,4) at column 0 and (1,3), (5,7), (9,11) at column 1
     - ``bb_qr_op_step3``
   * - 4
     - row 4 at column 1 and rows 3, 7, 11 at column 2
     - (0,8) at column 0 and (1,2), (5,6), (9,10) at column 1
     - ``bb_qr_op_step4``
   * - 5
     - row 8 at column 1 and rows 2, 6, 10 at column 2
     - (1,4), (5,9) at column 1 and (3,7) at column 2
     - ``bb_qr_op_step5``
   * - 6
     - rows 4, 9 at column 2 and row 7 at column 3
     - (1,5) at column 1 and (2,3), (6,10) at column 2
     - ``bb_qr_op_step6``
   * - 7
     - row 5 at column 2 and rows 3, 10 at column 3
     - (1,8) at column 1 and (2,4), (6,9) at column 2
     - ``bb_qr_op_step7``
   * - 8
     - row 8 at column 2 and rows 4, 9 at column 3
     - (2,5), (6,11) at column 2 and (3,7) at column 3
     - ``bb_qr_op_step8``
   * - 9
     - rows 5, 11 at column 3
     - (2,6) at column 2 and (3,4), (9,10) at column 3
     - ``bb_qr_op_step9``
   * - 10
     - row 6 at column 3
     - (2,8) at column 2 and (3,5), (9,11) at column 3
     - ``bb_qr_op_step10``
   * - 11
     - row 8 at column 3
     - (3,6) at column 3
     - ``bb_qr_op_step11``
   * - 12
     - none
     - (3,8) at column 3
     - ``bb_qr_op_step12``
   * - 13
     - none
     - (3,9) at column 3
     - ``bb_qr_op_last``

Macros get a 2 um halo, and the platform's power grid straps their M4 rails
to M5 inside it.

Unit settings
~~~~~~~~~~~~~

A unit can have settings of its own in ``pnr/UNIT.mk``, which
``pnr/config.mk`` includes.

The output unit places its eight register files with
``pnr/bb_output_macros.tcl`` in two back-to-back pairs of columns, so that
every pin edge faces open rows. The pins of these macros are short M4 stubs
24 nm from the ends of the macro's M4 supply rails, and the router reaches
them by a via from M5. An M5 track on the pins, or between them and the
rails, puts the via's M4 pad against the rails and gives spacing faults and
shorts. Each macro therefore stands where an M5 track runs 12 nm outside its
pin edge, and its pins lie on M4 tracks.

The full channel memory has the deepest clock tree, and it is the one unit
laid out with a timing mode for each corner at every step
(``pnr/corner_modes.tcl``). Its hold is repaired twice more on the extracted
routes, keeping 10 ps in hand (``pnr/repair_hold_routed.tcl``). Each round
repairs slew and capacitance on the global routes after the hold repair and
then routes the nets of the new, moved and resized cells again, because hold
buffers on the wires to the macro pins can otherwise exceed the slew limit
at WC. A net that still misses a limit on its extracted wires is repaired
and routed once more. Both
channel memories run with a placement density of 0.35 and the largest hold
budget that the repair accepts (100% of the instances), the full one at 50%
utilization and the reduced one at 40%.

The Givens steps keep 10 ps of hold in hand in both hold repairs, with the
full buffer budget (``pnr/bb_qr_op_last.mk``, which the other steps'
settings include). Step 5 also runs the channel memory's repair on the
extracted routes (``pnr/bb_qr_op_step5.mk``). On release 3.0 the detailed routes of the last step took
back up to 3 ps of the hold that the repair on global routes had left, on
ten ends of the idle rows' delay lines, when it was laid out without the
margin. The other steps were never laid out without these settings, so
whether they need them is not known.

Results
~~~~~~~

Every row is from the final timing with a mode for each corner, checked
against the slew and capacitance limits. WNS and TNS are the setup slack at
WC and the hold column is the worst hold slack at BC, all in ps. Cells and
area are those of the routed unit with its clock, port and hold buffers.
Every unit in the table meets setup and hold at both corners, has all of its
nets routed with no DRC violation, passes ``pnr/check_reports.py`` with the
drive, load and reset checks, and its routed netlist passes ``make
equivalence-UNIT``.

The rows marked (*) were laid out with ``syn/bb_unit.sdc`` before its
exception for the outputs that are not block ports, which then also timed
``rst_n`` through the clear arcs to those outputs, and were checked by
``pnr/check_reports.py`` before it asked for the ``lowered`` lines. They
have no such output (none of the six that reset lowers), and an exception
can only take paths away, so their figures stand. Every other row is of a
layout with the present files.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WNS / TNS at WC
     - Hold WNS at BC
     - Make target
   * - ``bb_timebase``
     - 535
     - 65
     - 358.4 / 0.0
     - 8.4
     - ``pnr-bb_timebase``
   * - ``bb_regs``
     - 4,363
     - 592
     - 224.9 / 0.0
     - 5.7
     - ``pnr-bb_regs``
   * - ``bb_desc_queue``
     - 6,093
     - 822
     - 128.6 / 0.0
     - 8.4
     - ``pnr-bb_desc_queue``
   * - ``bb_ingest``, with the input slices and the queue
     - 39,167
     - 4,745
     - 133.2 / 0.0
     - 4.1
     - ``pnr-bb_ingest``
   * - ``bb_output``, 8 fakeregfile_128x64
     - 19,479
     - 4,578
     - 103.3 / 0.0
     - 5.1
     - ``pnr-bb_output``
   * - ``bb_rotation_stream``, one of four
     - 27,251
     - 3,811
     - 69.3 / 0.0
     - 7.2
     - ``pnr-bb_rotation_stream``
   * - ``bb_rotation_side``
     - 47,890
     - 5,890
     - 935.9 / 0.0
     - 3.6
     - ``pnr-bb_rotation_side``
   * - ``bb_llr_unit``, one lane
     - 27,881
     - 3,441
     - 236.4 / 0.0
     - 6.7
     - ``pnr-bb_llr_unit``
   * - ``bb_chan_mem``, 144 fakeram7_2048x39
     - 72,740
     - 497,383
     - 97.0 / 0.0
     - 14.7
     - ``pnr-bb_chan_mem``
   * - ``bb_chan_mem`` at 16 subcarriers, 12 fakeram7_64x256
     - 56,012
     - 24,932
     - 680.7 / 0.0
     - 1.8
     - ``pnr-bb_chan_mem_reduced``
   * - ``bb_kbest_level`` at K = 2
     - 119,781
     - 15,022
     - 114.1 / 0.0
     - 3.3
     - ``pnr-bb_kbest_level_reduced``
   * - ``bb_survivor_mem`` at K = 2, one lane
     - 12,725
     - 1,681
     - 823.3 / 0.0
     - 7.6
     - ``pnr-bb_survivor_mem_reduced``
   * - ``bb_qr_scale``, at 45%
     - 178,280
     - 22,439
     - 105.2 / 0.0
     - 1.9
     - ``pnr-bb_qr_scale``
   * - ``bb_qr_sort``, at 10%
     - 32,635
     - 3,369
     - 436.6 / 0.0
     - 4.5
     - ``pnr-bb_qr_sort``
   * - ``bb_qr_row``, at 5%
     - 20,327
     - 2,005
     - 280.8 / 0.0
     - 7.2
     - ``pnr-bb_qr_row``
   * - ``bb_qr_op``, Givens step 0 (*)
     - 576,491
     - 77,114
     - 2.8 / 0.0
     - 7.4
     - ``pnr-bb_qr_op_step0``
   * - ``bb_qr_op``, Givens step 1 (*)
     - 571,336
     - 77,261
     - 45.3 / 0.0
     - 6.1
     - ``pnr-bb_qr_op_step1``
   * - ``bb_qr_op``, Givens step 2 (*)
     - 578,436
     - 77,598
     - 34.3 / 0.0
     - 7.8
     - ``pnr-bb_qr_op_step2``
   * - ``bb_qr_op``, Givens step 3 (*)
     - 556,755
     - 74,689
     - 36.5 / 0.0
     - 6.4
     - ``pnr-bb_qr_op_step3``
   * - ``bb_qr_op``, Givens step 4 (*)
     - 599,002
     - 79,958
     - 14.3 / 0.0
     - 2.9
     - ``pnr-bb_qr_op_step4``
   * - ``bb_qr_op``, Givens step 5
     - 558,385
     - 72,543
     - 62.4 / 0.0
     - 10.3
     - ``pnr-bb_qr_op_step5``
   * - ``bb_qr_op``, Givens step 6 (*)
     - 524,742
     - 68,607
     - 34.9 / 0.0
     - 7.2
     - ``pnr-bb_qr_op_step6``
   * - ``bb_qr_op``, Givens step 7 (*)
     - 517,617
     - 68,864
     - 14.2 / 0.0
     - 5.6
     - ``pnr-bb_qr_op_step7``
   * - ``bb_qr_op``, Givens step 8 (*)
     - 524,119
     - 69,583
     - 48.1 / 0.0
     - 7.1
     - ``pnr-bb_qr_op_step8``
   * - ``bb_qr_op``, Givens step 9 (*)
     - 506,798
     - 66,472
     - 46.0 / 0.0
     - 7.1
     - ``pnr-bb_qr_op_step9``
   * - ``bb_qr_op``, Givens step 10 (*)
     - 468,690
     - 61,865
     - 89.2 / 0.0
     - 7.7
     - ``pnr-bb_qr_op_step10``
   * - ``bb_qr_op``, Givens step 11 (*)
     - 359,646
     - 45,706
     - 72.9 / 0.0
     - 5.7
     - ``pnr-bb_qr_op_step11``
   * - ``bb_qr_op``, Givens step 12 (*)
     - 329,109
     - 40,992
     - 74.3 / 0.0
     - 7.3
     - ``pnr-bb_qr_op_step12``
   * - ``bb_qr_op``, Givens step 13, the last (*)
     - 335,168
     - 41,920
     - 36.4 / 0.0
     - 6.7
     - ``pnr-bb_qr_op_last``
   * - ``bb_cordic_rot``, QR rotation cell
     - 5,470
     - 778
     - 109.5 / 0.0
     - 9.0
     - ``pnr-bb_cordic_rot``
   * - ``bb_cordic_vec``, QR vectoring unit
     - 8,334
     - 1,099
     - 123.9 / 0.0
     - 8.6
     - ``pnr-bb_cordic_vec``

In the ingest and the full channel memory, ``rst_n`` reaches registers
through their clear arcs whose outputs leave the unit and feed only
registers of the top (``events`` and ``chan_end_rows`` of the ingest,
``out_valid`` and ``bank_*`` of the channel memory). Timed to the output
delay, these paths would need most of the cycle after the 600 ps of the
input, and the repair would build deep buffer trees on ``rst_n`` for them,
so they are cut (see Constraints). The ingest's reset passes five hold
buffers at the port and then reaches the asynchronous pins of its 904
cleared registers through a buffer tree, with 1,024.2 ps of recovery slack
at WC (``make pnr-bb_ingest``). The channel memory's inputs from the QR
keep 235 ps on their way to the far macro columns.

The detailed routes take back some of the hold that the repair on global
routes leaves, so the full channel memory and Givens step 5 repair hold
again on the extracted routes (``pnr/repair_hold_routed.tcl``). In the
channel memory the routes of that repair took hold at BC from 10 ps to
2 ps, so it runs twice, and it then mends slew and capacitance on the
extracted wires, where two pins had gone up to 28 ps over the slew limit.
In step 5 the extracted routes held 4.5 ps of hold at BC before the repair
and 10.3 ps after it.

Every Givens step is now laid out from this version's RTL with the
both-sign vectoring stages. Their latest paths at WC are inside the step,
on the sums of the CORDIC gain corrections (``u_gain_v``), and their port
paths keep over 180 ps with the driving cell and the load. Step 0 meets
with 2.8 ps.

The QR units grow most in layout, and nearly all of the growth is hold
buffers, because most of their registers feed the next register with little
logic between and the 50 ps of clock uncertainty holds at BC too. Givens
step 4 grows by a third from synthesis (436,463 cells), steps 11 to 13,
which are mostly delay lines, to about twice their size, and the row
assembly to two and a half times its size.

Not run: the K-best level and the survivor memory at K = 16, ``bb_qr`` as a
whole, the wiring between the QR's submodules and between the rotation's
five instances, the lane, the engine and the top. ``bb_qr``'s own logic is
its input handshake, 17 cells with one register, and is not laid out,
because the flow has no abstracts of its submodules to place them with.
KLayout's DRC of the merged GDS with the platform's deck and LVS were not
run either. Every unit but the full channel memory is laid out in one
timing mode, so its repairs see the port paths worse than the final timing
does.

Gate-level simulation
---------------------

``make gls`` synthesizes ``bb_mimo_top_reduced`` (K = 2, window 2, eight
levels, 16 subcarriers) with the command of ``make synth`` at the ASAP7 slow
corner, and runs the netlist in the simulator with the PDK's cell models.
Every flop of the netlist starts at X, with no random start state, and the
cells have no timing. The testbench takes the netlist in place of the RTL
when ``BB_NETLIST`` names its top module.

The reduced netlist has 5,828,081 cells and 1,005,721 registers, most of
them in the QR of twelve rows, which the reduced build keeps at full size.
It misses 480 MHz by 58 ps by the synthesis estimate of the layout, on a
path from ``lead_q`` of Givens step 3 into the first rotation stage of step
4 (``g_row[0].g_givens.g_col[2].u_rot_re``), a path between two steps that
no layout times (see Known issues in the README). The recovery of a queue
register (``u_queue.entry_q[20]``) from the reset synchronizer's output,
which the estimate takes through the whole block's reset tree, misses by
42 ps. The ideal-clock slack of the same run is -391 ps.

All five tests pass, the three below on the netlist, and the qpsk and reset
benches also on the RTL (``gls_rtl_qpsk_4x2``, ``gls_rtl_reset_x``). Note
that the bench draws its seed from the simulator when ``+SEED`` is not
given, and the RTL run of the qpsk bench got a different one (4018716994)
from the netlist runs (1093478669), so their stimulus differs. It passes
with 32 of 32 vectors and a latency of 104 to 110.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - What it checks
     - Netlist result
   * - ``gls_qpsk_4x2``
     - ``qpsk_4x2`` on ``bb_tb_reduced`` with N_sc = 16: one 4x2 QPSK packet
       of two symbols, every LLR beat bit-exact against the model at K = 2,
       window 2
     - passes, 32 of 32 vectors, latency 104 to 108 (104 with the buffer
       empty)
   * - ``gls_reduced``
     - ``top_reduced`` on the netlist
     - passes, 91 of 100 vectors out, the other 9 dropped with one overrun
       marker in the test's stall of 10 cycles, latency 104 to 114
   * - ``gls_reset_x``
     - reset from X with every input unknown until reset is released, then
       idle inputs and two APB reads. In reset, TREADY, PREADY, TVALID and
       IRQ must be low. From the first cycle after reset every control
       output (TREADYs, PREADY, PSLVERR, IRQ, TVALID, TLAST) and PRDATA must
       be 0 or 1, and TDATA and TUSER of the LLR output whenever TVALID is
       high
     - passes, 78 cycles after reset

TDATA and TUSER of the LLR output are X after a reset from X until the first
beat, while TVALID is low, because the output buffer has no reset. The
netlist has no write port of the QR, so the bench does not check the
channel-memory rows there.

Not run: the full-size netlist, which needs the whole block in one synthesis
run, the routed netlist, the simulation with cell timing, and the other
top-level tests on the netlist.

Run times
---------

These figures are from single runs, most of them on a machine shared with
other jobs, and are meant for planning a run.

.. list-table::
   :header-rows: 1

   * - Run
     - Peak memory
     - Time
   * - ``make synth-unit-bb_qr``
     - 15.6 GB
     - 10.6 minutes on two threads (``SYNTH_THREADS=2``), 991 s of CPU
   * - ``make synth-top SYNTH_KEEP=bb_qr_op``
     - 7.4 GB
     - 15.0 minutes on two threads (``SYNTH_THREADS=2``), 1,481 s of CPU
   * - ``make synth-top``, flat
     - over 9.7 GB
     - did not finish
   * - ``make synth-unit-bb_qr_op_stepN``, one Givens step
     - 0.6 to 1.6 GB
     - 13 to 58 s on two threads
   * - ``make pnr-bb_qr_op_stepN``, one Givens step, three layouts side
       by side on two cores each (``NUM_CORES=2``)
     - 3.0 GB (step 12) to 7.2 GB (step 4)
     - 5 minutes (step 12) to 39 minutes (step 2)
   * - ``make equivalence-bb_qr_op_stepN``, one Givens step
     - 3.4 GB (step 12) to 8.4 GB (steps 0 and 5)
     - 1 minute (steps 12 and 13) to 23 minutes (step 0)
   * - ``make pnr-bb_chan_mem``
     - 4.7 GB
     - 5.5 minutes on two cores
   * - ``make pnr-bb_qr_scale``, ``make pnr-bb_kbest_level_reduced``
     - 2.5 GB, 1.8 GB
     - 4.2 and 3.1 minutes on two cores
   * - ``make pnr-UNIT``, every other unit
     - 0.4 to 0.9 GB
     - 27 to 102 s on two cores
   * - ``make equivalence-UNIT``, every other unit
     - 0.1 to 2.8 GB
     - 1 s to 2.1 minutes
   * - ``make synth-reset``
     - 1.1 GB
     - 86 s on two threads (``SYNTH_THREADS=2``), 98 s of CPU
   * - ``make gls``, synthesis of ``bb_mimo_top_reduced``
     - 19.3 GB
     - 19 minutes on two threads (``SYNTH_THREADS=2``)
   * - ``make gls``, one netlist simulation alone
     - 6.8 to 7.7 GB, and 12.9 GB (``gls_qpsk_4x2``) and 13.6 GB
       (``gls_reduced``) with the simulator's build check running beside it
     - 42 s (``gls_qpsk_4x2``), 55 s (``gls_reduced``), 22 s
       (``gls_reset_x``) on two cores
   * - ``make gls``, one RTL simulation alone
     - 0.9 GB (``gls_rtl_qpsk_4x2``), 0.4 GB (``gls_rtl_reset_x``)
     - 8 s, 1 s
   * - ``make gls`` after the synthesis, five tests two at a time
     - 10.8 GB for the simulations running together
     - 100 s on two cores
