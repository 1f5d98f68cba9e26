Codeword and arithmetic rules
=============================

This section fixes every rule that the reference model must reproduce bit for bit. The RTL and the model follow it exactly.

Codeword layout
---------------

A code has a circulant size Z (128 or 256), Mb block rows and Nb block columns. The codeword has N = Nb x Z bits. Codeword bit n = c x Z + k belongs to block column c and lane k. The information part is the first Kb = Nb - Mb block columns, so the information length is K = Kb x Z bits. The parity columns are the last Mb block columns.

A nonzero circulant at block row r and block column c has a shift s (0 to Z - 1). Check r x Z + i then includes codeword bit c x Z + ((i + s) mod Z). The code image stores the shift as 8 bits, and a shift of Z or more is refused at commit.

Data bytes
----------

The information bits form K / 8 data bytes. Bit j of byte b (weight 2^j) is codeword bit 8b + j. A 256-bit host beat carries byte i of its 32 in bits 8i + 7 down to 8i, so lane k of a column with Z = 256 is bit k of one beat. With Z = 128, two columns share one beat, the even column in the low half.

CRC-32C
-------

The CRC is CRC-32C in its usual reflected form: polynomial 0x1EDC6F41 (0x82F63B78 reflected), initial value 0xFFFFFFFF, input and output reflected, final XOR 0xFFFFFFFF. It covers data bytes 0 to K/8 - 5. The last four data bytes hold the CRC least significant byte first. The check value of the ASCII string ``123456789`` is 0xE3069283. For the default code the CRC covers 4,092 bytes and sits in bytes 4,092 to 4,095.

Scrambling
----------

Pages are stored scrambled, and the channel controllers deliver every plane exactly as read, still scrambled. The block descrambles with the key stream of the requested address. The key stream is a sequence of 64-bit words from the xorshift generator below, seeded with the locator of the replica:

.. code-block:: text

   seed  = {16'h4B53, channel[7:0], die[7:0], block[15:0], page[15:0]}
   step(x): x = x ^ (x << 13); x = x ^ (x >> 7); x = x ^ (x << 17)   (64-bit, logical shifts)
   word[0] = step(seed), word[i + 1] = step(word[i])
   key(n) = bit (n mod 64) of word[n / 64]

A plane bit delivered for codeword bit n is the stored bit, so the descrambled bit is the delivered bit XOR key(n). The same key bit applies to all three planes of one codeword bit. An erased page reads as all ones on every plane before descrambling. A page read from another address descrambles to data uncorrelated with any codeword.

Soft read and pattern
---------------------

Each replica delivers three planes: hard, strobe 1 and strobe 2. After descrambling, the pattern of codeword bit n is the 3-bit value {strobe 2, strobe 1, hard}, so the hard bit is pattern bit 0. The pattern indexes the 8-entry LLR table of the die class of the replica.

The zero count of a replica is the number of zeros in its hard plane as delivered, before descrambling, over all N bits. The syndrome weight of a replica is the number of unsatisfied checks among the Mb x Z checks, computed on the descrambled hard plane.

LLR mapping and merge
---------------------

An LLR table entry is a 7-bit two's complement value from -64 to 63. A positive LLR favours bit 0. A replica weight has four codes:

===== ======= ================================
code  weight  weighted magnitude of entry e
===== ======= ================================
0     0       0
1     1/2     \|e\| >> 1
2     3/4     (\|e\| >> 1) + (\|e\| >> 2)
3     1       \|e\|
===== ======= ================================

The weighted value takes the sign of e, so the weights round toward zero and treat both signs alike. The merged channel LLR is the sum of the two weighted values, saturated to the range -63 to 63. A replica with weight code 0 contributes exactly zero, whatever its buffer holds.

Decoder fixed point
-------------------

Posteriors P are 8-bit two's complement values kept in the range -127 to 127. At load P = channel LLR (sign extended). The hard decision of a value x is 1 if x < 0 and 0 otherwise.

The check message of a layer for one lane is stored as min1 and min2 (5-bit magnitudes), index (6-bit position in the layer's processing order), the sign product, and one stored sign per edge. The message R_j of edge j (its position in the layer) is rebuilt as:

.. code-block:: text

   m     = (j == index) ? min2 : min1
   mag   = (m >> 1) + (m >> 2)                 (0.75 scaling, each shift rounds down)
   R_j   = (sign_product ^ sign_j) ? -mag : mag

In the first iteration of a codeword every stored message counts as zero. A layer then processes its edges in schedule order:

.. code-block:: text

   Q_j    = sat127(P_j - R_j_old)
   m_j    = min(|Q_j|, 31)
   sign_j = (Q_j < 0)
   min search, starting from min1 = min2 = 31 and index = 0:
     if m_j < min1:       min2 = min1, min1 = m_j, index = j
     else if m_j < min2:  min2 = m_j
   sign_product = XOR of sign_j over the layer
   R_j_new = rebuilt from the new state as above
   P_j_new = sat127(Q_j + R_j_new)

sat127 clamps to -127 to 127. A tie leaves min1 equal to min2, so the order of columns within a layer never changes the result. Stored messages therefore lie in -23 to 23. For Z = 128 only lanes 0 to 127 exist.

Layers are processed in the schedule order of the code image, one iteration being the Mb layers in that order. P_j is the posterior of the column as left by the previous layer that wrote it, which is the result of a sequential layered decoder.

Early stop and iteration count
------------------------------

A layer is clean when the hard decisions of the posteriors it reads (P_j before the update) satisfy every one of its checks, and no P_j_new has a hard decision different from P_j. A counter of consecutive clean layers runs across iteration boundaries and restarts at zero after a layer that is not clean. Decoding stops, converged, after the layer that brings the counter to Mb. Otherwise it stops, not converged, after budget x Mb layers. The iterations used are the layers processed divided by Mb, rounded up. The decoded word is the hard decision of every posterior after the last processed layer.

A stop on a clean run implies a zero syndrome, because the hard decisions did not change during the last Mb layers and each layer's checks held at its read.

Iteration budget
----------------

The budget is the descriptor's iteration field, or ITER_DEFAULT where the field is 0, clamped to ITER_MAX. Both registers hold 1 to 63, and they are read when the descriptor is accepted, so one budget holds for every pass of a job.

Replica classification
----------------------

When both replicas of a pass have settled, the sequencer classifies them in this order:

1. A replica whose sense failed, timed out, whose die was blocked, or whose packet was short, long or timed out is not delivered. It is excluded.
2. If both replicas are delivered and both zero counts are at or below the erased threshold, the job completes as erased, with no decode and no data transfer.
3. A delivered replica whose zero count is at or below the erased threshold is excluded and flagged erased.
4. If one replica remains, it is excluded when its syndrome weight is above the garbage threshold, and otherwise gets weight code 3.
5. If two replicas remain, let d be a replica's syndrome weight minus the lower of the two. Its weight code is 3 for d at or below threshold 1, 2 for d at or below threshold 2, 1 for d at or below threshold 3, and 0 otherwise. The lower replica always gets code 3.
6. If no replica has a nonzero weight, the pass fails without a decode.

The garbage threshold applies only to a lone replica, because two noisy copies of one page sit close together near the weight of random data while a misdirected copy sits far above a good one.

Pass result and status
----------------------

A pass is corrected only if the decode stopped converged and the CRC matches. A corrected pass completes the job as corrected-single-replica if one replica had weight code 0, and as corrected otherwise. A converged decode whose CRC fails is a miscorrection: the pass fails and the CRC flag is set. A failed pass starts the next pass while passes remain, and otherwise the job completes as uncorrectable. Pass 0 senses with zero threshold offsets, and pass p (p from 1) uses entry p of the job's recipe.

Calibration derivation
----------------------

Calibration keeps, for each die class, pattern and decoded bit, a 32-bit saturating count. It counts the information bits of a frame only, because it reads in step with the writeback's CRC read of the decoded data. A derivation visits the classes from 0 to 31. A class is derived when its total, the sum of its 16 counts saturated to 0xFFFFFFFF, is at least CAL_MIN_COUNT. For each pattern p of a derived class, with c0 = count(p, bit 0) and c1 = count(p, bit 1), the entry is:

.. code-block:: text

   c0 = 0 and c1 = 0:  entry = 0
   c1 = 0, c0 > 0:     entry = +63
   c0 = 0, c1 > 0:     entry = -63
   otherwise:
     n0 = c0 + 1,  n1 = c1 + 1    (33 bits, so a saturated count gives L = 256)
     L(x) = 8e + f, where 2^e <= x < 2^(e+1) and f is the three bits that follow the leading one
            (padded with zeros when e < 3)
     D     = L(n0) - L(n1)        (eighths of log2, leading-one approximation)
     entry = sign(D) x ((|D| x scale + 8) >> 4), saturated to -63 to 63

scale is CAL_SCALE (8 bits). A class below CAL_MIN_COUNT is not written and keeps its entries.

Read-threshold tracking step
----------------------------

Offsets are signed 8-bit values in offset units of the flash request, and sat8 clamps a signed sum to -128 to 127. A sense of a replica whose die class is c takes T = T[c] from the sequencer's mirror, together with the mirror's enable.

================================== ==================================================================
sense                              offsets of hard, strobe 1 and strobe 2
================================== ==================================================================
tracking disabled, pass 0          0, 0, 0
tracking disabled, pass p >= 1     the three offsets of entry p, whatever its RELATIVE bit
tracking enabled, pass 0           T, T, T
tracking enabled, relative entry   sat8(o + T) for each offset o of the entry
tracking enabled, absolute entry   the three offsets of the entry
================================== ==================================================================

The sense record of a replica is its hard offset and a level bit, which is set when all three offsets of the sense are equal. Only level reads feed the tracking counts.

From the frame counts of a replica (the information bits of the frame, binned by descrambled pattern and decoded bit), calibration forms two sums:

.. code-block:: text

   L = count(pattern 5, bit 0) + count(pattern 2, bit 1)
   H = count(pattern 4, bit 1) + count(pattern 3, bit 0)

A class adds the L and H of every counted replica read at its anchor A into 24-bit counts that saturate at 0xFFFFFF. When L + H of the class reaches TRACK_MIN_COUNT, the new offset N is computed from L, H and A of the class and from the registers TRACK_GAIN, TRACK_DEAD_BAND, TRACK_STEP_MAX and TRACK_LIMIT as follows:

.. code-block:: text

   log8(x) = 8e + f   for x >= 1, where 2^e <= x < 2^(e+1) and f is the three bits that follow
                      the leading one (padded with zeros when e < 3)
   L = 0:   step = -TRACK_STEP_MAX
   H = 0:   step = +TRACK_STEP_MAX
   else:
     d = log8(L) - log8(H)
     |d| <= TRACK_DEAD_BAND:  step = 0
     otherwise:               step = sign(d) x min((|d| x TRACK_GAIN) >> 5, TRACK_STEP_MAX)
   N = A - step, clamped to -TRACK_LIMIT .. +TRACK_LIMIT

log8 is the leading-one logarithm of the LLR derivation, applied to the count itself and not to the count plus one. The product is truncated, so the step is rounded toward zero, and TRACK_GAIN / 4 is the step in offset units for each doubling of L / H. The difference A - step is formed before the clamp and never wraps. L takes precedence when both counts are zero, which cannot occur because TRACK_MIN_COUNT is at least 1. When N equals the class's T, the decision only clears L, H and A.

For example, with the reset values (gain 16, dead band 2, step limit 16, limit 64), A = -16, L = 3,881 and H = 326, log8(3,881) = 8 x 11 + 7 = 95 and log8(326) = 8 x 8 + 2 = 66, so d = 29. The step is (29 x 16) >> 5 = 14, and N = -16 - 14 = -30. With A = -30, L = 2,218 and H = 1,908, log8 gives 88 and 86, d = 2 lies inside the dead band, and N = -30 leaves a T of -30 unchanged.
