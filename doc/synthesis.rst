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

The figures below are of this tree's RTL, each from the make target named
with it.

============================================ ================================ ===================
Figure                                       Result                           Target
============================================ ================================ ===================
lane cells, registers                        44,301 and 11,986                ``make synth-lane``
lane area, macros included                   98,255.3 um²                     ``make synth-lane``
lane worst slack, estimate                   +4 ps                            ``make synth-lane``
lane latest path, netlist as written         +410.3 ps                        ``make synth-lane``
lane interval loop, netlist as written       +637.1 ps                        ``make synth-lane``
lifting step 0, step 1 and scaling, estimate +16, +20 and +1 ps               ``make synth-lift``
the same, netlist as written                 +60.9, +24.3 and -52.0 ps        ``make synth-lift``
engine cells, registers                      461,677 and 120,794              ``make synth``
engine area, macros included                 1,524,727.0 um²                  ``make synth``
engine macros                                588, holding 34.8 Mbit           ``make synth``
engine worst slack, estimate                 +7 ps                            ``make synth``
engine latest path, netlist as written       -585.6 ps                        ``make synth``
engine interval loop of the four lanes       +716.8 ps                        ``make synth``
============================================ ================================ ===================

The lane's latest path in the estimate runs from the read-valid register of
an octree store in ``u_store`` to the fill response output (``fill_rsp_o``).
The engine's latest path as written runs in the level-3 cross-track stage,
from a held lane register through a net of fanout 51 and a ripple carry
chain to the high-band register of its lifting step (``lane_q`` to
``u_lift.high_q``). With an ideal clock and unbuffered nets it misses the
clock by 585.6 ps, and the scaling unit alone misses by 52.0 ps the same
way. These figures do not decide the targets. The layouts of the cross-track
stages and of every other transform stage, which buffer such nets, meet the
clock at both corners (Layout results, below). The latest path of the
estimate moves with small changes of the RTL far from it, between the
lifting steps of the spectral, cross-track and along-track stages.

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
other units   113     1.5       0.5
total         588     34.8      37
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

================== ====================== ========================================= ===========
Unit               Top                    File lists                                Utilization
================== ====================== ========================================= ===========
``ingest``         ``lmj_ingest``         ``rtl/common/common.f``,                  40%
                                          ``rtl/ingest/ingest.f``
``lpddr_port``     ``lmj_lpddr_port``     ``rtl/common/common.f``,                  15%
                                          ``rtl/cube/cube.f``
``cube_loader``    ``lmj_cube_loader``    ``rtl/common/common.f``,                  40%
                                          ``rtl/cube/cube.f``
``cube_writer``    ``lmj_cube_writer``    ``rtl/common/common.f``,                  35%
                                          ``rtl/cube/cube.f``
``rate_alloc``     ``lmj_rate_alloc``     ``rtl/common/common.f``,                  40%
                                          ``rtl/ctrl/ctrl.f``
``lane``           ``lmj_lane``           ``rtl/common/common.f``,                  40%
                                          ``rtl/lane/lane.f``
``stream_arbiter`` ``lmj_stream_arbiter`` ``rtl/common/common.f``,                  5%
                                          ``rtl/lane/lane.f``
``control``        ``lmj_control``        ``rtl/common/common.f``,                  40%
                                          ``rtl/ctrl/ctrl.f``
``rst_sync``       ``lmj_rst_sync``       ``rtl/common/common.f``                   30%
``ecc_merge``      ``lmj_ecc_merge``      ``rtl/common/common.f``, with             40%
                                          ``Count=3``
``packetizer``     ``lmj_packetizer``     ``rtl/common/common.f``,                  40%
                                          ``rtl/ctrl/ctrl.f``
``dwt_spectralN``  ``lmj_dwt_spectral``   ``rtl/common/common.f``,                  40%
                                          ``rtl/dwt/dwt.f``, with ``Level=N``
                                          for N of 1, 2 and 3
