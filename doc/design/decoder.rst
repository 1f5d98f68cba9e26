Decoder core
============

The decoder core (ks_dec_core) runs layered normalized min-sum over 256 lanes and processes one circulant a cycle. It computes exactly what the sequential layered decoder of the section "Codeword and arithmetic rules" computes, in the same layer order, so its decoded word, convergence flag and iteration count match the reference model on every frame. The core holds two posterior buffers, so that the mapper loads one codeword and the writeback unloads another while a third is decoded.

A layer is read in schedule order. Each read fetches one column of posteriors, from the RAM or forwarded from the write phase, rotates it into the layer's alignment, subtracts the old message of the edge and feeds each lane's serial search for the two minima, the index and the sign product. When the layer's last edge has been searched, its check state moves to the write-phase register, and the layer's edges leave the Q FIFO in the same order to form new messages and new posteriors, which are written back. Reads of the next layer overlap these writes. The lane datapath never stalls, and a cycle without an issue travels down it as an empty slot.

Ports
-----

The ports are those of the unit table for ks_dec_core. The types below are as built.

==================== ===== =============================== ====================================================
port                 dir   type                            meaning
==================== ===== =============================== ====================================================
i_load_valid         in    logic                           pulse, one column of channel LLRs
i_load_buffer        in    logic                           buffer written
i_load_column        in    column_t                        block column
i_load_llr           in    logic [LANES-1:0][LLR_W-1:0]    LLR of lane k in element k, zero above Z
i_sched_valid        in    logic                           pulse, one schedule copy entry
i_sched_buffer       in    logic                           buffer written
i_sched_addr         in    logic [CIRC_W-1:0]              entry index in schedule order
i_sched_entry        in    sched_entry_t                   last of its layer, block row, column, shift
i_start_valid        in    logic                           start of a filled buffer
o_start_ready        out   logic                           low in reset and while two starts wait
i_start              in    decode_start_t                  buffer, iteration budget, code parameters
o_done_valid         out   logic                           a decode has ended
i_done_ready         in    logic
o_done               out   decode_done_t                   buffer, converged, iterations used
i_unload_valid       in    logic                           pulse, one column of hard decisions
i_unload_buffer      in    logic                           buffer read, must be done
i_unload_column      in    column_t                        block column
o_unload_valid       out   logic                           eight cycles after the request, in request order
o_unload_data        out   logic [LANES-1:0]               hard decisions in natural order, zero above Z
i_release_valid      in    logic                           pulse, buffer back to free
i_release_buffer     in    logic                           buffer released
==================== ===== =============================== ====================================================

Buffers
-------

Each buffer has its own posterior RAM, rotation state and schedule copy. The dispatcher writes the schedule copy and every column of a free buffer and then starts it. The core decodes started buffers one at a time in start order, reports each on the done port, and the writeback unloads the buffer and releases it. Up to two done reports can wait on the done port, so a slow writeback never holds a decode back.

============ ================================================ ==========================================
state        entered on                                       left on
============ ================================================ ==========================================
free         reset, release                                   first load or schedule write (loading), start
loading      first load or schedule write                     start accepted (loaded)
loaded       start accepted                                   decode begins (decoding)
decoding     decode begins                                    last committed write (done)
done         last committed write                             release (free)
============ ================================================ ==========================================

Loads and schedule writes are accepted only for a free or loading buffer, an unload only for a done buffer and a release only for a done buffer. Assertions check each of these rules. The schedule writes also count the entries of each block row, which gives every layer's degree before its first edge issues. The counts of a buffer are cleared on its release.

Pipeline
--------

Stages are named by the cycle after issue (I0) for the read phase and after the Q FIFO pop (W0) for the write phase. The read phase has a fixed latency of eight cycles from issue to the minimum search.

===== ==================================================================================================
stage work
===== ==================================================================================================
I0    issue decision on the head of the schedule queue, which is held in a register: scoreboard, forward source, hand-off rule, budget
I1    posterior and rotation state read of the column, or capture of a forwarded posterior
I2    source select, shift difference (layer shift minus stored rotation, modulo Z), shifter input register
I3-I6 cyclic shifter, two of its eight levels a stage; sign and check-state reads in I4
I6    old message of each lane from the layer's old check state and the edge's stored sign
I7    Q from the aligned posterior and the old message
I8    minimum, index and sign-product update, check parity, Q FIFO push, new signs to the sign RAM
W0    Q FIFO pop
W3    new message from the write-phase register, new posterior
W4    flipped hard decisions, OR over groups of 16 lanes
W5    OR of the groups, clean verdict at the layer's last edge
W6    commit decision, scoreboard clear
W7    posterior and rotation state write
===== ==================================================================================================

