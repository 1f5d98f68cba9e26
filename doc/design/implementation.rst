Implementation
==============

The block is built for the ASAP7 PDK with one clock, i_clk, at 600 MHz, which is a period of 1666.7 ps. Synthesis maps onto the RVT cells at the slow corner (SS, 0.63 V, 100 C) and onto the fakeram7 and fakeregfile macros of the platform. The macro Liberty files have a single typical corner, which serves at both the slow and the fast corner. The constraints are in ``syn/ks.sdc`` and the layout settings in ``syn/config.mk``. The tool that runs each step and its version are listed in the document "Tools".

Constraints
-----------

Every port other than i_clk has a minimum and a maximum delay. The budget assumes that the logic outside the block spends at most 30% of the period on its side of each port, and that it launches and captures on the clock at the block's registers (section "Port clock").

=============================== ===================== ==========================================
constraint                      value                 meaning
=============================== ===================== ==========================================
clock i_clk                     1666.7 ps             600 MHz
clock uncertainty, setup        50 ps                 jitter and the rest of the layout margin
input delay, maximum            500.0 ps              30% of the period outside the block
input delay, minimum            83.3 ps               inputs change no earlier than 5% of the period
output delay, maximum           500.0 ps              30% of the period outside the block
output delay, minimum           -83.3 ps              outputs must hold for 5% of the period
input drive                     BUFx2_ASAP7_75t_R     the neighbour's driver, output pin Y, in
                                                      every unit
output load                     10 fF                 a wire of about 50 um and the neighbour's
                                                      input gate, in every unit
port delays counted from        clock at one          the neighbours are clocked as late as the
                                flip-flop of the unit unit's registers (section "Port clock")
=============================== ===================== ==========================================

The reset i_rst_n is synchronous and reaches only the data pins of registers. The top's own logic (ks_top_glue) registers it and resets every unit from a register, because i_rst_n as an input keeps only 70% of the period and its fanout of about 330,000 registers in ks_large did not fit into that. There is one reset register for each of the front end, the host master, the sequencer, the sense path and each decoder core, and one for the other units, so that no reset net spans the block and the reset gates of the port handshakes hang on small nets. The internal reset has a whole cycle and ends one cycle after i_rst_n rises. ks_top_glue also gates every ready and valid output, o_irq and every handshake and credit input with i_rst_n itself, so no port takes a transfer in the first cycle of a reset, while the units are not yet in reset. At power-up the reset registers hold arbitrary values until the first clock edge, so the units can run one cycle from their power-up state before they are reset. The ports are gated by i_rst_n in that cycle, and the reset that follows clears every control state. No register has a reset pin, so there is no recovery check to leave out while the reset net is still unbuffered. The constraints have no timing exception.

A unit that is synthesized alone gets the same budget at its own ports. Inside ks_large many of these ports face a register of the neighbouring unit, so the budget of a unit run is tighter than its place in the block for those ports.

Port clock
~~~~~~~~~~

The top balances its clock tree to the registers of every unit, so the neighbours of a unit launch and capture as late as the unit's own registers, and the block's own ports are specified the same way (interface specification, section "Timing"). Every unit therefore counts its port delays from a clock that is as late as its registers at each corner. ``syn/ks.sdc`` gives every input and output delay the clock pin of one flip-flop of the unit as its reference pin (``-reference_pin`` of ``set_input_delay`` and ``set_output_delay``), and the timer counts the delay from the clock's arrival at that pin. The flip-flop is the first by full name among the unit's edge-triggered registers, with macros and leaf blocks passed over, because their clock pins are balanced without the tree inside them. In a unit with leaf blocks (ks_dec_core, ks_soft_buffer) the rule therefore picks a flip-flop of the parent, which its tree reaches as it does the parent's other registers. In ks_soft_buffer with its one read port, the rule takes the flip-flop of ``cal_req_r[0]``.

Until the clock tree is built, the clock is ideal, and the arrival at the reference pin is the edge at i_clk, so the floorplan, placement and their repairs see the budgets from the ideal edge at both ends. Once the tree is built the flow propagates the clock, and at each corner the arrival at the reference pin is the unit's tree at that corner. Setup and hold at each corner are then counted from that corner's tree, as on a path between two registers of the unit, and the flow needs neither a latency for each corner nor a step of its own after the tree. The written constraints of every stage keep the reference pin, so the sign-off check reads the same rule. The timer removes the common part of the two clock paths, as it does between registers. Synthesis takes clocks as ideal, and reads the reference pin as the edge at i_clk.

A leaf block counts its port delays from its clock pin instead, because its parent balances its tree to the blocks' clock pins and times each block through its per-corner models (section "Leaf blocks"). The lane slice has its own constraints in ``syn/ks_dec_slice.sdc`` and the slot slice in ``syn/ks_soft_slot.sdc``, with the shares of ``syn/ks.sdc``. They set no drive or load at the ports, since the parent times the nets to and from each block with its own drivers and wires.

``make pnr-check`` reports, at WC and at BC, the late clock arrival at every flip-flop of the unit (earliest, median and latest) and at the reference pin, and fails a unit whose port clock lies outside the arrivals at its flip-flops at either corner. The run of ks_front_end below shows the port clock against its tree (``make pnr-unit UNIT=ks_front_end``, 4,693 flip-flops, the reference pin on the flip-flop of ``check.bind_code_r[0]``).

=================================== ============ ============
figure (ps)                         WC           BC
=================================== ============ ============
earliest flip-flop                  216.7        122.5
median flip-flop                    220.8        126.8
latest flip-flop                    224.3        130.9
port clock (reference pin)          220.2        128.1
earliest register clock pin         72.7         45.5
=================================== ============ ============

The port clock follows the tree at each corner, 0.6 ps below the median flip-flop at WC and 1.3 ps above it at BC, and lies 92 ps earlier at BC than at WC, as the flip-flops do. The earliest register clock pin, which ``report_clock_latency`` gives, is the read clock of a register file of the posting queue, a macro, and has no part in the port clock. The path of ks_host_master from its register ``ar_slice.out_data_r[8]`` to o_m_araddr[0] at WC shows the count of an output. The capturing edge arrives at the reference pin 79.1 ps after i_clk (its early arrival), the output delay of 500 ps is counted back from there, and the 8.0 ps of pessimism on the part of the tree that both clock paths share is given back.

Synthesis
---------

``make synth`` synthesizes ks_large. ``make synth-unit UNIT=<module>`` synthesizes one module of the large build alone, with its default parameters, which are those of the large build. Both write the netlist, the reports and a summary to ``build/syn/<module>``, print the summary and fail when the setup slack is negative. Neither runs in CI.

Registers keep the polarity of the RTL, so the equivalence check can pair them with the registers of the reference. Cells that the platform bars from use are left out, so the layout takes the netlist as it is.

The setup slack is that of the synthesis estimate of the layout. It counts wires by a rough placement, a clock tree, port buffers and the buffers that the layout adds to nets with many readers. In ks_large each decoder core is built once, and the slack comes from a timing of the whole block. The timing report of the netlist with ideal clocks leaves those buffers out, and its slack on the large units is hundreds of picoseconds lower than the estimate. It is used for the paths it lists and not as a result. The layout of ks_dispatcher below shows the estimate on the safe side (13 ps of setup slack after synthesis, 363 ps after routing).

Results
-------

All figures are at the slow corner. Cells include the macros. The rows of ks_front_end, ks_host_master, ks_seq, ks_code_table, ks_mapper, ks_calib, ks_dispatcher, ks_llr_tables, ks_slot_alloc, ks_writeback and ks_ingest are from the runs behind the layouts below, the row of ks_dec_core from the decoder core built of lane slices, the row of ks_dec_slice from the same core after its sign memory and schedule copies were packed two entries to a macro word, the row of ks_dec_spine from the registered scoreboard lookup (section "Timing measures in the RTL"), the row of ks_soft_slot from the synthesis that ``make pnr-unit UNIT=ks_soft_slot`` runs before it lays out the slice, the row of ks_soft_buffer from ``make synth-unit UNIT=ks_soft_buffer`` on the abstract of that slice, the row of ks_top_glue from its own run, the rows of ks_large and ks_small from the last runs given below, and the other rows are from the RTL of an earlier state of the design. ks_soft_buffer is synthesized with its 16 slices as black boxes timed by their slow model, which its macros column counts, and has 18,038 registers of its own, most of them the group, side and output registers of the read tree (10,752), the port registers (3,072 data bits) and the group copies of the write channel (3,072 data bits). A slice has 794 registers, most of them the write word at its macros. ``make synth-unit UNIT=ks_soft_buffer`` synthesizes the full size that ``make pnr`` lays out, 16 slots and 4 ports, and needs the slice laid out first, as ``make pnr-unit UNIT=ks_soft_buffer`` and ``make pnr`` do. Synthesis spends any spare time on area, so the latest path of a unit ends close to the clock and a slack of a few picoseconds is the normal outcome of a unit that meets it.

=============== ========= ======= ================= ===============================
unit            cells     macros  setup slack (ps)  measured by
=============== ========= ======= ================= ===============================
ks_front_end    16,457    2       1                 ``make synth-unit UNIT=ks_front_end``
ks_host_master  4,369     0       104               ``make synth-unit UNIT=ks_host_master``
ks_seq          92,497    13      9                 ``make synth-unit UNIT=ks_seq``
ks_sense_path   270,776   98      1                 ``make synth-unit UNIT=ks_sense_path``
ks_code_table   3,656     9       8                 ``make synth-unit UNIT=ks_code_table``
ks_mapper       53,256    0       68                ``make synth-unit UNIT=ks_mapper``
ks_dispatcher   10,019    0       13                ``make synth-unit UNIT=ks_dispatcher``
ks_llr_tables   14,836    0       2                 ``make synth-unit UNIT=ks_llr_tables``
ks_dec_core     231,071   314     47                ``make synth-unit UNIT=ks_dec_core``
ks_dec_slice    20,070    36      54                ``make synth-unit UNIT=ks_dec_slice``
ks_dec_spine    69,175    5       37                ``make synth-unit UNIT=ks_dec_spine``
ks_writeback    21,455    0       7                 ``make synth-unit UNIT=ks_writeback``
ks_ingest       33,794    0       19                ``make synth-unit UNIT=ks_ingest``
ks_slot_alloc   17,738    2       10                ``make synth-unit UNIT=ks_slot_alloc``
ks_calib        48,408    12      14                ``make synth-unit UNIT=ks_calib``
ks_cal_hold     64        0       507               ``make synth-unit UNIT=ks_cal_hold``
ks_csr_absent   37        0       924               ``make synth-unit UNIT=ks_csr_absent``
ks_soft_buffer  54,092    16      4                 ``make synth-unit UNIT=ks_soft_buffer``
ks_soft_slot    3,923     6       501               ``make synth-unit UNIT=ks_soft_slot``
ks_top_glue     139       0       415               ``make synth-unit UNIT=ks_top_glue``
ks_large        1,530,304 1,306   2                 ``make synth``
ks_small        651,434   343     13                ``make synth-unit UNIT=ks_small``
=============== ========= ======= ================= ===============================

The macros of ks_large are 96 fakeram7_256x256 (soft buffer), 9 fakeram7_2048x39 (code table), 717 fakeregfile_128x64 and 392 fakeregfile_32x46, most of them in the four decoder cores, 84 register files fewer than before the message-sign memories and the schedule copies were packed two entries to a word.

The latest path of each unit is listed below. A run of ks_large before the calibration unit was merged missed the clock by 13 ps on the path from the pending mask of expired dies in the flash port, through the pick of the lowest pending die, to the read of the owner table. That pick is now registered a cycle ahead of the read. A later run, with calibration and the decoder bypass in, missed by 59 ps on the path from i_rst_n through the fanout of the synchronous reset to the long-packet event register of the sense path. With the reset registered in ks_top it missed by 91 ps, on the path from the head of the decoder schedule queue through the scoreboard lookup to the iteration counter of the issue stage, and the class total of the calibration derivation was at -20 ps in the estimate report. The queue head is now a register of its own and the class total became a tree of two-input adders, one level a cycle. On that RTL ks_large met the clock with 34 ps to spare, its latest path being the first adder level of the class total, and ks_small missed by 31 ps on the second level, where synthesis had built a ripple chain of 33 bits. Its estimate report also gave -6 ps from the reset register through the reset gate of the front end to o_csr_awready. The class total is now summed in halves of the counts, and each large or port-facing unit has a reset register of its own (see "Timing measures in the RTL").

With these two changes ks_large and ks_small were synthesized three times each. The runs were made on three states of the RTL: with only these two changes, then with the register slave in every region (the front end's own region included, which was later taken back, see "Register bus" in the document "Unit boundaries"), and on the current RTL. Synthesis gives the same netlist for the same inputs, so the second run of ks_large repeated the first exactly. The latest path of the runs that meet the clock lies in the calibration count path (the frame's Z select to a group count), in the syndrome weight count of a sense port or in the event stage of the sequencer engine. The class total no longer appears among the latest paths, and the latest path from a reset register to a port has 15 ps to spare in ks_large and 34 ps in the last run of ks_small. The figures move by tens of picoseconds from one state of the RTL to the next. The run of ks_large on the current RTL, which differs from the runs before it only in the front end's register slave, misses the clock by 54 ps on the path from the count additions of calibration (add_r) through the saturating add to the write data of a count store macro. That path is outside the class total and was not changed here. The count store write has since been registered (see "Timing measures in the RTL"), and ks_large has not been synthesized on that RTL.

=============== ===================== ========= ================= =================================================
build           RTL                   cells     setup slack (ps)  latest path
=============== ===================== ========= ================= =================================================
ks_small        two changes           567,719   3                 u_calib.count.z256_r to count.group_count_r
ks_large        slave in every region 1,405,021 6                 u_calib.count.z256_r to count.group_count_r
ks_large        slave in every region 1,405,021 6                 the same, a repeat of the run above
ks_small        slave in every region 564,188   6                 u_sense_path port engine.pair_r to engine.chunk_r
ks_small        slave without front   560,781   11                u_seq.engine.s2_event_r to engine.s3_r
ks_large        slave without front   1,405,908 -54               u_calib.add_r to a write data pin of the count store
ks_large        merged                1,457,683 52                u_calib.count.z256_r to count.group_count_r
ks_small        merged                587,547   -1                u_calib.row_r to row_r, saturating add of a count
ks_small        split count add       592,750   2                 u_calib.count.z256_r to count.group_count_r
ks_large        split count add       1,454,036 1                 u_spine.u_sched.head_entry_r to u_issue.layer_r, core 3
ks_small        current               632,590   1                 u_writeback.z256_r to crc.group_r
ks_large        current               1,520,336 1                 u_calib.count.z256_r to count.group_count_r
ks_small        port registers        641,393   8                 u_calib.count.z256_r to count.group_count_r
ks_large        port registers        1,537,483 3                 u_calib.count.z256_r to count.group_count_r
ks_small        release 1.0           640,277   47                u_calib.claim_class_r to add_r
ks_small        six-entry queues      634,728   -48               u_spine.u_sched.head_entry_r to u_issue.u_scoreboard.reader_r
ks_small        after release         634,758   -41               u_spine.u_sched.head_entry_r to u_issue.u_scoreboard.reader_r
ks_small        registered lookup     635,483   4                 u_writeback.columns_r to crc.group_r
ks_large        tracking, first       1,575,747 -341              u_spine.u_sched.head_r to u_issue.u_scoreboard.lookup_pending_r, core 3
ks_large        tracking, indexed     1,529,973 -32               u_calib.track.selected_cleared_r to track.high_r
ks_large        tracking              1,532,881 55                u_calib.count.counts_r to track.high_both_r
ks_small        tracking              653,892   24                u_calib.claim_class_r to add_r
ks_large        port drive            1,529,729 -28               u_calib.count.counts_r to track.low_both_r
ks_small        port drive            653,101   6                 u_seq.flash_port.serve_valid_r to flash_port.pick_r
ks_large        pair sums             1,530,304 2                 u_front_end.csr.write_r to u_calib.track.high_r
ks_small        pair sums             651,434   13                u_writeback.half_valid_r to crc.group_r
=============== ===================== ========= ================= =================================================

The rows "tracking" are the RTL with read-threshold tracking and the registered scoreboard lookup, on three threads (ks_large) and two (ks_small). On the first of them ks_large missed the clock by 341 ps, on the registered lookup itself: its two 160-way selects were written as loops of compares, which synthesis built in ks_large as a chain of AND-OR cells through all 160 columns (about 40 cells in series), while in ks_small it had built a tree. The selects are now indexed reads (row "tracking, indexed"), and the next miss, 32 ps, was the tracking addition of calibration, from the selected count of the claimed class through the saturating add into the 32 classes' count registers. The sums are now registered and written a cycle later (calibration design, section "Tracking counts"), and on that RTL ks_large meets the clock with 55 ps to spare and ks_small with 24 ps (653,892 cells, with the register of the claimed class into the count store's add as latest path, the path of release 1.0). ``make netsim`` passed on that ks_small netlist, with its job completed in 19,933 cycles and the control outputs known on all 19,923 cycles out of reset.

The rows "port drive" are the RTL with the word decode of every register region, EXOKAY taken as success, the budget formed at the accept and the retry of failed completions after a ring move, synthesized with the port drive and load of the constraints. Neither the calibration unit nor its constraints had changed, yet ks_large missed the clock by 28 ps on the weak-band sum of both replicas, the path that had kept 55 ps, built as a carry-save row and a ripple of 18 full adders. The pair sums of each replica now follow the frame counts while the commit machine is idle, and the sum of both is added from them at the commit start (calibration design, section "Tracking counts"), which gave the path 192 ps more in ``make synth-unit UNIT=ks_calib``. On that RTL, the rows "pair sums", ks_large meets the clock with 2 ps to spare and ks_small with 13 ps, each on a path that the change does not touch. ``make netsim`` passed on that ks_small netlist.

The rows "merged" are the RTL with the decoder core built of lane slices, the soft buffer built of slot slices, the registered requests between units and the count store of calibration written from registers, which closed the miss of 54 ps in ks_large. In ks_small the saturating add that fills the write register of the count store missed the clock by 1 ps. That add now takes two cycles (see "Timing measures in the RTL"), and the rows "split count add" are the merged RTL with this change alone. The changes made to other units at the same time are not in these runs: a register stage at the decoder core's inputs, one shared write channel of the soft buffer and the ingest, and the front end's register region behind the register slave. Each build was synthesized once on each RTL, since synthesis repeats its netlist and figure for the same input. On the split RTL ks_small meets the clock with 2 ps to spare, its latest path being the frame's Z select into a group count of calibration, the latest path of ks_large on the merged RTL. ks_large meets it with 1 ps to spare, on the path from the head entry of the decoder schedule queue to the layer register of the issue stage, in the fourth core. No path of calibration is among the paths of its estimate report. That report also times the decoder core alone, as a module of its own, and there gives -30 ps from i_rst_n to o_done_valid at the core's own port budget and -12 ps from the valid register of the write phase (valid8_r), through four levels of buffers of about 250 pins each, to the write-phase state of a lane slice (wp_state_r). These module figures do not count in the result, which comes from the timing of the whole block, but they are the next paths to watch in the core. On two threads of a machine loaded by other runs, ks_small took 33 minutes of wall time (374 s of processor time, 3.1 GB at the peak) and ks_large 30 minutes (690 s, 6.1 GB). The rows "current" are the RTL that this document describes, with all of these changes in. Both builds meet the clock with 1 ps to spare, ks_large on the Z select of calibration and ks_small on the Z select of the writeback's CRC update, so a few picoseconds in either unit decide the result. The rows "port registers" are the RTL of this document, in which the soft buffer takes the port words into port registers and copies its write channel and read controls for each group of four slices, with a read latency of 7. The soft buffer alone gives 1 ps on the port path from i_rst_n to o_load_rd_ready at its port budgets and 96.5 ps on its latest path between registers.

The last four rows are ks_small from release 1.0 on, each from ``make synth-unit UNIT=ks_small`` on two threads. The RTL after the release (row "after release") misses the clock by 41 ps on the path from the head entry of the decoder schedule queue, through the scoreboard lookup and the issue decision, to a reader register of the scoreboard. The decoder core's RTL on that path is the same as at the release. The release's RTL with one change, the syndrome accumulator's hard and packet queues returned from eight entries to six (row "six-entry queues"), misses by 48 ps on the same path. A change in the sense path thus moved the flat synthesis of a decoder path that was already long, which ends at -127.6 ps in the timing with ideal clocks of the release's run and at -324.5 ps in that of the run after it. The scoreboard entry of the head is now registered a cycle ahead (see "Timing measures in the RTL"). On that RTL (row "registered lookup") ks_small meets the clock with 4 ps to spare, and no register of the decoder core is among the 500 latest endpoints of its timing with ideal clocks, which end at -63.2 ps. ks_large has not been synthesized on it.

=============== ============================================================= ============================================
unit            latest path                                                   logic
=============== ============================================================= ============================================
ks_front_end    i_wr_resp to jobs_completed_r                                 completed-job counter on a write response
ks_host_master  order_queue rd_ptr_r to o_wr0_data_ready                      write order queue head to a ready output
ks_seq          flash_port.requests read data to flash_port.dones stored_r    request lookup to the done queue count
ks_sense_path   port engine.pair_r to engine.chunk_r                          syndrome weight count of a row pair
ks_code_table   image_addr_r to rdata_r                                       register read multiplexer
ks_mapper       i_rst_n to o_csr_rsp                                          reset gate on the register response
ks_dispatcher   g_cores[3].g_buffers[0].state_r to o_start                    buffer state to the start payload
ks_llr_tables   i_class_b to o_table_b                                        table of a die class, input to output
ks_dec_core     i_rst_n to o_unload_valid                                     reset gate on the unload valid
ks_dec_slice    valid8_r to wp_parity_r                                       lane-group valid copy to the write-phase parity
ks_dec_spine    u_write.layer6_r to u_issue.u_scoreboard.lookup_pending_r     commit layer through the scoreboard clear to the registered lookup
ks_writeback    half_valid_r to crc.group_r                                   CRC group update
ks_ingest       engine.pair_r to engine.chunk_r                               syndrome weight count of a row pair
ks_slot_alloc   i_wr_xfer to o_wr_ok                                          transfer check of an ingest write
ks_calib        claim_class_r to add_r                                        same-class select into the frame counts to add
ks_soft_buffer  held_valid_r to channel_data_r                                port register through the channel grant to the write word
ks_soft_slot    i_channel_write to wdata_r                                    write strobe to the enable of the write word
ks_top_glue     i_rst_n to o_freq_valid                                       port gate
ks_large        u_front_end.csr.write_r to u_calib.track.high_r               register write through the tracking registers
ks_small        u_writeback.half_valid_r to crc.group_r                       CRC group update
=============== ============================================================= ============================================

Timing measures in the RTL
--------------------------

The whole-block timing of ks_large counts long wires in full, and synthesis does not make up for them inside a unit. A change in one unit can therefore move the latest path of the block into another. The table lists the paths that have missed the clock in this timing or in a unit run, and how the RTL keeps them short.

