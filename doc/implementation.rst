Butterbur-MIMO implementation
=============================

We implement the block on ASAP7 at 480 MHz. The whole block is about
sixteen million cells, because one K-best level alone synthesizes to about
812,000, the two lanes hold eight levels each, and the QR of twelve rows is
about five million. No single synthesis or layout run on our 24 GB machines
takes that much. Synthesis therefore runs unit by unit, with the top taking
the K-best levels as black boxes, and layout runs unit by unit, some units
at the reduced size or by their submodules. The routed netlists are proved
equal to their RTL, and the netlist of the reduced build is simulated.

None of these targets is part of CI, and ``tools/README.rst`` names the tool
behind each step. The figures of the sorted QR's units are from this
version, whose QR has twelve rows (the eight antennas and the four D rows of
MMSE mode) and a Givens schedule of 14 steps of 12 cycles each, and so are
the synthesis of the whole QR and of the top. Every other unit was not run
again, and their figures are from the RTL of release 3.0 with eight receive
antennas, where the QR had eight rows and 16 steps.

Constraints
-----------

Synthesis and layout share ``syn/bb_mimo_top.sdc``. It has one clock of
480 MHz with 50 ps of uncertainty, and on every port a minimum delay of
50 ps and a maximum of 600 ps. A unit run alone sees these delays on its own
ports, which is stricter than the register-to-register paths that most
units have inside the top.

The port delays count from a virtual clock that layout keeps aligned with
the arrival of the clock tree at the registers, because inside the top
every port of a unit faces registers of the same tree at the same corner.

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

``make synth`` also lists every combinational path from an input port of the
top to an output port, and fails if it finds one or if the list is missing.
It finds none (``make synth-ports``).

