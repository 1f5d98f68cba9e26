Karlstad-LDPC interface specification
=====================================

The block is a soft-decision read-recovery engine with one clock (i_clk, 600 MHz) and one synchronous active-low reset (i_rst_n). Firmware places 64-byte descriptors in a submission ring in host memory and the block answers each one with a 32-byte completion entry in a completion ring. For each job the block senses two replicas of a flash page through the flash request port, receives their soft reads on the sense streams, merges them into one set of LLRs, decodes them, checks the CRC and writes the corrected data to host memory. This document gives everything that can be seen at the ports and registers. The arithmetic (codeword layout, CRC, scrambling, LLR mapping, decoding and classification rules) is given in the section "Codeword and arithmetic rules" of the design document, and is part of this specification.

Builds
------

The two builds are parameter sets of ks_top.

============== ======= ======= =====================================
parameter      large   small   meaning
============== ======= ======= =====================================
NUM_CORES      4       1       decoder cores
NUM_TAGS       128     32      jobs in flight, tags 0 to NUM_TAGS - 1
NUM_PORTS      4       2       sense stream ports
NUM_SLOTS      16      4       soft-buffer slots
FLASH_CREDITS  32      32      flash request credits after reset
============== ======= ======= =====================================

The build tops are ks_large and ks_small. They have the ports of ks_top.

Top-level ports
---------------

=============================== ====== ============== ===============================
port                            dir    width          meaning
=============================== ====== ============== ===============================
i_clk                           in     1              clock
i_rst_n                         in     1              synchronous reset, active low
i_csr_awvalid, o_csr_awready    in/out 1              AXI4-Lite write address
i_csr_awaddr                    in     16             byte address, bits 1:0 ignored
i_csr_wvalid, o_csr_wready      in/out 1              AXI4-Lite write data
i_csr_wdata, i_csr_wstrb        in     32, 4          write data and strobes
o_csr_bvalid, i_csr_bready      out/in 1              write response
o_csr_bresp                     out    2              OKAY (0) or SLVERR (2)
i_csr_arvalid, o_csr_arready    in/out 1              read address
i_csr_araddr                    in     16
o_csr_rvalid, i_csr_rready      out/in 1              read data
o_csr_rdata, o_csr_rresp        out    32, 2
o_m_awvalid, i_m_awready        out/in 1              AXI4 master write address
o_m_awid, o_m_awaddr            out    4, 64
o_m_awlen, o_m_awsize           out    8, 3           awsize is always 5 (32 bytes)
o_m_awburst                     out    2              always INCR (1)
o_m_wvalid, i_m_wready          out/in 1
o_m_wdata, o_m_wstrb, o_m_wlast out    256, 32, 1
i_m_bvalid, o_m_bready          in/out 1
i_m_bid, i_m_bresp              in     4, 2
o_m_arvalid, i_m_arready        out/in 1              AXI4 master read address
o_m_arid, o_m_araddr            out    4, 64
o_m_arlen, o_m_arsize           out    8, 3
o_m_arburst                     out    2
i_m_rvalid, o_m_rready          in/out 1
i_m_rid, i_m_rdata              in     4, 256
i_m_rresp, i_m_rlast            in     2, 1
o_irq                           out    1              level interrupt
o_freq_valid, i_freq_ready      out/in 1              flash request
o_freq_kind                     out    1              0 sense, 1 transfer
o_freq_id                       out    24             request id
o_freq_channel, o_freq_die      out    8, 8           locator
o_freq_block, o_freq_page       out    16, 16
o_freq_offsets                  out    24             threshold offsets of a sense
o_freq_xfer                     out    16             transfer id of a transfer
i_fcredit                       in     1              pulse, returns one credit
i_fresp_valid, o_fresp_ready    in/out 1              flash response
i_fresp_id                      in     24
i_fresp_status                  in     2              0 OK, 1 FAIL
i_s_tvalid, o_s_tready          in/out NUM_PORTS      sense streams, one bit per port
i_s_tdata                       in     64 x NUM_PORTS
i_s_tlast                       in     NUM_PORTS
i_s_tuser                       in     16 x NUM_PORTS transfer id of the beat
=============================== ====== ============== ===============================

The AXI4 master issues INCR bursts of 32-byte beats, at most 16 beats long, never across a 4 KiB boundary. It uses ID 0 for descriptor reads, ID 1 for completion writes and ID 2 for data writes. Write data follows the order of the write addresses. A response of OKAY or EXOKAY counts as success, and SLVERR or DECERR as an error. The master accepts read data and write responses at any time (o_m_rready and o_m_bready are high from the second cycle after reset). Port vectors of the streams are indexed by port, port p in bits 64p + 63 down to 64p of i_s_tdata.

Timing
------

The block is timed as a hard block with one clock, i_clk, at 600 MHz (a period of 1,666.7 ps). Its port delays count from the clock at its registers, not from the edge at i_clk, so the integrator drives i_clk early by the block's insertion delay, and the logic around the block launches and captures on the clock that the block's registers see. Every port but i_clk has the budgets below, counted from that clock.

=============================== ================= ===============================================================
item                            figure            meaning
=============================== ================= ===============================================================
input, latest                   500.0 ps          an input settles at most this long after the clock edge
input, earliest                 83.3 ps           an input changes no sooner than this after the clock edge
output, latest                  500.0 ps          an output settles at least this long before the next clock edge
output, earliest                83.3 ps           an output holds for at least this long after the clock edge
input drive                     BUFx2_ASAP7_75t_R every input is driven as by this cell (RVT), at both corners
output load                     10 fF             every output drives this load, at both corners
insertion delay at WC           780.3 ps          from i_clk to the latest register of a unit
insertion delay at BC           511.2 ps          from i_clk to the latest register of a unit
=============================== ================= ===============================================================

The insertion delay is that of the largest clock tree of a unit in the layouts of ``make pnr`` (implementation document, section "Run with port drive and load"), the tree of ks_soft_buffer, which reaches its registers 700.9 to 780.3 ps after i_clk at WC and 382.7 to 511.2 ps at BC. The top balances its tree to the registers of every unit, so the block's insertion delay is that of its largest unit at each corner. The units that face the block's ports have smaller trees of their own, ks_seq the largest of them (337.0 to 362.3 ps at WC, 195.2 to 217.7 ps at BC). The registers inside the leaf blocks of ks_soft_buffer and ks_dec_core lie behind the blocks' own trees, and their parents time them through the blocks' models, so they have no part in the port budgets.

Job flow
--------

Firmware writes descriptors into the submission ring and advances SQ_TAIL. While CTRL.SQ_ENABLE is set and the fetch is not halted, the block reads descriptors in ring order and advances SQ_HEAD as each is read. Each descriptor is checked. A rejected descriptor is answered by a completion with status rejected and takes no tag. An accepted descriptor becomes a job bound to the current version of its code, and its tag stays busy until its completion write is issued.

A job runs up to its pass count of passes. Pass 0 senses both replicas with zero threshold offsets, or at the tracked offset of each replica's die class while read-threshold tracking is enabled. Pass p (1 or more) senses with entry p of the job's recipe, which tracking can shift as well (section "Region 0x3, sequencer and flash"). After both senses of a pass have settled the block transfers the sensed pages, classifies the replicas, and decodes the merged LLRs unless no replica is usable. A corrected pass writes the K / 8 data bytes to the destination and then the completion. The outcome rules are those of the design document, sections "Replica classification" and "Pass result and status".

Completions are posted in the order jobs finish, not in submission order. Rejections are posted in ring order among themselves.

Descriptor
----------

A descriptor is 64 bytes, little endian, at SQ_BASE + 64 x index.

