Known issues
============

Each line is an open item of the current design or testbench, with its reason. Tests listed in ``dv/known_failures.txt`` still run in ``make test`` and are reported, but do not fail it. No test is listed there at present.

Weaknesses
----------

- A packet end counts against the expiry of its transfer only when the sequencer takes the packet's report, 19 + c to 19 + c + q + (NUM_PORTS - 1) + r cycles after its last beat (interface specification, section "Timeouts"). On the worst legal code a packet whose last beat comes up to 132 cycles before 1 TIMEOUT can therefore time out, and up to 204 cycles with responses offered near its end. Responses and packet ends take the lookup in turn, so a packet end waits at most one cycle there (tb_seq measured exactly one cycle as the longest wait with a response offered in every cycle, make test-one TB=tb_seq), but the ends queued ahead of it in the sense path's report queue each wait as well. tb_top_expiry_flood and tb_top_large_expiry_flood offer a response in every cycle while the last beats of every port meet in one cycle, and the lookup took the four ends of the large build 20, 22, 24 and 26 cycles after their last beats (make test-one TB=tb_top_large_expiry_flood SIMULATORS=sim). The bound of r (4 x NUM_SLOTS + 2 x NUM_PORTS) is taken from the depth of the report queue and the number of ports, and because those tests queue at most NUM_PORTS ends, no test fills the queue behind a flood of responses. The close of an expired transfer reaches the slot table 9 cycles after the expiry, and later while the sequencer applies other events, so a packet whose last beat comes up to 6 cycles after the expiry is written in full and times out without DROPPED_PACKETS counting it. The quiet figures (D of 21 on the default code, 35 to 38 and 29 to 32 at the full-rate limits, 101 to 110 with 16 circulants in every column, close 9 cycles after the expiry) were seen by probes outside the suite on tb_sense_path, on copies of it with other test codes, and on tb_top_expiry_window. The bound of q for a port with packets queued (5d + 14e) is derived from the design, and in the second of the probes on short packets named below no whole packet came nearer to it than 5 cycles. The bounds for responses behind a full report queue (r) and for a busy sequencer (s) are derived from the design and not measured.
- The bounds of section "Timeouts" of the interface specification take the latest expiry as 1.25 TIMEOUT + 4 cycles for every TIMEOUT, while its first paragraph puts the expiry no later than 1.25 TIMEOUT where TIMEOUT is a multiple of 4. tb_top_expiry_window and tb_top_large_expiry_window hold the block to the bounds as stated, so with a TIMEOUT of 256 a packet delivered up to 4 cycles after the point where it must already have timed out, or not counted in DROPPED_PACKETS up to 4 cycles after the point where it must already count, would pass. The delivery bound is likewise one cycle below the one that the expiry after 1 TIMEOUT gives.
- An ingest port keeps the context of two packets for their packet-end reports. A report queue that is full while three more packets end on one port would hold that port's tready low (interface specification, section "Sense streams"). It takes more packet-end reports in flight than there are open transfers, so it is taken to be unreachable. That verdict comes from reading the flash request port and the ingest, and no test or proof checks it.
- The expiry-window tests reach only a packet alone on its port, with no response offered near its end and a close delay of 0, and the flood tests (tb_top_expiry_flood and its large form) only packets alone on their ports with a response offered in every cycle. The terms of the timeout rule for a packet behind another and for other expiries around this one (q, w and s of the specification) are used by the flash back end but never tested near their bounds, and the specification derives them from the design rather than from measurements. The flood tests hold a packet end to the delivery bound for r = R, so an end held back under responses by up to about 70 cycles more than the block now takes passes on the large build, and by up to about 20 on the small build (test plan, section "Packet ends under a flood of responses"). The expiry falls anywhere in its tick, so the earliest timeout seen lies 11 to 20 cycles above the delivery bound, and a copy of the model with that bound raised by 12 cycles still passes tb_top_large_expiry_window (test plan, section "Packet end against the expiry").
- For a packet right after another on its port with 16 circulants in every column, the table of section "Timeouts" gives an end delay of up to 132 cycles on the large build, 14 more than its formula gives where the packet has more than five columns (no packet end among the five columns before the last). The model follows the formula, so the flash back end's clearance for such codes is 14 cycles short of the table. Only the backpressure tests use such codes, and they keep the default TIMEOUT, so no packet of theirs ends near its expiry.
- That every accepted job eventually gets its completion is not proved. The sequencer proof shows that a job in flight always has a request, event or completion pending, and simulation checks that each pending step is taken.
- A claimed frame holds its soft-buffer slot from its load until the writeback has checked its CRC, about one decode longer than other frames. No unit waits for calibration, but a build with few slots (4 in the small build) has one slot less for that time while calibration is enabled. The large build's load test with calibration enabled keeps 1,169.0 cycles a codeword with one job in 16 at a budget of 12 iterations (make test-one TB=tb_top_large_load_cal).
- Counts of a frame whose CRC passes while a derivation walks the classes are added when the walk ends, at most about 480 cycles later. The frame's CALIBRATED flag is set at once, so firmware that reads CAL_COUNT right after such a completion can see the counts without that frame.
- Mutant M064 (the index width of ks_soft_buffer taken for one slot or more instead of more than one) is waived as equivalent at the shipped slot counts of 4 and 16, where both expressions give the same width. No eqy proof of the soft buffer was run, as its partitions would take hours. It is the only waiver.
- Deliberate test bugs on copies of the RTL (test plan, section "Deliberate test bugs on copies of the RTL") show what the soft buffer, ingest and allocator tests miss. A syndrome queue held one entry late passes every test, tb_ingest_back_to_back, tb_ingest_end_reject and tb_ingest_release_held included. It probably only loses a spare entry, because the beat behind every push is held a cycle for the write register, which is not proved. A slot returned to the free list while a checked word is still in flight (the allocator ignoring the write-busy mask) is caught only by tb_ingest_release_held, and only since the soft buffer keeps granted words in port registers. A transfer check against the slot table of the cycle before is caught only by an assertion of the allocator, fixed priority among the ports only by tb_soft_buffer with four ports, and a write granted while its slot is read only by the unit test of the soft buffer. Earlier, on copies of the allocator, an allocator that ignores a transfer close and one that returns a slot before its granted writes land both passed tb_top_stall_resume, tb_top_large_stall_resume and tb_sense_path.
- The syndrome weight of a packet cut inside a column is zero (sense-path design, section "Ingest port"). tb_ingest_back_to_back and tb_ingest_end_reject accept either zero or the weight of its completed columns for such a packet, and tb_sense_path does not check it, so a wrong nonzero weight there would pass. The sequencer excludes a short replica whatever its weight, so no job outcome depends on it.
- The slot proof assumes that a slot is never freed, nor its load ended, while a load read of it that the soft buffer took has not been answered by its data-valid strobe (m_load_end_answered and m_free_answered, design document, section "Formal proofs"). The mapper proof proves the load end half at the mapper's ports (a_load_end_answered), but the load end reaches the allocator through ks_cal_hold one or two cycles later, or at calibration's release, and the mapper can read the next load's slot in between. The assumption then rests on that slot being another one, because a slot is dispatched once between its grant and its release, which no proof covers. The frees come from the sequencer, which frees only a slot whose pass it did not dispatch, and that is not proved either. Neither assumption is checked by an assertion in the top-level tests, which bind only the mapper's property module, so the read port between the mapper and the soft buffer, which no proof holds whole, is checked there only from the mapper's side.
- The slot proof's property module, bound into ks_sense_path of tb_top_many to check m_load_end_answered and m_free_answered in the block, failed its assertion a_grant_order 16 times under the simulator, from the 17th slot request on. Each time the module's own queue of requests read an unknown value at entry 16 or above, while the test's completions and data matched the model. The module is sized for the 32 tags of the small build there, as in tb_sense_path_small_props, which passes. The cause was not found and the run was not made under Verilator, so the module is not bound into the top-level tests.
- Synthesis lint (``make elab``) reports reads that can pass the end of an array, and none of them can be reached. In both builds it reports the flop form of ``ks_ram_1r1w`` in the spine's 80-entry write tag queue and 160-entry rotation memories, because it judges the wrapper alone. The spine folds both addresses inside the arrays before they reach the wrapper. In both builds it also reports the read of the flop array of ``ks_fifo`` in the six-entry hard and packet queues of the ingest ports, whose index the FIFO folds inside the array in the same expression. Its check does not follow the fold, and tb_ks_fifo_fold reads every pointer value past the end of a six-entry queue at a real entry. In ks_small, with one core, ks_dispatcher reads its buffer states, and ks_writeback its done, job, unload valid and unload data inputs, at a one-bit index on arrays of one entry. The dispatcher's index and the writeback's done index come from the encoder of a one-input arbiter, which gives 0 in every state, and the writeback's core register is reset to 0 and loads only that index. The 100-entry ``ks_ram_1p`` of the common lint wrapper does read past its end at addresses 100 to 127 of the wrapper's address port. That wrapper is only linted and elaborated, and neither build has a flop ``ks_ram_1p`` of that shape. A read past the end gives x in the simulator and any value in the netlist, so a unit that gives either wrapper a depth that is not a power of two, or an array of one entry, must keep its indices inside the array. Verilator's lint reports only an index wider than its array needs, so it finds none of these reads. These verdicts come from reading the code, and no test or proof checks them.
- A sense takes its tracked offset and the enable from the sequencer's mirror in the prepare stage of its pass's die grant, and can then wait in the flash port's queues for a credit. Under load a sense can therefore leave after a change of T with the offset from before it. The plan takes T when the sense is issued. The sense record in the decode job gives calibration the offset that was actually sent, so its count rules are not misled, but a checker of the flash requests must take the mirror of the prepare stage (sequencer design, section "Read-threshold tracking").
- The offsets of a pass follow the die-class map at its die grant, while the classes in its decode job are looked up again at classification, as in release 1.0. A DIE_CLASS write between the two gives calibration a frame sensed at the tracked offset of the old class and counted for the new one. Calibration's rules still count it only at the offsets that the record gives, so the counts come from a read at that offset. This was found by reading, and no test writes the die-class map of a die with a pass in flight.
- Entries derived at CAL_SCALE 6, its reset value, from 200 frames read at a tracked offset of -30 on the model's TLC channel at 7.15 dB give a single-replica pass-0 frame-error rate of 2.4e-3 (12 of 5,000 frames, none converged), where the reset entries at the same offset give no error in the same frames (make fer). The derived strong entries are 40 and -40, above the largest check message of 22, so a bit read strongly wrong is never overturned. At CAL_SCALE 2 the same counts give 13, 0, 3, -4, 4, -3, 0, -13 and no error in the 5,000 frames (dv/fer/track.py --cal-scale 2, outside make fer). Tracking does not cause it, and entries derived at zero offsets were not measured.
- The interface specification, section "Sense streams", gives no bound for tready after short packets in a row. Behind other packets N rests on the bound of q for a port with packets queued (section "Timeouts"), which no run has reached. There the first probe named below saw N of up to 22, and an earlier probe saw tready low for up to 35 cycles in random sequences of short packets on codes at the full-rate limits. N, the bound of 4 on q for a whole packet alone on its port and the rates of one-beat packets come from reading ks_ingest and ks_ingest_syndrome and from two probes on copies of tb_ingest_channel under Verilator, outside the suite, with port 0 alone streaming and no reads during the packets. The first took p as the circulants that the count still held ahead of the whole packet's last column, 3 at least, and N gave the low cycles exactly in 5,280 random sequences of whole packets, one short packet and one whole packet, on 17 codes with 1 to 6 circulants a column at Z of 128 and 1 to 12 at Z of 256, the limits included, and at each of 4,909 cut places in the first three columns of 139 pairs of such codes. The second took q from the cycle in which the count ended each packet, and N gave the low cycles exactly in the 217 such triples of its random streams on 24 codes with 1 to 6 circulants a column at Z of 128 and 2 to 12 at Z of 256. Both saw q of 4 for every packet alone on its port on codes at the full-rate limits and 0 on lighter ones, so the bound of 4 rests on them and on reading the prefetch at the start of a packet. With other ports writing, the soft buffer can take a port's writes later and N does not bound the wait. No test of the suite checks N, q or the rates of one-beat packets.
- A failed completion entry whose write is still waiting for its response when CQ_BASE or CQ_SIZE is written, and fails after that, is written as an entry of the new ring by the rule of region 0x0. ks_front_post handles it with the same counters as a failure before the move, but no test issues the move with a response outstanding, and a successful late response to the old ring still counts in JOBS_COMPLETED, which the specification does not state. tb_front_end moves the ring only after every response has come, and has no case of two failed entries retried back to back at their own indices.
- The top-level testbench forms a job's iteration budget from the registers when the job is submitted, not when the block accepts it. A write of ITER_DEFAULT or ITER_MAX between the two would be modelled wrongly, and no test makes one. The assertion a_budget of ks_front_check, which holds every accepted budget between 1 and ITER_MAX, is simulation-only, and the tag proof reads the unit with its assertions left out. Behind the front end only the decoder's a_budget checks that a budget is not 0, and tb_seq, which has no ITER registers at its ports since the budget is formed at the accept, cannot test a register write after the accept, so that is tested at the top level alone (tb_top_budget_hold).
- A claimed frame's slot is released when its counting ends, while the claim stays until its commit ends. Calibration matches a read to the claim by tag and slot and the decided and reading flags alone, so a later job of the same tag on the same slot, read while the commit waits behind a derivation, could restart the frame counts of the pending commit. This was found by reading and is not confirmed. No test reaches it, and the assertion a_pair_sums_current of ks_cal_track would see it only in the cycle before the commit start. Requiring an idle commit in the match would close it.

