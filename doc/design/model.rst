Reference model
===============

The reference model is a C library that computes, from the specification alone, every value that the testbenches compare with the RTL. It builds codes and their images, encodes frames, generates soft reads on fixed seeds, maps and merges LLRs, decodes layer by layer in the schedule order of the code, checks the CRC, classifies replicas, decides the completion of a job and derives calibration tables. Its arithmetic is that of the section "Codeword and arithmetic rules". The library keeps no hidden random state and starts no threads. Every random draw comes from xoshiro256** seeded through splitmix64 with a seed that the caller passes, so a test on a fixed seed sees the same frames on every run and in both simulators.

The functions take and return int, unsigned int or a string, so the testbenches import them over DPI-C as they are declared in dv/model/ks_model.h. The imports are written once, in dv/model/ks_model_dpi.svh, which every testbench includes by its path from the repository root. The sources compile as C11 and also as C++, because Verilator builds C files with the C++ compiler.

Default code
------------

The default code has Z = 256, Mb = 16 and Nb = 144, with 576 circulants and a row degree of 36 in every layer. Its information part has 97 columns of degree 4 and 31 of degree 5. The parity part is dual-diagonal: column 128 holds shift 1 in rows 0 and 15 and shift 0 in row 14, and column 128 + j (j from 1 to 15) holds shift 0 in rows j - 1 and j. The circulants of column 128 add up to the identity, so the first parity column is the sum of all row syndromes of the information part and the others follow row by row.

Layer l processes block row 3l mod 16, so rows 0, 3, 6, ... 13 are read in that order and neighbouring rows lie five layers apart. The rows of every information column are at least three layers apart in this cyclic order, and the parity columns at least five. No column is therefore shared by two layers one or two apart, within an iteration or across its end, so the decoder reads a column again no sooner than three layers (108 slot cycles) after its last read. Within a layer the columns are ordered by the distance to their next reader minus the distance to their previous writer, so that where sharing exists a column needed soon is written early and a column written recently is read late.

The shifts of the information part are drawn one at a time from a fixed seed. Each shift closes no 4-cycle and as few 6-cycles as possible, which leaves the lifted graph with girth 6 and 68 base-matrix 6-cycles. The generator (make default-code) checks that no 4-cycle is left and writes the image as text, one address and word in hexadecimal per line after a comment line. The model builds the same code in memory when a testbench asks for the default code, and the model self-test checks that the committed image equals it.

Test codes
----------

The decoder tests need codes that stress the hazard logic. Each kind below is built on a seed with Z = 128, or with Z = 256 when the kind is ORed with KS_TEST_Z256, and always with a dual-diagonal parity part so that one encoder serves every code. Where the order is "adverse", each layer reads first the columns written by the layer just before it and writes last the columns that the next layer reads.

============== ===== ==== ======================================================= ==========
kind           Mb    Nb   structure                                               order
============== ===== ==== ======================================================= ==========
SMALL          4     12   information columns of degree 2                         random
TRIPLE_LAYER   4     16   four columns in layers 0 to 2 and four in layers 1 to 3 adverse
MB2            2     12   every information column in both layers                 adverse
MIXED_DEGREE   4     66   layers of degree 64, 4, 64 and 4                        adverse
COL_DEGREE16   16    24   column 0 in all 16 layers                               adverse
RANDOM         2-16  any  random within every limit, random layer order           random
LARGEST        16    160  640 circulants                                          random
============== ===== ==== ======================================================= ==========

A code image can also be written word by word and committed. The commit reports the result codes of the interface specification, the lowest-numbered when several checks fail, and KS_COMMIT_FILE for an unreadable image file. Whether the two views agree is not a commit check, and a separate function reports it.

Channel
-------

A frame holds K / 8 data bytes drawn from its seed, the last four of them the CRC-32C of the others, and the codeword encoded from them. Each replica has its own locator, and the cell contents of a replica are the codeword XOR the key stream of that locator. A read gives every codeword bit a level of +1 for a stored 0 and -1 for a stored 1, adds noise and compares the result with three read thresholds:

========== ======================== =====================================
plane      threshold                 plane bit
========== ======================== =====================================
hard       t\ :sub:`h`              1 when the level is below t\ :sub:`h`
strobe 1   t\ :sub:`1` - delta      1 when the level is below it
strobe 2   t\ :sub:`2` + delta      1 when the level is below it
========== ======================== =====================================

Strobe 1 therefore reads toward the 1 state and strobe 2 toward the 0 state, as the interface specification assumes. The planes are delivered as read, still scrambled. After descrambling, a key bit of 1 turns the read patterns 0, 4, 5 and 7 into 7, 3, 2 and 0, so patterns 2 and 4 are both a weak 0 and patterns 3 and 5 both a weak 1. Patterns 1 and 6 never occur.

The thresholds t\ :sub:`h`, t\ :sub:`1` and t\ :sub:`2` are the three signed sense offsets of the flash request (bits 23:16, 15:8 and 7:0) times an offset step of 0.01. The strobe distance delta is 0.35. Noise is Gaussian with variance 1 / (2 R Eb/N0), where R = K / N and Eb/N0 is given per replica in thousandths of a dB.

================ ==============================================================================
kind             read
================ ==============================================================================
AWGN             the levels above with Gaussian noise
TLC              both levels shifted by a drift of -0.4 and noise on the 1 state 1.2 times wider, so the best thresholds lie near -0.3 (offsets of -30) and cut the raw errors by about four
BURST            AWGN, and a range of bits (256 from bit 0 unless set) whose cells hold random bits
ERASED           every plane all ones, with a chosen number of hard-plane zeros (0 unless set)
MISDIRECTED      AWGN on random cell contents, as a page of another address reads after descrambling
CLEAN            the levels without noise
================ ==============================================================================

The Gaussian samples come from the Box-Muller transform through the C library's log, sqrt and cos. A different C library could round one sample differently and move one plane bit, so frame-error figures are reproducible on one build host and exact comparisons with the RTL never depend on it, because the testbench delivers the planes that the model made.

Job model
---------

A job is built from a frame, a pass count and the descriptor's iteration field. The testbench reads the replicas of each pass with the channel and offsets its flash model used, and then tells the model how each replica of the pass ended (delivered, sense failure, timeout, short or long packet, blocked die). The model computes the zero counts and syndrome weights of the delivered replicas, classifies them, merges with the die-class tables, decodes and checks the CRC, and returns once the job completes. The completion fields and the DMA bytes are then read one by one. Where the specification leaves a choice, the model takes the following:

* The excluded field of an erased job has both bits set, because neither replica has a weight.
* An erased job sets both ERASED flags.
* The iterations field holds the iterations of the last decode of the job, from whichever pass ran it, and 0 when no pass decoded.
* GARBAGE is flagged for a delivered, not erased replica that gets weight code 0.
* The CALIBRATED flag is not predicted. The testbench reads it from the completion and, when it is set, passes the frame of the job's last decode to the counting function.

Calibration
-----------

The model keeps the 32 x 8 x 2 counts, the frames counted since the last clear and the frames counted since the last derivation, all as calibration defines them at its registers. ks_cal_count_frame adds one frame: for each replica with a nonzero weight code, every information bit (codeword bits 0 to (Nb - Mb) x Z - 1) adds one to the count of that replica's class, its descrambled pattern and the decoded bit. Both replicas of one class add to the same counts. Every count and CAL_FRAMES saturate at 0xFFFFFFFF and the frames since the last derivation at 0xFFFF. When the frames since the last derivation reach a nonzero frame threshold (KS_REG_CAL_FRAME_THRESHOLD) and no derivation is busy, the frame starts one and the function returns 1.

