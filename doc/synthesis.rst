Synthesis
=========

Two blocks are synthesized for ASAP7 at the slow corner with a 3,000 ps
clock: one coder lane (``lmj_lane``) on its own, and the whole engine
(``lmj_engine``). Both runs read the RVT standard cells at the SS corner and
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
lane cells, registers                        36,193 and 10,339                ``make synth-lane``
lane area, macros included                   144,714.7 um²                    ``make synth-lane``
lane worst slack, estimate                   +96 ps                           ``make synth-lane``
lane interval loop, netlist as written       +597.6 ps                        ``make synth-lane``
engine cells, registers                      308,199 and 91,398               ``make synth``
engine area, macros included                 1,477,462.1 um²                  ``make synth``
engine macros                                566, holding 34,116,288 bits     ``make synth``
engine worst slack, estimate                 −4 ps                            ``make synth``
engine interval loop of the four lanes       +559.4 ps                        ``make synth``
============================================ ================================ ================

The latest path of the lane starts the 64-bit distortion difference of a
slope comparison in ``lmj_pass_slope`` (``u_coder.u_recorder.top_q`` to
``u_coder.u_recorder.u_slope.left_rise_q``). The engine misses the clock on
the packetizer's path into its CRC (``u_packetizer.u_assembler.state_q`` to
``u_packetizer.u_assembler.u_crc.term_q``), which is a known issue. The miss
has moved between units from run to run as the sources changed, and has been
seen between 2 and 22 ps.

The engine's largest users of macro bits are the along-track stages of the
three levels (15.3, 3.8 and 1.0 Mbit) and the four lanes (3.3 Mbit each).
``$(BUILD)/synth/*/units.txt`` lists flip-flops, macros and macro bits by
instance.
