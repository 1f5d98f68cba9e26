Decoder core
============

The decoder core (ks_dec_core) runs layered normalized min-sum over 256 lanes and processes one circulant a cycle. It computes exactly what the sequential layered decoder of the section "Codeword and arithmetic rules" computes, in the same layer order, so its decoded word, convergence flag and iteration count match the reference model on every frame. The core holds two posterior buffers, so that the mapper loads one codeword and the writeback unloads another while a third is decoded.

A layer is read in schedule order. Each read fetches one column of posteriors, from the RAM or forwarded from the write phase, rotates it into the layer's alignment, subtracts the old message of the edge and feeds each lane's serial search for the two minima, the index and the sign product. When the layer's last edge has been searched, its check state moves to the write-phase register, and the layer's edges leave the Q FIFO in the same order to form new messages and new posteriors, which are written back. Reads of the next layer overlap these writes. The lane datapath never stalls, and a cycle without an issue travels down it as an empty slot.

The core is built from eight lane slices (ks_dec_slice) and a spine (ks_dec_spine). A slice holds lanes 32s to 32s + 31 and everything of those lanes: its share of both posterior buffers and of the sign, check-state and Q FIFO memories, the forward capture and select, the old-message, Q, minimum-search, new-message and new-posterior stages, the flip and parity terms, and its own registered copies of the lane-wide controls. The spine holds the cyclic shifter and the column-wide control: buffer states, schedule copies, issue and scoreboard, rotation state, Q FIFO tags and pointers, hand-off, stop verdict, budget and the unload with its one-bit shifter. The shifter is the only datapath that crosses slices. ks_dec_core registers the request inputs, connects the spine to the slices, splits the load word by lane and gathers the unload bits.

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
o_start_ready        out   logic                           low in reset and while the start register holds a start that the spine cannot take
i_start              in    decode_start_t                  buffer, iteration budget, code parameters
o_done_valid         out   logic                           a decode has ended
i_done_ready         in    logic
o_done               out   decode_done_t                   buffer, converged, iterations used
i_unload_valid       in    logic                           pulse, one column of hard decisions
i_unload_buffer      in    logic                           buffer read, must be done
i_unload_column      in    column_t                        block column
o_unload_valid       out   logic                           nine cycles after the request, in request order
o_unload_data        out   logic [LANES-1:0]               hard decisions in natural order, zero above Z
i_release_valid      in    logic                           pulse, buffer back to free
i_release_buffer     in    logic                           buffer released
==================== ===== =============================== ====================================================

The core registers every request input once before the spine and the slices: the load valid with its buffer, column and LLR word, the schedule write, the start, the unload request and the release. The load controls are registered in one copy per slice and one for the spine. Each request therefore reaches the spine and the slices one cycle after its port, and because all of them take the same cycle, they reach them in the order in which they were offered at the ports. A start held in the register is taken by the spine's start queue in the next cycle, since that queue has room for both buffers, so a start never falls behind a later request. A load column is written to the posterior RAM in the second cycle after its port cycle, while the first posterior read of a decode comes several cycles after its start reaches the spine (start queue, schedule prefetch and issue), so the last column of a load may even share its cycle with the start. The unload answers nine cycles after its request, one cycle more than without the register, and the writeback pairs the data with its requests by o_unload_valid. A load still overlaps the decode of the other buffer, since loads, schedule writes and unloads of one buffer never meet the decode's reads or commits of the other. Assertions in ks_dec_core check that each register follows its port by one cycle, that the copies agree, that the spine always takes a registered start, and the unload latency.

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

Loads and schedule writes are accepted only for a free or loading buffer, an unload only for a done buffer and a release only for a done buffer. Assertions check each of these rules. Every state change caused by a port (load, schedule write, start and release) happens one cycle after the port cycle, because the request passes the core's input register first. A load or schedule write may follow the release of its buffer in the next cycle, as both are delayed alike. The schedule writes also count the entries of each block row, which gives every layer's degree before its first edge issues. The counts of a buffer are cleared on its release.

Pipeline
--------