=============================================== ============================================================
path                                            measure
=============================================== ============================================================
reset to the completion address skid register   The completion ring addresses of the next post and of the head of the retry queue are summed a cycle ahead from registers, and the issue only picks one by the retry queue level and the registered count of moved retries. A retry waits a cycle after the one before it, so that the address of the new head is ready.
load slot to the soft-buffer macro addresses    Calibration and load reads are registered at the port of the soft buffer (the loads in a two-entry queue, so the load ready comes from a register) and again in a read stage. A granted word is registered in its port's port register, and the channel arbitrates among the port registers against the registered reads, so no port input reaches the 768-bit select or the channel register in one cycle. The channel register and the read stage are copied once for each group of four slices beside the group, and the slices register their macro controls and write word from their group's copy and take their reset from a register of the group. The read word returns through one tree of three registered levels, the group of four slices, the side of the channel and the output register, and the read latency is SOFT_READ_LATENCY (design document, section "Soft buffer" of the sense path).
reset to the done valid of a decoder core       Every ks_fifo registers its pop valid, so reset reaches an output through one gate beside one flop. The internal push and pop leave reset out, as reset clears the count and pointers they move.
next page of the writeback DMA                  The page after the current one is summed in two 26-bit halves over two cycles. The first burst of a task waits two cycles for it, and later page crossings are at least eight bursts apart.
i_rst_n through the reset fanout                ks_top_glue registers i_rst_n and resets the units from registers, and gates only the port handshakes with i_rst_n itself. The first transfer after reset moves to the second cycle.
schedule queue head to the issue counters       The head entry of the decoder schedule queue is a register of its own. Both candidates for the next head are formed a cycle ahead and the pop selects one.
scoreboard lookup to the scoreboard readers     The scoreboard entry of the head column is registered beside the head entry. Both candidates for the next head are looked up a cycle ahead with that cycle's set and clear applied, and the issue picks one (decoder design, section "Hazards"). The issue decision thus starts from flops, and the 160-way lookup no longer lies between the head entry and the issue, which drives the enables of every reader register. Synthesized alone, ks_dec_spine had 6 ps to spare before the change (66,771 cells, latest path from the head entry to the issue's layer register) and 37 ps after it (69,175 cells).
calibration class total                         The low and the high halves of the 16 counts of a class are summed by two trees of two-input adders, one level a cycle. The halves are joined in a fifth cycle and compared with the minimum count in a sixth, long before the class is written. No adder is wider than 20 bits.
reset register to the port handshakes           Each of the front end, the host master, the sequencer, the sense path and the decoder cores has a reset register of its own, so the reset gate of a valid or ready output hangs on a net of one unit.
calibration count store                         The saturated sums of a class are registered a cycle before the write, in the register that holds the class read for the add, and the write enable of the RAM is a register too, so no adder drives a macro pin. Synthesized alone, ks_calib had 28 ps to spare before the write was registered, on the path from add_r to the write data of a count store macro, and 43 ps after it (48,436 cells). The saturating add into that register then missed the clock by 1 ps in ks_small, so it now takes two cycles. The low 17 bits of each count are summed with the frame count and registered with their carry, and in the next cycle the carry is added into the high 15 bits, which saturate the count. A commit of a class takes a cycle more. With the split, ks_small meets the clock with 2 ps to spare elsewhere (``make synth-unit UNIT=ks_small``), and no register of the count store is among the 500 latest endpoints of its timing with ideal clocks, which end at -4.4 ps.
frame counts to the sums of both replicas       The weak-band sums of each replica are registered while the commit machine is idle, and their sums over both replicas are added from these registers at the commit start (calibration design, section "Tracking counts"). The add of four frame counts, which followed the count registers across the unit and missed the clock by 28 ps in ks_large, is thus split over two cycles. Synthesized alone with ideal clocks, ks_calib gives the latest of these sums (low_both_r bit 17) 174 ps to spare before the change and 366 ps after it.
=============================================== ============================================================

Every valid and ready output of a unit keeps its gate on the internal reset, and ks_top_glue adds the gate on i_rst_n at the ports (see Constraints).

Layout
------

Each unit is laid out whole from its own synthesized netlist by the stock OpenROAD-flow-scripts flow for ASAP7, with ``syn/config.mk``, ``syn/ks.sdc`` and the power grid of ``syn/pdn.tcl``, with the router of the document "Tools" given as OPENROAD_EXE. ``make pnr-unit UNIT=<module>`` synthesizes the unit, takes it to a routed layout and GDS, times it and checks it. ``make pnr`` does this for every unit of PNR_UNITS, the units of section "Run with the routed repair", one after another, and ``make -j N pnr`` lays out N units at a time, starting with the longest layouts, which PNR_UNITS lists first. The flow runs on three threads (PNR_CORES) unless the make call sets fewer. Ports take every track of the die edge (PLACE_PINS_ARGS), since ks_host_master has more ports than every second track holds. Neither target runs in CI. A unit with leaf blocks is laid out after them, from their abstracts (section "Leaf blocks").

The check of ``make pnr-check UNIT=<module>`` reads the final layout (``6_final.odb``) with its extracted parasitics (``6_final.spef``) at the slow corner (WC, SS cells) and the fast corner (BC, FF cells), and writes ``signoff.rpt`` beside the flow's reports. ``syn/pnr_check.py`` fails the unit on a missing report, a missing figure, a figure that is not a finite number or any of the following.

=============================== ===========================================================
figure                          rule
=============================== ===========================================================
setup slack at WC and at BC     0 ps or more, and below 1e29 ps, the timer's slack where no path is timed
hold slack at WC and at BC      0 ps or more, and below 1e29 ps
routed nets                     at least one
nets without wires              none
wiring faults (opens)           none
router DRC violations           none, in the router's own report and in a second check of the final layout
ports                           at least one
ports without a delay           none; every port but i_clk needs a minimum and a maximum delay
untimed pins                    none; no register clock pin without a clock and no endpoint without a timed path (``check_setup -no_clock -unconstrained_endpoints``)
port clock register             every unit but a leaf block counts its port delays from a flip-flop
port clock                      where the port delays count from a flip-flop, its clock arrival lies within the arrivals at the unit's flip-flops at WC and at BC (section "Port clock")
transitions at WC and at BC     no pin above its largest transition (``max_transition`` of its library, 320 ps at every cell output)
capacitance at WC and at BC     no pin above its largest load (``max_capacitance`` of its library, from 23.0 fF upward by cell)
fanout at WC and at BC          no net above a fanout limit; neither the platform, its libraries nor ``syn/ks.sdc`` set one, so the report gives the limit as none
limit counts                    the counts of each kind at WC and at BC agree with the timer's own count over both corners
=============================== ===========================================================

The counts come from ``report_check_types -violators`` at each corner (``signoff_limits_wc.rpt`` and ``signoff_limits_bc.rpt``), and the pin nearest to each limit from the same report without ``-violators`` (``signoff_limits_worst_*.rpt``). A kind has a section in the violator report only where a pin breaks its limit, so the script refuses any line that it cannot read, and the agreement with the timer's count tells an empty report from a report whose sections were not read. The timer sets no limit on a macro's input pins, although the fakeram7 Liberty files give a default of 227 ps, so these pins are not counted (document "Known issues").

Sign-off run
~~~~~~~~~~~~

One run of ``make -j3 pnr PNR_CORES=3`` laid out every unit of PNR_UNITS at its full size, ks_dec_core and ks_soft_buffer each after its leaf block, on the RTL, constraints and settings of the release. It ended with exit 0 after 2,137 s (36 minutes) of wall time, three units at a time on three threads each, while the machine's other cores ran simulations. Every unit and both leaf blocks passed ``make pnr-check`` with all four slacks, no router violation and no open, and every unit with its port clock within the arrivals at its flip-flops at both corners. Slacks are in picoseconds on the extracted parasitics of the final layout. Cells are counted after layout, with the macros and without tap and filler cells. A parent counts its leaf blocks among its macros and their area among its cells. The flow time is the sum of the stages' own times. A leaf block's row is its layout under its parent's name, whose abstract the parent's flow reads.

=============== ======== ====== ========== ========= ======== ======== ======== ======== ========== ========
unit            cells    macros die (um2)  cells     setup WC hold BC  setup BC hold WC  DRC, opens flow (s)
                                           (um2)
=============== ======== ====== ========== ========= ======== ======== ======== ======== ========== ========
ks_front_end    20,751   2      8,061      3,429     144.4    8.3      416.6    69.5     0, 0       109
ks_host_master  8,500    0      1,795      995       324.9    2.8      472.0    78.1     0, 0       35
ks_seq          100,859  13     43,576     17,912    161.7    18.5     381.0    41.4     0, 0       394
ks_ingest       60,260   0      19,844     8,394     240.3    10.9     432.0    53.8     0, 0       200
ks_top_glue     511      0      189        41        451.4    7.7      542.2    57.3     0, 0       16
ks_code_table   5,897    9      78,569     31,182    104.0    13.0     469.6    63.3     0, 0       49
ks_dispatcher   14,842   0      3,866      1,862     401.6    4.7      510.1    78.0     0, 0       57
ks_llr_tables   16,568   0      5,778      2,353     90.2     5.9      351.1    81.1     0, 0       73
ks_slot_alloc   21,220   2      8,045      3,369     131.2    5.8      420.8    86.0     0, 0       90
ks_writeback    27,038   0      8,237      3,615     310.0    14.6     463.0    56.2     0, 0       90
ks_cal_hold     98       0      47         12        524.9    10.2     573.8    73.4     0, 0       25
ks_csr_absent   49       0      18         3         538.2    27.0     580.6    67.8     0, 0       21
ks_calib        57,393   12     21,668     8,904     306.4    21.9     467.0    53.2     0, 0       177
ks_mapper       67,031   0      18,750     8,438     353.8    6.6      473.6    77.9     0, 0       199
ks_dec_slice    37,176   36     49,600     12,364    68.4     16.6     434.0    30.6     0, 0       241
ks_dec_core     106,082  13     517,777    412,269   16.5     11.9     340.5    45.5     0, 0       705
ks_soft_slot    12,746   6      44,301     17,959    438.3    19.4     603.7    63.2     0, 0       117
ks_soft_buffer  170,347  16     1,317,080  729,688   117.8    21.1     407.9    19.3     0, 0       1,848
=============== ======== ====== ========== ========= ======== ======== ======== ======== ========== ========

Every figure but the flow time is the same, to the tenth of a picosecond, as in the layouts of each unit alone on the same RTL and settings (section "Results under the port clock", and the third trial of section "Attempts at the full size" for the soft buffer), since the flow repeats its layout for the same netlist and settings. The soft buffer was laid out with the settings of section "Full size". ks_dec_core has the least setup slack at WC, 16.5 ps from a lane slice into the first stage of the unload shifter in the spine, and ks_host_master the least hold slack, 2.8 ps at BC.

The late clock arrivals of the same run are below, in picoseconds at WC and at BC. A leaf block counts its port delays from its clock pin (pin). In a parent the tree reaches the leaf blocks' clock pins and the parent's own flip-flops, and each block adds its own tree behind its pin. The soft buffer's tree reaches the slices' pins 697.6 to 814.3 ps after i_clk at WC, so its latest sink is a slice pin, and each slice adds 219.3 to 251.3 ps at WC and 117.0 to 141.6 ps at BC. In ks_dec_core the earliest sink at both corners is the clock pin of a lane slice (248.7 ps at WC, 150.3 ps at BC), and the slice adds 455.7 to 496.2 ps at WC and 261.3 to 287.2 ps at BC.

=============== ========== ======================= ======== ======================= ========
unit            flip-flops flip-flops at WC        port     flip-flops at BC        port
                           (earliest, median,      clock WC (earliest, median,      clock BC
                           latest)                          latest)
=============== ========== ======================= ======== ======================= ========
ks_front_end    4,693      216.7, 220.8, 224.3     220.2    122.5, 126.8, 130.9     128.1
ks_host_master  1,253      90.3, 92.1, 94.7        92.8     55.7, 57.2, 59.5        58.0
ks_seq          24,717     325.0, 335.1, 350.5     338.5    186.7, 197.6, 206.8     196.0
ks_ingest       13,447     200.6, 206.9, 211.6     205.5    117.6, 123.4, 128.1     124.1
ks_top_glue     9          28.5, 28.8, 28.9        28.8     14.6, 15.0, 15.0        15.0
ks_code_table   708        222.8, 240.6, 245.1     240.5    126.4, 145.1, 148.3     146.5
ks_dispatcher   2,675      118.4, 122.2, 124.5     120.1    72.1, 76.1, 79.5        74.6
ks_llr_tables   3,679      143.4, 146.8, 150.7     145.3    85.1, 90.3, 94.2        89.8
ks_slot_alloc   3,328      208.5, 212.0, 221.0     220.2    114.9, 119.3, 125.2     124.3
ks_writeback    5,305      143.6, 146.9, 149.5     145.9    84.3, 88.2, 91.4        87.0
ks_cal_hold     16         36.0, 36.5, 36.9        36.4     18.7, 19.2, 19.7        19.2
ks_csr_absent   1          0.0, 0.0, 0.0           0.0      0.0, 0.0, 0.0           0.0
ks_calib        8,835      254.0, 259.7, 268.9     258.5    147.0, 153.0, 158.6     151.1
ks_mapper       8,083      188.0, 196.0, 200.9     198.2    111.5, 118.0, 122.0     119.4
ks_dec_slice    5,156      455.7, 473.8, 496.2     pin      261.3, 271.1, 287.2     pin
ks_dec_core     20,319     447.4, 480.3, 499.9     459.6    270.2, 290.1, 302.7     280.9
ks_soft_slot    788        219.3, 232.3, 251.3     pin      117.0, 128.2, 141.6     pin
ks_soft_buffer  18,022     730.9, 782.9, 806.8     765.1    414.4, 479.7, 527.1     434.8
=============== ========== ======================= ======== ======================= ========

``make -j3 equiv EQUIV_THREADS=2`` then proved every routed netlist of this run equal to its RTL (section "Equivalence").

Run on the current RTL
~~~~~~~~~~~~~~~~~~~~~~

One run of ``make -j3 pnr PNR_CORES=2`` laid out every unit of PNR_UNITS again on the RTL after release 1.0 (the flash request port that serves responses and packet ends in turn, the FIFO's fold and the ingest's six-entry queues) under the layout check with its limits on transitions, capacitance and fanout at both corners. It ran 71 minutes on four cores of a loaded machine. Every unit but ks_soft_buffer passed ``make pnr-check``, both leaf blocks included, with no pin above its transition or capacitance limit and no router violation or open. The platform sets no fanout limit, so none is counted. The units whose netlists did not change repeated the figures of section "Sign-off run", and ks_seq and ks_ingest are laid out from their new netlists. The transition columns give the count of pins above 320 ps and, in parentheses, the slowest transition in picoseconds.

=============== ======== ====== ========= ======== ======== ======== ======== ======== ========= =========
unit            cells    macros die (um2) setup WC hold BC  setup BC hold WC  slew WC  slew BC   DRC, opens
=============== ======== ====== ========= ======== ======== ======== ======== ======== ========= =========
ks_front_end    20,751   2      8,061     144.4    8.3      416.6    69.5     0(196.4) 0(10.0)   0, 0
ks_host_master  8,500    0      1,795     324.9    2.8      472.0    78.1     0(173.1) 0(89.1)   0, 0
ks_seq          101,111  13     43,609    228.0    16.5     411.3    45.8     0(212.5) 0(127.7)  0, 0
ks_ingest       57,753   0      19,036    285.2    12.2     453.6    67.9     0(203.7) 0(125.2)  0, 0
ks_top_glue     511      0      189       451.4    7.7      542.2    57.3     0(68.0)  0(35.0)   0, 0
ks_code_table   5,897    9      78,569    104.0    13.0     469.6    63.3     0(181.3) 0(23.0)   0, 0
ks_dispatcher   14,842   0      3,866     401.6    4.7      510.1    78.0     0(194.7) 0(93.8)   0, 0
ks_llr_tables   16,568   0      5,778     90.2     5.9      351.1    81.1     0(188.0) 0(107.4)  0, 0
ks_slot_alloc   21,220   2      8,045     131.2    5.8      420.8    86.0     0(200.4) 0(9.4)    0, 0
ks_writeback    27,038   0      8,237     310.0    14.6     463.0    56.2     0(210.9) 0(104.2)  0, 0
ks_cal_hold     98       0      47        524.9    10.2     573.8    73.4     0(82.6)  0(41.3)   0, 0
ks_csr_absent   49       0      18        538.2    27.0     580.6    67.8     0(35.7)  0(16.5)   0, 0
ks_calib        57,393   12     21,668    306.4    21.9     467.0    53.2     0(223.5) 0(15.8)   0, 0
ks_mapper       67,031   0      18,750    353.8    6.6      473.6    77.9     0(211.5) 0(112.4)  0, 0
ks_dec_slice    37,176   36     49,600    68.4     16.6     434.0    30.6     0(286.1) 0(183.7)  0, 0
ks_dec_core     106,082  13     517,777   16.5     11.9     340.5    45.5     0(82.6)  0(49.6)   0, 0
ks_soft_slot    12,746   6      44,301    438.3    19.4     603.7    63.2     0(260.7) 0(137.7)  0, 0
=============== ======== ====== ========= ======== ======== ======== ======== ======== ========= =========

ks_soft_buffer is the second attempt with the repair of slews and loads (section "Slews and loads"), whose last repair worked on 6,334 nets within 30% of a limit. Its final report stopped when the machine's disk filled while it wrote the extracted parasitics, and the flow's own make call then ran the final report, the final netlist and the GDS again from the routed layout, and ``make pnr-check UNIT=ks_soft_buffer`` checked it. It routed without a violation or an open and met setup and hold at both corners (73.9 ps setup and 20.9 ps hold at WC, 406.2 ps setup and 21.7 ps hold at BC), with 181,437 cells with its 16 slices, 730,333 um2 of cells in a die of 1,317,079 um2, and no pin above its capacitance limit. It kept 14 pins above the transition limit of 320 ps at WC, the worst at 376.0 ps, and none at BC, where the slowest is 312.2 ps, so ``make pnr-check`` fails it and ``make pnr`` ended with exit 2. The first attempt kept 11 pins at WC and 1 at BC, the worst at 367.8 ps. Both attempts miss, and the first, with 12 pins, is the better. ``make -j3 equiv EQUIV_THREADS=2`` then proved all 18 routed netlists of this run equal to their RTL with x free (exit 0, 393 s), the soft buffer's among them.

Run with read-threshold tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Read-threshold tracking and the registered scoreboard lookup change the netlists of ks_calib, ks_seq, ks_dispatcher, ks_mapper, ks_writeback and ks_dec_core (its spine), and every unit is laid out again by one run of ``make -k -j3 pnr PNR_CORES=2`` on that RTL. The arithmetic below was written before the run from the synthesis of each unit and from trial layouts of ks_calib and ks_seq (``make pnr-unit``) on the tracking RTL before its last timing changes.

ks_calib gains the table of 32 offsets, the counts L and H of 24 bits and the anchors of 32 classes, the move engine and the change pulse, all in registers and none in a macro: 11,463 registers against 8,847 and 67,413 cells against 51,653 (``make synth-unit UNIT=ks_calib``). Its 12 register-file macros and their pins are unchanged, so the channels between them carry the same macro nets, while the die grows with the cells at the utilization of the flow settings, to 27,320 um2 from 21,668 um2 in the trial layout, which passed the check with 112.0 ps of setup slack at WC, 18.4 ps of hold slack at BC and no pin above a limit. ks_seq keeps its 13 macros, since the job context grows by 18 bits a tag and the recipe table by one bit within the words of its macros, and its trial layout (103,556 cells) passed with 161.3 ps at WC and 15.6 ps of hold at BC. The spine of ks_dec_core gains the registered lookup of two candidate head columns, about 2,400 cells (69,175 against 66,771 by ``make synth-unit UNIT=ks_dec_spine``), inside the spine's own area of the core's floorplan, whose 517,777 um2 die is set by the slices. ks_dispatcher and ks_writeback gain 18 bits of sense record in each job they hold, and ks_mapper one output port, a few hundred registers at most, at their own utilization. No macro, block or pin edge changes, so the floorplans of section "Run on the current RTL" stand.

The run of ``make -k -j3 pnr PNR_CORES=2`` on that RTL took 50 minutes of wall time, three units at a time, while the machine's other cores ran the regression and synthesis. Every unit but ks_soft_buffer passed ``make pnr-check``, both leaf blocks included, with all four slacks met, no pin above its transition or capacitance limit, no router violation and no open. The platform sets no fanout limit, so none is counted. ks_soft_buffer, whose netlist did not change, repeated the figures of its second attempt to the tenth of a picosecond and failed the check with 14 pins above 320 ps at WC, so ``make pnr`` exited with an error (known issues). The units whose netlists did not change (ks_front_end, ks_host_master, ks_ingest, ks_top_glue, ks_code_table, ks_llr_tables, ks_slot_alloc, ks_cal_hold, ks_csr_absent and both leaf blocks) repeated the figures of section "Run on the current RTL". The transition columns give the count of pins above 320 ps and, in parentheses, the slowest transition in picoseconds. ``make -j3 equiv EQUIV_THREADS=2`` then proved all 18 routed netlists of that run equal to their RTL with x free (exit 0), in about 4 minutes.

=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
unit            cells    macros die (um2) setup WC hold BC  setup BC hold WC  slew WC   slew BC   DRC, opens
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
ks_front_end    20,751   2      8,061     144.4    8.3      416.6    69.5     0(196.4)  0(10.0)   0, 0
ks_host_master  8,500    0      1,795     324.9    2.8      472.0    78.1     0(173.1)  0(89.1)   0, 0
ks_seq          103,556  13     44,780    161.3    15.6     396.4    45.8     0(201.3)  0(115.1)  0, 0
ks_ingest       57,753   0      19,036    285.2    12.2     453.6    67.9     0(203.7)  0(125.2)  0, 0
ks_top_glue     511      0      189       451.4    7.7      542.2    57.3     0(68.0)   0(35.0)   0, 0
ks_code_table   5,897    9      78,569    104.0    13.0     469.6    63.3     0(181.3)  0(23.0)   0, 0
ks_dispatcher   16,455   0      4,419     387.3    4.5      501.7    80.4     0(172.4)  0(106.1)  0, 0
ks_llr_tables   16,568   0      5,778     90.2     5.9      351.1    81.1     0(188.0)  0(107.4)  0, 0
ks_slot_alloc   21,220   2      8,045     131.2    5.8      420.8    86.0     0(200.4)  0(9.4)    0, 0
ks_writeback    27,069   0      8,235     253.5    11.4     435.5    49.9     0(215.8)  0(106.3)  0, 0
ks_cal_hold     98       0      47        524.9    10.2     573.8    73.4     0(82.6)   0(41.3)   0, 0
ks_csr_absent   49       0      18        538.2    27.0     580.6    67.8     0(35.7)   0(16.5)   0, 0
ks_calib        74,446   12     27,339    117.9    19.0     381.5    50.5     0(247.5)  0(153.5)  0, 0
ks_mapper       65,919   0      18,749    335.3    9.1      466.8    85.0     0(203.4)  0(114.6)  0, 0
ks_dec_slice    37,176   36     49,600    68.4     16.6     434.0    30.6     0(286.1)  0(183.7)  0, 0
ks_dec_core     107,144  13     517,777   30.8     9.7      409.3    49.8     0(83.2)   0(38.8)   0, 0
ks_soft_slot    12,746   6      44,301    438.3    19.4     603.7    63.2     0(260.7)  0(137.7)  0, 0
ks_soft_buffer  181,437  16     1,317,080 73.9     21.7     406.2    20.9     14(376.0) 0(312.2)  0, 0
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========