A derivation is followed in three steps, as calibration runs it. ks_cal_derive_start starts one and restarts the frames since the last derivation at 0, or returns 0 and does nothing while one is busy, as a write of DERIVE is then ignored. ks_cal_derive_take is the take of the shadow tables. It takes the minimum count and the scale from KS_REG_CAL_MIN_COUNT and KS_REG_CAL_SCALE, derives every class whose total (the sum of its 16 counts, saturating) is at least the minimum, writes its entries into the model's tables and returns a mask of the derived classes. ks_cal_derive_tables does the same without the take, so a test can compute the tables that a derivation would give. ks_cal_derive_end ends the derivation. A frame counted between the take and the end is held: its counts and its frame are kept apart, a clear (ks_cal_clear) leaves them, and the end adds them. Frames counted while a derivation waits for the tables are added at once, and a threshold that they reach starts nothing until the end. At the end, frames since the last derivation at or above the threshold start the next derivation, and ks_cal_derive_end then returns 1. ks_cal_derive runs the three steps at once. ks_cal_reset returns everything to its state after reset.

ks_cal_entry gives one entry from c0 = count(p, 0), c1 = count(p, 1) and the scale:

=================== ============================================================================
counts              entry
=================== ============================================================================
c0 = 0 and c1 = 0   0
c1 = 0              +63
c0 = 0              -63
otherwise           sign(D) x ((\|D\| x scale + 8) >> 4), saturated to -63..63, with D = L(c0 + 1) - L(c1 + 1)
=================== ============================================================================

L(x) = 8e + f, where 2\ :sup:`e` <= x < 2\ :sup:`e+1` and f holds the three bits below the leading one, zero-padded when e < 3 (ks_cal_log2). The sum c + 1 has 33 bits, so a saturated count gives L = 256. A tie in the rounding goes away from zero, because the magnitude is rounded before the sign is applied. ks_cal_count_set writes one count directly, for self-tests of the derivation near saturation.

The self-test (tb_ks_model) checks these hand-worked values:

==================================== ========================================================
case                                 result
==================================== ========================================================
L(1), L(2), L(3), L(5), L(9), L(100) 0, 8, 12, 18, 25, 52
c0 = 5, c1 = 0 / c0 = 0, c1 = 5      +63 / -63, with any scale
c0 = c1 = 0                          0
c0 = 0xFFFFFFFF, c1 = 1, scale 1     D = 256 - 8, entry 16
c0 = 0xFFFFFFFF, c1 = 0xFFFFFFFE     D = 1, entry 1 with scale 16
c0 = 2, c1 = 1, scale 6 / 2 / 1      ties: 2, 1 and 0 (and -2, -1, 0 with the counts swapped)
c0 = 3, c1 = 99, scale 6             D = 16 - 52, entry -14
class total equal to the minimum     derived
class total one below the minimum    kept
class total saturated                derived with a minimum of 0xFFFFFFFF
==================================== ========================================================

It also counts a decoded frame and compares the counts with a bit-by-bit recount of the patterns and decoded words, checks that a replica of weight code 0 adds nothing, that two replicas of one class add twice, that counts stop at 0xFFFFFFFF and that the frame threshold is reached.

For tracking it checks log8 at powers of two and their neighbours, every branch of the step (both signs, the dead band at its edge and one beyond, the step limit, zero L and zero H), the clamp at both ends, sat8 and the sense offsets of pass 0 and of relative and absolute entries, with and without tracking, on hand-worked values. The count rules are checked on decoded frames whose weak patterns were placed bit by bit, so that L and H of each replica are known (10 and 5 for replica A, 7 and 1 for replica B).

Read-threshold tracking
-----------------------

The model keeps T, L, H, A and the pending move of every class, the enable, TRACK_MOVES and the five TRACK registers, with the arithmetic of the section "Read-threshold tracking step". ks_sense_offsets gives the offsets of one sense from a RECIPE_DATA value with its RELATIVE bit, and ks_sense_record the record of one sense. ks_cal_count_frame_tracked counts a frame with both records, so a read adds to the pattern counts only at T of its class while tracking is enabled, and replica A adds to L and H before replica B. ks_cal_count_frame counts as release 1.0 did and never touches the tracking counts, whatever the enable. Where the hardware leaves the model a choice, it takes the following:

* A move is decided once the whole frame has been added, so both replicas of one class add in the frame that reaches TRACK_MIN_COUNT. Only a class that took an addition in that frame is decided. A class whose counts are at or above the minimum without an addition, after a cancel or a lower TRACK_MIN_COUNT, waits for its next one.
* A frame held by a derivation is kept whole with its records and added at the end of the derivation, under the enable, T and pending moves of that moment.
* Moves are served only when asked (ks_track_move), and a test asks for the lowest pending class first. A move that would change T returns -1 and changes nothing while a derivation is busy, because the hardware's move waits for the derivation to end. A move writes the reset entries of the class, changes T, clears its pattern counts and steps TRACK_MOVES in one call, so a cancel that meets a move after its entries were written is left to the testbench, which then restores the reset entries itself (ks_llr_table_default).
* ks_track_decision gives the offset that a move of the class would take now, and ks_track_set presets L, H and A for tests near saturation.

ks_cal_clear clears L, H and A of every class and cancels every pending move, as CLEAR does, and ks_cal_reset also resets T, the enable, TRACK_MOVES and the TRACK registers.

Programming interface
---------------------

================== ================================================================================
group              functions
================== ================================================================================
codes              ks_code_load_default, ks_code_load_file, ks_code_make_test, ks_code_image_set, ks_code_commit, ks_code_param, ks_code_image_word, ks_code_views_agree, ks_code_four_cycles
channel            ks_channel_set and ks_channel_get (strobe distance, TLC drift and width, burst range, erased zeros, offset step)
frames             ks_frame_new, ks_frame_new_data, ks_frame_locator, ks_frame_read, ks_frame_plane_word, ks_frame_set_plane_word, ks_frame_data_byte, ks_frame_codeword_word, ks_frame_pattern, ks_frame_zero_count, ks_frame_syndrome_weight, ks_frame_free
LLR path           ks_llr_table_set and _get, ks_llr_table_default, ks_weighted, ks_merge, ks_frame_merge, ks_frame_llr, ks_frame_set_llr, ks_classify
decoder            ks_decode, ks_dec_converged, ks_dec_layers, ks_dec_iterations, ks_dec_word, ks_dec_posterior, ks_dec_data_byte, ks_dec_crc_ok, ks_dec_trace and ks_dec_trace_parity (layer, flip count and failing checks of each layer processed by the last decode)
registers          ks_reg_set, ks_reg_get, ks_reg_defaults (reset values of the interface specification, including CAL_MIN_COUNT, CAL_SCALE and CAL_FRAME_THRESHOLD), ks_budget, ks_die_class_set
jobs               ks_job_new, ks_job_pass, ks_job_host_error, ks_job_field, ks_job_dma_byte, ks_job_free
calibration        ks_cal_clear, ks_cal_count_frame, ks_cal_count, ks_cal_count_set, ks_cal_total, ks_cal_frames, ks_cal_frames_since, ks_cal_log2, ks_cal_entry, ks_cal_derive, and ks_cal_threshold_write (a CAL_FRAME_THRESHOLD write, which starts a derivation at once when the frames since the last one reach it)
tracking           ks_track_log8, ks_track_step, ks_track_new_offset, ks_sat8, ks_sense_offsets, ks_sense_record, ks_track_reset, ks_track_params, ks_track_enable, ks_track_write_offset, ks_track_clear, ks_cal_count_frame_tracked, ks_track_pending, ks_track_decision, ks_track_move, ks_track_offset, ks_track_low, ks_track_high, ks_track_anchor (KS_TRACK_UNSET, -1000, while A is not set), ks_track_moves, ks_track_enabled and ks_track_set
expiry             ks_job_matches (a reported completion against a finished job) and ks_expiry_outcome (the replica outcome, delivered or timed out, whose completion equals the reported one)
CRC                ks_crc32c_byte (one update step, start at 0xFFFFFFFF and invert at the end), ks_crc32c_string, ks_crc32c_frame
================== ================================================================================

Plane, codeword and decoded words are 32 bits, word i holding bits 32i to 32i + 31 with bit n at position n mod 32, so two words make one 64-bit beat of a sense stream.

Frame-error rates
-----------------

make fer measures the frame-error targets on the C model with the AWGN channel above, the default code and a budget of 20 iterations. It runs outside CI. The floating-point reference is a layered sum-product decoder in NumPy (float64, same schedule, same budget), which stops on a zero syndrome and takes the exact LLR of each pattern at the Eb/N0 of the run. Both decoders see the same frames and the same replica reads, drawn from frame seeds 0x4B530000 upward. A frame is in error unless the decoder stopped converged on the transmitted codeword. The fixed-point decoder uses the reset LLR table and weight thresholds of the section "Default register values".

