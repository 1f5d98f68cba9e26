Known issues
============

Each line is an open item of the current design or testbench, with its reason. Tests listed in ``dv/known_failures.txt`` still run in ``make test`` and are reported, but do not fail it.

Features not built
------------------

- The decoder core has no bypass. A read of a column with a pending write waits until the write has committed to RAM. The default code's schedule keeps such waits out of the back-to-back figure (4,662 cycles a codeword), but codes whose neighbouring layers share columns written late and read early decode more slowly.

Failing tests
-------------

- The nine large-build calibration tests (tb_top_cal_*_large) fail under Verilator. The binary of their top module tb_top_large_cal builds, but ends with a segmentation fault before it prints anything, also with an unlimited stack. The cause has not been found, and whether tb_top_large_smoke, which uses the same harness on the same build, has the same fault was not checked. The same tests run under the simulator.

Weaknesses
----------

- The slot allocator's free list always takes back the lowest-numbered returnable slot, so a released slot can wait without limit while lower slots are granted and released within a few cycles each. The sequencer holds a slot for at least its transfers, so this needs flash failures within a few cycles of a grant. The return-bound proof assumes slots are held at least NUM_SLOTS - 3 cycles. A round-robin or FIFO return would bound it.
- That every accepted job eventually gets its completion is not proved. The sequencer proof shows that a job in flight always has a request, event or completion pending, and simulation checks that each pending step is taken.

- A claimed frame holds its soft-buffer slot from its load until the writeback has checked its CRC, about one decode longer than other frames. No unit waits for calibration, but a build with few slots (4 in the small build) has one slot less for that time while calibration is enabled. The throughput of the large build with calibration enabled has not been measured at the top level.
- Counts of a frame whose CRC passes while a derivation walks the classes are added when the walk ends, at most about 480 cycles later. The frame's CALIBRATED flag is set at once, so firmware that reads CAL_COUNT right after such a completion can see the counts without that frame.

Verification gaps
-----------------

- Mutant M032 (the reset value of ``column_valid_r`` in ks_cal_count) survives tb_calib. It is not visible at the ports of ks_calib, for the reason given in the mutation-test document, but it has no equivalence proof yet, so ``make mutants`` fails on it.

- The stored calibration counts are never driven to saturation, because that takes 2^32 counted bits. tb_calib checks the saturated count in the derivation through preset counts only, and the saturating add of the stored counts is checked by reading only.
- The top-level check that calibration reads only the slot it holds (design review finding 4) is active in every top-level test, but only the tb_top_cal tests enable calibration. Against the calibration unit as last merged, the nine small-build tests passed under both simulators and the nine large-build tests under the simulator.
- The top-level calibration tests keep counts and derivations apart. A frame counted while a derivation holds the shadow tables, CLEAR during a count or a derivation, and a write of CAL_SCALE or CAL_MIN_COUNT during a derivation are not exercised at the top level. Neither is a frame threshold reached while a derivation is still busy, whose outcome the specification leaves open.
- The testbench cannot see the count itself. tb_top_cal_reset_count resets a fixed default-code frame 24, 60 and 120 cycles before the measured end of its claim, and these resets are taken to fall inside its count.
- CAL_FRAMES and the frame field of CAL_STATUS never saturate in simulation. The model's self-test checks saturated counts, a saturated class total and the frame threshold, but not the saturation of the frame counts.

- The top-level run at full rate with sense skew and slot occupancy (design review finding 11), and the top-level run of a dead die under full load with the throughput of other jobs measured (finding 6), have not been written. Finding 6 is covered by the sequencer's unit test only.
- The large build runs one short smoke test at the top level. The end-to-end tests run the small build with its one core.
- Line and branch coverage (``make coverage``) does not run in CI yet, although its last run passed (99.9% of lines, 99.5% of branches). Condition, toggle and state-machine coverage are not measured.
- ``make formal`` does not run in CI yet. It passes in one to four minutes.
- The equivalence proofs of mutants M018, M020 and M021 are not rerun by ``make mutants``, which counts their committed results. ``make mutant-proofs`` reruns them in about 40 minutes.
- tb_front_end has no case with two failed completion writes retried back to back, and tb_writeback has no destination whose page number carries across address bit 38. Both were run once as directed tests outside the suite when the paths were retimed.
- Each Verilator build takes 1 to 5 minutes, which dominates ``make test``.

Implementation
--------------

- Layout has been run on ks_dispatcher alone. ks_front_end met timing after global routing, but the detailed router left 568 violations at the pins of a fakeregfile_128x64 macro against the power grid, so units with macros need a floorplan or power-grid change before ``make pnr`` can pass. There is no ``make pnr`` target yet, and no gate-level simulation, fast-corner hold or equivalence check of any netlist other than ks_dispatcher's has been run.
- The setup slack of ks_large at the slow corner is +5 ps in the synthesis estimate, and it moves by tens of picoseconds between runs, so the margin is thin.
- The macro Liberty files have a typical corner only, which stands in for both corners.

Figures
-------

- The sum-product decoder saw no frame error at 1.4 dB with two replicas, so its FER 1e-2 crossing is extended from the slope between 1.2 and 1.3 dB.
- Below FER 1e-2 the two-replica fixed-point curve flattens near 2e-3, partly from a weight of 1/2 given to one of two equal replicas by a chance difference in syndrome weight.
