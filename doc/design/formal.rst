Formal proofs
=============

SymbiYosys proves the tag table, the slot allocator, the mapper's load end and the pass bound of the sequencer at small sizes. Each unit has a folder in dv/formal with these parts:

========================== =====================================================================
file                       contents
========================== =====================================================================
ks_<unit>_props.sv         reference state kept from the unit's ports, the input assumptions
                           (m\_) and the properties (a\_), each written twice
ks_<unit>_formal.sv        proof top: the RTL wired as in its parent, reset in the first cycle,
                           proof helpers (h\_) and reachability covers (c\_)
<unit>.sby                 proof tasks and engines
ks_<unit>_bind.sv, bind.f  binds the property module into the unit for the simulator
========================== =====================================================================

The proofs read the RTL with SYNTHESIS and FORMAL defined, so the RTL's own assertions are left out and each property is stated as an immediate assertion. Without FORMAL the same module states every property as a concurrent assertion and every input assumption as a concurrent assumption, and the bind file places it inside the unit. The simulator and Verilator run the unit testbenches with it as the tests tb_front_end_props, tb_mapper_props, tb_sense_path_props, tb_sense_path_small_props and tb_seq_props, where an assumption checks the rest of the design and the testbench. The mapper's property module is also bound into every top-level test (``dv/tb/files.f``, ``files_large.f`` and ``files_slots.f``), where its assumptions check the soft buffer and the dispatcher that drive the mapper in the block. The helpers are lemmas about FIFO pointers, skid registers and tables that let the induction close. They are proved with the properties but have no simulator form, because they name RTL internals.

The invariant that a corrected completion was decoded to a zero syndrome and passed its CRC is not proved. It is asserted in simulation, in every top-level test, by the completion checkers of the testbench (test plan, section "Completion checkers").

Reset is free after the first cycle, so every proof also covers a reset in mid-traffic. A task that fails, stays undecided, has a process that runs past 1,800 s of processor time (``FORMAL_CPU_SECONDS`` of the Makefile) or stops with an error fails ``make formal``, and so does a cover that is not reached. The target reads the status of every task listed in each .sby file, so a task that leaves no status fails too. It also fails when a property or assumption of a property module has no simulator form, or when no test of ``dv/tests.list`` runs the folder's bind file. Every folder with a .sby file is run. The folders run in parallel within the make job slots (``JOBS``), and the proof tasks take their slots from the same job server, so a machine with few cores runs them in turn rather than all at once. ``make formal JOBS=2`` passed every task in 3 min 21 s on a machine loaded by other work. The target runs in CI.

Tag table
---------

The proof top holds ks_front_check, ks_tag_table and ks_front_post with 4 tags, wired as in ks_front_end. Descriptors, ring settings and the completion write channels are free inputs, so any descriptor stream and any ring programming is covered. The reference state of each tag is busy (acquired), running (handed to the sequencer) and completed (its completion is back).

=================== =========================================================================
property            statement
=================== =========================================================================
a_acquire_free      a tag is acquired only if it is in range and free
a_release_busy      a tag is released only if it is in range and busy
a_release_completed a tag is released only after its completion has come back, once per
                    completion
a_release_binding   the released code and version are those bound when the tag was acquired
a_busy_count        the busy count equals the number of busy tags
a_table_state       the table's busy bits equal the reference state
a_lookup            the lookup answers with the busy state of the tag asked for
a_job_once          each acquired tag is handed to the sequencer once, before its completion
a_release_bound     a completed tag is released within 2 * NUM_TAGS + 2 (10) fair cycles
=================== =========================================================================

A fair cycle is one in which the completion ring is enabled, not halted, not being reset and has room, both write channels are ready and a write in flight is answered with OKAY. The bound holds until the first completion write fails, because a halted ring can then fail its retries without end.

===================== =======================================================================
assumption            statement
===================== =======================================================================
m_cpl_running         a completion arrives only for a tag handed to the sequencer and not yet
                      completed
m_answer_expected     a write response arrives only for a write whose address and data were
                      taken
m_ring_size           the ring size is within the register's clamp
m_ring_reset_disabled the ring is reset only while it is disabled
===================== =======================================================================

Slot allocator
--------------

The proof top holds ks_slot_alloc and ks_soft_buffer with 4 slots, 2 ports and 4 tags, wired as in ks_sense_path. The bank macros are replaced by a stub (ks_ram_1p_stub.sv), because no property depends on buffer data. First-beat checks, port words, closes, frees, load ends and calibration and load reads are free inputs, so stale transfers and writes from any port are covered. The rules on them are that a port holds its word unchanged up to and including the cycle in which the soft buffer answers it, as the ingest does, and that a read names an owned slot, as the mapper and calibration do. A grant counts as ownership from the cycle it is presented.

