Calibration
===========

Calibration (ks_calib, ``rtl/calib``) counts the soft patterns of corrected frames against their decoded bits, per die class, and derives new LLR table entries from those counts. Its registers are those of region 0x4 of the interface specification, and the derivation follows the section "Calibration derivation" of the design document.

Claim and slot hold
-------------------

At most one frame is claimed at a time. A frame is claimed in the cycle of its dispatch handshake when ENABLE is set and no frame is claimed, and its tag, slot, die classes and weight codes are registered. Nothing upstream waits for the claim. The hold pulse (o_hold_valid, o_hold_slot) leaves from registers a cycle after the handshake, so the handshake ends at calibration's registers, and it still reaches ks_cal_hold long before the claimed slot's load ends, because a load takes at least 144 cycles.

The claimed frame keeps its soft-buffer slot after its load, because calibration reads the soft planes again while the writeback checks the CRC. ks_cal_hold sits between the mapper's load-end pulse and the allocator. It keeps back the load end of the held slot and later sends the release of calibration on the same input. When a mapper load end meets that release in one cycle, the load end is sent a cycle later. Load ends are a whole load apart, so one register is enough for this. The pulse to the allocator (o_release_valid, o_release_slot) is registered, so every load end and release reaches the allocator a cycle after it left the mapper or calibration, and no path runs from either unit through ks_cal_hold into the sense path. The slot allocator is not changed.

The claim ends when the frame's CRC verdict is known and its last soft read has returned. The slot is then released. A frame that failed (not converged, or CRC mismatch) frees the claim at once. A corrected frame frees it when its counts have been added. A new claim is taken a cycle after the old one ends at the earliest, so ks_cal_hold sees its hold at least two cycles after the release, and the release always comes after the held slot's load end, since the frame is read for its CRC only after its decode.

Count
-----

The writeback shows calibration its CRC read: the start pulse with tag, slot and Z, every returned column of the CRC pass with its index and 256 decoded bits, and the verdict. All of these are registered at the port of ks_calib before use, so the soft reads that a returned column starts leave calibration from registers, and the chain from the writeback through calibration into the soft buffer holds a register at each boundary. The frame being read is the claimed one when its tag and slot match the claim, and calibration then tells the writeback, which sets the calibrated bit of the pass result for a corrected frame. The sequencer copies that bit of the last result of a job into the CALIBRATED flag.

For each returned column of the claimed frame, calibration reads the same column of the held slot through the soft buffer's read port, where its reads come first and are never held back. The soft data returns SOFT_READ_LATENCY cycles later on the read bus that the soft buffer shares with the mapper, with calibration's own data-valid strobe (section "Soft-buffer reads" of the interface specification). Calibration registers the bus at its port in the cycle after that strobe, so the decoded column waits in a delay line of SOFT_READ_LATENCY + 1 stages and both meet at the port register. An assertion of ks_calib checks every count against the soft reads in the order their data returns: the read taken off by each data-valid strobe must be of the same slot and column as the decoded column that entered the delay line SOFT_READ_LATENCY cycles before. Counting then takes the three registered steps below.

============= ==========================================================================
stage         action
============= ==========================================================================
group counts  for each replica, bin (pattern, decoded bit) and group of 32 lanes, a popcount of the lanes that match, lanes at or above Z masked (512 six-bit counts)
column counts the eight group counts of each replica and bin are summed (32 nine-bit counts)
frame counts  added into 17-bit counts per replica and bin, cleared at the start of the frame
============= ==========================================================================

The frame counts are held apart from the stored counts. When the verdict is good they are added to the stored counts of each replica with a nonzero weight code, one class at a time, in the states below. When both replicas count into one class, their frame counts are summed first and the class is written once.

============= ==========================================================================
state         action
============= ==========================================================================
COMMIT_READ   reads the stored counts of the class and registers the frame counts to add
COMMIT_LOAD   registers the 16 stored counts of the class
COMMIT_SUM    adds the frame counts into the low 17 bits and registers the 16 carries
COMMIT_CARRY  adds each carry into the high 15 bits, saturating the count at all ones
COMMIT_WRITE  writes the class from the registered counts
============= ==========================================================================