The slack in the table is the synthesis estimate of the layout, which counts
wires, the clock tree and port buffers. Synthesis trades spare time for
area, so a unit that meets the clock shows only a few picoseconds of slack
whatever its logic depth. The plain timing report of the same netlists,
with ideal clocks and no buffers, is negative in most large units (-590 ps
in the top and -340 ps in the whole QR, -161 ps in the K-best
level and -390 ps in Givens step 5). Layout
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
     - 5,304,243
     - 1,002,282
     - 1,290,533
     - -41
   * - ``bb_qr``, the whole QR of twelve rows
     - ``make synth-unit-bb_qr``
     - 4,646,175
     - 793,189
     - 691,029
     - 7
   * - ``bb_kbest_level``, one of sixteen
     - ``make synth-level``
     - 809,118
     - 92,550
     - 112,007
     - 39
   * - ``bb_qr_scale``
     - ``make synth-unit-bb_qr_scale``
     - 133,643
     - 19,061
     - 18,566
     - 7
   * - ``bb_qr_op``, step 0
     - ``make synth-unit-bb_qr_op_step0``
     - 451,021
     - 60,144
     - 65,375
     - 15
   * - ``bb_qr_op``, step 1
     - ``make synth-unit-bb_qr_op_step1``
     - 439,602
     - 73,566
     - 65,005
     - 18
   * - ``bb_qr_op``, step 2
     - ``make synth-unit-bb_qr_op_step2``
     - 446,126
     - 66,855
     - 65,195
     - 16
   * - ``bb_qr_op``, step 3
     - ``make synth-unit-bb_qr_op_step3``
     - 418,753
     - 69,511
     - 61,593
     - 32
   * - ``bb_qr_op``, step 4
     - ``make synth-unit-bb_qr_op_step4``
     - 448,061
     - 70,436
     - 65,633
     - 1
   * - ``bb_qr_op``, step 5
     - ``make synth-unit-bb_qr_op_step5``
     - 393,587
     - 69,037
     - 58,259
     - 4
   * - ``bb_qr_op``, step 6
     - ``make synth-unit-bb_qr_op_step6``
     - 355,008
     - 64,080
     - 52,744
     - 22
   * - ``bb_qr_op``, step 7
     - ``make synth-unit-bb_qr_op_step7``
     - 364,723
     - 68,112
     - 54,235
     - 7
   * - ``bb_qr_op``, step 8
     - ``make synth-unit-bb_qr_op_step8``
     - 363,127
     - 68,112
     - 54,167
     - 14
   * - ``bb_qr_op``, step 9
     - ``make synth-unit-bb_qr_op_step9``
     - 335,533
     - 67,187
     - 50,205
     - 2
   * - ``bb_qr_op``, step 10
     - ``make synth-unit-bb_qr_op_step10``
     - 305,313
     - 66,262
     - 46,076
     - 15
   * - ``bb_qr_op``, step 11
     - ``make synth-unit-bb_qr_op_step11``
     - 187,234
     - 55,400
     - 29,073
     - 9
   * - ``bb_qr_op``, step 12
     - ``make synth-unit-bb_qr_op_step12``
     - 156,510
     - 54,475
     - 24,902
     - -117
   * - ``bb_qr_op``, step 13, the last
     - ``make synth-unit-bb_qr_op_last``
     - 156,511
     - 54,475
     - 24,917
     - 17
   * - ``bb_qr_sort``
     - ``make synth-unit-bb_qr_sort``
     - 13,832
     - 2,736
     - 1,767
     - 322
   * - ``bb_qr_row``
     - ``make synth-unit-bb_qr_row``
     - 8,023
     - 1,398
     - 970
     - 233
   * - ``bb_cordic_vec``, vectoring unit
     - ``make synth-unit-bb_cordic_vec``
     - 7,718
     - 451
     - 1,037
     - 23
   * - ``bb_cordic_rot``, rotation cell
     - ``make synth-unit-bb_cordic_rot``
     - 4,759
     - 750
     - 706
     - 5
   * - ``bb_cordic_gain``, gain correction of the rotation cell
     - ``make synth-unit-bb_cordic_gain``
     - 514
     - 88
     - 76
     - 1
   * - ``bb_rotation``
     - ``make synth-units``
     - 112,562
     - 22,277
     - 17,059
     - 12
   * - ``bb_chan_mem``, 144 macros
     - ``make synth-units``
     - 14,342
     - 5,458
     - 485,225
     - 708
   * - ``bb_survivor_mem``, one lane
     - ``make synth-units``
     - 48,310
     - 11,322
     - 13,020
     - 179
   * - ``bb_llr_unit``, one lane
     - ``make synth-units``
     - 21,287
     - 2,971
     - 2,843
     - 126
   * - ``bb_ingest``, with the input slices and the queue
     - ``make synth-units``
     - 20,079
     - 5,970
     - 3,029
     - 22
   * - ``bb_output``
     - ``make synth-units``
     - 10,035
     - 2,610
     - 3,698
     - 5
   * - ``bb_desc_queue``
     - ``make synth-units``
     - 3,906
     - 681
     - 612
     - 16
   * - ``bb_regs``
     - ``make synth-units``
     - 3,194
     - 689
     - 491
     - 4
   * - ``bb_timebase``
     - ``make synth-units``
     - 350
     - 64
     - 49
     - 28

Givens step 13 meets the clock by the estimate with 17 ps
(``make synth-unit-bb_qr_op_last``), and step 12 misses it by 117 ps
(``make synth-unit-bb_qr_op_step12``). Each holds one Givens pair, and the
rest of the step is delay lines. Before the change of the vectoring stages
(see Sorted QR in ``doc/design.rst``) they missed by 188 and 47 ps. Step
12's worst path then ran through the vectoring stage ``g_stage[4]``, which
adds the iterations of shifts 5 and 6, from ``state_q[4][55]`` to
``state_q[5][27]`` of ``g_row[3].g_givens.u_vec``, the stage on which the
top of release 3.0 missed (below). Its sign bit drove 30 loads through one
small inverter with a slew of 359 ps, into adders built as ripple-carry
chains. Now that the sign only picks among finished sums, no vectoring path
is among the 20 latest of either step. Step 12's worst path is now the low
sum of a gain correction (``g_col[0].u_rot_im.u_gain_v``, ``stage_q[10][28]``
to ``low_q[34]``), one 36-bit add of four terms that synthesis built as a
ripple-carry chain, and step 13's is a rotation stage
(``g_col[0].u_rot_im``, ``d_q[0]`` of stage 4 to ``stage_q[5][54]``).
Synthesis builds nearly every CORDIC add of a step as a ripple-carry chain
just long enough for its own estimate, so the latest path of a step moves
between cells from one build to the next. Giving each rotation word its
own copy of the direction registers was tried as well and left step 12 at
118 ps short and step 13 at 82 ps short, so it was not kept. The vectoring
unit alone grew from 742 to 1,037 um2, and steps 0 to 11 still meet the
estimate (1 to 32 ps) with 1 to 5% more area. After layout both steps meet
the clock at WC, step 12 with 69 ps (``make pnr-bb_qr_op_step12``) and step
13 with 87 ps (``make pnr-bb_qr_op_last``), where the layouts of the old
stages had 110 and 77 ps (see Layout).