====== ====== ============ ===============================================
offset bytes  field        meaning
====== ====== ============ ===============================================
0x00   2      tag          job tag, below NUM_TAGS
0x02   1      code         code id, 0 to 3
0x03   1      recipe       recovery recipe, 0 to 15
0x04   1      passes       maximum passes, 1 to 8
0x05   1      iterations   iteration budget (0 takes ITER_DEFAULT), clamped to ITER_MAX
0x06   2      reserved     ignored
0x08   1      a_channel    replica A channel, 0 to 15
0x09   1      a_die        replica A die, 0 to 7
0x0A   2      a_block      replica A block
0x0C   2      a_page       replica A page
0x0E   2      reserved     ignored
0x10   8      replica B    same layout as replica A (b_channel at 0x10)
0x18   8      dest         destination address, 32-byte aligned
0x20   32     reserved     ignored
====== ====== ============ ===============================================

The checks run in this order, and the first one that fails gives the reject cause:

===== ================ ======================================================
cause name             condition
===== ================ ======================================================
1     TAG_RANGE        tag is NUM_TAGS or more
2     TAG_BUSY         tag belongs to a job in flight
3     CODE             code id above 3, or the code has no committed version
4     PASSES           passes is 0 or above 8
5     RECIPE           recipe above 15, or its bit in RECIPE_VALID is clear
6     LOCATOR          a channel above 15 or a die above 7
7     SAME_CHANNEL     both replicas on one channel
8     DEST_ALIGN       dest not 32-byte aligned
===== ================ ======================================================

Completion entry
----------------

A completion entry is 32 bytes, little endian, written as one beat with all 32 write strobes set at CQ_BASE + 32 x index.

====== ====== ============ =========================================================
offset bytes  field        meaning
====== ====== ============ =========================================================
0x00   2      tag          tag of the descriptor (for a rejection, the tag field as read)
0x02   1      status       see below
0x03   1      phase        bit 0 is the phase of the ring lap, bits 7:1 are zero
0x04   1      cause        reject cause, 0 unless rejected
0x05   1      passes       passes started, 1 to 8 (0 when rejected)
0x06   1      iterations   iterations used by the last decode, 0 if none
0x07   1      excluded     replicas with weight 0 in the last pass: bit 0 A, bit 1 B (0 for an erased or rejected job)
0x08   2      sweight_a    syndrome weight of A in the last pass, 0 if not delivered
0x0A   2      sweight_b    syndrome weight of B in the last pass
0x0C   2      flags        events seen in any pass of the job, see below
0x0E   2      zcount_a     zero count of A in the last pass, 0 if not delivered
0x10   2      zcount_b     zero count of B in the last pass
0x12   14     reserved     zero
====== ====== ============ =========================================================

====== ======================== ==============================================
status name                     meaning
====== ======================== ==============================================
0      CORRECTED                corrected from both replicas
1      CORRECTED_SINGLE         corrected with one replica excluded
2      ERASED                   both replicas erased in one pass, no data written
3      UNCORRECTABLE            every pass failed, no data written
4      REJECTED                 descriptor refused, cause given
5      HOST_ERROR               a data write returned an error response, other fields as for the corrected pass
====== ======================== ==============================================

==== ================ ===================================================
bit  flag             set when
==== ================ ===================================================
0    TIMEOUT_A        a sense or transfer of A timed out
1    TIMEOUT_B        likewise for B
2    PACKET_A         a packet of A was short or long
3    PACKET_B         likewise for B
4    ERASED_A         A was excluded as erased, or the job completed erased
5    ERASED_B         likewise for B
6    CRC_FAIL         a decode converged to a word whose CRC failed
7    CALIBRATED       the frame of the job's last decode was counted by calibration
8    SENSE_FAIL_A     a sense of A returned FAIL or a transfer of A failed
9    SENSE_FAIL_B     likewise for B
10   GARBAGE_A        A was excluded by the garbage threshold or the difference rule
11   GARBAGE_B        likewise for B
12   BLOCKED_A        A's die was blocked by an earlier timeout
13   BLOCKED_B        likewise for B
==== ================ ===================================================

Rings
-----

Both rings live in host memory. Their sizes are powers of two given as log2 of the entry count (1 to 12). A ring's base and size registers can be written only while its enable bit in CTRL is clear, and a write while it is set gets SLVERR. A size outside 1 to 12 is stored as the nearest limit. Descriptor reads still outstanding when SQ_BASE or SQ_SIZE is written are dropped, while descriptors already read are still checked.

The submission ring is empty when SQ_HEAD equals SQ_TAIL. Firmware must keep at most size - 1 entries in it. SQ_HEAD advances when the block has read a descriptor, so firmware may reuse entries behind it.

The block writes completions at CQ_TAIL and advances it. The ring is full when CQ_TAIL + 1 equals CQ_HEAD modulo the size, and the block then holds completions until firmware advances CQ_HEAD. The phase bit written into entries is 1 on the first lap after the ring is configured and toggles each time CQ_TAIL wraps to 0, so firmware that zeroes the ring can detect new entries without reading CQ_TAIL. Writing CQ_BASE or CQ_SIZE sets CQ_TAIL to 0 and the phase to 1. Writing SQ_BASE or SQ_SIZE sets SQ_HEAD to 0.

A completion is written only after every data write of its job has been acknowledged. The tag and the code-version binding of a job are released when its completion write is issued. The completion interrupt is raised when the write response returns.

Registers
---------

Registers are 32 bits. Accesses are taken one at a time. An access takes effect in one cycle after its address (and for a write its data) has been accepted and before its response is valid, and a read returns the value of one cycle in that window. Undefined bits read as zero and ignore writes. Every write stores the whole word, and AXI4-Lite write strobes are ignored. An access to an undefined address, or to a region with no unit, gets SLVERR (reads return zero). Access types: RW read-write, RO read-only (writes ignored with OKAY), WO write-only (reads return zero), W1C write one to clear.

Region 0x0, front end
~~~~~~~~~~~~~~~~~~~~~

====== ================= ====== =========== =====================================================
offset name              access reset       fields
====== ================= ====== =========== =====================================================
0x000  ID                RO     0x4B530100  block identifier
0x004  BUILD             RO     build       3:0 NUM_CORES, 15:8 NUM_TAGS, 19:16 NUM_PORTS, 28:24 NUM_SLOTS
0x008  CTRL              RW     0           0 SQ_ENABLE, 1 CQ_ENABLE
0x00C  STATUS            RO     0x4         0 SQ_HALTED, 1 CQ_HALTED, 2 IDLE (no tag busy, no descriptor being read or checked, no completion queued or being written)
0x010  IRQ_STATUS        W1C    0           0 COMPLETION, 1 FETCH_ERROR, 2 COMPLETION_ERROR, 3 CODE_COMMIT, 4 CALIBRATION
0x014  IRQ_ENABLE        RW     0           same bits
0x018  FETCH_ERR_INDEX   RO     0           11:0 ring index of the failed descriptor read
0x01C  HALT_CLEAR        WO     0           0 resume the fetch at SQ_HEAD, 1 resume posting with the failed entries
0x020  SQ_BASE_LO        RW     0           31:6 base address bits 31:6
0x024  SQ_BASE_HI        RW     0           base address bits 63:32
0x028  SQ_SIZE           RW     6           3:0 log2 of entries, 1 to 12
0x02C  SQ_TAIL           RW     0           11:0 producer index
0x030  SQ_HEAD           RO     0           11:0 next descriptor to read
0x040  CQ_BASE_LO        RW     0           31:5 base address bits 31:5
0x044  CQ_BASE_HI        RW     0           base address bits 63:32
0x048  CQ_SIZE           RW     6           3:0 log2 of entries, 1 to 12
0x04C  CQ_HEAD           RW     0           11:0 consumer index
0x050  CQ_TAIL           RO     0           11:0 next entry to write
0x054  CQ_PHASE          RO     1           0 phase of the next entry
0x060  ITER_DEFAULT      RW     8           5:0 budget for a descriptor value of 0, writes of 0 store 1
0x064  ITER_MAX          RW     32          5:0 largest budget (the default included), writes of 0 store 1
0x068  TIMEOUT           RW     600000      31:0 flash timeout in cycles, writes below 64 store 64
0x070  ERASED_THRESHOLD  RW     368         15:0 zero count at or below which a replica is erased
0x074  GARBAGE_THRESHOLD RW     1900        12:0 syndrome weight above which a lone replica is excluded
0x078  WEIGHT_THRESHOLD1 RW     160         12:0 weight code 3 at or below
0x07C  WEIGHT_THRESHOLD2 RW     256         12:0 weight code 2 at or below
0x080  WEIGHT_THRESHOLD3 RW     320         12:0 weight code 1 at or below, above it code 0
0x090  JOBS_ACCEPTED     RO     0           count, wraps
0x094  JOBS_REJECTED     RO     0           count, wraps
0x098  JOBS_COMPLETED    RO     0           completion entries written with an OKAY or EXOKAY response, rejections included, wraps
====== ================= ====== =========== =====================================================

