# Karlstad-LDPC

Karlstad-LDPC is a soft-decision read-recovery subsystem for an all-flash array controller. When the hard-decision path fails on a page, firmware hands the page to this block, which reads both mirrored replicas with three soft planes each, merges them into one set of LLRs and decodes them with a run-time programmable QC-LDPC layered min-sum decoder. The large build has four decoder cores and 128 jobs in flight. The small build has one core and 32 jobs.

```
            AXI4-Lite CSR                         AXI4 master (256-bit)
                 |                                  ^            ^
                 v                                  |            |
   +-------------------------+   descriptors  +-----------+      |
   | front end, tag table    |<---------------|host master|<-----+-------------+
   | rings, interrupt        |--completions-->|           |      |             |
   +-------------------------+                +-----------+      |             |
        | jobs        ^ completions                              | data DMA    |
        v             |                                          |             |
   +-------------------------+  flash requests / responses  +-----------+      |
   | recovery sequencer,     |<---------------------------->| channel   |      |
   | flash request port      |                              | controllers      |
   +-------------------------+                              +-----------+      |
     | slots      ^ reports      | decode jobs                   | sense streams |
     v            |              v                               v (4 x 64-bit)|
   +-------------------------+   +------------+   +----------------------+     |
   | sense path: ingest x4,  |-->| LLR mapper |-->| decoder cores x4     |     |
   | soft buffer, slots      |   | and merger |   | (layered min-sum)    |     |
   +-------------------------+   +------------+   +----------------------+     |
              ^                       ^                    | done              |
              | column view           | load               v                   |
   +-------------------------+   +------------+   +----------------------+     |
   | code table (4 codes x 2)|-->| dispatcher |   | writeback: CRC-32C,  |-----+
   +-------------------------+   +------------+   | data DMA, result     |
                                                  +----------------------+
```

## Features

- Job interface of 64-byte descriptors and 32-byte completion entries in host-memory rings, with a phase bit, descriptor checks and reject causes, and a level interrupt.
- Up to eight recovery passes per job, pass 0 at zero threshold offsets and later passes from a recipe table.
- Sense and transfer requests with per-tag sequence counts, credits, out-of-order responses, per-request timeouts and die blocking after a timeout.
- A soft buffer of one slice per slot with registered requests and one read port and registered read tree that loads and calibration share, calibration first, and four sense stream ports with transfer-id checks on every bank write, short, long, stale and duplicate packet handling, descrambling, zero count and an on-the-fly syndrome weight.
- Replica classification by zero count, syndrome weight and the difference of the two replicas' weights, with weights 0, 1/2, 3/4 and 1 and a saturating 7-bit merge through 32 die-class LLR tables.
- Four run-time loadable codes with two versions each (Z of 128 or 256, up to 16 by 160 base matrix, 640 circulants), swapped under traffic without affecting bound jobs.
- Layered normalized min-sum cores with 256 lanes in eight lane slices around a spine, 8-bit posteriors, compressed 6-bit messages, hazard scoreboard with column-overlap bypass, early stop and double-buffered posteriors.
- CRC-32C check of every decode and 4 KiB data DMA.
- Calibration of the LLR tables: one frame at a time is claimed at dispatch and, when its CRC passes, its soft patterns are counted against the decoded bits per die class, without a second read of the decoder. A derivation turns the counts into new entries by a leading-one log approximation and applies them by a shadow swap between loads.

The specification is [doc/interface.rst](doc/interface.rst) (ports, registers, formats) together with the arithmetic rules in [doc/design.rst](doc/design.rst). The review table is [doc/design_review.rst](doc/design_review.rst), the test plan [doc/testplan.rst](doc/testplan.rst), and open items are listed in [doc/known_issues.rst](doc/known_issues.rst). A C register header is in [sw/include/ks_regs.h](sw/include/ks_regs.h).

## Build and test

```
make -k lint test elab mutants coverage formal
```