The whole QR meets 480 MHz by the estimate with 7 ps (``make
synth-unit-bb_qr``), although step 12 alone misses. A step built alone is
timed against the port delays of the constraints, and inside the QR against
the registers of its neighbours, so the two runs need not agree. Its plain timing report with ideal clocks is -340 ps, on a
product of the scaling front end (``u_scale.prod_hi3_q``). Not run at all: the whole
block in one run, which ran out of memory on a 24 GB machine, the flat top
with the level's timing model (below), hold timing and the fast corner.

The top and the K-best levels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top takes the K-best levels as black boxes with a timing model that
``syn/box_model.py`` writes from ``syn/bb_kbest_level.pins`` (``make
synth-boxes``). Every output of the level leaves a register, so these pins
switch one clock-to-output delay of the kit's DFFHQx4 after the edge. Every
input passes logic inside the level, so it keeps the port delay that the
level alone is synthesized against, and no path between two levels is cut.

With the model, every path at a level's pins meets in the top, the worst
into a level's inputs with 172 ps to spare and the worst from its outputs,
``out_list`` of the eighth level to ``key_q`` of the LLR unit, with 296 ps
(``make synth-top SYNTH_KEEP=bb_qr_op``). Without a model, synthesis takes a
box's outputs to arrive 0.4 of the period after the edge, and that path
missed by 34 ps.

Each level hands the next one its row and the diagonal r of that row's
stream (``out_ctx`` bits 766:764 and 656:636). The next level uses them at
once, the row to pick each parent's residual and r to build its multiples,
which is the longest path from the level's inputs. The last list slot of a
level loads the decremented row and its r, so they leave registers and the
level alone times the whole path, with its input taken 600 ps after the
edge. ``make synth-level`` reports the worst paths from and to these bits
(``slack_from_named`` and ``slack_to_named`` in its summary, by ideal
clocks). Release 3.0 decremented the row and picked r behind the last
register, so the path ran through logic in two levels and no run timed it
whole.

.. list-table::
   :header-rows: 1

   * - Path between levels, ideal clocks
     - Release 3.0
     - This version
     - Make target
   * - row and r at the output, after the edge
     - 440 ps
     - 107 ps
     - ``make synth-level``
   * - r at the input to the multiples (``thresh``), with the input at 600 ps
     - -114 ps
     - -12 ps
     - ``make synth-level``
   * - whole path, sum of both halves
     - +47 ps, never timed as one path
     - +481 ps
     - ``make synth-level``

The level's ``phase`` input feeds only two registers, which hold the next
cycle's phase for the enables and for the parent selection (see
``doc/design.rst``). A level run alone sees ``phase`` 600 ps after the clock
edge, and in the top it comes from the register ``cycle_parity``, so the
path is short in both.

The top with the model has not finished as one flat run, which passed
9.7 GB beside other jobs and was stopped for lack of memory in each of seven
attempts. On release 3.0, with each Givens step of the QR built once
(``make synth-top SYNTH_KEEP=bb_qr_op``), the top missed 480 MHz by 109 ps
by the estimate, on a CORDIC vectoring stage of step 13 of its 16
(``g_step[13].u_op/g_row[5].g_givens.u_vec``, ``state_q[3]`` to
``state_q[4]``). This was the better of the two builds tried, because the
rotation cell built once instead (``SYNTH_KEEP=bb_cordic_rot``) missed by
124 ps. A module built apart is optimized for its own estimate but timed
with the wires of the whole design, and the QR of release 3.0 met the clock
alone. That stage adds the iterations of shifts 5 and 6. The CORDIC of this
version gives the iterations of shifts 1 and 2 a stage each, one more stage
per Givens step, and the stage of shifts 5 and 6 is now ``g_stage[4]`` with
the same logic.