Verification gaps
-----------------

- Under load with every port at one beat a cycle no run holds tready low, because on the default code the ingest keeps up (make test-one TB=tb_top_large_load_snr_full_rate). The block's own backpressure is exercised at the top level only by tb_top_backpressure and tb_top_large_backpressure, on codes whose columns exceed the full-rate limits, and not under load.
- A port's words held behind loads of their own slot cannot be produced at the top level except by stale packets. That case is tested at unit level (tb_soft_buffer) and at the sense-path level (tb_ingest_closed_word).
- The slot probe of the top-level tests holds a released slot to the allocator's return bound of NUM_SLOTS + 2 x NUM_PORTS + 6 cycles (14 on the small build, 30 on the large one), while every slot in the top-level tests returned one cycle after its release. A return held back by fewer cycles than the bound passes every test, and the load tests, which fail only below the throughput target, do not see it either. The probe does not follow the slots that the sequencer frees without a load.
- Every slot stays held in every load run, because the flash back end fills slots faster than the cores empty them. The large parameter set keeps the cores' rate with 8, 6, 4 and even 2 slots (make load, tb_top_large_slots2_load_full_rate_long and the others). Where the rate falls with 1 slot or slower streams is not measured.
- The dead-die load test uses a TIMEOUT of 40,000 cycles, because each port of the flash back end streams its packets one after another and the transfer timeout must cover that queue. The back end starts a random one of the packets due on a port, so a packet can starve in a busy queue, and one such packet per run was held past its expiry and timed out as predicted.
- tb_dec_stop_in_flight stops frames in mid-iteration with the next codeword started, but its decoded bits do not show a commit of the slices squashed one cycle late, or one more register on the flip bits, both tried as deliberate test bugs on copies of the RTL. Its count of the commits of each slice finds the first (test plan, D46), and was not tried on the second. tb_dec_core finds both by data, and the assertion that the slices' copies of the commit agree finds the first. The commit counts of both tests see only the number of writes in a decode, not which writes they were, so a squash that moves by a write without changing the count would pass them. A dropped Z mask in the spine's OR of the slices' parity bits, with the OR kept, is not visible at the ports, because at Z of 128 the upper lanes repeat the lower ones.
- The largest code (Nb of 160, 640 circulants) goes through the block only in tb_top_largest and tb_top_large_largest, eight jobs submitted together on one seed, with the flash back end's quiet delays and no backpressure on the host bus. No job on that code meets calibration, a code swap, a packet error, a timeout, a reset or a full load, and only a sense FAIL, an erased page and a misdirected page stand for the replica faults. The replica thresholds stay at their reset values, which suit the 4,096 checks of a code at Z of 256. The code at Z of 128 has 2,048 checks, so random data (a syndrome weight near 1,024) stays below the garbage threshold of 1,900 and a lone misdirected replica on it would be decoded rather than excluded. No job of the test is of that kind. The job at 1.5 dB, whose outcome is left to the model, corrected in pass 0 on seeds 1 and 2.
- Line and branch coverage (``make coverage``) runs in CI on the Verilator runs of ``make test`` only. The four-state runs under the simulator add nothing to it, and condition, toggle and state-machine coverage are not measured.
- The proof helpers (h\_) have no simulator form.
- The reference model carries out a tracking move in one call (ks_track_move), so a firmware write of TRACK_OFFSET, a disable or a CLEAR that meets a move after its entries were written, which still restores the reset entries of the class without changing T, is not modelled. A testbench that reaches that case restores the entries in the model itself.
- The tracking figure of make fer measures no error in 5,000 frames at the settled offset with the reset entries, so it only bounds that frame-error rate (below about 6e-4 at 95 % confidence) and does not rank it against other offsets near -30.
- The register check of ``make lint`` compares the header's registers, fields, reset values, code image fields and completion codes with the interface specification, but not its commit results, AXI4-Lite responses, descriptor and completion layouts, or flash request and transfer ids, nor the limits that the specification gives only in prose (test plan, section "Regression run time").
- The invariant that a corrected completion was decoded to a zero syndrome and passed its CRC is asserted only in simulation, by the completion checkers of the top-level tests, and is not proved. The stop checker takes each layer's parity verdict from the write stage of the core (syndrome_bad5_r), so a fault in the slices' parity bits or their reduction ahead of that register is left to the comparisons with the model. The result checker sees the beats as they enter the CRC unit, so a fault in forming beats from the unloaded columns is likewise left to the data comparison. The done queue of the spine, which carries a stop to the writeback, is checked only through the model comparisons. The netlist simulation binds no checker.
- Some assertions of the RTL restate a continuous assignment of their own module or of the module that drives them, so they fail only if that assignment is edited and check no behavior beyond it: a_one_outcome (ks_front_check), a_irq_level (ks_front_end), a_tasks_fit (ks_dispatcher), a_credit_held (ks_flash_port), a_grant_free (ks_seq_dies), a_granted_open, a_dropped_closed and a_load_wait_for_cal (ks_soft_buffer), a_no_underflow (ks_dec_qfifo), and the reset parts of the a_quiet_in_reset assertions whose outputs are ANDed with i_rst_n. They were found by reading (test plan, section "Assertions of the RTL") and were left as they are.
- The stored calibration counts are never driven to saturation, because that takes 2^32 counted bits. tb_calib checks the saturated count in the derivation through preset counts only, and the saturating add of the stored counts, now split over two cycles, is checked by reading only.
- The load tests decode every frame at one budget, so the cores keep fixed phases and a claimed frame's CRC read, which calibration's reads follow, never meets a load of another core. tb_top_large_load_cal gives one job in 16 a budget of 12 iterations to move the phases, so its throughput is taken at a mean above 8 iterations and is no longer the run of tb_top_large_load_long with calibration enabled. Even so, few loads meet calibration reads: none in the short form on seed 1 (make test-one TB=tb_top_large_load_cal) and 4 of 448 in the long form (make load, tb_top_large_load_cal_long), one of which met all 128 reads of a claimed frame. Only the long form is required to reach one.
- Every frame of the load tests fails at its budget, so a load that delivered wrong LLRs would still end in the model's completion. The loads of tb_top_large_load_cal_long that meet calibration reads are therefore checked for their timing only. Loads that met calibration reads and whose frames' data is compared with the model occur only on the test code, in tb_top_large_cal_full_slots (5 loads) and tb_top_large_cal_held_frames (1 load). No test of the small build reached such a load.
- The top-level check that calibration reads only the slot it holds (design review finding 4) is active in every top-level test, but only the tb_top_cal tests and the load test tb_top_large_load_cal enable calibration.
- cal_held_frames runs a stream of frames through three derivations on each build, and each derivation held exactly one frame, because a held frame stays claimed until it is added (make test-one TB="tb_top_cal_held_frames tb_top_large_cal_held_frames"). Its derivations pass no class, because a load of the stream may fall on either side of the swap. More than one frame held by one derivation is not reached.
- The testbench cannot see the count itself. tb_top_cal_reset_count resets a fixed default-code frame 24, 60 and 120 cycles before the measured end of its claim, and these resets are taken to fall inside its count.
- The sweeps of cal_clear_count_edge and cal_take_edge end with the first write presented after the read that showed the timed frame's add or take, so they rely on the swept frames' event coming no later than the timed frame's, which the interface specification does not bound. On the small build the swept frames' add came at least 2 cycles before the timed frame's last read without it, and their take within the timed frame's reads (make test-one TB="tb_top_cal_clear_count_edge tb_top_cal_take_edge" SIMULATORS=sim). On the large build the swept frames took the tables about one cycle after the timed frame had shown the take (in the run before the cut, writes of CAL_SCALE answered at 190 and of CAL_MIN_COUNT answered at 189 still came first, with the take read at 190, make test-one TB=tb_top_large_cal_take_edge SIMULATORS=sim), so the last point of cal_take_edge's sweeps is the first write that must follow the take, with no spare point after it. The start of cal_clear_count_edge's sweep, 24 cycles before the read of the add, is not derived from any bound either.
- CAL_FRAMES and the frame field of CAL_STATUS never saturate in simulation. The model's self-test checks saturated counts, a saturated class total and the frame threshold, but not the saturation of the frame counts.
- The equivalence proofs of mutants M018, M020, M021, M047 and M060 are not rerun by ``make mutants``, which counts their committed results. ``make mutant-proofs`` reruns them, about 70 minutes on 2 jobs, so it runs outside CI, and a change to one of their modules needs it run again (it passed on the release RTL, document "Mutants"). ks_ingest_syndrome has changed since, with its hard and packet queues back to six entries, and the proof of M021 has not been run to its end on it. A run on one job was stopped after 129 of 7,196 partitions had passed, at a rate that would have taken over two hours, so ``make mutants`` counts M021 as equivalent on the proof of the eight-entry queues.
- tb_front_end has no case with two failed completion writes retried back to back, and tb_writeback has no destination whose page number carries across address bit 38. Both were run once as directed tests outside the suite when the paths were retimed. At the top level, tb_top_cq_error has three failed completion writes written again back to back.
- tb_top_large_expiry_flood has been run under the simulator only. Its run under Verilator, which ``make test`` makes, and the processor time that run takes are not measured (test plan, section "Packet ends under a flood of responses").
- ``make test`` runs every top-level test under Verilator alone except tb_top_single, tb_top_random_init, tb_top_random_init_seed5 and tb_top_large_random_init (``dv/tests_verilator_only.list``), so CI runs the other top-level tests in two states only. ``make test-full`` runs them under both simulators (test plan, section "Regression run time").
- CI misses the half hour held to two cores, and the 60 minutes of processor time, that it aims at. ``.ci/run`` on a clean clone of the current lists, with an empty HOME and held to two cores by ``taskset -c 6,7`` on a machine of 8 cores that ran nothing else, passed in 36.4 minutes of wall time and 71.5 minutes of processor time. Its test target took 32.8 minutes, with 996 s of processor time in Verilator builds, 2,811 s in Verilator runs and 102 s under the simulator, so both job slots were busy for 99% of it and only less processor time can close the gap, not a better order. The large build takes 60% of that processor time (2,333 s, 332.1 s of it to build), and its six calibration edge tests 1,138 s, tb_top_large_cal_take_edge alone 369.4 s. These tests sweep each event over every cycle of a window and read all 512 counts at each point, and they are not shortened. The top-level builds compile at -Os, because no other level was measured on them, and tb_ingest_channel gained nothing at -O0 (82.0 + 184.5 s against 253.5 + 19.8 s at the default level, test plan, section "Compiler level of the Verilator builds").
- The runs of ``dv/tests.list`` have wall-clock limits of 900 to 3,600 s, which a machine loaded far beyond its cores can exceed, while Verilator builds and proofs are limited in processor time. At a load average of about 60 on 8 cores, one run of tb_top_large_cal_held_frames under the simulator took 821 s of wall time for 81 s of processor time.
- tb_calib_track (make test-one TB=tb_calib_track) saturates L but not H, and does not test a move and a derivation that ask for the tables in the same cycle, which its ports cannot place. Its enable sweep uses reads that count the same under both pattern rules, so which enable the pattern counts of a frame took is not checked. The phase in which a move holds the tables and has not yet written them is reached at one point of its lock sweep.
- A move's change that waits a cycle behind a firmware change cannot be told at calibration's ports from one that falls a cycle later by itself. tb_calib_track checks only that the two pulses fall in different cycles and that its copy of T built from the pulses equals TRACK_OFFSET of every class, and in its default runs a move's pulse came one cycle after a firmware pulse twice.
- The sense checker of the top-level tests learns of a move only from the registers, so from the first sense of the frame that decided the move until the read that shows it done it accepts both the old and the new tracked offset. Within that window the order of a move's change against a sense is not checked at the ports. Outside moves and writes the check is exact (test plan, section "Read-threshold tracking").
- That T[c] changes only after the move's swap has taken effect is checked by reading TRACK_OFFSET and then LLR_STATUS while the move runs, and through the decode of every job after the move. The tracking tests run their jobs alone, so no load falls between a move's swap and its change of T, and a fault that changes T a few cycles early would pass.
- tb_top_track_write_meet places its writes around the cycle of the move's change that a first round measured by polling TRACK_MOVES, with the random delays of the register bus. Whether a write met the move's change in the same cycle cannot be seen at the ports, and the test does not report it.
- The tracking tests write TRACK_OFFSET and TRACK_CTRL only with no job in flight, and count frames only while no move is pending or running, because the model serves a move only when the registers show it done. A frame added in the cycle of a write, or while another class's move runs, is not exercised at the top level.
- tb_top_track_recipe screens its frames with the model before submission and keeps only those that pass 0 at zero offsets does not decode, taking both weight codes as 3. The screen is the test's own choice of stimulus and checks nothing.
- In tb_seq, the exact cycle at which a change pulse stops reaching a starting pass is checked only by the issue-window test, which sweeps the pulse around pass 0 of a lone job on an idle sequencer. In the last random run, where pulses meet passes under load, the testbench cannot see the prepare stage and allows each sense any mirror contents held between the end of the pass before and 5 cycles before the sense leaves. A sequencer that took the mirror some cycles early or late there would pass it. The assertion a_sense_rule holds every sense to the mirror value registered in its prepare stage in every run.
- The register, response and budget rules of the front end and the decoder's look-back checks across a short reset are tested at the top level on the small build only (tb_top_csr_unaligned, tb_top_csr_read_write, tb_top_exokay, tb_top_budget_hold, tb_top_cq_move and tb_top_reset_decode), with the large build's front end and decoder core covered by their unit tests. tb_top_csr_read_write counts, but does not require, the writes taken within two cycles of a waiting read (192 in its run), so a block that held o_csr_wready low while a read waits would pass it without the case it was written for. tb_top_reset_decode met the fault before its mend only with the one-cycle resets of two of its rounds on seed 1, and tb_top_budget_hold times its write of ITER_MAX from the first sense request, as the accept is not seen at the ports. A read waiting in a unit other than the front end while a write is taken is tested by tb_ks_csr_slave alone.
- The assertions that now require i_rst_n in their antecedents in ks_ingest, ks_soft_buffer, ks_code_check, ks_seq_regs, ks_seq_engine and ks_csr_slave were found by reading the look-back properties (test plan, section "Assertions of the RTL"), and no test resets those units for one cycle under traffic. Properties without a look-back were not read for an attempt that starts in the last cycle of a one-cycle reset. The equivalence proof of mutant M060 holds a read request's write data stable until its acknowledge, which the register bus no longer promises. By reading, M060 stays equivalent, because the mutated register matters only on a write.
- Row D41 of the test plan's deliberate test bugs plants a change of a field that the sequencer no longer has since the budget is formed at the accept, so it cannot be applied as written.
- tb_front_end run without a random start state fires a_lookup of the tag table's property module 1,171 times at its start (seed 14), on the RTL before the front end's latest changes as well. The suite runs it from a random start state only, where it passes, and the cause was not found.

