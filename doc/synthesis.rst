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
lane cells, registers                        43,335 and 11,978                ``make synth-lane``
lane area, macros included                   98,203.7 um²                     ``make synth-lane``
lane worst slack, estimate                   +9 ps                            ``make synth-lane``
lane latest path, netlist as written         +558.7 ps                        ``make synth-lane``
lane interval loop, netlist as written       +595.3 ps                        ``make synth-lane``
lifting step 0, step 1 and scaling, estimate +16, +20 and +1 ps               ``make synth-lift``
engine cells, registers                      460,224 and 123,847              ``make synth``
engine area, macros included                 1,515,662.3 um²                  ``make synth``
engine macros                                578, holding 34,527,104 bits     ``make synth``
engine worst slack, estimate                 +38 ps                           ``make synth``
engine latest path, netlist as written       +222.6 ps                        ``make synth``
engine interval loop of the four lanes       +635.1 ps                        ``make synth``
============================================ ================================ ================

The engine rows above are of release 1.0. On commit 05bc209, which adds
bad-pixel replacement, the lanes' and the cube writer's ABORT paths and the
cube writer's new bus order, ``make synth`` gave the figures below. The lane
and lifting rows were not run again.

============================================ ================================ ================
Figure, commit 05bc209                       Result                           Target
============================================ ================================ ================
engine cells, registers                      436,927 and 114,960              ``make synth``
engine area, macros included                 1,520,835.1 um²                  ``make synth``
engine macros                                588, holding 34.8 Mbit           ``make synth``
engine worst slack, estimate                 +24 ps                           ``make synth``
engine latest path, netlist as written       +94.3 ps                         ``make synth``
engine interval loop of the four lanes       +611.0 ps                        ``make synth``
============================================ ================================ ================

The latest path as written on that commit runs inside the level-1
along-track datapath (``even_old_q`` to ``u_first.high_q``).

On commit 3c61a4b, which adds region-of-interest priority, ``make synth``
gave 462,529 cells and 120,746 registers, an area of 1,524,773.6 um² with
the same 588 macros, and +11 ps in the estimate. The latest path as written
then runs inside the level-3 spectral stage, from a held lane register to
the high-band register of its first lifting step (``lane_q`` to
``u_step0.high_q``), and misses the clock by 109.5 ps with an ideal clock
and unbuffered nets. The stage is unchanged since release 1.0, and its own
layout met the clock with +537.8 ps at WC. The interval loop of the four
lanes has +716.9 ps on the netlist as written.

On commit 1a12bc4, whose only RTL change is ingest's map block, ``make
synth`` gave 461,677 cells and 120,794 registers, an area of 1,524,727.0 um²
with the same 588 macros, and +7 ps in the estimate. The latest path as
written moved to the level-3 cross-track stage, from a held lane register
through a net of fanout 51 and a ripple carry chain to the high-band
register of its lifting step (``lane_q`` to ``u_lift.high_q``), and misses
the clock by 585.6 ps with an ideal clock and unbuffered nets. The stage is
unchanged, and its own layout on the same commit met the clock with +502.6 ps
at WC. The previous commit, synthesized again beside it, gave the figures of
commit 3c61a4b, so the move comes from the synthesizer's choices on
the changed netlist, not from the run. The interval loop of the four lanes
has +716.8 ps.

The lane's latest path in the estimate runs from the read-valid register of
an octree store in ``u_store`` to the fill response output (``fill_rsp_o``).
The coder takes its decisions through a register of its own (Lane coder,
section Decision register), so the sequencer's output FIFO no longer feeds
the coder's first stage in the same clock.

