Recovery sequencer and flash port
=================================

ks_seq runs the recovery passes of every job in flight. It contains four blocks, all in one clock domain:

=============== ============================================================================
module          role
=============== ============================================================================
ks_seq_engine   event queues, arbitration and the read-modify-write pipeline on the job contexts
ks_seq_dies     die ownership, the circulating wait ring and the reservation of the oldest pass
ks_flash_port   request queues, sequence counts, credits, response matching, age counters, die blocks
ks_seq_regs     register region 0x3, the recipe table, the die-class map and the mirror of the tracked offsets
=============== ============================================================================

The ports are those of the table "Sequencer and flash port (ks_seq)" in the section "Unit boundaries", with the two ports of read-threshold tracking below. The private types are in ks_seq_pkg.

Event engine
------------

Every change of a job's state is an event carrying its tag. There are six sources:

======= ============================= =========================================================
source  queue                         raised by
======= ============================= =========================================================
job     none (i_job valid/ready)      the front end, one accepted descriptor
dies    ks_seq_dies grant queue       the wait ring, when a pass gets its dies
flash   ks_flash_port done queue      a matched sense response, transfer failure or packet end
timeout ks_flash_port timeout queue   an expired request
slot    slot grant queue              the allocator's grant pulse
result  none (i_result valid/ready)   the writeback
======= ============================= =========================================================

Each source passes a two-entry skid register before the arbiter, so the choice of the arbiter reaches no queue and no ready output. A round-robin arbiter takes one eligible event a cycle. An event is eligible unless an earlier event of the same tag is in the read or prepare stage, so events of one tag are at least three cycles apart and events of different tags flow every cycle.

The pipeline has five stages:

======= ==================================================================================
stage   work
======= ==================================================================================
select  arbitration, pop, context RAM read by tag
read    context from the RAM or forwarded from the two latest writes, and the recipe table read
prepare the event applied to the replica states and flags, classification arithmetic, die classes
decide  next job state, the actions of the event
write   context RAM write, pushes to the output queues, slot close and miscorrection pulses
======= ==================================================================================

The slot free pulse follows the write stage by one cycle, so a pass that closes a transfer and frees its slot in one event gives the close first.

The job contexts sit in one ks_ram_1r1w word per tag. A word holds the job state, the pass index and pass count, the descriptor fields (code, version, both locators, recipe, iteration field, destination), per replica a state, syndrome weight and zero count, the slot and generation of the pass, the sticky flags, the excluded replicas of the last classified pass, the iterations of the last decode and the sense record of each replica. An accepted descriptor overwrites the whole word.

========== ===============================================================
job state  waits for
========== ===============================================================
WAIT_DIES  the die grant of the pass
SENSE      both senses to settle (response, failure or expiry)
WAIT_SLOT  the slot grant
TRANSFER   both transfers to settle (packet end, failure or expiry)
DECODE     the pass result from the writeback
IDLE       nothing, the job has completed
========== ===============================================================

A replica moves through IDLE, SENSING, SENSED, TRANSFERRING and DELIVERED, or to FAILED from any of them. A blocked die makes the replica FAILED when the dies are granted. Classification runs in the event that settles the last transfer, with the thresholds of that cycle. A pass that fails starts the next one while the pass index stays below the descriptor's pass count, and otherwise completes the job.

Die ownership
-------------

ks_seq_dies holds an owned bit per die. A die is owned from the grant of a pass until its sense fails, its transfer ends or fails, or its request expires. A pass enters the wait ring when it starts and leaves it when both of its dies are free and not blocked, and then owns both at once. A die that is blocked when the pass is looked at marks that replica blocked for the pass, and the pass waits only for the other die.

The ring is a FIFO that circulates through one evaluation register, one entry a cycle. It keeps the passes in arrival order from the entry that carries the first flag, which is the oldest waiting pass. That pass reserves the dies it still needs, and no other pass may take a reserved die. When the oldest pass leaves, the ring head inherits the flag in the same cycle. The place of the flagged entry in the ring is kept in a counter, so whether the ring head carries the flag is known from flops rather than through the read mux of the ring. Arrivals wait in their own FIFO and join the ring only when the flagged entry is next to circulate, which puts them behind the newest entry. An arrival can therefore wait up to one turn of the ring (NUM_TAGS cycles). Only one pass reserves at a time, so a waiting pass holds nothing, and the oldest pass is never overtaken on a die it needs.

