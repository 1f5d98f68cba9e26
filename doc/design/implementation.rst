Implementation
==============

The block is built for the ASAP7 PDK with one clock, i_clk, at 600 MHz, which is a period of 1666.7 ps. Synthesis maps onto the RVT cells at the slow corner (SS, 0.63 V, 100 C) and onto the fakeram7 and fakeregfile macros of the platform. The macro Liberty files have a single typical corner, which serves at both the slow and the fast corner. The constraints are in ``syn/ks.sdc`` and the layout settings in ``syn/config.mk``. The tool that runs each step and its version are listed in the document "Tools".

Constraints
-----------

Every port other than i_clk has a minimum and a maximum delay. The budget assumes that the logic outside the block spends at most 30% of the period on its side of each port, and that it launches and captures on the same edge of i_clk.

=============================== ============ ==========================================
constraint                      value        meaning
=============================== ============ ==========================================
clock i_clk                     1666.7 ps    600 MHz
clock uncertainty, setup        50 ps        jitter and the rest of the layout margin
input delay, maximum            500.0 ps     30% of the period outside the block
input delay, minimum            83.3 ps      inputs change no earlier than 5% of the period
output delay, maximum           500.0 ps     30% of the period outside the block
output delay, minimum           -83.3 ps     outputs must hold for 5% of the period
=============================== ============ ==========================================

The reset i_rst_n is synchronous and reaches only the data pins of registers, so it is timed like any other input, before placement as well. No register has a reset pin, so there is no recovery check to leave out while the reset net is still unbuffered. The constraints have no timing exception.

A unit that is synthesized alone gets the same budget at its own ports. Inside ks_large many of these ports face a register of the neighbouring unit, so the budget of a unit run is tighter than its place in the block for those ports.

Synthesis
---------

``make synth`` synthesizes ks_large. ``make synth-unit UNIT=<module>`` synthesizes one module of the large build alone, with its default parameters, which are those of the large build. Both write the netlist, the reports and a summary to ``build/syn/<module>``, print the summary and fail when the setup slack is negative. Neither runs in CI.

Registers keep the polarity of the RTL, so the equivalence check can pair them with the registers of the reference. Cells that the platform bars from use are left out, so the layout takes the netlist as it is.

The setup slack is that of the synthesis estimate of the layout. It counts wires by a rough placement, a clock tree, port buffers and the buffers that the layout adds to nets with many readers. In ks_large each decoder core is built once, and the slack comes from a timing of the whole block. The timing report of the netlist with ideal clocks leaves those buffers out, and its slack on the large units is hundreds of picoseconds lower than the estimate. It is used for the paths it lists and not as a result. The layout of ks_dispatcher below shows the estimate on the safe side (12 ps of setup slack after synthesis, 368 ps after routing).

Results
-------

All figures are at the slow corner, for the RTL as committed when this section was written. Cells include the macros. Synthesis spends any spare time on area, so the latest path of a unit ends close to the clock and a slack of a few picoseconds is the normal outcome of a unit that meets it.

=============== ========= ======= ================= ===============================
unit            cells     macros  setup slack (ps)  measured by
=============== ========= ======= ================= ===============================
ks_front_end    16,457    2       1                 ``make synth-unit UNIT=ks_front_end``
ks_host_master  4,369     0       104               ``make synth-unit UNIT=ks_host_master``
ks_seq          92,141    13      5                 ``make synth-unit UNIT=ks_seq``
ks_sense_path   270,776   98      1                 ``make synth-unit UNIT=ks_sense_path``
ks_code_table   3,656     9       8                 ``make synth-unit UNIT=ks_code_table``
ks_mapper       53,256    0       68                ``make synth-unit UNIT=ks_mapper``
ks_dispatcher   10,019    0       13                ``make synth-unit UNIT=ks_dispatcher``
ks_dec_core     200,024   292     12                ``make synth-unit UNIT=ks_dec_core``
ks_writeback    21,453    0       39                ``make synth-unit UNIT=ks_writeback``
ks_large        1,222,394 1,290   5                 ``make synth``
=============== ========= ======= ================= ===============================

The macros of ks_large are 96 fakeram7_256x256 (soft buffer), 9 fakeram7_2048x39 (code table), 805 fakeregfile_128x64 and 380 fakeregfile_32x46, most of them in the four decoder cores.