Lane-wide controls (the shift difference, the edge position, the first-edge and first-iteration flags) are registered in one copy per group of 16 lanes. The edge position travels in the Q FIFO in one copy per group for the same reason. Every RAM has registered address and data inputs. The posterior, sign and check-state reads are registered at the shifter input or in the lane stage that uses them, and the Q FIFO and schedule copies use the registered output of the RAM wrapper.

The shift difference d is taken mod 128 for codes with a Z of 128. The shifter then feeds its upper half with a copy of its lower half, so lanes 0 to 127 rotate mod 128, and the upper lanes carry data that no result uses. Parity and flips are masked to the lanes below Z.

Memories
--------

================== ============================= ====== ==================================================
memory             shape                         ports  use
================== ============================= ====== ==================================================
posterior          2 buffers of 160 x 2,048      1R1W   read in I1 or by the unload, written by loads and commits
rotation state     2 buffers of 160 x 8          1R1W   same addresses and cycles as the posterior
schedule copies    1,280 x 21                    1R1W   buffer b at entries 640b to 640b + 639
message signs      640 x 256                     1R1W   read in I4, written one cycle after I8
check state        16 x (256 x 17)               1R1W   row read at a layer's first edge, written at hand-off
Q FIFO             80 x 2,400                    1R1W   Q and read hard decision per lane, position copies
Q FIFO tags        80 x 34                       1R1W   column, shift, layer, iteration and flags, one cycle ahead of the entry
================== ============================= ====== ==================================================

A check-state entry holds min1 and min2 (5 bits each), the index (6 bits) and the sign product of each lane. Stored messages count as zero in the first iteration, so the sign and check-state memories are never cleared. A Q FIFO entry also keeps the hard decision of the posterior that was read, which the flip test needs.

Rotation
--------

A column is stored rotated by the shift of the last layer that wrote it, and each buffer's rotation state records that shift per column. A load writes a rotation of zero. A read rotates by the layer's shift minus the stored rotation, and the commit writes the new posteriors in the layer's own alignment together with the layer's shift. The rotation state therefore changes only with a committed write. The unload rotates the hard decisions back by minus the stored rotation through a one-bit-wide copy of the shifter.

Hazards
-------

The scoreboard keeps, for each base column, a pending bit and the sequence number of the youngest layer that has read the column and not yet written it. An issue sets its column's entry. A commit clears the entry only if the entry still names the committing layer, so that an older layer's write never releases a column that a younger layer has read.

A column without a pending entry is read from the RAM. The commit clears the entry in W6, and the earliest read of the cleared column reaches the RAM in I1 two cycles later, after the write of W7 has landed.

Bypass
------

A column with a pending entry is forwarded from the write phase. The issue stage compares the head's column, and the sequence number of the column's youngest reader, with the writes in W2 to W6. It issues the read as soon as the matching write has reached W2, so a read waits only until the new posterior it needs has been formed in W3. The read then finds that write two stages further on in I2. A write in W2 at issue is taken from W4 in I2. A later write is captured in I1 into a register of the forward stage, and the RAM read is skipped.

================ ==================================================
writer at issue  source of the posterior in I2
================ ==================================================
not yet in W2    none, the read waits
W2               W4 (new-posterior register)
W3, W4, W5       W4, W5, W6, captured in I1
W6               W7 (posterior write register), captured in I1
committed        posterior RAM
================ ==================================================

W3 is not a source, because the new-posterior stage is the longest path of the core and has no room for another load. W7 is taken from the write register of the buffer being decoded, which holds the commit of the cycle before, since that buffer takes no loads. The tags of the Q FIFO are kept in a RAM of their own without an output register, so that the issue stage sees the column and layer of a write in W2, a cycle before its entry.

A forwarded posterior carries the writing layer's shift, which takes the place of the stored rotation in the shift difference, as for a RAM read. A read never forwards from an older write than the youngest reader's, because the sequence number must match. Since a layer writes each column once, at most one write in flight can match, and an assertion checks this. The rotation state needs nothing more, because it still changes only with committed writes. A layer read again in the next iteration cannot issue its first column before the layer's own write of that column reaches W2, which is the hand-off cycle of the layer, so its check state has been written three cycles before the read in I4. Assertions in the core check that every forwarded posterior and its rotation equal what the commit of that write puts in the RAM, whether the commit comes before or after the forward.

Write-phase hand-off
--------------------

The write-phase register serves one layer at a time. A layer's edges pass the rebuild stage (W3) in the window from one cycle after its hand-off to max(d, 4) cycles after it, where d is the layer's degree. The floor of 4 covers the Q FIFO latency of short layers. The next layer's hand-off must not come before the end of this window, so a layer's last edge may not issue earlier than max(d, 4) cycles after the previous layer's last edge. The issue stage enforces this for a layer's first edge with a down counter and the degree from the schedule counts. Bubbles appear only where a layer is shorter than the one before it (60 cycles after a degree-64 layer followed by a degree-4 layer).