Each curve is run on four points 0.025 dB apart around its crossing, with 1,200 frames a point. When the point just below FER 1e-2 sees fewer than 5 frame errors, its frames are raised to 3,000 (FER_CROSSING_FRAMES), so that the crossing lies between two points that both have errors. It is interpolated on log FER between them. The good-plus-misdirected comparison runs the whole job model (classification, merge, decode and CRC) with replica B misdirected, against the same job with replica B timed out, on 1,000 frames at 3.8, 3.9 and 4.0 dB. The grids were placed from coarse runs of 400 to 600 frames a point. The last run took 610 s on 3 processes (make fer FER_JOBS=3) and repeated every count of the run before it, which took 34 minutes on a heavily loaded machine.

make fer ends with one PASS or FAIL line for each figure of the table below and exits non-zero if any figure fails. A figure fails when it misses its target or was not measured. It is not measured when a crossing of one of its curves is not interpolated between two grid points that both saw frame errors (not bracketed on the grid, extrapolated past a point without errors, or only an upper bound), when a grid point has no frames, when a count is not a number, or when an experiment was left out (fer.py --only). The fixed point must lie within 0.25 dB of sum-product on either side. The correction rates of the good replica alone and with a misdirected partner may differ by at most one percentage point at each of the three points. The committed grids hold only crossings whose differences and gain meet their targets (the one-replica curves at most 0.175 dB apart, the two-replica curves at most 0.125 dB, and a gain of at least 2.575 dB), so on them a miss of these three targets shows as a crossing that is not found on its grid. dv/fer/test_fer.py checks these decisions on made-up counts, with wider grids for the targets themselves. The run below passed every figure under these rules.

================================================== ============ ============== ============ ==============
measurement at FER 1e-2                            fixed point  sum-product    difference   target
================================================== ============ ============== ============ ==============
one replica, Eb/N0                                 4.015 dB     3.942 dB       0.07 dB      0.25 dB at most
two equal replicas, Eb/N0 of each                  1.373 dB     1.311 dB       0.06 dB      0.25 dB at most
gain of two equal replicas over one                2.64 dB      2.63 dB                     2.5 dB at least
good plus misdirected against good alone           0.00 %                                   1 % at most
================================================== ============ ============== ============ ==============

The points that bracket each crossing are these:

============================ ======================== ========================
curve                        point above FER 1e-2     point below FER 1e-2
============================ ======================== ========================
fixed point, one replica     4.000 dB, 22 in 1,200    4.025 dB, 8 in 1,200
sum-product, one replica     3.925 dB, 18 in 1,200    3.950 dB, 10 in 1,200
fixed point, two replicas    1.350 dB, 37 in 1,200    1.375 dB, 11 in 1,200
sum-product, two replicas    1.300 dB, 25 in 1,200    1.325 dB, 5 in 1,200
============================ ======================== ========================

No point needed the extra frames. The two-replica sum-product crossing rests on the fewest errors, and the 95 % Poisson limits of its 5 errors at 1.325 dB alone move it between 1.307 and 1.324 dB, which leaves the difference well inside its target. The correction rates of the good replica alone and with a misdirected partner were equal at every point (16.3 %, 69.4 % and 98.4 %). In the same run a misdirected replica had a mean syndrome weight of 2,048 against 1,464 for a good one at 4.01 dB, far more than WEIGHT_THRESHOLD3 apart.

Two-replica floor
~~~~~~~~~~~~~~~~~

Below FER 1e-2 the two-replica fixed-point curve flattens near 1e-3. make fer-floor finds the failing frames among the same seeds, decodes each again with one rule changed at a time and runs the sum-product decoder on it. The changed decoder lives in the harness, and on every failing frame and every 50th frame its reference run is checked against the model's own decoder, with which it must agree bit for bit.

