Butterbur-MIMO implementation
=============================

We implement the block on ASAP7 at 480 MHz. The whole block is about
fourteen million cells, because one K-best level alone synthesizes to about
812,000 and the two lanes hold eight levels each. No single synthesis or
layout run on our 24 GB machines takes that much, so synthesis runs unit by
unit with the top taking the K-best levels as black boxes, and layout runs
unit by unit, some units at the reduced size. The routed netlists are proved equal to
their RTL, and the netlist of the reduced build is simulated. None of these
targets is part of CI. ``tools/README.rst`` names the tool behind each step.

Constraints
-----------

Synthesis and layout share ``syn/bb_mimo_top.sdc``: one clock of 480 MHz
with 50 ps of uncertainty, and on every port a minimum delay of 50 ps and a
maximum of 600 ps. A unit
run alone sees these delays on its own ports. That is stricter than the
register-to-register paths that most units have inside the top.

The port delays count from a virtual clock that layout keeps aligned with
the arrival of the clock tree at the registers, because inside the top
every port of a unit faces registers of the same tree at the same corner.

Synthesis
---------

``make synth`` synthesizes every distinct unit alone at full size and the
top with the sixteen K-best levels as black boxes, at the ASAP7 slow corner
(RVT cells, fakeram macros). ``make synth-level`` synthesizes one K-best
level, which stands for all sixteen, and ``make synth-top`` the top alone.
``make synth-table`` prints the figures of the last runs.

The slack in the table is the synthesis estimate of the layout, which counts
wires, the clock tree and port buffers. Synthesis trades spare time for area,
so a met clock shows only a few picoseconds of slack whatever the logic
depth. The plain timing report of the same netlists, with ideal clocks and
no buffers, is negative in most large units (-277 ps in the top, on CORDIC
stages of the QR whose direction comes from the previous step's gain
correction, and -340 ps in the K-best level, on the a-priori cost of every
point). Layout has to buffer and resize these paths, and only a layout can
settle them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Cells
     - Registers
     - Area (um2)
     - Worst setup slack (ps)
   * - ``bb_mimo_top``, K-best levels as black boxes
     - ``make synth-top``
     - 934,484
     - 172,266
     - 452,954
     - 24
   * - ``bb_kbest_level``, one of sixteen
     - ``make synth-level``
     - 811,825
     - 92,530
     - 112,159
     - 16
   * - ``bb_qr``
     - ``make synth``, alone
     - 682,207
     - 114,025
     - 100,333
     - 14
   * - ``bb_qr_scale``
     - ``make synth``, alone
     - 67,961
     - 9,729
     - 9,442
     - 0
   * - ``bb_chan_mem``, 88 macros
     - ``make synth``, alone
     - 9,602
     - 3,698
     - 296,663
     - 697
   * - ``bb_rotation``
     - ``make synth``, alone
     - 63,785
     - 12,371
     - 9,604
     - 7
   * - ``bb_survivor_mem``, one lane
     - ``make synth``, alone
     - 48,310
     - 11,322
     - 13,020
     - 179
   * - ``bb_llr_unit``, one lane
     - ``make synth``, alone
     - 21,287
     - 2,971
     - 2,843
     - 126
   * - ``bb_output``
     - ``make synth``, alone
     - 10,146
     - 2,610
     - 3,702
     - 8
   * - ``bb_ingest``, with the input slices and the queue
     - ``make synth``, alone
     - 15,988
     - 4,419
     - 2,374
     - 4
   * - ``bb_desc_queue``
     - ``make synth``, alone
     - 3,912
     - 673
     - 607
     - 2
   * - ``bb_regs``
     - ``make synth``, alone
     - 3,248
     - 685
     - 495
     - 8
   * - ``bb_timebase``, release 1.0
     - ``make synth``, alone
     - 350
     - 64
     - 49
     - 28

Every row but those of the K-best level and the time base is from the RTL
of release 2.0, each unit run alone with the command of ``make synth``. The
K-best level's row is from release 3.0, in which R has 21 bits. The level
carries R with its list and builds the multiples of r and the update
coefficients from it, so it has 9,781 cells and 312 registers more than in
release 2.0 (802,044 cells, 18 ps to spare). The time base has not changed
since release 1.0.