Flash request port
------------------

The engine pushes requests into two queues, one per replica, each NUM_TAGS deep. A request leaves the queues only while a credit is held, alternating between the replicas, at most one every two cycles. The issue stage reads the sequence count of the tag from a ks_ram_1r1w, forms the request id and writes the count back incremented. A tag whose count was never written since reset starts at zero. The request table (one ks_ram_1r1w word per tag and replica) records kind, sequence count, die, slot and generation, and an outstanding bit per entry is set when the request is taken by the controller.

Responses and packet ends share one lookup pipeline of two stages, which takes one of them a cycle. When both wait they are taken in turn. A turn flag is set when a response is taken and cleared when a packet end is taken, and while it is set a waiting packet end goes first and o_fresp_ready is low. o_fresp_ready is therefore never low in two cycles in a row, a packet end waits at most one cycle at the lookup, and o_fresp_ready depends only on the turn flag and the registered valid of the report queue, so the response port has no combinational path to it. Every response takes the lookup, an unknown tag included, so that every dropped response is counted in the second stage and two in a row give two counts. A response matches when its entry is outstanding, its kind and sequence count agree, its die has no expiry waiting to be served, and it is either a sense response or a transfer failure. A packet end matches an outstanding transfer with the same slot and generation. Anything else is dropped, and a dropped response is counted in LATE_RESPONSES. A transfer answered OK matches nothing.

Each die has a five-bit age counter, which is enough because a die carries at most one outstanding request. The counter is cleared when the request is taken by the controller, and it advances on a common tick whose period is TIMEOUT / 4 rounded up, so four ticks never span less than TIMEOUT. The tick counter counts up to the period and starts again at zero. The TIMEOUT setting is registered twice on its way to the period, and a change of the setting clears the counter in the cycle the new period arrives, so the first tick after a write comes one new period later and requests already outstanding age at the new rate. A write of the value already held does not restart the tick. When an age reaches 5 the request expires, unless it completes in the same cycle. The die becomes blocked, its ownership ends and an expiry is marked pending. Pending expiries are served one every two cycles, lowest die first, into the timeout queue, which also clears the outstanding bit of the request. The age of a blocked die keeps counting, and the block ends once it reaches 21 and the expiry has been served. This puts the end of the block between 5 and 5.25 TIMEOUT after the issue.

A DIE_UNBLOCK write is acknowledged once the die has no expiry pending, and ends a block at that point. A write for a die that is not blocked changes nothing.

Registers
---------

The recipe table is a ks_ram_1r1w of 16 recipes by 8 passes, 25 bits an entry (the three offsets and the RELATIVE bit of RECIPE_DATA). A bit per entry records whether it was written since reset, and an entry never written reads as zero. The engine reads the table in its read stage, and a register read of RECIPE_DATA waits for a cycle in which the engine does not. The die-class map is 128 registers of 5 bits. BLOCKED_DIES is a registered population count of the blocked dies and lags them by two cycles.

Read-threshold tracking
-----------------------

The sequencer adds calibration's tracked offset T of the replica's die class to the offsets of a sense. It keeps a mirror of calibration's table beside the die-class map in ks_seq_regs: 32 signed 8-bit offsets and the tracking enable, all reset to 0. Calibration sends every change of its table or enable as a one-cycle pulse, and the sequencer always takes it.

=============== ====== ================ ==========================================================
port            dir    type             meaning
=============== ====== ================ ==========================================================
i_track_valid   in     logic            one change this cycle
i_track_change  in     track_change_t   enable bit (1: value[0] is the new enable, 0: offset change), class_id, value
=============== ====== ================ ==========================================================

The pulse is registered once at the port of ks_seq and written into the mirror at the next edge, so a pulse that is high in cycle u is in the mirror from cycle u + 2. Calibration raises the pulse in the first cycle of its new table value, and the mirror therefore holds every value exactly 2 cycles after calibration's table. ks_top connects the two units directly, with no register between them.

Sense offsets
~~~~~~~~~~~~~

