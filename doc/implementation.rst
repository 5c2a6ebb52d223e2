Butterbur-MIMO implementation
=============================

We implement the block on ASAP7 at 480 MHz. The whole block is about
sixteen million cells, because one K-best level alone synthesizes to about
812,000, the two lanes hold eight levels each, and the QR of eight rows is
about three million. No single synthesis or layout run on our 24 GB machines
takes that much. Synthesis therefore runs unit by unit, with the top taking
the K-best levels as black boxes, and layout runs unit by unit, some units
at the reduced size or by their submodules. The routed netlists are proved
equal to their RTL, and the netlist of the reduced build is simulated.

None of these targets is part of CI, and ``tools/README.rst`` names the tool
behind each step. Every figure below is from the RTL of release 3.0 with
eight receive antennas.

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
in the top, -309 ps in the whole QR and -161 ps in the K-best level). Layout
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
     - 3,403,288
     - 656,670
     - 1,002,335
     - -109
   * - ``bb_qr``, the whole QR
     - ``make synth-unit-bb_qr``
     - 2,981,293
     - 543,270
     - 444,381
     - 28
   * - ``bb_kbest_level``, one of sixteen
     - ``make synth-level``
     - 809,118
     - 92,550
     - 112,007
     - 39
   * - ``bb_qr_scale``
     - ``make synth-unit-bb_qr_scale``
     - 134,221
     - 19,005
     - 18,568
     - 3
   * - ``bb_qr_op``, last step, the pair (3, 7)
     - ``make synth-unit-bb_qr_op_last``
     - 118,632
     - 35,069
     - 18,393
     - 9
   * - ``bb_qr_sort``
     - ``make synth-unit-bb_qr_sort``
     - 11,889
     - 2,647
     - 1,589
     - 114
   * - ``bb_qr_row``
     - ``make synth-unit-bb_qr_row``
     - 7,992
     - 1,398
     - 965
     - 188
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

Not run in synthesis: the whole block in one run, which ran out of memory
on a 24 GB machine, the flat top with the level's timing model (below), hold
timing and the fast corner.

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
attempts. With each Givens step of the QR built once (``make synth-top
SYNTH_KEEP=bb_qr_op``), the top misses 480 MHz by 109 ps by the estimate, on
a CORDIC vectoring stage of step 13
(``g_step[13].u_op/g_row[5].g_givens.u_vec``, ``state_q[3]`` to
``state_q[4]``). This is the better of the two builds tried, because the
rotation cell built once instead (``SYNTH_KEEP=bb_cordic_rot``) missed by
124 ps. A module built apart is optimized for its own estimate but timed
with the wires of the whole design. We take this to be the cause, because
the QR alone meets the clock and so does every Givens step after layout.
The miss stands until a flat run shows otherwise.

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
  whole at 45% utilization. With eight rows the sort has 4,217 pins and the row
  assembly 4,130, and either needs a die perimeter of about 400 um for them.
  The sort therefore runs at 15% utilization and the row assembly at 10%.
* The Givens schedule of eight rows has 16 steps (``bb_qr_op``), of 118,000
  to 295,000 cells each in synthesis. Every step is laid out whole through a
  wrapper that sets its index (``pnr/bb_qr_op_stepN.sv``, and
  ``pnr/bb_qr_op_last.sv`` for step 15). The steps are built from the same
  two CORDIC modules, which have no parameters, and the rotation cell
  (``bb_cordic_rot``) and the vectoring unit (``bb_cordic_vec``) also run on
  their own.
* The rotation is laid out by its submodules. Its four sorted streams are
  the same module, so ``bb_rotation_stream`` runs once, and
  ``bb_rotation_side`` carries the lane request beside them.
  ``bb_rotation`` only wires these five instances.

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

