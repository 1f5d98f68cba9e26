Writeback
=========

The writeback (ks_writeback, ``rtl/wb``) takes the done buffers of all cores, checks the CRC-32C of each decoded word, writes the data of a corrected decode to the host through write client 1 of the host master, reports the pass result to the sequencer and releases the buffer. The CRC rules and the byte order are those of the sections "Data bytes" and "CRC-32C" of the design document.

Done queue
----------

Done handshakes enter a queue of 2 x NUM_CORES entries (core, buffer, converged, iterations). When several cores offer a done in the same cycle, a round-robin arbiter takes one a cycle. A queued entry is a buffer that has not been released, so the queue never fills and a done is taken in the cycle it is offered unless another core wins the arbiter. Buffers are served in the order of their done handshakes, and their pass results leave in the same order.

Read engine
-----------

One engine reads the information columns of one buffer at a time, first for the CRC and then, for a decode that converged with a matching CRC, again for the data. The CRC pass is made for every decode, so crc_ok is meaningful in every result.

============== =======================================================================
state          action
============== =======================================================================
READ_IDLE      takes the next done entry while the result queue has room
READ_SETUP     registers tag, code, version and destination from i_buffer_job
READ_PREPARE   registers Kb = Nb - Mb and Z, and starts the CRC
READ_CRC       one column read a cycle, columns 0 to Kb - 1
READ_CRC_WAIT  waits for the verdict, then queues the result record, and either releases the buffer or goes on
READ_DMA_WAIT  waits until the address side has finished the previous data job
READ_DMA       one column read a cycle while the beat buffer has room
READ_DRAIN     waits for the last column, then releases the buffer
============== =======================================================================

Column reads go out registered on o_unload_valid of the core being served, and every returned column is registered once before use. With Z of 128, two columns form one 256-bit beat, the even column in the low half. The release pulse follows the return of the last column read from the buffer, so a released buffer is never read again.

CRC
---

The check runs over all K / 8 data bytes, including the stored CRC. With the initial value 0xFFFFFFFF and no final XOR applied, the register after a word that ends in its own correct CRC (least significant byte first) is 0xB798B438, and it is never that value otherwise, so a comparison with this constant replaces the computation and comparison of the CRC of the first K / 8 - 4 bytes. Every beat is then a full 256 bits.

When Z is 128 and Kb is odd the bytes do not fill the last beat. The CRC pass then starts with a half beat of zeros in the low half of the first beat, from the register value 0xEEE3DDCD, which those 128 zero bits turn into 0xFFFFFFFF. Both constants are computed in ks_wb_pkg from the polynomial.

The CRC unit (ks_wb_crc) has two stages. The first splits the beat into four 64-bit groups and registers, for each group and each of the 32 register bits, the XOR tree of the data bits that reach it. The second XORs the four groups into the register update, whose own part is at most 32 inputs wide. The verdict is valid three cycles after the last column returns, and the release pulse follows one cycle later.

Data
----

The data pass writes K / 8 bytes from the destination upwards. ks_wb_dma holds three queues.

=================== ======= ================================================================
queue               entries contents
=================== ======= ================================================================
beats               16      256-bit data beats in address order
bursts              4       beat count of each issued burst and whether its last beat is a half
response records    16      one per issued burst, marking the last burst of a job
=================== ======= ================================================================

A column is read only while the beats already queued plus the columns read and not yet in a beat stay below 16. With Z of 128 each column counts as a beat, which is conservative. The address side splits the job into bursts of at most 16 beats that end at every 4 KiB boundary, computing the page offset with a 12-bit add and the next page number in two halves over two cycles, so the first address of a job waits two cycles for it. The data side sends the beats of each burst with WLAST on its last beat, and with Z of 128 and an odd Kb the last beat of the job has only its low 16 strobes set. A new data job can start as soon as the address side has issued the last burst of the previous one.

With the host always ready, tb_writeback measured 270 cycles from the first column read of a corrected default-code word to its release, and 135 cycles for a word that is only checked. A core finishes a word about every 5,200 cycles, so four cores keep the writeback busy for about a fifth of the time.

Write responses return in order. SLVERR and DECERR mark the job as a host error, while OKAY and EXOKAY do not. The job ends with the response of its last burst.

Results
-------

A result record (tag, converged, crc_ok, iterations, data flag, calibrated) is queued when the verdict is known. The queue holds four records, and the engine takes no new done entry while it is full. A record without data leaves at once. A record with data waits for the end of its job on the response side and then carries host_error. o_result stays stable until i_result_ready.

Calibration sees the CRC pass through the o_cal ports: the start pulse with the tag and slot of the buffer's job and Z, every returned column of the pass with its index, and the verdict in the cycle the record is queued. The record's calibrated bit is set when i_cal_claimed is high in that cycle and the decode is corrected. The data pass is not shown, so calibration adds no read of its own to the cores.

Verification
------------

tb_writeback drives four core models with two buffers each. They finish decodes at random times, or together on a common cycle grid, and answer column reads in order with a random latency and random data in the unused upper lanes when Z is 128. The decoded words are random, with the CRC from the C reference model over DPI, and a quarter of them have one bit flipped. Eight code shapes are used, among them Z of 128 with an odd Kb of 1, 33 and 157, and Kb of 158. Destinations sit just below, at and away from 4 KiB boundaries. The host model takes addresses and data with random back-pressure, returns responses after random delays of up to 300 cycles and injects SLVERR or DECERR on the first or the last burst of some jobs. The testbench checks the order and content of every result, including the calibrated bit for a claim signal that follows the tag of the frame being read, that only converged decodes with a good CRC write, every byte and strobe in host memory, burst length, 4 KiB boundaries and address order, that a result follows the last write response of its job, that reads hit only done buffers and that a release follows the last read. It also resets the unit during traffic and offers a done in the first cycle after reset. It passes under the simulator and under Verilator, also from a random initial state of the unit, and under Verilator it reaches every line of the unit except the default arm of the read engine. In the top-level tests a checker bound into the unit computes the CRC-32C of every CRC pass bit by bit and holds each verdict, data flag and pass result to it (test plan, section "Completion checkers").

Synthesis
---------

Synthesized alone for the slow corner with 300 ps port delays, the writeback has 17,575 cells, 5,236 of them registers, and meets the 1,667 ps clock by the synthesis estimate of the layout. Its estimate for a build for speed leaves about 600 ps to spare.