A sense of replica r takes its class c from the die-class map in the prepare stage of the pass's die-grant event, the same lookup that gives the class of release 1.0. T is the mirror of T[c] and E the mirror of the enable in that cycle. Each offset plane is formed as follows.

=============== ============================ ==========================================
E               entry                        offset of each plane
=============== ============================ ==========================================
0               pass 0                       0
0               pass p >= 1                  entry p's own offset, RELATIVE ignored
1               pass 0                       T
1               pass p >= 1, RELATIVE set    entry plane + T, clamped to -128..127
1               pass p >= 1, RELATIVE clear  entry p's own offset
=============== ============================ ==========================================

With E at 0 every sense therefore carries release 1.0's offsets, whatever T holds. An entry that was never written reads as zero offsets with RELATIVE clear.

The look-up and the add are split over two existing stages so that the issue keeps its length. The prepare stage indexes the mirror with the two classes it already looks up and registers T for each replica with E, the recipe entry and a pass-0 flag. The decide stage forms the three saturating sums per replica and the sense command. No cycle is added to the issue. A probe of the single-job test on the release's RTL saw the same cycles as the ones below.

The die grant of a pass (the pass start event) enters the engine's skid register in cycle g. When the arbiter picks it in the next cycle, as it does with no other event waiting, the prepare stage is in cycle g + 3, the sense command leaves the engine in cycle g + 5, and o_freq_valid rises in cycle g + 8 at the earliest, with the flash port idle and a credit held. Each cycle in which the arbiter serves another event first delays all three by one. For pass 0 of a job accepted in cycle a on an idle sequencer, g is a + 8 and o_freq_valid rises in cycle a + 16.

A sense takes the mirror as it holds in the prepare stage of its pass. A pulse that is high in cycle u is therefore seen by a pass whose prepare stage is in cycle u + 2 or later, and not by one whose prepare stage is in cycle u + 1 or earlier, when the mirror is being written. With the arbiter picking the grant at once, a pulse in cycle g + 1 or earlier is seen and one in cycle g + 2 or later is not. For pass 0 of a job accepted in cycle a on an idle sequencer, a pulse up to cycle a + 9 is seen and a pulse from cycle a + 10 on is not. A sense waits in the flash port queues after the prepare stage, so under load it can leave long after the mirror has changed. The sense record below gives calibration the offset that was actually sent.

Sense record
~~~~~~~~~~~~

The decide stage of the die-grant event also writes a sense record per replica into the job context (9 bits each): the hard-plane offset of its sense, and a level bit that is set when all three planes carry the same offset. A blocked replica's record is written as well but never used, because its weight is 0. At classification the records of the pass are copied into record_a and record_b of decode_job_t, after class_b. Calibration takes them from the dispatch port. The dispatcher queue and its buffer registers hold decode_job_t whole, so they carry the records unchanged, and the writeback does not use them. With the 18 bits of the records, ``make synth-unit UNIT=ks_dispatcher`` gives 11,468 cells and a setup slack of 20 ps.

Synthesis of ks_seq with these changes (``make synth-unit UNIT=ks_seq``) gives 95,265 cells, 25,536 registers, 13 macros and a setup slack of 13 ps by the layout estimate. The latest path is still in the flash port (serve_valid_r to pick_r), against 9 ps for the release's RTL in the implementation document.

Queues
------

Every queue is sized so that it cannot fill, and each carries an assertion that it never does.

================ ============== ========================= ===================================================
queue            module         depth                     bound
================ ============== ========================= ===================================================
requests A, B    ks_flash_port  NUM_TAGS each             one request per tag and replica is queued or outstanding
done             ks_flash_port  2 x NUM_TAGS              one per outstanding request
timeout          ks_flash_port  2 x NUM_TAGS              one per tag and replica until the engine takes it
arrivals, ring   ks_seq_dies    NUM_TAGS each             one waiting pass per tag
die grants       ks_seq_dies    NUM_TAGS                  one per waiting pass
slot grants      ks_seq_engine  NUM_SLOTS                 each pending grant holds a distinct slot
dispatch         ks_seq_engine  NUM_SLOTS                 each dispatched pass holds a distinct slot
slot requests    ks_seq_engine  4                         the allocator accepts every cycle (asserted)
completions      ks_seq_engine  4                         the front end accepts every cycle (asserted)
================ ============== ========================= ===================================================

