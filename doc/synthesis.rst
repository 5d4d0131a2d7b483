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
lifting step 0, step 1 and scaling, estimate +28, +17 and +1 ps               ``make synth-lift``
engine cells, registers                      432,471 and 115,743              ``make synth``
engine area, macros included                 2,361,948.1 um²                  ``make synth``
engine macros                                839, holding 54,800,256 bits     ``make synth``
engine worst slack, estimate                 +56 ps                           ``make synth``
engine interval loop of the four lanes       +648.2 ps                        ``make synth``
============================================ ================================ ================

The latest path of the engine runs in the level-2 along-track datapath, from
the mirror flag of its second lifting step to its low output register. The
latest path of the lane starts the 64-bit distortion difference of a slope
comparison in ``lmj_pass_slope``. On the netlist as written, with ideal
clocks and unbuffered nets, that path of the lane misses by 348 ps, step 0
of the lifting unit by 76 ps and the scaling unit by 52 ps. These are not
the figures that decide the targets, and no layout has been run to show
which view holds.

The engine's largest users of macro bits are the along-track stages of the
three levels (30.7, 7.7 and 1.9 Mbit), whose six stores hold 55-bit words
(two coefficients and seven check bits) in two 39-bit columns of 2048-word
macros, and the four lanes (3.3 Mbit each). This is more than the
specification's budget of about 37 Mbit, a known issue.
``$(BUILD)/synth/*/units.txt`` lists flip-flops, macros and macro bits by
instance.
