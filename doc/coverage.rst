========
Coverage
========

Line and branch coverage is measured with Verilator on the top-level tests of
``dv/tests.list`` that carry the ``coverage`` flag, with the bound checkers
compiled in and their assertions on. Tests in ``dv/known_issues.list`` are
left out. Files under ``rtl/`` count, the checkers included.

Running it
==========

You run ``make coverage`` from the top of the repository. It builds the
testbench once, runs every flagged test on its seed and merges the data into
``build/coverage/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - Lines and branches hit per file, and the totals
   * - ``cover_points.txt``
     - Hits of every ``cover property`` of the checkers, summed over runs and instances
   * - ``annotated/``
     - The sources with the count of each line
   * - ``logs/``
     - One log per run

The build takes most of the time. Set ``MZ_COVERAGE_CXX_OPT=-O0`` to compile
the testbench without optimization, which shortens the build on a loaded
machine and does not change what is counted.

Pass criteria
=============

``make coverage`` passes when every run passes with its assertions on, at
least 90% of the lines and 90% of the branches are hit, and every cover
point of the checkers is reached at least once, except those listed in
``dv/coverage_known.list`` with their reasons, which are reported as known
misses. A run that fails, a missing data file and a checker without cover data
all fail the target. No line or branch is excluded.

The last run (``make coverage``) hit 97.8% of the lines (8,607 of 8,805) and
98.0% of the branches (5,154 of 5,260), and reached 3 of the 6 cover points. The three that it missed are the
timer checker's backlog points, which stand in the known list.

Assertions in Verilator
=======================

Verilator 5.052 gives every iteration of a generate loop the ``$past``
register of the first iteration, so ``$past`` and ``$stable`` inside a
generate loop compare each iteration with the first one. The simulator does
not share them. A checker that needs the previous value
per loop iteration keeps it in registers of its own, as ``mz_sess_chk`` does
for the committed sequence and record numbers.