The saturating add of 32 bits is split over two cycles, because in one cycle it missed the clock in the synthesis estimate of ks_small. The write data and the write enable of the RAM come from registers, so no adder drives a macro pin. A commit of one class takes five cycles and a commit of two classes ten, followed by a cycle that frees the claim. Each counted frame adds 1 to CAL_FRAMES and to the frames since the last derivation, both saturating.

The stored counts are 32 classes of 16 counts of 32 bits, one 512-bit word a class in a 1R1W RAM (ks_ram_1r1w, 12 register-file macros of 32 x 46). A valid bit per class is reset and cleared by CLEAR, and a class whose bit is clear reads as zero, so neither reset nor CLEAR writes the RAM. The read port serves a walk or a commit first, which never run together, and a CAL_COUNT read in any cycle that they leave free. A CAL_COUNT read is acknowledged in the cycle after its RAM read, so it takes at least three cycles.

A CLEAR written while a frame's counts are being added cancels the rest of that addition, with its remaining class writes and its increments of CAL_FRAMES and of the frames since the last derivation, so the frame counts as added before the CLEAR. A CLEAR in the cycle of a class write does not stop the registered write enable, so the RAM row is still written, but the valid bit of the class is cleared in that cycle and the row reads as zero. An addition that starts after the CLEAR reads every class as zero and counts the frame whole.

Derivation
----------

A derivation starts on a write of DERIVE or when the frames since the last derivation reach a nonzero CAL_FRAME_THRESHOLD. It raises the lock request of the mapper's tables (BUSY) and holds it until the grant, which the tables give only while firmware does not hold the lock and no swap is pending. It then registers CAL_SCALE and CAL_MIN_COUNT and walks the classes in order (ks_cal_derive).

============= ==========================================================================
state         action
============= ==========================================================================
WALK_READ     reads the counts of the class from the RAM
WALK_LOAD     registers the 16 counts of the class
WALK_ENTRIES  issues one pattern a cycle, patterns 0 to 7, into the entry pipeline
WALK_DRAIN    waits for the eighth entry
WALK_WRITE    writes the class whole into the shadow tables if its total passes, then goes to the next class
============= ==========================================================================

The entry pipeline has three stages: the counts plus one and their zero flags, the two leading-one logarithms, and the difference with its sign and magnitude. The scaled magnitude is rounded, saturated and negated as it is written into the class table. The class total is summed by a tree of two-input adders in four stages (36 bits wide at the end, so that it never wraps) and compared with the minimum in a fifth, which is done before the class is written. A walk takes 15 cycles a class, about 480 cycles in all.

After class 31, calibration drops its request and sends the swap pulse, which gives the tables back, and raises the CALIBRATION event of the front end. The swap itself is applied by the mapper between two loads.

The stored counts are not added to while a walk runs, so the walk sees the counts as they were when it took the tables. A frame whose verdict is good during a walk is flagged at once, and its counts are added after the walk. A walk does not start while such an addition is running.

Threshold tracking
------------------

Threshold tracking (ks_cal_track) holds the tracked offset T of each of the 32 die classes, the tracking enable and the tracking parameters of region 0x4, and moves the offset of a class toward the point where the weak bands either side of the hard threshold balance. It works from the frame counts that calibration already forms for each claimed frame, so it sees only frames that calibration claims and counts. The arithmetic of a move is that of the design document's section on the tracking step.

State
~~~~~

============== ================ ===========================================================
state          size             meaning
============== ================ ===========================================================
T              32 x 8 bits      tracked offset of each class, signed, reset 0
enable         1 bit            TRACK_CTRL.ENABLE, reset 0
L, H           32 x 2 x 24 bits tracking counts of each class, saturating at 0xFFFFFF
A              32 x (8 + 1)     anchor offset of each class and its set bit
pending        32 bits          a move of the class is decided and neither done nor cancelled
TRACK_MOVES    32 bits          moves that changed T, wrapping
============== ================ ===========================================================

Every item is held in flip-flops with a synchronous reset, so reset leaves T at 0, tracking disabled, every L, H and A cleared, no move pending and TRACK_MOVES at 0. The parameters reset to the values of the register table. A write of 0 to TRACK_MIN_COUNT stores 1.

Pattern counts
~~~~~~~~~~~~~~