This is the command that CI runs (`.ci/run`), and `-k` lets every target run and report after a failure. On a clean clone held to two cores it took 59 minutes, and the test plan's section "Regression run time" gives the time of each target. `make lint` runs Verilator with -Wall and slang on both builds (`ks_large`, `ks_small`), `make test` runs every test of `dv/tests.list` under the simulator and under Verilator, except the large build's tests of `dv/tests_verilator_only.list`, which it runs under Verilator alone (the test plan gives the reason), `make elab` runs the synthesis lint on both builds, and `make mutants` runs the one-line RTL mutants of [doc/mutants.rst](doc/mutants.rst) against their unit tests. `make coverage` measures line and branch coverage of the RTL and the cover points of the test plan from the Verilator runs of `make test` ([doc/coverage.rst](doc/coverage.rst)), and `make formal` runs the proofs of the tag table, the slot allocator and the sequencer's pass bound. The targets that run jobs in parallel take their number from `JOBS`, which defaults to the number of cores. Other targets, outside CI: `make test-full` (every test under both simulators), `make test-one TB=<name>` (with `SIMULATORS=sim` for the simulator alone), `make mutant-proofs` (the equivalence proofs of the mutants that no test can catch), `make fer` (frame-error figures), `make load` (the load tests of `dv/tests_load.list`, with hundreds of jobs each, whose simulator runs take 45 minutes on 2 cores), `make synth` and `make synth-unit UNIT=<module>`, `make pnr` and `make pnr-unit UNIT=<module>` (layout of a unit and its checks, and `make -j N pnr` lays out N units at a time), `make equiv` and `make equiv-unit UNIT=<module>` (equivalence of a routed unit with its RTL) and `make netsim` (the synthesized ks_small in one top-level test). Which tool runs each step, and the versions used, are listed in [tools/README.rst](tools/README.rst).

## Measured results

Every figure names the make target that measured it. Targets are the requirements' figures.