A descriptor read that returns an error response halts the fetch. SQ_HALTED is set, FETCH_ERROR is raised, the ring index is logged, SQ_HEAD stays at the failed entry and no descriptor after it is read until HALT_CLEAR bit 0 is written. A completion write that returns an error response halts posting the same way (CQ_HALTED, COMPLETION_ERROR). HALT_CLEAR bit 1 writes every failed entry again, in order. Without a write of CQ_BASE_LO, CQ_BASE_HI or CQ_SIZE since the entry's failed write was issued, it is written with its original index and phase. After such a write, it is written as the next entry of the new ring, at CQ_TAIL with the phase in CQ_PHASE, advancing CQ_TAIL and waiting for room as any completion does. o_irq is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.

Region 0x1, code table
~~~~~~~~~~~~~~~~~~~~~~

====== ================= ====== ====== =============================================================
offset name              access reset  fields
====== ================= ====== ====== =============================================================
0x1000 CODE_SELECT       RW     0      1:0 code id, 4 version
0x1004 CODE_ADDR         RW     0      11:0 image word address
0x1008 CODE_DATA         RW     0      a write stores the word at CODE_ADDR of the selected version and increments CODE_ADDR; a read returns the fields of that word that the image table defines, other bits zero
0x100C CODE_COMMIT       WO     0      writing 1 checks the selected version and makes it current
0x1010 CODE_STATUS       RO     0      0 BUSY, 7:4 result of the last commit, 15:8 valid bits (bit 8 + 2 x code + version), 19:16 current version of codes 0 to 3
0x1020 CODE_REFS0..7     RO     0      at 0x1020 + 4 x (2 x code + version): 7:0 jobs bound
====== ================= ====== ====== =============================================================

A version can be written only while it is not current and no job is bound to it. A write to CODE_DATA or CODE_COMMIT for any other version gets SLVERR and changes nothing. The first write to a valid version clears its valid bit. While a commit runs (BUSY, at most 1,400 cycles), every access to region 0x1 except a read of CODE_STATUS gets SLVERR. A commit that passes its checks sets the version valid and current for its code, and descriptors checked from the next cycle on bind to it, while jobs already bound keep theirs. CODE_COMMIT raises the CODE_COMMIT interrupt when it ends.

Commit results: 0 OK, 1 reserved (the Z field has one bit, so it cannot be out of range), 2 Mb outside 2 to 16, 3 Nb not above Mb or above 160, 4 circulant count 0 or above 640, 5 a column with no entry or more than 16, or a column count other than Nb, or a final entry without its last bit, 6 a layer with fewer than 2 or more than 64 entries, or a layer count other than Mb, or a final entry without its last bit, or a row used by two layers, 7 a shift of Z or more, 8 a row of Mb or more or a column of Nb or more. A schedule entry whose row differs from the first row of its layer fails with result 6. When several checks fail, the lowest result number is reported. The commit does not check the order of rows within a column or that the two views agree.

Code image
~~~~~~~~~~

The image of a version is a set of 32-bit words at image word addresses.

================== ===================================================================
address            contents
================== ===================================================================
0x000              0 Z (0 for 128, 1 for 256), 12:8 Mb, 23:16 Nb
0x001              9:0 circulant count E
0x400 + i, i < E   column view entry i: 7:0 shift, 11:8 row, 15 last entry of its column
0x800 + i, i < E   schedule entry i: 7:0 shift, 15:8 column, 19:16 row, 23 last entry of its layer
================== ===================================================================

Writes to image addresses outside the three areas above are ignored and read back as zero. Words of an area that were never written read back undefined.

The column view lists the circulants column by column in ascending column order. The schedule lists the layers in processing order, each layer's entries in processing order, and every entry of a layer has that layer's block row. Both views must describe the same matrix. The commit checks the limits above but not that the two views agree. The information length is (Nb - Mb) x Z bits, and (Nb - Mb) x Z / 8 data bytes are written for a corrected job, starting at dest. With Z of 128 and an odd number of information columns, the last beat carries one column with only its low 16 strobes set. The default code is not held by the block. Firmware loads it like any other code.

Region 0x2, LLR mapper
~~~~~~~~~~~~~~~~~~~~~~

====== ================= ====== ====== =============================================================
offset name              access reset  fields
====== ================= ====== ====== =============================================================
0x2000 LLR_LOCK          RW     0      0 firmware holds the shadow tables; writing 1 takes them unless calibration holds them or a swap is pending, writing 0 gives them back
0x2004 LLR_CLASS         WO     0      4:0 class; the write copies LLR_DATA0 and LLR_DATA1 into the shadow table of that class
0x2008 LLR_DATA0         RW     0      entries 0 to 3 of a class, entry e in bits 8e + 6 down to 8e
0x200C LLR_DATA1         RW     0      entries 4 to 7, entry e in bits 8(e - 4) + 6 down to 8(e - 4)
0x2010 LLR_SWAP          WO     0      writing 1 requests a swap and gives the shadow tables back
0x2014 LLR_STATUS        RO     0      0 swap pending, 1 calibration holds the shadow tables
0x2020 LLR_READ_SELECT   RW     0      4:0 class, 8 shadow (1) or active (0)
0x2024 LLR_READ0         RO     table  entries 0 to 3 of the selected table
0x2028 LLR_READ1         RO     table  entries 4 to 7
====== ================= ====== ====== =============================================================

A refused request to take the shadow tables gets OKAY and leaves LLR_LOCK at 0, so firmware reads the bit back. A write to LLR_CLASS or LLR_SWAP while firmware does not hold the shadow tables gets SLVERR. A swap makes active exactly the classes written since the last swap. Other classes keep their active entries, and the shadow of every class then equals its active table. The swap takes effect between two loads, so a load always uses one set of tables. After reset both copies of every class hold the default table:

======== ==== ==== ==== ==== ==== ==== ==== ====
pattern  0    1    2    3    4    5    6    7
======== ==== ==== ==== ==== ==== ==== ==== ====
entry    12   0    3    -3   3    -3   0    -12
======== ==== ==== ==== ==== ==== ==== ==== ====

The pattern is {strobe 2, strobe 1, hard} after descrambling. The default assumes that strobe 1 reads at the hard threshold shifted toward the 1 state and strobe 2 toward the 0 state. A consistent read then gives pattern 0 or 7 for a strong 0 or 1, pattern 4 or 2 for a weak 0 and pattern 5 or 3 for a weak 1, depending on the key bit, while patterns 1 and 6 do not occur. The entries and the weight thresholds are those that the frame-error runs of the design document use.

