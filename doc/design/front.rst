Front end and host master
=========================

The front end (ks_front_end) is the firmware side of the block. It holds the registers of region 0x0, forwards every other register access on the register bus, fetches descriptors from the submission ring, checks them, hands accepted jobs to the sequencer and posts completion entries to the completion ring. The host master (ks_host_master) shares the 256-bit AXI4 master between the descriptor fetch, the completion writes and the data writes of the writeback.

Structure
---------

============== =============================================================================
module         contents
============== =============================================================================
ks_front_csr   AXI4-Lite slave, one access at a time, register bus request, slave of region 0x0
ks_front_end   region 0x0 registers, interrupt, settings output, submodule wiring
ks_front_fetch submission fetch, read error halt, descriptor queue
ks_front_check descriptor checks, job output, code-version bind
ks_tag_table   busy bit and bound code version of every tag
ks_front_post  completion queue, rejection slot, completion writes, write error halt and retry
ks_host_master AXI4 arbitration, write data order, response routing
============== =============================================================================

Register slave
--------------

The slave takes one write address, one write data and one read address into holding registers, so each channel is ready again only when its access has been answered. Reads and writes take turns when both are waiting. Every access becomes a register bus request in the cycle after it starts and is held until it is acknowledged, and the request is dropped in the cycle after the acknowledge. A request of region 0x0 is answered by the front end's own ks_csr_slave and never leaves the unit, and a request of any other region is driven on the register bus. The registers of region 0x0 are read and written in the cycle of the slave's access, and the response is valid two cycles later. Write strobes are ignored and every write stores the whole word, because the register bus carries no strobes.

Submission fetch
----------------

The fetch reads one descriptor per burst (two beats, ID 0) and keeps up to four descriptors between the read request and the check, counted by a credit counter, so read data is never refused. The address is the ring base plus 64 times the fetch index. The low 26 bits are added in one cycle and the carry selects a precomputed increment of the upper word. SQ_HEAD advances when the second beat of a descriptor returns without error.

A read error on either beat halts the fetch. The ring index at SQ_HEAD is logged, the fetch index returns to SQ_HEAD, and the data of reads already issued behind the failed one is dropped. New reads wait until every dropped read has returned, so HALT_CLEAR may be written at any time. A write to SQ_BASE_LO, SQ_BASE_HI or SQ_SIZE also drops the reads still outstanding. Descriptors already in the queue are checked normally.

Descriptor checks
-----------------

The check stage takes one descriptor a cycle. Checks that depend only on the descriptor are computed as it enters the stage. The tag busy bit, the code state and the recipe bit are read in the cycle the descriptor leaves the stage, which is the check cycle of the specification. A descriptor that waits for the job output or for the rejection slot is therefore checked again in every cycle it waits.

An accepted descriptor sets its tag busy, records its code and version in the tag table and enters a skid buffer towards the sequencer. The bind pulse follows one cycle later. The budget is formed at accept and follows the section "Iteration budget" of the design document. The sequencer passes it unchanged to every pass. A rejected descriptor goes to the rejection slot of the completion side.

Completion side
---------------

============= ================ =============================================================
queue         entries          purpose
============= ================ =============================================================
completions   NUM_TAGS         sequencer completions, RAM-backed in the large build
rejection     1                the newest rejection, with the count of completions ahead of it
sent          4                issued writes waiting for their response
retries       4                failed writes waiting for HALT_CLEAR bit 1
============= ================ =============================================================

Each busy tag has at most one completion in the queue, because a tag is released only when its completion write is issued, so the queue never refuses the sequencer. The rejection slot counts the queue entries that finished before the rejection and posts it when that count reaches zero, which keeps completions in finishing order. A rejection and a completion that finish in the same cycle are posted completion first.

An entry is posted when CQ_ENABLE is set, posting is not halted, no retry is waiting, the ring has room and fewer than four writes are unanswered. Posting writes one beat with all strobes set (ID 1), advances CQ_TAIL, toggles the phase when CQ_TAIL wraps to 0, releases the tag and pulses the code-version release in the next cycle. A successful response counts in JOBS_COMPLETED and raises COMPLETION.

