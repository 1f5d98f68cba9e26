LLR mapper and dispatcher
=========================

The mapper (ks_mapper) turns the soft reads of a slot into channel LLRs while a core buffer is loaded, and holds the die-class tables of register region 0x2. The dispatcher (ks_dispatcher) queues the filled slots, picks the core buffer for each and starts the decodes. Both live in ``rtl/mapper``. The arithmetic follows the section "LLR mapping and merge" of the design document, and the registers follow region 0x2 of the interface specification.

Tables
------

The 32 die classes have an active and a shadow table of eight 7-bit entries each, held in registers (ks_llr_tables, 3,584 bits). Reset loads the default table into both copies. A write to LLR_CLASS copies the staging registers LLR_DATA0 and LLR_DATA1 into the shadow table of one class, and calibration writes a whole class in one cycle through its own port.

A swap copies every shadow table into the active copy in one cycle. A class not written since the last swap has two equal copies, so this activates exactly the written classes without a per-class dirty bit. The swap is applied only while no load runs, and a pending swap holds o_load_ready low, so it always lands between two loads. Because the lock cannot be taken while a swap is pending, no shadow write can meet a swap.

The lock has one holder at a time. When a firmware write of 1 to LLR_LOCK and a calibration request arrive in the same cycle, firmware gets the lock and calibration waits. A refused write of 1 to LLR_LOCK gets an OKAY response and leaves LLR_LOCK at 0, so firmware reads the register back to learn whether it holds the tables.

Calibration (ks_calib) uses the ports below.

====================== ===== =========== ==========================================================
port                   dir   type        meaning
====================== ===== =========== ==========================================================
i_cal_lock_req         in                level, calibration wants the shadow tables
o_cal_lock_grant       out               level, calibration holds them
i_cal_wr_valid         in                pulse, writes i_cal_wr_table into the shadow of i_cal_wr_class
i_cal_wr_class         in    class_t
i_cal_wr_table         in    llr_table_t eight entries, pattern 0 in the lowest
i_cal_swap_valid       in                pulse, requests a swap and gives the tables back
====================== ===== =========== ==========================================================

The grant is kept while the request stays high and ends with the swap pulse or when the request falls. Calibration writes and swap pulses are taken only from the holder.

Load
----

A load runs through the states below. The class tables of the two replicas are read from the active copy once, weighted once per entry and copied into eight registers, one per group of 32 lanes, to keep the fan-out of each table bit low. Weighting the eight entries instead of the 256 lookups gives the same values, because a load has one weight and one class per replica. The active tables of class_a and class_b are registered in the first cycle after the load is accepted and the weighted entries in the second. Reads start in the first of these cycles, since their data returns SOFT_READ_LATENCY cycles later, after the weighted entries are in place.

============ ======================================================================
state        action
============ ======================================================================
LOAD_IDLE    o_load_ready high unless a swap is pending
LOAD_READ    one column read a cycle on o_load_rd, held while i_load_rd_ready is low
LOAD_DRAIN   waits for the write of column Nb - 1
============ ======================================================================

Read data passes through two register stages (ks_mapper_lanes): the descrambled planes are registered from the read bus, then each lane looks up both patterns, adds the two weighted entries and saturates, and the sum is registered as o_core_wr_llr. A column is therefore written to the core two cycles after its read data arrives. The entry of a replica with weight code 0 is forced to zero after the lookup by a flag registered with the tables. Its weighted table is already zero, but its buffer rows may never have been written, and the mask keeps unknown planes out of the sum in simulation. o_load_end is pulsed one cycle after the write of the last column, and the next load can be accepted in that cycle.

The soft buffer returns the words of loads and calibration on one read bus, and the mapper takes a word only in a cycle with i_load_rd_data_valid, into the input stage of ks_mapper_lanes, which is the register at its port. It pairs read data with its reads by that strobe and counts on SOFT_READ_LATENCY only for the table registers being ready. The load time, and what calibration reads add to it, are given in the section "Soft-buffer reads" of the interface specification.

Dispatcher
----------

Filled slots wait in a ready queue (ks_fifo, NUM_SLOTS entries) in arrival order. Every queued job holds a slot, so the queue never fills and o_job_ready is high outside reset.

Each core buffer is free, loading, loaded or decoding. The dispatcher does not see the done handshake between a core and the writeback, so its decoding state lasts until the writeback releases the buffer. The core queues up to two starts itself, so a loaded buffer is offered to its core at once and the next decode can follow the previous one without waiting for the writeback.

The oldest job goes to a core whose two buffers are free, round robin among such cores, or else to any core with a free buffer, round robin again. An assignment registers the mapper load command and pushes a schedule copy task, and the next assignment waits until the mapper has taken the command. The copy engine reads the code table's schedule port one entry a cycle and writes each returned entry, one register later, into the schedule copy of the buffer. A task starts after the last entry of the previous one has returned. Tasks wait in a queue of 2 x NUM_CORES entries, one per buffer, which cannot overflow.

A buffer becomes loaded in the cycle after both its load end and the last schedule entry have been seen, so the core has every column and entry before the start. o_start carries the buffer, the budget of its job and the parameters of its code version. When both buffers of a core are loaded, the one assigned first starts first. o_buffer_job keeps the job of a buffer from its assignment until the buffer is assigned again.

Verification
------------

tb_mapper compares every LLR of every load with the merge of the C reference model over DPI, for random tables with the extreme entries -64 and 63, random classes, every pair of weight codes on random planes and on buffers of all ones and all zeros, unknown (X) planes on every replica with weight code 0, with random read back-pressure and read latencies of SOFT_READ_LATENCY cycles and more. It keeps its own copy of both tables, checks the swap rules (written classes only, a swap requested during a slow load takes effect after it, refused lock, refused class and swap writes, calibration and firmware interleaved), the register map, a reset during a load and a load and register read in the first cycle after reset. It covers the review case R2.

tb_dispatcher runs a four-core, 16-slot build with a schedule latency of one cycle beside a one-core, four-slot build with a latency of two. It checks arrival order, the load commands, idle cores chosen first, the schedule copy of each buffer entry by entry before its start, start order, budgets, o_buffer_job, buffer reuse after release, a reset under full load and a job in the first cycle after reset.

Both tests pass under the simulator and under Verilator, also from a random initial state of the unit. tb_mapper is also registered as tb_mapper_four_state without the random start state, because a unit started in two states turns the unknown planes into ones and zeros. Under Verilator they reach every line of both units except the default arms of the state machines.

Synthesis
---------

Synthesized alone for the slow corner with 300 ps port delays, both units meet the 1,667 ps clock by the synthesis estimate of the layout. Synthesis trades spare time for area, so the slack left after mapping is small by design. Its estimate for a build for speed leaves about 800 ps to spare in the mapper and 700 ps in the dispatcher.

============= ====== =========
unit          cells  registers
============= ====== =========
ks_mapper     53,661 8,066
ks_dispatcher 8,619  2,676
============= ====== =========
