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

All figures are at the slow corner, for the RTL as committed when this section was written. Cells include the macros.

=============== ========= ======= ================= ===============================
unit            cells     macros  setup slack (ps)  measured by
=============== ========= ======= ================= ===============================
ks_front_end    16,422    2       8                 ``make synth-unit UNIT=ks_front_end``
ks_host_master  4,364     0       7                 ``make synth-unit UNIT=ks_host_master``
ks_seq          91,894    13      2                 ``make synth-unit UNIT=ks_seq``
ks_sense_path   271,505   98      -66               ``make synth-unit UNIT=ks_sense_path``
ks_code_table   3,656     9       8                 ``make synth-unit UNIT=ks_code_table``
ks_mapper       52,806    0       44                ``make synth-unit UNIT=ks_mapper``
ks_dispatcher   10,018    0       12                ``make synth-unit UNIT=ks_dispatcher``
ks_dec_core     200,052   292     1                 ``make synth-unit UNIT=ks_dec_core``
ks_writeback    21,389    0       15                ``make synth-unit UNIT=ks_writeback``
ks_large        1,222,384 1,290   -41               ``make synth``
=============== ========= ======= ================= ===============================

The macros of ks_large are 96 fakeram7_256x256 (soft buffer), 9 fakeram7_2048x39 (code table), 805 fakeregfile_128x64 and 380 fakeregfile_32x46, most of them in the four decoder cores.

The latest path of each unit that meets the clock is listed below.

=============== ============================================================= ============================================
unit            latest path                                                   logic
=============== ============================================================= ============================================
ks_front_end    cq_size_r to posting.ahead_r                                  completion ring occupancy
ks_host_master  order_queue rd_ptr_r to o_wr0_data_ready                      write order queue head to a ready output
ks_seq          i_rst_n to o_cpl_valid                                        reset gate on the completion valid
ks_code_table   image_addr_r to rdata_r                                       register read multiplexer
ks_mapper       i_csr_req to tables.shadow_r                                  register write decode into the shadow tables
ks_dispatcher   g_cores[0].g_buffers[0].state_r to o_start                    buffer state to the start payload
ks_dec_core     u_qfifo read data register to u_write.p4_r                    write phase of the layer pipeline
ks_writeback    dest_r to dma.page_next_r[63]                                 64-bit address of the next page
=============== ============================================================= ============================================

Failing paths
-------------

============== =============================================================== ======== ==============================================================
unit           start and end                                                   slack    logic on the path
============== =============================================================== ======== ==============================================================
ks_large       i_rst_n to u_top.u_front_end.posting.aw_slice.out_data_r[33]    -41 ps   reset gate on the ready of the completion address skid buffer, then the retry and issue select, the issued-entry multiplexer and the 27-bit ring address sum (base plus index) into the skid data register
ks_sense_path  i_load_rd_slot[2] to buffer.addr_r[15][1][0]                    -66 ps   load slot compare with the calibration slot, load take, per-slot reading flag, port write grants and hits, then the priority address multiplexer of each of the 32 slot and replica address registers, spread over 96 macros
ks_dec_core    i_rst_n to o_done_valid (core as built once inside ks_large)    -2 ps    reset gate on the pop valid of the done queue, timed against the budget that the writeback leaves at the core port
============== =============================================================== ======== ==============================================================

The ks_sense_path case is a unit run, where i_load_rd_slot has the full input budget. Inside ks_large the slot comes from the mapper, and the path misses by no more than the 41 ps of the block, since that is the latest path there. This run does not show whether it meets. The ks_large and ks_dec_core cases are both the reset gate of a valid or ready output, which the specification requires, placed ahead of further logic in the same cycle.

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
