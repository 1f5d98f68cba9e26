Recovery sequencer and flash port
=================================

ks_seq runs the recovery passes of every job in flight. It contains four blocks, all in one clock domain:

=============== ============================================================================
module          role
=============== ============================================================================
ks_seq_engine   event queues, arbitration and the read-modify-write pipeline on the job contexts
ks_seq_dies     die ownership, the circulating wait ring and the reservation of the oldest pass
ks_flash_port   request queues, sequence counts, credits, response matching, age counters, die blocks
ks_seq_regs     register region 0x3, the recipe table and the die-class map
=============== ============================================================================

The ports are those of the table "Sequencer and flash port (ks_seq)" in the section "Unit boundaries". The unit adds no port. The private types are in ks_seq_pkg.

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
prepare the event applied to the replica states and flags, classification arithmetic, die classes, budget clamp
decide  next job state, the actions of the event
write   context RAM write, pushes to the output queues, slot close and miscorrection pulses
======= ==================================================================================

The slot free pulse follows the write stage by one cycle, so a pass that closes a transfer and frees its slot in one event gives the close first.

The job contexts sit in one ks_ram_1r1w word per tag. A word holds the job state, the pass index and pass count, the descriptor fields (code, version, both locators, recipe, iteration field, destination), per replica a state, syndrome weight and zero count, the slot and generation of the pass, the sticky flags, the excluded replicas of the last classified pass and the iterations of the last decode. An accepted descriptor overwrites the whole word.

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

The recipe table is a ks_ram_1r1w of 16 recipes by 8 passes. A bit per entry records whether it was written since reset, and an entry never written reads as zero. The engine reads the table in its read stage, and a register read of RECIPE_DATA waits for a cycle in which the engine does not. The die-class map is 128 registers of 5 bits. BLOCKED_DIES is a registered population count of the blocked dies and lags them by two cycles.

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
========================= ============== ================================================================================

The status rules of the sections "Replica classification" and "Pass result and status" are asserted at the top level rather than in the unit: the testbench binds a checker into ks_seq_engine that holds every completion decided in the last stage of the event pipeline to the pass result or classification behind it, and checkers into ks_writeback and ks_dec_write that hold each pass result to its CRC and its stop (test plan, section "Completion checkers").

Verification
------------

tb_seq drives ks_seq with NUM_TAGS 32, NUM_SLOTS 4, FLASH_CREDITS 32 and a TIMEOUT of 2,000 cycles. It contains a flash controller model with random response delays and order, a slot allocator, a dispatcher and writeback stub and a register driver. Each job has a plan that gives, pass by pass, the outcome of each replica and of the decode. A model written from the sections "Replica classification", "Pass result and status" and "Iteration budget" turns the plan into the expected slot requests, dispatches, slot closes and frees and the completion, and every one of them is checked. The flash model also checks the locator, offsets and transfer id of every request, that the sequence count of a tag rises by one per request across jobs, that no request is issued without a credit, that no die carries a request while another pass holds it, and that no die is sensed within five timeouts of an expired request unless DIE_UNBLOCK was written.

============================ ==========================================================================================
test                         content
============================ ==========================================================================================
registers                    reset values, recipe table and die-class map through RECIPE_SELECT and RECIPE_DATA, read-only and undefined addresses
single job                   one job through pass 0, every request and handshake checked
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
============================ ==========================================================================================

The test runs with a random start state of ks_seq under the simulator and under Verilator. A further 18 one-line faults in the control logic were each caught by the test (classification thresholds, sequence increment, reservation, first flag, ring insertion, expiry and unblock ages, pending check, forwarding, interlock, credit check, release on failure and on a packet end, pass bound). Line coverage of the unit under Verilator misses only two unreachable case defaults.

Synthesis of the large build (make synth-unit UNIT=ks_seq, slow corner) gives 91,900 cells, of them 24,700 registers and 13 macros, an area of 17,020 um² and the 1.667 ns clock met by the layout estimate. Most registers are the queues that are NUM_TAGS deep and small enough to stay in flops.

Open points
-----------

The completion flag CALIBRATED is copied from the calibrated bit of each pass result, so it is set exactly when calibration counted the frame of the job's last decode, also when that job then completes with HOST_ERROR. When both replicas are erased the job completes with ERASED_A and ERASED_B set and no replica excluded, which is the reading of the reference model.