| figure | measured | target | target that measured it |
| --- | --- | --- | --- |
| decoder core, cycles per codeword at 8 iterations on the default code, back to back | 4,662 | at most 5,200 | `make test-one TB=tb_dec_core` |
| decoder core, cycles per codeword at 8 iterations on the adverse-order test codes, back to back, with the bypass (without it, measured before the core was built of lane slices) | 1,060 (1,215) overlapping layers, 1,836 (2,471) column degree 16, 476 (551) Mb of 2, 2,380 (2,535) row degrees 4 and 64 | fewer with the bypass | `make test-one TB=tb_dec_core` |
| large build, codewords a second at 600 MHz, every decode at 8 iterations, steady state over 400 completions | 514,801 (1,165.5 cycles a codeword) | at least 461,538 (5,200 cycles a codeword a core) | `make load` (tb_top_large_load_long) |
| large build, the same run with every stream port at one beat a cycle | 514,801, slots held 16.00 on average and 16 at peak, tready low under a valid beat in 0 of 1,864,800 port cycles | at least 461,538 | `make load` (tb_top_large_load_full_rate_long) |
| large parameter set with 8, 6, 4 and 2 slots instead of 16, the same run at one beat a cycle | 514,798, 514,801, 514,801 and 514,799, every slot held | none (these builds are not shipped) | `make load` (tb_top_large_slots8_load_full_rate_long and the 6, 4 and 2 forms) |
| large build with calibration enabled, over 400 completions, one job in 16 at a budget of 12 iterations so that loads meet claimed frames (mean 8.22 iterations) | 502,253 (1,194.6 cycles a codeword), longest load 283 cycles, 4 of 448 loads held behind calibration reads | at least 461,538, and every load within its columns, latency and one claimed frame's information columns (144 + 11 + 128) | `make load` (tb_top_large_load_cal_long) |
| the same, short form | 513,237 (1,169.0 cycles a codeword), longest load 155 cycles, no load held | the same | `make test-one TB=tb_top_large_load_cal` |
| small build, the same run over 100 completions | 128,701 (4,662.0 cycles a codeword) | at least 115,385 | `make load` (tb_top_load_long) |
| large build at an SNR of 1.8 to 3.0 dB with early stop (mean 3.60 iterations), over 400 completions | 623,777 | none, held by the test streams at 0.9 beats a cycle | `make load` (tb_top_large_load_snr_long) |
| large build at an SNR of 1.8 to 3.0 dB with early stop (mean 3.56 iterations), every stream port at one beat a cycle, over 400 completions | 696,084 (862.0 cycles a codeword), tready low under a valid beat in 0 of 1,379,144 port cycles | none, held by the streams at 864 cycles a codeword | `make load` (tb_top_large_load_snr_full_rate_long) |
| the same with the soft buffer's port registers and group copies (read latency 7), short form | 689,695 (870.0 cycles a codeword), tready low under a valid beat in 0 of 139,192 port cycles | none | `make test-one TB=tb_top_large_load_snr_full_rate` |
| the block's own stream backpressure on codes beyond the full-rate limits (Z of 128 with 8 circulants a column, Z of 256 with 16), every completion and data byte compared with the model | tready low under a valid beat in 528 cycles (small build) and 1,968 (large build) | above 0 | `make test-one TB="tb_top_backpressure tb_top_large_backpressure"` |
| ingest at one beat a cycle on every port with packets back to back, codes at the full-rate limits (12 circulants a column at Z of 256, 6 at Z of 128) | tready never low under a valid beat | never low | `make test-one TB=tb_ingest_rate_limits` |
| large build with replica B sensed 6 to 10 packet times after A, over 400 completions | 514,801, slots held 16.00 on average and 16 at peak | at least 461,538 | `make load` (tb_top_large_load_skew_long) |
| large build with one dead die and one job in eight on it, over 400 completions | 558,067, of which 484,123 for jobs on other dies | at least 461,538 | `make load` (tb_top_large_load_dead_die_long) |
| fixed point against floating-point sum-product at FER 1e-2, one replica | 0.07 dB | at most 0.25 dB | `make fer` |
| fixed point against floating-point sum-product at FER 1e-2, two replicas | 0.06 dB | at most 0.25 dB | `make fer` |
| gain of two equal-quality replicas over one at FER 1e-2 | 2.64 dB | at least 2.5 dB | `make fer` |
| correction rate, good plus misdirected replica against the good one alone | 0.00 % difference | within 1 % | `make fer` |
| sense ingest during back-to-back loads, every port | 1.000 beats a cycle | 0.66 | `make test-one TB=tb_sense_path` |
| mapper load of the default code (144 columns) | 155 cycles | 144 a load, four loads in 5,200 cycles | `make test-one TB=tb_mapper` |
| code commit of the largest image (640 circulants) | 1,272 cycles | at most 1,400 (specification) | `make test-one TB=tb_code_table` |
| setup slack of ks_large at the slow corner, synthesis estimate | 1 ps (1,513,606 cells and 1,306 macros, latest path from the Z select of calibration into a group count) | 0 or more at 600 MHz | `make synth` (outside CI) |
| setup slack of ks_small at the slow corner, synthesis estimate | 47 ps (640,277 cells, latest path from a class register of calibration's claim into its count add) | 0 or more at 600 MHz | `make synth-unit UNIT=ks_small` (outside CI) |
| setup slack of the lane slice and the spine of ks_dec_core, synthesis estimate | 54 ps, 5 ps | 0 or more at 600 MHz | `make synth-unit UNIT=ks_dec_slice` and `UNIT=ks_dec_spine` (outside CI) |
| setup slack of ks_soft_buffer built of 16 slot slices with one read port and one read tree, synthesis estimate (slice) | 39 ps (501 ps) | 0 or more at 600 MHz | `make synth-unit UNIT=ks_soft_buffer` before its layout size was set (and `UNIT=ks_soft_slot`, outside CI) |
| routed ks_front_end, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 144.4 ps, 69.5 ps, 416.6 ps, 8.3 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_front_end` (outside CI) |
| routed ks_code_table, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 104.0 ps, 63.3 ps, 469.6 ps, 13.0 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_code_table` (outside CI) |
| routed ks_host_master, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 324.9 ps, 78.1 ps, 472.0 ps, 2.8 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_host_master` (outside CI) |
| routed ks_ingest, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 240.3 ps, 53.8 ps, 432.0 ps, 10.9 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_ingest` (outside CI) |
| routed ks_mapper, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 353.8 ps, 77.9 ps, 473.6 ps, 6.6 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_mapper` on the read latency of 8 (outside CI) |
| routed ks_seq, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 161.7 ps, 41.4 ps, 381.0 ps, 18.5 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_seq` (outside CI) |
| routed ks_calib, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 306.4 ps, 53.2 ps, 467.0 ps, 21.9 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_calib` on the read latency of 8 (outside CI) |
| routed ks_dispatcher, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 401.6 ps, 78.0 ps, 510.1 ps, 4.7 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_dispatcher` (outside CI) |
| routed ks_llr_tables, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 90.2 ps, 81.1 ps, 351.1 ps, 5.9 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_llr_tables` (outside CI) |
| routed ks_slot_alloc, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 131.2 ps, 86.0 ps, 420.8 ps, 5.8 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_slot_alloc` (outside CI) |
| routed ks_writeback, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 310.0 ps, 56.2 ps, 463.0 ps, 14.6 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_writeback` (outside CI) |
| routed ks_cal_hold, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 524.9 ps, 73.4 ps, 573.8 ps, 10.2 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_cal_hold` (outside CI) |
| routed ks_csr_absent, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 538.2 ps, 67.8 ps, 580.6 ps, 27.0 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_csr_absent` (outside CI) |
| routed ks_top_glue, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 451.4 ps, 57.3 ps, 542.2 ps, 7.7 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_top_glue` (outside CI) |
| clock arrival of ks_front_end's port clock and of its 4,693 flip-flops, at WC and at BC | 220.2 ps within 216.7 to 224.3 ps, 128.1 ps within 122.5 to 130.9 ps | within the flip-flops' arrivals at each corner | `make pnr-unit UNIT=ks_front_end` (outside CI) |
| largest unit clock tree under that rule (ks_dec_core, then ks_seq), latest flip-flop at WC and at BC | 499.9 ps and 302.7 ps, then 350.5 ps and 206.8 ps | none (stated in the interface specification) | `make pnr-unit` of every unit of PNR_UNITS, ks_dec_core by `make pnr-layout` (outside CI) |
| routed ks_dec_slice, the lane slice of the decoder core as a leaf block on M2 to M5 with a hold margin of 20 ps: setup and hold slack at WC, setup and hold slack at BC, router violations | 68.4 ps, 30.6 ps, 434.0 ps, 16.6 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_dec_core` (outside CI) |
| routed ks_dec_core from eight lane slices in two half rows around the spine, from the slice of the row above, port delays counted from the clock at its registers: setup and hold slack at WC, setup and hold slack at BC, router violations | 16.5 ps, 45.5 ps, 340.5 ps, 11.9 ps, 0 | 0 or more for each slack, 0 | `make pnr-layout UNIT=ks_dec_core` after `make pnr-unit UNIT=ks_dec_core` (outside CI) |
| clock arrival of ks_dec_core's port clock and of its 20,319 flip-flops, at WC and at BC | 459.6 ps within 447.4 to 499.9 ps, 280.9 ps within 270.2 to 302.7 ps | within the flip-flops' arrivals at each corner | `make pnr-layout UNIT=ks_dec_core` (outside CI) |
| equivalence of the routed ks_dec_slice and ks_dec_core of the rows above with their RTL, x of the RTL free | both proved equal (exit 0) | every netlist proved, exit 0 | `make equiv-unit UNIT=ks_dec_slice` and `UNIT=ks_dec_core` (outside CI) |
| `make pnr` over the 15 units of PNR_UNITS (ks_dec_core with its lane slice), one run | 15 of 15 units passed `make pnr-check` as it then was (setup at WC and hold at BC), 5,942 s of wall time at two units at a time. Under the present check, which also limits setup at BC and hold at WC, its lane slice fails with -8.2 ps of hold slack at WC | every unit passes | `make -j2 pnr PNR_CORES=2` (outside CI) |
| `make equiv` over the routed netlists of that run (the 15 units and the lane slice), one run | 16 of 16 proved equal (exit 0), ks_dec_core and ks_ingest with x of the RTL taken as don't care, on the RTL before their reads were kept inside their flop arrays, 217 s of wall time | every netlist proved, exit 0 | `make -j2 equiv` (outside CI) |
| routed ks_soft_slot, the slot slice with one read strobe as a leaf block on M2 to M5: setup and hold slack at WC, setup and hold slack at BC, router violations | 438.3 ps, 63.2 ps, 603.7 ps, 19.4 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_soft_slot` (outside CI) |
| routed ks_soft_buffer at the small build's size (4 slots, 2 ports) from its slot slice: setup and hold slack at WC, setup and hold slack at BC, router violations | 243.2 ps, 40.3 ps, 497.2 ps, 14.6 ps, 0 | 0 or more for each slack, 0 | `make pnr-unit UNIT=ks_soft_buffer` (outside CI) |
| equivalence of the routed ks_soft_slot and ks_soft_buffer of the two rows above with their RTL | both proved equal (exit 0), 2 s and 6 s of checker time | every netlist proved, exit 0 | `make equiv-unit UNIT=ks_soft_slot` and `UNIT=ks_soft_buffer` (outside CI) |
| routed ks_dec_spine laid out alone, before its schedule copies were packed: setup slack at WC, hold slack at BC, router violations | 289.9 ps, 16.8 ps, 0 | 0 or more, 0 or more, 0 | `make pnr-unit UNIT=ks_dec_spine` (outside CI) |
| ks_soft_buffer at its full size of 16 slots and 4 ports, best of two attempts on one read tree: setup slack at WC after the clock tree, global routing overflow | -21.7 ps, 6,655 tracks after the first routing, then 100,872 tracks after the repair of global routing added 43,142 buffers, where the flow stopped | 0 or more, converged with no router violation | `make pnr-unit UNIT=ks_soft_buffer` at 16 slots, before its layout size was set (outside CI) |
| ks_small netlist in tb_top_single from unknown registers | passed, control outputs known on 19,923 cycles out of reset | passes | `make netsim` (outside CI) |
| mutants killed or proved equivalent | 45 of 46 (5 by proof), 1 waived as equivalent at the shipped slot counts | every row, at most 2 waived | `make mutants` |

The figures of `make load` were measured under the simulator alone (`make load SIMULATORS=sim`, 12 runs passed) on the RTL before the soft buffer took its port words into port registers and its read latency rose from 5 to 7 cycles, and were not measured again since. The short form of the full-rate run above was run on the current RTL. No load run holds tready low under a valid beat, because on the default code the ingest keeps up with every port at one beat a cycle. The frame-error figures come from the C model on the AWGN channel of the design document's section "Reference model", 1,200 frames a point on fixed seeds and a grid of 0.025 dB around each crossing, and `make fer` takes about 35 minutes on 3 processes, so it runs outside CI.

PNR_UNITS lists the units that `make pnr` lays out: ks_front_end, ks_code_table, ks_host_master, ks_ingest, ks_mapper, ks_seq, ks_calib, ks_dispatcher, ks_llr_tables, ks_slot_alloc, ks_writeback, ks_cal_hold, ks_csr_absent, ks_top_glue (the logic of ks_top around its units), ks_dec_core and ks_soft_buffer, each of the last two laid out after its leaf block (a lane slice and a slot slice, placed one level deep by the flow's block mechanism). Every unit counts its port delays from the clock at one of its own flip-flops, which follows the unit's tree at WC and at BC, and the leaf blocks count from their clock pin (design document, section "Port clock" of the implementation). Under that rule every unit of PNR_UNITS was laid out again on the current RTL by `make pnr-unit`, one or two at a time (ks_dec_core by `make pnr-layout` from its slice, whose constraints the rule leaves as they were), each passed `make pnr-check` with all four slacks, and `make equiv-unit` proved each routed netlist equal to its RTL with x of the RTL free. `make pnr` and `make equiv` have not been run as a whole under the rule.

`make pnr` lays out the soft buffer at the small build's size of 4 slots and 2 ports (`syn/sizes.mk`), from the same RTL, constraints and config as the full size, as the requirements allow for a block past 40,000 cells, because neither of two attempts at the full size of 16 slots and 4 ports passed. Both placed the slices and built the clock tree with few hold buffers, on one read tree and the port clock. The better one missed setup at WC by 21.7 ps on the write strobe of the far slice, and after its first global routing had come down to 6,655 tracks of overflow, the repair after global routing added 43,142 buffers and the routing that followed stopped with 100,872 tracks of overflow. Trials outside the make targets then routed the full size with no violation, and one with a timing repair alone after global routing passed every check of `make pnr-check` and was proved equal to its RTL, but its settings are not in `syn/`, so `make pnr-unit` has not laid out the full size with them ([doc/known_issues.rst](doc/known_issues.rst)). The design document's section on implementation gives every figure of the layouts and the equivalence checks, and says what was and was not run.

Line and branch coverage is measured by `make coverage`, which runs in CI on the Verilator runs of `make test`. Its last run, on the current RTL, measured 99.8% of lines and 99.2% of branches of the RTL, and [doc/coverage.rst](doc/coverage.rst) gives the run before it (99.9% and 99.3%). The proofs of `make formal`, which also runs in CI, are listed in the design document's section on formal verification. The last full run of `.ci/run`, on a clean clone of commit f847352 with an empty HOME, held to two cores of a machine whose other six cores ran other work, passed in 59 minutes: 241 test runs passed and 0 failed (every test under Verilator, and all but the 21 of `dv/tests_verilator_only.list` under the simulator), no test is listed as a known failure, lint, elab and formal passed, `make mutants` ended with 5 equivalent, 40 killed and 1 waived, and `make coverage` measured 99.8% of lines and 99.2% of branches with every cover point of the test plan reached. After that run the testbench gained the load probes of every top-level test and the soft buffer its layout settings, and `.ci/run` on a clean clone of the later commit 1d3d52e with an empty HOME passed in 17 minutes on all eight cores of an otherwise idle machine, with the same counts, 5 equivalent, 40 killed and 1 waived mutants, and 99.8% of lines and 99.2% of branches. Only documents changed after that run.

The block is not released. [doc/known_issues.rst](doc/known_issues.rst) lists the conditions of a release that fail: the soft buffer is laid out only at the small build's size, and `make pnr` has not been run as a whole since the layout check took limits on setup and hold at both corners.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, with the build lists `ks_large.f` and `ks_small.f` |
| dv/ | reference model (`dv/model`), unit tests (`dv/unit`), top-level testbench (`dv/tb`), netlist checks (`dv/gate`), frame-error runs (`dv/fer`), proofs (`dv/formal`), mutants, test inputs (`dv/cases`) |
| doc/ | specification, design, review table, test plan, known issues |
| syn/ | timing constraints, flow settings, power grid, macro grid and the checks of a routed unit |
| sw/ | register header |
| tools/ | tool commands, versions, the synthesis script and the equivalence job |
