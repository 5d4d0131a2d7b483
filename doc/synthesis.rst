Synthesis
=========

Three blocks are synthesized for ASAP7 at the slow corner with a 3,000 ps
clock: one coder lane (``lmj_lane``) on its own, the lifting unit
(``lmj_lift`` with each step, and ``lmj_lift_scale``) on its own, and the
whole engine (``lmj_engine``). Both runs read the RVT standard cells at the SS corner and
the Liberty views of the memory macros, and write a flat netlist. The tools
that run each step are listed in ``tools/README.rst``.

Targets
-------

The targets are defined in ``syn/synth.mk``. Results are written to
``$(BUILD)/synth/lane/`` and ``$(BUILD)/synth/engine/``.

============== ============== ======================================== =================
Target         Top            File lists                               Constraints
============== ============== ======================================== =================
``synth-lane`` ``lmj_lane``   ``rtl/common/common.f``,                 ``syn/lane.sdc``
                              ``rtl/lane/lane.f``
``synth-lift`` ``lmj_lift``,  ``rtl/common/common.f``,                 ``syn/unit.sdc``
               ``lmj_lift_     ``rtl/dwt/dwt.f``
               scale``
``synth``      ``lmj_engine`` ``rtl/lmj_engine.f``                     ``syn/unit.sdc``
============== ============== ======================================== =================

A target fails when the run fails, when its log gives no slack, when the
estimated worst slack is negative, or when the coder's interval register
(``range_q``) has negative slack from itself to itself on the netlist. It
prints the cell and register counts, the area, the slack and the latest path.

Constraints
-----------

Both constraint files put the design on one clock, ``core_clk`` on
``clk_i``, with a period of 3,000 ps. Every data input and output carries a
delay of a fifth of the period, which leaves room for the neighbouring units
and the wires to them in the engine. The reset input is a false path,
because it is not buffered before placement and its recovery timing is
checked in the layout.

The slack that decides pass or fail is the synthesis estimate of the layout,
which includes wires, a clock tree and port buffers and counts wide nets as
buffered. The interval loop of ``lmj_ac_coder`` is timed separately on the
netlist as written, with an ideal clock and unbuffered nets, because it is the
only loop of the coder that must close in one clock.

Results
-------

============================================ ================================ ================
Figure                                       Result                           Target
============================================ ================================ ================
lane cells, registers                        42,261 and 11,606                ``make synth-lane``
lane area, macros included                   145,578.4 um²                    ``make synth-lane``
lane worst slack, estimate                   +100 ps                          ``make synth-lane``
lane interval loop, netlist as written       +635.7 ps                        ``make synth-lane``
lifting step 0, step 1 and scaling, estimate +16, +20 and +1 ps               ``make synth-lift``
engine cells, registers                      455,106 and 122,930              ``make synth``
engine area, macros included                 1,515,034.6 um²                  ``make synth``
engine macros                                578, holding 34,527,104 bits     ``make synth``
engine worst slack, estimate                 +50 ps                           ``make synth``
engine interval loop of the four lanes       +599.3 ps                        ``make synth``
============================================ ================================ ================

The lane figures were taken before the sequencer's queues were packed two
entries a word and have not been taken again.

The engine meets the clock in the estimate. Its latest path runs in the
first lifting step of the level 1 along-track datapath. The CRC state loop
of the packetizer, which missed the clock by 95 ps before the CRC unit's word
step was written as parity trees, has 1,355.9 ps to spare on the netlist as
written. The estimate is sensitive to small changes far from its latest
path. Runs of the same engine with small changes of the along-track
datapath and the lifting unit put the latest path in the first or second
lifting step of an along-track stage instead, missed by 8 to 65 ps, although
the same paths have 5 to 400 ps to spare on the netlist as written. A run
whose CRC unit chose between its two state shares with a multiplexer rather
than with gates put it in step 0 of the level 1 spectral lifting unit,
missed by 61 ps, with 73.5 ps to spare on the netlist as written. The
latest path of the lane starts the 64-bit distortion difference of a slope
comparison in ``lmj_pass_slope``. On the netlist as written, with ideal
clocks and unbuffered nets, that path of the lane misses by 348 ps and the
scaling unit by 52 ps, and steps 0 and 1 of the lifting unit meet it by 60.9
and 24.3 ps. These are not
the figures that decide the targets, and no layout has been run to show
which view holds.

The engine's macros are counted by unit in ``$(BUILD)/synth/*/units.txt``
(flip-flops, macros and macro bits by instance). ``make synth`` also sums them
in ``$(BUILD)/synth/engine/budget.txt`` for the along-track stages, the four
lanes and all other units, beside the specification's SRAM budget, and prints
both tables.