===================== =======================================================================
property              statement
===================== =======================================================================
a_grant_free          a slot is granted only if it is neither owned nor waiting to return
a_grant_order         grants follow the order of the requests
a_grant_generation    every grant carries the slot's next generation
a_start_owner         a first beat passes only for the current generation of an owned slot, and
                      its answer names the owner
a_write_holder        a write check passes only for the current generation of an owned slot,
                      on a transfer in progress, from the port that started it, as the table
                      stands in the cycle the result is given
a_grant_checked       a word is granted into its port register only in a cycle whose check
                      passed
a_landed_granted      a data word is written at the macros of a slot only while a granted
                      data word of the slot has not yet been written, so no word lands
                      twice or without a grant
a_return_released     a slot returns to the free list only after its release, and never while
                      a word of it passes its check or a granted data word of it has not
                      yet been written at its macros
a_slots_conserved     free, owned and returning slots add up to NUM_SLOTS
a_grant_wait          a waiting request is granted within 1 cycle while a slot is free (3
                      cycles when the request queue is held in RAM, simulation only)
a_return_bound        a released slot is back on the free list within NUM_SLOTS + 2 x
                      NUM_PORTS + 6 (14) cycles, however long or short other slots are held
a_load_data_requested a load data-valid strobe comes only while a load read that the soft
                      buffer took has not been answered
a_load_reads_bounded  at most SOFT_READ_LATENCY + 1 (9) load reads are taken and not yet
                      answered
===================== =======================================================================

The proof of a_return_bound assumes nothing about how long slots are held, so it covers slots that are granted and released in the same cycle. A released slot can be returned from the cycle after its release, or once its granted data words have been written. A word granted in the release cycle can wait in its port register behind a calibration read of its slot handshaken before the release and behind the other port, and then takes four more cycles to its macros. No load read of the slot can still wait then, because a slot is released only once every load read of it has been answered (m_load_end_answered and m_free_answered). The soft buffer holds a load behind calibration reads of any slot, so without these assumptions a queued load could read its slot any time after the release. Returnable slots are taken back one a cycle in round-robin order, so each waits behind every other slot at most once. The reference counts the granted data words of each slot that have not yet been written, from o_wr_grant and the write enables of the slices. Writes in the first cycle after a reset are not counted, because the slices leave reset a cycle after i_rst_n and can still write a word granted before the reset.

=================== ==========================================================================
assumption          statement
=================== ==========================================================================
m_free_owned        a free names an owned slot
m_load_end_owned    a load end names an owned slot
m_one_release       a free and a load end never name the same slot in one cycle
m_close_owned       a close names an owned slot
m_cal_read_owned    a calibration read handshake names an owned slot
m_load_read_owned   a load read handshake names an owned slot
m_load_end_answered a load end never names a slot of which a load read has been taken and
                    not yet answered by its data-valid strobe, or is taken in that cycle
m_free_answered     a free never names such a slot
=================== ==========================================================================

m_load_end_answered is a_load_end_answered of the mapper proof (section "Mapper load end"), stated for each slot at the allocator's release input, and m_free_answered is the same rule for the sequencer's frees. Both are stated at the ports of the sense path. The reference keeps the slots of the load reads that the soft buffer has taken and not yet answered, oldest first, and takes each data-valid strobe as the answer to the oldest, because the soft buffer answers loads in order. The helpers state that this list holds one entry for each load in the queue's head and skid entry and in each stage of the read path, that the last entries name the slots of the head and the skid entry, and that every load in the queue names an owned slot. a_load_data_requested is the rule that the mapper proof assumes of the soft buffer (m_load_data_requested).

Mapper load end
---------------

The proof top holds ks_mapper alone. The dispatcher's load commands, the soft buffer's read ready and data-valid strobe, calibration's table requests and the register bus are free inputs, and the soft data is held at zero, because no property reads it. The reference counts the load reads that the soft buffer has taken and not yet answered by its data-valid strobe, and keeps the slot of the load that runs from its command to its load end.

===================== =======================================================================
property              statement
===================== =======================================================================
a_load_end_answered   a load end comes only when every load read taken has been answered, and
                      with no read request in that cycle
a_load_end_slot       a load end ends a load that runs and names its slot
a_read_in_load        a read request comes only while a load runs and names its slot
a_load_one_at_a_time  a load command is taken only while no load runs, or in the cycle of the
                      load end