The claim registers also take the sense record of each replica (hard offset and level bit) from the dispatched job. When the commit of a corrected frame starts, each replica with a nonzero weight code adds its pattern counts if tracking is disabled, or if its read is level and its hard offset equals T of its class. T and the enable are taken as they are at the start of the commit's first cycle. The choice is kept for the whole commit and the same-class merge uses it. A frame in which neither replica adds counts still goes through COMMIT_END, so CAL_FRAMES and the frames since the last derivation step as before. While tracking is disabled the rule is exactly that of release 1.0.

Tracking counts
~~~~~~~~~~~~~~~

The weak-band sums L_r and H_r of each replica are registered from its frame counts in every cycle in which the commit machine is idle, so they hold the counts of the commit's first cycle through the commit. L_r is the count of pattern 5 with bit 0 plus that of pattern 2 with bit 1, and H_r the count of pattern 4 with bit 1 plus that of pattern 3 with bit 0. Their sums over both replicas are registered in the commit's first cycle from the registered L_r and H_r of the cycle before. This gives the same sums, because the frame counts stay unchanged from the end of counting until the claim is freed, and the commit starts a cycle after the end of counting at the earliest. An assertion of ks_cal_track checks this at every commit start. The registered sums keep an add of four counts out of the path from the count registers. The addition thus needs one saturating 24-bit adder per replica path.

The tracking addition takes place in the cycle in which the frame is added (COMMIT_END without a CLEAR, the cycle in which CAL_FRAMES steps), if the enable is set at the start of that cycle. Replica A is taken first. A replica with a nonzero weight code and a level read whose class has no pending move sets A of its class to its hard offset if A is not set, and adds L_r and H_r to the class if its hard offset equals A. Replica B compares with the anchor that A set in the same cycle when both are in one class, and the two additions are then made in one step. A is set in that cycle, while the saturated sums of L and H are registered and written into the class in the next cycle, so the new A can be read from the following cycle and the new L and H from the cycle after. The sums are written a cycle late because the 32-way selection, the saturating add and the write of 32 classes did not meet the clock in one cycle in the large build (``make synth``). For the same reason the counts of the claimed classes are selected into registers a cycle before the addition, with a flag for a class cleared in that cycle, since between two additions a class changes only by a clear. A write of TRACK_OFFSET of the class or CLEAR in the cycle of the addition or the next drops the registered sums.

Move decision
~~~~~~~~~~~~~

A move is decided in the second cycle after the addition, from the registered sums, which the class took in the cycle before. A class that was added to gets its pending bit if its L + H is at or above TRACK_MIN_COUNT and tracking is still enabled at the start of that cycle. The pending bit is seen from the third cycle after the addition (TRACK_STATE bit 9). A cancel of the class in the cycle of the addition or in either of the two cycles after it (a write of its TRACK_OFFSET, a write of TRACK_CTRL with ENABLE 0, or CLEAR) drops the decision. A pending class adds no tracking counts, but its frames are claimed, counted and loaded as usual.

Move engine
~~~~~~~~~~~

The engine serves one move at a time, the lowest pending class first, and takes a class only while tracking is enabled. In the cycle in which it takes the class it registers L, H, A and T of the class and TRACK_GAIN, TRACK_DEAD_BAND, TRACK_STEP_MAX and TRACK_LIMIT. The step is then computed in registered stages, one a state, so no stage holds more than a leading-one search, a 9-bit subtraction, an 8 x 8 multiply or a 10-bit clamp.

============= ==========================================================================
state         action
============= ==========================================================================
MOVE_IDLE     takes the lowest pending class and registers its state and the parameters
MOVE_LOG      leading-one logarithms of L and H, and their zero flags
MOVE_DIFF     difference of the logarithms, its sign and magnitude, and the dead-band test
MOVE_SCALE    magnitude times TRACK_GAIN
MOVE_STEP     product shifted right by 5, limited to TRACK_STEP_MAX and signed, or the largest step for a zero count
MOVE_OFFSET   A minus the step, 10 bits wide, clamped to plus or minus TRACK_LIMIT (N)
MOVE_CHECK    N equal to T clears L, H, A and the pending bit and ends the move, otherwise the move goes on
MOVE_WAIT     waits until no derivation is in progress
MOVE_LOCK     raises the lock request of the shadow tables and waits for the grant
MOVE_WRITE    writes the reset table (12 0 3 -3 3 -3 0 -12 for patterns 0 to 7) into the class through o_wr_valid
MOVE_SWAP     requests the swap, which gives the tables back
MOVE_SETTLE   waits until i_swap_pending is low, so the swap has taken effect
MOVE_CHANGE   changes T in a cycle in which the commit machine is idle and not starting and no firmware change is taken
============= ==========================================================================