On this version, with both-sign vectoring stages and each Givens step built
once, the top misses 480 MHz by 41 ps by the estimate (``make synth-top
SYNTH_KEEP=bb_qr_op``). Its latest path is now in the rotation unit
(``u_rotation.g_stream[3].u_stream``, ``prod_ir_q[96]`` to
``pair_im_q[97]``), which meets the clock alone, and no path of the QR's
vectoring is the latest. Note that synthesis does not know the slack of a
path that crosses the border of a module built apart, so this run says
nothing of the paths between the Givens steps.

Note that ``make synth`` and ``make synth-top`` run the flat top unless
``SYNTH_KEEP`` is given, and ``make synth SYNTH_KEEP=bb_qr_op`` passes it on
to the top's run.

Layout
------

``make pnr`` lays out every unit of ``pnr/units.txt`` on ASAP7 at 480 MHz
with the stock OpenROAD flow scripts (``$FLOW_HOME``), from one
``pnr/config.mk`` and the synthesis constraints. ``make pnr-UNIT`` lays out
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
slack at either corner, or a missing report or figure.

Once the reports of a unit are read, ``make pnr-UNIT`` removes the flow's
databases, DEF, SPEF, GDS and intermediate netlists (``pnr/prune.py``). It
keeps the logs, the reports, the final timing report, the routed netlist and
the synthesis stages that ``make equivalence`` reads. A unit that fails keeps
every file unless ``PNR_KEEP_FAILED=0`` is given, and ``PNR_KEEP=1`` keeps
every file of every unit, as a GDS merge or a new timing run needs. This
takes the folder of ``bb_desc_queue`` from 154 MB to 7.9 MB and that of
``bb_timebase`` from 29 MB to 1 MB (``make pnr-UNIT`` with and without
``PNR_KEEP=1``). A passing ``make equivalence-UNIT`` also removes its copies
of the netlists.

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
(``pnr/corner_modes.tcl``). Its hold is repaired once more on the extracted
routes, keeping 10 ps in hand (``pnr/repair_hold_routed.tcl``). That script
repairs slew and capacitance on the global routes first and then routes the
nets of the new, moved and resized cells again, because hold buffers on the
wires to the macro pins can otherwise exceed the slew limit at WC. Both
channel memories run with a placement density of 0.35 and the largest hold
budget that the repair accepts (100% of the instances), the full one at 50%
utilization and the reduced one at 40%.

The Givens steps keep 10 ps of hold in hand in both hold repairs, with the
full buffer budget (``pnr/bb_qr_op_last.mk``, which the other steps'
settings include). On release 3.0 the detailed routes of the last step took
back up to 3 ps of the hold that the repair on global routes had left, on
ten ends of the idle rows' delay lines, when it was laid out without the
margin. The other steps were never laid out without these settings, so
whether they need them is not known.

Results
~~~~~~~

