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
- Read-threshold tracking, disabled by default. Calibration moves a read offset for each die class toward the point where the counted errors on the two sides of the hard threshold balance, and pass 0 and relative recipe entries sense at that offset.

The specification is [doc/interface.rst](doc/interface.rst) (ports, registers, formats) together with the arithmetic rules in [doc/design.rst](doc/design.rst). The review table is [doc/design_review.rst](doc/design_review.rst), the test plan [doc/testplan.rst](doc/testplan.rst), and open items are listed in [doc/known_issues.rst](doc/known_issues.rst). A C register header is in [sw/include/ks_regs.h](sw/include/ks_regs.h).

## Build and test

```
make -k lint test elab mutants coverage formal
```

This is the command that CI runs (`.ci/run`), and `-k` lets every target run and report after a failure. On a clean clone held to two cores of a machine of 8 cores it took 51 minutes and 99.8 minutes of processor time at release 1.0. Since then the top-level tests but four run under Verilator alone, the unit builds take their own compiler levels and the test runner starts the longest work first, and on the current lists the same command took 36.4 minutes and 71.5 minutes of processor time, short of the half hour and the 60 minutes of processor time that CI aims at (known issues). The test plan's section "Regression run time" gives the times of its targets. The targets that run jobs in parallel take their number from `JOBS`, which defaults to the number of cores.

| target | what it runs |
| --- | --- |
| `make lint` | the register header against the register tables of the specification, and Verilator with -Wall and slang on both builds (`ks_large`, `ks_small`) |
| `make test` | every test of `dv/tests.list` under Verilator, and the unit tests and four top-level tests also under the simulator (the top-level tests of `dv/tests_verilator_only.list` run under Verilator alone, and the test plan gives the reason) |
| `make elab` | the synthesis lint on both builds |
| `make mutants` | the one-line RTL mutants of [doc/mutants.rst](doc/mutants.rst) against their unit tests |
| `make coverage` | line and branch coverage of the RTL and the cover points of the test plan, from the Verilator runs of `make test` ([doc/coverage.rst](doc/coverage.rst)) |
| `make formal` | the proofs of the tag table, the slot allocator, the mapper's load end and the sequencer's pass bound |

The other targets run outside CI.

| target | what it runs |
| --- | --- |
| `make test-full` | every test under both simulators |
| `make test-one TB=<name>` | the named tests, under the simulator alone with `SIMULATORS=sim` |
| `make mutant-proofs` | the equivalence proofs of the mutants that no test can catch |
| `make fer` | the frame-error figures |
| `make load` | the load tests of `dv/tests_load.list`, with hundreds of jobs each, whose simulator runs take 45 minutes on 2 cores |
| `make synth`, `make synth-unit UNIT=<module>` | synthesis of ks_large, or of one module |
| `make pnr`, `make pnr-unit UNIT=<module>` | layout of every unit of PNR_UNITS, or of one unit, and its checks (`make -j N pnr` lays out N units at a time) |
| `make equiv`, `make equiv-unit UNIT=<module>` | equivalence of every routed unit, or of one, with its RTL |
| `make netsim` | the synthesized ks_small in one top-level test |

Which tool runs each step, and the versions used, are listed in [tools/README.rst](tools/README.rst).

## Release 1.0

Release 1.0 is the RTL of commit a684765. Each sign-off step below ran as one command on the RTL, constraints, layout settings and scripts of that commit, which stay unchanged up to commit 302801e, where the release's figures were written. The commits between them add testbench checks and tests, let `.ci/run` install the C compiler that the register check calls, and change documents and comments, so `make netsim`, the large build's Verilator-only tests under the simulator and `.ci/run` were run again on the later testbench.

