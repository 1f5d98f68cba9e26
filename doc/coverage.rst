Code coverage
=============

Line and branch coverage of the RTL is measured with Verilator (5.052), because the simulator of the regression counts neither. ``make coverage`` builds every test of ``dv/tests.list`` with Verilator's line coverage, runs it on its own seed, merges the data of the tests that pass and reports each RTL file and each unit. Tests that share a file list and a top module share one build. The target fails if the total is below 90% of lines or 90% of branches, if a cover point of the test plan is not reached, if a test fails that is not listed as a known failure, or if an exclusion no longer matches the source. The data of a failing test is never merged.

What is counted
---------------

Verilator places coverage points on statements, not on expressions. A line counts when at least one coverage point covers it, and it is hit when one of those points was reached in a passing test. Statements in always, initial and function bodies carry points, and so does every assignment that contains a ?: operator. A continuous assignment without ?: carries no point, so it is in neither the hit nor the total count.

A branch is one arm of a decision. The following arms are counted:

- the then and else arms of every if statement, including the implied else of an if without one,
- every case item, default included,
- both results of every ?: operator.

Verilator gives no point to an arm whose only statement reports an error ($error, $fatal). Condition and expression coverage (``--coverage-expr``), toggle coverage and state machine coverage are not measured.

Every .sv file below rtl/ is in scope, with two exceptions. The simulation models of the memory macros (rtl/common/macros) stand in for hard macros and are never synthesized from this RTL, so they are left out. Code between ```ifndef SYNTHESIS`` and its ```endif`` (assertions and the logic that only feeds them) is left out, because synthesis never reads it. Testbenches and the C model are not counted. Points are merged by source position over every instance and every build, so a line is hit if any instance reached it in any passing test. Code in a generate branch that no build elaborates has no coverage point and does not appear in the figures. Tests with a random start state can reach the default arm of a state machine before reset, and such a hit counts.

Exclusions
----------

The exclusion list (``dv/coverage/exclusions.txt``) holds only code that no input sequence can reach once reset has been applied. Each entry gives the file, the line range, the text expected on its first line and the reason. An entry whose text does not match its line, or whose range holds no coverage point, fails the target, so an entry cannot drift onto other code after an edit. The list has seven entries, all default arms of case statements over state registers that only ever hold named values. Together with seven assertion-only regions they remove 28 coverage points.

Results
-------

The figures below were measured by ``make coverage`` on commit 0c8a319, where every test of the test list passed under Verilator.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - lines hit
     - branches hit
   * - common
     - 96 of 96 (100.0%)
     - 68 of 68 (100.0%)
   * - dec
     - 309 of 310 (99.7%)
     - 128 of 129 (99.2%)
   * - front
     - 311 of 313 (99.4%)
     - 216 of 218 (99.1%)
   * - ingest
     - 774 of 774 (100.0%)
     - 385 of 386 (99.7%)
   * - mapper
     - 234 of 234 (100.0%)
     - 132 of 132 (100.0%)
   * - seq
     - 551 of 551 (100.0%)
     - 238 of 240 (99.2%)
   * - top
     - 9 of 9 (100.0%)
     - 4 of 4 (100.0%)
   * - wb
     - 168 of 168 (100.0%)
     - 104 of 105 (99.0%)
   * - total
     - 2,452 of 2,455 (99.9%)
     - 1,275 of 1,282 (99.5%)

Sixteen files hold no coverage point, because they contain only packages, instances, generate loops and continuous assignments without ?:.

The code that no test reached is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - place
     - not reached
   * - ks_front_end.sv, lines 172 and 173
     - Both clamps of the ring size. No test writes a ring size below the minimum or above the maximum.
   * - ks_dec_core.sv, line 73
     - A start for a buffer that is still free, with no load before it. The dispatcher always loads a buffer before it starts it.
   * - ks_ingest_syndrome.sv, line 222
     - A finished syndrome count that waits because the result FIFO is full.
   * - ks_seq_regs.sv, line 154
     - A CSR read of the recipe table in a cycle in which the sequencer reads it.
   * - ks_seq_regs.sv, line 162
     - A DIE_UNBLOCK write that is not acknowledged in its first cycle.
   * - ks_writeback.sv, line 211
     - A converged frame whose data read must wait for the DMA of the previous frame.

Cover points
------------

The top-level testbench prints one line (``cover NAME: N``) for every cover point that it reached. The coverage script expands the cover points column of the test plan into 36 distinct points over 47 test entries, and checks that each test reached its own points as often as the plan requires. In the measured run every point was reached by its own test, and none has a count of 0.

What was not run
----------------

- The calibration unit (rtl/calib) was added after the last coverage run, so it has not been measured.
- The runs under the simulator (four-state, as in ``make test``) do not contribute to the figures.
- The target is not yet part of CI. The measured run took 11 minutes on 8 cores shared with other jobs, most of it in the C++ compile of the two top-level builds.