Stages are named by the cycle after issue (I0) for the read phase and after the Q FIFO pop (W0) for the write phase. The read phase has a fixed latency of eight cycles from issue to the minimum search.

===== ==================================================================================================
stage work
===== ==================================================================================================
I0    issue decision on the head of the schedule queue, which is held in a register with its scoreboard entry: forward source, hand-off rule, budget
I1    posterior and rotation state read of the column, or capture of a forwarded posterior
I2    source select, shift difference (layer shift minus stored rotation, modulo Z), shifter input register
I3-I6 cyclic shifter in the spine, two of its eight levels a stage, fed from the slices' I3 registers; sign and check-state reads in I4
I6    old message of each lane from the layer's old check state and the edge's stored sign
I7    Q from the aligned posterior and the old message
I8    minimum, index and sign-product update, check parity, Q FIFO push, new signs to the sign RAM
W0    Q FIFO pop
W3    new message from the write-phase register, new posterior
W4    flipped hard decisions, OR over the 32 lanes of each slice
W5    OR of the slice bits masked at Z, clean verdict at the layer's last edge, commit decision
W6    commit register (one copy per slice), scoreboard clear
W7    posterior and rotation state write
===== ==================================================================================================

Lane-wide controls (the shift difference, the edge position, the first-edge and first-iteration flags) are registered in one copy per group of 16 lanes, two in each slice. The edge position travels in the Q FIFO in one copy per group for the same reason. Every RAM has registered address and data inputs. The posterior, sign and check-state reads are registered at the shifter input or in the lane stage that uses them, and the Q FIFO and schedule copies use the registered output of the RAM wrapper.

The shift difference d is taken mod 128 for codes with a Z of 128. The shifter then feeds its upper half with a copy of its lower half, so lanes 0 to 127 rotate mod 128, and the upper lanes carry data that no result uses. The copy is made in the spine's first shifter stage, after the slices' registers, so that no slice needs the lanes of another. Parity and flips are masked to the lanes below Z (see "Stop verdict across slices").

Memories
--------

================== ============================= ====== ====== ================================================== ==========================
memory             shape                         ports  place  use                                                macros
================== ============================= ====== ====== ================================================== ==========================
posterior          2 buffers of 160 x 256        1R1W   slice  read in I1 or by the unload, written by loads      16 fakeregfile_128x64
                                                               and commits
message signs      640 x 32                      1R1W   slice  read in I4, written one cycle after I8             3 fakeregfile_128x64,
                                                                                                                  two entries a word
check state        16 x (32 x 17)                1R1W   slice  row read at a layer's first edge, written at       12 fakeregfile_32x46
                                                               hand-off
Q FIFO             80 x 300                      1R1W   slice  Q and read hard decision per lane, two position    5 fakeregfile_128x64
                                                               copies
rotation state     2 buffers of 160 x 8          1R1W   spine  same addresses and cycles as the posterior         registers
schedule copies    1,280 x 21                    1R1W   spine  buffer b at entries 640b to 640b + 639             5 fakeregfile_128x64,
                                                                                                                  two entries a word
Q FIFO tags        80 x 34                       1R1W   spine  column, shift, layer, iteration and flags, one     registers
                                                               cycle ahead of the entry
================== ============================= ====== ====== ================================================== ==========================

The shapes of the slice memories are those of one slice. The Q FIFO pointers are kept in the spine, and each slice addresses its own entries with registered copies of them.

The rotation state and the Q FIFO tags are flop arrays of 160 and 80 entries behind 8-bit and 7-bit addresses. The Q FIFO pointers wrap at 80, and the columns of a loaded code stay below 160, but a read at an address past the last entry would still give x in simulation and an arbitrary value in the netlist. Such an address is therefore read with its top bit cleared (columns 160 to 255 read entries 32 to 127, pointers 80 to 127 read entries 16 to 63), so that every address value reads a defined entry and the equivalence check can take x as free. No read of a decode or an unload changes. The memories that sit on macros read a macro word for every address and need no such clear. The clear is the function index_in_range of ks_ram_pkg, which ks_fifo applies to its own pointers.