| step | result | target | command (outside CI unless named) |
| --- | --- | --- | --- |
| layout of every unit of PNR_UNITS at its full size, ks_dec_core and ks_soft_buffer from their leaf blocks | 16 units and both leaf blocks passed `make pnr-check`: setup and hold met at WC and at BC, no router violation or open, least setup slack 16.5 ps (ks_dec_core at WC), least hold slack 2.8 ps (ks_host_master at BC), in 36 minutes | every slack 0 or more, no violation | `make -j3 pnr PNR_CORES=3` |
| equivalence of every routed netlist with its RTL, x free | 18 of 18 proved equal (exit 0), in 281 s | every netlist proved | `make -j3 equiv EQUIV_THREADS=2` |
| block insertion delay, latest register of a unit (ks_soft_buffer) | 806.8 ps at WC, 527.1 ps at BC | none (interface specification, section "Timing") | `make -j3 pnr PNR_CORES=3` |
| setup slack of ks_large and ks_small at the slow corner, synthesis estimate | 1 ps and 47 ps | 0 or more at 600 MHz | `make synth`, `make synth-unit UNIT=ks_small` |
| ks_small netlist in tb_top_single from unknown registers | passed, control outputs known on 19,923 cycles out of reset | passes | `make netsim` |
| equivalence proofs of the mutants that no test can catch | 5 of 5 proved, every partition, in 68 minutes | every proof | `make mutant-proofs JOBS=2` |
| frame-error figures | 4 of 4 passed | the requirements' figures (table below) | `make fer` |
| CI on a clean clone with an empty HOME, held to two cores | passed in 51 minutes: 257 test runs passed and 0 failed, lint, elab and formal passed, mutants 5 equivalent, 40 killed and 1 waived, 99.8% of lines and 99.2% of branches | pass within 90 minutes on two cores | `.ci/run` (CI) |

The release is signed off unit by unit, as the tops ks_large and ks_small are not assembled. The soft buffer's layout of the release keeps 917 pins above the library's largest transition, which the layout check of the release did not limit and which must be repaired before tape-out, and the figures of `make load` were measured on an earlier RTL. [doc/known_issues.rst](doc/known_issues.rst) lists these and every other open item.

The RTL since release 1.0 is not released. It mends the release's open items. Its decoder assertions a_finish_once, a_commit_unsquashed and a_clear_pending now check the cycles that their disables skipped. The flash request port serves responses and packet ends in turn, so a packet end waits a bounded number of cycles behind responses (interface specification, section "Timeouts"). The shared FIFO folds pointers past its end, and the ingest's queues hold six entries again. The mapper's load end is proved by `make formal` and checked in every top-level test, and the slot proof assumes that property. Top-level tests send jobs on the largest code through both builds. `make pnr-check` also limits transitions and capacitance at both corners. It adds read-threshold tracking with the relative bit of recipe entries (interface specification, region 0x4, section "Read-threshold tracking"), with its unit tests and its top-level tests on both builds (test plan, section "Read-threshold tracking"), and the decoder core holds the scoreboard entry of its schedule head in a register, looked up a cycle ahead, with no change to its cycles.

Every register region now decodes the word address, so address bits 1:0 are ignored everywhere, and EXOKAY counts as success on descriptor reads and completion writes. The iteration budget is formed once, at the accept (design document, section "Iteration budget"). After a write of CQ_BASE or CQ_SIZE, HALT_CLEAR writes the failed completions as new entries of the new ring (interface specification, region 0x0). The register slave's hold check and the look-back checks of the decoder, the sequencer, the sense path and the code table hold across a reset of one cycle, and the test runner fails a Verilator run whose log reports an error. Calibration adds the weak-band sum of both replicas from registered pair sums. The constraints of every unit drive each input from an x2 buffer and load each output with 10 fF (interface specification, section "Timing"). The soft buffer repairs the nets near a transition or load limit once more on the extracted wires of its detailed routes, and the sense path's own logic is a unit of its own (ks_sense_glue). The layout check also fails a unit with an unclocked register pin, an untimed endpoint or no timed path. `make synth` and then `make pnr` and `make equiv`, with no variable set, passed in a clean clone of the commit that added ks_sense_glue (design document, section "Run with the routed repair" of the implementation): every unit and both leaf blocks met setup and hold at both corners with no router violation, no open and no pin above its transition or capacitance limit, the least setup slack 66.5 ps (ks_llr_tables at WC), the least hold slack 7.6 ps (ks_dispatcher at BC) and the slowest transition 291.6 ps against 320 ps (ks_soft_buffer at WC), and every routed netlist was proved equal to its RTL. `make synth` gives ks_large 2 ps to spare and `make synth-unit UNIT=ks_small` 13 ps, and `make netsim` passed on the RTL before ks_sense_glue. `make fer` and `make load` have not been run on this RTL. Release 1.1 is not signed off: the time of CI on two cores remains open ([doc/known_issues.rst](doc/known_issues.rst)).