The engine meets the clock in the estimate. Its latest path runs from a
held even-line register of the level 1 along-track datapath into the
high-band register of its first lifting step, and has 222.6 ps to spare on
the netlist as written, with an ideal clock and unbuffered nets. Small
changes far from the lifting units move it. With the along-track stage's
first tail-read fix, one clock short, the estimate was +66 ps, with the
latest path in the second lifting step of the level 3 along-track datapath
(+119.9 ps on the netlist as written). With the packetizer reader's record
flags taken at the report load only, the estimate was +33 ps, with the
latest path in step 0 of the level 2 spectral lifting unit (+65.5 ps on the
netlist as written), and before the along-track stage's tail-read tag was
fixed it was +14 ps, on the same step at level 3. The run before that, with
one register fewer in control, put the latest path on the same step of
level 2 and missed by 77.4 ps on the netlist as written, and the
run before the stripe records carried the job's layout had its latest path
in the level 3 along-track datapath (+3 ps, 67.6 ps to spare on the netlist
as written). A run of an earlier tree
before its memory error fixes, with the coder's decision register alone,
missed by 74 ps on a path from the mass memory response port into a
statistics counter of control, through the counter's adder, with 703.7 ps
missing on the netlist as written. Control now registers the counters'
steps. The CRC state loop
of the packetizer, which missed the clock by 95 ps before the CRC unit's word
step was written as parity trees, has 1,355.9 ps to spare on the netlist as
written. The estimate is sensitive to small changes far from its latest
path. Runs of the same engine with small changes of the along-track
datapath and the lifting unit put the latest path in the first or second
lifting step of an along-track stage instead, missed by 8 to 65 ps, although
the same paths have 5 to 400 ps to spare on the netlist as written. A run
whose CRC unit chose between its two state shares with a multiplexer rather
than with gates put it in step 0 of the level 1 spectral lifting unit,
missed by 61 ps, with 73.5 ps to spare on the netlist as written. Before the
lane coder had its decision register, the lane's latest path ran from the
sequencer's output FIFO into the coder's first stage and missed by 502.6 ps
on the netlist as written, with ideal clocks and unbuffered nets. In an
earlier run the scaling unit missed by 52 ps that
way, and steps 0 and 1 of the lifting unit met it by 60.9 and 24.3 ps. These are not
the figures that decide the targets. The layouts of the lane, the lifting
stages and the packetizer meet the clock at both corners (Layout, below).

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
``dwt_*N``         ``lmj_dwt_spectral``,  ``rtl/common/common.f``,                  40%
                   ``lmj_dwt_cross``,     ``rtl/dwt/dwt.f``, with ``Level=N``
                   ``lmj_dwt_along``      for N of 1, 2 and 3
================== ====================== ========================================= ===========

The LPDDR port has few cells and 2,098 ports, which need the longer die edge
of a lower utilization. The stream arbiter has 2,092 ports and about
1,500 cells after synthesis. At 40% its die would be 22 um on a side, with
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
allocator and the packetizer carry over a hundred pins on one long edge, next
to the ends of the macro's power rails. ``pnr/macro_place.tcl`` places them
in rows, each with its pin edge facing a 16 um channel of its own and its
back the halo away from the next channel. It also moves each macro by less than a track, so that the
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

Before this placement the cube writer's router had come down to 1,447
violations when it was stopped.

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

The wiring, clock and constraint checks are newer than the layouts listed
under the results below. On the commit that added them, ``make pnr-UNIT`` with
``PNR_CORES=2`` passed every check for ``stream_arbiter``, ``lpddr_port``,
``rate_alloc``, ``dwt_spectral3``, ``cube_loader``, ``control``, ``lane`` and
``cube_writer``, each with no wiring fault and no constraint gap. The other
units have not been laid out with these checks.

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
out by ``make pnr`` with ``PNR_CORES=2``. The three along-track stages and the
packetizer were laid out from the RTL of this tree, and the other 14 units
from the RTL of commit e9d8f8c, which differs from it only in
``lmj_dwt_along.sv`` and ``lmj_pkt_reader.sv``, files that none of them
contains. The reset synchronizer and the memory-error merge were laid out
by ``make pnr-rst_sync`` and ``make pnr-ecc_merge`` on commit cf4c11d, which
adds them, and checked by ``make equiv-rst_sync`` and ``make
equiv-ecc_merge``. A first layout of the along-track stages with a tail-read
fix one clock short had their worst WC setup at +218.8 ps (level 1),
+457.3 ps and +547.9 ps.
Slacks are the worst at each corner in ps, and every total negative slack was
0. Cells exclude fillers and taps. In the equivalence column, passed means
that ``make equiv-UNIT`` proved the same routed netlist equal to its RTL
(exit status 0).

