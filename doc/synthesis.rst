Synthesis
=========

Two blocks are synthesized for ASAP7 at the slow corner with a 3,000 ps
clock: one coder lane (``lmj_lane``) on its own, and the whole engine
(``lmj_engine``). Both runs read the RVT standard cells at the SS corner and
the Liberty views of the memory macros, and write a flat netlist. The
tools that run each step are listed in ``tools/README.rst``.

Running
-------

The targets are defined in ``syn/synth.mk`` and run from the repository root.
Every result goes to ``$(BUILD)/synth/lane/`` or ``$(BUILD)/synth/engine/``.

.. list-table::
   :header-rows: 1

   * - Target
     - Top
     - File lists
     - Constraints
   * - ``synth-lane``
     - ``lmj_lane``
     - ``rtl/common/common.f``, ``rtl/lane/lane.f``
     - ``syn/lane.sdc``
   * - ``synth``
     - ``lmj_engine``
     - ``rtl/lmj_engine.f``
     - ``syn/unit.sdc``

A target fails when the synthesis run fails, when its log gives no slack,
when the estimated worst slack is negative, or when the coder's interval
register (``range_q``) has negative slack from itself to itself on the
netlist. It prints the figures, the latest path and the slack of each
reported path. The make fragment needs two functions of the tool include:
``synth_summary``, which reads the figures from the log, and ``synth_paths``,
which times named paths on the written netlist.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``lmj_lane.v``, ``lmj_engine.v``
     - the netlist
   * - ``synth.log``
     - the full log of the run
   * - ``summary.txt``
     - cells, registers, area, estimated slack and the latest path
   * - ``timing.rpt``
     - the summary, the run time and the path reports
   * - ``paths.rpt``
     - cell by cell reports of the latest path and of the interval loop
   * - ``units.txt``
     - flip-flops, macros and macro bits by instance
   * - ``run_time.txt``
     - wall-clock seconds of the synthesis run

Constraints
-----------

``syn/lane.sdc`` puts the lane on one clock, ``core_clk`` on ``clk_i``, with a
period of 3,000 ps. Every data input and output carries a delay of a fifth of
the period, which leaves room for the neighbouring units and the wires to
them in the engine. The reset input is a false path, because it is not
buffered before placement and its recovery timing is checked in the layout.
The engine run uses ``syn/unit.sdc``, which has the same clock, port delays
and reset exception.

Two timings
-----------

The slack that decides pass or fail is the synthesis tool's estimate of the
layout. It includes wires, a clock tree and buffers at the ports, and it
counts wide nets as buffered, because the router will buffer them.

The path reports in ``paths.rpt`` time the netlist as written, with an ideal
clock, wires estimated from the area and wide nets left unbuffered. Their
slack differs from the estimate and can be negative where the estimate meets
the clock. The latest path of the lane, for example, shows −116 ps there.
These reports are used for the single-clock loop of the arithmetic coder,
which has no wide nets, and to show the cells of the latest path.

Lane
----

The figures below were measured with ``make synth-lane``. The area includes
the memory macros.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 36,193
   * - registers
     - 10,339
   * - area
     - 144,714.7 um²
   * - worst slack, estimate
     - +96 ps
   * - latest path
     - ``u_coder.u_recorder.top_q`` to ``u_coder.u_recorder.u_slope.left_rise_q``
   * - interval loop ``range_q`` to ``range_q``, netlist as written
     - +597.6 ps (arrival 2,373 ps)
   * - run time
     - 7 s to 15 s, with the machine idle or loaded