The dispatcher may hold o_dispatch as long as it likes. The slot request and completion consumers must be ready whenever those outputs are valid.

Assertions
----------

Besides the handshake, FIFO and reset checks of each block, the unit asserts these invariants:

========================= ============== ================================================================================
assertion                 module         property
========================= ============== ================================================================================
a_pass_bound              ks_seq_engine  a live job's pass index stays below its pass count, which is at most 8
a_completion_passes       ks_seq_engine  a completion never reports more passes than the descriptor allows
a_accept_free_tag         ks_seq_engine  a job is accepted only for a tag with no job in flight
a_one_completion          ks_seq_engine  a completion is given only for a tag in flight, which then leaves
a_event_of_live_job       ks_seq_engine  every event other than an accept belongs to a job in flight
a_event_state             ks_seq_engine  every event arrives in the job state that expects it
a_settle_once             ks_seq_engine  a response, packet end or expiry settles a replica that is still pending
a_one_request_per_die     ks_flash_port  a request is issued only to a die with no outstanding request and no block
a_one_request_per_replica ks_flash_port  a tag and replica never have two requests outstanding
a_credit_held             ks_flash_port  a request leaves the queues only with a credit
a_report_wait             ks_flash_port  a packet end that is not taken when offered is taken in the next cycle
a_fresp_ready_gap         ks_flash_port  o_fresp_ready is never low in two cycles in a row
a_request_die_owned       ks_seq         a request on the flash port is for a die owned by a pass
a_owned_not_blocked       ks_seq         no die is both owned and blocked
a_grant_free              ks_seq_dies    dies are granted only while free and not blocked
a_first_unique            ks_seq_dies    at most one waiting pass carries the first flag
a_sense_rule              ks_seq_engine  each issued sense's offsets equal the offset rule, restated in integers, from the registered inputs
a_sense_release_1_0       ks_seq_engine  with tracking disabled, a sense carries release 1.0's offsets
a_sense_leaves            ks_seq_engine  the sense leaves the engine in the next cycle with those offsets, and the context holds its record
a_record_level            ks_seq_engine  the level bit is set exactly when the three planes agree
a_dispatch_record         ks_seq_engine  a dispatch carries the records of the job context
a_mirror_offset           ks_seq_regs    an offset change is in the mirror after one edge
a_mirror_enable           ks_seq_regs    an enable change is in the mirror after one edge
a_mirror_enable_held      ks_seq_regs    the enable changes only on an enable change
========================= ============== ================================================================================

Cover points mark, for each replica, pass 0 with tracking enabled and T nonzero, a relative sum that saturates at +127 and at -128, an absolute entry with tracking enabled and T nonzero, and tracking disabled with T nonzero (ks_seq_engine), and a mirror change in the cycle of a pass's prepare stage (ks_seq).

The status rules of the sections "Replica classification" and "Pass result and status" are asserted at the top level rather than in the unit: the testbench binds a checker into ks_seq_engine that holds every completion decided in the last stage of the event pipeline to the pass result or classification behind it, and checkers into ks_writeback and ks_dec_write that hold each pass result to its CRC and its stop (test plan, section "Completion checkers").

Verification
------------

tb_seq drives ks_seq with NUM_TAGS 32, NUM_SLOTS 4, FLASH_CREDITS 32 and a TIMEOUT of 2,000 cycles. It contains a flash controller model with random response delays and order, a slot allocator, a dispatcher and writeback stub and a register driver. Each job has a plan that gives, pass by pass, the outcome of each replica and of the decode. A model written from the sections "Replica classification" and "Pass result and status" turns the plan into the expected slot requests, dispatches, slot closes and frees and the completion, and every one of them is checked. The flash model also checks the locator, offsets and transfer id of every request, that the sequence count of a tag rises by one per request across jobs, that no request is issued without a credit, that no die carries a request while another pass holds it, and that no die is sensed within five timeouts of an expired request unless DIE_UNBLOCK was written.