================== =============== ======= ====== =============== === ============== ============== ===========
Unit               Die (um)        Cells   Macros Routed nets     DRC WC setup, hold BC setup, hold Equivalence
================== =============== ======= ====== =============== === ============== ============== ===========
``ingest``         267.22 x 267.22 10,460  8      10,906/10,906   0   +860.5, +68.3  +1350.8, +28.0 passed
``lpddr_port``     57.58 x 57.58   7,393   0      8,614/8,614     0   +1468.7, +66.7 +1638.6, +23.4 passed
``cube_loader``    100.55 x 100.55 21,747  6      22,723/22,723   0   +1079.2, +64.7 +1560.5, +26.4 passed
``cube_writer``    242.79 x 242.79 104,712 24     106,063/106,063 0   +1053.1, +59.1 +1740.9, +15.1 passed
``rate_alloc``     114.58 x 114.58 18,092  12     19,558/19,558   0   +693.2, +64.9  +1668.4, +25.8 passed
``lane``           502.25 x 502.25 61,220  42     63,955/63,955   0   +169.8, +33.4  +1387.2, +19.6 passed
``stream_arbiter`` 54.12 x 54.12   2,788   0      3,620/3,620     0   +1515.1, +18.2 +1664.1, +9.6  passed
``control``        77.41 x 77.41   21,954  0      22,630/22,630   0   +673.9, +70.3  +1352.7, +28.4 passed
``rst_sync``       5.72 x 5.72     12      0      14/14           0   +2255.3, +22.8 +2333.7, +9.6  passed
``ecc_merge``      10.08 x 10.08   162     0      183/183         0   +1372.2, +37.0 +1912.7, +12.0 passed
``packetizer``     145.50 x 145.50 51,280  24     54,200/54,200   0   +222.7, +55.7  +1357.3, +11.4 passed
``dwt_spectral1``  143.83 x 143.83 16,963  2      18,543/18,543   0   +329.2, +54.2  +1377.8, +12.9 passed
``dwt_cross1``     49.51 x 49.51   6,123   0      6,885/6,885     0   +413.7, +58.8  +1426.0, +26.8 passed
``dwt_along1``     508.38 x 508.38 35,648  29     37,435/37,435   0   +566.1, +25.5  +1280.5, +25.4 passed
``dwt_spectral2``  116.85 x 116.85 16,959  8      18,499/18,499   0   +525.1, +52.1  +1354.7, +16.6 passed
``dwt_cross2``     49.29 x 49.29   6,112   0      6,861/6,861     0   +546.0, +57.0  +1320.8, +24.2 passed
``dwt_along2``     711.16 x 711.16 41,415  58     44,238/44,238   0   +470.8, +46.4  +1335.4, +21.7 passed
``dwt_spectral3``  98.54 x 98.54   16,715  19     18,258/18,258   0   +537.8, +55.1  +1421.7, +18.6 passed
``dwt_cross3``     48.88 x 48.88   5,958   0      6,711/6,711     0   +483.6, +58.2  +1368.5, +25.3 passed
``dwt_along3``     390.45 x 390.45 20,382  17     21,647/21,647   0   +561.8, +50.2  +1337.7, +20.8 passed
================== =============== ======= ====== =============== === ============== ============== ===========