Region 0x3, sequencer and flash
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ================= ====== ====== =============================================================
offset name              access reset  fields
====== ================= ====== ====== =============================================================
0x3000 RECIPE_VALID      RW     0x1    15:0 recipes that descriptors may name
0x3004 RECIPE_SELECT     RW     0      3:0 recipe, 6:4 pass (1 to 7, pass 0 selects an entry that no sense uses)
0x3008 RECIPE_DATA       RW     0      offsets of the selected entry: 23:16 hard, 15:8 strobe 1, 7:0 strobe 2 (signed), 24 RELATIVE (the offsets are added to the tracked offset)
0x3010 DIE_UNBLOCK       WO     0      6:0 die (channel x 8 + die); ends the block of that die within a few cycles
0x3014 FLASH_CREDITS     RO     build  credits held
0x3018 LATE_RESPONSES    RO     0      responses that matched no outstanding request
0x301C TIMEOUTS          RO     0      requests that expired
0x3020 MISCORRECTIONS    RO     0      converged decodes with a failing CRC
0x3024 BLOCKED_DIES      RO     0      dies blocked now
0x3200 DIE_CLASS0..127   RW     0      at 0x3200 + 4 x die: 4:0 die class
====== ================= ====== ====== =============================================================

The recipe entry of a pass, its tracked offsets and the tracking enable are read when its senses are formed, in the event that grants the pass its dies. The die classes of the merge and the thresholds are read when its replicas are classified. A DIE_CLASS write between the two can therefore give a replica a sense at the tracked offset of one class and a merge and counts in another.

The offsets of a sense depend on the tracking enable E and the tracked offset T of the class c that the die-class map gives the replica's die when the senses are formed. Both come from the sequencer's own copy of TRACK_CTRL.ENABLE and TRACK_OFFSET (section "Region 0x4, calibration").

====== ======================== ==========================================================
E      pass                     offsets of hard, strobe 1 and strobe 2
====== ======================== ==========================================================
0      0                        0, 0, 0
0      1 or more                the entry's three offsets, RELATIVE ignored
1      0                        T, T, T
1      1 or more, RELATIVE 1    sat(o + T) on each plane, o being the entry's offset on that plane
1      1 or more, RELATIVE 0    the entry's three offsets
====== ======================== ==========================================================

The sum is signed and sat clamps it to -128..127. An entry that was never written reads as zero offsets with RELATIVE 0, so with tracking enabled it senses at 0, 0, 0. With E at 0 every sense carries exactly the offsets of release 1.0. The lookup of T and the sums add no cycle to the issue of a sense, which leaves at o_freq_valid 8 cycles after its pass is granted its dies at the earliest, as in release 1.0.

A sense keeps the offsets formed at its pass's die grant, also while it waits in the request queue for a credit. The sequencer's copy holds each tracked offset and the enable two cycles after calibration does, so a value that calibration holds from cycle t is used by passes granted their dies from cycle t + 2 on. At the ports this means that pass 0 of a job whose descriptor is read after the response of a TRACK_OFFSET or TRACK_CTRL write senses with the written value, and so does every pass that follows a pass of its job whose sense left the port after that response, unless a move changes the value in between.

For each replica the sequencer records the offset of the hard plane of its sense and whether the sense is level, that is whether all three planes carry the same offset. The record goes with the frame to calibration, where it decides the tracking counts. A replica whose die is blocked has no sense, and its record is not used because its weight code is 0.

Region 0x4, calibration
~~~~~~~~~~~~~~~~~~~~~~~

====== =================== ====== ====== ============================================================
offset name                access reset  fields
====== =================== ====== ====== ============================================================
0x4000 CAL_CTRL            RW     0      0 ENABLE (claim frames); 1 DERIVE (write 1 to start a derivation, ignored while BUSY, reads 0); 2 CLEAR (write 1 to clear every count, CAL_FRAMES, the frames since the last derivation and the tracking counts of every class, and to cancel every pending move, reads 0)
0x4004 CAL_MIN_COUNT       RW     4096   31:0 least total count of a class for it to be derived
0x4008 CAL_SCALE           RW     6      7:0 scale of the derivation
0x400C CAL_FRAME_THRESHOLD RW     0      15:0 a derivation starts by itself when the frames counted since the last derivation reach this value, 0 never
0x4010 CAL_STATUS          RO     0      0 BUSY (a derivation waits for the shadow tables or runs); 1 CLAIMED (a frame is claimed and not yet counted or dropped); 31:16 frames counted since the last derivation started, saturating at 0xFFFF
0x4014 CAL_COUNT_SELECT    RW     0      4:0 class, 7:5 pattern, 8 decoded bit
0x4018 CAL_COUNT           RO     0      the selected count, saturating at 0xFFFFFFFF
0x401C CAL_FRAMES          RO     0      frames counted since reset or CLEAR, saturating at 0xFFFFFFFF
0x4020 TRACK_CTRL          RW     0      0 ENABLE (read-threshold tracking)
0x4024 TRACK_MIN_COUNT     RW     4096   23:0 L + H at which a move of the class is decided, a write of 0 stores 1
0x4028 TRACK_GAIN          RW     16     7:0 gain of the step, unsigned
0x402C TRACK_DEAD_BAND     RW     2      7:0 dead band of the step in eighths of log2 of L / H
0x4030 TRACK_STEP_MAX      RW     16     6:0 largest step in offset units
0x4034 TRACK_LIMIT         RW     64     6:0 largest magnitude of a tracked offset set by a move
0x4038 TRACK_MOVES         RO     0      31:0 moves that changed a tracked offset, wraps
0x403C TRACK_SELECT        RW     0      4:0 class read through TRACK_LOW, TRACK_HIGH and TRACK_STATE
0x4040 TRACK_LOW           RO     0      23:0 L of the selected class, saturating at 0xFFFFFF
0x4044 TRACK_HIGH          RO     0      23:0 H of the selected class, saturating at 0xFFFFFF
0x4048 TRACK_STATE         RO     0      7:0 anchor A of the selected class (signed, 0 while not set), 8 ANCHOR_SET, 9 PENDING (a move of the class is decided and has neither completed nor been cancelled)
0x4080 TRACK_OFFSET0..31   RW     0      at 0x4080 + 4 x die_class: 7:0 tracked offset T of the class (signed)
====== =================== ====== ====== ============================================================

Every other offset of region 0x4 gets SLVERR, as in the other regions.

While ENABLE is 1 and no frame is claimed, the next frame dispatched to a core is claimed. Clearing ENABLE stops new claims only. No frame, core or load waits for calibration, and throughput is the same with ENABLE set. The claimed frame keeps its soft-buffer slot until it is counted or dropped.

A claimed frame is counted only if its decode converged and its CRC matched. For every information bit i (codeword bits 0 to (Nb - Mb) x Z - 1) and for each replica r whose weight code is nonzero, count(class_r, pattern_r(i), decoded bit i) is incremented. The pattern is {strobe 2, strobe 1, hard} after descrambling, which is the pattern the mapper looks up, class_r is the die class of replica r used for the merge of that pass, and the decoded bit is the bit written to the host. If both replicas have the same class, that class counts both. While read-threshold tracking is enabled, a replica also needs a level read at the tracked offset of its class (section "Read-threshold tracking" below). A frame's counts are added only when its CRC is known to be good. A claimed frame that does not converge or fails the CRC adds nothing, is not flagged, and frees calibration for the next claim. A counted frame adds 1 to CAL_FRAMES and to the frames since the last derivation. Counts saturate and never wrap.

A derivation starts on a write of DERIVE, or when the frames since the last derivation reach a nonzero CAL_FRAME_THRESHOLD, and starting it resets the frames since the last derivation to 0. It waits (BUSY) until firmware does not hold the shadow tables and no swap is pending, then takes them (LLR_STATUS bit 1). It computes the entries of every class whose total count (the sum of its 16 counts, saturating) is at least CAL_MIN_COUNT, by the design document's section "Calibration derivation", and writes each such class whole into the shadow tables. A class below CAL_MIN_COUNT is not written and keeps its entries. The derivation uses CAL_SCALE and CAL_MIN_COUNT as they are when it takes the tables, and the counts as they are then unless CLEAR is written during it (below). It does not clear the counts. It then requests a swap, which gives the tables back, sets the CALIBRATION interrupt and ends BUSY. A derivation in which no class passes still requests the swap and raises the interrupt. The swap takes effect between two loads, as a firmware swap does.