Every row is from the final timing with a mode for each corner, checked
against the slew and capacitance limits. WNS and TNS are the setup slack at
WC and the hold column is the worst hold slack at BC, all in ps. Hold at WC
and setup at BC are met in every unit too. Cells and area are those of the
routed unit with its clock, port and hold buffers. Every unit in the table
has all of its nets routed with no DRC violation, and its routed netlist
passes ``make equivalence``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WNS / TNS at WC
     - Hold WNS at BC
     - Make target
   * - ``bb_timebase``
     - 501
     - 64
     - 280 / 0
     - 9.7
     - ``pnr-bb_timebase``
   * - ``bb_regs``
     - 4,475
     - 600
     - 246 / 0
     - 8.3
     - ``pnr-bb_regs``
   * - ``bb_desc_queue``
     - 5,233
     - 725
     - 221 / 0
     - 11.2
     - ``pnr-bb_desc_queue``
   * - ``bb_ingest``, with the input slices
     - 38,572
     - 4,676
     - 248 / 0
     - 5.0
     - ``pnr-bb_ingest``
   * - ``bb_output``, 8 fakeregfile_128x64
     - 19,075
     - 4,546
     - 90 / 0
     - 3.0
     - ``pnr-bb_output``
   * - ``bb_rotation_stream``, one of four
     - 27,535
     - 3,829
     - 86 / 0
     - 8.0
     - ``pnr-bb_rotation_stream``
   * - ``bb_rotation_side``
     - 48,422
     - 5,956
     - 867 / 0
     - 3.4
     - ``pnr-bb_rotation_side``
   * - ``bb_llr_unit``, one lane
     - 28,403
     - 3,472
     - 233 / 0
     - 4.6
     - ``pnr-bb_llr_unit``
   * - ``bb_chan_mem``, 144 fakeram7_2048x39
     - 82,741
     - 498,054
     - 132 / 0
     - 2.5
     - ``pnr-bb_chan_mem``
   * - ``bb_chan_mem`` at 16 subcarriers, 12 fakeram7_64x256
     - 54,197
     - 24,658
     - 718 / 0
     - 0.6
     - ``pnr-bb_chan_mem_reduced``
   * - ``bb_kbest_level`` at K = 2
     - 108,713
     - 13,451
     - 96 / 0
     - 5.6
     - ``pnr-bb_kbest_level_reduced``
   * - ``bb_survivor_mem`` at K = 2, one lane
     - 13,521
     - 1,733
     - 862 / 0
     - 6.2
     - ``pnr-bb_survivor_mem_reduced``
   * - ``bb_qr_scale``, at 45%
     - 181,348
     - 22,423
     - 63.9 / 0
     - 2.9
     - ``pnr-bb_qr_scale``
   * - ``bb_qr_sort``, at 10%
     - 27,412
     - 2,881
     - 425.3 / 0
     - 7.8
     - ``pnr-bb_qr_sort``
   * - ``bb_qr_row``, at 5%
     - 20,465
     - 2,054
     - 329.9 / 0
     - 7.6
     - ``pnr-bb_qr_row``
   * - ``bb_qr_op``, Givens step 4
     - 573,619
     - 76,262
     - 90.2 / 0
     - 6.1
     - ``pnr-bb_qr_op_step4``
   * - ``bb_qr_op``, Givens step 10
     - 473,967
     - 61,290
     - 114.2 / 0
     - 4.3
     - ``pnr-bb_qr_op_step10``
   * - ``bb_qr_op``, Givens step 11
     - 356,850
     - 45,515
     - 57.7 / 0
     - 6.5
     - ``pnr-bb_qr_op_step11``
   * - ``bb_qr_op``, Givens step 12
     - 326,787
     - 41,482
     - 69.0 / 0
     - 8.1
     - ``pnr-bb_qr_op_step12``
   * - ``bb_qr_op``, Givens step 13, the last
     - 339,590
     - 41,961
     - 87.3 / 0
     - 6.2
     - ``pnr-bb_qr_op_last``
   * - ``bb_cordic_rot``, QR rotation cell
     - 5,350
     - 770
     - 127.7 / 0
     - 9.2
     - ``pnr-bb_cordic_rot``
   * - ``bb_cordic_vec``, QR vectoring unit
     - 8,395
     - 1,104
     - 120.4 / 0
     - 8.9
     - ``pnr-bb_cordic_vec``

The QR units grow most in layout, and nearly all of the growth is hold
buffers, because most of their registers feed the next register with little
logic between and the 50 ps of clock uncertainty holds at BC too. Givens
step 4 grows by a third from synthesis (436,463 cells), steps 11 to 13,
which are mostly delay lines, to about twice their size, and the row
assembly to two and a half times its size.

The vectoring unit and Givens steps 11, 12 and 13 are laid out from the RTL
with both-sign vectoring stages. Every other Givens step holds the same
vectoring unit, and the rows of steps 4 and 10 are from this version's RTL
before that change, so they do not show the larger vectoring stages. The
vectoring unit grows from 5,948 to 8,395 cells in layout with the change,
and its slack at WC from 99.9 to 120.4 ps. After layout, step 12's latest
path at WC is a rotation stage (``g_row[3].g_givens.g_col[1].u_rot_re``,
``d_q[0]`` of stage 9 to ``stage_q[10][26]``) and step 13's is a gain
correction (``g_row[3].g_givens.g_col[2].u_rot_im.u_gain_v``, ``high_q[1]``
to ``result[27]``). Step 11's latest path is the same rotation stage as
step 12's. Givens steps 0 to 3 and 5 to 9 have not been laid out on
this version, and the steps of release 3.0 no longer exist, so these nine
steps have no layout figures. They remain in ``pnr/units.txt`` and ``make
pnr`` runs them.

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