============= ======= ========= ==========
Group         Macros  Mbit      Budget
============= ======= ========= ==========
along-track   307     24.5      28.4
lanes         168     8.7       7.7
other units   103     1.3       0.5
total         578     34.5      37
============= ======= ========= ==========

The along-track stores keep eight 21-bit values a word at levels 1 and 2 and
four at level 3 (``doc/dwt_along.rst``), and the sequencer's queues and list
of significant pixels two entries a word (``doc/sequencer.rst``). The lanes
stay above their line of the budget because the leaf stores fill 75% of their
macro bits and the octree stores 67%, and the other units because their small
RAMs are not in the budget table and the ingest FIFO fills 58%.

Layout
------

The engine is far too large to lay out whole, so it is laid out unit by
unit. Each unit is synthesized on its own from its RTL and constraints, and
the netlist is placed and routed on ASAP7 by the stock OpenROAD flow scripts
with one configuration, ``pnr/config.mk``, and one constraint file,
``pnr/constraints.sdc``, both shared by all units. The unit is chosen by the
make variable ``PNR_TOP``. The flow's steps are sized for the slow corner
(WC) and every timing figure is read at both the slow and the fast corner
(BC), from parasitics extracted off the routed layout.

================ ===================== ========================================= ===========
Unit             Top                   File lists                                Utilization
================ ===================== ========================================= ===========
``ingest``       ``lmj_ingest``        ``rtl/common/common.f``,                  40%
                                       ``rtl/ingest/ingest.f``
``cube_loader``  ``lmj_cube_loader``   ``rtl/common/common.f``,                  40%
                                       ``rtl/cube/cube.f``
``cube_writer``  ``lmj_cube_writer``   ``rtl/common/common.f``,                  40%
                                       ``rtl/cube/cube.f``
``lpddr_port``   ``lmj_lpddr_port``    ``rtl/common/common.f``,                  15%
                                       ``rtl/cube/cube.f``
``rate_alloc``   ``lmj_rate_alloc``    ``rtl/common/common.f``,                  40%
                                       ``rtl/ctrl/ctrl.f``
``dwt_*3``       ``lmj_dwt_spectral``, ``rtl/common/common.f``,                  40%
                 ``lmj_dwt_cross``,    ``rtl/dwt/dwt.f``, with ``Level=3``
                 ``lmj_dwt_along``
================ ===================== ========================================= ===========

The LPDDR port has few cells and 2,098 ports, which need the longer die edge
of a lower utilization. The memory macros and their views are those of
``syn/asap7_macros.mk``, with a halo of 2 um.

The register-file macros of the cube loader, the cube writer and the rate
allocator carry over a hundred pins on one long edge, next to the ends of the
macro's power rails. ``pnr/macro_place.tcl`` places them in rows, each with
its pin edge facing a 16 um channel of its own and its back the halo away from
the next channel. It also moves each macro by less than a track, so that the
pins lie on the M4 tracks and halfway between the M5 tracks. The cube
loader's layouts on the way to this placement are listed below.

========================================================== ================
Placement of the cube loader's six macros                   Rule violations
========================================================== ================
flow's macro placer, pins half a track off M4               319
pairs of pin edges sharing a 12 um channel                  125
own 16 um channel, pins on the M4 and the M5 tracks         over 400
own 16 um channel, pins on M4 tracks, between M5 tracks     0
========================================================== ================

Constraints
~~~~~~~~~~~

The unit's synthesis and its layout read the same constraints. The clock
``core_clk`` on ``clk_i`` has a period of 3,000 ps.

================== ================ ===============
Ports              Maximum delay    Minimum delay
================== ================ ===============
inputs, reset too  600 ps           0 ps
outputs            600 ps           0 ps
================== ================ ===============

The minimum delays of zero take the neighbouring unit's register as
launching at the clock's ideal edge, with no clock-to-output time and none of
its own clock tree, which is stricter than any neighbour in the engine. Hold
at the inputs, the reset's removal included, then costs buffers: the
ingest unit's layout inserted 2,350 hold buffers. The reset reaches every flip-flop of a unit and is not buffered
until placement, so until then it is a false path and only data pins are
timed. The placement's design repair builds the reset's buffer tree, and
``pnr/time_reset.tcl`` takes the false path back before the clock tree is
built, so the clock tree's repair, the routing and the final figures time
the reset's recovery and removal at every flip-flop.

Results are written to ``$(BUILD)/pnr/UNIT/``: the unit's netlist and the
synthesis stages in ``synth/``, the flow's results, logs and reports in
``flow/``, and the equivalence job in ``equiv/``.

Sign-off figures
~~~~~~~~~~~~~~~~