Run with port drive and load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The constraints of every unit drive each input from the output of BUFx2_ASAP7_75t_R and load each output with 10 fF (section "Constraints"), and every unit is laid out again with them. The leaf blocks set neither, because their parents time the nets to and from them with the real drivers and wires, through the blocks' models. The arithmetic below was written before the run. No macro, die, floorplan, pin edge, density or flow setting changes, so the macro pins, the tracks of every channel and the areas of section "Run with read-threshold tracking" stand, and only the timing and the repairs at the ports move.

=================================== ============================= ===================================================
figure at WC                        value                         derivation
=================================== ============================= ===================================================
input edge at a port                about 30 to 40 ps late,       BUFx2 at SS into one or two gate inputs and the
                                    25 to 45 ps of transition     port's own wire (2 to 6 fF), from the Liberty table
output into 10 fF                   about 60 ps, 80 ps of         BUFx2 at SS at an input transition of 20 to 40 ps,
                                    transition                    the flow's port buffer as it is sized now
input paths, setup                  30 to 40 ps less slack        the input edge above
output paths, setup                 up to about 60 ps less slack  where the port buffer is not sized up
hold at BC                          no path loses slack           both the drive and the load delay the port paths
=================================== ============================= ===================================================

The least setup slacks of the earlier run at WC are those of ks_dec_core (30.8 ps), ks_dec_slice (68.4 ps), ks_soft_buffer (73.9 ps) and ks_llr_tables (90.2 ps). Where such a path starts or ends at a port, the repairs of the flow must buffer or size it to keep the slack, and the others keep their margins. ks_front_end and ks_seq are laid out in a second run once their RTL is final, and every other unit in the first, with ``make -k -j3 pnr PNR_CORES=2`` restricted by PNR_UNITS.

The units were laid out in five runs of ``make -k pnr PNR_CORES=2 SYNTH_THREADS=2`` restricted by PNR_UNITS, each on the RTL and constraints of this document for the units it laid out, while the machine's other cores ran simulations and synthesis. The first, with ``-j3``, laid out every unit but ks_front_end and ks_seq. In it the lane slice, then laid out with the drive and load as well, missed setup at WC by 8.6 ps on an input path (i_aligned[73] into q_r[74]) behind the hold buffers that its inputs need under the parent's tree, so ks_dec_core was not laid out, and the soft buffer's run was stopped, as its slot slice had been laid out with the drive and load. With the leaf constraints back to port delays alone, the second run (``-j2``) laid out ks_soft_buffer and ks_dec_core from their leaf blocks, the third ks_seq and the fourth ks_front_end once their RTL was final, and the fifth ks_calib again after its pair sums were registered (section "Timing measures in the RTL"). Every unit and both leaf blocks passed ``make pnr-check`` but ks_soft_buffer, which routed without a violation and met setup and hold at both corners but kept one pin above the transition limit of 320 ps at WC, the input of a buffer that a repair added (330.4 ps), and none at BC. The repair on the extracted wires now takes that pin (section "Run with the routed repair"). The leaf blocks, whose netlists and constraints are those of the run before, repeated its figures to the tenth of a picosecond. The transition columns give the count of pins above 320 ps and, in parentheses, the slowest transition in picoseconds.

The timer counts the drive of an input as the delay of the driving cell beyond its delay into no load, so an input with a light net arrives only a few picoseconds later than before (1.6 ps at WC and 0.7 ps at BC on i_m_bid[3] of ks_host_master, 0.5 fF), and the arithmetic above, which took the whole delay of the cell, overstated the loss of the input paths. Heavier input nets lose more (39.1 ps at WC on i_aligned[73] of the lane slice in the first run). The least setup slack at WC is now 66.5 ps (ks_llr_tables), and every unit keeps hold at BC with at least 7.6 ps (ks_dispatcher). ``make -j2 equiv EQUIV_THREADS=2`` and ``make -j3 equiv EQUIV_THREADS=2``, restricted by PNR_UNITS to the units of the runs, proved all 18 routed netlists equal to their RTL with x free (exit 0).

=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
unit            cells    macros die (um2) setup WC hold BC  setup BC hold WC  slew WC   slew BC   DRC, opens
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
ks_front_end    20,052   2      8,058     90.8     13.6     416.2    74.3     0(189.0)  0(11.1)   0, 0
ks_host_master  8,086    0      1,795     332.6    8.3      476.7    81.8     0(141.7)  0(90.7)   0, 0
ks_seq          105,331  13     45,111    235.2    21.6     428.8    52.2     0(209.1)  0(125.8)  0, 0
ks_ingest       56,856   0      19,041    265.3    17.4     445.4    74.1     0(193.0)  0(114.0)  0, 0
ks_top_glue     502      0      189       419.0    14.7     526.4    89.8     0(86.5)   0(37.5)   0, 0
ks_code_table   5,505    9      78,571    82.6     12.9     408.7    56.0     0(233.2)  0(19.1)   0, 0
ks_dispatcher   15,696   0      4,419     362.9    7.6      492.3    80.2     0(163.9)  0(90.3)   0, 0
ks_llr_tables   16,434   0      5,783     66.5     19.0     343.1    82.6     0(177.6)  0(123.7)  0, 0
ks_slot_alloc   21,109   2      8,046     87.6     14.8     389.8    88.5     0(198.7)  0(107.0)  0, 0
ks_writeback    26,523   0      8,234     273.4    17.2     446.3    56.6     0(197.0)  0(99.9)   0, 0
ks_cal_hold     93       0      47        437.1    17.7     532.6    76.2     0(81.5)   0(40.8)   0, 0
ks_csr_absent   48       0      18        504.4    35.8     563.3    82.3     0(81.6)   0(35.0)   0, 0
ks_calib        74,315   12     27,363    84.3     19.1     366.8    47.1     0(218.5)  0(118.1)  0, 0
ks_mapper       65,223   0      18,738    380.9    11.1     504.6    82.0     0(217.7)  0(130.2)  0, 0
ks_dec_slice    37,176   36     49,600    68.4     16.6     434.0    30.6     0(286.1)  0(183.7)  0, 0
ks_dec_core     105,781  13     517,777   69.5     16.3     367.5    40.7     0(257.3)  0(205.0)  0, 0
ks_soft_slot    12,746   6      44,301    438.3    19.4     603.7    63.2     0(260.7)  0(137.7)  0, 0
ks_soft_buffer  185,115  16     1,317,079 147.1    16.0     431.1    44.9     1(330.4)  0(276.2)  0, 0
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========

Run with the routed repair
~~~~~~~~~~~~~~~~~~~~~~~~~~

The soft buffer repairs the nets near a limit once more on the extracted wires of its detailed routes (section "Repair on the extracted wires"), and no other unit's netlist, constraints or settings changed. ``make synth`` and then ``make pnr`` and ``make equiv``, with no variable set, ran one after another in a clean clone of the commit that added the repair, while the machine's other cores ran simulations, synthesis and other layouts. ``make synth`` passed (ks_large 2 ps, 3.5 minutes). ``make pnr`` laid out the 16 units of PNR_UNITS of that time and both leaf blocks one after another on three threads and ended with exit 0 after 73 minutes, and every unit passed ``make pnr-check`` with all four slacks met, no pin above its transition or capacitance limit, no router violation and no open. ``make equiv`` proved all 18 routed netlists equal to their RTL with x free (exit 0, 5 minutes). Every unit but ks_soft_buffer repeated the figures of section "Run with port drive and load" to the tenth of a picosecond. The soft buffer's row is below.

=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
unit            cells    macros die (um2) setup WC hold BC  setup BC hold WC  slew WC   slew BC   DRC, opens
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
ks_soft_buffer  185,120  16     1,317,080 118.5    16.0     431.1    44.9     0(291.6)  0(270.3)  0, 0
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========

The least setup slack is 66.5 ps (ks_llr_tables at WC) and the least hold slack 7.6 ps (ks_dispatcher at BC), as before. The soft buffer lost 28.6 ps of setup slack at WC to the repair (147.1 ps before), where a resized driver or a new buffer lies on its latest path, and none at the other three figures.

ks_sense_glue holds the sense path's own logic, the report merge and its queue of 2 x NUM_SLOTS entries, the packet counters, the registers of region 0x5 and the reset masks of the read strobes, which no unit held before (design document, section "Sense path (ks_sense_path)" of the units). The arithmetic before its first layout came from ``make synth-unit UNIT=ks_sense_glue``: 6,922 cells with 1,890 registers and 1,015 um2 of cells, a setup estimate of +27 ps, and 391 port bits (296 in, 95 out). At the common utilization of 40% the core is about 2,540 um2, a die of about 52.4 um square, whose edges hold about 4,360 pins at one a track on M4 and M5 (48 nm), so the ports take about 9% of them, and the flow's port buffers add about 28 um2 (391 BUFx2 cells), so the unit needs no settings of its own. ``make synth`` on the RTL with the new unit gives ks_large the same 1,530,304 cells and 2 ps to spare on the same path as before. ``make pnr-unit UNIT=ks_sense_glue PNR_CORES=2`` passed ``make pnr-check`` at the first layout, and ``make equiv-unit UNIT=ks_sense_glue`` proved the routed netlist equal to its RTL (exit 0).

``make synth``, ``make pnr`` and ``make equiv`` then ran again, with no variable set, in a clean clone of the commit that added ks_sense_glue to PNR_UNITS, which also holds the stricter layout check (the table of section "Layout"). ``make synth`` passed (ks_large 2 ps), ``make pnr`` laid out the 17 units and both leaf blocks and ended with exit 0 after 92 minutes on three threads, while the machine's other cores ran ``.ci/run``, and ``make equiv`` proved all 19 routed netlists equal to their RTL (exit 0, 6 minutes). Every unit and leaf block gave the figures of the run above to the tenth of a picosecond, ks_sense_glue those of the table below, and every unit has no untimed pin and, but the two leaf blocks, its port delays counted from a flip-flop.

=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
unit            cells    macros die (um2) setup WC hold BC  setup BC hold WC  slew WC   slew BC   DRC, opens
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========
ks_sense_glue   7,811    0      2,743     261.0    20.9     447.1    76.8     0(151.5)  0(82.6)   0, 0
=============== ======== ====== ========= ======== ======== ======== ======== ========= ========= =========

Units under the limits
~~~~~~~~~~~~~~~~~~~~~~

The units below were laid out again by ``make pnr-unit UNIT=<unit> PNR_CORES=1 SYNTH_THREADS=1`` on the RTL of the release and checked by ``make pnr-check`` with the limits on transitions, capacitance and fanout. Every one passed, with no pin above its limit at WC or at BC and no fanout limit set, and its four slacks are those of section "Sign-off run" to the tenth of a picosecond. The pin nearest to its limit is given as its transition and load at WC and at BC. ks_soft_slot passed the same check on its layout of ``make pnr-unit UNIT=ks_soft_slot PNR_CORES=3``. ks_seq, ks_dec_slice and ks_dec_core were not laid out under the new check.

=============== ======== ======== ======== ======== ======== ===================== ==================== ==========
unit            setup WC hold BC  setup BC hold WC  pins or  nearest transition    nearest load (fF),   wall (s)
                                                    nets     (ps), WC / BC         WC / BC
                                                    over
=============== ======== ======== ======== ======== ======== ===================== ==================== ==========
ks_top_glue     451.4    7.7      542.2    57.3     0        68.0 / 35.0           1.6 / 1.7            570
ks_csr_absent   538.2    27.0     580.6    67.8     0        35.7 / 16.5           1.1 / 1.3            163
ks_cal_hold     524.9    10.2     573.8    73.4     0        82.6 / 41.3           4.6 / 5.5            241
ks_host_master  324.9    2.8      472.0    78.1     0        173.1 / 89.1          11.2 / 13.3          111
ks_dispatcher   401.6    4.7      510.1    78.0     0        194.7 / 93.8          0.7 / 0.8            134
ks_code_table   104.0    13.0     469.6    63.3     0        181.3 / 23.0          5.0 / 5.5            131
ks_llr_tables   90.2     5.9      351.1    81.1     0        188.0 / 107.4         2.7 / 2.8            905
ks_writeback    310.0    14.6     463.0    56.2     0        210.9 / 104.2         1.4 / 1.5            333
ks_slot_alloc   131.2    5.8      420.8    86.0     0        200.4 / 9.4           3.6 / 4.0            210
ks_front_end    144.4    8.3      416.6    69.5     0        196.4 / 10.0          1.7 / 1.8            152
ks_calib        306.4    21.9     467.0    53.2     0        223.5 / 15.8          8.5 / 9.4            1,201
ks_mapper       353.8    6.6      473.6    77.9     0        211.5 / 112.4         4.4 / 5.0            568
ks_ingest       240.3    10.9     432.0    53.8     0        200.6 / 139.8         11.6 / 12.3          about 410
ks_soft_slot    438.3    19.4     603.7    63.2     0        260.7 / 137.7         15.2 / 15.6          not timed
=============== ======== ======== ======== ======== ======== ===================== ==================== ==========

The wall time includes synthesis and the check, on a machine at a load average of 35 to 60. The nearest load is that of the pin with the least capacitance slack, so it is small wherever that pin has a small limit.

A probe outside the project timed the routed ks_soft_slot, ks_code_table, ks_slot_alloc and ks_front_end once more with a limit of 320 ps on every pin of the design (``set_max_transition``), which also reaches the macros' input pins, where the timer sets no limit of its own. ks_code_table, ks_slot_alloc and ks_front_end had no pin above it. ks_soft_slot had 27 at WC and 12 at BC, all address and write-data pins of its macros (15 and 12 at WC), the worst at 615.7 ps at WC and 580.3 ps at BC (document "Known issues").

Macro pins and the power grid
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every fakeram7 and fakeregfile macro has its signal pins on M4 along one short edge, 24 nm wide and between the ends of its M4 supply bars, and nothing on M5 above them. Where an M5 routing track happens to lie over that pin edge, the router reaches the pins with vias from M5, and the stacked accesses short one another and come too close to the supply bars. Whether a track lies there depends only on where the macro lands on the 48 nm M5 track pitch, so the same unit can route clean in one placement and fail in the next. This fits the earlier failure of the front end with the platform's grid (568 violations at the pins of one macro), which could not be rerun as it was.

``syn/pdn.tcl`` gives every macro a grid of its own. One of its M5 ground straps is centred on the pin edge (on the left in R0 and MX, on the right in MY and R180), so no M5 track over the pins is free and every pin is reached on M4 from the side. Further straps follow at the core pitch of 5.4 um and take the macro's M4 supply bars up to M6. The halo of 2 um keeps the core straps off the macro. Each macro is placed by the flow's macro placer with a halo of 2 um, except in ks_slot_alloc and ks_calib, whose macros ``syn/macro_grid.tcl`` sets in a grid in R0, the slot slice, whose macros ``syn/ks_soft_slot/macros.tcl`` sets in one column for each plane, and the decoder lane slice, whose macros ``syn/dec_slice_floorplan.tcl`` sets in columns facing its cell regions.

The front end was placed twice more with both macros set by hand on a free M5 track (R0 and MY), to test the grid against this case.

=============================== ================================ ===========================================
power grid                      router violations                note
=============================== ================================ ===========================================
platform grid                   1,302 after the first pass       631 after nine repair passes, at the pins of both macros, when the run was stopped
``syn/pdn.tcl``                 871 after the first pass         0 after the third repair pass and in the final report
=============================== ================================ ===========================================

Both runs used the netlist of ``make synth-unit UNIT=ks_front_end`` and the settings of ``syn/config.mk`` with the macros set by MACRO_PLACEMENT_TCL, and were taken to the end of detailed routing. They are not a make target. Two earlier forms of the grid were tried with a macro set by hand over a free M5 track. Straps kept 1.2 um away from the pin edge left 301 violations, and a power strap, not a ground strap, on the pin edge of the MY macro left 3 at its lowest pin, which lies beside the end of a ground bar.

Layers and power grid of a leaf block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A leaf block is routed on M2 to M5 (MAX_ROUTING_LAYER) under the grid of ``syn/pdn_block.tcl``, so that its parent can strap on M6 and route on M6 and M7 over it. The grid has the M1 and M2 rails of the cell rows and M5 straps at the core pitch of 5.4 um, which are the block's supply pins. The straps run on over the macros and take their M4 supply bars, and an M5 obstruction as wide as the flat grid's strap covers the pin edge of each macro. The abstract of a routed leaf blocks M1 to M5 over the whole block and has its signal pins on M4 and M5 at the edges.

The leaf settings were first tried on ks_code_table (9 fakeram7_2048x39 macros), laid out once more as a leaf in a scratch folder with the settings of ``syn/config.mk``, M5 as the top routing layer and trial grids. These runs are not a make target. A grid with each macro's own M5 straps, as in the flat grid but without M6, left the supply bars and straps of every macro cut off from the core grid (2,036 unconnected shapes on VDD in a check of the grid after the floorplan). With the core straps run over the macros the grid was connected. With an M5 obstruction 0.6 um or 0.2 um wide over each pin edge, global routing failed around the pin edges (a capacity of 0 where a route entered the pin's gcell, 0.2% to 0.4% of the die above what detailed routing can fill). Without an obstruction the unit routed as in the table below. The narrower obstruction now in the grid, 0.12 um like the flat grid's strap, routed on the slot slice (section "Soft buffer from slot slices"). Its wires reach M5 and no higher, and both grids passed the supply check of the final report.

=============================== ============== ==============
figure                          flat           leaf (M5)
=============================== ============== ==============
cells                           5,650          5,425
die (um2)                       78,588         78,588
setup slack at WC (ps)          154.7          142.7
hold slack at BC (ps)           10.0           12.6
setup slack at BC (ps)          667.6          662.7
hold slack at WC (ps)           60.5           54.1
router violations, opens        0, 0           0, 0
flow time (s)                   62             93
=============================== ============== ==============

The flow time is the sum of the stages' own times on three threads of a loaded machine. The leaf figures were read by ``syn/signoff.tcl`` and ``syn/pnr_check.py`` on the scratch layout, which also gave an abstract with an _WC and a _BC timing model under the flow's own corner names.

Results under the port clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit below keeps the die, floorplan, macro placement and settings of its layout in section "Results", so its macro pins, tracks and area are as given there, and only the timing of its ports moves. Under the ideal edge a registered output kept 1,116.7 ps (the period less the output delay and the uncertainty) less the latency of its register, and an input path gained the latency of its capturing register in setup and needed as much delay for hold, less the minimum input delay. Counted from the port clock, both ends of a port path stand within the unit's own skew of the reference, so an output gains its register's latency in setup and needs about the minimum output delay (83.3 ps, less its clock-to-output time) for hold, and an input path loses the latency of its capturing register in setup and needs little hold delay. Outputs that leave a register directly therefore get hold buffers, while input paths lose those they had. The trees of these units take up to about 350 ps at WC, so an input path of the earlier runs with less setup slack than its capturing register's latency would now miss.

Each unit was laid out by ``make pnr-unit UNIT=<unit> PNR_CORES=2 SYNTH_THREADS=2``, at most two at a time, on six cores of a machine shared with simulations, equivalence checks and layouts of other branches, at a load average of up to 95. ks_ingest is on the RTL whose syndrome accumulator has hard and packet queues of eight entries. Its first layout under the rule, on queues of six, also passed (257.2, 12.9, 441.6 and 73.0 ps). ks_calib and ks_mapper are on the RTL with the soft buffer's single read port and a SOFT_READ_LATENCY of 8, which changes both, and ks_calib's die, set by the utilization of 40%, grew with its netlist from 19,841 to 21,668 um2. Slacks are in picoseconds on the extracted parasitics of the final layout, and every unit passed ``make pnr-check``, with its port clock inside the arrivals at its flip-flops at both corners. The flow time is the sum of the stages' own times on two threads. Cells are counted after layout, with the macros and without tap and filler cells.

=============== ======= ====== ======== ======== ======== ======== ========== ======== =====================================
unit            cells   macros setup WC hold BC  setup BC hold WC  DRC, opens flow (s) measured by
=============== ======= ====== ======== ======== ======== ======== ========== ======== =====================================
ks_front_end    20,751  2      144.4    8.3      416.6    69.5     0, 0       99       ``make pnr-unit UNIT=ks_front_end``
ks_host_master  8,500   0      324.9    2.8      472.0    78.1     0, 0       42       ``make pnr-unit UNIT=ks_host_master``
ks_seq          100,859 13     161.7    18.5     381.0    41.4     0, 0       649      ``make pnr-unit UNIT=ks_seq``
ks_ingest       60,260  0      240.3    10.9     432.0    53.8     0, 0       180      ``make pnr-unit UNIT=ks_ingest``
ks_top_glue     511     0      451.4    7.7      542.2    57.3     0, 0       20       ``make pnr-unit UNIT=ks_top_glue``
ks_code_table   5,897   9      104.0    13.0     469.6    63.3     0, 0       109      ``make pnr-unit UNIT=ks_code_table``
ks_dispatcher   14,842  0      401.6    4.7      510.1    78.0     0, 0       105      ``make pnr-unit UNIT=ks_dispatcher``
ks_llr_tables   16,568  0      90.2     5.9      351.1    81.1     0, 0       199      ``make pnr-unit UNIT=ks_llr_tables``
ks_slot_alloc   21,220  2      131.2    5.8      420.8    86.0     0, 0       344      ``make pnr-unit UNIT=ks_slot_alloc``
ks_writeback    27,038  0      310.0    14.6     463.0    56.2     0, 0       160      ``make pnr-unit UNIT=ks_writeback``
ks_cal_hold     98      0      524.9    10.2     573.8    73.4     0, 0       19       ``make pnr-unit UNIT=ks_cal_hold``
ks_csr_absent   49      0      538.2    27.0     580.6    67.8     0, 0       14       ``make pnr-unit UNIT=ks_csr_absent``
ks_calib        57,393  12     306.4    21.9     467.0    53.2     0, 0       323      ``make pnr-unit UNIT=ks_calib``
ks_mapper       67,031  0      353.8    6.6      473.6    77.9     0, 0       397      ``make pnr-unit UNIT=ks_mapper``
ks_dec_core     106,082 13     16.5     11.9     340.5    45.5     0, 0       979      ``make pnr-layout UNIT=ks_dec_core``
ks_soft_slot    12,746  6      438.3    19.4     603.7    63.2     0, 0       99       ``make pnr-unit UNIT=ks_soft_slot``
ks_soft_buffer  58,583  4      243.2    14.6     497.2    40.3     0, 0       330      ``make pnr-unit UNIT=ks_soft_buffer``
=============== ======= ====== ======== ======== ======== ======== ========== ======== =====================================