Implementation
--------------

- The synthesis estimates of both builds leave small margins that a change in another unit can take. On the current RTL ``make synth`` gives ks_large 2 ps to spare (1,530,304 cells) and ``make synth-unit UNIT=ks_small`` 13 ps (651,434 cells). On the way there ks_large missed the clock by 28 ps on calibration's weak-band sum of both replicas, a path of an unchanged unit that had kept 55 ps, after the front end's mends and the port drive and load of the constraints, and the sum is now added from registered pair sums. Earlier, ks_small missed by 41 ps after the syndrome accumulator's queues returned to six entries, a change in the sense path that moved the flat synthesis of an unchanged decoder path, and ks_large missed by 341 ps when a select written as a loop of compares was built as a chain in the large build only (design document, section "Results" under "Synthesis" of the implementation). ``make synth-unit UNIT=ks_calib`` gives calibration alone 5 ps to spare on its own port budgets, on the same-class select into the frame counts' add. ``make load`` has not been run on this RTL, whose decoder cycles are unchanged since the registered scoreboard lookup (``make test-one TB=tb_dec_core``).
- The timer sets no transition limit on the input pins of the fakeram7 macros, although their Liberty files give a default of 227 ps, so ``make pnr-check`` does not count these pins and no repair of the flow works on them. A probe that put a limit of 320 ps on every pin found 27 macro address and write-data pins above it in the routed ks_soft_slot at WC, the worst at 615.7 ps, and 12 at BC, and none in ks_code_table, ks_slot_alloc or ks_front_end. The other units with macros (ks_seq, ks_calib, ks_dec_slice, ks_dec_core) were not probed. The macros' timing at these pins is read past the range of their tables. A limit there would take ``set_max_transition`` in the constraints, so that every repair of the flow sees it, and a new layout of every unit with macros.
- Every unit counts its port delays from the clock at one of its own flip-flops, which follows its tree at each corner (design document, section "Port clock" of the implementation). That rule holds only if the top balances its tree to the registers of every unit, and nothing checks it, because the tops are not assembled. The flip-flop is the first by name, so the port clock lies anywhere within the unit's own skew (ks_front_end's flip-flops take 216.7 to 224.3 ps at WC and its port clock 220.2 ps).
- Synthesis joins equal registers, so copies made for the layout are lost unless the RTL keeps them. The soft buffer's four group copies of the write channel were joined into one while every copy loaded every word. Each copy now loads only the words of its own slots, and the four copies of the slices' reset carry the attribute keep. Synthesis also built the last OR level of the earlier read trees as one gate over groups 0 to 2 and one for group 3, so the words of two groups crossed the channel beside its middle. The one read tree now registers the OR of each side of the channel, so its last OR has exactly one input from each side. Synthesized at its full size (``make synth-unit UNIT=ks_soft_buffer``, which ``make pnr`` runs), the soft buffer meets the clock with 4 ps to spare by the estimate, and in 6,143 of its 6,144 group OR bits synthesis ORs the slots 4g and 4g+1 and the slots 4g+2 and 4g+3 first, which the floorplan sets in one column each.
- The slot slice, calibration and the mapper changed with the soft buffer's single read port, and SOFT_READ_LATENCY rose to 8. The figures of the README measured before the change (the load runs of ``make load`` among them) stand on the earlier RTL until they are measured again. Every layout, equivalence check and synthesis figure of the release is on the current RTL.
- The spine's tag queue and rotation memories and the ingest's hard and packet queues no longer read past the end of their flop arrays, and every unit is checked with x of the reference free, as ``make equiv`` checks every routed netlist of ``make pnr``. The routed spine, which is laid out only on its own and from an earlier RTL, has never been checked with x free. ``ks_fifo`` folds a pointer past its last entry inside the array, but the flop form of ``ks_ram_1r1w`` still reads x at an address past the end, so a unit that gives that wrapper a depth that is no power of two must keep its addresses inside the array, as the spine and ``ks_fifo`` do. tb_ks_fifo_fold forces pointers past the end only in the flop form of ``ks_fifo``. The fold of its RAM form is covered by no test and no proof, and no unit of either build has a RAM-form queue whose depth is no power of two.
- Every unit but the lane slice (20 ps) and ks_cal_hold (10 ps) repairs hold to a margin of 0, so its hold slack rests on the routed wires taking no more than that from what the repair left. The flow's hold repair ends on the parasitics of the global route, and in an earlier layout the routed wires moved a path of the lane slice by 9.6 ps, to -8.2 ps of hold slack at WC, before it took its margin. In the last run of ``make pnr`` the least hold slack is 7.6 ps at BC (ks_dispatcher) and 30.6 ps at WC (ks_dec_slice) (design document, section "Run with the routed repair" of the implementation).
- ``make pnr`` lays out every unit with its default parameters, which are those of the large build. The small build's units (one decoder core, two stream ports, 4 slots and 32 tags) are smaller instances of the same RTL and are not laid out. Only their synthesis is timed, within ``make synth-unit UNIT=ks_small``, and the soft buffer at 4 slots and 2 ports was laid out once on an earlier RTL (design document, section "Small build's size" of the implementation).
- The layout check counts a port without a minimum or a maximum delay through the timer's ``check_setup``, which here reports a port that has only one of the two. A timer that reports only ports with no delay at all would let a port with one of them pass. ``make pnr`` runs neither the equivalence check nor the netlist simulation, which are ``make equiv`` and ``make netsim``.
- The netlist simulation covers one top-level test on the synthesized ks_small, without cell delays. No routed netlist has been simulated.
- The macro Liberty files have a typical corner only, which stands in for both corners.
- Release 1.0 is signed off unit by unit. The ks_large and ks_small tops are not assembled, as the architecture has it, so the balance of the top's clock tree to every unit's registers, on which the port budgets of every unit rest, and the nets between units are not laid out or timed, and no routed netlist of a whole build exists to check or simulate.

Figures
-------

- Below FER 1e-2 the two-replica fixed-point curve flattens near 1e-3 (3, 3 and 2 frame errors in 2,500 at 1.5, 1.6 and 1.7 dB, make fer-floor). Each failure leaves one or two parity bits of degree 2 that both replicas read strongly wrong. Their merged LLR of 24 exceeds the largest check message of 22, so one weak check keeps them wrong. Clipping the message minima at 63 instead of 31 removes the floor at no cost near FER 1e-2, but needs 7-bit messages where the specification has 6. Weights of 3/4 for two replicas of weight 1 remove it at a cost of about 0.06 dB at FER 1e-2. A merge limit of 21 removes only part of it. A strong table entry of 11 or 10 removes none or part of it and moves the two-replica crossing up by 0.014 or 0.027 dB. No rule or reset value was changed.
- The crossings of FER 1e-2 rest on 5 to 37 frame errors a point (1,200 frames). The fewest, 5 errors at 1.325 dB on the two-replica sum-product curve, leave that crossing between 1.307 and 1.324 dB within the 95 % limits of that point alone.