The top with the K-best levels as black boxes first missed 480 MHz by
158 ps by the estimate, although every unit met the clock alone, because
its wires are longer. Its latest paths were the CORDIC stages of the QR,
where two iterations of 28-bit adds followed each other in one cycle, the
rotation's products behind the channel memory's output register, and the
column scaling's products behind the gain register. We rewrote these stages
as described under Sorted QR and Rotation in ``doc/design.rst``, with every
output bit and every latency unchanged, and the top now meets the clock with
24 ps to spare. Its latest path by the estimate is an antenna-pair sum of the
rotation.

In the K-best level the ``phase`` input feeds only two registers, which
hold the next cycle's phase for the enables and for the parent selection
(see ``doc/design.rst``). A level run alone sees ``phase`` 600 ps after the
clock edge, and in the top it comes from the register ``cycle_parity``, so
the path is short in both.

``make synth`` also lists every combinational path from an input port of the
top to an output port, and fails if it finds one or if the list is missing.
It finds none.

Not run in synthesis: the whole block in one run, which ran out of memory on
a 24 GB machine, hold timing and the fast corner.

Layout
------

``make pnr`` lays out every unit of ``pnr/units.txt`` on ASAP7 at 480 MHz
with the stock OpenROAD flow scripts (``$FLOW_HOME``), from one
``pnr/config.mk`` and the synthesis constraints. Each unit is synthesized at
the slow corner first. The flow optimizes at the slow corner (WC, 0.63 V,
100 C) and also repairs hold at the fast corner (BC, 0.77 V, 25 C). Hold is
repaired after the clock tree with a larger buffer budget than the flow's
default (``pnr/repair_hold.tcl``), because the clock uncertainty holds at
the fast corner too and the wide pipelines need several thousand hold
buffers.

The routed unit is then timed at both corners from the extracted parasitics
(``pnr/signoff.tcl``), each corner in a timing mode of its own with its own
port-clock latency. A single mode would give the virtual clock one latency,
from the first arrival of the tree at BC to the last at WC, and read the
ports worse than the top sees them. ``pnr/check_reports.py`` reads this
final timing and the router's DRC report. It fails on an unrouted net, a DRC
violation, a pin over its slew or capacitance limit, negative setup or hold
slack at either corner, or a missing report or figure. ``make equivalence``
proves every routed netlist equal to its RTL, with the memory macros
compared at their pins, and fails unless every unit passed.
``make pnr-UNIT`` and ``make equivalence-UNIT`` run one unit.

Units and sizes
~~~~~~~~~~~~~~~

One layout run takes about 40,000 cells here, so units under that size in
synthesis run whole. The others are handled as follows:

* The K-best level and the survivor memory run in the reduced configuration
  (K = 2, 10 cycles per level) through the wrappers in ``pnr/``, which set
  ``BB_CFG_REDUCED``. The level at K = 2 is past the size of one run
  since 4096-QAM (73,875 cells in synthesis, 102,913 after layout), but
  still runs whole.
* The channel memory runs whole with its 88 fakeram7_2048x39 macros, and
  also at 16 subcarriers with eight fakeram7_64x256 macros.
* The sorted QR (682,207 cells) is laid out by its submodules. The scaling
  front end (``bb_qr_scale``), the sort (``bb_qr_sort``) and the row
  assembly (``bb_qr_row``) run whole. The scaling front end synthesizes to
  67,961 cells, over the limit, and runs whole at 45% because it has neither
  submodules nor a width parameter. The row assembly has 1,614 ports, which
  do not fit around its core at 45% utilization, so it runs at 25%.