The first five rows are the units that face the block's own ports. In every unit but ks_seq and ks_calib the latest path at WC now starts at an input, and in every unit but these two and ks_code_table the path nearest to hold at BC ends at an output, most often at one driven straight from a register. Against the earlier run, setup at WC fell most in ks_slot_alloc and ks_front_end (237.4 to 131.2 and 221.0 to 144.4 ps), whose latest paths now start at an input, and rose most in ks_code_table, ks_seq and ks_dispatcher (41.7 to 104.0, 112.3 to 161.7 and 363.1 to 401.6 ps), and hold at BC stayed between 2.8 and 27.0 ps, where the hold repair of the flow leaves it. ks_soft_slot is a leaf block and counts from its clock pin under ``syn/ks_soft_slot.sdc``, which gives it the budgets it had under ``syn/ks.sdc`` before, and it repeated the figures of its earlier layout to the tenth of a picosecond. Its RTL has since changed with the single read port of the soft buffer, so the row stands for the slice before that change. ``make equiv-unit UNIT=<unit> EQUIV_THREADS=2`` then proved the routed netlist of every unit of the table but ks_soft_slot equal to its RTL (exit 0), one unit at a time, in 3 to 210 s of wall time each with the reference (ks_calib the longest, ks_seq 83 s). ks_ingest on queues of six was proved with x of the RTL taken as don't care, and on queues of eight with x free, as every other unit, in about 340 s. The late clock arrival at the flip-flops of each unit and at its reference pin are given below, from the same runs.

=============== ========== ======================= ======== ======================= ========
unit            flip-flops flip-flops at WC        port     flip-flops at BC        port
                           (earliest, median,      clock WC (earliest, median,      clock BC
                           latest)                          latest)
=============== ========== ======================= ======== ======================= ========
ks_front_end    4,693      216.7, 220.8, 224.3     220.2    122.5, 126.8, 130.9     128.1
ks_host_master  1,253      90.3, 92.1, 94.7        92.8     55.7, 57.2, 59.5        58.0
ks_seq          24,717     325.0, 335.1, 350.5     338.5    186.7, 197.6, 206.8     196.0
ks_ingest       13,447     200.6, 206.9, 211.6     205.5    117.6, 123.4, 128.1     124.1
ks_top_glue     9          28.5, 28.8, 28.9        28.8     14.6, 15.0, 15.0        15.0
ks_code_table   708        222.8, 240.6, 245.1     240.5    126.4, 145.1, 148.3     146.5
ks_dispatcher   2,675      118.4, 122.2, 124.5     120.1    72.1, 76.1, 79.5        74.6
ks_llr_tables   3,679      143.4, 146.8, 150.7     145.3    85.1, 90.3, 94.2        89.8
ks_slot_alloc   3,328      208.5, 212.0, 221.0     220.2    114.9, 119.3, 125.2     124.3
ks_writeback    5,305      143.6, 146.9, 149.5     145.9    84.3, 88.2, 91.4        87.0
ks_cal_hold     16         36.0, 36.5, 36.9        36.4     18.7, 19.2, 19.7        19.2
ks_csr_absent   1          0.0, 0.0, 0.0           0.0      0.0, 0.0, 0.0           0.0
ks_calib        8,835      254.0, 259.7, 268.9     258.5    147.0, 153.0, 158.6     151.1
ks_mapper       8,083      188.0, 196.0, 200.9     198.2    111.5, 118.0, 122.0     119.4
ks_dec_core     20,319     447.4, 480.3, 499.9     459.6    270.2, 290.1, 302.7     280.9
ks_soft_buffer  7,856      544.1, 590.6, 608.7     553.6    317.3, 347.0, 362.8     340.8
=============== ========== ======================= ======== ======================= ========

ks_dec_core is on the RTL whose spine keeps its reads inside its flop arrays (section "Equivalence"). It was laid out by ``make pnr-layout UNIT=ks_dec_core PNR_CORES=2 SYNTH_THREADS=2`` from the abstract of the lane slice that ``make pnr-unit UNIT=ks_dec_core`` had laid out just before on the ideal edge (section "Results"). The slice counts from its clock pin under ``syn/ks_dec_slice.sdc``, which the rule leaves as it was, and its RTL is the same, so that layout and abstract stand for the slice under the rule. The core's 8 slices are counted among its macros and their area among its cells, as in section "Results". Against its layout on the ideal edge from the same RTL and slice, setup at WC fell from 42.7 to 16.5 ps and hold at BC from 25.0 to 11.9 ps, and the core has 106,082 cells against 153,107. ``make equiv-unit UNIT=ks_dec_core EQUIV_THREADS=2`` proved the routed netlist equal to its RTL with x free (exit 0, 93 s of wall time with the reference).

Results
~~~~~~~

The units of PNR_UNITS below were synthesized, laid out and checked by one run of ``make -j2 pnr PNR_CORES=2`` on the RTL of that time, with the port delays counted from the ideal edge at each unit's clock pin, two units at a time on two threads each. PNR_UNITS was given on the command line with the same fifteen units in another order, ks_dec_core and ks_ingest first, so that the longest layout started first. The run ended with exit 0 after 5,942 s (99 minutes) of wall time, and every unit, the lane slice ks_dec_slice included, passed ``make pnr-check`` as it then was, with limits on setup at WC and hold at BC only. The machine's eight cores were shared with other layouts, equivalence checks and simulations, at a load average of 35 to 85 for most of the run. ks_dec_core was laid out within the run by ``make pnr-unit``, which lays out the slice, writes its abstract and then lays out the core from it. ks_seq has its 13 macros set in the grid of ``syn/macro_grid.tcl``, since an earlier run of ``make pnr`` left 34 router violations on M4 at its macro pins as the macro placer had set them. ks_dec_spine is not in PNR_UNITS, and its row is from its own run of ``make pnr-unit UNIT=ks_dec_spine`` (section "Leaf blocks"). Slacks are in picoseconds on the extracted parasitics of the final layout. Cells are counted after layout, with the macros and without tap and filler cells.

=============== ======= ====== ========= ========= ======== ======== ======== ======== ========== ======== ========================================
unit            cells   macros die (um2) cells     setup WC hold BC  setup BC hold WC  DRC, opens flow (s) measured by
                                         (um2)
=============== ======= ====== ========= ========= ======== ======== ======== ======== ========== ======== ========================================
ks_front_end    21,224  2      8,061     3,464     221.0    22.4     421.4    33.2     0, 0       322      ``make -j2 pnr``
ks_code_table   6,945   9      78,569    31,253    41.7     11.9     383.5    61.1     0, 0       283      ``make -j2 pnr``
ks_host_master  6,386   0      1,795     808       363.0    21.0     493.2    14.6     0, 0       153      ``make -j2 pnr``
ks_ingest       55,655  0      19,115    7,918     336.0    30.1     480.9    53.0     0, 0       506      ``make -j2 pnr``
ks_mapper       67,488  0      18,750    8,492     366.4    31.6     482.5    46.1     0, 0       1,793    ``make -j2 pnr``
ks_seq          108,408 13     43,576    18,569    112.3    14.5     393.0    24.6     0, 0       714      ``make -j2 pnr``
ks_calib        58,030  12     19,841    8,454     205.5    14.5     428.9    44.8     0, 0       273      ``make -j2 pnr`` on ks_calib alone
ks_dispatcher   12,026  0      3,866     1,621     363.1    29.4     503.4    14.4     0, 0       74       ``make -j2 pnr``
ks_llr_tables   16,401  0      5,778     2,344     131.6    34.3     361.5    39.7     0, 0       104      ``make -j2 pnr``
ks_slot_alloc   20,595  2      8,045     3,306     237.4    26.0     450.9    43.8     0, 0       127      ``make -j2 pnr``
ks_writeback    25,905  0      8,237     3,540     305.0    25.0     464.9    39.9     0, 0       100      ``make -j2 pnr``
ks_cal_hold     89      0      47        11        501.2    10.1     562.8    73.1     0, 0       18       ``make -j2 pnr``
ks_csr_absent   49      0      18        3         538.2    27.0     580.6    67.8     0, 0       15       ``make -j2 pnr``
ks_top_glue     502     0      189       41        454.1    9.6      543.3    59.9     0, 0       16       ``make -j2 pnr``
ks_dec_spine    90,080  10     33,922    15,074    289.9    16.8     461.9    48.6     0, 0       211      ``make pnr-unit UNIT=ks_dec_spine``
ks_dec_slice    36,228  36     49,600    12,272    64.7     7.7      431.6    -8.2     0, 0       392      ``make -j2 pnr``
ks_dec_core     155,918 13     517,777   416,937   8.8      19.7     354.5    47.9     0, 0       3,865    ``make -j2 pnr``
ks_dec_slice    37,176  36     49,600    12,364    68.4     16.6     434.0    30.6     0, 0       201      ``make pnr-unit UNIT=ks_dec_core``
ks_dec_core     133,804 13     517,777   415,318   144.5    18.4     347.3    50.0     0, 0       605      ``make pnr-unit UNIT=ks_dec_core``
ks_dec_slice    37,176  36     49,600    12,364    68.4     16.6     434.0    30.6     0, 0       515      ``make pnr-unit UNIT=ks_dec_core``
ks_dec_core     153,107 13     517,777   416,687   42.7     25.0     363.2    60.3     0, 0       1,685    ``make pnr-unit UNIT=ks_dec_core``
=============== ======= ====== ========= ========= ======== ======== ======== ======== ========== ======== ========================================

The run above laid out ks_calib from the RTL with a soft-buffer read latency of 5. When the soft buffer took its port words into port registers, SOFT_READ_LATENCY rose to 7, which lengthens the delay line of calibration's count by two stages. ks_calib and ks_mapper were then laid out again from that RTL by one run of ``make -j2 pnr PNR_UNITS="ks_calib ks_mapper" PNR_CORES=3`` and proved by ``make -j2 equiv`` with the same list, and both passed. The row of ks_calib is from that run. ks_mapper, which pairs its data by the data-valid strobe and does not use the constant, gave the same figures as before. The other units do not depend on the constant. The flow time of ks_calib in that run is the sum of the stages' elapsed times in its logs, and the checker time is the wall time of its check.

Every figure of the ``make -j2 pnr`` rows but the flow time is the same as in the earlier layouts of the same RTL, to the tenth of a picosecond, since the flow repeats its layout for the same netlist and settings. The flow time is the sum of the stages' own times, without the sign-off check and the abstract, on two threads of the loaded machine, so it does not compare with runs on three threads or at another load. The core of ks_dec_core took 3,865 s, against 1,781 s on three threads in its first layout (section "Decoder core in two half rows"), and ks_dec_spine's row is on three threads. The row of ks_dec_core counts its 8 slices among the macros and their area among the cells, and its core was laid out from the abstract of the ks_dec_slice row (sections "Decoder lane slice in facing columns" and "Decoder core in two half rows"). The check now fails a unit on negative setup or hold slack at either corner. Under that rule the ks_dec_slice row of ``make -j2 pnr`` fails on its hold slack at WC, and every other row of that run passes. The two rows measured by ``make pnr-unit UNIT=ks_dec_core`` are the slice laid out again with a hold margin of 20 ps and the core laid out from its abstract, on the same RTL and three threads, and both pass with all four figures (sections "Decoder lane slice in facing columns" and "Decoder core in two half rows"). The setup slack after routing is far above the synthesis estimate (1 ps for the front end, 104 ps for the host master, and 2 to 13 ps for the dispatcher, the LLR tables, the slot allocator and the writeback), so the estimate is on the safe side for these units. Hold is met at the fast corner by the hold repair of the flow. ks_calib, with its 12 fakeregfile_32x46 macros set by the flow's macro placer, passed with the common settings before its class total became a tree of two-input adders (52,787 cells, 140.7 ps and 12.5 ps). With that change the same settings failed the power grid's connectivity check in the final report (a rail segment of 125 cells between macros cut off from VDD). With its macros set in the grid of ``syn/macro_grid.tcl``, as for the slot allocator, the layout in the table passed. The first layout of ks_cal_hold ended 0.2 ps short of hold at the fast corner, with the flow's default hold margin of 0. With a hold margin of 10 ps for that unit in ``syn/config.mk`` the second layout passed. ks_cal_hold has kept that margin since. The last two rows are a third run of ``make pnr-unit UNIT=ks_dec_core PNR_CORES=2``, on the RTL whose spine keeps its reads inside its flop arrays (section "Equivalence"), with the port delays still counted from the ideal edge. The slice, whose RTL is unchanged, repeated the figures of its earlier layout, and the core passed ``make pnr-check``. The core was then laid out again from this slice under the port clock (section "Results under the port clock").

ks_top_glue holds the top's own logic around its units: the reset registers, the gates of the port handshakes and the OR of the register responses. Its first layout stopped in global placement, since the core of 33 um2 at 40% utilization could not hold the flow's buffers on its 343 ports (25 um2). The second, at 10% utilization, passed.

ks_soft_buffer (111,874 cells after synthesis, 96 fakeram7_256x256 macros, a die of about 705,000 um2 at 40% utilization) did not finish in two attempts. With the flow's macro placer, the placement of the macros took 19 minutes and the power grid then failed, because two M2 rail segments in narrow gaps between macros had no strap within reach. With the macros set in a grid with channels of 12 um (``syn/macro_grid.tcl``), the floorplan and the power grid were built without error, but global placement had not converged after 26 minutes, at a wire length of about 4e7 um, and the run was stopped. A smaller die, or the soft buffer laid out as one slot with its macros and repeated, would be the next step.

Soft buffer from slot slices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The soft buffer is built from 16 slot slices (ks_soft_slot), each laid out once as a leaf block and placed by the parent's flow (``syn/blocks.mk``). ``make pnr-unit UNIT=ks_soft_buffer`` lays out the slice first and then the soft buffer from its abstract. A slice holds one slot's six fakeram7_256x256 macros (two replicas of three planes) and their registered controls. The four runs of the slice in the table below and the first two attempts at the soft buffer were made on an earlier RTL, in which a slice also held the port select of the write data and took the write data of all four ports, so it had 4,647 ports. Its macros were set by ``syn/macro_grid.tcl`` in two rows of three, each with a channel of about 36 um on its pin side, and its ports were kept off the right edge.

=============================== ==================== ==================== ==================== ====================
figure                          run 1                run 2                run 3                run 4
=============================== ==================== ==================== ==================== ====================
macro placement                 the macro placer     grid                 grid                 grid
ports                           every edge           every edge           not on the right     not on the right
M5 over the pin edges           free                 free                 free                 obstructed
die (um2), utilization          44,123, 40%          44,123, 40%          44,123, 40%          44,123, 40%
global routing                  not reached          11,965 tracks of     passed, 83 tracks    passed, 76 tracks
                                                     overflow, 2.5% of    of overflow that     of overflow that
                                                     the die above 100%   detailed routing     detailed routing
                                                                          filled               filled
cells after layout                                                        15,699               16,504
setup slack at WC (ps)                                                    316.8                104.1
hold slack at BC (ps)                                                     16.8                 17.6
setup slack at BC (ps)                                                    702.0                654.8
hold slack at WC (ps)                                                     29.4                 34.3
router violations, opens                                                  0, 0                 0, 0
flow time (s)                   stopped after 4 min  74 to the failure    151                  76
=============================== ==================== ==================== ==================== ====================

The first run was stopped while the flow's macro placer was still placing the six macros, before any layout. In the second, global routing fell short of tracks at the right edge, where the grid leaves 6 um between the last column of macros and the die edge and 552 nets of the ports placed there had to pass it on M2 to M5. The third and fourth runs are those of ``make pnr-unit UNIT=ks_soft_slot``, before and after the M5 obstruction over the macro pin edges was added to ``syn/pdn_block.tcl``, and both passed ``make pnr-check``. The fourth had the leaf grid that is still in use. Its wires reach M5 and no higher, its abstract blocks M1 to M5, and ``make equiv-unit UNIT=ks_soft_slot`` proved its routed netlist equal to the RTL. Its abstract took another 67 s.

The soft buffer itself (63,475 cells after synthesis, 18,559 registers and the 16 slices as black boxes timed by their slow model) was laid out by ``make pnr-layout UNIT=ks_soft_buffer`` from the slice's abstract of run 3 (both attempts were made before run 4), with the slices set by ``syn/macro_grid.tcl`` in four rows and four columns. In the first attempt, at 70% utilization (a core of 1,023,025 um2), the floorplan and the power grid were built without error, and timing-driven global placement had not converged after 60 minutes. Its overflow swung between 0.14 and 0.37 as the timing-driven passes reweighted the nets, the buffers of its virtual repairs added 213% to the area of the cells, and its estimate of the worst slack fell from -1.3 ns to -15.6 ns. The run was stopped. A report of the placement before the repairs showed the latest paths running from the registered write requests through the slot decode into the slices' write enables, for which the slice's model leaves about 900 ps of the period outside the slice.

The second attempt placed the soft buffer at 80% utilization (a core of 895,118 um2, channels of about 20 um between the slices) by wire length alone (GPL_TIMING_DRIVEN=0), with the flow's routability passes. Global placement had not converged after 65 minutes and about 520 iterations either, and the run was stopped there, before any timing or routing figure. Each routability pass found the channels far over what routing can take, and spread the cells, which raised the overflow again.

=============================== ============================== ==============================
figure                          first attempt                  second attempt
=============================== ============================== ==============================
core area (um2), utilization    1,023,025, 70%                 895,118, 80%
global placement                timing-driven                  by wire length, with routability passes
overflow when stopped           0.14 to 0.37 over 560          0.15 to 0.33 over 520
                                iterations                     iterations
worst slack estimate            -1.3 ns to -15.6 ns            not timed
routing estimate                not reached                    top 5% of the die at 2.6 to 5.0 times the target (horizontal), 1.9 to 4.1 (vertical), about 2.4e7 um of wire
run time when stopped           60 minutes in placement        65 minutes in placement
=============================== ============================== ==============================

Most of the estimated wire is the write data. Every slice takes all four ports' write data of the three planes, 3,072 bits, so each bit is a net to all 16 slices across the die, and the slices' read words, 1,536 bits each, run to the OR tree of their group. A row of slices is 210 um tall, which holds about 3,280 M6 tracks, so the write data alone would take nearly all of the parent's horizontal tracks over a row of slices. Two rows of slices facing a channel that carries the write data on every layer, with the write-data ports of each slice on its edge toward the channel, would be the next step. ks_soft_buffer stays out of PNR_UNITS, and ``make equiv-unit UNIT=ks_soft_buffer`` was not run, as no routed netlist exists.

The soft buffer is therefore built around one registered write channel of one column of three planes (768 bits) with its slot, replica and column, which the ports share and which reaches every slice. The slice loses its port select. The figures below size the slice and the soft buffer for that channel before either is laid out. Track counts are taken at the pitches of the platform's technology LEF (M3 36 nm, M4 and M5 48 nm, M6 and M7 64 nm), and the global router of the flow reduces the capacity of every layer by 25%.

The slice has about 2,330 ports. The write side has 768 data bits, the write strobe, the replica and the column address (8 bits), and the read side has the read strobe, the calibration flag and the column address. The outputs are the read word of both replicas and three planes (1,536 bits), its two strobes and the write-busy flag. Every port is placed on the edge that faces the channel, the top edge in the slice's own layout, because the channel carries the write data and the read trees of the groups as well. Each fakeram7_256x256 macro (33.25 by 84.0 um) has 523 signal pins on M4 along its left edge in R0, at a pitch of 0.144 um. The six macros are set in three columns, one for each plane, with replica 0 below and replica 1 above, all in R0 with a channel of 36 um on the pin side. The two macros of a column share their write data, so each channel carries 256 write-data nets, 512 read nets and 20 controls (address, enable and write enable of each macro), which is 789 nets. These nets reach the top edge through the channel and on M5 over the macros, which are obstructed on M1 to M4 only.

=================================== ============================= ===================================================
figure of the slot slice            value                         derivation
=================================== ============================= ===================================================
die                                 212.8 x 208.2 um (44,302 um2) core of 210.8 x 206.0 um with margins of 1 um
macros                              6 in 3 columns of 2           column pitch 69.25 um (36 um channel and a macro)
macro rows                          4.1 um and 98.1 um above the  10 um between the rows, 24 um above them for the
                                    core's bottom edge            port buffers and the turns toward the channels
ports on the top edge               about 2,330 of 4,120 free M5  212.8 um at 48 nm, less the leaf's M5 strap pairs
                                    tracks (57%)                  every 5.4 um
nets in one column channel          789 of 1,700 M3 and M5 tracks 36 um at 36 and 48 nm, 1,270 after the reduction
                                    (46%)
macro area                          16,758 um2 (38% of the die)   6 x 2,793 um2
=================================== ============================= ===================================================

The soft buffer sets its 16 slices in two rows of eight with a channel of 160 um between them. The lower row is in R0 and the upper row is mirrored about the x axis (MX), so that every slice has its ports on the channel. Neighbouring slices are 4 um apart, which is two macro halos and leaves no cell rows between them, and the outer slices stand one halo (2 um) from the core's ends, because rows shorter than about 14 um beside a macro get no tap cells. The four slices of a read group form a square of two columns across the channel, with slots 4g and 4g+1 in the lower row and 4g+2 and 4g+3 above them, so that each group's OR tree lies in the channel between its own slices. The arbitration and the write channel register are expected in the middle of the channel, between the port pins and the slices. The read outputs leave on the top edge and the port inputs enter on the bottom edge, both over the middle of the die, at every third M5 track (0.144 um), so that 3,074 read outputs span 443 um and cross the upper row on M7 above two slices.

=================================== ============================= ===================================================
figure of the soft buffer           value                         derivation
=================================== ============================= ===================================================
core                                1,734.5 x 596.4 um            8 slices of 212.8 um, 7 gaps of 4 um and a halo of
                                    (1,034,528 um2)               2 um at each end across, and 2 rows of 208.2 um,
                                                                  the channel and 10 um above and below
die                                 1,736.6 x 598.6 um            core with margins of 1 um
                                    (1,039,483 um2)
blocks                              708,830 um2, 69% of the core  16 x 44,302 um2
standard cells                      about 64,000 cells, 2% of the the synthesis of the soft buffer from slices
                                    core
ports                               about 6,330                   four ports of 768 data bits with their requests,
                                                                  two read requests, two read words of 1,536 bits,
                                                                  grants, rejects and the busy flags
=================================== ============================= ===================================================

Between an outer group and an inner one, the channel carries the write data toward every slice (768 bits and a few dozen request bits) and the outer group's read words toward the output registers in the middle (1,536 bits for loads and 1,536 for calibration), about 3,840 nets. Inside a group, the read words of the two slices on one side of the group's middle (3,072 bits) also cross toward its OR tree. The last OR level is one flat OR of the four groups, which synthesis does not split by distance, so between an inner group and the middle both groups' words cross. Either cut carries about 6,912 nets. The parent routes M2 to M7 in the channel and M6 and M7 over the slices. Its M6 straps (pairs of 0.288 um every 5.4 um) take 14% of the M6 tracks, and M7 has no straps.

=================================== ========= ========= ======== ====================
region                              layer     direction tracks   after the reduction
=================================== ========= ========= ======== ====================
channel, 160 um                     M4        across    3,333    2,500
channel, 160 um                     M6        across    2,150    1,612
over a row of slices, 208.2 um      M6        across    2,797    2,098
over one slice, 212.8 um            M7        up        3,325    2,494
=================================== ========= ========= ======== ====================

