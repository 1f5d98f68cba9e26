Known issues
============

Each line is an open item of the current design or testbench, with its reason. Tests listed in ``dv/known_failures.txt`` still run in ``make test`` and are reported, but do not fail it. Two tests are listed there at present, tb_top_expiry_window and tb_top_large_expiry_window (see the first item of the weaknesses).

Weaknesses
----------

- The interface specification does not state when a packet counts as ended against the expiry of its transfer. The sequencer takes the end from the ingest report, which follows the last beat by 22 cycles on the test code (22 to 25 in tb_sense_path, seen by a probe outside the suite) and later on codes near the full-rate limits, and no upper bound of that delay is measured. It also does not state whether a packet whose last beat comes after the expiry counts in DROPPED_PACKETS, which depends on whether its last word is granted before the sequencer's close reaches the slot allocator. tb_top_expiry_window and tb_top_large_expiry_window sweep packet ends across the expiry window and fail against the window of the specification: a packet whose last beat is taken up to 13 cycles (small build) or 18 cycles (large build) before 1 TIMEOUT after its transfer can time out, and on the large build a packet whose last beat came a cycle after the latest expiry timed out without DROPPED_PACKETS counting it. The flash back end of the other tests keeps every transfer outcome 16 cycles clear of the window, fewer than the 18 cycles seen on the large build, so a packet that it settles as delivered could time out.
- That every accepted job eventually gets its completion is not proved. The sequencer proof shows that a job in flight always has a request, event or completion pending, and simulation checks that each pending step is taken.
- A claimed frame holds its soft-buffer slot from its load until the writeback has checked its CRC, about one decode longer than other frames. No unit waits for calibration, but a build with few slots (4 in the small build) has one slot less for that time while calibration is enabled. The large build's load test with calibration enabled keeps 1,165.5 cycles a codeword (make test-one TB=tb_top_large_load_cal).
- Counts of a frame whose CRC passes while a derivation walks the classes are added when the walk ends, at most about 480 cycles later. The frame's CALIBRATED flag is set at once, so firmware that reads CAL_COUNT right after such a completion can see the counts without that frame.
- Mutant M064 (the index width of ks_soft_buffer taken for one slot or more instead of more than one) is waived as equivalent at the shipped slot counts of 4 and 16, where both expressions give the same width. No eqy proof of the soft buffer was run, as its partitions would take hours. It is the only waiver.
- Deliberate test bugs on copies of the RTL (test plan, section "Deliberate test bugs on copies of the RTL") show what the soft buffer, ingest and allocator tests miss. A slot returned to the free list while a checked word is still on the write channel (the allocator ignoring the write-busy mask), a beat that needs the write register right behind a beat that is loading it, a syndrome queue held one entry late, and a rejected packet-end word left out of DROPPED_PACKETS pass every test. The first is probably invisible at the ports, because the word reaches its macro before a new owner can write or read the slot, and the third only loses a spare entry, but neither is proved. A transfer check against the slot table of the cycle before is caught only by an assertion of the allocator, fixed priority among the ports only by tb_soft_buffer with four ports, and a write granted while its slot is read only by the unit test of the soft buffer. Earlier, on copies of the allocator, an allocator that ignores a transfer close and one that returns a slot before its granted writes land both passed tb_top_stall_resume, tb_top_large_stall_resume and tb_sense_path.

Verification gaps
-----------------

