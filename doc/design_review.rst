Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it, working concrete cases through the plan. A second reading of the plan and the requirements added the cases R1 to R6. The plan's read-threshold tracking, added after release 1.0, was reviewed in the same way and gave rows 22 to 26. Each row gives the failing case, its severity, the fix and the test or run that covers it. A row whose test has not been written says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A column read by three consecutive layers: the middle layer reads inside the bypass window, the oldest write then clears a single scoreboard bit, and the third layer reads a stale posterior while the middle write is pending.
     - high
     - The scoreboard keeps the sequence number of the youngest reader per column, and a write clears only its own entry. The same rule covers the rotation and check state.
     - tb_dec_core cases "column in three consecutive layers" (Z of 128 and 256), "mb 2" and "column degree 16", every bit compared with the model, and the same on the adverse-order codes, where reads forward from the youngest write
   * - 2
     - A degree-4 layer after a degree-64 layer finishes its minimum search while the write-phase register still serves the long layer.
     - high
     - A layer is not issued if its minimum state would be final before the write-phase register is free.
     - tb_dec_core case "short layers after long ones" by its decoded bits, and assertions a_rebuild_layer and a_handoff_free of ks_dec_write. The case "row degrees 4 and 64" runs the same mix, but its frames decode right without the rule (test plan, deliberate test bug D51)
   * - 3
     - The stop verdict arrives after the next layer's first write has committed, and squashed reads leave scoreboard, Q FIFO and minimum state behind for the next codeword.
     - high
     - Writes commit a fixed number of stages after their flip bits are known, so the verdict can squash the next layer. The core drains and clears before another codeword. Rotation state is per buffer and changes only on committed writes.
     - tb_dec_core case "stop in mid-iteration, then a loaded frame" of the same code, case "adverse order, stop in mid-iteration, then another code" with forwarded reads in flight at the stop, and tb_dec_stop_in_flight. A converged frame's next write flips no decision, so its decoded bits do not show a write of the next layer that commits at the stop. Both tests therefore count the commits of every decode at the spine and at each slice against the writes of the layers that the model processed up to its stop, and fail on such a write (test plan, deliberate test bug D45), as does assertion a_commit_unsquashed of ks_dec_write. A scoreboard or Q FIFO entry left at the flush would hang the next decode until the watchdog ends the test, which was not tried on a copy of the RTL
   * - 4
     - Calibration reads a slot after the writeback has released it, so patterns of one job are counted against another job's decoded bits.
     - high
     - Calibration claims at most one frame at dispatch and holds its slot until counted or failed, reading in step with the writeback's CRC read. ks_cal_hold keeps the load end of the claimed slot from the allocator until the last soft read has returned.
     - tb_top_cal_full_slots and tb_top_large_cal_full_slots, every count compared with the model after each round with every slot in use while a frame is claimed, and after each round a derivation whose tables, both copies of every class, are compared with the model's; tb_calib (reads only of the claimed slot, one release per claimed frame, and no release while a calibration read of the slot is between its request and its data, deliberate test bug D47 of the test plan); assertion cal_reads_held_slot in ks_top (slot still granted, generation of the claim); the slot probe of every top-level test, which fails a release of the held slot at its load end (deliberate test bug D48) and expects it one cycle after calibration's release
   * - 5
     - A stalled packet resumes after its transfer timed out and its slot was reused, and overwrites the new job's data.
     - high
     - A timeout closes the transfer, the allocator checks the transfer id of every word against the slot table of the cycle in which the soft buffer grants it onto the write channel, a word that fails is dropped and the rest drained, and a slot is freed only after granted writes have landed.
     - tb_sense_path (stalled packet resumed after its slot was reused), tb_top_stall_resume and tb_top_large_stall_resume (the slot given to another transfer before the stalled packet resumes, and packets queued behind it on its port either delivered or timed out as the model predicts). Their data checks do not see every part of the fix. With the check applied to the first word of a packet only, tb_top_stall_resume fails on DROPPED_PACKETS and assertion a_checked_slot_held of ks_slot_alloc while every completion and data byte matches the model (test plan, deliberate test bug D50). A check against the slot table of the cycle before, which lets a close in the same cycle pass, is caught only by a_checked_slot_held (D4), and a slot returned while a granted word is still on its way to the macros only by tb_ingest_release_held and its small form (D7). tb_ingest_closed_word and tb_ingest_end_reject, each with its small form, check that the words of a closed transfer are dropped, the rest of the packet drained and the packet counted in DROPPED_PACKETS
   * - 6
     - A request to a dead die at the head of an issue-order timeout queue blocks expiry of every later request.
     - high
     - Each outstanding request has its own age counter, aged by a common tick, and expires between 1 and 1.25 timeouts after issue.
     - tb_seq run_dead_die (other jobs complete while a die never answers), tb_top_large_load_dead_die and ``make load`` (tb_top_large_load_dead_die_long): with one die that never answers and one job in eight on it, the block completes 558,067 codewords a second (484,123 for jobs on other dies) against 514,801 without the dead die (tb_top_large_load_long). The cores stay busy, and the dead die's jobs take a share of them for their decodes of the other replica. Every job on the dead die timed out or found it blocked as the model gives. These figures are those of the README, measured under the simulator alone on the RTL before the soft buffer took its port words into port registers and its read latency rose from 5 to 7 cycles, and not measured again since
   * - 7
     - A late response from a timed-out request matches the same tag's next job.
     - high
     - The request id carries a per-tag sequence count kept across jobs.
     - tb_seq run_late_response, tb_top_late_response, tb_top_large_late_response
   * - 8
     - Small build: four jobs hold the four slots and wait for senses on a die that holds a fifth job's page, which waits for a slot.
     - high
     - Dies are owned from sense to the end of their transfer and taken in pairs, the oldest waiting job reserves, and a slot is requested only after both senses settle.
     - tb_seq run_die_contention with 32 tags and 4 slots, tb_top_die_contention on the small build, tb_top_large_die_contention (22 jobs, 16 slots)
   * - 9
     - One replica reads erased and the other times out, and the job completes as erased with passes left.
     - high
     - A job is erased only when both replicas are delivered and erased in one pass. A lone erased replica is excluded.
     - tb_seq run_classification (both erased, one erased, erased plus timeout), tb_top_erased
   * - 10
     - At the two-replica operating point both replicas sit near the syndrome weight of random data, so no fixed threshold separates them from a misdirected page.
     - high
     - Weights follow each replica's syndrome weight minus the lower of the two, and the absolute threshold applies only to a lone replica.
     - ``make fer``, whose two-replica curve passes through the classification rule, measures 2.64 dB of gain (at least 2.5 dB required), and good plus misdirected replica against the good one alone 0.00 % (within 1 %); tb_top_misdirected; tb_seq run_classification (misdirected replica excluded, two replicas near the weight of random data kept)
   * - 11
     - Slots held from the first sense to the writeback result starve the cores.
     - high
     - A slot is taken after both senses settle and released at the end of its load.
     - The slot probe bound into ks_top in every top-level test: each load end of a slot that calibration does not hold must reach the allocator one cycle after the mapper's o_load_end (two when it meets calibration's release), and each slot so released must be back on the free list within the allocator's return bound of NUM_SLOTS + 2 x NUM_PORTS + 6 cycles. An allocator that returns released slots only while no word of any slot is on its way to the macros fails tb_top_cal_full_slots through the probe alone (test plan, deliberate test bug D49). tb_seq checks the open bits of every slot request, which a request made before both senses settle gets wrong. tb_top_large_load_skew and ``make load`` (tb_top_large_load_skew_long): with every B sense 6 to 10 packet times after A, the large build completes 514,801 codewords a second (target 461,538), the cores' own rate, with 16.00 of 16 slots held on average and 16 at peak. With every stream at one beat a cycle, ks_top with the large parameter set and 8, 6, 4 or 2 slots instead of 16 keeps the same rate (514,798 to 514,801 codewords a second) with every slot held, so the full rate needs at most 2 of the 16 slots (``make load``, tb_top_large_slots8_load_full_rate_long to tb_top_large_slots2_load_full_rate_long). These runs fail only below the target, so a slot held longer would still pass them. Their figures are those of the README, measured under the simulator alone on the RTL before the soft buffer took its port words into port registers and its read latency rose from 5 to 7 cycles, and not measured again since
   * - 12
     - Loads hold all six banks for 144 cycles and block every ingest port.
     - medium
     - Arbitration is per slot. A load blocks only writes to its own slot, and the other ports' words share the write channel round robin.
     - tb_sense_path measures every port at 1.000 beats a cycle during back-to-back loads
   * - 22
     - TLC at 5.7 dB. Calibration derives the entries of class 3 at T = 0, where upper-state cells outnumber lower ones in the band below the hard threshold, so pattern 5 gets +5 and pattern 2 gets -5. Tracking then walks T[3] to -30, where that band holds more lower-state cells, and both weak entries now carry the wrong sign. A single-replica job needs about 6.2 dB instead of 5.3 and fails in pass 0 where release 1.0 corrected it. Later derivations do not repair the entries, because the old reads dominate the counts.
     - high
     - While tracking is enabled, the pattern counts take only level reads at T[c]. A move restores the class's reset entries through the shadow tables and a swap, and T[c] changes only once that swap has taken effect. The class's pattern counts are cleared at the same time.
     - tb_top_track_walk and tb_top_large_track_walk: T[3] walks from 0 on the TLC channel in pass 0, firmware holds the tables and T[3] must not change while the first move waits, T[3] must never read changed while the move's swap is pending, every class's shadow and active table is compared with the model after each move (class 3 then holds the reset entries), and every job after a move is decoded by the model with the reset entries. Both passed (``make test-one``), T[3] settling at -30 after 28 counted frames in 4 moves (-16, -25, -29, -30). The C model's pass-0 frame-error rate at 7.15 dB on the TLC channel with replica A alone (``make fer``, README) is 2.94e-2 at zero offsets, 0 at the settled offset of -30 with the reset entries and 2.4e-3 there with entries derived from 200 frames read at -30.
   * - 23
     - A recipe reads -20, -40 and -60 in passes 1 to 3, and class 3 has walked to -30 from drifted pages. A fresh page of class 3 at 2.5 dB, which pass 0 at offset 0 corrects in release 1.0, fails at -30, and the recipe added to T reads at -50, -70 and -90, so the job ends uncorrectable.
     - high
     - Each recipe entry has a RELATIVE bit. Only relative entries are added to T, and absolute entries sense at their own offsets as in release 1.0.
     - tb_top_track_relative and tb_top_large_track_relative: relative and absolute entries on classes with T at -60, -128, 0 and +100, sums saturating at both ends, every sense's offsets checked against the rule. Both passed under Verilator and the small build's test under the simulator (``make test-one``)
   * - 24
     - TLC at 3 dB, both replicas in class 3, recipe pass 1 at -30. Pass 0 at T = 0 almost never corrects, so with only pass-0 frames counted L[3] and H[3] stay 0, T[3] never moves, and every job senses twice indefinitely.
     - high
     - A level read at any offset counts. Each class gathers L and H at one anchor offset A[c], set by the first counted read after a clear, and reads at other offsets are skipped. A move sets T[c] to A[c] minus the step.
     - tb_top_track_recipe and tb_top_large_track_recipe: frames that pass 0 cannot decode are corrected by a level pass at -30, the first move must gather at A = -30 and bring T[3] within TRACK_STEP_MAX of it, and pass 0 then senses at the new T[3]. Both passed (``make test-one``), two frames counted from pass 1 moving T[3] from 0 to -30
   * - 25
     - A move changes T[3] in the cycle in which a firmware write of T[5] takes effect. One change pulse cannot carry both, and a lost change leaves the sequencer's copy at 0 while the table holds -8, so class 3 never counts or moves again. A move that read T[3] before a firmware write of it and writes after loses the write, with a step from counts that the write discarded.
     - high
     - At most one change leaves a cycle. A firmware write of T[c] cancels a move of class c in any phase, and a move's change waits a cycle behind a firmware change. The interface specification states every meeting of a write with a move, an addition or a sense.
     - tb_top_track_write_meet and tb_top_large_track_write_meet: writes of T[3] and T[5] while a move of class 3 waits for the tables, and writes of either swept from 11 cycles before to 4 cycles after the measured change of the move, with both classes' offsets checked at the next senses and the registers, the entries and TRACK_MOVES compared with the model. Both passed (``make test-one``). Whether a write fell in the very cycle of the move's change is not seen at the ports (known issues)
   * - 26
     - The plan added T to every sense whether or not tracking was enabled. After disabling, or after firmware preloads T with tracking disabled, pass 0 then reads at T and not at the zero offsets of release 1.0, as the plan itself stated.
     - low
     - T is added only while tracking is enabled, and the enable reaches the sequencer by the same change pulse and lag as T.
     - tb_top_track_disable and tb_top_large_track_disable: T[3] preloaded while disabled, senses at the offsets of release 1.0 while disabled, disabling with a move pending keeps T, L, H and A, and enabling again restores the offsets of T. Both passed (``make test-one``)
   * - R1
     - The channel controllers descramble every page, so an erased page (all ones) reaches the ingest as a pseudo-random pattern with a zero count near half the bits and is never recognized.
     - high
     - Pages arrive still scrambled. The ingest counts zeros on the delivered hard plane and descrambles all three planes with the key of the requested address before the syndrome accumulator and the soft buffer.
     - tb_sense_path (zero count and syndrome weight against the model on scrambled streams), tb_top_erased (erased pages arrive as all ones)
   * - R2
     - An LLR table swap after a partial shadow update activates unwritten or stale classes, and firmware and calibration can interleave writes to the shadow tables.
     - high
     - A class is written whole, a swap activates only the classes written since the last one and leaves the shadow equal to the active tables, and one holder at a time owns the shadow tables.
     - tb_mapper (only written classes change, shadow equal to active after a swap, no swap during a load, lock refusal)
   * - R3
     - After a timeout the die is either owned forever or released while the late answer is still due, so the next job on the die meets it.
     - high
     - A timed-out die stays blocked until the lateness limit has passed or firmware unblocks it, and a pass treats a blocked die as an immediate failure of that replica.
     - tb_seq run_timeouts (die blocked and released, blocked replica failed at once), tb_top_timeout
   * - R4
     - The absolute garbage threshold excludes good replicas at the operating point of the two-replica gain.
     - high
     - The garbage threshold applies only to a lone remaining replica.
     - tb_seq run_classification (lone garbage replica excluded, two noisy replicas kept), make fer
   * - R5
     - A short packet gives a low syndrome weight, and the good replica is then excluded by the difference rule.
     - high
     - The lower syndrome weight is taken only over replicas that earlier rules have not excluded, and a lone remaining replica is judged by the garbage threshold alone.
     - tb_seq run_classification (short packet on one replica leaves the other at weight 3)
   * - R6
     - A reset during host traffic leaves AXI bursts open in the interconnect, and old responses reach the new session.
     - medium
     - The specification requires the host interconnect and the flash controllers to reset with the block (interface specification, section "Reset").
     - specification only; tb_top_reset resets the host memory model with the block, as the specification requires of the interconnect