The last Givens step of the QR keeps 10 ps of hold in hand in both hold
repairs, with the full buffer budget (``pnr/bb_qr_op_last.mk``). Without the
margin its detailed routes took back up to 3 ps of the hold that the repair
on global routes had left, on ten ends of the idle rows' delay lines. The
other steps include the same settings. They were never laid out without
them, so whether they need them is not known.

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
     - 181,918
     - 22,470
     - 146 / 0
     - 5.2
     - ``pnr-bb_qr_scale``
   * - ``bb_qr_sort``, at 15%
     - 24,107
     - 2,627
     - 348 / 0
     - 6.8
     - ``pnr-bb_qr_sort``
   * - ``bb_qr_row``, at 10%
     - 17,422
     - 1,781
     - 392 / 0
     - 6.1
     - ``pnr-bb_qr_row``
   * - ``bb_qr_op``, step 0 of the QR, phase step on eight rows
     - 353,878
     - 47,198
     - 49.6 / 0
     - 7.8
     - ``pnr-bb_qr_op_step0``
   * - ``bb_qr_op``, step 1 of the QR, the pairs (0,1), (2,3), (4,5), (6,7)
     - 324,787
     - 43,480
     - 66.9 / 0
     - 8.5
     - ``pnr-bb_qr_op_step1``
   * - ``bb_qr_op``, step 2 of the QR, the pairs (0,2), (4,6)
     - 256,002
     - 33,082
     - 64.1 / 0
     - 8.6
     - ``pnr-bb_qr_op_step2``
   * - ``bb_qr_op``, step 3 of the QR, the pair (0,4)
     - 224,540
     - 28,471
     - 43.6 / 0
     - 8.6
     - ``pnr-bb_qr_op_step3``
   * - ``bb_qr_op``, step 4 of the QR, phase step on rows 1 to 7
     - 336,506
     - 44,369
     - 74.0 / 0
     - 7.7
     - ``pnr-bb_qr_op_step4``
   * - ``bb_qr_op``, step 5 of the QR, the pairs (1,2), (3,4), (5,6)
     - 306,573
     - 40,505
     - 61.4 / 0
     - 7.9
     - ``pnr-bb_qr_op_step5``
   * - ``bb_qr_op``, step 6 of the QR, the pairs (1,3), (5,7)
     - 245,474
     - 31,554
     - 79.3 / 0
     - 8.3
     - ``pnr-bb_qr_op_step6``
   * - ``bb_qr_op``, step 7 of the QR, the pair (1,5)
     - 223,397
     - 28,062
     - 65.3 / 0
     - 7.5
     - ``pnr-bb_qr_op_step7``
   * - ``bb_qr_op``, step 8 of the QR, phase step of column 2 on six rows
     - 307,088
     - 40,549
     - 62.3 / 0
     - 6.3
     - ``pnr-bb_qr_op_step8``
   * - ``bb_qr_op``, step 9 of the QR, the pairs (2,3), (4,5), (6,7)
     - 289,328
     - 38,152
     - 55.3 / 0
     - 8.0
     - ``pnr-bb_qr_op_step9``
   * - ``bb_qr_op``, step 10 of the QR, the pair (2,4)
     - 225,242
     - 28,626
     - 82.0 / 0
     - 7.4
     - ``pnr-bb_qr_op_step10``
   * - ``bb_qr_op``, step 11 of the QR, the pair (2,6)
     - 222,882
     - 28,641
     - 70.3 / 0
     - 8.6
     - ``pnr-bb_qr_op_step11``
   * - ``bb_qr_op``, step 12 of the QR, phase step on rows 3 to 7
     - 284,710
     - 36,850
     - 76.9 / 0
     - 7.4
     - ``pnr-bb_qr_op_step12``
   * - ``bb_qr_op``, step 13 of the QR, the pairs (3,4), (5,6)
     - 264,992
     - 34,488
     - 68.8 / 0
     - 8.6
     - ``pnr-bb_qr_op_step13``
   * - ``bb_qr_op``, step 14 of the QR, the pair (3,5)
     - 223,301
     - 28,336
     - 120.1 / 0
     - 7.5
     - ``pnr-bb_qr_op_step14``
   * - ``bb_qr_op``, last step of the QR, the pair (3, 7)
     - 224,750
     - 28,323
     - 105 / 0
     - 7.1
     - ``pnr-bb_qr_op_last``
   * - ``bb_cordic_rot``, QR rotation cell
     - 5,334
     - 762
     - 129 / 0
     - 8.0
     - ``pnr-bb_cordic_rot``
   * - ``bb_cordic_vec``, QR vectoring unit
     - 5,986
     - 802
     - 107 / 0
     - 8.9
     - ``pnr-bb_cordic_vec``

The QR units grow most in layout, and nearly all of the growth is hold
buffers. The last Givens step nearly doubles from synthesis (118,632 cells),
because the delay lines of its six idle rows feed one register from the
next with no logic between, and the 50 ps of clock uncertainty holds at BC
too.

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

The reduced netlist has 3,855,068 cells and 710,811 registers, most of them
in the QR of eight rows, which the reduced build keeps at full size. It
meets 480 MHz with 5 ps to spare by the synthesis estimate of the layout.
All five tests pass, the three below on the netlist, and the qpsk and reset
benches also on the RTL (``gls_rtl_qpsk_4x2``, ``gls_rtl_reset_x``) with the
same results.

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
     - passes, 32 of 32 vectors, latency 104 to 106
   * - ``gls_reduced``
     - ``top_reduced`` on the netlist
     - passes
   * - ``gls_reset_x``
     - reset from X with every input unknown until reset is released, then
       idle inputs and two APB reads. In reset, TREADY, PREADY, TVALID and
       IRQ must be low. From the first cycle after reset every control
       output (TREADYs, PREADY, PSLVERR, IRQ, TVALID, TLAST) and PRDATA must
       be 0 or 1, and TDATA and TUSER of the LLR output whenever TVALID is
       high
     - passes

TDATA and TUSER of the LLR output are X after a reset from X until the first
beat, while TVALID is low, because the output buffer has no reset.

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
     - 8.1 GB
     - not recorded
   * - ``make synth-top SYNTH_KEEP=bb_qr_op``
     - 2.8 GB
     - 518 s of CPU
   * - ``make synth-top``, flat
     - over 9.7 GB
     - did not finish
   * - ``make pnr-bb_qr_op_stepN``, one Givens step
     - not recorded
     - 3 to 15 minutes on two cores
   * - ``make pnr-bb_qr_scale``
     - not recorded
     - about 15 minutes on one core
   * - ``make gls``, netlist simulations
     - not recorded
     - 42 s (``gls_qpsk_4x2``), 44 s (``gls_reduced``), 12 s
       (``gls_reset_x``), after the synthesis