- Under load with every port at one beat a cycle no run holds tready low, because on the default code the ingest keeps up (make test-one TB=tb_top_large_load_snr_full_rate). The block's own backpressure is exercised at the top level only by tb_top_backpressure and tb_top_large_backpressure, on codes whose columns exceed the full-rate limits, and not under load.
- A port's words held behind loads of their own slot cannot be produced at the top level except by stale packets. That case is tested at unit level (tb_soft_buffer) and at the sense-path level (tb_ingest_closed_word).
- Every slot stays held in every load run, because the flash back end fills slots faster than the cores empty them. The large parameter set keeps the cores' rate with 8, 6, 4 and even 2 slots (make load, tb_top_large_slots2_load_full_rate_long and the others). Where the rate falls with 1 slot or slower streams is not measured.
- The dead-die load test uses a TIMEOUT of 40,000 cycles, because each port of the flash back end streams its packets one after another and the transfer timeout must cover that queue. The back end starts a random one of the packets due on a port, so a packet can starve in a busy queue, and one such packet per run was held past its expiry and timed out as predicted.
- tb_dec_stop_in_flight stops frames in mid-iteration with the next codeword started, but its data checks do not find a commit of the slices squashed one cycle late, or one more register on the flip bits, both tried as deliberate test bugs on copies of the RTL. tb_dec_core finds both by data, and the assertion that the slices' copies of the commit agree finds the first. A dropped Z mask in the spine's OR of the slices' parity bits, with the OR kept, is not visible at the ports, because at Z of 128 the upper lanes repeat the lower ones.
- Line and branch coverage (``make coverage``) runs in CI on the Verilator runs of ``make test`` only. The four-state runs under the simulator add nothing to it, and condition, toggle and state-machine coverage are not measured.
- ``make formal`` runs in CI, but each proof task has a wall-clock limit of 600 s, so a machine loaded by other work can fail it by time-out alone. The proof helpers (h\_) have no simulator form.
- The stored calibration counts are never driven to saturation, because that takes 2^32 counted bits. tb_calib checks the saturated count in the derivation through preset counts only, and the saturating add of the stored counts, now split over two cycles, is checked by reading only.
- The top-level check that calibration reads only the slot it holds (design review finding 4) is active in every top-level test, but only the tb_top_cal tests enable calibration.
- cal_held_frames runs a stream of frames through three derivations on each build, and each derivation held exactly one frame, because a held frame stays claimed until it is added (make test-one TB="tb_top_cal_held_frames tb_top_large_cal_held_frames"). Its derivations pass no class, because a load of the stream may fall on either side of the swap. More than one frame held by one derivation is not reached.
- The testbench cannot see the count itself. tb_top_cal_reset_count resets a fixed default-code frame 24, 60 and 120 cycles before the measured end of its claim, and these resets are taken to fall inside its count.
- CAL_FRAMES and the frame field of CAL_STATUS never saturate in simulation. The model's self-test checks saturated counts, a saturated class total and the frame threshold, but not the saturation of the frame counts.
- The equivalence proofs of mutants M018, M020, M021, M047 and M060 are not rerun by ``make mutants``, which counts their committed results. ``make mutant-proofs`` reruns them. M018, M020 and M021 were proved again on the changed front end, allocator and syndrome accumulator. The proof of M047 was not repeated to its end after the register-file wrapper began packing two entries to a word (stopped after 25 minutes with 76 of 1,470 partitions proved and none failed), so its verdict stands on the wrapper before that change.
- tb_front_end has no case with two failed completion writes retried back to back, and tb_writeback has no destination whose page number carries across address bit 38. Both were run once as directed tests outside the suite when the paths were retimed.
- The Verilator builds of the top-level testbenches dominate CI. The last run of ``.ci/run`` took 62 minutes on 8 cores shared with layout runs, above the half hour that CI aims at. A machine with 2 cores will take several times as long.
- The top-level Verilator builds have a limit of 3,600 s, which a machine loaded by other work can exceed, and every top-level test then fails under Verilator. A build that hits the limit leaves its compiler processes running, because the test runner ends only the Verilator process.

Implementation
--------------