Ingest, control, the lane and the cube writer were laid out again on commit
05bc209 with ``make pnr`` and checked with ``make equiv``. Every net was
routed with no router DRC violation, and each routed netlist was proved
equivalent to its RTL (exit status 0).

=============== =============== ======= ====== ============= ================ ================
Unit            Die (um)        Cells   Macros Routed nets   WC setup, hold   BC setup, hold
=============== =============== ======= ====== ============= ================ ================
ingest          299.92 x 299.92 15,956  10     16,542        +831.9, +64.4    +1334.4, +30.7
control         79.90 x 79.90   24,088  0      24,810        +518.5, +71.4    +1318.1, +31.7
lane            502.28 x 502.28 82,266  42     85,001        +231.8, +6.9     +1167.1, +22.2
cube_writer     229.86 x 229.86 90,247  32     91,826        +844.6, +44.0    +1415.6, +22.3
=============== =============== ======= ====== ============= ================ ================

With region-of-interest priority, ingest, control, the packetizer, the rate
allocator and the lane were laid out again on commit 3c61a4b, the RTL of
this tree. Ingest changed only in the stripe record's width, which the
priority caps widened. Every net was routed with
no router DRC violation, and each routed netlist was proved equivalent to
its RTL (exit status 0). Control grew by the priority bank of 4,096
flip-flops.

=============== =============== ======= ====== ============= ================ ================
Unit            Die (um)        Cells   Macros Routed nets   WC setup, hold   BC setup, hold
=============== =============== ======= ====== ============= ================ ================
ingest          300.08 x 300.08 18,538  10     19,168        +834.2, +51.8    +1373.8, +2.8
control         127.18 x 127.18 52,836  0      54,748        +260.8, +69.8    +1243.1, +28.7
packetizer      145.44 x 145.44 50,461  24     53,392        +171.5, +56.1    +1335.7, +12.9
rate_alloc      114.72 x 114.72 16,623  12     18,099        +729.6, +59.1    +1644.0, +25.0
lane            502.38 x 502.38 79,728  42     82,469        +422.1, +45.1    +1229.1, +10.2
=============== =============== ======= ====== ============= ================ ================

Ingest was laid out again on commit 1a12bc4, whose map block drives the
map RAM's request, write enable, address and write data from its own flops.
The level-3 spectral and cross-track stages were laid out on the same
commit, because the engine's latest path as written lies in the second
(below). The cross-track stage is laid out at 30% utilization, because its
2,247 ports need more die perimeter than 40% gives. Every net was routed
with no router DRC violation, and each routed netlist was proved equivalent
to its RTL (exit status 0).

=============== =============== ======= ====== ============= ================ ================
Unit            Die (um)        Cells   Macros Routed nets   WC setup, hold   BC setup, hold
=============== =============== ======= ====== ============= ================ ================
ingest          300.17 x 300.17 17,654  10     18,284        +1091.9, +72.4   +1471.1, +27.5
dwt_spectral3   98.55 x 98.55   16,649  19     18,185        +440.3, +53.4    +1368.5, +14.3
dwt_cross3      55.82 x 55.82   6,020   0      6,771         +502.6, +60.0    +1361.4, +25.2
=============== =============== ======= ====== ============= ================ ================


Every unit meets its targets. The lane has the least setup slack at WC, on
the path from its fill input (``fill_i``) into a leaf store macro, and its
worst path between registers has 429.0 ps to spare, from the sequencer's
busy register to the store's idle-cube register. The packetizer's worst
setup path at WC runs from its ``abort_i`` input to the reader's slot
address register (``slot_addr_q``), which the stripe record's slot size
feeds (+222.7 ps). A layout before the reader gathered the record's flags
until the packet starts had +71.8 ps on the same path. The stream arbiter
and the reset synchronizer have the least hold slack, +9.6 ps at BC. In the
synchronizer it is the removal check of ``rst_ni`` at the first flip-flop.

