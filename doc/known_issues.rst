Known issues
============

Each line is an open item of the current design or testbench, with its reason. Tests listed in ``dv/known_failures.txt`` still run in ``make test`` and are reported, but do not fail it. No test is listed there at present.

Weaknesses
----------

- That every accepted job eventually gets its completion is not proved. The sequencer proof shows that a job in flight always has a request, event or completion pending, and simulation checks that each pending step is taken.
- A claimed frame holds its soft-buffer slot from its load until the writeback has checked its CRC, about one decode longer than other frames. No unit waits for calibration, but a build with few slots (4 in the small build) has one slot less for that time while calibration is enabled. The large build's load test with calibration enabled keeps 1,165.5 cycles a codeword (make test-one TB=tb_top_large_load_cal).
- Counts of a frame whose CRC passes while a derivation walks the classes are added when the walk ends, at most about 480 cycles later. The frame's CALIBRATED flag is set at once, so firmware that reads CAL_COUNT right after such a completion can see the counts without that frame.

Verification gaps
-----------------

- The tests crc_fail, reject, cq_full, die_contention, random_init, late_response, flash_errors, host_errors and stall_resume run on the small build only.
- In the load tests the flash back end streams a port at no more than 0.9 beats a cycle, so the run at a realistic SNR is held to about 960 cycles a codeword by the streams and does not show what the block would take from faster channel controllers. No port held tready low under a valid beat in any load run.
- Every slot stays held in the load tests, because the flash back end fills slots faster than the cores empty them and loaded slots wait for a core. The runs show that the cores do not wait for slots, but not how few slots the full rate needs.
- The dead-die load test uses a TIMEOUT of 40,000 cycles, because each port of the flash back end streams its packets one after another and the transfer timeout must cover that queue.
- Line and branch coverage (``make coverage``) runs in CI on the Verilator runs of ``make test`` only. The four-state runs under the simulator add nothing to it, and condition, toggle and state-machine coverage are not measured.
- ``make formal`` runs in CI, but each proof task has a wall-clock limit of 600 s, so a machine loaded by other work can fail it by time-out alone. The proof helpers (h\_) have no simulator form.
- The stored calibration counts are never driven to saturation, because that takes 2^32 counted bits. tb_calib checks the saturated count in the derivation through preset counts only, and the saturating add of the stored counts is checked by reading only.
- The top-level check that calibration reads only the slot it holds (design review finding 4) is active in every top-level test, but only the tb_top_cal tests enable calibration. Against the calibration unit as last merged, the nine small-build tests passed under both simulators and the nine large-build tests under the simulator.
- The top-level calibration tests keep counts and derivations apart. A frame counted while a derivation holds the shadow tables, CLEAR during a count or a derivation, and a write of CAL_SCALE or CAL_MIN_COUNT during a derivation are not exercised at the top level. Neither is a frame threshold reached while a derivation is still busy, whose outcome the specification leaves open.
- The testbench cannot see the count itself. tb_top_cal_reset_count resets a fixed default-code frame 24, 60 and 120 cycles before the measured end of its claim, and these resets are taken to fall inside its count.
- CAL_FRAMES and the frame field of CAL_STATUS never saturate in simulation. The model's self-test checks saturated counts, a saturated class total and the frame threshold, but not the saturation of the frame counts.
- tb_top_random_init runs with seed 1 in ``make test``. Run by hand under the simulator with seeds 2 to 5 of the random initial state, it passed with seeds 2 to 4, and with seed 5 the writeback assertion a_returns_expected fails from cycle 108 on (457 assertion errors, while the test's own checks pass). The RTL before the reset was registered in ks_top fails in the same way with that seed, and the cause has not been found.
- The equivalence proofs of mutants M018, M020 and M021 are not rerun by ``make mutants``, which counts their committed results. ``make mutant-proofs`` reruns them in about 40 minutes.
- tb_front_end has no case with two failed completion writes retried back to back, and tb_writeback has no destination whose page number carries across address bit 38. Both were run once as directed tests outside the suite when the paths were retimed.
- The Verilator builds of the two top-level testbenches dominate CI. Two runs of ``.ci/run`` on an otherwise idle machine with 8 cores took 32 and 23 minutes in all. In the first, the build of tb_top_small took 17 minutes and that of tb_top_large 19, while the unit builds took 1 to 4 minutes each. A machine with 2 cores will take several times as long.
- The load tests and the tests of the large build add about 1,070 seconds of simulator time to ``make test``, the longest run being tb_top_large_load_dead_die at 221 seconds, and about 1,390 seconds of Verilator time, the longest run being tb_top_large_load at 444 seconds. All of them passed under Verilator. They share the Verilator build of tb_top_large with tb_top_large_smoke, so they add no build.
- The top-level Verilator builds have a limit of 3,600 s, which a machine loaded by other work can exceed (in ``make test`` the C++ compile of tb_top_small has run for over an hour there), and every top-level test then fails under Verilator. A build that hits the limit leaves its compiler processes running, because the test runner ends only the Verilator process.

Implementation
--------------

- ks_soft_buffer has not been laid out. With the flow's macro placer its 96 macros took 19 minutes to place and the power grid failed on two rail segments between macros. With the macros set in a grid the power grid was built, but global placement had not converged after 26 minutes and the run was stopped. The best figure is its synthesis estimate (+48 ps). It is left out of the units of ``make pnr``.
- The decoder core, the LLR tables, the writeback, the dispatcher, the slot allocator, the calibration unit and ks_top have not been laid out with ``make pnr``, nor has ks_large or ks_small as a whole. The dispatcher's layout is from an earlier RTL and flow.
- Timing of ks_small is not closed. On the current RTL the synthesis estimate at the slow corner meets the 600 MHz clock in ks_large with 34 ps to spare (``make synth``), its latest path being the first adder level of the calibration class total, but misses it in ks_small by 31 ps (``make synth-unit UNIT=ks_small``) on the second level of the same adder tree. The estimate report of ks_small also gives -6 ps on the path from the reset register of ks_top through the reset gate of the front end to o_csr_awready. Before the reset was registered in ks_top, ks_large missed by 59 ps on the path from i_rst_n through the reset fanout, and with only the reset registered it missed by 91 ps on the path from the head of the decoder schedule queue to the issue counters, which is now cut by a register. Each of these figures is from one run, and the estimate moves by tens of picoseconds between runs.
- The netlist simulation covers one top-level test on the synthesized ks_small, without cell delays. No routed netlist has been simulated.
- Equivalence checking runs without the inner stages of synthesis as hints on units with macros, because the stages name the macros by their Liberty cells and the job compares them as black boxes. The proofs of the routed front end and code table passed without them in under a minute, but that of ks_seq was still searching after 26 minutes and was stopped, so the routed ks_seq has not been proved equal to its RTL.
- The macro Liberty files have a typical corner only, which stands in for both corners.
- The block is not released. A release needs every unit laid out by ``make pnr`` without violations and with no negative slack, each routed netlist proved equal to its RTL, and timing closed, and the lines above show that none of these holds yet.

Figures
-------

- Below FER 1e-2 the two-replica fixed-point curve flattens near 1e-3 (3, 3 and 2 frame errors in 2,500 at 1.5, 1.6 and 1.7 dB, make fer-floor). Each failure leaves one or two parity bits of degree 2 that both replicas read strongly wrong. Their merged LLR of 24 exceeds the largest check message of 22, so one weak check keeps them wrong. Clipping the message minima at 63 instead of 31 removes the floor at no cost near FER 1e-2, but needs 7-bit messages where the specification has 6. Weights of 3/4 for two replicas of weight 1 remove it at a cost of about 0.06 dB at FER 1e-2. A merge limit of 21 removes only part of it. A strong table entry of 11 or 10 removes none or part of it and moves the two-replica crossing up by 0.014 or 0.027 dB. No rule or reset value was changed.
- The crossings of FER 1e-2 rest on 5 to 37 frame errors a point (1,200 frames). The fewest, 5 errors at 1.325 dB on the two-replica sum-product curve, leave that crossing between 1.307 and 1.324 dB within the 95 % limits of that point alone.