A check-state entry holds min1 and min2 (5 bits each), the index (6 bits) and the sign product of each lane. Stored messages count as zero in the first iteration, so the sign and check-state memories are never cleared. A Q FIFO entry also keeps the hard decision of the posterior that was read, which the flip test needs.

The RAM wrapper (ks_ram_1r1w) chooses the macro and the tiling of every memory over 4,096 bits. Where a power of two of entries fits in one macro word and fewer macros result, it packs them side by side, addresses the word with the upper address bits and writes one entry through the macro's write mask. The read selects its entry after the macro with the registered low address bits. A write changes only its own entry, so a read of the other entry of the same word in that cycle returns it unchanged, and a read of the entry being written returns the old value, as in an unpacked memory. This packs the message signs two to a word, five macros down to three a slice, and the schedule copies two to a word, ten macros down to five. The interface and latency of the wrapper are unchanged.

The other memories are not packed, because no packing cuts their macros without a second access to one macro in a cycle. A posterior row is four macro words wide and every row is read in one cycle, so the 32 rows above 128 need a second row of four macros. The tails of the two buffers would fit one row of macros, but a decode read of one buffer and an unload read of the other can fall in the same cycle. Setting the tail on fakeregfile_32x46 instead would save area but take six macros and their pins in place of four. The check state is 544 bits wide and read whole at a layer's first edge, so it takes twelve macros side by side although it fills only 16 of their 32 rows. The Q FIFO is five macro words wide and uses 80 of 128 rows, which only a narrower entry would change.

Rotation
--------

A column is stored rotated by the shift of the last layer that wrote it, and each buffer's rotation state records that shift per column. A load writes a rotation of zero. A read rotates by the layer's shift minus the stored rotation, and the commit writes the new posteriors in the layer's own alignment together with the layer's shift. The rotation state therefore changes only with a committed write. The unload rotates the hard decisions back by minus the stored rotation through a one-bit-wide copy of the shifter.

Hazards
-------

The scoreboard keeps, for each base column, a pending bit and the sequence number of the youngest layer that has read the column and not yet written it. An issue sets its column's entry. A commit clears the entry only if the entry still names the committing layer, so that an older layer's write never releases a column that a younger layer has read.

A column without a pending entry is read from the RAM. The commit clears the entry in W6, and the earliest read of the cleared column reaches the RAM in I1 two cycles later, after the write of W7 has landed.

The entry of the head column is held in a register beside the head entry, so the issue decision starts from flops and not from a select over 160 columns. In every cycle the scoreboard looks up both candidates for the next head, the current head and the entry behind it, with that cycle's commit clear applied to both and an issue on the same column applied to the entry behind. The issue then only picks one of the two. Both lookups are indexed reads of the column arrays, folded inside the 160 entries, because a loop of compares was built as a chain through every column in the large build. The register is cleared with the pending bits on reset and flush, and assertion a_lookup_current compares it with the scoreboard's entry of the head column in every cycle after reset (the reader only while the entry is pending).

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

The commit decision of a write is made in W5, from the verdict register of W6 and the squash state, and held in W6 in a register of its own, one copy per slice. This keeps three stages from the flip bits to the write register, as in a core without slices: the slice's flip register (W5), the verdict and commit registers of the spine (W6) and the slice's posterior write register (W7).

In the cycle after the last committed write, the core flushes every valid bit of the read and write pipelines, the scoreboard, the forward selects, the Q FIFO pointers, the pop credit and the clean-run count, and reports the decode. A read fed from a squashed write belongs to a layer after the stopping layer and is still in the read pipeline or the Q FIFO at the flush, so it is dropped with its writer. With the write stages empty, nothing can be forwarded into the next codeword. The minimum search and the write-phase register restart at every layer's first edge and need no clearing. The next started buffer is taken in the cycle after the flush. Writes to the sign and check-state memories that were in flight at the flush are harmless, since the next codeword ignores both in its first iteration and rewrites them before it reads them.

The iteration count of the last processed layer is carried with its edges, and the report gives that count plus one, which equals the layers processed divided by Mb, rounded up.

Timing
------