At 1.5, 1.6 and 1.7 dB (2,500 frames each) 3, 3 and 2 frames failed, and they were the same three frames (19, 1401 and 2257) at every point. Each one ended unconverged after 20 iterations with one or two wrong bits, all in parity columns of degree 2. Frame 19 left one bit with both of its checks unsatisfied. Frames 1401 and 2257 left two neighbouring parity bits, joined by one check, with their two outer checks unsatisfied. Both replicas had read every one of these bits as a strong wrong value, so its merged LLR was 24 against the transmitted bit. The eight failures were decoded again as follows:

=========================================================== ==================
run on the failing frames                                   failures left of 8
=========================================================== ==================
weights forced to 1                                         8
weights forced to 3/4 on both replicas                      0
merge saturating at 127 instead of 63                       8
merge saturating at 21                                      3
message minima clipped at 63 instead of 31                  0
message minima at 63 and posteriors at 255                  0
60 iterations                                               8
200 iterations                                              8
sum-product, 20 iterations                                  0
=========================================================== ==================

The runs separate the suspected causes:

* Weights are not the cause. Every failing frame had weight codes 3/3, and only 1 to 4 frames in 2,500 got a weight of 3/4 at these points.
* Merge saturation is not reached. The largest merged value is 24, far below 63.
* Small cycles of the code are not involved. The wrong bits lie in the parity part only and form no cycle among themselves, and the sum-product decoder corrects every one of these frames.
* The decoder does not stop early. It ends unconverged, and after 60 and 200 iterations as many bits, in sets of the same shape, are still wrong, so a longer budget does not help.
* The cause is the range of the check messages. A check message is at most 22 ((31 >> 1) + (31 >> 2)), less than the 24 of a bit that both replicas read strongly. A degree-2 bit with such a value flips only when both of its checks send nearly full messages, and the check that it shares with a weak parity neighbour does not. One replica gives at most 12, which one full message overturns, so the single-replica curve does not show the effect.

A fix within the specified widths was looked for on every frame of a second run (make fer-floor FLOOR_POINTS=1.35,1.375,1.5,1.6 FLOOR_FRAMES=2000 with a sweep of three rules):

============================================ ========== =========== ========= =========
frame errors in 2,000                        1.35 dB    1.375 dB    1.5 dB    1.6 dB
============================================ ========== =========== ========= =========
current rules                                61         21          2         2
weights of 3/4 for two replicas of weight 1  338        152         0         0
merge saturating at 21                       67         24          1         1
message minima clipped at 63                 59         19          0         0
============================================ ========== =========== ========= =========

Weights of 3/4, with which the entries 12 and 3 become 9 and 2, remove the floor but move the crossing up by about 0.06 dB (extrapolated from 1.35 and 1.375 dB). A merge limit of 21 removes only part of the floor. Wider messages remove it at no cost near the crossing, but 7-bit messages exceed the specification's 6 bits.

A smaller strong entry of the reset table, which is a register value and not a rule, was run with fer.py --table on the same frames:

==================== ================================ ============================================
strong, weak entry   two replicas, FER 1e-2           frame errors in 2,500 at 1.5, 1.6 and 1.7 dB
==================== ================================ ============================================
12, 3 (reset)        1.373 dB                         3, 3, 2
11, 3                1.387 dB                         6, 3, 2
10, 3                1.400 dB (FER 1.00e-2 there)     2, 1, 1
==================== ================================ ============================================

With 11 the single-replica crossing was 4.025 dB against 4.015 dB. Neither table removes the floor, and both cost a little near the crossing, so no rule or reset value is changed and the floor is listed among the known issues.

Tracking on the TLC channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~

make fer also runs dv/fer/track.py, which follows one die class from T = 0 on the TLC channel of the section "Channel" at 7.15 dB, where pass 0 at zero offsets fails about 3 % of single-replica frames. Replica A alone is read in pass 0 at the class's T, classified, merged with the class's entries and decoded with a budget of 20 iterations, and only a corrected frame is counted, as calibration counts it. The tracking registers keep their reset values, and the class keeps the reset entries because no derivation runs during the walk. The class has settled at the first decision that leaves T unchanged. Eight more decisions are then followed to show whether T stays.