===================== =======================================================================

===================== =======================================================================
assumption            statement
===================== =======================================================================
m_load_data_requested a data-valid strobe comes only while a load read has been taken and not
                      yet answered
m_load_columns        a load command names a code of 2 to NB_MAX columns
===================== =======================================================================

The helpers state that the mapper's own count of outstanding reads equals the reference, that a load runs exactly while the mapper is not idle or shows its load end, and that every read taken is accounted once, as unanswered, in one of the two lane stages or as a column written. A load that is reading has read fewer columns than its code has, and a load that drains has read them all. With these the properties close by induction at depth 4. a_load_end_answered follows because the mapper ends a load one cycle after it writes the last of its columns, and each column written stands for one answered read.

The two proofs meet at the soft buffer's load read port. The mapper proof assumes of the soft buffer what the slot proof proves (a_load_data_requested), and the slot proof assumes of the mapper, for each slot, what the mapper proof proves (a_load_end_answered with a_read_in_load and a_load_end_slot). The mapper's properties in a cycle depend only on the strobes of earlier cycles, so the two proofs do not argue in a circle. The read port runs from the mapper to the sense path through ks_top as wires, and the sense path masks the data-valid strobe with its reset, an equal copy of the mapper's reset. No proof holds both units, so that link is checked in simulation only, by the mapper's property module in every top-level test, which sees the signals of the soft buffer's port apart from that mask.

The load end does not reach the allocator as a wire. ks_cal_hold registers it, so it arrives one cycle after the mapper's o_load_end, or two when calibration's release comes in the same cycle, or at calibration's release for the slot that calibration holds. In that time the mapper can take the next load and read its slot. m_load_end_answered then still holds only if that slot is another one, which follows from a slot being dispatched once between its grant and its release. That is not proved. The frees come from the sequencer, which frees a slot only for a pass it has not dispatched, and no proof covers that either. m_load_end_answered and m_free_answered have a simulator form, which tb_sense_path_props and tb_sense_path_small_props check against their testbench, but the slot property module is not bound into the top-level tests (known issues), so no assertion checks them in the block. The slot probe of the top-level tests checks that every load end reaches the allocator at the time given above (test plan, section "Load probes").

Sequencer
---------

The proof top holds ks_seq_engine alone with 2 tags, 2 slots and queues of 4, and the context RAM in flops. The die scheduler, the flash port, the slot allocator and the decode are replaced by the assumptions below, which let each of them answer any outstanding request once, in any order and after any delay. Every data input is free at full width.

The helpers count, for each job in flight, the requests and events it has in each place: an action leaving the engine, an output queue, the environment, a skid register, the slot-grant queue or a pipeline stage. They state that the job has exactly those that the state of its latest context calls for (one die wait, one sense or transfer per replica still open, one slot request, one decode or one completion), that each job state leaves its replicas only in the states it allows, with at least one open while the job waits on the flash port, that a job waiting in the input has nothing else, and that the pipeline stages hold the latest context of their tag. With these the properties close by induction at depth 4.

===================== ======================================================================
property              statement
===================== ======================================================================
a_pass_bound          a pass starts only for a job in flight that has started fewer passes
                      than its descriptor's pass count
a_one_completion      a completion leaves only for a job in flight, so each job has at most
                      one
a_completion_passes   the completion's pass count equals the passes started
a_completion_settled  a job completes with no request outstanding at the die scheduler, the
                      flash port, the slot allocator or the decode
a_request_once        a flash request leaves only for a job in flight with none outstanding,
                      on the replica of its lane
a_slot_request_once   a job has at most one slot request outstanding
a_dispatch_once       a job has at most one decode outstanding
===================== ======================================================================

===================== ======================================================================
assumption            statement
===================== ======================================================================
m_job_free            a job arrives only for a tag not in flight, with 1 to 8 passes
m_grant_expected      a die grant answers a waiting job
m_done_expected       a sense or transfer end answers an outstanding request
m_timeout_expected    a timeout answers an outstanding request
m_settle_once         an end and a timeout never arrive together for one request
m_slot_grant_expected a slot grant answers an outstanding slot request
m_result_expected     a pass result answers an outstanding decode
m_outputs_taken       the completion and slot request outputs are always taken
===================== ======================================================================

That every accepted job gets at least one completion is not proved as such. The helpers show that a job in flight always has a request, an event or its completion pending somewhere, so no job is left waiting on nothing, and a_completion_settled shows that a job never ends with work left behind. That each waiting step is taken in bounded time, given answers from the environment and the engine's round-robin pick, is checked only in simulation.