A frame whose CRC passes while a derivation holds the shadow tables is flagged at once, and its counts and CAL_FRAMES are updated when the derivation ends. Such frames add to the frames since the last derivation when they are added, so they can start the next derivation by CAL_FRAME_THRESHOLD as soon as the current one has ended. Likewise, frames counted while a derivation waits for the tables add to the frames since the last derivation at once, and if they reach CAL_FRAME_THRESHOLD the next derivation starts as soon as the current one has ended.

A write of CLEAR takes effect at once, also during a derivation. The derivation reads the counts of each class once, at a point of its walk that firmware cannot see, so after a CLEAR during a derivation each class is derived either from its counts before the CLEAR or from zero counts, which a nonzero CAL_MIN_COUNT does not pass. Counts of frames held while a derivation runs are added after such a CLEAR. A write of CAL_SCALE or CAL_MIN_COUNT while BUSY is stored at once and used by the derivations that take the tables after it.

Calibration takes a register write in one cycle and acts on the new value from the next cycle on. A counted frame is added in one cycle too (the cycle CAL_FRAMES steps), and the frames since the last derivation show it from the next cycle. A decision taken in a cycle uses the registers and counts as they were at the start of that cycle. The frames since the last derivation are compared with CAL_FRAME_THRESHOLD in every cycle in which no derivation is in progress, and a derivation starts in the first such cycle in which they are at or above a nonzero threshold. A write that sets the threshold to the count or below therefore starts a derivation at once. Where a write meets one of these events, the outcome is as follows.

================================================ ========================================================================
requests that meet                               outcome
================================================ ========================================================================
CAL_FRAME_THRESHOLD write and a frame added      the new count is first compared in the cycle after the frame is added, with a write of that cycle or earlier in force and a write of a later cycle not
DERIVE write and a frame added                   with no derivation in progress, the frame counts as added before the start: its counts are in the derivation and the frames since the last derivation are 0 in the cycle after the start
DERIVE write and a start by the threshold        one derivation starts, and the frames since the last derivation are 0 in the cycle after it
DERIVE write and the end of a derivation         BUSY reads 1 up to and including the cycle the swap is requested and the CALIBRATION event raised; a write in that cycle or before is ignored, and one in a later cycle starts a derivation
ENABLE write and a dispatch                      the claim uses ENABLE as it was before the write, so a frame dispatched in the cycle ENABLE is cleared is still claimed, and one dispatched in the cycle it is set is not
================================================ ========================================================================

A test at the ports cannot place a write on a given cycle, only within the window of its access (section "Registers"), so it checks the outcomes that the rows above allow for every cycle of that window. A CAL_FRAME_THRESHOLD write from T0 to T1 that meets the frame that takes the count to N starts exactly one derivation if N is at or above a nonzero T1, none if N is below both, and one or none if N reaches only T0. Exactly one derivation starts wherever a DERIVE write meets a start, whether by the threshold or by the frame that reaches it. A DERIVE write that meets the end of a derivation starts one more derivation or none, and exactly one more if the count has reached the threshold by the end. A frame dispatched while a write of ENABLE is in progress may be claimed or not. A claimed frame is counted in full if it is corrected, and its CALIBRATED flag and CAL_FRAMES say so. From the write response on, claims follow the new value.

After reset every count, CAL_FRAMES and the frames since the last derivation read 0, no frame is claimed and calibration does not hold the shadow tables.

Read-threshold tracking
^^^^^^^^^^^^^^^^^^^^^^^

Tracking moves the read threshold of each die class toward the offset at which the hard-decision errors on its two sides balance, using the frames that calibration counts. Calibration holds a tracked offset T[c] for every class c (TRACK_OFFSET, signed, in the offset unit of the flash request) and the tracking enable (TRACK_CTRL.ENABLE). While tracking is enabled, pass 0 senses at T[c] and relative recipe entries are added to it (section "Region 0x3, sequencer and flash"). While it is disabled, which is its reset state, the block behaves exactly as release 1.0. No sense then uses T, no frame adds to the tracking counts, no move is made, and the pattern counts follow the rule above. T can be written in either state, so firmware can preload it before it enables tracking. Tracking gathers only frames that calibration claims and counts, so it needs CAL_CTRL.ENABLE as well. Without it T is still applied to the senses but never moves.

Tracking counts
'''''''''''''''

For a counted frame, n_r(p, b) is the number of its information bits that replica r read as pattern p and that decoded to bit b. The frame gives each replica two sums:

L_r = n_r(5, 0) + n_r(2, 1)

H_r = n_r(4, 1) + n_r(3, 0)

Under the pattern assumption of section "Region 0x2, LLR mapper", L counts cells read in the weak band just below the hard threshold whose decoded state is the upper one, and H counts cells read in the weak band just above it whose decoded state is the lower one. Calibration keeps for each class the totals L[c] and H[c], 24 bits wide and saturating at 0xFFFFFF, and the anchor A[c], the hard offset at which they are gathered. An anchor is either set or not set.

While tracking is enabled, a counted frame makes its tracking additions in the cycle in which it is added (the cycle CAL_FRAMES steps), replica A first and then replica B. Replica r, of class c (its class for the merge), takes part if its weight code is nonzero, its read is level and class c has no pending move. If A[c] is not set, the replica's hard offset x becomes A[c]. Then, if x equals A[c], L_r is added to L[c] and H_r to H[c]. Reads at another offset and reads that are not level add nothing. A recipe pass that corrects a frame where pass 0 cannot therefore still feeds tracking. With both replicas in one class, replica A sets the anchor and replica B adds only if it was read at the same offset. A frame whose addition is cancelled by CLEAR makes no tracking addition.

While tracking is enabled, a replica adds to the pattern counts only if its weight code is nonzero and its read is level at T[c] as calibration holds it when the frame's addition starts. Where both replicas share a class, only those that pass are counted. The frame counts in CAL_FRAMES, in the frames since the last derivation and in the CALIBRATED flag whether or not either replica adds pattern counts. A derivation therefore sees only reads at the offset that the class's entries serve.

Moves
'''''

A class whose L + H is at or above TRACK_MIN_COUNT after an addition to it gets a pending move (TRACK_STATE.PENDING). The decision is taken in the second cycle after the addition, with TRACK_MIN_COUNT and the enable of that cycle, and TRACK_STATE shows the pending bit from the cycle after the decision. A write of TRACK_OFFSET of the class, of TRACK_CTRL with ENABLE 0 or of CLEAR in the cycle of the addition or in either of the two cycles after it leaves the class without a pending move. Only an addition to the class decides its move, so a write that lowers TRACK_MIN_COUNT below a class's L + H takes effect at the class's next addition. A pending move stops the tracking additions of its class until it completes or is cancelled. It never holds back a claim, the pattern counts of a frame, CAL_FRAMES or a load.

Calibration carries out one move at a time, the lowest pending class first, and only while tracking is enabled. When it takes class c it uses L[c], H[c], A[c], T[c], TRACK_GAIN, TRACK_DEAD_BAND, TRACK_STEP_MAX and TRACK_LIMIT as they are in that cycle, and computes the new offset N as the design document's section "Tracking step" gives it. N lies within plus or minus TRACK_LIMIT. If N equals T[c], the move clears L[c], H[c], A[c] and the pending bit, and nothing else. Otherwise the class's LLR entries, which were derived for reads at T[c], are replaced before T[c] changes:

1. The move waits until no derivation is in progress. It then takes the shadow tables as a derivation does (LLR_STATUS bit 1), which it can do only while firmware does not hold them and no swap is pending.
2. It writes the default table into the shadow table of class c and requests a swap, which gives the tables back.
3. Once the swap has taken effect, in a cycle in which no frame's addition is in progress or starting and no firmware change of T or of the enable is taken, it sets T[c] to N, clears the pattern counts of class c, L[c], H[c], A[c] and the pending bit, and adds 1 to TRACK_MOVES.

A sense at the new offset is therefore always loaded with the default entries of its class, and later derivations refine them from reads at that offset. Note that while tracking is enabled, entries that firmware writes for a class are replaced by the default table when that class moves. The swap of a move makes active every class written since the last swap, as any swap does. A move raises no interrupt and does not set BUSY.

A derivation and a move never hold the shadow tables together. A derivation waits (BUSY) while a move waits for the tables or holds them, and until that move has set T[c] or has been cancelled, so that no derivation reads the class's counts between the restore and the change of T[c]. A move waits while a derivation is in progress, from its start until its swap is requested. A move and a derivation that ask in the same cycle are served move first. A firmware lock request comes first, as it does against a derivation.

A write of TRACK_OFFSET c stores T[c], clears L[c], H[c] and A[c] and cancels a pending move of class c. A write of TRACK_CTRL with ENABLE 0 cancels every pending move and keeps T, L, H and A. CLEAR clears L, H and A of every class along with the pattern counts, and cancels every pending move. A move cancelled before it has written the shadow table of its class gives up its lock request without writing. A move cancelled after that write still requests the swap, so the class's entries become the default table, but T[c], the pattern counts of the class and TRACK_MOVES do not change.

The sequencer senses with its own copy of T and of the enable. Every write of TRACK_OFFSET or TRACK_CTRL, also one that stores the value already held, and every move that changes T sends the new value to it, one change a cycle. A move's change waits a cycle when a firmware change is taken in the same cycle. A value that calibration holds from cycle t is in the sequencer's copy from cycle t + 2.

Calibration takes the tracking registers, like its other registers, in one cycle and acts on the new value from the next. A decision taken in a cycle uses the registers, counts and anchors as they were at the start of that cycle. Where a write meets one of the tracking events, the outcome is as follows.

================================================ ========================================================================
requests that meet                               outcome
================================================ ========================================================================
TRACK_OFFSET c write and a frame added           the write takes effect after the addition, so L[c], H[c] and A[c] are clear in the next cycle and no move of class c is decided from that addition, and the frame's pattern counts follow T[c] as it was when its addition started
TRACK_OFFSET c write and a move of class c       the move is cancelled in every phase, also in the cycle in which it would set T[c], and T[c] keeps the written value
TRACK_OFFSET c write and a move of another class both take effect, and the move's change of T waits a cycle if it falls in the cycle of the write
TRACK_CTRL write and a frame added               the tracking additions use the enable as it was before the write, and the pattern counts the enable of the cycle in which the frame's addition started
TRACK_CTRL write of ENABLE 0 and a move          the move is cancelled in every phase
TRACK_MIN_COUNT write and a frame added          the decision uses a write of the cycle after the addition or earlier, and not a write of a later cycle
TRACK_GAIN to TRACK_LIMIT write and a move       the move uses the values of the cycle in which it takes its class
CLEAR and a frame added                          L, H and A of every class are clear in the cycle after the CLEAR, whatever addition meets it
CLEAR and a move                                 the move is cancelled in every phase
a move and a derivation                          the first to ask goes first, the move if both ask in one cycle, and the other waits for its end
TRACK_OFFSET or TRACK_CTRL write and a sense     the sense uses the sequencer's copy, two cycles behind calibration
a move and a sense                               the sense uses the sequencer's copy, two cycles behind calibration
================================================ ========================================================================

As with the rows above for calibration's other registers, a test at the ports checks the outcomes that these rows allow for every cycle of a write's access window.

After reset every tracked offset is 0 in calibration and in the sequencer's copy, tracking is disabled, L and H are 0, no anchor is set, no move is pending and TRACK_MOVES reads 0.

Region 0x5, sense path
~~~~~~~~~~~~~~~~~~~~~~

====== ================= ====== ====== =============================================================
offset name              access reset  fields
====== ================= ====== ====== =============================================================
0x5000 DROPPED_PACKETS   RO     0      packets drained as stale, duplicate or closed
0x5004 SHORT_PACKETS     RO     0      packets with TLAST before their length
0x5008 LONG_PACKETS      RO     0      packets longer than their length
0x500C SLOTS_FREE        RO     build  slots on the free list
====== ================= ====== ====== =============================================================

Counters are 32 bits and wrap.

Flash request port
------------------

Every request carries a request id. Bits 23:16 hold the tag, bit 15 the kind (0 sense, 1 transfer), bit 14 the replica (0 A, 1 B) and bits 13:0 a sequence count that the block keeps per tag and increments on every request of that tag, across jobs. A request is issued only while the block holds a credit. It takes one credit, and each i_fcredit pulse returns one. The block holds o_freq_valid and every request field unchanged until i_freq_ready is high. The block never has two requests outstanding to one die.

A sense carries the locator and the threshold offsets (bits 23:16 hard, 15:8 strobe 1, 7:0 strobe 2, each signed). The offsets are those of the recipe entry and the tracked offset as section "Region 0x3, sequencer and flash" combines them, and their unit is that of the channel controller. The controller answers it with one response, OK once the page is sensed and held in the die, or FAIL. A transfer carries the locator and the transfer id. The controller answers it with one packet carrying that transfer id on any stream port, or with a FAIL response, never both. A sensed page stays in its die until it has been transferred or its transfer has failed.

A response is taken in a cycle in which i_fresp_valid and o_fresp_ready are both high, and the controller must hold i_fresp_valid, i_fresp_id and i_fresp_status unchanged until then. Responses and packet ends share one lookup, which takes one of them a cycle. Once it has taken a response, the next packet end goes first, and o_fresp_ready is low in the cycle in which that packet end is taken, whether or not a response is offered. o_fresp_ready is therefore low only in a cycle in which the block takes a packet end and never in two cycles in a row, so a response is taken no later than the cycle after it is first offered. A response whose id matches no outstanding request, or that comes after its request expired, is dropped and counted in LATE_RESPONSES, and so is an OK response to a transfer. A response status of 2 or 3 counts as FAIL. Sequence counts restart at 0 for every tag after reset.

Timeouts
~~~~~~~~

A sense expires if its response has not been taken, and a transfer if its packet has not ended and no FAIL response has been taken, between 1 and 1.25 TIMEOUT cycles after its issue. The requests age on a common tick whose period is TIMEOUT / 4 rounded up, so with a TIMEOUT that is not a multiple of 4 the expiry can come up to 4 cycles after 1.25 TIMEOUT. A write that changes TIMEOUT restarts the tick, and requests already outstanding age at the new rate from then on. The expiry counts as a failure of that replica for the pass (TIMEOUT flag). A response or packet may be late by at most 4 TIMEOUT cycles after the issue of its request, and the channel controllers must never deliver one later. After an expiry the die is blocked until 5 to 5.25 TIMEOUT cycles after the issue of the expired request, or until firmware writes its number to DIE_UNBLOCK, so no later request to that die can meet a late answer. A pass that needs a blocked die treats that replica as failed at once (BLOCKED flag) and goes on with the other.

A packet ends at its TLAST beat, or for a long packet at the beat that completes its length. Its end counts against the expiry of its transfer D cycles after that beat is taken (tvalid and tready high), once the port has counted the packet's syndrome weight and the sequencer has taken its report. The transfer is delivered if its end counts no later than the cycle in which the transfer expires, and has timed out otherwise. D is at least 19 + c and at most 19 + c + q + (NUM_PORTS - 1) + r cycles, with the terms below. The lookup serves responses and packet ends in turn (section "Flash request port"), so a packet end waits for at most one response at the lookup, and r bounds the delay that responses add to it and to the packet ends queued ahead of it.