The last edge of a layer of degree d reaches W2 7 + max(d, 4) cycles after it issues and is written five cycles later. A column read by the next layer can issue 8 + q cycles after the previous layer's last issue, where q is the column's position in the previous layer, against 13 + q without the bypass. The default code places the columns that neighbouring layers share so that none of its reads waits. A code whose layers read first the columns that the layer before writes last waits on every such column, because a layer's new posteriors cannot be formed before its last edge has been read.

Stop verdict across slices
--------------------------

Each slice sends the spine two bits from registers: the OR of its lanes' check failures, two cycles after hand-off, and the OR of its lanes' flipped hard decisions in W5. The spine reduces each set of eight bits with an OR, masked to the slices below Z. With 32 lanes a slice never straddles a Z of 128, so the mask is applied to whole slices, and only in the spine. The slices do not mask, and their upper lanes carry the copied data of the shifter at a Z of 128. The reduction must stay an OR: an XOR would report a layer with failures in two slices as clean, and at a Z of 128 the copied upper lanes would cancel every failure of the lower ones.

Floorplan
---------

Each slice is laid out once as a leaf block and placed eight times. The slices sit in two half rows, four above and four below the spine, each with its ports on the edge that faces the spine, so the shifter's nets span half a row. Lanes are assigned to slices in order, so slice s holds lanes 32s to 32s + 31 of every posterior, Q and aligned word, and of the load and unload words at the core's ports. The core's input registers (about 1,900 flip-flops, most of them the load word) belong to the parent and are placed in the spine's region, next to the pins of the slices they drive. The nets that cross the boundary of a slice are the read word to the shifter, the aligned word back, the two verdict bits, the unload bits and the controls of the table below. Everything 2,048 bits wide, the posterior RAM, the four write stages and the forward select among them, stays inside the slices, 256 bits in each.

A slice has 32 lanes, which gives eight slices. Slices of 16 and of 32 lanes both lie wholly below or above a Z of 128, so the choice rests on the memories and the block count. With 32 lanes the Q FIFO of a slice (80 x 300) fills the width of five register-file macros and the sign memory (640 x 32) packs two entries to a macro word, three macros a slice. With 16 lanes the sign memory would pack four entries to a word and take two macros in each of 16 slices, 32 macros against 24. Eight slices also halve the copies of every control the spine drives and the blocks the parent places, and a slice of about an eighth of the core is small enough to be laid out alone in minutes. The cost is a wider slice, 256 bits of the shifter's input and output each.

Nets between the spine and the slices
-------------------------------------

Every net between the spine and a slice starts at a register or one to three gates after a register, and ends at a register or at a macro pin after a little logic in the receiving block. The slice is laid out alone with the budgets of its own constraints (``syn/ks_dec_slice.sdc``), half the period (833 ps) outside the slice on every input and every output, and the spine is laid out flat in the core. The core's clock tree is balanced to the clock pins of the slices, and each slice's own clock tree, up to about 570 ps at the slow corner, lies behind its pin. A net into a slice must therefore reach the slice's pin within 833 ps of the clock at that pin, wire and buffers included, and the slice has the rest of the period and its own clock tree for its logic. A net out of a slice reaches the slice's pin within 833 ps, about 700 ps in the slice's layout, and the spine has the rest of the period for wire, buffers and its own logic. The table gives the end at which each net is registered and the budget at the slice's pin.

========================================================= ======= =========================== ================================================ ===========
nets                                                      to      launched from               received by                                      budget (ps)
========================================================= ======= =========================== ================================================ ===========
load valid, buffer, column, 32 LLRs of 7 bits per slice   slices  core input register         posterior write register                         833
flush, current buffer, Q FIFO pointers, commit column     slices  spine register              slice registers, posterior write enables         833
issue valid, forward source, column (I1)                  slices  spine register (issue)      posterior RAM read enable and address, capture   833
read, old-message, search and write controls (I4 to I8)   slices  spine register, one gate    sign and check-state RAM pins, slice registers   833
Q FIFO pop                                                slices  three gates after registers slice register                                   833
commit, one copy per slice (W6)                           slice   spine register              posterior write register (W7)                    833
aligned word, 32 x 8 bits per slice (I7)                  slice   spine shifter register      Q subtract and saturation, Q register (I8)       833
unload read valid, buffer, column                         slices  spine register              posterior RAM read enable and address            833
read word, 32 x 8 bits per slice (I3)                     spine   slice register              copy at Z of 128, two shifter levels, register   833
unload hard decisions, 32 bits per slice                  spine   slice register              copy at Z of 128, two shifter levels, register   833
parity failure bit, flip bit (W5)                         spine   slice register              masked OR, clean run, verdict register (W6)      833
========================================================= ======= =========================== ================================================ ===========