At the end of the flow ``pnr/signoff_report.tcl`` runs the router's rule
check on the finished layout and writes ``signoff.rpt`` beside the flow's
reports. It counts standard cells (without fillers and taps), macros, signal
nets of two or more pins and those of them that have wires, and gives the
worst and total negative setup and hold slack at each corner.
``pnr/check_reports.sh`` reads that file and the rule-check report, prints
the figures and fails when a figure is missing, a line is not understood, a
net is unrouted, a rule is violated or a slack at either corner is negative.
``make pnr`` lays out and checks every unit of ``PNR_UNITS``, and
``make pnr-UNIT`` one of them.

Equivalence
~~~~~~~~~~~

``make equiv`` (or ``make equiv-UNIT``) proves the routed netlist of each unit
equal to its RTL. The reference is written from the unit's file lists with
the macros as boxes, which are compared at their pins, and the inner stages
of the unit's synthesis guide the search. The check compares from any
power-up state of the netlist, with no reset assumed, and an unknown value of
the RTL must be matched whatever it holds. Only a proof passes, and a run
that ends without an answer fails. The check is given 1,800 s
(``EQUIV_WALL_S``).

Layout results
~~~~~~~~~~~~~~

The figures below were printed by ``pnr/check_reports.sh`` for each unit laid
out with ``make pnr-UNIT`` and ``NUM_CORES=3``. Slacks are the worst at each
corner in ps, and every total negative slack that is listed was 0. Cells
exclude fillers and taps. The equivalence column gives the exit status of
``make equiv-UNIT`` on the same routed netlist.

================= ======= ====== =============== === ============== ============== ===========
Unit              Cells   Macros Routed nets     DRC WC setup, hold BC setup, hold Equivalence
================= ======= ====== =============== === ============== ============== ===========
``ingest``        6,882   8      7,232/7,232     0   +536.1, +62.7  +1288.6, +21.7 0
``lpddr_port``    7,309   0      8,530/8,530     0   +1494.0, +72.9 +1650.6, +23.4 0
``dwt_spectral3`` 16,289  19     17,605/17,605   0   +378.7, +54.4  +1376.0, +14.3 0
``dwt_cross3``    5,850   0      6,539/6,539     0   +451.3, +62.0  +1389.2, +26.6 0
``dwt_along3``    18,378  24     19,701/19,701   0   +489.9, +46.8  +1346.8, +23.0 0
``cube_loader``   20,548  6      21,519/21,519   0   +1133.2, +67.1 +1763.4, +19.9 0
``cube_writer``   101,829 24     102,947/102,947 0   +1029.8, +55.6 +1735.7, +16.5 0
``rate_alloc``    16,506  12     17,973/17,973   0   +754.8, +65.5  +1633.1, +26.4 0
================= ======= ====== =============== === ============== ============== ===========

The figures of the cube loader, the cube writer and the rate allocator come
from the placement of ``pnr/macro_place.tcl`` with the pins between the M5
tracks, run from a copy of the tree whose script differed from this one in
its comments only. Before that placement the cube writer's router had come
down to 1,447 violations when it was stopped.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gates`` runs the engine netlist of ``make synth`` (with the same
``BUILD``) in the four-state simulator with the kit's cell models, their
timing left out, and the project's own macro models. The testbench
``dv/gates/tb_gates_reset.sv`` holds every input port idle and first runs four
clocks without a reset, in which at least one control output must be
unknown, so that the check is known to start from unknown values. It then
holds the reset for 16 clocks and checks at the last clock of the reset and
at each of the next 200 clocks that every valid, ready and interrupt output
is known: the sensor's ``tready``, the APB ``pready``, the five valid and
ready outputs of each AXI master and ``irq_o``.

``make gates-top`` runs a top-level test (``GATES_TOP_TEST``,
``main16_lossless`` by default) of ``dv/top`` on the same netlist. The
testbench's memory error tests flip bits through the RTL's hierarchy, which
the netlist does not have, so a copy of the testbench in the build folder
leaves those flips out, and only tests without memory errors can run this
way. The copy prints the clock count every ``GATES_PROGRESS`` clocks and the
log gives the wall time of each line.

Gate-level results
~~~~~~~~~~~~~~~~~~

On the engine netlist of ``make synth`` (432,238 cells) ``make gates`` printed
``2614 passed, 0 failed``: at least one control output was unknown before the
first reset, and all 13 were known at the end of the reset and at each of
the 200 clocks after it. ``make gates-top`` with ``main16_lossless`` could
not be run to its end. It was stopped after 200,000 clocks, with
59,067 of the job's 524,288 samples taken and no error printed, at an
average of 39 clocks per second on a shared machine. The samples alone would
need about 1.8 million clocks, over 12 hours at that rate.