===== ==============================================================================================
term  meaning
===== ==============================================================================================
c     circulants in the last base column of the code, 1 to 16 (2 for the default code)
q     cycles that the port's syndrome count takes from the cycle in which the last beat is taken to the one in which it ends the packet, less c + 3 (0 if fewer)
r     0 when i_fresp_valid is low from 64 cycles before the last beat until the end counts, and at most R = 4 x NUM_SLOTS + 2 x NUM_PORTS otherwise (72 in the large build, 20 in the small), whatever the responses do
===== ==============================================================================================

Besides a cycle for each circulant of the last column, the count spends a cycle on each circulant of the earlier columns that it has not yet counted when the last beat is taken, and more where a packet end, this one included, waits for the count of the packet before it or a packet cut short has entries to drop. It spends the first 3 cycles while the last column reaches it, so only the cycles beyond them delay the end. NUM_PORTS - 1 stands for the packet ends of other ports that can be taken first. A packet is alone on its port if no other packet ended on that port in the 256 cycles before its first beat. No other packet is then being counted, so q is the number of circulants of the earlier columns that the count still holds when the last beat is taken, less 3 (0 if fewer). It is 0 if every column of the code has at most 8 circulants when Z is 256 or at most 4 when Z is 128, as in the default code, and at most 4 for any other code that keeps one beat a cycle (section "Sense streams"). In every other case q is at most 5d + 14e, where d is the largest circulant count of the five columns that the port received before the last column and e is the number of packet ends among those five columns. A short packet (TLAST before its length) fails its replica with the PACKET flag instead of delivering it, its D can be as low as 10, and the upper bound holds with c taken as 16. For a packet of the right length, the upper bound of D, called D_max below, is given for r = 0 (no response offered from 64 cycles before the last beat until the end counts) and for r = R (any responses, a response offered in every cycle included):

=============================================================================== ===== ===== ===== =====
code and case                                                                   r = 0       r = R
------------------------------------------------------------------------------- ----------- -----------
\                                                                               large small large small
=============================================================================== ===== ===== ===== =====
default code, packet alone on its port                                          24    22    96    42
12 circulants in every column at Z of 256, packet alone                         38    36    110   56
6 circulants in every column at Z of 128, packet alone                          32    30    104   50
16 circulants in every column (worst legal code), packet alone                  118   116   190   136
16 circulants in every column, right after another packet on the port           132   130   204   150
=============================================================================== ===== ===== ===== =====

The expiry falls later than 1 TIMEOUT and no later than 1.25 TIMEOUT + 4 cycles after the issue of the transfer (the cycle in which its request is accepted). A transfer is therefore delivered if its last beat is taken at least D_max cycles before 1 TIMEOUT after its issue, with D_max for the r that applies. It has timed out if its last beat is taken later than 1.25 TIMEOUT + 4 - (19 + c) cycles after its issue, or never, whatever the responses do. In between, either outcome is allowed, and the completion and TIMEOUTS say which.

An expiry closes the transfer in the slot table. A packet whose words have all been written before the close takes effect is received in full, but its replica still counts as timed out and its data is not used. Once the close has taken effect, the next word of the packet is refused, the rest of the packet is drained, and the packet is counted once in DROPPED_PACKETS. The close takes effect for words checked from 10 cycles after the expiry on. It can take effect up to s = 7 + 8n cycles later while the sequencer applies other events, where n is the number of other requests, of any job, that expire in the TIMEOUT / 4 cycles up to and including this expiry. For a job alone in the block whose other replica has settled, s is 0. The last word of a packet is checked 3 to 2 + NUM_PORTS + w cycles after its last beat is taken, where w is 0 for a packet alone on its port on a code that keeps one beat a cycle, and at most q + 16 otherwise. A packet of a transfer that timed out is therefore not counted in DROPPED_PACKETS if its last beat is taken no later than 1 TIMEOUT + 8 - NUM_PORTS - w cycles after its issue, and counted once if its last beat is taken later than 1.25 TIMEOUT + 10 + s cycles after its issue. In between, it may be counted or not. A delivered packet is never counted in DROPPED_PACKETS.

The sequence count has 14 bits, and the slot generation 11 bits. The lateness limit also requires that fewer than 16,384 requests of one tag, and fewer than 2,048 allocations of one slot, fall within 4 TIMEOUT cycles. With the default timeout this holds because a slot is held for at least one packet time and every pass of a tag waits for a sense.

Sense streams
-------------

A transfer is delivered as one packet on one stream port. Every beat carries the transfer id in tuser: bits 15:12 the slot, bit 11 the replica, bits 10:0 the slot generation. A packet has 3 x N / 64 beats, where N is the codeword length of the code bound to the job (1,728 beats for the default code). Beat 3w + p carries word w of plane p (0 hard, 1 strobe 1, 2 strobe 2). Bit i of the beat is the plane bit of codeword bit 64w + i, as delivered by the flash, still scrambled. TLAST is set on the last beat only.

======================================================================================================= ===================================================================================================================================================
case                                                                                                    outcome
======================================================================================================= ===================================================================================================================================================
TLAST on the last beat, transfer open                                                                   replica delivered, syndrome weight and zero count reported
TLAST before the last beat                                                                              replica fails (PACKET flag), SHORT_PACKETS counted
no TLAST on the last beat                                                                               replica fails (PACKET flag) at that beat, which also ends the transfer for die ownership, and the rest is drained up to TLAST, LONG_PACKETS counted
transfer id of a transfer not open (stale, closed by a timeout or failure, wrong generation, free slot) drained, DROPPED_PACKETS counted
transfer already received, or being received on another port                                            drained, DROPPED_PACKETS counted
transfer closed by a timeout while its packet is arriving                                               the rest is drained and DROPPED_PACKETS counted, unless every word was written before the close took effect (section "Timeouts")
======================================================================================================= ===================================================================================================================================================

Drained beats are accepted at one beat a cycle. A port holds tready low only while its last soft-buffer write has not yet been taken by the soft buffer when its next column is complete, while its syndrome accumulator is behind, while the report queue is full and three more packets end on the port, and for one cycle behind a packet of one beat whose beat comes right after a packet end or a completed column. The port learns whether such a packet is received or drained only after its first beat, so the packet waits a cycle for the write register, and tready is low under the second beat after it. A port therefore takes drained one-beat packets at one every two cycles. A received one-beat packet is a short packet whose write is decided a cycle late, because its transfer id was not shown before it, so received ones come at one every four cycles, and behind a packet whose syndrome weight is still being counted they can wait longer, until that weight is counted. A port keeps one beat a cycle on a stream of whole packets for codes whose columns have at most 12 circulants when Z is 256 and at most 6 when Z is 128. On such codes, a short packet (TLAST before its length) between two whole packets can hold tready low for up to N cycles in all, while its own last beat and then the beat that ends the second column of the next packet wait for the write register, provided no other port writes and no read holds the port's writes. N is the larger of c + p + 14 - L - 2w and, if the short packet ended inside a column, 3 - b, where b is the number of beats it left in that column, L is its length in beats, w is 6 where the next packet's code has Z of 128 and 12 where it has Z of 256, c is the circulant count of the last column of the whole packet before it, and p is q + 3, with q of section "Timeouts" for that packet. For a whole packet alone on its port q is at most 4, so N is at most 20. Behind other packets q can be larger, and short packets in a row can hold tready low for longer. With heavier columns a port can fall to one circulant a cycle, and its reports stay exact. If two ports start the same transfer in one cycle, the lower port receives it and the other is drained.

Soft-buffer reads
-----------------