- ks_soft_buffer has not been laid out. Its slot slice on the shared write channel passes as a leaf block (``make pnr-unit UNIT=ks_soft_slot``) and is proved equal to its RTL. The soft buffer from 16 slices in two rows around a channel of 160 um (``make pnr-layout UNIT=ks_soft_buffer``, one attempt) converged in global placement, which neither earlier attempt did, then missed setup at WC by 960.4 ps and hold at WC by 863.6 ps after the clock tree, and global routing levelled off near 700,000 tracks of overflow in the middle of the channel, where it was stopped. Three paths of the RTL need changes before another attempt: the channel grant and the 4:1 select of the port words start from the port inputs in the same cycle, one channel register drives all 16 slices across 1.7 mm in one cycle, and the slices take their reset from the input port. Registering the grant and copying the channel once for each read group moves a write two or three cycles behind its grant, while a calibration read reaches the slices two cycles after its handshake, so the rule that a write never meets a read of its slot must then move into the slice. The grid's M7 straps, which reconnect the five parts into which its first grid fell, and the wider margins are not laid out yet.
- The port budgets of the constraints count from the ideal clock edge. A unit as wide as the soft buffer (1.7 mm) has 700 to 963 ps of clock latency, so its registered outputs lose that latency from their budget and every register that takes an input directly must make it up for hold. How such units are constrained is open.
- The equivalence checks of ks_dec_spine, ks_dec_core and ks_ingest take an x of the reference as don't care (``EQUIV_DONT_CARE_UNITS`` in the document "Tools"). These units read flop arrays of 80, 160 and 6 entries past their last entry, where the RTL gives x, and with x taken as free the checker finds no proof that the pointers stay below the depth, so those checks end undecided. A pass of these units claims nothing for the values that the RTL leaves as x. Arrays whose depth is a power of two, or reads that cannot pass the end, would let them be checked with x free. With this setting the routed ks_dec_core and ks_ingest pass (``make equiv``), and so does the synthesized spine. The routed spine was not checked with it.
- ``make pnr`` covers the 15 units of PNR_UNITS and not the soft buffer, which is not laid out (item above). One run of ``make -j2 pnr PNR_CORES=2`` on the current RTL laid out every unit of PNR_UNITS, ks_dec_core with its lane slice, and each passed ``make pnr-check``. One run of ``make -j2 equiv`` then proved all 16 routed netlists (exit 0). The flow times of that run were measured on a machine shared with other runs and do not compare with others.
- The requirements ask for no negative setup or hold slack at the slow and the fast corner, but ``make pnr-check`` fails a unit only on setup at WC and hold at BC, and reports setup at BC and hold at WC without a limit. In the run of ``make -j2 pnr`` the lane slice ks_dec_slice has -8.2 ps of hold slack at WC, so it, and ks_dec_core built from it, miss that reading of the requirement. Every other unit has at least 14.4 ps of hold slack at WC and 354.5 ps of setup slack at BC. The check was not changed.
- The netlist simulation covers one top-level test on the synthesized ks_small, without cell delays. No routed netlist has been simulated.
- The macro Liberty files have a typical corner only, which stands in for both corners.
- The block is not released. A release needs every unit of both builds laid out by ``make pnr`` and proved by ``make equiv`` in one run on the same RTL, both synthesis estimates at zero or more, ``make netsim`` passing on ks_small and ``.ci/run`` green. The soft buffer is not laid out, so ``make pnr`` and ``make equiv``, which passed every unit of PNR_UNITS in one run each, do not yet cover the whole design. Both synthesis estimates meet the clock (1 ps to spare in each, ``make synth`` and ``make synth-unit UNIT=ks_small``), and ``make netsim`` passes on ks_small. The ks_large and ks_small tops themselves are not assembled, as the architecture has it.

Figures
-------

- Below FER 1e-2 the two-replica fixed-point curve flattens near 1e-3 (3, 3 and 2 frame errors in 2,500 at 1.5, 1.6 and 1.7 dB, make fer-floor). Each failure leaves one or two parity bits of degree 2 that both replicas read strongly wrong. Their merged LLR of 24 exceeds the largest check message of 22, so one weak check keeps them wrong. Clipping the message minima at 63 instead of 31 removes the floor at no cost near FER 1e-2, but needs 7-bit messages where the specification has 6. Weights of 3/4 for two replicas of weight 1 remove it at a cost of about 0.06 dB at FER 1e-2. A merge limit of 21 removes only part of it. A strong table entry of 11 or 10 removes none or part of it and moves the two-replica crossing up by 0.014 or 0.027 dB. No rule or reset value was changed.
- The crossings of FER 1e-2 rest on 5 to 37 frame errors a point (1,200 frames). The fewest, 5 errors at 1.325 dB on the two-replica sum-product curve, leave that crossing between 1.307 and 1.324 dB within the 95 % limits of that point alone.