After the walk, 200 frames read at the settled offset are counted from a clear and derived at CAL_SCALE 6. Three pass-0 frame-error rates are then measured on the same 5,000 frames (seeds from 0x4B530000 up, none of them used in the walk or the derivation): zero offsets with the reset entries, the settled offset with the reset entries, and the settled offset with the derived entries. The script fails when the class does not settle within 3,000 frames, when fewer than eight decisions follow, or when the derivation passes no class.

=============================================== ==============================================
measurement at 7.15 dB, replica A alone          result
=============================================== ==============================================
decisions until settled                          0 to -16 (L 4,166, H 14), -16 to -30, -30 kept
counted frames until settled                     76 (76 read)
decisions after settling                         a move to -31, then seven that keep -31
entries derived at -30, CAL_SCALE 6              40, 0, 9, -12, 12, -9, 0, -40
pass-0 FER, zero offsets, reset entries          2.94e-2 (147 of 5,000)
pass-0 FER, -30, reset entries                   0 of 5,000
pass-0 FER, -30, derived entries                 2.4e-3 (12 of 5,000, none converged)
=============================================== ==============================================

The walk reaches the channel's best offset in two moves, and the decisions after it keep T within one unit of it. The derived entries do worse than the reset entries at the settled offset. Their strong entries of 40 exceed the largest check message (22), which is the cause named in the section "Two-replica floor". With CAL_SCALE 2 the same counts give 13, 0, 3, -4, 4, -3, 0, -13 and no error in the 5,000 frames (track.py --cal-scale 2, run outside make fer). The tracking part of make fer FER_JOBS=2 took 174 s on 2 processes.

Default register values
-----------------------

The model's channel gives these statistics on the default code. A page of random data has a syndrome weight of 2,048 with a standard deviation of 32, and a scrambled page has a zero count of 18,432 with a deviation of about 95. Where one replica alone reaches FER 1e-2 its syndrome weight is about 1,465, and where two equal replicas reach it each has about 2,025. Two equal replicas differ by 36 on average, and by more than 121 in 1 % of frames.

The harness takes other weight thresholds and LLR tables on its command line (fer.py --thresholds and --table). The thresholds 160, 256 and 320 beat the earlier 96, 160 and 256 because fewer frames lose a quarter or a half of one replica to a chance difference in syndrome weight, while a misdirected replica still lies above the third threshold. With a third threshold of 384 the two-replica result was the same, but at 3.8 dB, where the good replica alone corrects 17 % of frames, the misdirected one fell within 384 of it often enough to cost 3 corrections in 3,000 (0.10 %).

================== ================================== =========================================================
register           reset value                        reason
================== ================================== =========================================================
ERASED_THRESHOLD   368                                1 % of the codeword bits, far below 18,432 and above the few zeros of an erased page
GARBAGE_THRESHOLD  1,900                              4.6 deviations below random data and far above any replica that can decode alone
WEIGHT_THRESHOLD1  160                                3.5 deviations of the difference of two equal replicas
WEIGHT_THRESHOLD2  256
WEIGHT_THRESHOLD3  320                                a misdirected replica beside one that decodes alone lies about 500 or more above it
LLR table          12, 0, 3, -3, 3, -3, 0, -12        see below
================== ================================== =========================================================

The ratio of the strong to the weak entry follows the exact pattern LLRs, which have a ratio close to 4 at both operating points. The scale was chosen by running the fixed-point decoder on 800 frames at 4.1 and 4.2 dB for one replica and at 1.4 and 1.5 dB for two, over strong entries from 10 to 20 and weak entries from 2 to 5. A larger scale helps a single replica but hurts two merged replicas, whose sum then exceeds what a check message (at most 22) can overturn. Entries 12 and 3 were best for two replicas and lost nothing for one. Patterns 1 and 6 cannot occur and take 0. An earlier reset table (40, -4, 4, -12, 12, -12, 4, -40) gave pattern 2, which is a weak 0 for every bit whose key bit is 1, a third of the weight of pattern 4, and with it the fixed-point decoder failed 48 % of single-replica frames at 4.0 dB, 23 % at 4.4 dB and 99 % of two-replica frames at 1.8 dB (1,000 frames a point).