Results
-------

============== ========================================= ============================ ======
unit           properties                                kind                         result
============== ========================================= ============================ ======
tag table      a_acquire_free to a_job_once (8)          full proof by induction,     pass
                                                         depth 4
tag table      a_release_bound                           full proof by induction,     pass
                                                         depth 4
slot allocator a_grant_free to a_grant_wait,             full proof by induction,     pass
               a_load_data_requested and                 depth 4
               a_load_reads_bounded (12)
slot allocator a_return_bound                            full proof by induction,     pass
                                                         depth 8
mapper         a_load_end_answered to                    full proof by induction,     pass
               a_load_one_at_a_time (4)                  depth 4
sequencer      a_pass_bound to a_dispatch_once (7)       full proof by induction,     pass
                                                         depth 4
============== ========================================= ============================ ======

The last run of ``make formal JOBS=2`` passed in 3 min 21 s (5 min 50 s of processor time) on 8 cores shared with other jobs (load average about 40). Each task ended this long after its folder started:

=========== ======== ======== ========
folder      prove    progress cover
=========== ======== ======== ========
mapper      5 s               6 s
tag         7 s      13 s     26 s
slot        44 s     139 s    193 s
seq         93 s              151 s
=========== ======== ======== ========

A run before the mapper proof was added passed in 7 min 24 s at a load average of about 56, with the tag, slot and sequencer folders done 108 s, 442 s and 426 s after their start. Two earlier runs at load averages of about 50 and 65 failed, with the slot and sequencer folders past their limit while the tag folder passed (the first with the slot progress task at depth 10). No run on an idle machine has been made since the slot allocator's return order changed.

The slot folder was run again alone (``make formal-slot JOBS=2``) after the soft buffer was rebuilt from slot slices with registered ports. It passed all three tasks in about 8.5 minutes at a load average of about 20 (prove 1.5 min, progress 6.8 min, cover 8.4 min after the start). A first run at a load average of about 70 proved the properties and failed the progress task by an induction counterexample of a_return_bound at the old bound of NUM_SLOTS + 2, and a second run at the same load passed the prove task and ran the two others past their limit. The sequencer and tag folders were not run again, since nothing they read changed.

ks_cal_hold now registers the load ends and calibration's release on their way to the allocator, so every release reaches it a cycle later. The proof takes load ends as free inputs, so it covers that timing unchanged, and ``make formal-slot JOBS=2`` passed all three tasks again after the change, in less than 3.5 minutes.

The soft buffer's shared write channel changed what the slot proof top wires together: the allocator registers its write check against the table of the next cycle, and the soft buffer answers from registers. The helpers now tie the channel register and the slices' write registers to the granted words, and a_grant_checked was added. ``make formal-slot JOBS=2`` passed all three tasks on that RTL, with the soft buffer's busy output from a register (prove 101 s, progress 283 s, cover 221 s after the start, on a machine shared with other work).

The soft buffer's port registers and group copies changed the slot proof again. The reference now counts the granted data words of each slot not yet written instead of assuming a fixed delay from grant to bank, a_landed_granted and the two read assumptions were added, and a_return_bound was raised to the bound above. The helpers tie that count and o_write_busy to the port registers, the channel register, the group copies and the slices, keep the slot of a port register within NUM_SLOTS, let a calibration read register hold a released slot only in the cycle after its release, and let a port register hold a data word of a released slot for at most 2 x NUM_PORTS cycles. ``make formal-slot JOBS=3`` passed all three tasks on that RTL at a load average of about 45 (prove 201 s, progress 218 s, cover 207 s after the start). An earlier run without the last three helpers proved the properties and failed the progress task by an induction counterexample that started from a calibration read of a released slot, and a run at a load average of about 80 ran all three tasks past their limit.

The soft buffer's single read port changed the slot proof once more. A load now waits behind calibration reads of any slot, and the prove task failed by an induction counterexample that started from two queued loads of a released slot and held a word of that slot in its port register past the helper's bound. The proof top then gained m_release_unread and the helper on the slots of queued loads. ``make formal-slot JOBS=3`` passed all three tasks on that RTL at a load average of about 50 (prove 321 s, progress 476 s, cover 389 s). A run before it at a load average of about 90 passed the prove task and ran the progress and cover tasks past their limit.