The soft buffer (ks_soft_buffer) has one read port, which calibration and the mapper's loads share. A read names a slot and a column and returns the three planes of both replicas of that column on one read bus (o_rd_data, REPLICAS x PLANES words of LANES bits, 1,536 bits). A data-valid strobe for each client says whose word the bus carries: o_cal_rd_data_valid for calibration and o_load_rd_data_valid for loads. At most one strobe is high in a cycle. The bus is defined only in a cycle in which one of them is high, and each client registers it at its own port. L below is SOFT_READ_LATENCY of ks_pkg, 8 cycles.

Calibration reads come first. o_cal_rd_ready is high in every cycle in which i_rst_n is high, so every calibration read that is presented (i_cal_rd_valid high) is accepted. A calibration read presented in cycle t is taken in cycle t + 1 and returns its word in cycle t + L with o_cal_rd_data_valid, whatever the loads do.

A load read is accepted in cycle t when i_load_rd_valid and o_load_rd_ready are both high. Accepted loads wait in a queue of two entries, the head and a skid entry behind it. o_load_rd_ready comes from a register and is low only while the skid entry is full and while i_rst_n is low. A cycle takes at most one read, and a cycle c takes no load if a calibration read was presented in cycle c - 1, whatever slot it names. Loads are taken one at a time in the order they were accepted, each in the first cycle that comes after its acceptance and after the take of the load before it and that is not taken by calibration. A load taken in cycle c returns its word in cycle c + L - 1 with o_load_rd_data_valid, so loads return in the order they were accepted.

A load accepted in cycle t therefore returns in cycle t + L + w, where w counts the cycles from t + 1 on in which it is not yet taken. For a load accepted in a cycle in which the queue is empty or its head is taken, these are exactly the cycles c for which a calibration read was presented in cycle c - 1. A load accepted while the head waits enters the skid entry and waits one cycle more, the cycle that takes the head. For example, with a load waiting at the head in cycle t because of a calibration read presented in cycle t - 1, and no calibration read in cycles t and t + 1, the head is taken in cycle t + 1 and a load accepted in cycle t is taken in cycle t + 2 and returns in cycle t + L + 1.

A slot is read in cycle c if a calibration read of it was presented in cycle c - 1 or a load read of it is taken in cycle c. A load that waits does not read its slot. In a cycle that reads a slot, the soft buffer refuses every port word with column data for that slot: the word is neither granted into its port register nor taken from the port register onto the write channel, and it waits (design document, section "Soft buffer" of the sense path).

A reset drops every read in flight. While i_rst_n is low both ready outputs are low and requests are ignored. The registers of the read path reset at the end of the first cycle of a reset, so a strobe due in that cycle can still rise at ks_soft_buffer, and the sense path (ks_sense_path) masks both strobes with i_rst_n, so at its ports they are low in every cycle of reset. A read whose strobe would fall in a later cycle of the reset, or after it, is not answered. A read presented or accepted in the first cycle after reset is taken and answered as above.

A load of Nb columns takes Nb + L + 3 cycles in the mapper from its acceptance to o_load_end when no calibration read meets it, 155 cycles for the default code (144 columns), as tb_mapper measured (``make test-one TB=tb_mapper``). Each cycle in which one of its reads waits at the head adds one cycle. Calibration reads one column for each information column of its claimed frame that the writeback returns, and claims one frame at a time, so a load loses at most one claimed frame's information columns (128 on the default code) to it. The mapper budget is therefore 144 cycles a load plus at most one such frame, and four loads of 155 cycles and one such frame take 748 of the 5,200 cycles of a codeword.

Interrupt
---------

o_irq is a level output, high while IRQ_STATUS AND IRQ_ENABLE is nonzero. Sources set their status bit for one event each, and a write of one clears the bit. A source event in the same cycle as a clear of its bit leaves the bit set.

Concurrent requests
-------------------

=============================================== ===========================================================
requests that meet                              outcome
=============================================== ===========================================================
descriptor check and a commit of its code       the descriptor binds to the version current in the cycle of its check
write to a code version and jobs bound to it    refused with SLVERR while any job is bound or the version is current
LLR shadow write and a swap                     writes need the lock, which the swap request gives back, so no write can meet a swap; a swap waits for the end of the running load
firmware and calibration on the shadow tables   one holder at a time, LLR_LOCK says which
firmware lock write and a calibration request   firmware gets the lock, calibration waits
CLEAR and a count or a derivation in progress   order free for that frame or derivation
CAL_SCALE or CAL_MIN_COUNT write in derivation  order free
CAL_FRAME_THRESHOLD write and a frame added     as stated in section "Region 0x4, calibration"
DERIVE write and a derivation's start or end    as stated in section "Region 0x4, calibration"
ENABLE write and a dispatch                     the claim uses ENABLE as it was before the write
completion of a tag and a new descriptor for it the tag is free from the cycle its completion write is issued; a descriptor checked before that cycle is rejected as TAG_BUSY
SQ_TAIL write and the fetch                     the fetch sees the new tail the cycle after the write
CQ_HEAD write and a completion waiting for room the completion is written after the write, in order
recipe or die-class write and jobs in flight    taken by passes whose senses are formed or whose replicas are classified after the write, the die class of the tracked offset by passes whose senses are formed after it
change of T or the tracking enable and a pass   taken by passes granted their dies from two cycles after calibration holds the new value, whether a write or a move made the change (section "Region 0x3, sequencer and flash"), and CLEAR changes neither
TRACK_OFFSET, TRACK_CTRL or CLEAR and a move    as stated in section "Region 0x4, calibration"
TRACK_OFFSET, TRACK_CTRL or CLEAR and a frame   as stated in section "Region 0x4, calibration"
a move and a derivation or a firmware lock      one holder of the shadow tables at a time, firmware first, as stated in section "Region 0x4, calibration"
threshold register write and jobs in flight     taken by passes classified after the write
a packet end and the expiry of its transfer     delivered or timed out, and counted in DROPPED_PACKETS or not, within the windows of section "Timeouts", and the completion says which
two ports starting one transfer                 the lower port wins
a response and a packet end at the lookup       taken in turn, so o_fresp_ready is low for one cycle while the packet end is taken (section "Flash request port")
a late response and a new request of the tag    the sequence count differs, so the late response is dropped
=============================================== ===========================================================

Reset
-----

i_rst_n resets the whole block, which has one clock domain. A reset of one cycle resets the whole block. While it is low, no port accepts a transfer: every ready and valid output is low, o_irq is low, and the block ignores every input. Jobs in flight are dropped without completions. After reset every register holds its reset value, both rings are disabled, every code version is invalid (RAM contents are not kept), both LLR table copies hold the default table, tracking is disabled with every tracked offset at 0, the credit count is FLASH_CREDITS, every die is free and every slot is on the free list. The block accepts a transfer on any port from the second cycle after i_rst_n rises, o_m_rready and o_m_bready are high from that cycle on, and so is o_fresp_ready, except for the single cycles of section "Flash request port" in which a packet end goes first. A cycle is the clock period that ends at the rising edge of i_clk that samples the inputs. The first cycle after reset is the first whose closing edge samples i_rst_n high. In the first cycle after i_rst_n rises every ready and valid output and o_irq are still low, because the block registers i_rst_n once before it reaches the logic, which gives the reset a whole cycle to reach its registers. A transfer offered in that cycle waits for the next, and a pulse on i_fcredit in that cycle is ignored, as it is during reset.

The flash channel controllers must be reset with the block, so that no response or packet from before a reset arrives after it. The same holds for the host side: the interconnect in front of the AXI4 master must reset with i_rst_n, dropping open bursts and every response to a request issued before the reset, because the block issues no write data or response handshake for transactions from before the reset. The AXI4-Lite slave must likewise be reset together with its master or see no transaction open across the reset.
