Known issues
============

Each line is an open item of the current design or testbench, with its reason. Tests listed in ``dv/known_failures.txt`` still run in ``make test`` and are reported, but do not fail it. No test is listed there at present.

Weaknesses
----------

- That every accepted job eventually gets its completion is not proved. The sequencer proof shows that a job in flight always has a request, event or completion pending, and simulation checks that each pending step is taken.
- A claimed frame holds its soft-buffer slot from its load until the writeback has checked its CRC, about one decode longer than other frames. No unit waits for calibration, but a build with few slots (4 in the small build) has one slot less for that time while calibration is enabled. The throughput of the large build with calibration enabled has not been measured at the top level.
- Counts of a frame whose CRC passes while a derivation walks the classes are added when the walk ends, at most about 480 cycles later. The frame's CALIBRATED flag is set at once, so firmware that reads CAL_COUNT right after such a completion can see the counts without that frame.

Verification gaps
-----------------

- tb_top_large_smoke passes under the simulator on the calibration branch, but its Verilator binary, built from a clean folder, ends at once with a segmentation fault (exit -11, also with an unlimited stack), before printing anything. The same test passes under Verilator without the calibration unit. The cause has not been found, so the large build is not checked under Verilator with calibration in it.

- Mutant M036 (the reset value of ``column_valid_r`` in ks_cal_count) survives tb_calib. It is not visible at the ports of ks_calib, for the reason given in the mutation-test document, but it has no equivalence proof yet, so ``make mutants`` fails on it.

- The stored calibration counts are never driven to saturation, because that takes 2^32 counted bits. tb_calib checks the saturated count in the derivation through preset counts only, and the saturating add of the stored counts is checked by reading only.
- The top-level check that calibration reads only the slot it holds (design review finding 4) is active in every top-level test, but only the tb_top_cal tests enable calibration.
- The top-level calibration tests keep counts and derivations apart. A frame counted while a derivation holds the shadow tables, CLEAR during a count or a derivation, and a write of CAL_SCALE or CAL_MIN_COUNT during a derivation are not exercised at the top level. Neither is a frame threshold reached while a derivation is still busy, whose outcome the specification leaves open.
- The testbench cannot see the count itself. tb_top_cal_reset_count resets a fixed default-code frame 24, 60 and 120 cycles before the measured end of its claim, and these resets are taken to fall inside its count.
- CAL_FRAMES and the frame field of CAL_STATUS never saturate in simulation. The model's self-test checks saturated counts, a saturated class total and the frame threshold, but not the saturation of the frame counts.

- The top-level run at full rate with sense skew and slot occupancy (design review finding 11), and the top-level run of a dead die under full load with the throughput of other jobs measured (finding 6), have not been written. Finding 6 is covered by the sequencer's unit test only.
- The large build runs one short smoke test at the top level. The end-to-end tests run the small build with its one core.
- Line and branch coverage (``make coverage``) does not run in CI yet, although its last run passed (99.9% of lines, 99.5% of branches). Condition, toggle and state-machine coverage are not measured.
- ``make formal`` does not run in CI yet. Its last run passed in 7 min 24 s on a shared machine, and two runs at higher load failed because the slot and sequencer folders ran past their 600 s limit (section "Formal proofs" of the design document).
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

- Below FER 1e-2 the two-replica fixed-point curve flattens near 1e-3 (3, 3 and 2 frame errors in 2,500 at 1.5, 1.6 and 1.7 dB, make fer-floor). Each failure leaves one or two parity bits of degree 2 that both replicas read strongly wrong. Their merged LLR of 24 exceeds the largest check message of 22, so one weak check keeps them wrong. Clipping the message minima at 63 instead of 31 removes the floor at no cost near FER 1e-2, but needs 7-bit messages where the specification has 6. Weights of 3/4 for two replicas of weight 1 remove it at a cost of about 0.06 dB at FER 1e-2. A merge limit of 21 removes only part of it. A strong table entry of 11 or 10 removes none or part of it and moves the two-replica crossing up by 0.014 or 0.027 dB. No rule or reset value was changed.
- The crossings of FER 1e-2 rest on 5 to 37 frame errors a point (1,200 frames). The fewest, 5 errors at 1.325 dB on the two-replica sum-product curve, leave that crossing between 1.307 and 1.324 dB within the 95 % limits of that point alone.