In the cycle in which the change is made, T of the class takes N, the change pulse is registered, the valid bit of the class in the count store is cleared, so its pattern counts read as zero, L, H, A and the pending bit are cleared and TRACK_MOVES steps. The CALIBRATION interrupt is raised only by a derivation's swap (o_irq), never by a move. When nothing holds it back and the swap takes effect in the cycle after its request, a move changes T 17 cycles after the cycle of the frame's addition, and its change pulse leaves a cycle later.

The engine enters MOVE_LOCK only from a cycle in which the derivation is idle. A derivation that starts while the move is in MOVE_LOCK to MOVE_CHANGE waits (BUSY) with its lock request held back, and its walk cannot start, until the move has changed T. It therefore waits a few cycles beyond the swap, for the commit machine. A walk that read the class before the change would otherwise derive its entries from reads at the old offset and write them back over the restored table. A move that becomes ready while a derivation waits, walks or swaps waits in MOVE_WAIT until the derivation is over. The calibration lock request is the OR of both requests, and o_wr_valid, o_wr_class, o_wr_table and o_swap_valid are shared, since the two never hold the tables together.

Cancels
~~~~~~~

A write of TRACK_OFFSET c clears L, H and A of class c and cancels its move. A write of TRACK_CTRL with ENABLE 0 cancels every move and keeps T, L, H and A. CLEAR clears L, H and A of every class and cancels every move. A cancel clears the pending bit at the end of the cycle of the write, and acts on a move in progress as follows. A write of TRACK_OFFSET of another class, or of TRACK_CTRL with ENABLE 1, does not cancel the move, and a write of a tracking parameter does not affect a move that has already taken its class.

=============================== ============================================================
move state at the write         outcome
=============================== ============================================================
MOVE_IDLE (pending only)        the pending bit is cleared and the class is not taken
MOVE_LOG to MOVE_LOCK           the engine is idle from the next cycle, nothing is written, and the lock request drops in the next cycle, also when the grant arrives in the cycle of the write
MOVE_WRITE, MOVE_SWAP           the class write and the swap go ahead, so the class keeps the reset table, and the engine ends after the swap has taken effect without changing T
MOVE_SETTLE                     the engine ends when the swap has taken effect, without changing T
MOVE_CHANGE                     the engine is idle from the next cycle and T is not changed by the move, also when the change would have been made in the cycle of the write
=============================== ============================================================

Meetings with a frame's addition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register value that a decision uses is the one at the start of the cycle. The table below gives the outcome where a write meets a frame's addition (cycle t, in which CAL_FRAMES steps), the write of its sums (cycle t + 1) or its move decision (cycle t + 2).

========================================== ===============================================================
write                                      outcome
========================================== ===============================================================
TRACK_OFFSET c in cycle t                  the addition is made and L, H and A of c are then cleared, so they read 0, no move is decided
TRACK_OFFSET c in cycle t + 1 or t + 2     L, H and A of c are cleared and no move is decided
TRACK_OFFSET c at the commit start         the pattern-count rule uses the old T
TRACK_CTRL ENABLE 0 in cycle t             the addition is made with the old enable, no move is decided, L, H and A keep the addition
TRACK_CTRL ENABLE 1 in cycle t             no addition is made (tracking was disabled at the start of the cycle)
CLEAR in cycle t                           the frame is not added at all, as for CAL_FRAMES, and L, H and A of every class are cleared
CLEAR in cycle t + 1 or t + 2              every L, H and A is cleared, the sums of the addition included, and no move is decided
TRACK_MIN_COUNT in cycle t + 1             the decision uses the new minimum
TRACK_MIN_COUNT in cycle t + 2             the decision uses the old minimum
========================================== ===============================================================

Change pulse
~~~~~~~~~~~~

Each change of T or of the enable is sent to the sequencer as one pulse of o_track_valid with o_track_change, from registers, in the cycle after the change is taken, which is the first cycle in which the table holds the new value. A write of TRACK_OFFSET c always sends (class c, value), even when the value is unchanged, and a write of TRACK_CTRL always sends an enable change with the new enable in bit 0 of the value. A move's change waits a cycle whenever a firmware change is taken in the cycle in which it would be made. Register accesses are at least two cycles apart, so a waiting move is never held for more than one cycle at a time by firmware, and at most one change leaves in any cycle.