The slot proof's release assumption was then restated at the sense path's ports, as m_load_end_answered and m_free_answered, and the mapper proof was added to prove the load end half of it. ``make formal-slot JOBS=2`` passed all three slot tasks with the new assumptions, helpers and properties in 2 min 52 s (3 min 12 s of processor time) at a load average of about 36, where the folder as it stood before, run the same way at about the same load, took 3 min 58 s (3 min 6 s of processor time). ``make formal-mapper`` takes about 10 s.

Every cover of the four proof tops is reached (tag table by cycle 8, slot allocator by cycle 11, mapper by cycle 7, sequencer by cycle 13), so the assumptions leave the behavior above reachable. The mapper's covers include a load end in the cycle that takes the next load. The five simulation tests pass under the simulator and under Verilator with every concurrent assertion and assumption enabled. tb_mapper_props, tb_sense_path_props and tb_sense_path_small_props were run under both after this change.

Planted faults
--------------

Each property but a_load_data_requested and a_load_reads_bounded of the slot proof, which were not run on a planted fault, was seen to fail on one. A fault was applied to a copy of the RTL outside the source tree and the proof run once as a bounded check from reset, with the helpers turned into covers so that the reported failure is a real trace from reset. The sequencer's a_one_completion run had the other properties turned into covers, because a_completion_passes fails on the same trace. The sequencer runs went to a depth of 22 (30 for a_slot_request_once, whose duplicate request leaves at cycle 22). A bounded run to 45 cycles did not finish in its 600 s, so the a_dispatch_once fault was seen to stop the induction from closing (the helper h_tokens fails first) and to fail the property in the simulator on tb_seq with the property module bound in. The two a_return_bound faults were run on the round-robin allocator with the first-beat, write, close and read inputs held idle, which the return order does not need, so that the bounded check stays short. The mapper runs went to a depth of 24.

==================== ================== =================================================================
property             file               fault
==================== ================== =================================================================
a_acquire_free       ks_front_check.sv  busy check removed from the reject causes
a_release_busy       ks_front_post.sv   release signalled for every posted entry, rejections included
a_release_completed  ks_front_post.sv   release also signalled when some rejections are posted
a_release_binding    ks_tag_table.sv    release code read at the lookup index
a_busy_count         ks_tag_table.sv    count raised on an acquire even with a release in the same cycle
a_table_state        ks_tag_table.sv    release ignored in a cycle with an acquire
a_lookup             ks_tag_table.sv    lookup answers free in any cycle with a release
a_job_once           ks_front_check.sv  descriptors with a misaligned destination also sent as jobs
a_release_bound      ks_front_post.sv   no queue entry posted while a rejection waits
a_grant_free         ks_slot_alloc.sv   the neighbor of the returned slot put on the free list
a_grant_order        ks_slot_alloc.sv   grant tag taken from the incoming request
a_grant_generation   ks_slot_alloc.sv   generation not incremented at allocation
a_start_owner        ks_slot_alloc.sv   generation compare removed from the first-beat check
a_write_holder       ks_slot_alloc.sv   port compare removed from the write check
a_return_released    ks_slot_alloc.sv   return no longer waits for writes in flight
a_slots_conserved    ks_slot_alloc.sv   free count not lowered for allocations at list position 0
a_grant_wait         ks_slot_alloc.sv   allocation only with two or more free slots
a_return_bound       ks_slot_alloc.sv   lowest-numbered returnable slot taken back first (return pick
                                        never advanced), fails at step 13 with slot 3 held back
a_return_bound       ks_slot_alloc.sv   no return in a cycle with an allocation, fails at step 12
a_load_end_answered  ks_mapper.sv       load end raised at the take of the last read, fails at step 4
a_load_end_answered  ks_mapper.sv       load end one column write early, fails at step 6
a_load_end_slot      ks_mapper.sv       load end names the slot of the command at the input, fails at
                                        step 7
a_read_in_load       ks_mapper.sv       reads name the slot of the command at the input, fails at step 2
a_load_one_at_a_time ks_mapper.sv       a load taken while the last one drains, fails at step 4
a_pass_bound         ks_seq_engine.sv   another pass allowed after the last
a_one_completion     ks_seq_engine.sv   completion tag with its low bit flipped
a_completion_passes  ks_seq_engine.sv   completion pass count one too high
a_completion_settled ks_seq_engine.sv   a pass ends when either die is blocked
a_request_once       ks_seq_engine.sv   both sense requests sent on replica A
a_slot_request_once  ks_seq_engine.sv   slot requested as soon as one replica is sensed
a_dispatch_once      ks_seq_engine.sv   classification on every transfer end
==================== ================== =================================================================