============================ ==========================================================================================
test                         content
============================ ==========================================================================================
registers                    reset values, recipe table with its RELATIVE bit and die-class map through RECIPE_SELECT and RECIPE_DATA, read-only and undefined addresses
single job                   one job through pass 0, every request and handshake checked
job budget                   budgets of 1, 40 and 63 over two passes, each dispatched unchanged on both
classification               both erased, one erased, erased threshold and garbage threshold at their limits, garbage lone replica, misdirected second replica, each weight step, short and long packets, failed transfers, host error, miscorrection, erased plus sense or transfer timeout
pass bound                   jobs of 1 to 8 passes that fail every pass, with each pass's recipe offsets, and one corrected in its last pass
timeouts                     sense expiry and block for five timeouts, a pass on the blocked die, the end of the block, transfer expiry with slot close, DIE_UNBLOCK, a TIMEOUT write in mid-period with one sense outstanding across it and one issued after it
late response                a response of a tag's previous job arrives after the tag is reused, and one with an unknown tag
expiry race                  32 requests expire together and their responses arrive while the expiries are served, then a pass with both dies blocked
dead die                     one die never answers under load, and jobs on other dies finish well inside one timeout
die contention               six passes on one die get it in arrival order, interleaved contenders never overtake the oldest, 24 passes share one die with four slots
credits                      credits held back until all 32 are out, then returned
response flood               24 random jobs with responses offered in every cycle, alternately of an unknown tag and of a tag with no request outstanding, each packet end taken within one cycle of its offer and LATE_RESPONSES exact
random                       500 jobs in three runs on fixed seeds with random outcomes, delays and backpressure, one of them on three channels for heavy die contention
reset                        reset with 40 jobs in flight, then a job, a response and a register read in the first cycle after reset
mirror lag                   offset and enable changes, the mirror unchanged one cycle after the pulse and changed after two
issue window                 a change pulse from 2 cycles before to 12 cycles after a job's accept, for an offset change and for disabling, with the pass-0 sense at the new value exactly up to accept + 9 and leaving 16 cycles after the accept
tracked offsets              relative entries that saturate at +127 and -128 and an absolute entry, on three classes with tracking enabled
tracking in random runs      the first and last random runs with tracking enabled and random T (0, +127 and -128 among them), the second with tracking disabled and T nonzero, and in the last one change pulses of offsets and of the enable at random times while jobs run
============================ ==========================================================================================

The flash model computes the offsets of every sense from the offset rule, the recipe table and its own history of the mirror, and checks the sense record of every replica sensed in a dispatched pass. The prepare stage of a pass is not visible at the ports, so a sense may take any mirror contents held from the last sense of the pass before (or the job's accept) until 5 cycles before it leaves. Where the mirror did not change in that window, which holds in every run but the last random one, exactly one value is allowed.

The deliberate test bugs below were each applied to a copy of the RTL and run under the simulator with the assertions dropped, and the test failed on every one. Every cover point of tracking was reached in a run of the test under the simulator.

=============================================================== ==========================================
deliberate test bug                                             first failing check
=============================================================== ==========================================
relative sum wraps above +127 instead of saturating             sense offsets, tracked offsets test
replica B's tracked offset taken from replica A's class          sense offsets, random runs
tracking enable ignored for relative entries                    sense offsets
change pulse taken into the mirror without the port register    mirror lag
level bit from the hard and first strobe planes only            dispatched sense record
record_b of the dispatch taken from replica A                   dispatched sense record
=============================================================== ==========================================

The test runs with a random start state of ks_seq under the simulator and under Verilator. A further 18 one-line faults in the control logic were each caught by the test (classification thresholds, sequence increment, reservation, first flag, ring insertion, expiry and unblock ages, pending check, forwarding, interlock, credit check, release on failure and on a packet end, pass bound). Line coverage of the unit under Verilator misses only two unreachable case defaults.

Synthesis of the large build (make synth-unit UNIT=ks_seq, slow corner) gives 95,265 cells, of them 25,536 registers and 13 macros, an area of 17,501 um² and the 1.667 ns clock met by the layout estimate. Most registers are the queues that are NUM_TAGS deep and small enough to stay in flops.

Open points
-----------

The completion flag CALIBRATED is copied from the calibrated bit of each pass result, so it is set exactly when calibration counted the frame of the job's last decode, also when that job then completes with HOST_ERROR. When both replicas are erased the job completes with ERASED_A and ERASED_B set and no replica excluded, which is the reading of the reference model.