The write phase pops a layer's entries from two cycles before its hand-off, which the read pipeline announces when the layer's last edge reaches I6. The first edge of each layer then reaches W3 in the cycle after its check state is loaded, and the Q FIFO never holds more than the entries of two layers. It has 80 entries.

Early stop and drain
--------------------

The clean verdict of a layer combines the parity of the hard decisions it read, reduced in the two cycles after hand-off, with the OR of every flip of its writes. It is formed at the layer's last edge in W5 and reaches W6 with that edge. A run of Mb clean layers, or the last layer of the budget, ends the decode. The verdict travels with the layer's last write, every write behind it belongs to a later layer, and the commit stage squashes all of them. No write of a later layer can commit first, because writes commit in order.

In the cycle after the last committed write, the core flushes every valid bit of the read and write pipelines, the scoreboard, the forward selects, the Q FIFO pointers, the pop credit and the clean-run count, and reports the decode. A read fed from a squashed write belongs to a layer after the stopping layer and is still in the read pipeline or the Q FIFO at the flush, so it is dropped with its writer. With the write stages empty, nothing can be forwarded into the next codeword. The minimum search and the write-phase register restart at every layer's first edge and need no clearing. The next started buffer is taken in the cycle after the flush. Writes to the sign and check-state memories that were in flight at the flush are harmless, since the next codeword ignores both in its first iteration and rewrites them before it reads them.

The iteration count of the last processed layer is carried with its edges, and the report gives that count plus one, which equals the layers processed divided by Mb, rounded up.

Timing
------

The last edge of a layer of degree d reaches W2 7 + max(d, 4) cycles after it issues and is written five cycles later. A column read by the next layer can issue 8 + q cycles after the previous layer's last issue, where q is the column's position in the previous layer, against 13 + q without the bypass. The default code places the columns that neighbouring layers share so that none of its reads waits. A code whose layers read first the columns that the layer before writes last waits on every such column, because a layer's new posteriors cannot be formed before its last edge has been read.

Results
-------

The unit testbench (tb_dec_core) decodes frames of the reference model and compares every decoded bit, the convergence flag and the iteration count with the model. It runs under the simulator with four frames per case and under Verilator with six, from a random initial state of the core.

====================================================== ==================================================
case                                                   result
====================================================== ==================================================
default code, random SNR and budget, back to back      pass
stop in mid-iteration, next frame of the code started  pass
Z of 128 (small test code)                             pass
column in three consecutive layers, Z of 128 and 256   pass
Mb of 2                                                pass
row degrees 4 and 64                                   pass
column degree 16                                       pass
three random codes with shuffled layer order           pass
degree-4 layers after disjoint degree-64 layers        pass, 60 hand-off bubbles per pair
adverse order, overlapping layers, Z of 128 and 256    pass
adverse order, column in three layers, Z of 256        pass
adverse order, column degree 16, Z of 128 and 256      pass
adverse order, Mb of 2, Z of 128 and 256               pass
adverse order, row degrees 4 and 64                    pass
adverse order, stop with forwarded reads in flight     pass, next frame of another code already started
three adverse-order codes mixed, back to back          pass
reset in mid-decode, traffic from the next cycle       pass
reads forwarded from each of W2 to W6                  every source used, checked by the testbench
====================================================== ==================================================

The adverse-order test codes come from the reference model's code builder. Each layer after the first reads the columns it shares with the layer before it first, in the reverse of that layer's order, so the last column a layer writes is the first the next one reads. The overlapping-layers code has Mb of 4 and 16 information columns, each in three consecutive layers.

The cycles per codeword are measured by the same testbench on four frames of exactly 8 iterations, decoded back to back. The figures without the bypass were taken with this testbench on the core before the bypass was added. The target of 5,200 cycles applies to the default code.

============================================= ============== =========== ==============
code (8 iterations, back to back)             without bypass with bypass target
============================================= ============== =========== ==============
default code                                  4,662          4,662       at most 5,200
adverse order, overlapping layers, Z of 128   1,215          1,060
adverse order, overlapping layers, Z of 256   1,215          1,060
adverse order, column degree 16               2,471          1,836
adverse order, Mb of 2                        551            476
adverse order, row degrees 4 and 64           2,535          2,380
============================================= ============== =========== ==============

Synthesis of the core alone (``make synth-unit UNIT=ks_dec_core``) against the slow-corner RVT cells, with the RAMs mapped onto the register-file macros, gives 224,000 cells, 59,000 of them registers, and meets the 1,667 ps clock with 4 ps to spare by the estimate that synthesis makes before layout. Without the bypass it gave 200,000 cells, 54,000 registers and 12 ps. In both the longest path is the new-posterior stage (W3), from the Q FIFO output register to the W4 register, so the forward select shares I2 with the shift difference and needs no stage of its own. The core has not been placed and routed.