Between an outer and an inner group, the 3,840 nets take 93% of the channel's own 4,112 tracks on M4 and M6, or 46% with M6 over both rows (8,308 tracks). The worst cuts take 83% of those 8,308 tracks, and M2 in the channel, which the cells use little at 2% density, is left as a reserve. The 3,074 read outputs take 62% of the M7 tracks over the two slices they cross, and the port inputs as many over the lower row. Each slice's ports take 57% of the M5 tracks on its edge, and the parent's M5 straps stay 2 um off the slices. The longest nets of the parent run from the write channel register in the middle to the outermost slices (about 870 um) and from the OR tree of an outer group to the output registers (about 650 um).

The slice of the shared write channel (3,930 cells after synthesis, 796 registers and 2,331 ports) was laid out by ``make pnr-unit UNIT=ks_soft_slot`` with the settings of ``syn/ks_soft_slot/config.mk`` and passed ``make pnr-check``. Every port lies on the top edge on M5, and the wires reach M5 and no higher (33,069 um on M2, 171,085 um on M3, 72,652 um on M4 and 166,995 um on M5). Global routing ended with 5 tracks of overflow, which detailed routing filled. ``make equiv-unit UNIT=ks_soft_slot`` proved the routed netlist equal to the RTL in 10 s of checker time, and proved it again on the later RTL with the registered write-busy output of the soft buffer, in which the slice differs only in the layout of an assertion. A trial of the same settings on a provisional form of the slice, written before the RTL was merged and not kept, had also passed (268.5 ps of setup slack at WC, 12.8 ps of hold slack at BC).

=============================== ====================================================
figure of the routed slice      value
=============================== ====================================================
die, utilization                212.8 x 208.2 um (44,301 um2), 41%
cells after layout              13,063, with the 6 macros
setup slack at WC               483.9 ps
hold slack at BC                16.0 ps
setup slack at BC               620.4 ps
hold slack at WC                60.9 ps
router violations, opens        0, 0
flow time                       183 s to the final report on two threads, and 44 s
                                for the abstract
=============================== ====================================================

The slice's timing models ask much of the parent at the write pins. The slow model puts 161 ps of clock insertion and 155 ps of setup on i_channel_data, so the write word must reach a slice 366 ps before the clock edge with the uncertainty counted, and i_channel_write, which enables the 768 registers of the write word inside the slice, must arrive within 784 ps of the edge.

The soft buffer was laid out once on this floorplan, by ``make pnr-layout UNIT=ks_soft_buffer`` on two threads from the slice's abstract above, on the RTL before the ports' known flags were dropped (four registers, no port changed). It did not pass. Synthesis gave 56,429 cells and 16,296 registers around the 16 slices, with a setup estimate of +29 ps. The slices and ports were placed as planned, and the 6,320 ports took every third M5 track over the middle two fifths of the top and bottom edges. Global placement, timing-driven and with the flow's routability passes, converged where the first two attempts had not. Its last routing estimate put the top 5% of the die at 1.43 times the target across the channel and 1.09 along it, down from 2.40 and 1.38 at the first estimate.

The power grid of that run fell into five parts, the two margins, the two rows and the channel, which only the slices' own pins joined. With the slices in full rows, the M5 straps stop at each row and the M6 straps only run along it. A grid with a part cut off failed the supply check of ks_calib's final report. ``syn/soft_buffer_pdn.tcl`` now adds pairs of M7 straps every 10.8 um across the rows, which take about 7% of the M7 tracks, and a trial of that grid on the same floorplan reported no part cut off. It has not been laid out.

Timing failed for three reasons, and the clock tree was the largest. The tree of 16,296 registers and 16 slice clock pins along a row of 1.7 mm has 700 to 963 ps of latency, and the port budgets count from the ideal edge at the port. A register that drives an output therefore loses that latency from the 1,117 ps it has, and a register that takes an input straight from a port needs as much delay for hold. o_write_busy misses by 960 ps, since it is the OR of the slices' busy outputs, launched inside the slices after their own 161 ps of insertion. The registers that take the port inputs directly (xfer_r and the write word) kept up to 864 ps of hold violation at WC after 35,686 hold buffers. Second, the write channel register takes the word of one of the four ports in the cycle of the grant, and the grant depends on the inputs through the read-request decode and the arbiter, so the select of the 768-bit port multiplexer starts at the ports' input budget (-1,705 ps at placement, from i_rst_n through o_load_rd_ready to channel_data_r). Third, the channel register drives all 16 slices in one cycle, and the far slices missed by 779 ps after the clock tree, as a slice needs the word 366 ps before its clock edge. These paths are in the RTL of the soft buffer.

Global routing did not converge either. The first routes left 6,924,539 tracks of overflow on 652,557 gcell edges (gcells of 0.57 um). After 44 passes and about 62 minutes the overflow had levelled off near 700,000 tracks on about 550,000 edges, with between 81 and 58,909 edges short of tracks from one pass to the next, and the run was stopped. The congestion report of the twentieth pass puts nearly all of its worst gcells in the channel between x = 250 and 1,125 um (the middle of the die is at 868 um), where the port multiplexer, the write channel register and the output registers meet the port nets and the read words of all four groups, and the rest in the 10 um margin under the input pins, which carries their nets sideways. The slices themselves, and M6 and M7 over them, were hardly congested.

=========================================== ============================================================
figure                                      first attempt on the write channel
=========================================== ============================================================
die, utilization                            1,736.6 x 598.6 um (1,039,483 um2), 69% with the slices
channel                                     160.1 um
global placement                            converged at iteration 546, overflow 0.099, 12.7e6 um of
                                            wire, worst slack estimate -1.16 ns
buffers added                               43,748 before the clock tree, 35,686 for hold
clock tree latency, skew                    700 to 963 ps, 263 ps
setup slack at WC after the clock tree      -960.4 ps (o_write_busy[3]), 5,273 ends failing, fmax
                                            380.7 MHz
hold slack at WC after the clock tree       -863.6 ps (i_wr_req[82] to xfer_r[1][14])
global routing                              about 700,000 tracks of overflow after 44 passes,
                                            stopped
router violations, hold at BC, sign-off     not reached
flow time                                   2,644 s to the end of the clock tree (1,365 s of
                                            global placement, 1,087 s of the clock tree and
                                            its repairs), and about 3,700 s of global routing
=========================================== ============================================================

The RTL has since been changed along the three paths above, and the soft buffer is laid out a second time on it. The grant and the port select start from registers of the soft buffer only, each read group of four slices takes its own registered copy of the write channel and of the read controls, and the slices take their reset from a register of their group. Synthesis joins equal registers, and it joined the four copies of the channel into one that drove all 16 slices, so the copies carry the attribute keep in the RTL. The floorplan keeps the two rows and the square of each read group, so that a group's copy of the channel and its OR tree are placed in the channel between its own four slices, and the read words are reduced group by group in the channel, not carried along a row over the slices. The channel is widened from 160 um to 280 um by the arithmetic below. The margins above and below the rows stay at 30 um, the ports keep their places, and the grid has the M7 straps. The cells are placed at a density of 0.20 instead of the platform's 0.60, because in the first attempt they gathered in the middle of the channel, where every port net and the read words of all four groups meet.

=================================== ============================= ===================================================
figure of the second floorplan      value                         derivation
=================================== ============================= ===================================================
core                                1,734.5 x 756.3 um            8 slices of 212.8 um, 7 gaps of 4 um and a halo of
                                    (1,311,776 um2)               2 um at each end across, and 2 rows of 208.2 um,
                                                                  the channel and the margins of 30 um
die                                 1,736.6 x 758.4 um            core with margins of 1 um
                                    (1,317,079 um2)
channel                             280.0 um                      the rows snapped to the cell rows of 0.27 um
blocks                              708,830 um2, 54% of the core  16 x 44,302 um2
ports                               3,074 on the top edge, 3,246  every third M5 track (0.144 um), so they span 443
                                    on the bottom edge            and 467 um of the middle two fifths (694.6 um)
=================================== ============================= ===================================================

Track counts are taken as before (section "Soft buffer from slot slices"), with the 25% reduction of the global router. The M6 straps take 14% of M6, and the M7 straps (pairs of 0.288 um every 10.8 um) take 7% of M7.

=================================== ========= ========= ======== ====================
region                              layer     direction tracks   after the reduction
=================================== ========= ========= ======== ====================
channel, 280 um                     M2        along     7,778    5,833
channel, 280 um                     M4        along     5,833    4,375
channel, 280 um                     M6        along     3,763    2,822
over a row of slices, 208.2 um      M6        along     2,797    2,098
over one slice, 212.8 um            M7        across    3,089    2,317
=================================== ========= ========= ======== ====================

M2 is left out of the sums below, since it carries the cells' rails and pins. M4 and M6 give the channel 7,197 tracks along it, and 11,393 with M6 over both rows. The cuts across the channel carry the following nets, counted for the widest of each kind.

=============================================== ======== ============= ======================
cut across the channel                          nets     share of the  share with M6 over
                                                         channel       both rows
=============================================== ======== ============= ======================
outer group to inner group: the outer group's   3,852    54%           34%
copy of the channel (768 data bits and 12
controls) and its two read words (3,072)
middle of an inner group: the same, the group's 7,692    107%          68%
own read words toward its OR tree (3,072) and
its own copy of the channel (768)
inner group to the middle, last OR level of     3,852    54%           34%
the two groups on one side first
inner group to the middle, last OR level of     6,924    96%           61%
all four groups in one gate
=============================================== ======== ============= ======================

The first attempt had 4,112 tracks in its channel of 160 um and 8,308 with M6 over the rows, against about 6,900 nets at its worst cuts (83%). Across the rows, the 3,246 nets of the bottom pins take 64% of the 5,088 M7 tracks over their span of 467 um, and the 3,074 read outputs take 64% of the 4,820 over 443 um. Synthesis gives 76,597 cells and 22,781 registers around the 16 slices, with 12,216 um2 of cells, 2.5% of the channel, so the density of 0.20 spreads them over at least an eighth of it. Its setup estimate is +88 ps. The longest register-to-register nets run about 650 um, from the channel register in the middle to the copy of an outer group and from the OR registers of an outer group to the output registers. In the first attempt 1,000 um of buffered wire took 760 ps at WC, so either fits in the cycle. A group's copy drives its four slices over at most about 350 um, and a slice needs its write word 366 ps before its own clock edge.

The second attempt of the soft buffer on the write channel had constraints of its own. They kept the port budgets of ``syn/ks.sdc`` but counted them from a virtual clock, top_clk, instead of the edge at i_clk. A unit 1.7 mm wide has a clock tree of 700 to 963 ps at WC (first attempt), and the top balances its tree to the registers of every unit, so the registers of the neighbouring units are clocked about as late as those of the soft buffer. Counted from the ideal edge at the port, every output register loses that latency from its budget and every input register must hold for it, which left 960 ps of setup and 864 ps of hold unmet in the first attempt after 35,686 hold buffers. top_clk had a source latency of 830 ps at both corners, the middle of that range, and i_clk the same figure as its ideal latency until its tree was built. The soft buffer now counts its port delays as every unit does, from the clock at one of its flip-flops at each corner (section "Port clock"), and has no constraints of its own.

The second attempt was laid out on an earlier form of the port registers with these settings. In that form a port word could enter a port register whose word left for the channel in the same cycle, and the four group copies of the channel loaded every word and were kept apart by a keep attribute. In the RTL of this document a word enters only an empty port register and each group's copy loads only the words of its own slots, which keeps the copies apart without the attribute (only the copies of the slices' reset carry it), and the soft buffer has not been laid out on it. The attempt ran on two threads (PNR_CORES=2) of a machine shared with other layout, equivalence and simulation runs, at a load average of 40 to 80 on its eight cores. The slice's RTL is unchanged, so its layout is reused. It was laid out again in the same build folder by ``make pnr-unit UNIT=ks_soft_slot`` and gave the figures of the table above. The first call of ``make pnr-layout UNIT=ks_soft_buffer`` ended in global placement after 26 minutes, when the operating system stopped the placement for want of memory (3.4 GB of the machine's 24 GB). The layout was then resumed from the same netlist and settings by the flow's own make call, which is not a make target of the project. A check of the grid after the floorplan found every supply shape of VDD and VSS connected, so the M7 straps join the margins, the rows and the channel.

Global placement converged, with a routing estimate of 1.09 times the target for the top 5% of the die on the horizontal layers and 0.87 on the vertical ones, against 1.43 and 1.09 at the end of the first attempt. The clock tree reaches the registers 879 to 969 ps after i_clk at WC, with a skew of 90 ps. After the repairs of the clock tree stage, setup was met at WC (+0.03 ps, from -564.5 ps before the repair on the path from the channel register to the copy of the far group) and hold at BC (+4.8 ps), so the three paths that failed the first attempt now meet the clock. Global routing did not converge. It levelled off near 170,000 tracks of overflow, a quarter of the first attempt's, and was stopped after about 35 minutes.

A global routing of the placement before the clock tree, run outside the flow with the flow's layers and capacities and two extra passes, left 1,782,118 tracks of overflow after its first routes and 498,451 after the passes, against 5,316,757 after the first routes of the flow, which follow the clock tree and its repairs. The clock tree stage therefore tripled the congestion, most likely through its hold buffers. top_clk has the same latency at both corners, but at BC the tree reaches the registers after about 560 ps, so every output must hold about 270 ps longer than a neighbour with the same tree would ask, and the hold repair added 27,387 buffers. Of these, 14,151 lie in the margin under the read outputs on the top edge and 4,405 just below the upper row. In both, the worst gcells lie along the pin edge of the upper row in the middle of the die (x from 600 to 1,100 um, y from 440 to 520 um), where the read trees, the output registers and the hold buffers of the outputs meet, and the next worst along the pin edge of the lower row. Synthesis also builds the last OR level as one gate of groups 0 to 2 and one of group 3, so the cut to the left of the middle carries the words of two groups (the row of 6,924 nets above).

=========================================== ============================================================
figure                                      second attempt on group copies of the channel
=========================================== ============================================================
die, utilization                            1,736.6 x 758.4 um (1,317,079 um2), 56% with the slices
channel                                     280.0 um
synthesis                                   76,597 cells, 22,781 registers, setup estimate +88 ps
global placement                            converged, overflow 0.0996, 15.0e6 um of wire, worst
                                            slack estimate -0.90 ns
buffers added                               65,420 after placement, 1,620 in the clock tree, 27,387
                                            for hold
cells after the clock tree                  311,625 with 29,743 um2 of cells
clock tree latency, skew                    879 to 969 ps at WC, 90 ps
setup slack at WC after the clock tree      +0.03 ps
hold slack at BC after the clock tree       +4.8 ps (o_cal_rd_data[1403])
global routing                              5,316,757 tracks of overflow after the first
                                            routes, 170,516 on 144,074 gcell edges after
                                            about 57 passes, falling by 0.2% a pass, when
                                            the run was stopped
router violations, hold at BC, sign-off     not reached
flow time                                   2,543 s to the end of the clock tree (1,717 s
                                            of global placement, 612 s of the clock tree
                                            and its repairs), and about 2,100 s of global
                                            routing
=========================================== ============================================================

A trial outside the flow's make targets placed the same netlist at a density of 0.10 by wire length alone, to see whether spreading the cells further relieves the pin edges. The repair after placement then added 116,602 buffers and the clock tree stage 35,061 hold buffers, and its global routing left 5,657,557 tracks of overflow after the first routes and 3,355,464 after the first extra pass, no better than the attempt, so it was stopped. The same trial was meant to let the virtual clock follow the tree at each corner, which did not take effect. The outputs' hold buffers therefore remain the first thing to remove, by a port clock for each corner that follows the tree, which the rule of section "Port clock" now gives, and a last OR level that reduces the two groups on each side before the middle is the second. ks_soft_buffer stays out of PNR_UNITS, and ``make equiv-unit UNIT=ks_soft_buffer`` was not run, as no routed netlist exists.

ks_mapper contains ks_llr_tables (instance ``tables``), so the tables were laid out inside the mapper as well. There the class inputs come from the load command register and the table outputs go to the selected-table registers, and the path through the tables runs from register to register. Laid out alone, the same path runs from input to output and gets the port budgets of both ends, which leaves 617 ps for the class decode and the 32-way table select. It is the latest path of the unit in synthesis, and the routed unit meets setup with 147.9 ps to spare.

The first layout of ks_slot_alloc left its two macros to the macro placer, which stacked them at the left edge of the die in MY and R180, 0.3 um apart, so that the ends of their pin edges met. Detailed routing stopped with 41 violations at those pins (spacing, end-of-line and corner spacing on M4 against the supply bars), with setup and hold met (82.8 ps and 26.1 ps). With the macros set in the grid side by side, at a pitch of 43.6 um and each with its pin edge facing open core, the second layout routed without violations.

ks_dec_core (224,100 cells after synthesis and 291 register-file macros, 196 fakeregfile_128x64 and 95 fakeregfile_32x46) did not finish in two attempts of ``make pnr-unit UNIT=ks_dec_core`` on two threads. Its macros were set by a script of the time in columns of one macro size each, in order of name, all in R0 with the pin edge facing a channel of standard cells on its left. Macros within a column are 2.16 um apart, so no row lies between them. In both attempts the floorplan, the power grid, placement and clock tree synthesis finished, and global routing then failed with congestion. The worst region lay around the forwarding stage of that RTL, which selects every read among the posterior memory and four stages of the write pipeline, each a vector of 2,048 bits, and feeds the shifter. After placement in the second attempt, about half of the named cells of the forwarding stage lay in one region of 150 by 175 um that holds the worst spot of global routing, with parts of the posterior, shifter and write logic. Only M6 crosses a macro column from side to side.

======================================= ======================================== ========================================
figure                                  first attempt                            second attempt
======================================= ======================================== ========================================
core area (um2), utilization            244,802, 40%                             391,836, 25%
placement density                       0.60                                     0.40
macro columns                           full height, channels of 16.0 um         cut into blocks by streets of 12 um, channels of 22.3 um
global placement                        748 s                                    331 s
setup slack at WC after the clock tree  +30.3 ps (estimated wires)               +23.3 ps (estimated wires)
hold buffers added                      24,030                                   26,953
global routing                          885,111 tracks of overflow after 9 of    344,026 tracks of overflow at the end, 9.7% of the die above what detailed routing can fill, 175% at the worst spot (145.9, 302.1)
                                        30 repair passes, when it was stopped
======================================= ======================================== ========================================

The first attempt was stopped during the repair passes of global routing, as its overflow fell by about 1% a pass. The power grid of the second attempt has 187 M2 rail segments beside macros, most of them in the streets, with no via up within two strap pitches, which the router reports as a warning, against 16 in the first. Both attempts were made on the core before it was built of lane slices, and their settings have given way to the floorplan of the core built from its blocks (section "Leaf blocks"). The forward select, the posterior memory and the write stages now lie in the slices, 256 bits in each (decoder design, section "Floorplan").

Soft buffer with one read tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The soft buffer now has one read port, which loads and calibration share, and one read tree. Each group of four slices ORs the word of its addressed slice into a group register, each side ORs its two groups into a side register, and the output register takes the OR of the two sides onto the one read bus (``o_rd_data``, 1,536 bits), with a data-valid strobe for each client. The slice takes one read request and returns one data-valid strobe with its word. The section "Soft buffer from slot slices" above gives the earlier attempts, whose figures are not repeated here.

The slice was laid out again on this RTL by ``make pnr-unit UNIT=ks_soft_slot`` with the settings of ``syn/ks_soft_slot/config.mk`` on three threads, and ``make equiv-unit UNIT=ks_soft_slot`` proved its routed netlist equal to the RTL (exit 0, 2.6 s of checker time). Laid out again under its own constraints of the port clock rule (``syn/ks_soft_slot.sdc``), and again before the small build's size, it gave the same figures.

=============================== ====================================================
figure of the routed slice      value
=============================== ====================================================
cells after synthesis           3,923 with the 6 macros, 794 registers, setup estimate
                                +501 ps
die, utilization                212.8 x 208.2 um (44,301 um2), 41%
cells after layout              12,746, with the 6 macros (17,959 um2)
setup slack at WC               438.3 ps
hold slack at BC                19.4 ps
setup slack at BC               603.7 ps
hold slack at WC                63.2 ps
router violations, opens        0, 0
flow time                       67 s from the floorplan to the final report, 10 s of
                                global routing and 24 s of detailed routing, and
                                20 s for the abstract
=============================== ====================================================

The abstract blocks M1 to M5 over the whole slice and has 2,327 signal pins, every one on M5 along the top edge, which faces the channel in the parent. They take 57% of the 4,433 M5 tracks of that edge.

