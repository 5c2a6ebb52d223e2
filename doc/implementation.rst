Butterbur-MIMO implementation
=============================

We implement the block on ASAP7 at 480 MHz. The whole block is about
sixteen million cells, because one K-best level alone synthesizes to about
812,000, the two lanes hold eight levels each, and the QR of eight rows is
about three million. No single synthesis or layout run on our 24 GB machines
takes that much, so synthesis runs unit by unit with the top taking the
K-best levels as black boxes, and layout runs unit by unit, some units at
the reduced size or by their submodules. The routed netlists are proved
equal to their RTL, and the netlist of the reduced build is simulated. None of these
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
``make synth-unit-NAME`` synthesizes one module alone, with its layout
wrapper from ``pnr/units.txt`` if it has one. ``make synth-table`` prints
the figures of the last runs.

The slack in the table is the synthesis estimate of the layout, which counts
wires, the clock tree and port buffers. Synthesis trades spare time for area,
so a met clock shows only a few picoseconds of slack whatever the logic
depth. The plain timing report of the same netlists, with ideal clocks and
no buffers, is negative in most large units (-421 ps in the top, on the
first CORDIC stage of a phase step of the QR behind the delay line of an
idle row, and -340 ps in the K-best level, on the a-priori cost of every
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
     - 3,273,663
     - 614,217
     - 987,278
     - -34
   * - ``bb_kbest_level``, one of sixteen
     - ``make synth-level``
     - 811,825
     - 92,530
     - 112,159
     - 16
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

Every row is from the RTL of release 3.0 with eight receive antennas. The
whole QR (``bb_qr``) was not synthesized alone for release 3.0. The top
holds it, so the top's figures include it, and its parts are in the table. Of its 16
Givens steps only the last is a unit of its own (``pnr/bb_qr_op_last.sv``),
and the steps are described under Units and sizes below.

The top with the K-best levels as black boxes misses 480 MHz by 34 ps by the
estimate, although every unit meets the clock alone. Its latest path starts
at ``out_list`` of the eighth K-best level and ends in ``key_q`` of the LLR
unit, through the 20-bit saturating sum of the two costs, which synthesis
built as a ripple of 19 full adders. The level is a black box without a
timing model, so synthesis takes its outputs to arrive 0.4 of the period
after the edge (about 830 ps). In the RTL ``out_list`` comes straight from
the output register of the last merge stage, so the real start of this path
is one clock-to-output delay after the edge. The LLR unit alone, whose
inputs are due 600 ps after the edge, meets the clock with 126 ps. The
estimate is therefore pessimistic on this path, but the miss stands until a
run with a timing model of the level, or the whole block, shows otherwise.

In the K-best level the ``phase`` input feeds only two registers, which
hold the next cycle's phase for the enables and for the parent selection
(see ``doc/design.rst``). A level run alone sees ``phase`` 600 ps after the
clock edge, and in the top it comes from the register ``cycle_parity``, so
the path is short in both.

``make synth`` also lists every combinational path from an input port of the
top to an output port, and fails if it finds one or if the list is missing.
It finds none (``make synth-ports``).

Not run in synthesis: the whole block in one run, which ran out of memory on
a 24 GB machine, ``bb_qr`` alone, hold timing and the fast corner.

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
  since 4096-QAM (76,308 cells in synthesis, 108,713 after layout), but
  still runs whole.
* The channel memory runs whole with its 144 fakeram7_2048x39 macros, and
  also at 16 subcarriers with twelve fakeram7_64x256 macros.
* The sorted QR is laid out by its submodules. With eight rows it is about
  three million cells, against 682,207 with four. The scaling front end
  (``bb_qr_scale``), the sort (``bb_qr_sort``) and the row assembly
  (``bb_qr_row``) run whole. The scaling front end synthesizes to 134,221
  cells, over three times the size of one run, and runs whole at 45% because
  it has neither submodules nor a width parameter. With eight rows the sort
  has 4,217 pins and the row assembly 4,130, and either needs a die
  perimeter of about 400 um for them. The sort therefore runs at 15%
  utilization and the row assembly at 10%.
* The Givens schedule of eight rows has 16 steps (``bb_qr_op``), and the last
  is the smallest. It rotates the pair (3, 7) at column 3 and carries the
  other six rows through delay lines (118,632 cells), and runs through
  ``pnr/bb_qr_op_last.sv``. The others are far past one run. Trial
  syntheses through wrappers that are not kept gave 295,079 cells for step 0,
  the phase step on eight rows, and 270,790 for step 1, with four pairs. The
  steps are built from the same two CORDIC modules, which have no
  parameters, so the rotation cell (``bb_cordic_rot``) and the vectoring unit
  (``bb_cordic_vec``) run on their own and stand for every step. The steps
  differ only in how rows reach the cells.
* The rotation (112,562 cells) is laid out by its submodules. Its four sorted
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

The last Givens step of the QR keeps 10 ps of hold in hand in both hold
repairs, with the full buffer budget (``pnr/bb_qr_op_last.mk``). Without the
margin its detailed routes took back up to 3 ps of the hold that the repair
on global routes had left, on ten ends of the idle rows' delay lines.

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
   * - ``bb_timebase``
     - 501
     - 64
     - 280 / 0
     - 9.7
     - 0
     - 568 of 568
     - pass
     - ``pnr-bb_timebase``
   * - ``bb_regs``
     - 4,475
     - 600
     - 246 / 0
     - 8.3
     - 0
     - 4,690 of 4,690
     - pass
     - ``pnr-bb_regs``
   * - ``bb_desc_queue``
     - 5,233
     - 725
     - 221 / 0
     - 11.2
     - 0
     - 5,471 of 5,471
     - pass
     - ``pnr-bb_desc_queue``
   * - ``bb_ingest``, with the input slices
     - 38,572
     - 4,676
     - 248 / 0
     - 5.0
     - 0
     - 39,732 of 39,732
     - pass
     - ``pnr-bb_ingest``
   * - ``bb_output``, 8 fakeregfile_128x64
     - 19,075
     - 4,546
     - 90 / 0
     - 3.0
     - 0
     - 20,484 of 20,484
     - pass
     - ``pnr-bb_output``
   * - ``bb_rotation_stream``, one of four
     - 27,535
     - 3,829
     - 86 / 0
     - 8.0
     - 0
     - 33,578 of 33,578
     - pass
     - ``pnr-bb_rotation_stream``
   * - ``bb_rotation_side``
     - 48,422
     - 5,956
     - 867 / 0
     - 3.4
     - 0
     - 49,249 of 49,249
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
   * - ``bb_chan_mem``, 144 fakeram7_2048x39
     - 82,741
     - 498,054
     - 132 / 0
     - 2.5
     - 0
     - 90,305 of 90,305
     - pass
     - ``pnr-bb_chan_mem``
   * - ``bb_chan_mem`` at 16 subcarriers, 12 fakeram7_64x256
     - 54,197
     - 24,658
     - 718 / 0
     - 0.6
     - 0
     - 59,109 of 59,109
     - pass
     - ``pnr-bb_chan_mem_reduced``
   * - ``bb_kbest_level`` at K = 2
     - 108,713
     - 13,451
     - 96 / 0
     - 5.6
     - 0
     - 114,158 of 114,158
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
     - 181,918
     - 22,470
     - 146 / 0
     - 5.2
     - 0
     - 203,075 of 203,075
     - pass
     - ``pnr-bb_qr_scale``
   * - ``bb_qr_sort``, at 15%
     - 24,107
     - 2,627
     - 348 / 0
     - 6.8
     - 0
     - 25,597 of 25,597
     - pass
     - ``pnr-bb_qr_sort``
   * - ``bb_qr_row``, at 10%
     - 17,422
     - 1,781
     - 392 / 0
     - 6.1
     - 0
     - 18,598 of 18,598
     - pass
     - ``pnr-bb_qr_row``
   * - ``bb_qr_op``, last step of the QR, the pair (3, 7)
     - 224,750
     - 28,323
     - 105 / 0
     - 7.1
     - 0
     - 241,651 of 241,651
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

Every row is from the RTL of release 3.0 with eight receive antennas, and
every routed netlist was proved equal to that RTL. The time base, the
survivor memory, the LLR unit, the rotation cell and the vectoring unit gave
the same figures as in their earlier layouts.

The QR units grow most in layout, and nearly all of the growth is hold
buffers. The last Givens step goes from 118,632 cells in synthesis to
224,750, because the delay lines of its six idle rows feed one register from
the next with no logic between, and the 50 ps of clock uncertainty holds at
BC too. The scaling front end (134,221 cells in synthesis, 181,918 after
layout) runs whole, at more than four times the size of one run, in about a
quarter of an hour on one core.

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

On release 3.0, with eight receive antennas, the reduced netlist has
3,852,033 cells and 709,089 registers, and meets 480 MHz with 23 ps to spare
by the synthesis estimate of the layout. Its growth over release 2.0
(1,548,302 cells) is nearly all in the QR of eight rows, which the reduced
build keeps at full size. All five tests pass, the three below on the
netlist and two of them on the RTL. The netlist simulations took 95 s
(``gls_qpsk_4x2``), 72 s (``gls_reduced``) and 15 s (``gls_reset_x``) on a
shared machine.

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

The qpsk and reset benches also run on the RTL (``gls_rtl_qpsk_4x2``,
``gls_rtl_reset_x``) with the same results. TDATA and TUSER of the LLR
output are X after a reset from X until the first beat, while TVALID is low,
because the output buffer has no reset.

Not run: the full-size netlist, which needs the whole block in one synthesis
run, the routed netlist, the simulation with cell timing, and the other
top-level tests on the netlist.