## Measured results

Every figure names the make target that measured it. Targets are the requirements' figures.

| figure | measured | target | target that measured it |
| --- | --- | --- | --- |
| decoder core, cycles per codeword at 8 iterations on the default code, back to back | 4,662 | at most 5,200 | `make test-one TB=tb_dec_core` |
| decoder core, cycles per codeword at 8 iterations on the adverse-order test codes, back to back, with the bypass (without it, measured before the core was built of lane slices) | 1,060 (1,215) overlapping layers, 1,836 (2,471) column degree 16, 476 (551) Mb of 2, 2,380 (2,535) row degrees 4 and 64 | fewer with the bypass | `make test-one TB=tb_dec_core` |
| large build, codewords a second at 600 MHz, every decode at 8 iterations, steady state over 400 completions | 514,798 (1,165.5 cycles a codeword) | at least 461,538 (5,200 cycles a codeword a core) | `make load` (tb_top_large_load_long) |
| large build, the same run with every stream port at one beat a cycle | 514,802, slots held 16.00 on average and 16 at peak, tready low under a valid beat in 0 of 1,864,796 port cycles | at least 461,538 | `make load` (tb_top_large_load_full_rate_long) |
| large parameter set with 8, 6, 4 and 2 slots instead of 16, the same run at one beat a cycle | 514,799, 514,798, 514,801 and 514,801, every slot held | none (these builds are not shipped) | `make load` (tb_top_large_slots8_load_full_rate_long and the 6, 4 and 2 forms) |
| large build with calibration enabled, over 400 completions, one job in 16 at a budget of 12 iterations so that loads meet claimed frames (mean 8.21 iterations) | 500,335 (1,199.2 cycles a codeword), longest load 283 cycles, 3 of 448 loads held behind calibration reads | at least 461,538, and every load within its columns, latency and one claimed frame's information columns (144 + 11 + 128) | `make load` (tb_top_large_load_cal_long) |
| the same, short form | 513,237 (1,169.0 cycles a codeword), longest load 155 cycles, no load held | the same | `make test-one TB=tb_top_large_load_cal` |
| small build, the same run over 100 completions | 128,701 (4,662.0 cycles a codeword) | at least 115,385 | `make load` (tb_top_load_long) |
| large build at an SNR of 1.8 to 3.0 dB with early stop (mean 3.61 iterations), over 400 completions | 628,768 | none, held by the test streams at 0.9 beats a cycle | `make load` (tb_top_large_load_snr_long) |
| large build at an SNR of 1.8 to 3.0 dB with early stop (mean 3.63 iterations), every stream port at one beat a cycle, over 400 completions | 690,640 (868.8 cycles a codeword), tready low under a valid beat in 0 of 1,390,016 port cycles | none, held by the streams at 864 cycles a codeword | `make load` (tb_top_large_load_snr_full_rate_long) |
| the same, short form | 670,279 (895.1 cycles a codeword), tready low under a valid beat in 0 of 143,224 port cycles | none | `make test-one TB=tb_top_large_load_snr_full_rate` |
| the block's own stream backpressure on codes beyond the full-rate limits (Z of 128 with 8 circulants a column, Z of 256 with 16), every completion and data byte compared with the model | tready low under a valid beat in 528 cycles (small build) and 1,968 (large build) | above 0 | `make test-one TB="tb_top_backpressure tb_top_large_backpressure"` |
| ingest at one beat a cycle on every port with packets back to back, codes at the full-rate limits (12 circulants a column at Z of 256, 6 at Z of 128) | tready never low under a valid beat | never low | `make test-one TB=tb_ingest_rate_limits` |
| large build with replica B sensed 6 to 10 packet times after A, over 400 completions | 514,799, slots held 16.00 on average and 16 at peak | at least 461,538 | `make load` (tb_top_large_load_skew_long) |
| large build with one dead die and one job in eight on it, over 400 completions | 561,920, of which 487,466 for jobs on other dies | at least 461,538 | `make load` (tb_top_large_load_dead_die_long) |
| fixed point against floating-point sum-product at FER 1e-2, one replica | 0.07 dB | at most 0.25 dB | `make fer` |
| fixed point against floating-point sum-product at FER 1e-2, two replicas | 0.06 dB | at most 0.25 dB | `make fer` |
| gain of two equal-quality replicas over one at FER 1e-2 | 2.64 dB | at least 2.5 dB | `make fer` |
| correction rate, good plus misdirected replica against the good one alone | 0.00 % difference | within 1 % | `make fer` |
| read-threshold tracking of one class from T = 0 on the model's TLC channel at 7.15 dB (replica A alone, tracking registers at reset), counted frames until the first decision that leaves T unchanged, and the offset | 76 counted frames (76 read), settled at -30 | none | `make fer` |
| pass-0 frame-error rate at 7.15 dB on the TLC channel, replica A alone, 5,000 frames each: zero offsets with the reset entries, -30 with the reset entries, -30 with entries derived at CAL_SCALE 6 from 200 frames read there | 2.94e-2 (147 errors), 0, 2.4e-3 (12 errors) | none | `make fer` |
| read-threshold tracking of class 3 from T = 0 in the block, TLC channel at 5.5 dB, pass 0 at the tracked offset, tracking registers at reset but TRACK_MIN_COUNT of 256 | T[3] moved to -16, -25, -29 and -30 after 3, 8, 14 and 28 counted frames, and stayed at -30 | none | `make test-one TB=tb_top_track_walk` |
| sense ingest during back-to-back loads, every port | 1.000 beats a cycle | 0.66 | `make test-one TB=tb_sense_path` |
| mapper load of the default code (144 columns) | 155 cycles | 144 a load, four loads in 5,200 cycles | `make test-one TB=tb_mapper` |
| code commit of the largest image (640 circulants) | 1,272 cycles | at most 1,400 (specification) | `make test-one TB=tb_code_table` |
| setup slack of ks_large at the slow corner, synthesis estimate | 2 ps (1,530,304 cells and 1,306 macros, latest path from the write flag of the front end's register bus into a count H of tracking) | 0 or more at 600 MHz | `make synth` (outside CI) |
| setup slack of ks_small at the slow corner, synthesis estimate | 13 ps (651,434 cells, latest path from a valid register of the writeback into its CRC update) | 0 or more at 600 MHz | `make synth-unit UNIT=ks_small` (outside CI) |
| setup slack of the lane slice and the spine of ks_dec_core, synthesis estimate | 54 ps, 17 ps (68,197 cells) | 0 or more at 600 MHz | `make synth-unit UNIT=ks_dec_slice` and `UNIT=ks_dec_spine` (outside CI) |
| setup slack of ks_soft_buffer built of 16 slot slices with one read port and one read tree, synthesis estimate (slice) | 4 ps, 54,092 cells with the 16 slices (501 ps) | 0 or more at 600 MHz | `make synth-unit UNIT=ks_soft_buffer` after `make pnr-unit UNIT=ks_soft_slot`, which synthesizes and lays out the slice (outside CI) |
| layout of every unit of PNR_UNITS at its full size, ks_dec_core and ks_soft_buffer from their leaf blocks | every unit and both leaf blocks passed `make pnr-check`: setup and hold met at WC and at BC, no router violation or open, no pin above its transition or load limit, least setup slack 66.5 ps (ks_llr_tables at WC), least hold slack 7.6 ps (ks_dispatcher at BC), slowest transition 291.6 ps (ks_soft_buffer at WC), in 92 minutes on three threads of a shared machine | every slack 0 or more, no violation, transitions within 320 ps | `make pnr` (outside CI), in a clean clone after `make synth` |
| routed netlists equal to their RTL | all 19 | every one | `make equiv` (outside CI) |
| ks_small netlist in tb_top_single from unknown registers | passed, job completed in 19,933 cycles, control outputs known on all 19,923 cycles out of reset | passes | `make netsim` (outside CI) |
| mutants killed or proved equivalent | 53 of 54 (7 by proof), 1 waived as equivalent at the shipped slot counts | every row, at most 2 waived | `make mutants`, the tracking rows by `dv/scripts/mutants.py run --ids M066 ... M074` (document "Mutants") |

The figures of `make load` were measured under the simulator alone on the current RTL (`make load SIMULATORS=sim JOBS=3`, 12 runs passed in 37 minutes on three cores). The frame-error figures come from the C model on the AWGN channel of the design document's section "Reference model", with 1,200 frames a point on fixed seeds and a grid of 0.025 dB around each crossing. `make fer` fails a figure that misses its target or is not measured, takes about 10 minutes on 3 processes and runs outside CI. Its tracking figures have no target. They come from the same channel with the TLC drift, and `make fer` fails them only when the class does not settle or a figure is not measured (design document, section "Tracking on the TLC channel" of the reference model). They add about 3 minutes on 2 processes. Line and branch coverage, measured in CI by `make coverage`, is 99.7% of the RTL's lines and 99.1% of its branches with read-threshold tracking (calibration 99.6% and 98.9%), against a target of 90%, and every cover point of the test plan is reached.

`make pnr` lays out the block unit by unit, every unit of PNR_UNITS at its full size one after another (about 75 minutes on three threads), and `make equiv` checks the equivalence of each routed netlist with its RTL. ks_dec_core and ks_soft_buffer are laid out after their leaf blocks (a lane slice and a slot slice). The design document's section on implementation gives the layout figures of each unit (sections "Run with port drive and load" and "Run with the routed repair" under "Layout"): setup and hold slack at WC and at BC, router violations and clock arrival. The block's clock insertion delay is given in the interface specification, section "Timing".

Every other figure is given with its run. The test plan describes the load tests (section "Load tests") and gives the time of each CI target (section "Regression run time"). [doc/mutants.rst](doc/mutants.rst) gives the verdict of each mutant, and [doc/coverage.rst](doc/coverage.rst) the coverage of each unit. The design document gives the synthesis figures of each unit (section "Results" under "Synthesis" of the implementation), the frame-error curves (section "Frame-error rates") and the proofs of `make formal` (section "Formal proofs"). Open items and missed targets are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Layout

| folder | contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, with the build lists `ks_large.f` and `ks_small.f` |
| dv/ | reference model (`dv/model`), unit tests (`dv/unit`), top-level testbench (`dv/tb`), netlist checks (`dv/gate`), frame-error runs (`dv/fer`), proofs (`dv/formal`), mutants |
| doc/ | specification, design, review table, test plan, known issues |
| syn/ | timing constraints, flow settings, power grid, macro grid and the checks of a routed unit |
| sw/ | register header |
| tests/ | test inputs that the project writes itself (`tests/cases`) |
| tools/ | tool commands, versions, the synthesis script and the equivalence job |