=============================== ======== ===================================================
pins of the slice abstract      count    place on the top edge (x in the slice's own frame)
=============================== ======== ===================================================
o_rd_data                       1,536    20 to 192 um, between and beside the three macro columns
i_channel_data                  768      31 to 182 um, beside the pin edge of each plane's column
controls and addresses          23       76 to 133 um (write, replica, read, two addresses of 8
                                         bits, reset, clock, read strobe, write-busy flag)
=============================== ======== ===================================================

Floorplan
^^^^^^^^^

The 16 slices stand in two rows of eight facing the write channel, the lower row in R0 and the upper row in MX, as before, so a slice's pin x is the same in both rows. A group takes two neighbouring columns. Slots 4g and 4g+1 stand above each other in column 2g and slots 4g+2 and 4g+3 in column 2g+1. Synthesis builds the group OR of each bit from two gates, one of which takes one of the pairs 4g and 4g+1 or 4g+2 and 4g+3, while the other takes the other pair and the first gate's output. In the netlist of ``make synth-unit UNIT=ks_soft_buffer`` this holds for 6,143 of the 6,144 group bits, so the first OR level of each pair lies across the channel in its own column and one word per group crosses between the columns. Groups 0 and 1 (side 0, slots 0 to 7) fill the left half of the rows and groups 2 and 3 the right half, so each side's OR is taken within its half and one side word crosses the middle of the die. The read bus leaves on the top edge and every other port on the bottom edge, both over the middle two fifths of the die at every third M5 track, as before.

Tracks are counted at the pitches of the platform's tracks (M2 seven tracks to a cell row of 0.27 um, M3 36 nm, M4 and M5 48 nm, M6 and M7 64 nm), less the straps (M5 6%, M6 14%, M7 6%), and less the 25% by which the global router reduces every layer.

=================================== ========= ========= ======== ====================
region                              layer     direction tracks   after the reduction
=================================== ========= ========= ======== ====================
channel, 280 um                     M4        along     5,833    4,375
channel, 280 um                     M6        along     3,762    2,821
channel, 340 um                     M4        along     7,083    5,312
channel, 340 um                     M6        along     4,568    3,426
over a row of slices, 208.2 um      M6        along     2,797    2,098
channel, one column of 212.8 um     M3        across    5,911    4,434
channel, one column of 212.8 um     M5        across    4,177    3,133
channel, one column of 212.8 um     M7        across    3,118    2,339
=================================== ========= ========= ======== ====================

M2, which carries the cells' rails and pins, is left out of the sums. M4 and M6 give the channel 7,196 tracks along it at 280 um and 8,738 at 340 um, or 11,392 and 12,934 with M6 over both rows. A group's copy takes 794 nets from the central registers (768 data bits, the replica, the column, the read column, the write and read bits of its four slots and the reset) and drives 790 nets to each column of its slices. A slice returns 1,537 nets (its word and its strobe).

=============================================== ======== ============== ===================
cut across the channel                          nets     share at 280   share at 340 um
                                                         um (with M6    (with M6 over
                                                         over the rows) the rows)
=============================================== ======== ============== ===================
middle of an outer group: its copy to one       2,326    32% (20%)      27% (18%)
column (790) and the word of one pair (1,536)
outer group to inner group: the outer copy's    2,330    32% (20%)      27% (18%)
feed (794) and the outer group's word (1,536)
middle of an inner group: the outer copy's      4,656    65% (41%)      53% (36%)
feed, the inner copy to one column, the outer
group's word and the word of one pair
the same if synthesis did not OR the pairs      6,192    86% (54%)      71% (48%)
of a column first
inner group to the middle: the feed of one      2,338    32% (21%)      27% (18%)
side's copies (802) and one side word (1,536)
second attempt, middle of an inner group, for   7,692    107% (68%)
comparison
=============================================== ======== ============== ===================

Across the channel, the 2,327 nets of one slice take 23% of the 9,906 tracks of its column on M3, M5 and M7. The read bus of 1,538 pins spans 221 um of the top edge and crosses the upper row on M7, where it takes 63% of the 2,434 tracks over that span, and the 3,246 other ports on the bottom edge span 467 um and take 63% of the 5,137 M7 tracks over the lower row. The longest nets between registers run from the channel register in the middle to the copies of the outer groups (about 650 um), from an outer group's register to its side register (about 430 um) and from the output register across the upper row to the pins (about 250 um). In the first attempt 1,000 um of buffered wire took 760 ps at WC.

=================================== ============================= ===================================================
area                                value                         derivation
=================================== ============================= ===================================================
core at a channel of 280 um         1,734.5 x 756.3 um            8 slices of 212.8 um, 7 gaps of 4 um and a halo of
                                    (1,311,776 um2)               2 um at each end across, and 2 rows of 208.2 um,
                                                                  the channel and margins of 30 um
die at a channel of 280 um          1,736.6 x 758.4 um            core with margins of 1 um
                                    (1,317,079 um2)
core at a channel of 340 um         1,734.5 x 816.3 um            the same with the wider channel
                                    (1,415,848 um2)
die at a channel of 340 um          1,736.6 x 818.4 um
                                    (1,421,274 um2)
blocks                              708,816 um2, 54% and 50% of   16 x 44,301 um2
                                    the core
=================================== ============================= ===================================================

Attempts at the full size
^^^^^^^^^^^^^^^^^^^^^^^^^

For these attempts the soft buffer was synthesized from the slice's abstract by ``make synth-unit UNIT=ks_soft_buffer`` on the RTL of that time. It had 54,312 cells with the 16 slices and 18,038 registers (6,144 in the group registers, 3,072 in the side registers and 1,536 in the output register of the read tree, 3,072 data bits in the port registers and 3,072 in the group copies of the channel), and a setup estimate of +39 ps, on the path from a port register's valid bit to the channel register. It had 3,220 inputs and 1,564 outputs. Its port delays count from the clock pin of its first flip-flop by name at each corner (``syn/ks.sdc``), so the fixed latency of the earlier attempts and its hold buffers at BC are gone.

Two attempts were laid out at the same time, each from a clean worktree of the same commit, before ``syn/sizes.mk`` set the small size, with a build folder of its own, on three threads each. Both lay out the slice first and then the soft buffer from its abstract. They differ only in the channel. The channel of 280 um gives the worst cut 65% of the channel's own tracks, and the channel of 340 um gives it 53% for 8% more die.

=================================== ============================================ ============================================
setting                             attempt A                                    attempt B
=================================== ============================================ ============================================
channel                             280 um                                       340 um
die, core                           ``DIE_AREA`` and ``CORE_AREA`` of            ``DIE_AREA = 0 0 1736.586 818.43`` and
                                    ``syn/config.mk`` (1,736.6 x 758.4 um)       ``CORE_AREA = 1.026 1.08 1735.56 817.35``
                                                                                 on the command line (1,736.6 x 818.4 um)
placement density                   0.20                                         0.20
slice order, pins, grid             as above                                     as above
command                             ``make pnr-unit UNIT=ks_soft_buffer          ``make pnr-unit UNIT=ks_soft_slot`` and
                                    PNR_CORES=3``                                ``make pnr-layout UNIT=ks_soft_buffer
                                                                                 PNR_CORES=3`` with the two areas
=================================== ============================================ ============================================

Neither attempt passed. Placement, the clock tree and the first global routing went as the arithmetic foresaw, and the clock rule left few hold repairs. The repair after global routing then buffered about 40,000 nets that run into or over the slices, and the die could not hold the new wires (attempt A). Setup at WC also missed after the clock tree in both, on the write strobe of the far slice.

=========================================== ============================================ ============================================
figure                                      attempt A, channel of 280 um                 attempt B, channel of 340 um
=========================================== ============================================ ============================================
die, core utilization                       1,736.6 x 758.4 um (1,317,079 um2), 54%      1,736.6 x 818.4 um (1,421,274 um2), 50%
                                            with the slices                              with the slices
cells after synthesis                       54,312 with the 16 slices                    the same
global placement                            converged at iteration 356, 11.0e6 um of     converged, 11.9e6 um of wire
                                            wire, routing estimate of the top 5% at
                                            1.13 of the target horizontally and 0.70
                                            vertically
buffers of the repair after placement       38,344 in 25,432 nets                        38,045 in 26,029 nets
cell area after the clock tree              19,779 um2 (with tap cells), 3.4% of the     21,156 um2, 3.1% of the core
                                            core
clock tree latency and skew at WC           892.8 to 915.2 ps, 22.5 ps                   959.8 to 1,002.7 ps, 43.0 ps
hold buffers                                139 (25 ends)                                92 (27 ends)
setup slack at WC after the clock tree      -21.7 ps, 1 end (g_slot[15].slice/           -89.7 ps, TNS -3,285 ps over 138 ends,
                                            i_channel_write)                             worst at the same pin
hold slack after the clock tree             +11.4 ps                                     +14.3 ps
first global routing, overflow in tracks    2,546,758 after the first routes, then       2,539,570 after the first routes, then
by pass                                     1,191,612, 723,114, 380,842, 171,432,        1,151,760, 655,166, 344,960, 169,630,
                                            75,830, 49,546, 39,222, 31,254, 25,508,      85,391, 61,239, 48,477, 38,874, 31,710,
                                            21,400 and down to 6,655 on 6,626 gcell      25,725 and down to 1,384 on 1,359 gcell
                                            edges after 23 passes, every edge with free  edges after 38 passes, one edge short of
                                            tracks, tightest 116% of what detailed       free tracks, tightest 115%
                                            routing can fill at (174.4, 519.8) um
repair after global routing                 43,142 buffers in 42,724 nets, 31,041 nets   40,202 buffers in 39,804 nets
                                            into or over the slices with slow edges
routing after that repair                   647,780 tracks of overflow left by the       672,427 tracks left by the incremental
                                            incremental routing, then routed anew,       routing, stopped while routing anew
                                            100,872 tracks of overflow, 1% of the die
                                            above what detailed routing can fill, up to
                                            211% at (185.8, 519.8) um, and the flow
                                            stopped for congestion
router violations, sign-off, equivalence    not reached                                  not reached
flow time                                   24 s of floorplan, 867 s of placement        34 s of floorplan, 891 s of placement
                                            (740 s of global placement), 583 s of the    (727 s of global placement), 473 s of the
                                            clock tree and 2,232 s of global routing to  clock tree and about 1,900 s of global
                                            the failure, 4,251 s of ``make pnr-unit``    routing when it was stopped
                                            with the slice and synthesis
=========================================== ============================================ ============================================

The overflow of 2.5 million tracks after the first routes is no measure by itself: the slice alone starts at 197,901 and routes clean. Both attempts came down to a few thousand tracks on edges that still had free tracks, which detailed routing fills in the smaller layouts of this document. The tightest spot of both lies on the pin edge of the upper slice in the first column, where the slice has its densest pins (x of 170 to 190 um in the slice's own frame). The repair after global routing is what failed attempt A. It found 1,675 slew violations and 1,804 long wires, and buffered 31,041 nets into or over the slices for sharper edges, which added 43,142 buffers and a third of the wire demand. Attempt B was stopped when it reached the same routing anew, so that the small build's size could be laid out in its place within the time set for this work.

The setup miss is in the RTL. slot_write_r[15], the write strobe of slot 15, drives the slice's i_channel_write, for which the slice's slow model asks 627 ps of setup, as it enables the 768 registers of the write word. The same register also feeds the write-busy flags in the middle of the die, so the placer sets it between its loads, and the net to slot 15 at the right end of the upper row runs through about 880 ps of buffers. A central copy of that stage for the busy flags, kept apart in synthesis, would let each strobe register stand beside its slice.

To learn whether the full size routes at all, attempt A was resumed after its failure by the flow's own make call with ``SKIP_INCREMENTAL_REPAIR=1`` of the stock flow, which leaves out the repair after global routing. These trials are not make targets of the project and do not count as attempts. The first was resumed from the clock tree of attempt A, and the second from its placement with ``SETUP_SLACK_MARGIN=100`` as well, so that the repair of the clock tree stage aims 100 ps over. In both, global routing converged to a few hundred or thousand tracks on edges with free tracks, and detailed routing ended with no violation. Both miss only setup at WC, on the read word of slot 0 into its group register, where the skipped repair would have sized the gates. The routed netlist of the second was proved equal to its RTL by ``make equiv-unit UNIT=ks_soft_buffer`` in the same worktree, with its 16 slices compared at their pins. That of the first was not kept.

=========================================== ============================================ ============================================
figure                                      first trial, from the clock tree             second trial, from placement, repair of
                                                                                         the clock tree stage 100 ps over
=========================================== ============================================ ============================================
cells after layout                          167,402 with the 16 slices                   167,829 with the 16 slices
global routing, overflow in tracks          that of attempt A, 6,655 after 23 passes     2,535,604 after the first routes, then
                                                                                         1,185,999, 715,955, 367,813, 164,191 and
                                                                                         down to 298 after 38 passes, tightest 108%
detailed routing, violations by pass        15,851, 3,037, 1,587, 1,030, 737, 1, 1,      17,656, 3,528, 1,821, 1,213, 962, 63, 3,
                                            then 0                                       3, then 0
setup slack at WC                           -18.3 ps, g_slot[0].slice/o_rd_data[152]     -7.0 ps, g_slot[0].slice/o_rd_data[238]
                                            to group_word_r[0][1][2][152], and -3.8 ps   to group_word_r[0][1][2][238], every other
                                            at a second bit                              end met (the next at +13.2 ps)
hold slack at BC                            11.7 ps                                      10.4 ps
setup slack at BC                           453.3 ps                                     428.0 ps
hold slack at WC                            7.3 ps                                       23.8 ps
router violations, opens                    0, 0                                         0, 0
port clock at WC within the tree            773.2 ps within 694.3 to 819.3 ps            765.8 ps within 697.0 to 809.8 ps
equivalence                                 not run                                      equal (exit 0), 19.8 s of checker time
flow time                                   442 s of global routing, 538 s of detailed   85 s of the clock tree, 152 s of global
                                            routing, 106 s to the final report           routing, 413 s of detailed routing and
                                                                                         149 s to the final report, on a quieter
                                                                                         machine
=========================================== ============================================ ============================================

The failing path of the first trial leaves slot 0 602 ps after the slice's clock pin, by its slow model, and reaches the group register through the two OR gates and six small buffers, 947 ps in all. The write strobe of slot 15, which missed after the clock tree in attempt A, meets setup in both trials.

A third trial kept the clock tree of the second and, after global routing, ran a timing repair alone, without the design repair that had buffered the nets over the slices. It used a hook of the stock flow (``POST_GLOBAL_ROUTE_TCL``) in the build folder, which is not part of the project, with these OpenROAD commands: ``estimate_parasitics -global_routing``, ``repair_timing -setup_margin 20 -hold_margin 0 -repair_tns 100``, ``global_route -start_incremental``, ``detailed_placement``, ``global_route -end_incremental``, ``estimate_parasitics -global_routing`` and ``write_guides`` of the route guide. The repair resized 27,571 cells and added 2,518 hold buffers, and the routing after it left 1,362 tracks on edges with free tracks. This layout of the full size passed ``make pnr-check`` in its worktree, and ``make equiv-unit UNIT=ks_soft_buffer`` proved its routed netlist equal to its RTL (exit 0, 85.8 s of checker time), with its 16 slices compared at their pins. It was made by the flow's own make call from attempt A's placement and not by ``make pnr-unit``, so it is not yet the layout that ``make pnr`` takes.

=========================================== ============================================================
figure of the third trial                   value
=========================================== ============================================================
cells after layout                          170,347 with the 16 slices, 729,688 um2 with the slices
nets routed, unrouted                       198,131, 0
detailed routing, violations by pass        18,338, 3,341, 1,768, 1,188, 938, 49, 5, 3, then 0
setup slack at WC                           117.8 ps
hold slack at BC                            21.1 ps
setup slack at BC                           407.9 ps
hold slack at WC                            19.3 ps
router violations, opens                    0, 0
port clock at WC, BC                        765.1 ps within 697.6 to 814.3 ps, 434.8 ps within
                                            395.8 to 527.1 ps
equivalence                                 equal (exit 0), 85.8 s of checker time
flow time                                   85 s of the clock tree (the second trial's), 566 s of
                                            global routing with the repair, 1,664 s of detailed
                                            routing and 318 s to the final report, on a loaded
                                            machine
=========================================== ============================================================

Full size
^^^^^^^^^

``syn/config.mk`` lays the soft buffer out at its full size with the settings of the third trial, on the floorplan of attempt A. The flow's repair after global routing is left out (``SKIP_INCREMENTAL_REPAIR=1``). A hook before the clock tree stage (``syn/soft_buffer_cts.tcl``) sets its setup repair to aim 100 ps over, so that the floorplan's repair keeps the margin of 0 that it had in the trials. A hook after global routing (``syn/soft_buffer_grt.tcl``) repairs timing alone on the global routes with the commands listed above. From placement on this repeats the second and third trials, and the layout of ``make pnr`` (section "Sign-off run") gave the figures of the third trial to the tenth of a picosecond. Global routing came down from 2,535,604 tracks of overflow after the first routes, as in the second trial, detailed routing ended with 49, 5, 3 and then 0 violations, and the unit had 170,347 cells with its 16 slices. The stages took 470 s of placement, 215 s of the clock tree, 410 s of global routing with the repair and 581 s of detailed routing. The clock tree reached the soft buffer's own flip-flops 730.9 to 806.8 ps after i_clk at WC and 414.4 to 527.1 ps at BC, and the slices' clock pins up to 814.3 ps at WC. The setup margin of 100 ps is kept only through the clock tree stage. The repair after global routing aims 20 ps over. After routing, the path with the least setup slack at WC (117.8 ps) was the write strobe of slot 13 into its slice, the kind of path that missed in attempt A after the clock tree, and the next (162.9 ps) a slice's read word into its group register. Because the design repair after global routing is left out, the flow's final report listed 917 pins above the library's largest transition of 320 ps, the worst at 490.5 ps, at inputs of buffers of the repairs and at read-word outputs of the slices, which ``make pnr-check`` did not limit at the release. The settings now add a repair of slews and loads after global routing (section "Slews and loads") and another on the extracted wires after detailed routing (section "Repair on the extracted wires").

Slews and loads
^^^^^^^^^^^^^^^

``make pnr-check`` limits every pin to the largest transition and capacitance that the libraries give it (section "Layout"), so the 917 pins of the full size above 320 ps must be repaired without the flow's design repair after global routing, whose buffers overfilled the routing. ``syn/soft_buffer_grt.tcl`` therefore repairs slews and loads only on the nets that come within 20% of a limit at WC or at BC on the parasitics of the global routes, with ``repair_design -slew_margin 20 -cap_margin 20`` while every other net is held by ``set_dont_touch``. The nets are taken from ``report_check_types`` at each corner, whose reports stay beside the flow's (``5_1_grt_limits_wc.rpt`` and ``5_1_grt_limits_bc.rpt``). The timing repair of the third trial follows, and the same repair of slews and loads runs again after it, because a resized or buffered path can move a net back over the margin. Each repair is routed incrementally before the next is timed, so that its new nets have wires. The floorplan, the clock tree hook and the timing repair stay as in section "Full size".

The arithmetic before the first run with this repair is below. The slices' abstracts give 2,327 signal pins each, 37,232 in all, on the channel's two edges. The channel's tracks are those of section "Floorplan". Each buffer is a BUFx2 to BUFx8 cell of 0.07 to 0.18 um2 on one row. A buffer splits a net that is already routed, so it adds the wire from the route to its pins and a via stack down to M1, but no new crossing of the channel.

=========================================== ============================================================
item                                        figure
=========================================== ============================================================
slice pins in the channel's edges           37,232 (16 x 2,327), 1,537 of them a slice's read word and strobe
tracks along the channel of 280 um          4,375 on M4 and 2,821 on M6 after the router's reduction
tracks across one column of 212.8 um        4,434 on M3, 3,133 on M5 and 2,339 on M7
channel area, cells before the repair       485,660 um2 (1,734.5 x 280 um), 19,779 um2 of cells (4%)
pins above 320 ps in the last layout        917, at read-word outputs of the slices and at inputs of
                                            buffers of the earlier repairs
read-word nets that cross the channel       12,288 (8 column pairs x 1,536), the worst case of nets
                                            to buffer
buffers at one a net in that worst case     12,288, about 1,400 um2 of BUFx4f, 0.3% of the channel
the flow's design repair, attempt A         43,142 buffers in 42,724 nets, 31,041 of them into or over
                                            the slices
=========================================== ============================================================

The selection bounds the repair to the nets within the margin, so even if every read-word net that crosses the channel needs one buffer the repair adds about a quarter of the buffers of attempt A, and none on the nets that only pass over the slices.

The repair was tried first on the routed slot slice, where it found 27 nets within 20% of a limit after global routing, buffered 11 of them, resized 22 cells, and left no pin within the margin after the timing repair. That was a trial outside the flow's make targets and is not a layout of the project.

The first layout with the repair was started by ``make pnr-layout UNIT=ks_soft_buffer PNR_CORES=3`` from the slice's abstract of ``make pnr-unit UNIT=ks_soft_slot``, on a machine shared with simulations and compilations at a load average of 35 to 60. Synthesis, the floorplan, placement and the clock tree repeated the figures of attempt A and of the later trials (38,344 buffers in 25,432 nets after placement, 139 hold buffers, 2,535,604 tracks of overflow after the first global routes). The stages took 34 s of floorplan, 22 minutes of placement (20.6 of global placement) and 222 s of clock tree. The kernel then ended the router for want of memory (signal 9, at 3.0 GB of the router's own, while the machine's 24 GB were taken), in the parasitics estimate after global routing and before the hook, so this run gave no figure of the repair and is not counted as an attempt. The layout was resumed from the clock tree by the flow's own make call with the same settings, which redoes global routing and every later stage. Since the stages before it give the same layout for the same netlist and settings (section "Full size"), the resumed run stands for a run of ``make pnr-layout``.

The resumed run is the first attempt with the repair. It routed without a violation and met setup and hold at both corners, but ``make pnr-check`` failed it on 11 pins above their transition limit at WC and 1 at BC, from 917 without the repair. Every one is the input pin of a buffer that a repair added (8 by a timing repair and 3 by a repair of slews and loads), where the extracted wires give a slower edge than the estimate of the global routes on which the repair kept its margin.

The second attempt is the soft buffer's layout within the sign-off run of ``make pnr`` (section "Sign-off run"). It keeps the floorplan, the clock tree hook, the timing repair and the first repair of slews and loads, and the last repair, after the timing repair, takes the nets within 30% of a limit instead of 20%, so that the buffers that the timing repair added are repaired with room for the slower edges of the extracted wires. Counted on the limit reports of the first attempt after its timing repair, 9,245 pins at WC and 528 at BC lie within 30% of their limits, against 1,788 and 229 within 20%, so the last repair works on up to about five times as many nets as in the first attempt (1,505). Each such repair sizes a driver or splits an already routed net with one BUFx2 to BUFx8 cell of 0.07 to 0.18 um2, which adds at most about 1,700 um2 of cells to the 729,688 um2 of the first attempt and a via stack and local wire a buffer, but no crossing of the channel, whose M4 and M6 tracks the first attempt's global routing left with free tracks on every edge.

=========================================== ============================================================
figure of the first attempt                 value
=========================================== ============================================================
first repair of slews and loads             7,793 nets within 20% of a limit, 6,694 buffers in 6,690
                                            nets, 3,120 cells resized
timing repair                               560 ends below the setup margin, 30,932 cells resized,
                                            2,548 hold buffers
second repair of slews and loads            1,505 nets, 1,193 buffers, 1,026 cells resized
global routing after the repairs            5,618 tracks over on 4,378 gcell edges, all with free
                                            tracks
detailed routing, violations by pass        21,804, 5,492, 3,643, 2,451, 1,809, 83, 51, 12, then 0
cells after layout                          178,264 with the 16 slices, 730,123 um2 with the slices
nets routed, unrouted                       206,048, 0
setup slack at WC                           93.5 ps
hold slack at BC                            20.1 ps
setup slack at BC                           406.8 ps
hold slack at WC                            14.9 ps
router violations, opens                    0, 0
pins above their transition limit           11 at WC, the worst 367.8 ps at the input of rebuffer54423
                                            (320 ps), and 1 at BC, the same pin at 321.0 ps
pins above their load limit, fanout         0 and 0 at both corners, no fanout limit set
port clock at WC, BC                        760.1 ps within 725.3 to 812.0 ps, 432.6 ps within
                                            412.1 to 526.7 ps
slice models                                16 of 16 slow at WC, 16 of 16 fast at BC
equivalence                                 equal (exit 0), 43.7 s of checker time
                                            (``make equiv-unit UNIT=ks_soft_buffer``), and the slice
                                            equal (``make equiv-unit UNIT=ks_soft_slot``)
flow time                                   2,535 s of global routing with the repairs (much of it
                                            stalled while the machine ran short of memory), 1,161 s
                                            of detailed routing and 433 s of the final report
=========================================== ============================================================

The pins lie above the margin only after extraction, so the same selection is now made again on the extracted wires of the detailed routes, with a routed repair of those nets (section "Repair on the extracted wires").

Repair on the extracted wires
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The repairs after global routing keep their margins on the estimate of the global routes, and every pin that the attempts above left over 320 ps came out slower only on the extracted wires. ``syn/soft_buffer_eco.tcl``, a hook after detailed routing, therefore extracts the routed layout with the platform's extraction rules, as the final report does, and takes the nets within 10% of a transition or capacitance limit at WC or at BC from ``report_check_types`` on those parasitics. It repairs them with ``repair_design -slew_margin 10 -cap_margin 10`` while every other net is held by ``set_dont_touch``, places the new cells, routes the nets of every new, resized or moved cell again by incremental global and detailed routing, and extracts once more. It stops when no net is left within the margin, after three rounds at most, and a net still over a limit is left to ``make pnr-check``. The limit reports of each round stay beside the flow's (``5_2_route_eco_limits_<round>_wc.rpt`` and ``_bc.rpt``). The hook runs in the soft buffer alone, the one unit without the flow's repair after global routing.

The arithmetic below was written before the first layout with the hook. It comes from the routed layout of the port drive and load run, made again by ``make pnr-unit UNIT=ks_soft_buffer`` on the same netlist and settings, which repeated its figures to the tenth of a picosecond (330.4 ps at WC in the final report), and from its detailed routes extracted outside the flow's stages. No macro, pin, floorplan or earlier setting changes, so the tracks and areas of section "Floorplan" stand.

=========================================== ============================================================
item                                        figure
=========================================== ============================================================
pins within 10% of 320 ps after detailed    5 at WC, the worst 324.4 ps at the input of rebuffer81153,
routing, extracted                          and none at BC, each the input of a repair's buffer
pins within 20% and 30%                     52 and 1,042 at WC, 10 and 58 at BC
pins within 30% of their load limit         none at either corner, the nearest 35.4 fF of 92.2 fF
repair                                      5 nets, each a resized driver or one more buffer of 0.07
                                            to 0.18 um2, about 1 um2 against 731,002 um2 of cells
nets routed again                           the 5 nets, the new buffers' nets and the nets of any
                                            moved cell, in a channel whose cells take 4% of its area
final report against the hook's extraction  330.4 ps in the final report against 324.4 ps after
                                            detailed routing on the worst pin, so the margin of 10%
                                            (288 ps) covers about five times that difference
=========================================== ============================================================

The hook was tried first on a copy of that routed layout, outside the flow's make targets. Its first round took the 5 nets, resized 5 drivers and inserted 5 buffers, routed 10 nets again in one pass of detailed routing (77 violations, then 0), and its second round found no net within the margin. Extracted again, the slowest pin was 287.2 ps at WC and 267.5 ps at BC, with no wiring fault or design-rule violation, 129.0 ps of setup slack at WC and 15.9 ps of hold slack at BC, in 182 s. That trial is not a layout of the project.

In ``make pnr-unit UNIT=ks_soft_buffer``, and again within ``make pnr`` (section "Run with the routed repair"), the hook gave the same figures as the trial. Its first round took the same 5 nets and routed 10 nets again, and its second round found none within the margin, in about 3 minutes of the 9 minutes of detailed routing. The final report's extraction, with the fill cells in, gave the slowest pin 291.6 ps at WC and 270.3 ps at BC, and the unit passed ``make pnr-check``.

Small build's size
^^^^^^^^^^^^^^^^^^

The requirements let a block past 40,000 cells be laid out at a reduced size. After both attempts at the full size missed, and until the settings of section "Full size" were taken into ``syn/``, ``make pnr`` laid the soft buffer out at the small build's size of 4 slots and 2 ports from the same RTL, constraints and config, with the parameters NUM_SLOTS=4 and NUM_PORTS=2 in synthesis, layout and the equivalence check (``syn/sizes.mk``, which now sets no reduced size). Synthesized so, it had 24,080 cells with its 4 slices and 7,860 registers, one read group and one side, and a setup estimate of +28 ps. It had 1,624 inputs and 1,548 outputs.

The four slices stood in two rows of two around the same channel of 280 um, slots 0 and 1 in the first column and 2 and 3 in the second, in a die of 435.7 x 758.4 um (330,433 um2, core 327,940 um2) whose blocks take 54% of the core. The one group's copy and its OR lie in the channel between its columns, where the cut carries the copy's drive to one column (790 nets) and the word of one pair (1,536), 32% of the channel's 7,196 tracks on M4 and M6. The middle two fifths of this narrow die (174 um) cannot hold the pins at every third M5 track, so ``syn/soft_buffer_pins.tcl`` widens each edge's span to 1.1 times what its pins take, 244 um for the 1,538 read pins on the top edge and 256 um for the 1,634 others on the bottom edge. They cross the rows on M7, where they take 63% of the tracks over their spans as in the full size. The longest nets between registers are about 400 um.

This layout was run in a worktree of its own with a build folder of its own, by ``make pnr-unit UNIT=ks_soft_buffer PNR_CORES=3``, which laid out the slice again (the figures of the slice above) and then the soft buffer from its abstract, after attempt B was stopped and while attempt A went on. It passed ``make pnr-check``, with each slice timed by its slow model at WC and its fast model at BC, and ``make equiv-unit UNIT=ks_soft_slot`` and ``make equiv-unit UNIT=ks_soft_buffer`` proved both routed netlists equal to their RTL (exit 0), the soft buffer's with its 4 slices compared at their pins and the parameters of its size in the reference. Laid out once more from the branch that adds it to PNR_UNITS, after the merge of the equivalence job that checks every unit with x free, it gave the same figures in 587 s of ``make pnr-unit`` on a less loaded machine, and both checks passed again.

=========================================== ============================================================
figure of the small build's size            value
=========================================== ============================================================
die, utilization                            435.7 x 758.4 um (330,433 um2), 54% with the slices
cells after layout                          58,583 with the 4 slices, 184,179 um2 with the slices
clock tree latency at WC, BC                544.1 to 608.7 ps, 317.3 to 362.8 ps (7,856 flip-flops)
port clock at WC, BC                        553.6 ps, 340.8 ps, the flip-flop of cal_req_r[0]
buffers                                     4,257 after placement, 1,336 for hold after the clock
                                            tree (342 ends), 5,586 after global routing
global routing, overflow in tracks by pass  252,965 after the first routes, then 41,652, 17,159, 8,484,
                                            4,212, 2,943, 2,362, 2,044 and down to 39 after 26 passes,
                                            all with free tracks, tightest 102% at (174.4, 519.8) um;
                                            after the repair 10,486, and 844 tracks on edges with free
                                            tracks at the end
detailed routing, violations by pass        5,052, 777, 405, 204, 152, then 0
setup slack at WC                           243.2 ps
hold slack at BC                            14.6 ps
setup slack at BC                           497.2 ps
hold slack at WC                            40.3 ps
router violations, opens                    0, 0
flow time                                   7 s of floorplan, 66 s of placement (44 s of global
                                            placement), 64 s of the clock tree, 89 s of global
                                            routing, 61 s of detailed routing and 43 s to the final
                                            report, 330 s in all, and 499 s of ``make pnr-unit``
                                            with the slice and synthesis
equivalence                                 ks_soft_buffer equal, 5.9 s of checker time (6.7 s of
                                            ``make equiv-unit``), ks_soft_slot equal, 1.7 s
=========================================== ============================================================

Leaf blocks
~~~~~~~~~~~

A unit too large to lay out whole is built from leaf blocks, one level deep, which are placed by the stock flow's block mechanism. ``syn/blocks.mk`` names the blocks of each parent, and ``syn/config.mk`` gives the flow these names as BLOCKS. A block is laid out from its own config, ``syn/<block>/config.mk``, and under the name ``<parent>_<block>``, where the parent's flow looks for its abstract. ``make pnr-unit UNIT=<parent>`` first runs ``make pnr-unit`` for each block, which must pass the checks of ``make pnr-check`` on its own and then writes the block's abstract (``make pnr-abstract``): a LEF view and a timing model for each of three corners, typical (TT cells), slow (the block's WC libraries) and fast (its BC libraries). The parent is then synthesized with each block kept as an instance, a black box timed by its slow model, and laid out with the blocks as macros. ``make pnr-layout UNIT=<parent>`` lays out the parent alone from the abstracts at hand.

=============================== ===========================================================
rule                            setting
=============================== ===========================================================
leaf                            M2 to M5 under its own grid (section "Layers and power grid of a leaf block")
parent over a block             routes on M6 and M7 only; its M6 straps take the block's M5 straps through a grid of each block (``syn/pdn.tcl``), and its own M5 straps stay 2 um off the block
timing models in the parent     each block's slow model at WC and fast model at BC; the stock rules' typical model is left out
synthesis of the parent         each block a black box with its slow model
equivalence of the parent       each block compared at its pins, as a macro; the block proved alone by ``make equiv-unit UNIT=<block>``
=============================== ===========================================================

For each block of a parent, ``make pnr-check`` reports the number of instances and the number of them whose library at WC was the block's slow model and at BC its fast model, as read back from the timing of each corner (``signoff_model_<block>_<corner>.rpt``). ``syn/pnr_check.py`` fails the parent unless each named block is placed and every instance was timed by both models, so the hold report of the fast corner is known to use the fast models.

============================== ===========================================================
figure                         rule
============================== ===========================================================
block_<block>                  at least one instance of each block of the parent
block_<block>_slow_wc          every instance timed by ``<block>_slow.lib`` at WC
block_<block>_fast_bc          every instance timed by ``<block>_fast.lib`` at BC
============================== ===========================================================

The mechanism was first tried on units that had been laid out flat, with ks_llr_tables as a leaf block of ks_mapper, from a copy of the settings outside the project that named that pair in the block list. The leaf routed to M5 with 147.4 ps of setup slack at WC and 37.5 ps of hold slack at BC (16,328 cells, a die of 5,762 um2, no router violation). Its abstract took 229 s, nearly all of it in the three timing models. The mapper around it (55,993 cells with the block, a die of 27,782 um2) passed every check in 278 s of flow time, with 44.1 ps of setup slack at WC and 24.6 ps of hold slack at BC, all supply shapes connected and the block timed by its slow model at WC and its fast model at BC. Its routed netlist was proved equal to its RTL with the block compared at its pins (``make equiv-unit`` on the same copy, 87 s with the reference). The same sign-off with the block's typical model at BC, as the stock rules give it, reported 29.4 ps of hold slack, 4.8 ps more than the fast model allows, and the check failed with "block ks_llr_tables fast model at bc 0 of 1". This pair is not kept as blocks, and both units stay flat in PNR_UNITS.

The decoder lane slice (ks_dec_slice, 20,151 cells after synthesis, 26 fakeregfile_128x64 and 12 fakeregfile_32x46 macros) was first laid out by ``make pnr-unit UNIT=ks_dec_slice`` in a tall die of 118.7 by 363.7 um (27% utilization), with its macros in five columns all facing left and channels of 12.9 um, and with every port on the top edge (``syn/pins_top.tcl``), which faces the spine in the parent. It did not finish in two attempts. In the first, each macro had M5 straps of its own, as in the flat grid but without M6. These straps join nothing above M5, so the macros were cut off from the core grid, which the slot slice of the soft buffer showed at the same time. The router left violations at the pin edges of three of the four columns of fakeregfile_128x64, where it had reached the pins with vias from M5, and the run was stopped. The second attempt had the leaf grid of ``syn/pdn_block.tcl``, with the core straps over the macros and the obstruction over every pin edge. The violations at the pin edges were gone, but global routing fell short of tracks in the channels just left of the pin edges, most of all where the channel left of the second column meets the streets between its blocks, and the router ended with 939 violations (shorts and end-of-line spacing on M2 to M5), which it put down to more nets than tracks there. The trial of the leaf settings on ks_code_table found the same shortfall beside pin edges under an obstruction, so the obstruction is likely to have taken part of these tracks. The final report then refused the extraction, with 392 faults of the layout. The timing of both attempts was met after clock tree synthesis. The ports were all placed on the top edge. The slice has since been laid out with its pin edges facing wide regions (section "Decoder lane slice in facing columns").

=================================== ============================================ ============================================
figure                              first attempt                                second attempt
=================================== ============================================ ============================================
die, utilization                    118.7 x 363.7 um (43,170 um2), 27%           the same
grid of the leaf                    M5 straps of each macro, cut off from the    core M5 straps over the macros, M5 obstruction
                                    core straps                                  over each pin edge
setup slack at WC after the clock   +40.3 ps (estimated wires)                   +9.6 ps (estimated wires)
tree
global routing overflow             48 tracks, 0.7% of the die above what        4,456 tracks, 4.8% of the die above what
                                    detailed routing can fill, 109% at worst     detailed routing can fill, 136% at worst
router violations                   7,994 after the first pass, 4,307 after      7,406 after the first pass, 939 when the
                                    the fifth, when the run was stopped          router ended after its sixth
flow time                           stopped in detailed routing after about      515 s to the failed final report
                                    9 minutes
=================================== ============================================ ============================================

The routed netlist of the second attempt (``6_final.v``, written before the extraction failed) was proved equal to the RTL by ``make equiv-unit UNIT=ks_dec_slice``, with its 38 macros compared at their pins.

As the slice did not pass, ``make pnr-unit UNIT=ks_dec_core`` stops at it. To learn whether the core assembles, the core was laid out twice by ``make pnr-layout UNIT=ks_dec_core`` from an abstract of the slice's second attempt, written by the flow's abstract step from its routed layout (``ABSTRACT_SOURCE=5_route``, with wires estimated from placement), which is not a make target. Neither run can make the core pass, since its slice failed. The core is synthesized with the spine flat, 66,745 cells and the 10 macros of its schedule copies beside the 8 slices. ``syn/dec_core_floorplan.tcl`` sets the slices in lane order in a row along the bottom of the core with channels of 14.1 um, and spreads the spine's macros along the top of the strip above the row, in which the spine's cells are placed. The row is 1,062 um long, and every slice faces the strip with its ports.

Both runs stopped in global routing. In the first, the strip was 80 um tall and the placement density the platform's 0.60. The clock tree balanced the spine's registers against the registers inside the slices, whose model carries the slice's own clock tree, so the spine launched about 530 ps after the slices' clock pins. A leaf's port budgets count from its clock pin, and the spine's nets into the slices missed setup by 390 ps. The spine's cells gathered in the middle of the strip, and global routing fell short of horizontal tracks there and was stopped after more than 30 repair passes. For the second run the parent's tree is balanced to the blocks' clock pins (``-no_insertion_delay`` in CTS_ARGS), the strip is 160 um tall and the placement density 0.35. Global routing then closed to 411 tracks of overflow. The repair after it found 25,900 nets into or over the blocks with slow edges and added 49,749 buffers, after which the nets were routed anew and the flow stopped with the die too crowded just above the slice tops in the middle of the row. The latest path after the clock tree ran from the input i_load_buffer to the eighth slice. It has the core's input budget of 500 ps, then crosses the row through 760 ps of buffers, and the slice takes 921 ps of setup at that pin, since it too has only its own input budget there. Every core input that goes straight into the slices has the same two budgets in series.

=================================== ============================================ ============================================
figure                              first run                                    second run
=================================== ============================================ ============================================
die, utilization with the blocks    1,064.0 x 450.1 um (478,903 um2), 75%        1,064.0 x 530.0 um (563,939 um2), 64%
strip for the spine, density        80 um, 0.60                                  160 um, 0.35
clock tree balanced to              registers inside the blocks                  clock pins of the blocks
cells after the clock tree          149,710, with 24,349 hold buffers            143,430, with 10,536 hold buffers
setup slack at WC after the clock   -390.0 ps, spine issue register to the       -209.4 ps, input i_load_buffer to the eighth
tree                                eighth slice                                 slice
global routing                      939,281 tracks of overflow at first,         411 tracks of overflow, 0.1% of the die
                                    10,471 after more than 30 repair passes,     above what detailed routing can fill; after
                                    worst in the middle of the strip, when it    the repair, 89,930 tracks with 2% of the
                                    was stopped                                  die above, 157% at worst near (538, 374)
flow time                           about 1,250 s when stopped                   1,304 s to the failure
=================================== ============================================ ============================================

Neither run reached detailed routing, so neither has a sign-off report, router violations, hold slack at BC or a routed netlist for ``make equiv-unit UNIT=ks_dec_core``. A register stage at the core's inputs ahead of the slices, shorter nets between the spine and the slices (the spine between two half-rows, for one), more room above the slice tops, and the slice routed first would be the next steps. They were not tried, and ks_dec_core stays out of PNR_UNITS.

The spine was also laid out alone, by ``make pnr-unit UNIT=ks_dec_spine``, to learn its size and whether it could be a leaf block of its own. Its first layout left the ten macros to the flow's macro placer, which packed two of them 2.9 um apart, and the router ended with 54 violations on M4 at the pins in that gap (setup slack +202.1 ps after the clock tree, 34 tracks of global routing overflow, 172 s of flow time to the final report, which refused the extraction). With the macros set in the grid of ``syn/macro_grid.tcl``, as for the slot allocator, the second layout passed (row ks_dec_spine of the table above, on three threads). It was laid out as a flat unit up to M7, not as a leaf, and is not in PNR_UNITS, since the core takes the spine flat. The equivalence check of that routed netlist ended undecided, and it was not checked again with the setting of section "Equivalence", under which the synthesized spine passes.

Decoder lane slice in facing columns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two attempts above ran short of tracks in the 12.9 um channels, each of which held the pin edge of one macro column and the back of another. Macros block M1 to M3 over their whole area and M4 over all but the pin edge, so within a leaf only M5 crosses a macro column and no horizontal layer does. The slice is therefore laid out again with every pin edge facing a wide standard-cell region. ``syn/dec_slice_floorplan.tcl`` reads the macros and their masters from the netlist and sets them in four columns around two regions. The outer columns are mirrored (MY) so that their pins face inward, and the two inner columns stand back to back, 1.08 um apart, with no row between them. Each memory is cut in order of its bit columns into one part for each region, so the left region holds the macros of lanes 0 to 15 and the right region those of lanes 16 to 31, the two lane groups whose controls the slice already registers apart. Within a region the macros go to the shorter of its two columns, so the two rows of a posterior bit column face each other across the region, and the memories of the tallest macros are placed first, from the top, which faces the spine.

The figures below are of the netlist of ``make synth-unit UNIT=ks_dec_slice`` on the RTL with five sign macros, and of the platform's technology LEF. The packed sign memory of three macros shortens two columns and changes nothing else.

=================================== ================================================================
item                                figure
=================================== ================================================================
fakeregfile_128x64                  26 (16 posterior, 5 Q FIFO, 5 signs), 8.36 x 33.6 um, 210 signal pins on M4 along one long edge, 6.25 pins per um
fakeregfile_32x46                   12 (check state), 6.08 x 16.8 um, 152 signal pins on M4, 9.0 pins per um
macro pins                          7,284, of which 3,642 face each region (13 large and 6 small macros)
macro area                          8,529 um2
column height                       288.2 um at most (macros 2.16 um apart, no row between)
region width                        61.7 um, between two pin edges
top band                            15.3 um between the column tops and the port edge
die, core                           160.0 x 310.0 um (49,600 um2), core 157.9 x 307.8 um
cells and macros                    20,151, 11,397 um2, 23.4% of the core
standard cells                      2,868 um2, about 7.5% of the two regions
ports                               878, all on the top edge, 42.1 um of its 157.9 um on M5
=================================== ================================================================

A leaf routes on M2 to M5. The global router takes 25% off every layer (the platform's layer adjustment), which the figures below include. A vertical layer is counted across the width of a region or of the die, and a horizontal one per um of a region's height or across the height of the top band.

=========== ========== =========== ============== ============================ ===========================
layer       direction  pitch (nm)  tracks per um  in one region                in the top band
=========== ========== =========== ============== ============================ ===========================
M2          horizontal 270 / 7     22.2           16.7 per um of height        255
M3          vertical   36          27.8           1,286                        3,292 across the die
M4          horizontal 48          20.8           15.6 per um of height        239
M5          vertical   48          20.8           963, and 130 over a column   2,463 across the die
=========== ========== =========== ============== ============================ ===========================

M2 keeps six of the seven tracks of a row, since the seventh lies on the rail. A region takes 12.5 pin nets per um of its height from its two 128x64 pin edges, against 32.3 horizontal tracks per um on M2 and M4, so the pin stubs take under 40% of the horizontal tracks beside the edges before cells and other nets are counted. Vertically a region offers 2,250 tracks for its 3,642 pins, or 0.62 a pin, where a channel of the attempts above offered 470 tracks for the 1,500 pins of its column, or 0.31 a pin. Most pin nets end at a register or multiplexer beside their edge, since each region holds every memory of its lanes. The nets that cross between the regions are those of the sign memory, whose words hold every lane, and the controls, which go to both lane groups. They pass through the top band, which has 494 horizontal tracks on M2 and M4.

Four slices side by side take 640 um, so a half row of the core with channels of 12 um between the slices is about 680 um long, and the core with two half rows of 310 um and the spine between them is about as tall as it is wide (section "Decoder core in two half rows").

The slice's ports keep the budgets of ``syn/ks_dec_slice.sdc``, which are those of its place in the core (decoder design, section "Nets between the spine and the slices"). Every slice input comes from a register of the core or the spine, and every slice output leaves a register of the slice. The parent's clock tree is balanced to the clock pin of each slice, and the slice's own tree lies behind that pin, so every output leaves the slice that much later and every path from an input must hold that long. The first attempt below gave each input 60% of the period outside the slice and each output 75%, which its tree of 291 to 569 ps at WC could not meet. The second gives half the period to each side. The commit (W6 to W7) and the flip and parity bits (W5 to W6) are named with these figures on their own lines.

=============================== ============== ==================================================
port                            maximum delay  the slice keeps
=============================== ============== ==================================================
every input                     833.3 ps       783 ps and its own clock tree to its first register or macro pin, after the 50 ps of uncertainty
i_commit_valid, i_commit_column 833.3 ps       the same, to the posterior write register (W7)
every output                    833.3 ps       783 ps from the clock at its pin to the port
o_flip, o_parity                833.3 ps       the same, from the W5 register
every port, minimum             +83.3 ps in,   as in ``syn/ks.sdc``
                                -83.3 ps out
=============================== ============== ==================================================

The first attempt (``make pnr-unit UNIT=ks_dec_slice`` on the RTL before the sign memory was packed, 38 macros) routed without a violation. Global routing left 5 tracks of overflow on 5 gcell edges, none of the die above what detailed routing can fill, and 103% at the tightest spot (85.5, 77.5 um), at the foot of the inner columns. The clock tree of 5,232 sinks took 291 to 569 ps at WC (174 to 325 ps at BC), the macros' clock pins being the earliest. Every output missed setup by about 335 ps, since it leaves its register about 700 ps after the clock at the slice's pin against the 367 ps that a budget of 75% leaves. The hold repair put 14,516 buffers on the paths from the inputs, about 420 ps on each at WC, to cover the tree, which held hold at both corners but left the Q subtract from i_aligned and the forward capture 43 ps short of setup at WC under the input budget of 60%. The second attempt keeps the floorplan and the die and changes only the budgets as in the table above.

The second attempt (``make pnr-unit UNIT=ks_dec_slice`` on the packed sign memory, 36 macros) passed ``make pnr-check``. Global routing left 1 track of overflow on 1 gcell edge, 105% at the tightest spot (62.7, 206.3 um), beside the pin edge of the left inner column, and the router ended without a violation. The hold repair put 11,008 buffers on the paths from the inputs.

The second attempt missed hold at WC by 8.2 ps, on the path from i_aligned[54] to q_r[54]. The input changes 83.3 ps after the clock edge at the port (its minimum delay), while q_r[54] takes the clock 481 ps down the slice's tree at WC, so eight hold buffers carry the path. Ten of the twelve paths nearest to hold at WC start at a port (i_aligned and i_read_address). The hold repair after global routing, which times on the global route's parasitics, ended with this path as its worst at 1.4 ps over, and the extracted wires of the routed layout put it 8.2 ps short. With the flow's default hold margin of 0 nothing was left for that shift. The third attempt (``make pnr-unit UNIT=ks_dec_core``, which lays out the slice before the core) sets a hold margin of 20 ps for the slice (HOLD_SLACK_MARGIN in ``syn/ks_dec_slice/config.mk``) and changes nothing else. The hold repair put 11,971 buffers into it, 963 more than before, and ended 20.0 ps over after global routing. The routed layout has 30.6 ps at WC and 16.6 ps at BC, so the routed wires moved hold by a few picoseconds either way, and the slice passed ``make pnr-check``.

=================================== ============================================ ============================================ ============================================
figure                              first attempt                                second attempt                               third attempt
=================================== ============================================ ============================================ ============================================
port budgets outside the slice      60% on inputs, 75% on outputs                50% on both                                  50% on both
macros                              38 (five sign macros)                        36 (three sign macros)                       36 (three sign macros)
die, core utilization               160.0 x 310.0 um (49,600 um2), 27.4%         the same die, 25.3%                          the same die, 25.4%
cells after layout                  41,973 (13,314 um2)                          36,228 (12,272 um2)                          37,176 (12,364 um2)
global routing overflow             5 tracks, 0.0% of the die above 100%         1 track, 0.1% of the die above 100%          1 track, 0.0% of the die above 100%
router violations, opens            0, 0                                         0, 0                                         0, 0
clock tree latency at WC            291 to 569 ps                                278 to 519 ps (after the clock tree)         278 to 519 ps (after the clock tree)
setup slack at WC                   -335.1 ps, outputs; -43.6 ps from i_aligned  +64.7 ps                                     +68.4 ps
hold slack at BC                    +1.3 ps                                      +7.7 ps                                      +16.6 ps
setup slack at BC                   -15.2 ps                                     +431.6 ps                                    +434.0 ps
hold slack at WC                    +20.2 ps                                     -8.2 ps                                      +30.6 ps
flow time                           284 s                                        516 s                                        201 s
=================================== ============================================ ============================================ ============================================

The flow time is the sum of the stages' own times on three threads of a machine loaded far above its eight cores (a load average of about 16 to 30 for the third attempt). The check now limits setup and hold at both corners, so the second attempt fails it on hold at WC and the third passes. The attempts show that M2 to M5 carry a slice of 32 lanes in this die, with global routing at 105% of capacity at its tightest spot, so the slice keeps 32 lanes and the leaf keeps to M5.

Decoder core in two half rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core is laid out from the slice's abstract with the eight slices in two half rows and the spine's cells and macros in a strip between them. ``syn/dec_core_floorplan.tcl`` sets slices 0 to 3 in R0 along the bottom of the core and slices 4 to 7 in MX along the top, both in lane order from the left, so that every slice turns its port edge toward the strip and lane i lies below lane i + 128. The shifter's level of 128 lanes then runs straight across the strip, and its other levels span at most the half row. The spine's macros stand in a line along the middle of the strip. The parent's clock tree is balanced to the clock pins of the blocks, and each block is timed by its slow model at WC and its fast model at BC (section "Leaf blocks").

=================================== ================================================================
item                                figure
=================================== ================================================================
slice                               160.0 x 310.0 um, 878 ports on the edge toward the strip
half row                            4 slices with channels of 12.0 um between them (6.0 um at the ends), 688.0 um
strip                               688.0 x 120.2 um (82,700 um2)
die, core                           690.1 x 750.3 um (517,800 um2), core 688.0 x 748.2 um
slices                              396,800 um2, 77% of the core
spine                               15,074 um2 of cells and macros in its own layout, 18% of the strip
slice port nets                     106 controls to all eight slices, and 771 nets of one slice each (6,168 in all)
=================================== ================================================================

The parent routes on M2 to M7. Over a slice, whose abstract blocks M1 to M5, it has M6 and M7 only, and its M6 straps (two of 0.288 um with their spacing in every 5.4 um) take 14% of M6. The figures below include the global router's 25% adjustment.

=========== ========== =========== ============== ===================== =====================
layer       direction  pitch (nm)  tracks per um  along the strip       over each half row
=========== ========== =========== ============== ===================== =====================
M2          horizontal 270 / 7     22.2           2,000
M4          horizontal 48          20.8           1,875
M6          horizontal 64          15.6           1,406                 3,120
M7          vertical   64          15.6           8,050 across the die  8,050 across the die
=========== ========== =========== ============== ===================== =====================

The widest horizontal demand is the shifter's. A rotation by s lanes crosses the middle of the row with 8 x s nets in each half row and as many again that wrap from the end of one half row to the start of the other, 32 x s in all. Over the levels of 1 to 64 lanes this gives 4,064 nets of the eight-bit shifter and 508 of the unload's one-bit shifter, 4,572 against 5,282 tracks along the strip and 6,240 on M6 over the two half rows. Vertically, each slice's 878 ports face 7,700 tracks on M3, M5 and M7 in the strip over its width of 160 um.

Every net into a slice leaves a register of the spine or of the core's input stage, and every net out of a slice leaves a slice register, each with half the period outside the slice (section "Decoder lane slice in facing columns"). The longest such net runs from the middle of the strip to the far end of a half row, about 350 um, which takes about 270 ps of buffers at the rate of the earlier core layout (760 ps across about 1,000 um). Every core input reaches the slices through one register of the core, so the core's input budget of 500 ps and the slice's budget no longer sit in series.

The first attempt (``make pnr-layout UNIT=ks_dec_core`` from the abstract of the slice's second attempt, on the RTL with the core's input registers) passed ``make pnr-check``. Synthesis gave 70,673 cells, 20,332 registers and 5 macros beside the 8 slices. The parent's clock tree took 346 to 562 ps at WC to its registers and the clock pins of the slices. The paths from the core's inputs to its input registers needed that much delay for hold, and the hold repair added 53,849 buffers, most of them on these paths. Global routing ended with 305 tracks of overflow on 301 gcell edges, none of the die above what detailed routing can fill, and 107% at the tightest spot (143.6, 427.5 um), at the foot of the upper half row. The router started at 14,194 violations and ended without one. Every supply shape was connected, and each of the eight slices was timed by its slow model at WC and its fast model at BC.

=================================== ================================================ ================================================
figure                              first attempt                                    second attempt
=================================== ================================================ ================================================
slice abstract from                 second attempt of the slice                      third attempt of the slice
die, utilization with the blocks    690.1 x 750.3 um (517,777 um2), 81%              the same die, 81%
strip for the spine, density        120.2 um, 0.35                                   the same
clock tree balanced to              clock pins of the blocks                         the same
clock tree latency at WC            346 to 562 ps                                    289 to 538 ps
cells after layout with the blocks  155,918 (18,733 um2 of cells)                    133,804 (17,114 um2 of cells)
hold buffers                        53,849                                           32,296
global routing overflow             305 tracks, 0.0% of the die above 100%           360 tracks, 0.0% of the die above 100%
router violations, opens            0, 0                                             0, 0
setup slack at WC                   +8.8 ps                                          +144.5 ps
hold slack at BC                    +19.7 ps                                         +18.4 ps
setup slack at BC, hold slack at WC +354.5 ps, +47.9 ps                              +347.3 ps, +50.0 ps
slice models                        8 of 8 slow at WC, 8 of 8 fast at BC             the same
flow time                           1,781 s                                          605 s
=================================== ================================================ ================================================

The flow time is the sum of the stages' own times on three threads of a machine loaded far above its eight cores. ks_dec_core is now in PNR_UNITS, so ``make pnr`` lays out the slice and then the core. The run of ``make -j2 pnr`` in section "Results" repeated the layouts of the slice and the core with the same figures, the core in 3,865 s of flow time on two threads.

The second attempt (``make pnr-unit UNIT=ks_dec_core PNR_CORES=3``) laid out the slice again with its hold margin of 20 ps (the slice's third attempt, section "Decoder lane slice in facing columns"), wrote its abstract and laid out the core from it, with the core's settings unchanged. Synthesis gave 70,678 cells and 20,332 registers beside the 8 slices. The hold repair added 32,296 buffers, 21,553 fewer than the first attempt, and ended 0.1 ps over after global routing, at the core's own hold margin of 0. Global routing ended with 360 tracks of overflow on 357 gcell edges and 105% at the tightest spot (136.8, 428.6 um). The router started at 12,813 violations and ended without one. The core passed ``make pnr-check`` with all four figures. Its latest path at WC runs from i_load_column[1] to the input register load_column_r[3][1], where that of the first attempt ran from i_start_valid to start_r[21].

Equivalence
~~~~~~~~~~~

``make equiv-unit UNIT=<module>`` proves the routed netlist of a unit (``6_final.v``) equal to a reference written from its RTL, with the macros compared at their pins. Every register is free to be matched, so a register that the flow has copied or moved is still proved. An x of the reference is free, so the netlist has to agree with the reference whatever the x holds. The checker's exit code decides. Only exit 0 passes.

One run of ``make -j3 equiv EQUIV_THREADS=2`` checked every routed netlist of the sign-off run (section "Sign-off run"), the 16 units of PNR_UNITS and both leaf blocks, with x free, three at a time on two threads each, and ended with exit 0 after 281 s of wall time. ks_soft_buffer was checked at its full size with its 16 slices compared at their pins, and ks_dec_core with its 8 lane slices. The times below are the checker's own wall time from its report, without writing the reference. The tables after this one are from earlier runs.

=============== ====== ============
unit            result checker (s)
=============== ====== ============
ks_front_end    equal  13
ks_host_master  equal  4
ks_seq          equal  88
ks_ingest       equal  64
ks_top_glue     equal  1
ks_code_table   equal  4
ks_dispatcher   equal  6
ks_llr_tables   equal  16
ks_slot_alloc   equal  16
ks_writeback    equal  21
ks_cal_hold     equal  1
ks_csr_absent   equal  1
ks_calib        equal  185
ks_mapper       equal  46
ks_dec_slice    equal  20
ks_dec_core     equal  68
ks_soft_slot    equal  4
ks_soft_buffer  equal  42
=============== ====== ============

=============== ====================== ============ =====================================
unit            result                 checker (s)  measured by
=============== ====================== ============ =====================================
ks_front_end    equal                  12           ``make -j2 equiv``
ks_code_table   equal                  5            ``make -j2 equiv``
ks_host_master  equal                  4            ``make -j2 equiv``
ks_ingest       equal, x don't care    42           ``make -j2 equiv``
ks_mapper       equal                  37           ``make -j2 equiv``
ks_seq          equal                  54           ``make -j2 equiv``
ks_calib        equal                  about 120    ``make -j2 equiv`` on ks_calib alone
ks_dispatcher   equal                  4            ``make -j2 equiv``
ks_llr_tables   equal                  10           ``make -j2 equiv``
ks_slot_alloc   equal                  9            ``make -j2 equiv``
ks_writeback    equal                  16           ``make -j2 equiv``
ks_cal_hold     equal                  1            ``make -j2 equiv``
ks_csr_absent   equal                  1            ``make -j2 equiv``
ks_top_glue     equal                  1            ``make -j2 equiv``
ks_dec_slice    equal                  12           ``make -j2 equiv``
ks_dec_core     equal, x don't care    66           ``make -j2 equiv``
ks_dec_slice    equal                  18           ``make equiv-unit UNIT=ks_dec_slice``
ks_dec_core     equal, x don't care    68           ``make equiv-unit UNIT=ks_dec_core``
ks_soft_slot    equal                  10           ``make equiv-unit UNIT=ks_soft_slot``
ks_soft_slot    equal                  2            ``make equiv-unit UNIT=ks_soft_slot``, one read strobe
ks_soft_buffer  equal                  6            ``make equiv-unit UNIT=ks_soft_buffer``, 4 slots and 2 ports
ks_dec_spine    equal, x don't care    1,071        synthesized netlist, table below
ks_dec_slice    equal                  23           ``make equiv-unit UNIT=ks_dec_slice``
ks_dec_core     equal                  79           ``make equiv-unit UNIT=ks_dec_core``
ks_dec_core     equal                  90           ``make equiv-unit UNIT=ks_dec_core``
ks_ingest       equal                  43           ``make equiv-unit UNIT=ks_ingest``
=============== ====================== ============ =====================================

The netlist of ks_dec_slice is that of the ``make pnr`` run, the same layout as its second in facing columns (section "Decoder lane slice in facing columns"). The netlist of the earlier layout in five columns, which did not pass, was proved equal as well (42 s). The rows of ks_dec_slice and ks_dec_core measured by ``make equiv-unit`` are the netlists of the slice's third attempt and the core's second (section "Decoder core in two half rows"), each checked on three threads. The core's netlist has 20,319 registers against 21,133 in the reference, as before. A parent's leaf blocks are black boxes in its reference, compared at their pins like the macros, and each block is proved alone. This was tried on the routed ks_mapper with ks_llr_tables as a block (section "Leaf blocks"). The first checks of ks_dec_core, ks_dec_spine and the new ks_ingest ended undecided. The check of the routed ks_dec_core (the layout of section "Decoder core in two half rows", its eight slices compared at their pins) started from i_rst_n held low for two ticks and ended undecided (exit 2) when its budget of 3,000 s ran out, with 129,243 compare points undecided and 814 fewer registers in the netlist than in the reference (20,319 against 21,133). The checks of the routed and the synthesized spine ended the same way, from any state and from a reset, with 805 fewer registers and about 115,000 compare points undecided, among them the shifter's output o_aligned.

These checks did not stall on the registers that synthesis joins. They stalled on reads of flop arrays whose depth is no power of two, at addresses past the last entry. The write tag queue of the spine (ks_dec_qfifo) holds 80 entries and the spine's two rotation memories 160, on ``ks_ram_1r1w`` with flops, and the hard-decision and packet-information queues of the ingest syndrome engine held 6, on ``ks_fifo`` with flops. Each pointer wraps at the depth, so no such read is made in operation, but the reference gives x for it and synthesis may give any value there. With x free the check needs an invariant that keeps each pointer below the depth, and the checker's search does not find one. For a time these three units were therefore checked with an x of the reference taken as don't care, which claims nothing for the values that the RTL leaves as x. The rows marked so in the table above are from that setting and from the RTL before the change below.

The RTL now keeps these reads inside the arrays. The spine reads an address past the last entry of its tag queue or rotation memories with the address's top bit cleared (decoder design, section "Memories"). The syndrome engine's two queues first gained two spare entries to the same end. Behaviour is unchanged: the logs of tb_dec_core, tb_dec_parity_slices, tb_dec_stop_in_flight, tb_sense_path, tb_sense_path_small, the twelve tb_ingest tests, tb_sense_path_props and tb_sense_path_small_props under the simulator are the same, line for line, as on the RTL before the change, and tb_dec_core still measures 4,662 cycles a codeword. The setting was removed, and every unit is checked with x free and from any state. No unit is checked from a reset.

``ks_fifo`` now clears the top bit of a pointer past its last entry in the same way, with the same function of the RAM package as the spine, wherever its depth leaves pointer values unused, so the syndrome engine's two queues are back to six entries. A depth that fills its pointer keeps the plain index, and ``make synth-unit`` gives byte-identical netlists of ks_dec_spine and ks_writeback before and after the change. ks_ingest was then synthesized and laid out by ``make pnr-unit UNIT=ks_ingest PNR_CORES=2 SYNTH_THREADS=2`` on two threads of a machine at a load average of about 40 on its eight cores, and passed its sign-off check. The synthesized row is from the ``make synth-unit UNIT=ks_ingest`` that it runs first. Its flow time was 902 s, the sum of the stages' own times. ``make equiv-unit UNIT=ks_ingest EQUIV_THREADS=2`` proved the routed netlist equal to its RTL with x free (exit 0, about 150 s of wall time with the reference).

============ ======= ========= ========== ======== ======== ======== ======== ==========
ks_ingest    cells   registers cells      setup WC hold BC  setup BC hold WC  DRC, opens
                               (um2)
============ ======= ========= ========== ======== ======== ======== ======== ==========
synthesized  49,998  12,877    7,395      28
routed       57,753  12,877    8,108      285.2    12.2     453.6    67.9     0, 0
============ ======= ========= ========== ======== ======== ======== ======== ==========

The setup slack of the synthesized netlist is the estimate of the layout, and cells after layout are counted without tap and filler cells. The die is 19,036 um2. On the eight-entry queues synthesis gave 7,714 um2 of cells, and the sign-off run gave 13,447 flip-flops, 8,394 um2 of cells and a die of 19,844 um2 (section "Sign-off run"), so the six-entry queues save 570 registers in the port.

The last four rows of the first table are the routed netlists of the current RTL, each checked with x free on two threads (``EQUIV_THREADS=2``). They are the slice and the core of the third run of ``make pnr-unit UNIT=ks_dec_core``, on the ideal edge (section "Results"), then the core laid out again under the port clock and ks_ingest under the port clock (section "Results under the port clock"). Both netlists of the core have 20,319 registers against 21,133 in the reference, as before.

The runs below were made by hand with ``tools/equiv.sh`` on the netlist of ``make synth-unit UNIT=<module>``. The first twelve rows are from the RTL before the change, for ks_dec_core and ks_ingest on the synthesis of the ``make pnr`` run that laid them out first, on three threads of a machine at a load average of 40 to 70. The last four rows are from the current RTL, for ks_dec_core on the synthesis of the ``make pnr-unit UNIT=ks_dec_core`` run below, on two threads at a load average of 40 to 100. The checker's processor time is given beside its wall time.

=================== ================================ ================ ========= ==========
netlist             job                              result           wall (s)  checker (s)
=================== ================================ ================ ========= ==========
ks_dec_shifter      unchanged, no reset              equal            29        19
ks_dec_qfifo        reset, x free                    undecided        600       485
ks_dec_qfifo        reset, x don't care              equal            13        10
ks_dec_spine        reset for 5 ticks, x free        undecided        1,500     1,104
ks_dec_spine        no reset, 4 ticks unseen, x free undecided        1,498     1,091
ks_dec_spine        reset, x don't care              equal            747       306
ks_dec_spine        no reset, x don't care           equal            1,071     253
ks_dec_core         reset, x don't care              equal            743       360
ks_dec_core         no reset, x don't care           equal            1,074     265
ks_ingest           reset, x free                    undecided        2,137     1,688
ks_ingest           reset, x don't care              equal            667       320
ks_ingest           no reset, x don't care           equal            686       317
ks_dec_qfifo        no reset, x free                 equal            11        5
ks_dec_spine        no reset, x free                 equal            443       71
ks_dec_core         no reset, x free                 equal            111       48
ks_ingest           no reset, x free                 equal            303       55
=================== ================================ ================ ========= ==========

The shifter synthesized alone joins its copies of the shift amount and the Z flag as it does in the spine (180 bits of the amount and 8 flags, and 192 unread bits of the amount removed), and it passes the unchanged job. The spine's other parts synthesized alone (ks_dec_issue, ks_dec_write, ks_dec_sched and ks_dec_unload, which holds the second shifter) pass the job with the reset in 5 to 36 s, and only ks_dec_qfifo stalls. The synthesized ks_dec_core has 70,673 cells and the 5 macros of the spine, with its 8 slices as blocks. The routed netlists of that ``make pnr`` run then passed with the don't-care setting, ks_ingest by ``make equiv-unit UNIT=ks_ingest`` (934 s, 241 s of checker time) and ks_dec_core by ``make equiv-unit UNIT=ks_dec_core`` (179 s, 133 s of checker time), with 20,319 registers in the netlist against 21,133 in the reference, as before. The routed spine, which is laid out only on its own, was not checked again.

Every row measured by ``make -j2 equiv`` is from one run of it over PNR_UNITS, on the routed netlists of the ``make -j2 pnr`` run of section "Results", with the job of the document "Tools" that takes x as don't care for ks_dec_core and ks_ingest. It checked the 15 units and the lane slice, two at a time on three threads each, and ended with exit 0 after 217 s of wall time, when the machine had fallen to a load average of about 10. The times in the table are the checker's own wall time from its report, without writing the reference. An earlier run of ``make -j2 equiv`` over the first seven of these netlists (ks_dec_slice, ks_dec_core, ks_ingest, ks_front_end, ks_code_table, ks_host_master and ks_mapper, with PNR_UNITS given on the command line) gave the same verdicts at a load average of about 60, with 324 s for ks_dec_core and 215 s for ks_ingest. Before the don't-care setting, ``make equiv-unit UNIT=ks_ingest`` on the routed netlist of the same run, with x taken as free, ended undecided (exit 2) after 1,602 s of wall time, as no relation between the registers was found. The inner stages of the unit's synthesis run are given to the checker as hints, which guide its search and are not taken as proof. The stages instantiate the macros without defining them, so the job appends the port definitions of the macros to each stage. Without them the checker leaves the hints out on every unit with macros. An earlier check of ks_seq in that state (108,228 cells and 13 macros, from an earlier RTL) was still searching after 26 minutes when it was stopped. The same job on the routed ks_seq above, run once by hand without the hints and with a budget of 900 s, ended undecided (exit 2) with 786 registers unpaired, against 90 s to a pass with them.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make netsim`` runs the top-level test tb_top_single on the synthesized netlist of ks_small (563,790 cells and 341 macros, with the reset registered in ks_top) with the platform's cell models, without their timing, and the macro models of the RTL. Every register and macro word starts unknown. The test's own checks run together with the testbench's assertion that no ready or valid output is high in reset, and with a check bound into the netlist (``dv/gate``) that every valid, ready and interrupt output is known on every cycle out of reset, and wlast on every write beat. The run passed with one job accepted and completed in 19,810 cycles, and the control outputs known on all 19,800 cycles out of reset. It took about 8 minutes on a loaded machine. The run was repeated on the netlist of the second ks_small run above (564,188 cells, with the reset registers of ks_top_glue and the register slave in every region) and passed with the job completed in 19,927 cycles and the control outputs known on all 19,917 cycles out of reset. It was run again on the netlist of the merged RTL (587,547 cells and 364 macros, the run of ks_small at -1 ps above) and passed with the job completed in 19,814 cycles and the control outputs known on all 19,804 cycles out of reset. A fourth run was made on the netlist of the RTL with the count store add split (592,750 cells and 364 macros, the run of ks_small at 2 ps above). It passed with the job completed in 19,814 cycles and the control outputs known on all 19,804 cycles out of reset, as on the merged RTL, since the test leaves calibration disabled. The netlist of the current RTL (632,590 cells and 343 macros, the run "current" of ks_small above) passed ``make netsim`` with the job completed in 19,933 cycles and the control outputs known on all 19,923 cycles out of reset. The job takes more cycles than before, because the front end's register region now answers through the register slave and the decoder core registers its inputs. The netlist with the registered scoreboard lookup (635,483 cells and 343 macros, the run "registered lookup" of ks_small above) passed with the same figures, 19,933 cycles and the control outputs known on all 19,923 cycles out of reset.

A first run of the same check that took o_m_wlast as a control output failed, because wlast is unknown out of reset until the first write beat. AXI only needs it known while wvalid is high, as the check now requires.

Not run
-------

- The equivalence check of the routed ks_dec_spine, which is laid out only on its own and from an earlier RTL (its synthesized netlist passes with x free, section "Equivalence"), of ks_sense_path as a whole, and of ks_large and ks_small.
- Simulation of a routed netlist, or of any netlist other than the synthesized ks_small, and simulation with cell delays.
- Power and IR-drop analysis.
- A limit on fanout in ``make pnr-check``, which neither the platform, its libraries nor the constraints set, and a limit on the transitions at the input pins of the fakeram7 macros, which the timer does not set (section "Layout").
