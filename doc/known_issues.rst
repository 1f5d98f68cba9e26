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

- In the load tests the flash back end streams a port at no more than 0.9 beats a cycle, so the run at a realistic SNR is held to about 960 cycles a codeword by the streams and does not show what the block would take from faster channel controllers. No port held tready low under a valid beat in any load run.
- Every slot stays held in the load tests, because the flash back end fills slots faster than the cores empty them and loaded slots wait for a core. The runs show that the cores do not wait for slots, but not how few slots the full rate needs.
- The flash back end never queues a packet behind one stalled past its transfer timeout, because it does not predict that the block then times out the queued packets as well. The timeouts of packets held behind another on their port are therefore not compared with the model. A large-build run of stall_resume without this rule failed on seed 1, because the block timed out the packets that the flash back end had queued on the stalled port, as the specification's timeout requires, and the scoreboard had predicted them delivered.
- The dead-die load test uses a TIMEOUT of 40,000 cycles, because each port of the flash back end streams its packets one after another and the transfer timeout must cover that queue.
- Line and branch coverage (``make coverage``) runs in CI on the Verilator runs of ``make test`` only. The four-state runs under the simulator add nothing to it, and condition, toggle and state-machine coverage are not measured.
- ``make formal`` runs in CI, but each proof task has a wall-clock limit of 600 s, so a machine loaded by other work can fail it by time-out alone. The proof helpers (h\_) have no simulator form.
- The stored calibration counts are never driven to saturation, because that takes 2^32 counted bits. tb_calib checks the saturated count in the derivation through preset counts only, and the saturating add of the stored counts is checked by reading only.
- The top-level check that calibration reads only the slot it holds (design review finding 4) is active in every top-level test, but only the tb_top_cal tests enable calibration. Against the calibration unit as last merged, the nine small-build tests passed under both simulators and the nine large-build tests under the simulator.
- The top-level tests cal_during_derive, cal_clear and cal_busy_settings, which passed on both builds under both simulators, run a frame whose CRC passes while a derivation holds the shadow tables, a frame counted while a derivation waits for firmware's lock, a frame threshold reached by a held frame, CLEAR during a count and during a derivation, and writes of CAL_SCALE and CAL_MIN_COUNT while BUSY, before and after the tables are taken. The testbench cannot see a CRC verdict, so a frame is taken as held when its data is written while calibration holds the tables and CAL_FRAMES had not moved when they were taken. Not exercised are more than one frame held by one derivation, because a held frame stays claimed (CAL_STATUS bit 1) until it is added, and CLEAR or a register write in the cycle of a count's addition or of the take, where the order is free. CLEAR during a count was only seen to act before the frame's counts were added, never after.
- The top-level test cal_wait_threshold, which passed on both builds under both simulators (``make test-one TB="tb_top_cal_wait_threshold tb_top_large_cal_wait_threshold"``), counts two frames while firmware's lock holds a derivation back, once reaching a CAL_FRAME_THRESHOLD of 2 and once below a threshold of 3, on both builds. It does not count a frame in the cycle in which the derivation takes the tables, and it reads the active tables of the first of two back-to-back derivations only for the two classes it derives, because the second derivation swaps about 480 cycles later. The model clears the frames since the last derivation as soon as a frame reaches the threshold, so while the derivation still waits the test expects the field to read the threshold, as the specification has it.
- The testbench cannot see the count itself. tb_top_cal_reset_count resets a fixed default-code frame 24, 60 and 120 cycles before the measured end of its claim, and these resets are taken to fall inside its count.
- CAL_FRAMES and the frame field of CAL_STATUS never saturate in simulation. The model's self-test checks saturated counts, a saturated class total and the frame threshold, but not the saturation of the frame counts.
- The equivalence proofs of mutants M018, M020 and M021 are not rerun by ``make mutants``, which counts their committed results. ``make mutant-proofs`` reruns them in about 40 minutes.
- tb_front_end has no case with two failed completion writes retried back to back, and tb_writeback has no destination whose page number carries across address bit 38. Both were run once as directed tests outside the suite when the paths were retimed.
- The Verilator builds of the two top-level testbenches dominate CI. Runs of ``.ci/run`` on a machine with 8 cores took 32 and 23 minutes in all, and 26 and 31 minutes with the tests added since, the last one while other work used the machine. In the first, the build of tb_top_small took 17 minutes and that of tb_top_large 19, while the unit builds took 1 to 4 minutes each. A machine with 2 cores will take several times as long.
- The load tests and the tests of the large build add about 1,070 seconds of simulator time to ``make test``, the longest run being tb_top_large_load_dead_die at 221 seconds, and about 1,390 seconds of Verilator time, the longest run being tb_top_large_load at 444 seconds. All of them passed under Verilator. They share the Verilator build of tb_top_large with tb_top_large_smoke, so they add no build. The large-build forms of crc_fail, reject, cq_full, die_contention, random_init, late_response, flash_errors, host_errors and stall_resume add about 130 seconds of simulator time and about a minute of Verilator time to these figures.
- The top-level Verilator builds have a limit of 3,600 s, which a machine loaded by other work can exceed (in ``make test`` the C++ compile of tb_top_small has run for over an hour there), and every top-level test then fails under Verilator. A build that hits the limit leaves its compiler processes running, because the test runner ends only the Verilator process.