At 40% utilization the cube writer's router left eight violations at two
row-buffer macro pins (two shorts of a signal wire to a power rail end on
M4), and the layout failed. At 35% it closed with none.

The packetizer was laid out again after its CRC unit was written as parity
trees. Before that change its CRC state register had 262.0 ps to spare from
itself to itself at WC, and the unit had +256.7 ps setup at WC and +9.5 ps
hold at BC. It was laid out again once the second stripe of a split buffer
word was logged. A first layout of that change, with the tag comparison
feeding the event register directly, left 13 router violations (4 shorts on
M4), and the comparison was registered.

The cube loader, the lane and control were laid out again after the loader's
staging error flag and sweep load error, the coder's decision register, the
lane store's fill-read flag and the registered statistics steps of control.
The cube loader was laid out once more after it took ABORT.
The ingest unit was laid out again once its input FIFO entries carried stripe
bits, so that an uncorrectable word no longer leaves a job waiting, and again
once it counted the abort entries in its FIFO. A first layout of the count,
with the entry decode and the FIFO pop feeding its adder directly, had
+647.5 ps setup at WC, and the count's inputs were registered. The spectral stages of the three levels were laid out
again once a store error was tagged with the stripe whose word was read.
Control's worst setup path at WC now runs from the descriptor ring's write
pointer (``dring_wr_i``) into a registered statistics step
(``stat_step_q``). Its worst path between registers has 750.4 ps to spare,
in the shift-and-add multiplier of the dispatch's share unit (``step_q`` to
``product_q``). Before the steps were registered, control's worst setup path
started at ``rst_ni`` (+214.5 ps) and its worst path between registers had
662.3 ps to spare.

The stream arbiter's worst setup path at WC runs from ``aw_ready`` of its
bus port (``axi_rsp_i``) through the round-robin grant to ``aw_ready`` of a
lane. Its worst hold path at BC is a bit of the write response ID, which is
passed from the bus port to the lanes through buffers only.

Layouts of the 18 units took from 46 s (``stream_arbiter``) to 735 s
(``cube_writer``) each, with up to three layouts at a time on a shared
machine. The reset synchronizer and the memory-error merge took 43 s and
41 s.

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
``make synth`` of this tree (460,224 cells, 123,847 registers and 578
macros), except the ``registers`` run, which was taken on the netlist before
the CRC unit was written as parity trees.

=================== ========================================= ==================
Target              Result                                    Run time
=================== ========================================= ==================
``make gates``      ``2815 passed, 0 failed``                 under a minute
``make gates-test`` ``hot_pixel``, seed 1, ``1011 passed,     600 s
                    0 failed`` after 345,241 clocks
``make gates-test`` ``registers``, seed 1, ``307 passed,      28 s
                    0 failed`` after 829 clocks
=================== ========================================= ==================

In ``make gates`` at least one control output was unknown before the first
reset, and all 14 were known at the end of the reset and at each of the 200
clocks after it. In ``hot_pixel`` the 262,144 samples of the stripe were
decoded and compared with what the sensor sent, and none differed. The
simulator averaged 575 clocks per second over that run, on a machine
otherwise running six single-thread top-level runs. An earlier netlist of
the same size took 1,207 s for the same run on a more heavily loaded
machine. An older netlist
averaged 123, between 72 and 208 in each stretch of 10,000 clocks, on a
more heavily loaded machine, with the fewest after the last sample while
the lanes code. With two simulator threads (``GATE_TEST_THREADS=2``)
the first 20,000 clocks of such a run went at about 185 clocks per second,
within the spread of the single-thread runs on the loaded machine, so one
thread is the default. A build of the same netlist and testbench in
Verilator, with the kit's cell models, was stopped after 74 minutes, before
Verilator had written any C++, which is longer than the whole ``hot_pixel``
run in the simulator.

``main16_lossless`` was run on an earlier netlist and stopped after 200,000
clocks, at 39 clocks per second, because its 524,288 samples need about 1.8
million clocks.