An error response halts posting and moves the entry to the retry queue. Responses of later writes still arrive and are handled the same way. HALT_CLEAR bit 1 resumes posting, and the retry queue is written first, each entry with its original ring index and phase, at the ring base current at the time of the retry. The ring addresses of the next post and of the head retry are summed a cycle ahead, so two retries back to back have one idle cycle between them.

A write of CQ_BASE_LO, CQ_BASE_HI or CQ_SIZE marks every entry then held in the sent and retry queues as moved, because its index and phase belong to the old ring. Entries enter both queues in issue order, so the moved ones are always the oldest, and two counters of moved entries at the heads of the queues are all the state this needs. A moved entry in the retry queue is written as a post instead: at CQ_TAIL with the current phase, once the ring has room, and CQ_TAIL advances. Without that, a retry could land outside a smaller new ring or on an entry at the same index that firmware has not yet read.

Registers
---------

The registers are those of region 0x0 in the specification. The following points are not fixed there:

* A ring size write outside 1 to 12 stores the nearest of the two limits.
* IDLE in STATUS is set when no tag is busy, no descriptor is being fetched or checked, and no completion is queued, being written or waiting for a retry.
* i_event_irq bit 0 sets CODE_COMMIT and bit 1 sets CALIBRATION. Bits 3 and 2 are not used.

Host master
-----------

The read client passes through a skid buffer to the AR channel and read data returns through one register stage, so RREADY stays high. The two write clients are arbitrated round robin per burst. A granted burst loads the AW skid buffer and, in the same cycle, appends its client and length to a four-entry order queue. Write data is taken only from the client at the head of that queue, and WLAST is generated from the length. Because the order is queued at grant, data can flow to a slave that waits for data before it takes the address.

Each write client has a response queue of eight entries and at most eight bursts between grant and response, so BREADY also stays high. Responses are routed by BID (1 for completions, 2 for data).

========================== ==================================================
assertion                  checked on
========================== ==================================================
legal burst                every client request: at most 16 beats, 32-byte aligned, inside one 4 KiB page
held request               address and data of every client until taken
read client ready          the read client never stalls read data
known response id          BID is 1 or 2, and RID is 0
response room              a response queue is never full when a response arrives
========================== ==================================================

Verification
------------

============================ ===============================================================================
testbench                    contents
============================ ===============================================================================
tb_front_end                 large build: register reset values and access types, W1C, undefined addresses, forwarding to every region, every reject cause with a second failing check behind it, budgets (ITER_DEFAULT above ITER_MAX among them), jobs and binds against the testbench model, completions in random order across ring wraps with phase and index checks, ring full, fetch error with reads held behind it, ring reconfiguration with reads outstanding, completion write error and retry, the completion ring moved while failed entries wait (the failed indices inside and outside the new ring), descriptor reads and completion writes answered EXOKAY, interrupts and an event in the cycle of its clear, code commits while descriptors are checked, reset in traffic and an access in the first cycle after reset
tb_front_end_small           the same with the small build (32 tags)
tb_host_master               random bursts of three clients against a slave with random delays, a slave that takes an address only with its data, one that takes data only after its address, long response stalls up to the outstanding limit, reset in traffic and requests in the first cycle after reset
============================ ===============================================================================

Expected values come from the testbench models. The completion model checks every entry by ring index and phase, and checks that a rejection never passes a completion that was sent before the rejected descriptor was read. It expects a failed entry again at its own index, or as the next entry of the new ring when the ring was moved after the entry's write was issued.

===================== ========== ===========
test                  simulator  Verilator
===================== ========== ===========
tb_front_end          pass       pass
tb_front_end_small    pass       pass
tb_host_master        pass       pass
===================== ========== ===========

Each test also runs from a random register state under the simulator.