Reset
-----

Reset clears the valid bits of the counts, CAL_FRAMES, the frames since the last derivation, the claim, the walk and the tracking state of section "State" above. The mapper's tables are reset by the same reset, which frees the lock and loads the default table into both copies, so a half-written class never becomes active.

Ports
-----

============================================================= ====== ============== =========================================
port                                                          dir    type           meaning
============================================================= ====== ============== =========================================
i_dispatch_valid, i_dispatch                                  in     decode_job_t   dispatch handshake of the sequencer
o_hold_valid, o_hold_slot                                     out                   pulse a cycle after the claim, registered
o_release_valid                                               out                   pulse, the held slot can be released
i_read_start, i_read_tag, i_read_slot, i_read_z256            in                    start of a CRC read of the writeback
i_read_valid, i_read_column, i_read_data[LANES]               in                    one returned column of the CRC read
i_crc_valid, i_crc_good                                       in                    verdict, good when converged and matching
o_claimed_read                                                out                   the frame being read is the claimed one
o_cal_rd_valid/i_cal_rd_ready, o_cal_rd_slot, o_cal_rd_column out/in                soft-buffer reads
i_cal_rd_data_valid, i_rd_data[REPLICAS][PLANES]              in                    soft planes on the shared read bus, SOFT_READ_LATENCY cycles later
o_lock_req, i_lock_grant                                      out/in                shadow-table lock
o_wr_valid, o_wr_class, o_wr_table                            out    llr_table_t    pulse, one whole class
o_swap_valid                                                  out                   pulse, swap request of a derivation or a move
i_swap_pending                                                in                    the tables' pending swap, the swap has taken effect when low
o_irq                                                         out                   pulse, CALIBRATION event
o_track_valid, o_track_change                                 out    track_change_t pulse, one change of T or of the enable, registered
i_csr_req, o_csr_rsp                                          in/out                region 0x4
============================================================= ====== ============== =========================================

Verification
------------

tb_calib drives ks_calib with the mapper's ks_llr_tables, a soft-buffer model with the latency SOFT_READ_LATENCY and a writeback model that returns the columns of a CRC read with random gaps. It keeps its own count of every claimed frame, with random soft planes and decoded bits, Z of 128 and 256, weight codes of 0, both replicas in one class, frames not claimed and failing verdicts, and compares all 512 counts and CAL_FRAMES through the registers. Derived tables are compared, through the mapper's read-back registers, with ks_cal_derive of the reference model over DPI, fed with the same counts. The test also covers the register map, a derivation held back while firmware holds the lock, a derivation in which no class passes, the frame threshold, CLEAR, and a reset during a walk and during a count. CLEAR is also written at each of the 24 cycles after the verdict of a frame with both replicas counted, which covers the whole addition of its counts, and either outcome is then taken from CAL_FRAMES and compared in full. A second instance of ks_cal_derive is fed preset counts from the testbench, a cycle after each read as from the RAM, which reach the saturated count, zero counts, totals that saturate and classes exactly at and just below the minimum, and every written entry is compared with ks_cal_entry and every class decision with ks_cal_total. Counts that saturate in the stored counts themselves are not reached, because that takes 2^32 counted bits.

tb_calib runs with tracking disabled, so it checks that calibration keeps its release 1.0 behaviour, and no test of the suite checks tracking yet (document "Known issues", section "Verification gaps").

Synthesized alone (``make synth-unit UNIT=ks_calib``), ks_calib has 67,413 cells, 11,463 of them registers, and 12 macros, and meets the 1,667 ps clock by the synthesis estimate (+11 ps). The RTL before tracking, synthesized by the same target, had 51,653 cells, 8,847 registers and +6 ps. The latest path runs from the address of a register request through the decode of a TRACK_OFFSET or TRACK_CTRL write, which holds a move's change back, into the clear of a class's tracking counts. The same-class select into the frame counts to add (add_r) follows with +17.7 ps. The two steps of the saturating add are not among the 500 latest endpoints of the timing with ideal clocks.

At the top level, ks_top checks that every calibration read targets the claimed slot while the allocator still counts it as granted, under the generation the slot had when the frame was claimed (design review finding 4).