The latest path of each unit is listed below. Inside ks_large the decoder core, built once, has 18 ps of slack on its reset-gated done valid (i_rst_n to o_done_valid), timed against the budget that the writeback leaves at the core port.

=============== ============================================================= ============================================
unit            latest path                                                   logic
=============== ============================================================= ============================================
ks_front_end    i_wr_resp to jobs_completed_r                                 completed-job counter on a write response
ks_host_master  order_queue rd_ptr_r to o_wr0_data_ready                      write order queue head to a ready output
ks_seq          engine.s2_event_r to engine.s3_r                              event stage of the pass engine
ks_sense_path   port engine.pair_r to engine.chunk_r                          syndrome weight count of a row pair
ks_code_table   image_addr_r to rdata_r                                       register read multiplexer
ks_mapper       i_rst_n to o_csr_rsp                                          reset gate on the register response
ks_dispatcher   g_cores[3].g_buffers[0].state_r to o_start                    buffer state to the start payload
ks_dec_core     u_qfifo read data register to u_write.p4_r                    write phase of the layer pipeline
ks_writeback    half_valid_r to crc.group_r                                   CRC group update
ks_large        core stage_edge_r to u_read.old_message_r                     old check message of the layer read
=============== ============================================================= ============================================

Timing measures in the RTL
--------------------------

The whole-block timing of ks_large counts long wires in full, and synthesis does not make up for them inside a unit. A change in one unit can therefore move the latest path of the block into another. The table lists the paths that have missed the clock in this timing or in a unit run, and how the RTL keeps them short.

=============================================== ============================================================
path                                            measure
=============================================== ============================================================
reset to the completion address skid register   The completion ring addresses of the next post and of the head of the retry queue are summed a cycle ahead from registers, and the issue only picks one by the retry queue level. A retry waits a cycle after the one before it, so that the address of the new head is ready.
load slot to the soft-buffer macro addresses    The macro enables and addresses decode the raw read and write requests. The arbitration outcome reaches only the write grants to the ports, since a refused load or write always targets a slot that is read anyway. The read latency stays at three cycles.
reset to the done valid of a decoder core       Every ks_fifo registers its pop valid, so reset reaches an output through one gate beside one flop. The internal push and pop leave reset out, as reset clears the count and pointers they move.
next page of the writeback DMA                  The page after the current one is summed in two 26-bit halves over two cycles. The first burst of a task waits two cycles for it, and later page crossings are at least eight bursts apart.
=============================================== ============================================================

Every valid and ready output keeps its reset gate, so no port takes a transfer while i_rst_n is low, including the first cycle of a reset.

Layout
------

ks_dispatcher was taken from its synthesized netlist to a routed layout and GDS by the stock OpenROAD-flow-scripts flow, with ``syn/config.mk`` and ``syn/ks.sdc``, as ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk DESIGN_NAME=ks_dispatcher finish`` with the router of the document "Tools" given as OPENROAD_EXE. The slacks are timed on the extracted parasitics of the final layout.

=========================== ===============================
item                        result
=========================== ===============================
cell area, utilization      1631 um2, 45%
router DRC violations       0
antenna violations          0
setup slack, slow corner    368.3 ps
setup slack, fast corner    495.3 ps
hold slack, slow corner     16.4 ps
hold slack, fast corner     31.4 ps
equivalence with the RTL    proved (registers not paired)
=========================== ===============================

The routed netlist was proved equal to the RTL reference with the inner stages of synthesis as hints, with every register free to be matched by the checker.

ks_front_end, which holds two fakeregfile_128x64 macros, was also taken through the flow. It met setup and hold after global routing, but the detailed router left 568 violations on M4 at the pins of one macro, where they sit between the macro edge and the supply wires. A macro halo of 10 um in place of 2 um left 314. A unit with macros needs a pin access fix in its floorplan or power grid before it can pass the layout checks.

Not run
-------

- Place and route of every unit but ks_dispatcher and ks_front_end, and of ks_large.
- Hold at the fast corner, other than for the layout of ks_dispatcher. Synthesis times setup at the slow corner only.
- Equivalence of any netlist other than the routed ks_dispatcher.
- Simulation of a synthesized netlist, and the check that it leaves reset with every control output known.
- Power analysis.