* Of the nine Givens steps of the QR (``bb_qr_op``) only the last fits one
  run. It is a phase step at column 3 with one vectoring unit, four rotation
  cells and three row delays (41,286 cells), and runs through
  ``pnr/bb_qr_op_last.sv``. Every other step holds eight to sixteen rotation
  cells and is over the limit (a trial synthesis of step 7 gave 45,098
  cells). The steps are built from the same two CORDIC modules, which have
  no parameters, so the rotation cell (``bb_cordic_rot``) and the vectoring
  unit (``bb_cordic_vec``) run on their own and stand for every step. The
  steps differ only in how rows reach the cells.
* The rotation (63,785 cells) is laid out by its submodules. Its four sorted
  streams are the same module, so ``bb_rotation_stream`` runs once, and
  ``bb_rotation_side`` carries the lane request beside them. ``bb_rotation``
  only wires these five instances.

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

The full channel memory has the deepest clock tree, so it is the one unit
laid out with a timing mode for each corner at every step
(``pnr/corner_modes.tcl``). Its hold is repaired once more on the extracted
routes, keeping 10 ps in hand (``pnr/repair_hold_routed.tcl``). That script
repairs slew and capacitance on the global routes first and then routes the
nets of the new, moved and resized cells again, because hold buffers on the
wires to the macro pins can otherwise exceed the slew limit at WC. Both
channel memories run with a placement density of 0.35 and the largest hold
budget that the repair accepts (100% of the instances), the full one at 50%
utilization and the reduced one at 40%.

Results
~~~~~~~

Every row is from the final timing with a mode for each corner, checked
against the slew and capacitance limits. WNS and TNS are the setup slack at
WC and the hold column is the worst hold slack at BC, all in ps. Hold at WC
and setup at BC are met in every unit too. Cells and area are those of the
routed unit with its clock, port and hold buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WNS / TNS at WC
     - Hold WNS at BC
     - DRC
     - Nets routed
     - Equivalence
     - Make target
   * - ``bb_timebase``, release 1.0
     - 501
     - 64
     - 280 / 0
     - 9.7
     - 0
     - 568 of 568
     - pass
     - ``pnr-bb_timebase``
   * - ``bb_regs``
     - 4,438
     - 598
     - 245 / 0
     - 8.6
     - 0
     - 4,653 of 4,653
     - pass
     - ``pnr-bb_regs``
   * - ``bb_desc_queue``
     - 5,169
     - 716
     - 221 / 0
     - 9.3
     - 0
     - 5,403 of 5,403
     - pass
     - ``pnr-bb_desc_queue``
   * - ``bb_ingest``, with the input slices
     - 28,999
     - 3,502
     - 267 / 0
     - 5.5
     - 0
     - 30,027 of 30,027
     - pass
     - ``pnr-bb_ingest``
   * - ``bb_output``, 8 fakeregfile_128x64
     - 20,512
     - 4,624
     - 160 / 0
     - 7.2
     - 0
     - 21,925 of 21,925
     - pass
     - ``pnr-bb_output``
   * - ``bb_rotation_stream``, one of four
     - 13,257
     - 1,864
     - 107 / 0
     - 6.4
     - 0
     - 16,119 of 16,119
     - pass
     - ``pnr-bb_rotation_stream``
   * - ``bb_rotation_side``
     - 38,186
     - 4,607
     - 862 / 0
     - 3.5
     - 0
     - 38,997 of 38,997
     - pass
     - ``pnr-bb_rotation_side``
   * - ``bb_llr_unit``, one lane
     - 28,403
     - 3,472
     - 233 / 0
     - 4.6
     - 0
     - 31,162 of 31,162
     - pass
     - ``pnr-bb_llr_unit``
   * - ``bb_chan_mem``, 88 fakeram7_2048x39
     - 48,657
     - 303,936
     - 434 / 0
     - 9.1
     - 0
     - 53,509 of 53,509
     - pass
     - ``pnr-bb_chan_mem``
   * - ``bb_chan_mem`` at 16 subcarriers, 8 fakeram7_64x256
     - 36,496
     - 16,286
     - 723 / 0
     - 3.5
     - 0
     - 39,700 of 39,700
     - pass
     - ``pnr-bb_chan_mem_reduced``
   * - ``bb_kbest_level`` at K = 2
     - 102,913
     - 12,830
     - 40 / 0
     - 2.8
     - 0
     - 108,363 of 108,363
     - pass
     - ``pnr-bb_kbest_level_reduced``
   * - ``bb_survivor_mem`` at K = 2, one lane
     - 13,521
     - 1,733
     - 862 / 0
     - 6.2
     - 0
     - 13,641 of 13,641
     - pass
     - ``pnr-bb_survivor_mem_reduced``
   * - ``bb_qr_scale``, at 45%
     - 89,804
     - 11,190
     - 200 / 0
     - 2.3
     - 0
     - 100,530 of 100,530
     - pass
     - ``pnr-bb_qr_scale``
   * - ``bb_qr_sort``
     - 10,385
     - 1,203
     - 479 / 0
     - 7.7
     - 0
     - 11,227 of 11,227
     - pass
     - ``pnr-bb_qr_sort``
   * - ``bb_qr_row``
     - 10,004
     - 1,020
     - 416 / 0
     - 7.0
     - 0
     - 10,812 of 10,812
     - pass
     - ``pnr-bb_qr_row``
   * - ``bb_qr_op``, last step of the QR
     - 68,096
     - 8,704
     - 92 / 0
     - 5.0
     - 0
     - 75,321 of 75,321
     - pass
     - ``pnr-bb_qr_op_last``
   * - ``bb_cordic_rot``, QR rotation cell
     - 5,334
     - 762
     - 129 / 0
     - 8.0
     - 0
     - 6,560 of 6,560
     - pass
     - ``pnr-bb_cordic_rot``
   * - ``bb_cordic_vec``, QR vectoring unit
     - 5,986
     - 802
     - 107 / 0
     - 8.9
     - 0
     - 7,362 of 7,362
     - pass
     - ``pnr-bb_cordic_vec``

