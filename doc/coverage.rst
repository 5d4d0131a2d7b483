Code coverage
=============

Line and branch coverage of the RTL is measured by Verilator in the unit
testbenches and the top-level testbench. Every Verilator test run writes its
own data file under ``$(BUILD)``. ``make coverage`` depends on ``make test``,
so in one make call each test runs once, and then merges the data files with
``verilator_coverage``. The merged data and its line and branch reports, in
lcov format, are written to ``$(BUILD)/coverage/``. ``dv/coverage/summary.py``
sums the reports per unit and in total. ``make coverage-report`` merges and
sums the data already present without running any test.

The target fails when the total is below 90% of lines or below 90% of
branches, when a data file that a test should have written is missing or
cannot be read, and when an exclusion matches no measured point. A line is a
source line inside a block that Verilator counts. A branch is an entry of the
branch report, that is one arm of an ``if``, ``case`` or conditional operator
on one of the lines of its block. Testbenches and the memory macro models in
``rtl/macros/`` are not measured.

=================== ==========================================
Unit                Sources
=================== ==========================================
ingest              ``rtl/ingest/``
transform           ``rtl/dwt/``
cube_path           ``rtl/cube/``
lane                ``rtl/lane/``
control_packetizer  ``rtl/ctrl/``
infrastructure      ``rtl/common/``, ``rtl/top/``, ``rtl/lmj_pkg.sv``
=================== ==========================================

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with a file
pattern, a kind, the text that starts it and the reason. The summary lists
each one with the number of points it removes. A ``region`` runs from a
preprocessor directive to its ```else`` or ```endif``, a ``function`` from
its declaration to ``endfunction``, and a ``line`` covers the lines that hold
the text. The following are excluded:

* ```ifndef SYNTHESIS`` regions, which hold assertions and their helper
  registers and are not synthesized.
* The functions of ``lmj_ac_coder`` that build its constant state tables,
  which run only at elaboration.
* The ``default`` arms of state machine cases that name every value of their
  state type, which cannot be reached.
* The case arms of ``lmj_pass_slope`` that hold a ``return``, which run but
  are never counted by Verilator 5.052.
