Code coverage
=============

Line and branch coverage of the RTL is measured by Verilator in the unit
testbenches and the top-level testbench, merged over all of them and checked
against a goal of 90% of lines and of branches, for each unit and for the
whole design. ``make coverage`` runs the check and fails below the goal.
Testbenches and the memory macro models in ``rtl/macros/`` are not measured.

Running
-------

``make coverage`` takes the coverage data that the tests wrote under
``$(BUILD)``. A test is run again, through its own make target, only when its
data is missing or older than one of its sources (the RTL folders it compiles
and its testbench folder, listed in ``COVERAGE_RUNS``), so a ``make test`` in
the same build folder is not repeated. The target does not depend on ``test``,
because a failing four-state run would then stop the merge. A test that fails
or writes no data fails the target, and so does a source that changes while
its test runs. Note that the check cannot notice a test binary that its own
make target fails to rebuild after an RTL edit, because the data is then newer
than the source but describes the old file. ``make coverage-report`` merges
the data already present and runs nothing. ``COVERAGE_GOAL`` sets the goal in
percent.

.. list-table:: Runs merged by ``make coverage``
   :header-rows: 1

   * - Run
     - Make target
     - Data under ``$(BUILD)``
   * - common
     - test-common
     - ``common/``
   * - ingest
     - test-ingest
     - ``ingest/``
   * - dwt_along
     - test-dwt-along
     - ``dwt_along/``
   * - dwt_spectral
     - test-dwt-spectral
     - ``dwt_stages/spectral/``
   * - dwt_cross
     - test-dwt-cross
     - ``dwt_stages/cross/``
   * - cube_writer
     - test-cube-writer
     - ``cube_writer/``
   * - cube_loader
     - test-cube-loader
     - ``cube_loader/``
   * - lpddr_port
     - test-lpddr-port
     - ``lpddr_port/``
   * - coder
     - test-coder
     - ``coder/``
   * - sequencer
     - test-sequencer-verilator
     - ``sequencer/``
   * - lane
     - test-lane
     - ``lane/top/``
   * - lane_coder
     - test-lane-coder
     - ``lane/coder/``
   * - control
     - test-control
     - ``control/``
   * - packetizer
     - test-packetizer
     - ``packetizer/``
   * - top
     - test-top
     - ``top/ci/``

Every file ending in ``.dat`` under a run's folder whose first line is the
Verilator coverage header is taken. The results are written to
``$(BUILD)/coverage/``.

.. list-table:: Results
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - state of every run, figures per file and unit, uncovered lines and
       branch arms per file
   * - ``uncovered.txt``
     - every uncovered line and branch arm with its source text
   * - ``excluded.txt``
     - every excluded line range with its reason
   * - ``merged.dat``, ``merged.info``
     - all runs merged by ``verilator_coverage``, for ``--annotate`` and for
       lcov's ``genhtml``
   * - ``runs/``
     - log and exit state of every test run by the target

What is counted
---------------

A test build with ``--coverage-line`` (or ``--coverage``) places a counter
on every procedural block, on both arms of every ``if``, on every ``case``
item and on both results of every ``?:``, including those of continuous
assignments. Toggle, expression and user points are ignored. Points are
merged by file, line, column and kind over every instance, parameter set and
run, so a point counts as covered when any instance reached it in any test.

A line is counted when a block or arm holds it, and covered when one of
those was reached. A branch arm is one point of kind ``if``, ``else``,
``elsif``, ``case``, ``cond_then`` or ``cond_else``. An ``if`` without
``else`` has an implied ``else`` arm, which is counted.

Verilator 5.052 never counts an arm that holds a ``return``, nor an arm that
ends in ``break``, even when it runs. Such arms are excluded with that reason
(``lmj_pass_slope``), and an assignment to a local variable in place of the
``return`` would make them count.

Note that Verilator places no point on a continuous assignment without
``?:``, on an instance or in a function of a package. Purely structural
files such as ``lmj_ram_macro`` and the packages therefore show no points. A
file that holds procedural code or ``?:`` outside assertions but has no point
in any run is reported as not measured and fails its unit. Code in a
``generate`` branch that no test elaborates carries no points and is not
seen.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
   * - ingest
     - ``rtl/ingest/``
   * - transform
     - ``rtl/dwt/``
   * - cube_path
     - ``rtl/cube/``
   * - lane
     - ``rtl/lane/``
   * - control_packetizer
     - ``rtl/ctrl/``
   * - infrastructure
     - ``rtl/common/``, ``rtl/top/``, ``rtl/lmj_pkg.sv``

Exclusions
----------