Physical organization
---------------------

After the decoder core failed global routing and the soft buffer failed placement, the architecture gained its section "Physical organization", and one reviewer read it against the core and the soft buffer as built. Rows 13 to 17 are that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 13
     - A frame converges at layer L, and layer L + 1's first write follows one cycle later. If the flip bits climb a registered tree and the commit decision comes back through further registers, that write lands in the slices before its squash, the rotation state in the spine and the posterior disagree, and a converged frame fails its CRC.
     - high
     - The stop and commit loop keeps its three stages: the slice's flip register, the spine's verdict and commit registers, and the slice's posterior write register. The commit leaves the spine from a register of its own, one copy per slice, and the nets of the loop have budgets (decoder design, section "Nets between the spine and the slices"). No stage was added, so the bypass and hand-off rules stand.
     - tb_dec_stop_in_flight (stops in mid-iteration with the next codeword started, on the default and the adverse-order codes), tb_dec_core (same decoded bits and cycle figures as before the split: 4,662 cycles a codeword on the default code, measured again after the sign memory was packed and the core's inputs were registered, with the loop unchanged); a deliberate test bug on a copy of the RTL, the slices' commit squashed one cycle late, fails tb_dec_core on decoded bits, and both tests on the commit count of every slice and on assertion a_commit_copies (test plan, D46)
   * - 14
     - Parity failures in lanes 10 and 200 of one layer lie in two slices. An XOR across slices reports the layer clean and the core stops with a nonzero syndrome, and at Z of 128 the copied upper lanes cancel every failure.
     - high
     - Each slice sends the OR of its lanes' failures, and the spine ORs the slice bits masked at Z. A slice of 32 lanes never straddles a Z of 128, so the mask applies to whole slices.
     - tb_dec_parity_slices (failures in two and four slices at Z of 256, one and two lanes at Z of 128, and noisy frames ending in a trapping set); deliberate test bugs on copies of the RTL, an XOR in the spine's reduction with and without the mask, fail it
   * - 15
     - Calibration expects the raw data a fixed three cycles after its read, and the read passes from the writeback through calibration into the soft buffer, which refuses the mapper and the ingest in the same cycle. Slot slices and registered boundaries move the return, so decoded columns are counted against other columns' data, and the chain across three units cannot meet the clock.
     - high
     - ks_calib registers the writeback's read at its port, and ks_soft_buffer registers every read request at its ports (a two-entry queue for loads, whose ready comes from a register), and the slot allocator answers each ingest write check from a register, against the slot table of the grant cycle. Calibration takes the read latency from SOFT_READ_LATENCY in ks_pkg, and the mapper pairs its data by the data-valid strobe. The latencies are given in the design document, section "Soft buffer" of the sense path. The two paths through ks_cal_hold are registered too: ks_calib drives the hold pulse from registers a cycle after the dispatch handshake, and ks_cal_hold drives the release to the slot allocator from registers.
     - every tb_top_cal and tb_top_large_cal test and tb_top_large_load_cal under the simulator, bit-exact against the model; tb_calib, tb_sense_path, tb_sense_path_small, tb_mapper, tb_writeback and tb_sense_path_props; assertion a_count_pairs_column of ks_calib, active in every run, that the soft read answered by each data-valid strobe is of the slot and column of the decoded column being counted; assertions a_hold_before_release of ks_calib and a_held_slot_kept of ks_cal_hold, and make formal-slot, under the assumption that no slot is freed, nor its load ended, while a load read of it has not been answered (m_load_end_answered, m_free_answered), whose load end half make formal-mapper proves at the mapper's ports (a_load_end_answered) and which every top-level test asserts at the mapper's ports
   * - 16
     - A unit built of slice blocks and itself placed as a block in the top needs the upper layers for its own grid and buses. Its abstract then blocks them, and the top can neither connect power to it nor route over it. Today's units already strap M6 and route to M7.
     - high
     - One level of blocks only. A leaf routes M2 to M5 under its own grid, whose M5 straps are its supply pins, and its abstract blocks M1 to M5. The parent routes over a block on M6 and M7 and joins its M6 straps to the block's M5 straps. The tops are not assembled, and the top's own logic is a unit of its own (ks_top_glue).
     - The sign-off run of ``make pnr`` (implementation document, section "Sign-off run"): the slot slice and the lane slice routed on M2 to M5 alone, with no router violation and setup and hold met at both corners, and their abstracts block M1 to M5; ks_soft_buffer at its full size from 16 slot slices (two rows around a channel of 280 um) and ks_dec_core from 8 lane slices (two half rows around the spine's strip), each parent with its M6 straps joined to its blocks' grids and routing over them on M6 and M7, passed ``make pnr-check`` with every net routed and no router violation (117.8, 21.1, 407.9 and 19.3 ps and 16.5, 11.9, 340.5 and 45.5 ps of setup and hold slack at WC and BC); ks_top_glue passed; ``make equiv`` proved every routed netlist of the run equal to its RTL. The earlier layouts of the soft buffer, which missed before the slices stood in two rows around one write channel and one read tree and before the timing repair alone after global routing, are in the implementation document, sections "Soft buffer from slot slices" and "Attempts at the full size"; ks_mapper with ks_llr_tables as a trial leaf block passed every check with all supply shapes connected
   * - 17
     - With two corners a block's abstract gives a slow and a fast timing model, while the parent's stock block rules look for one typical model. One model at both corners checks hold at the fast corner with slow or typical delays, which passes where it should fail.
     - medium
     - The parent's settings give its WC corner each block's slow model and its BC corner each block's fast model, and leave the typical model out. The sign-off check reads back the model of each block at each corner and fails the parent unless every block instance was timed by its slow model at WC and its fast model at BC.
     - ``make pnr-check`` of ks_mapper with ks_llr_tables as a trial block, on a copy of the settings: passed with the fast model at BC (24.6 ps of hold slack), and failed ("block ks_llr_tables fast model at bc 0 of 1") with the typical model at BC, which gave 29.4 ps; the sign-off report of ks_dec_core from its eight slices (``make pnr-layout UNIT=ks_dec_core``): every slice instance timed by its slow model at WC and its fast model at BC (8 of 8 at each corner), 19.7 ps of hold slack at BC; the sign-off run of ``make pnr``: every slice instance timed by its slow model at WC and its fast model at BC, 16 of 16 in ks_soft_buffer and 8 of 8 in ks_dec_core
   * - 18
     - Once the soft buffer has one shared write channel, a port holds tready low only for the channel. A code with Z of 128 and 8 circulants in every column (640 circulants, row degree 40) delivers a column's hard plane every 6 cycles while the syndrome accumulator takes 8, so later hard planes are overwritten before they are folded in, the syndrome weight is wrong, and a readable replica is excluded. The same holds at Z of 256 with 13 to 16 circulants a column.
     - medium
     - The port also holds tready low while its accumulator has not finished the previous column, and full rate is stated only for columns of at most 12 circulants at Z of 256 and 6 at Z of 128.
     - tb_ingest_full_rate and tb_ingest_full_rate_small (4 and 2 ports): two packets back to back on every port at one beat a cycle, on a code of Z 128 with 8 circulants in every column (640 circulants, row degree 40), one of Z 256 with 16, and both, also after a reset with words waiting. Every syndrome weight, zero count and bank word matches the model, and every port holds tready low under a valid beat (291 of 1,252 cycles at Z of 128, 255 of 1,216 at Z of 256). tb_top_backpressure and tb_top_large_backpressure: jobs on codes with such information columns at one beat a cycle, every completion and data byte compared with the model, tready low under a valid beat in 528 and 1,968 cycles. tb_ingest_rate_limits and tb_ingest_rate_limits_small: codes of 6 and 12 circulants a column, which must keep full rate, keep tready high on both builds, also for a packet cut after whole columns and followed at once by the next
   * - 19
     - The port-budget rule first applied to leaf blocks too. A parent balances its tree to its blocks' clock pins, so its registers are clocked a slice's insertion delay (300 to 570 ps at WC) before the slice's own. Counted from a clock that late, the slice's flip and parity outputs could arrive up to 570 ps after the spine captures them, and every net of the parent into a slice would be held that much longer.
     - high
     - A leaf block counts its port delays from its clock pin (its own constraints, the lane slice's and the slot slice's), since its parent times it through its per-corner models. Only units count from the clock at their registers.
     - The sign-off run of ``make pnr`` (implementation document, section "Sign-off run"): ks_soft_slot under its own constraints (438.3 and 63.2 ps of setup and hold slack at WC, 603.7 and 19.4 ps at BC) and ks_dec_slice under its own (68.4 and 30.6 ps at WC, 434.0 and 16.6 ps at BC), neither with a port clock on a register in its sign-off report; ks_soft_buffer at its full size from its slot slices (117.8 and 19.3 ps at WC, 407.9 and 21.1 ps at BC) and ks_dec_core from its lane slices (16.5 and 45.5 ps at WC, 340.5 and 11.9 ps at BC), no router violation, every slice timed by its slow model at WC and its fast model at BC; ``make equiv`` proved all four routed netlists equal to their RTL
   * - 20
     - Units at the block's own ports (front end, host master, flash port, sense ports, the top's logic) launch and capture at the top's insertion delay, while the block's port budgets sat on the edge at the block's clock pin, which leaves an output such as the AXI write valid about 250 ps for its path.
     - high
     - Every unit counts its port delays from the clock at one of its own flip-flops, which follows its tree at each corner. The interface specification states that the block's port delays count from the clock at its registers, as for a hard block whose integrator drives its clock pin early, and gives that insertion delay at each corner.
     - Interface specification, section "Timing", with the insertion delay that ``make pnr`` measured (780.3 ps at WC and 511.2 ps at BC, the soft buffer's latest flip-flop); the sign-off run of ``make pnr``: every unit of PNR_UNITS with setup and hold met at WC and at BC, no router violation, and its port clock inside the arrivals at its flip-flops at both corners (ks_front_end: 220.2 ps within 216.7 to 224.3 ps at WC, 128.1 ps within 122.5 to 130.9 ps at BC), and ``make equiv`` over every routed netlist; implementation document, sections "Port clock" and "Sign-off run"
   * - 21
     - Calibration reads a claimed frame's 128 information columns one a cycle ahead of loads. A load that meets them takes 154 + 128 = 282 cycles, not the stated figure.
     - low
     - The mapper budget is 144 cycles a load plus at most one claimed frame's information columns. With the single read port a load waits in every cycle that takes a calibration read, so a load of the default code takes 155 cycles alone (read latency 8) and at most 155 + 128, and four loads and one such frame take 748 of the 5,200 cycles of a codeword (interface specification, section "Soft-buffer reads").
     - tb_top_large_load_cal and its long form tb_top_large_load_cal_long: every load timed from the mapper's command to its end and held to Nb + 11 + 128 cycles, and to the exact cycle that the read rule gives from its own reads and the calibration reads presented, in every top-level test; one job in 16 at 12 iterations moves the cores' phases so that loads meet claimed frames. The long form (``make load``) had 448 loads, 4 of them held behind calibration reads, the longest 283 cycles after meeting all 128 reads of a claimed frame, at 502,253 codewords a second (1,194.6 cycles a codeword, at least 461,538 required); the short form (``make test-one TB=tb_top_large_load_cal``) met none and kept 513,237. tb_soft_buffer and tb_soft_buffer_small hold loads behind runs of 1 to 20 calibration reads of other slots, each to its exact cycle