The interval update of ``lmj_ac_coder`` is the only loop of the coder that
must close in one clock. It subtracts the probability estimate from the
interval, counts the leading zeros and shifts, and it meets the clock with
about a fifth of the period to spare. The latest path of the lane is the
64-bit distortion difference that starts a slope comparison in
``lmj_pass_slope``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Flip-flops
     - Macros
     - Macro bits
   * - ``lmj_lane`` itself
     - 121
     - 0
     - 0
   * - ``u_coder`` (lane coder and its sub-units)
     - 8,003
     - 5
     - 6,720
   * - ``u_sequencer`` (queues, significance list, fetch and walk)
     - 1,839
     - 32
     - 2,269,184
   * - ``u_store`` (two leaf and octree buffers)
     - 376
     - 22
     - 1,040,384
   * - lane
     - 10,339
     - 59
     - 3,316,288

Of the coder's flip-flops, 1,580 are in ``lmj_ac_coder``, 1,762 in
``lmj_pass_recorder`` and 4,643 in ``lmj_stream_writer``. The writer's beat
FIFO holds 32 beats of 128 bits, exactly the 4,096-bit limit up to which a
FIFO is built from flip-flops rather than a macro.

Engine
------

The figures below were measured with ``make synth``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 308,199
   * - registers
     - 91,398
   * - area
     - 1,477,462.1 um²
   * - worst slack, estimate
     - −4 ps
   * - latest path
     - ``u_packetizer.u_assembler.state_q`` to
       ``u_packetizer.u_assembler.u_crc.term_q``
   * - interval loop of the four lanes, netlist as written
     - +559.4 ps
   * - macros
     - 566, holding 34,116,288 bits
   * - run time
     - 66 s

The engine misses the clock by 4 ps by the estimate, which is 0.1% of the
period and within the spread between the estimate and a layout. The latest
path is in the packetizer's CRC. The miss moves between units from run to
run as the sources change, and has been seen between 2 and 22 ps.

.. list-table::
   :header-rows: 1

   * - Instance
     - Flip-flops
     - Macros
     - Macro bits
   * - ``g_lane[0..3].u_lane``, each
     - 10,336
     - 59
     - 3,316,288
   * - ``g_level[0].u_spectral``
     - 1,700
     - 8
     - 65,536
   * - ``g_level[0].u_cross``
     - 722
     - 0
     - 0
   * - ``g_level[0].u_along``
     - 2,257
     - 192
     - 15,335,424
   * - ``g_level[1].u_spectral``
     - 1,735
     - 5
     - 40,960
   * - ``g_level[1].u_cross``
     - 718
     - 0
     - 0
   * - ``g_level[1].u_along``
     - 2,234
     - 48
     - 3,833,856
   * - ``g_level[2].u_spectral``
     - 1,720
     - 11
     - 15,808
   * - ``g_level[2].u_cross``
     - 714
     - 0
     - 0
   * - ``g_level[2].u_along``
     - 1,837
     - 12
     - 958,464
   * - ``u_ingest``
     - 684
     - 4
     - 319,488
   * - ``u_cube_writer``
     - 24,279
     - 24
     - 196,608
   * - ``u_cube_loader``
     - 3,056
     - 6
     - 49,152
   * - ``u_lpddr_port``
     - 670
     - 0
     - 0
   * - ``u_stream_arbiter``
     - 57
     - 0
     - 0
   * - ``u_packetizer``
     - 5,855
     - 20
     - 35,840
   * - ``u_control``
     - 1,814
     - 0
     - 0
   * - ``u_rst_sync``
     - 2
     - 0
     - 0

Timing changes in the lane
--------------------------

In ``lmj_pass_slope`` each radix-4 partial product is selected one clock
before it is added, and held in a register of its own (``left_term_q``,
``right_term_q``). The first one is selected while the triples are formed.
This takes the digit select and its fan-out over 66 bits out of the 96-bit
accumulator's path, at a cost of 132 flip-flops per lane. The number of
clocks from start to done, and every product, are unchanged.

In ``lmj_ac_coder`` the context state is read through a view of all 128
index values, in which the rows past the last context read as a fresh
context. The read can no longer pass the end of the 73-entry arrays, and the
values read are the same as before.