The figures below are of this version's RTL before the vectoring unit's
stages were changed to form both sign outcomes. The reduced netlist has
5,528,914 cells and 993,903 registers, most of them in the QR of twelve rows, which the reduced build keeps at full size. That
is 43% more cells than release 3.0's reduced netlist with its QR of eight
rows. It meets 480 MHz with 0 ps to spare by the synthesis estimate of the
layout (0.2 ps on the latest path, from Givens step 7's ``lead_q`` into a
rotation of step 8). The ideal-clock slack of the same run is -334 ps, on a
K-best level's ``res_pi``.

All five tests pass, the three below on the netlist, and the qpsk and reset
benches also on the RTL (``gls_rtl_qpsk_4x2``, ``gls_rtl_reset_x``). Note
that the bench draws its seed from the simulator when ``+SEED`` is not
given, and the RTL runs get a different one (1876180677) from the netlist
runs (3615339177), so their stimulus differs. We ran ``qpsk_4x2`` and
``reduced`` on the RTL once more with ``+SEED=3615339177``, and both gave
the same cycle counts, events and figures as on the netlist.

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
       marker in the test's stall of 10 cycles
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
     - 14.9 GB
     - 4.7 minutes on eight threads (``SYNTH_THREADS=8``), 1,098 s of CPU,
       the machine otherwise idle
   * - ``make synth-top SYNTH_KEEP=bb_qr_op``
     - 5.1 GB
     - 7.9 minutes on two threads (``SYNTH_THREADS=2``), 870 s of CPU
   * - ``make synth-top``, flat
     - over 9.7 GB
     - did not finish
   * - ``make synth-unit-bb_qr_op_stepN``, one Givens step
     - 0.6 to 1.4 GB
     - 15 to 70 s
   * - ``make pnr-bb_qr_op_stepN``, one Givens step
     - 2.8 GB (step 13) to 6.2 GB (step 4)
     - 8 minutes on one core (step 13) to 23 minutes on two (step 4)
   * - ``make pnr-bb_qr_op_step12``, ``make pnr-bb_qr_op_last`` and ``make
       pnr-bb_qr_op_step11``, both-sign vectoring stages
     - 2.9, 3.1 and 3.2 GB
     - 4.8, 10.4 and 4.9 minutes on two cores (``NUM_CORES=2``), the first
       two side by side
   * - ``make equivalence-bb_qr_op_stepN``, one Givens step
     - 2.9 GB (step 13), 6.8 GB (step 10)
     - 2 minutes (step 13) to 17 minutes (step 4)
   * - ``make equivalence-bb_qr_op_step12``, ``make
       equivalence-bb_qr_op_last`` and ``make equivalence-bb_qr_op_step11``,
       both-sign vectoring stages
     - 3.2, 3.2 and 4.3 GB
     - 1.3, 1.1 and 4.3 minutes, the last held to two cores
   * - ``make pnr-bb_cordic_vec``, ``make equivalence-bb_cordic_vec``
     - 0.4 GB, 0.6 GB
     - 39 s, 14 s
   * - ``make pnr-bb_qr_scale``
     - 2.4 GB
     - 8 minutes on two cores
   * - ``make gls``, synthesis of ``bb_mimo_top_reduced``
     - 15.1 GB
     - 11 minutes on two threads (``SYNTH_THREADS=2``), 1,078 s of CPU
   * - ``make gls``, one netlist simulation alone
     - 6.8 to 7.7 GB, and 12.9 GB (``gls_qpsk_4x2``) and 13.6 GB
       (``gls_reduced``) with the simulator's build check running beside it
     - 42 s (``gls_qpsk_4x2``), 55 s (``gls_reduced``), 22 s
       (``gls_reset_x``) on two cores
   * - ``make gls``, one RTL simulation alone
     - 0.9 GB (``gls_rtl_qpsk_4x2``), 0.4 GB (``gls_rtl_reset_x``)
     - 8 s, 1 s
   * - ``make gls`` after the synthesis, five tests two at a time
     - 16.7 GB for the simulations running together
     - 142 s on two cores