``dwt_crossN``     ``lmj_dwt_cross``      the same                                  30%
``dwt_alongN``     ``lmj_dwt_along``      the same                                  40%
================== ====================== ========================================= ===========

The LPDDR port has few cells and 2,098 ports, which need the longer die edge
of a lower utilization. The cross-track stage has 2,247 ports at every
level, whose pins need about 10% more die perimeter than 40% gives. The
stream arbiter has 2,092 ports and about 1,500 cells after synthesis. At 40% its die would be 22 um on a side, with
room for only 844 pins, so it is laid out at 5%, which gives a die of 54 um
on a side. The memory macros and their views are those of
``syn/asap7_macros.mk``, with a halo of 2 um. The control unit is laid out
with its APB register file, which is built of flip-flops.

Two blocks of the engine's top are laid out as units of their own: the reset
synchronizer (``u_rst_sync``) and the memory-error merge of the spectral and
the along-track stages (``u_spectral_ecc`` and ``u_along_ecc``). Both merges
take three sources (``Count=3``), so one layout stands for both. The rest of
``lmj_engine.sv`` is combinational logic between the units, and it still has
no layout of its own. The reset synchronizer has five cells after synthesis.
At 40% its core would be four rows (1.08 um) high, too low for the pair of
M6 straps of the power grid, and the flow stopped when it built the grid. At
30% the core has five rows (1.35 um) and the flow runs.

Each transform stage is laid out on its own at each of the three levels
(``dwt_spectral1`` to ``dwt_along3``). At the default 256 bands each of the
six stores of the along-track stage of level 1 holds 16,384 words, eight
times as many as at level 3. To keep its layout small, that stage
(``dwt_along1``) is laid out at 32 bands (``max_bands`` of ``Cfg``), which
leaves 2,048 words a store, the depth of one macro, and 29 macros in all. The other fields of its
configuration are those of ``DefaultCfg``. The spectral and cross-track
stages of level 1 keep the default configuration, because their stores do
not depend on the band count.

The register-file macros of the cube loader, the cube writer, the rate
allocator and the packetizer carry over a hundred M4 pins on one long edge,
next to the ends of the macro's M4 power rails, which stop 48 to 96 nm
inside that edge.
``pnr/macro_place.tcl`` places them in rows, each with its pin edge facing a
16 um channel of its own and its back the halo away from the next channel.
It moves each macro by less than a track, so that the pins lie on the M4
tracks and halfway between the M5 tracks, and it blocks M5 over a strip
0.2 um wide along the pin edge. A via from M5 onto a pin or onto the macro
beside it would put M4 metal against a rail end, which the router cannot
always mend, so every wire reaches its pin on M4 from the channel. The flow
deletes the strips before the final report, as it does every routing
obstruction. With the flow's own macro placer the cube loader alone was left
with 319 rule violations, and without the strip the cube writer was left with
five shorts to rail ends.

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
ingest unit's layout inserted 1,177 hold buffers, 907 with the clock tree and 270 after global routing. The reset reaches every flip-flop of a unit and is not buffered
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

At the end of the flow ``pnr/signoff_report.tcl`` writes ``signoff.rpt``
beside the flow's reports, one figure a line, from the finished layout and
the final constraints. ``pnr/check_reports.sh`` reads that file and the two
reports it names, prints the figures and fails the unit on any of the misses
below. A missing line or report, and a line that it does not understand,
fail as well. ``make pnr`` lays out and checks every unit of the tables
above, the packetizer last, and ``make pnr-UNIT`` one of them. ``PNR_CORES``
sets the threads of each layout.

===================== ============================================ ==========================================
Line                  Source                                       Fails when
===================== ============================================ ==========================================
die, cells, macros    the layout, cells without fillers and taps   never, printed only
nets, routed nets     signal nets of two or more pins, and those   a net has no wire
                      of them that have wires
wiring faults         the router's check of the routed metal       any open, dead end, ring or joint
drc report            the router's rule check,                     any violation
                      ``signoff_drc.rpt``
