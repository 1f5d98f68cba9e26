Code coverage
=============

Line and branch coverage of the RTL is measured with Verilator (5.052), because the simulator of the regression counts neither. Every Verilator build of ``make test`` is made with line coverage, and every Verilator run writes its coverage data into the test's own folder. ``make coverage`` merges the data of the tests that pass, reports each RTL file and each unit, and checks the cover points of the test plan. It runs in CI after ``make test``.

Reuse of the test run
---------------------

``make coverage`` asks the test runner for each build again, with the same command. Verilator skips a build whose command and source files are unchanged, so after ``make test`` this costs a second or two a build, and a changed source is rebuilt. The test runner records, for each Verilator run, the SHA-1 of the binary, the command line and the verdict. The data of a run is taken only when the binary and the command line are the same as the coverage target's own; otherwise the target runs the test itself. The run of a failing test is reused with its verdict, and its data is never merged. The target prints how many runs it took from the test run.

Pass criteria
-------------

``make coverage`` fails unless every one of these holds:

- at least 90% of the lines and 90% of the branches in scope are hit,
- every cover point of the test plan is reached by its own test, as often as the plan requires, in a run that passed,
- every test passes, or is listed as a known failure,
- every RTL file in scope is compiled by at least one test,
- every exclusion matches its source line and removes at least one coverage point,
- every line of the merged coverage data and every ``cover`` line of the test logs is parsed, and the lcov report is written.

Scope
-----

Every .sv file below rtl/ is in scope, with two exceptions. The simulation models of the memory macros (rtl/common/macros) stand in for hard macros and are never synthesized from this RTL, so they are left out. Code between ```ifndef SYNTHESIS`` and its ```endif`` (assertions and the logic that only feeds them) is left out, because synthesis never reads it. Testbenches and the C model are not counted. A new RTL file or a new test of ``dv/tests.list`` is measured without a change to the script.

Points are merged by source position over every instance and every build, so a line is hit if any instance reached it in any passing test. Code in a generate branch that no build elaborates has no coverage point and does not appear in the figures. Tests with a random start state can reach the default arm of a state machine before reset, and such a hit counts.

What is counted
---------------

Verilator places coverage points on statements, not on expressions. A line counts when at least one coverage point covers it, and it is hit when one of those points was reached in a passing test. Statements in always, initial and function bodies carry points, and so does every assignment that contains a ?: operator. A continuous assignment without ?: carries no point, so it is in neither the hit nor the total count.

A branch is one arm of a decision. The following arms are counted:

- the then and else arms of every if statement, including the implied else of an if without one,
- every case item, default included,
- both results of every ?: operator.

Verilator gives no point to an arm whose only statement reports an error ($error, $fatal). Condition and expression coverage (``--coverage-expr``), toggle coverage and state machine coverage are not measured.

Exclusions
----------

The exclusion list (``dv/coverage/exclusions.txt``) holds only code that no input sequence can reach once reset has been applied. Each entry gives the file, the line range, the text expected on its first line and the reason. An entry without a reason is refused. The list has seven entries, all default arms of case statements over state registers that only ever hold named values.

Cover points
------------

The top-level testbench prints one line (``cover NAME: N``) for every cover point that it reached. The script reads every list-table of the test plan whose first column is ``test`` and which has a column of required cover points, so a new test row or a new table of the plan is collected without a change to the script. The row of test NAME is checked against the test of ``dv/tests.list`` named NAME or tb_top_NAME, or else the one run with +test=NAME. A row with no such test fails the target. The cells are expanded as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cell
     - cover points
   * - ``status 4 and causes 1 to 8``
     - status 4 and reject cause 1 to reject cause 8
   * - ``outcomes short and long``
     - replica outcome OUT_SHORT and replica outcome OUT_LONG
   * - ``completion ring wrap (twice)``
     - completion ring wrap, reached at least twice
   * - ``none``
     - no cover point

Any other item is the name of one cover point. The current plan expands to 122 distinct points over 72 test entries.

Results
-------

The figures below were measured by ``make coverage`` on the test runs of a run of ``.ci/run`` on a machine with 8 cores. In that run every other target passed, and coverage failed on two exclusions whose lines had moved. They were given their new lines and ``make coverage`` was run again on the same test runs, which it passed. All 102 Verilator runs were taken from ``make test``, and every cover point of the test plan was reached.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - lines hit
     - branches hit
   * - calib
     - 328 of 329 (99.7%)
     - 197 of 199 (99.0%)
   * - common
     - 105 of 105 (100.0%)
     - 72 of 72 (100.0%)
   * - dec
     - 381 of 382 (99.7%)
     - 164 of 165 (99.4%)
   * - front
     - 311 of 313 (99.4%)
     - 216 of 218 (99.1%)
   * - ingest
     - 793 of 793 (100.0%)
     - 387 of 389 (99.5%)
   * - mapper
     - 229 of 229 (100.0%)
     - 128 of 128 (100.0%)
   * - seq
     - 548 of 548 (100.0%)
     - 238 of 240 (99.2%)
   * - top
     - 6 of 6 (100.0%)
     - 2 of 2 (100.0%)
   * - wb
     - 171 of 171 (100.0%)
     - 107 of 108 (99.1%)
   * - total
     - 2,872 of 2,876 (99.9%)
     - 1,511 of 1,521 (99.3%)

Seventeen files hold no coverage point, because they contain only packages, instances, generate loops and continuous assignments without ?:. Seven exclusions and twelve assertion-only regions remove 67 coverage points.

The code that no test reached is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - place
     - not reached
   * - ks_front_end.sv, lines 172 and 173
     - Both clamps of the ring size. No test writes a ring size below the minimum or above the maximum.
   * - ks_calib.sv, line 365
     - The saturation of a stored count, which needs 2^32 counted bits.
   * - ks_calib.sv, line 403
     - The default branch of the derivation state, whose four states fill its two bits.
   * - ks_dec_spine.sv, line 106
     - A start for a buffer that is still free, with no load before it. The dispatcher always loads a buffer before it starts it.
   * - ks_ingest_syndrome.sv, line 222
     - A finished syndrome count that waits because the result FIFO is full.
   * - ks_seq_regs.sv, line 150
     - A CSR read of the recipe table in a cycle in which the sequencer reads it.
   * - ks_seq_regs.sv, line 158
     - A DIE_UNBLOCK write that is not acknowledged in its first cycle.
   * - ks_soft_buffer.sv, line 216
     - The guard of a group of four slices that the slot count does not fill. Both builds fill every group (16 and 4 slots).
   * - ks_writeback.sv, line 223
     - A converged frame whose data read must wait for the DMA of the previous frame.

What was not run
----------------

- The runs under the simulator (four-state, as in ``make test``) do not contribute to the figures.
- The items that the test plan lists as not covered yet are not exercised.