``dv/coverage/exclusions.txt`` lists what is not counted, one entry a line
with the file (a glob), the kind, the match and the reason. The kinds are
listed below. A match is a line number, a range or a quoted text found in the
line, so an entry survives edits elsewhere in the file.

.. list-table::
   :header-rows: 1

   * - Kind
     - Excludes
   * - ``region``
     - the lines from the quoted directive to its ``else`` or ``endif``, with
       every point on them
   * - ``function``
     - the named function from its header to ``endfunction``
   * - ``lines``
     - the matched lines and every point on them
   * - ``if``, ``else``, ``elsif``, ``case``, ``cond_then``, ``cond_else``
     - that arm on the matched lines, with the lines it holds

The check fails when an entry matches nothing, and when an excluded line or
arm of any kind except ``region`` was reached, because the reason given for
it is then wrong. Unreachable defaults, code that runs only at elaboration
and assertion code are excluded. A feature that no test drives is a gap and
is never excluded.

Checking the merge
------------------

``make coverage-selftest`` builds ``dv/coverage/selftest/lmj_coverage_probe.sv``
with line coverage, runs it and merges its data. Every line and arm that the
probe's stimulus misses is marked in its source with a ``missed`` comment, and
the check compares the listing with those marks. It also checks that a goal
of 100% fails, that an excluded arm which was reached fails and that an entry
which matches nothing fails.

Results
-------

Measured on the tree with ``make coverage``. Every unit test
passed. The top-level run failed, because every test except ``registers``
ends on an assertion of ``lmj_dwt_cross`` and an aborted Verilator run writes
no data, so the top level adds only the register test. The spectral and
cross-track tests write no data (see below).

.. list-table:: Measured figures
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Result
   * - ingest
     - 362/364 (99.5%)
     - 127/134 (94.8%)
     - passes
   * - transform
     - 327/510 (64.1%)
     - 103/210 (49.0%)
     - fails
   * - cube_path
     - 622/630 (98.7%)
     - 246/259 (95.0%)
     - passes
   * - lane
     - 1081/1084 (99.7%)
     - 406/412 (98.5%)
     - passes
   * - control_packetizer
     - 858/858 (100%)
     - 367/370 (99.2%)
     - passes
   * - infrastructure
     - 208/209 (99.5%)
     - 118/121 (97.5%)
     - passes
   * - total
     - 3458/3655 (94.6%)
     - 1367/1506 (90.8%)
     - passes

The transform figure holds only ``lmj_dwt_along``, ``lmj_lift`` and the
register test. With the spectral and cross-track testbenches built with
``--coverage-line`` (a copy of their runner changed as described below),
``lmj_dwt_spectral`` reaches 208/211 lines and 96/97 branches,
``lmj_dwt_cross`` 139/142 and 66/67, and the unit 504/510 (98.8%) and
208/210 (99.0%).

The cube path figure counts points of the engine's register run that come
from a binary built before the cube writer was last edited, because the
top-level binary is not rebuilt when an RTL file changes. Its uncovered lines
in ``lmj_cube_writer`` are therefore not real gaps.

Gaps
----

.. list-table::
   :header-rows: 1

   * - Unit
     - Uncovered
     - Test that would close it
   * - ingest
     - a head entry while no stripe is open, an abort of a stripe that never
       started, fill at the clock a stripe starts, an overflow drop of a
       stripe already dropped for want of a buffer, a line start past the
       job outside a line, the idle counter at its top
     - sensor lines before the grant and after a drop, an overflow during a
       stripe that was refused a buffer, a long idle gap inside a line
   * - transform
     - all of ``lmj_dwt_spectral`` and ``lmj_dwt_cross`` in the tree, and
       with data the drop of a pending tail (``tail_drop``) in both
     - the runner change below, and an abort marker that arrives while a
       stripe's tail is still draining
   * - lane
     - read-back of an octree word through the fill port, the hull record
       header held by ``out_ready``, ``WrClose`` with a full beat or burst
       FIFO, an AW held by the LPDDR port in the stream arbiter, one branch
       of the walker, a subband past the weight table
     - a loader read-back of octree words, back-pressure on the record and
       write paths, and an assertion that the subband is below 22 so the last
       can be excluded
   * - control_packetizer
     - a statistics counter at its top, the loader refusing a job in
       ``StateSend``, a stalled word during the packet header
     - a counter forced near its top in the control testbench, job and word
       back-pressure
   * - infrastructure
     - the single-row case of a macro-backed ``lmj_ram_1r1w`` (both
       ``Rows > 1`` ternaries), a completed stripe in the engine
       (``coef_done``)
     - a single-row regfile RAM in the common testbench, a passing top-level
       test