setup, hold           worst and total negative slack at WC and BC  a worst slack below zero, or no timed path
clock                 each clock of the final constraints          a period other than 3,000 ps
constraint check,     ``check_setup`` on the final constraints,    any gap
constraint report     ``signoff_constraints.rpt``
===================== ============================================ ==========================================

A net that has a wire counts as routed even when the wire misses one of its
pins, so the router's own wiring check is run as well. It is called through
the hook ``tools/wiring_faults.tcl``, which the layout's make call passes in
``WIRING_CHECK_TCL``, and a flow without the hook stops in its final report.

The constraint check runs every check of ``check_setup``. It finds input
ports other than the clock that lack a minimum or a maximum delay, output
ports likewise, register clock pins that no clock or more than one clock
reaches, untimed endpoints, combinational loops, generated clocks without a
master and unchecked clock gating. A port held constant, such as an output
driven by a tie cell, is left out of the port checks, because no path
through it is timed.

Recovery and removal at the flip-flops count as setup and hold. Slacks are
written to 0.1 ps, and one written as -0.0 fails as negative. Where no path
is timed at a corner, its worst slack is the timer's infinity (1e42 ps as
written), which fails as well.

Note that no check counts path exceptions. ``check_setup`` takes an end
behind a false path as constrained, and the worst slack leaves out the paths
that the exception covers, so a false path left on the reset or on a port
would pass unnoticed. The flow's final constraints (``6_final.sdc``) hold
none, because the unit's constraints set only the reset's false path and
``pnr/time_reset.tcl`` takes it back before the clock tree is built.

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

The figures below were printed by ``pnr/check_reports.sh`` in one run of
``make synth`` and then ``make pnr``, from a clean checkout of commit
9e2d446, whose RTL and layout flow are those of this tree, with the default
``PNR_CORES=3``, one layout at a time.
The two targets took 1,980 s together. ``make equiv`` then proved every
routed netlist equal to its RTL (exit status 0 for each of the 20 units) in
484 s. Every net of every unit was routed, with no router DRC violation, no
wiring fault and no constraint gap, the clock's period was 3,000 ps in every
final constraint file, and every total negative slack was 0. Slacks are the
worst at each corner in ps, and cells exclude fillers and taps.

================== =============== ======= ====== =============== ============== ==============
Unit               Die (um)        Cells   Macros Routed nets     WC setup, hold BC setup, hold
================== =============== ======= ====== =============== ============== ==============
``ingest``         300.17 x 300.17 17,654  10     18,284/18,284   +1091.9, +72.4 +1471.1, +27.5
``cube_loader``    100.78 x 100.78 22,119  6      23,095/23,095   +1076.9, +72.8 +1513.0, +21.1
``cube_writer``    229.87 x 229.87 91,899  32     93,478/93,478   +166.7, +18.9  +1323.7, +20.5
``lpddr_port``     57.58 x 57.58   7,393   0      8,614/8,614     +1468.7, +66.7 +1638.6, +23.4
``rate_alloc``     114.72 x 114.72 16,609  12     18,085/18,085   +738.5, +60.0  +1644.0, +25.4
``lane``           502.38 x 502.38 79,728  42     82,469/82,469   +422.1, +45.1  +1229.1, +10.2
``stream_arbiter`` 54.12 x 54.12   2,788   0      3,620/3,620     +1515.1, +18.2 +1664.1, +9.6
``control``        127.18 x 127.18 52,836  0      54,748/54,748   +260.8, +69.8  +1243.1, +28.7
``rst_sync``       5.72 x 5.72     12      0      14/14           +2255.3, +22.8 +2333.7, +9.6
``ecc_merge``      10.08 x 10.08   162     0      183/183         +1372.2, +37.0 +1912.7, +12.0
``dwt_spectral1``  143.84 x 143.84 17,369  2      18,930/18,930   +304.5, +54.4  +1362.1, +20.0
``dwt_cross1``     56.59 x 56.59   6,213   0      6,963/6,963     +508.4, +61.2  +1441.3, +26.7
``dwt_along1``     508.39 x 508.39 35,625  29     37,359/37,359   +645.6, +28.2  +1370.3, +18.3
``dwt_spectral2``  116.83 x 116.83 16,959  8      18,485/18,485   +487.8, +50.8  +1322.7, +16.8
``dwt_cross2``     56.34 x 56.34   6,146   0      6,882/6,882     +546.6, +55.8  +1289.5, +23.9
``dwt_along2``     711.16 x 711.16 42,251  58     45,033/45,033   +477.8, +39.7  +1289.2, +23.2
``dwt_spectral3``  98.55 x 98.55   16,649  19     18,185/18,185   +440.3, +53.4  +1368.5, +14.3
``dwt_cross3``     55.82 x 55.82   6,020   0      6,771/6,771     +502.6, +60.0  +1361.4, +25.2
``dwt_along3``     390.44 x 390.44 20,130  17     21,420/21,420   +568.3, +37.8  +1371.8, +19.0
``packetizer``     145.44 x 145.44 50,735  24     53,666/53,666   +228.9, +56.6  +1364.2, +14.5
================== =============== ======= ====== =============== ============== ==============