Every unit but the time base ran on the RTL of release 2.0, with 4096-QAM and
the noise-scale exponent, and its routed netlist was proved equal to that
RTL. The rotation cell, the vectoring unit, the last Givens step, the scaling
front end and the rotation stream ran again after their stages were
shortened. The time base has not changed since its run on release 1.0. The K-best
level at K = 2 is now past 40,000 cells (102,913 after layout) and still
runs whole, and so does the scaling front end of the QR at 45% utilization.

Not run: the K-best level and the survivor memory at K = 16, the QR's Givens
steps other than the last, ``bb_qr`` as a whole, the wiring between the QR's
submodules and between the rotation's five instances, the lane, the engine
and the top. ``bb_qr``'s own logic is its input handshake, 17 cells with one
register, and is not laid out, because the flow has no abstracts of its
submodules to place them with. KLayout's DRC of the merged GDS with the
platform's deck and LVS were not run either. Every unit but the full channel
memory is laid out in one timing mode, so its repairs see the port paths
worse than the final timing does.

Gate-level simulation
---------------------

``make gls`` synthesizes ``bb_mimo_top_reduced`` (K = 2, window 2, eight
levels, 16 subcarriers) with the command of ``make synth`` at the ASAP7 slow
corner, and runs the netlist in the simulator with the PDK's cell models.
Every flop of the netlist starts at X, with no random start state, and the
cells have no timing. The testbench takes the netlist in place of the RTL
when ``BB_NETLIST`` names its top module.

On release 2.0, with the shortened stages of the QR and the rotation, the
reduced netlist has 1,548,302 cells and 274,203 registers, and meets 480 MHz
with 31 ps to spare by the synthesis estimate of the layout. All five tests
passed, the three below on the netlist and two of them on the RTL, and the
simulations took 82 s on a shared machine.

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
     - passes, 32 of 32 vectors, latency 102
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

The qpsk and reset benches also run on the RTL (``gls_rtl_qpsk_4x2``,
``gls_rtl_reset_x``) with the same results. TDATA and TUSER of the LLR
output are X after a reset from X until the first beat, while TVALID is low,
because the output buffer has no reset.

Not run: the full-size netlist, which needs the whole block in one synthesis
run, the routed netlist, the simulation with cell timing, and the other
top-level tests on the netlist.