Implementation
--------------

- ks_soft_buffer has not been laid out. With the flow's macro placer its 96 macros took 19 minutes to place and the power grid failed on two rail segments between macros. With the macros set in a grid the power grid was built, but global placement had not converged after 26 minutes and the run was stopped. The best figure is its synthesis estimate (+48 ps). It is left out of the units of ``make pnr``.
- ks_dec_core has not been laid out. Both attempts of ``make pnr-unit UNIT=ks_dec_core`` placed the 224,100 cells and 291 macros and built the clock tree, and global routing then failed with congestion around the forwarding stage, where the posterior memory and four write stages, each 2,048 bits wide, meet the shifter. The better attempt, with the macro columns cut by streets, 25% utilization and a placement density of 0.40, ended with 344,026 tracks of overflow and 9.7% of the die above what detailed routing can fill. Its best timing figure is a setup slack of +23.3 ps at WC after the clock tree, on estimated wires. It is left out of ``make pnr``, and no equivalence check of a routed decoder core was run.
- The logic of ks_top around its units (the reset register, the port gates and the OR of the register responses) has not been laid out on its own, nor has ks_large or ks_small as a whole.
- Timing of ks_small is not closed. On the current RTL the synthesis estimate at the slow corner meets the 600 MHz clock in ks_large with 34 ps to spare (``make synth``), its latest path being the first adder level of the calibration class total, but misses it in ks_small by 31 ps (``make synth-unit UNIT=ks_small``) on the second level of the same adder tree. The estimate report of ks_small also gives -6 ps on the path from the reset register of ks_top through the reset gate of the front end to o_csr_awready. Before the reset was registered in ks_top, ks_large missed by 59 ps on the path from i_rst_n through the reset fanout, and with only the reset registered it missed by 91 ps on the path from the head of the decoder schedule queue to the issue counters, which is now cut by a register. A second synthesis of ks_small on the same RTL gave the same -31 ps. On that path synthesis chose a ripple-carry adder of 33 bits, and ks_calib laid out alone, with the same adder tree, meets setup at WC with 143.7 ps to spare (``make pnr-unit UNIT=ks_calib``). The estimate of ks_large moves by tens of picoseconds between runs. Two rounds of RTL changes were made for the clock in this state of the design (the registered reset, then the queue head and the adder tree), and ks_small's -31 ps is the best figure of the small build.
- The netlist simulation covers one top-level test on the synthesized ks_small, without cell delays. No routed netlist has been simulated.
- The macro Liberty files have a typical corner only, which stands in for both corners.
- The block is not released. A release needs every unit laid out by ``make pnr`` without violations and with no negative slack, each routed netlist proved equal to its RTL, and timing closed. Thirteen units passed ``make pnr-unit`` and ``make equiv-unit`` one by one (``make pnr`` as a whole was not run), but the soft buffer and the decoder core did not finish their layouts, the logic of ks_top around its units was not laid out, and the synthesis estimate of ks_small misses the clock, as the lines above say.

Figures
-------

- Below FER 1e-2 the two-replica fixed-point curve flattens near 1e-3 (3, 3 and 2 frame errors in 2,500 at 1.5, 1.6 and 1.7 dB, make fer-floor). Each failure leaves one or two parity bits of degree 2 that both replicas read strongly wrong. Their merged LLR of 24 exceeds the largest check message of 22, so one weak check keeps them wrong. Clipping the message minima at 63 instead of 31 removes the floor at no cost near FER 1e-2, but needs 7-bit messages where the specification has 6. Weights of 3/4 for two replicas of weight 1 remove it at a cost of about 0.06 dB at FER 1e-2. A merge limit of 21 removes only part of it. A strong table entry of 11 or 10 removes none or part of it and moves the two-replica crossing up by 0.014 or 0.027 dB. No rule or reset value was changed.
- The crossings of FER 1e-2 rest on 5 to 37 frame errors a point (1,200 frames). The fewest, 5 errors at 1.325 dB on the two-replica sum-product curve, leave that crossing between 1.307 and 1.324 dB within the 95 % limits of that point alone.