The cube writer has the least setup slack at WC and the stream arbiter and
the reset synchronizer the least hold slack at BC. In the reset synchronizer
that is the removal check of ``rst_ni`` at its first flip-flop. The layouts
took from 37 s (``ecc_merge``) to 219 s (``dwt_along2``) each.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gates`` runs the engine netlist of ``make synth`` (with the same
``BUILD``) in the four-state simulator with the kit's cell models, their
timing left out, and the project's own macro models. The testbench
``dv/gates/tb_gates_reset.sv`` holds every input port idle and first runs four
clocks without a reset, in which at least one control output must be
unknown, so that the check is known to start from unknown values. It then
holds the reset for 16 clocks and checks at the last clock of the reset and
at each of the next 200 clocks that every control output is known: the
sensor's ``tready``, the APB ``pready`` and ``pslverr``, the five valid and
ready outputs of each AXI master and ``irq_o``.

``make gates-test`` runs one whole top-level test of ``dv/top`` on the same
netlist, in the same simulator and from unknown values. The test is
``hot_pixel`` by default (``GATE_TEST``, with ``GATE_TEST_SEED``), because it
runs every unit on one lossless stripe of 16 bands and checks every sample
of the stripe after decoding. The testbench's memory error tests flip bits
through the RTL's hierarchy, which the netlist does not have, and its check
of the stripe records reads them there. A copy of the testbench in the build
folder deletes the blocks guarded by ``TB_NETLIST``, which hold all of
these, and the copy is refused if any name inside the engine is left. Only
tests without memory errors can run this way. The copy prints the clock count
every ``GATE_TEST_PROGRESS`` clocks, and each line of the log starts with
the wall time. The watchdog is set to ``GATE_TEST_CYCLES`` clocks (one
million by default). The target passes only when the simulator exits with
status zero and the test prints its own closing line ``N passed, 0 failed``.

Gate-level results
~~~~~~~~~~~~~~~~~~

The figures below were taken on a shared machine, on the engine netlist of
``make synth`` of this tree's RTL (461,677 cells, 120,794 registers and 588
macros).

=================== ========================================= ==================
Target              Result                                    Run time
=================== ========================================= ==================
``make gates``      ``2815 passed, 0 failed``                 9 s
``make gates-test`` ``hot_pixel``, seed 1, ``1011 passed,     927 s
                    0 failed`` after 345,241 clocks
=================== ========================================= ==================

In ``make gates`` at least one control output was unknown before the first
reset, and all 14 were known at the end of the reset and at each of the 200
clocks after it. In ``hot_pixel`` the 262,144 samples of the stripe were
decoded and compared with what the sensor sent, and none differed. The run
shared the machine with layouts and top-level simulations. A build of the
same netlist and testbench in Verilator, with the kit's cell models, was
stopped on an earlier netlist after 74 minutes, before Verilator had written
any C++, so the four-state simulator runs these targets.
