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

- ks_soft_buffer does not lay out. Its slot slice on the shared write channel passes as a leaf block (``make pnr-unit UNIT=ks_soft_slot``) and is proved equal to its RTL. Both attempts of the soft buffer from 16 slices in two rows facing a channel failed in global routing. The first, on a channel of 160 um, missed setup at WC by 960.4 ps and hold at WC by 863.6 ps after the clock tree, and global routing levelled off near 700,000 tracks of overflow. The second, on the RTL with port registers, a copy of the write channel for each read group and a registered reset of the slices, on a channel of 280 um and with port delays counted from a virtual clock, met setup at WC (+0.03 ps) and hold at BC (+4.8 ps) after the clock tree. Its global routing came down from 5,316,757 tracks of overflow after the first routes to 170,516 after about 57 passes, its best figure, without converging, and the run was stopped. Most of the congestion lies at the pin edges of the slices in the middle of the die, beside 27,387 hold buffers that the outputs were given because the virtual clock keeps its WC latency at BC (next item). ks_soft_buffer stays out of PNR_UNITS, and ``make equiv-unit UNIT=ks_soft_buffer`` was not run, as no routed netlist exists.
- The port budgets of ``syn/ks.sdc`` count from the ideal clock edge, so a unit's registered outputs lose its own clock latency from their budget and its input registers must hold for it. The soft buffer counts its budgets from a virtual clock with a source latency of 830 ps instead (``syn/ks_soft_buffer.sdc``), which stands for the balanced insertion delay of the top. That latency is one figure for both corners, while the soft buffer's tree takes 879 to 969 ps at WC and about 560 ps at BC, so every output got about 270 ps of hold buffers at BC that a neighbour on the same tree would not need. A latency that follows the tree at each corner was tried once through the flow's environment and did not take effect, and was not tried further. The other units, the decoder core with 346 to 562 ps of tree among them, still count from the ideal edge, and nothing checks that the top drives each unit's clock pin as early as its constraints assume, because the tops are not assembled.
- Synthesis joins equal registers, so copies made for the layout are lost unless the RTL keeps them. The soft buffer's four group copies of the write channel were joined into one until their declarations got the attribute keep. Synthesis also builds the last OR level of the soft buffer's read trees as one gate over groups 0 to 2 and one for group 3, so the words of two groups cross the channel beside its middle.
- The equivalence check of the routed ks_dec_core (``make equiv-unit UNIT=ks_dec_core``) ended undecided (exit 2) when its budget of 3,000 s ran out, with the reset held, 129,243 compare points open and 814 registers fewer in the netlist than in the reference, so the core is not proved. Two checks of the synthesized spine run by hand, one with the reset held and one with equal registers kept apart in synthesis and paired one to one, ended undecided as well. The likely cause is the shifter's copies of its shift amount and Z flag for each lane group, which synthesis joins. Checking the shifter apart as its own module was not tried. The lane slice is proved (``make equiv-unit UNIT=ks_dec_slice``).
- ``make pnr`` has not passed every unit in one run on the current RTL. One run of ``make -j2 pnr`` laid out and passed ks_front_end, ks_code_table, ks_host_master, ks_ingest, ks_mapper, ks_calib, ks_seq and ks_dispatcher and had not reached the other units when the figures were taken, and ks_slot_alloc was laid out alone. ``make equiv`` was not run as a whole. ks_front_end, ks_code_table, ks_host_master and ks_slot_alloc are proved on their new netlists, and the check of the new ks_ingest (``make equiv-unit UNIT=ks_ingest``) ended undecided (exit 2) after about 60 minutes, with 50 registers unpaired, so ks_ingest is not proved on the current RTL. Naming the reset in its job was not tried. The other units keep layouts and proofs of RTL that has not changed since.
- The netlist simulation covers one top-level test on the synthesized ks_small, without cell delays. No routed netlist has been simulated.
- The macro Liberty files have a typical corner only, which stands in for both corners.
- The block is not released. A release needs every unit of both builds laid out by ``make pnr`` and proved by ``make equiv`` in one run on the same RTL, both synthesis estimates at zero or more, ``make netsim`` passing on ks_small and ``.ci/run`` green. The soft buffer is not laid out, and the equivalence check of the decoder core is undecided. ``make pnr`` and ``make equiv`` have not passed every unit in one run. Both synthesis estimates meet the clock (1 ps to spare in each, ``make synth`` and ``make synth-unit UNIT=ks_small``), and ``make netsim`` passes on ks_small. The ks_large and ks_small tops themselves are not assembled, as the architecture has it.

Figures
-------

- Below FER 1e-2 the two-replica fixed-point curve flattens near 1e-3 (3, 3 and 2 frame errors in 2,500 at 1.5, 1.6 and 1.7 dB, make fer-floor). Each failure leaves one or two parity bits of degree 2 that both replicas read strongly wrong. Their merged LLR of 24 exceeds the largest check message of 22, so one weak check keeps them wrong. Clipping the message minima at 63 instead of 31 removes the floor at no cost near FER 1e-2, but needs 7-bit messages where the specification has 6. Weights of 3/4 for two replicas of weight 1 remove it at a cost of about 0.06 dB at FER 1e-2. A merge limit of 21 removes only part of it. A strong table entry of 11 or 10 removes none or part of it and moves the two-replica crossing up by 0.014 or 0.027 dB. No rule or reset value was changed.
- The crossings of FER 1e-2 rest on 5 to 37 frame errors a point (1,200 frames). The fewest, 5 errors at 1.325 dB on the two-replica sum-product curve, leave that crossing between 1.307 and 1.324 dB within the 95 % limits of that point alone.