The flip bits and the commit close the stop loop, which spans three registers: the slice's flip register, the spine's verdict and commit registers, and the slice's posterior write register. Both of its crossing nets start at a register, so neither adds logic to the other block's budget. Synthesis of the slice with these budgets meets the clock by its estimate, with 48 ps to spare on the packed sign memory (``make synth-unit UNIT=ks_dec_slice``), and so does that of the spine alone with the project's budget of 500 ps on every port (see Results). The load word and the load controls come from the core's input registers, one copy of the controls per slice, so no core input reaches a slice without a register in between. The unload request reaches the slices through the core's input register and the spine's unload register.

Results
-------

The unit testbench (tb_dec_core) decodes frames of the reference model and compares every decoded bit, the convergence flag and the iteration count with the model. It runs under the simulator with four frames per case and under Verilator with six, from a random initial state of the core.

====================================================== ==================================================
case                                                   result
====================================================== ==================================================
default code, random SNR and budget, back to back      pass
default code, start with the last load column          pass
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
free and loading states of both buffers                followed from the port events one cycle later, checked every cycle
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

The figures with the bypass were measured again (``make test-one TB=tb_dec_core``) on the core built of slices, again after the sign memory and schedule copies were packed and the core's input registers were added, and again with the registered scoreboard lookup, and are unchanged. With that lookup the simulator's logs of tb_dec_core, tb_dec_parity_slices, tb_dec_stop_in_flight and tb_dec_core_largest are the same, line for line, as on the RTL before it, except for the processor time. A load and a start take one cycle more to reach the spine, but in a back-to-back run the next buffer is loaded and started long before the decode in flight ends, so the added cycle never reaches the decode.

The tests tb_dec_parity_slices and tb_dec_stop_in_flight (test plan, section "Decoder core tests") pass under both simulators. The test plan also lists the deliberate test bugs, planted in copies of the RTL, that each of these tests and tb_dec_core find.

The mask at Z cannot be seen at the ports. At a Z of 128 the shifter feeds its upper half with a copy of the lower half, so after any rotation modulo 128 every upper lane holds exactly the value of the lane 128 below it, and its parity and flips repeat those of the lower lane. An OR without the mask therefore gives the same verdict. The mask is kept so that the verdict does not rest on lanes that carry no data.

Synthesis (``make synth-unit``) against the slow-corner RVT cells, with the RAMs mapped onto the register-file macros, gives the figures below. The slack is the estimate that synthesis makes before layout. The slice and the spine were each synthesized alone with the port budgets of the project's constraints.

============ ========= ========== ======= ================= ==================================================
unit         cells     registers  macros  setup slack (ps)  latest path
============ ========= ========== ======= ================= ==================================================
ks_dec_core  231,071   59,929     314     47                i_rst_n to the reset gate of o_unload_valid
ks_dec_slice 20,070    5,192      36      54                lane-group valid copy to the write-phase parity
ks_dec_spine 68,011    18,372     5       5                 schedule queue head update
============ ========= ========== ======= ================= ==================================================

The slice and spine rows were measured after the sign memory and the schedule copies were packed two entries to a macro word, which took the slice from 38 macros to 36 and the spine from 10 to 5. The core row is from before the packing and was not run again. The core before the split gave 224,000 cells, 59,000 registers and 291 macros with 4 ps to spare. The slices add 22 macros, because the sign memory and the Q FIFO are now eight memories 32 and 300 bits wide. The core has not been placed and routed since the split.
