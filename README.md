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
- Four sense stream ports with transfer-id checks on every bank write, short, long, stale and duplicate packet handling, descrambling, zero count and an on-the-fly syndrome weight.
- Replica classification by zero count, syndrome weight and the difference of the two replicas' weights, with weights 0, 1/2, 3/4 and 1 and a saturating 7-bit merge through 32 die-class LLR tables.
- Four run-time loadable codes with two versions each (Z of 128 or 256, up to 16 by 160 base matrix, 640 circulants), swapped under traffic without affecting bound jobs.
- Layered normalized min-sum cores with 256 lanes, 8-bit posteriors, compressed 6-bit messages, hazard scoreboard, early stop and double-buffered posteriors.
- CRC-32C check of every decode and 4 KiB data DMA.
- Calibration of the LLR tables: one frame at a time is claimed at dispatch and, when its CRC passes, its soft patterns are counted against the decoded bits per die class, without a second read of the decoder. A derivation turns the counts into new entries by a leading-one log approximation and applies them by a shadow swap between loads.

The specification is [doc/interface.rst](doc/interface.rst) (ports, registers, formats) together with the arithmetic rules in [doc/design.rst](doc/design.rst). The review table is [doc/design_review.rst](doc/design_review.rst), the test plan [doc/testplan.rst](doc/testplan.rst), and open items are listed in [doc/known_issues.rst](doc/known_issues.rst). A C register header is in [sw/include/ks_regs.h](sw/include/ks_regs.h).

## Build and test

```
make lint test elab mutants
```

This is the command CI runs (`.ci/run`). `make lint` runs Verilator with -Wall and slang on both builds (`ks_large`, `ks_small`), `make test` runs every test of `dv/tests.list` under the simulator and under Verilator, `make elab` runs the synthesis lint on both builds, and `make mutants` runs the 35 one-line RTL mutants of [doc/mutants.rst](doc/mutants.rst) against their unit tests. Other targets, outside CI: `make test-one TB=<name>`, `make formal` (proofs), `make coverage`, `make mutant-proofs` (the equivalence proofs of the mutants that no test can catch), `make fer` (frame-error figures), `make synth` and `make synth-unit UNIT=<module>`. Which tool runs each step, and the versions used, are listed in [tools/README.rst](tools/README.rst).

## Measured results

Every figure names the make target that measured it. Targets are the requirements' figures.

| figure | measured | target | target that measured it |
| --- | --- | --- | --- |
| decoder core, cycles per codeword at 8 iterations on the default code, back to back | 4,662 | at most 5,200 | `make test-one TB=tb_dec_core` |
| large build, codewords a second at 600 MHz (4 cores, from the figure above) | about 515,000 | about 460,000 | derived from `tb_dec_core`, not measured at the top level |
| fixed point against floating-point sum-product at FER 1e-2, one replica | 0.08 dB | at most 0.25 dB | `make fer` |
| fixed point against floating-point sum-product at FER 1e-2, two replicas | 0.05 dB | at most 0.25 dB | `make fer` |
| gain of two equal-quality replicas over one at FER 1e-2 | 2.63 dB | at least 2.5 dB | `make fer` |
| correction rate, good plus misdirected replica against the good one alone | 0.00 % difference | within 1 % | `make fer` |
| sense ingest during back-to-back loads, every port | 1.000 beats a cycle | 0.66 | `make test-one TB=tb_sense_path` |
| mapper load of the default code (144 columns) | 154 cycles | 144 a load, four loads in 5,200 cycles | `make test-one TB=tb_mapper` |
| code commit of the largest image (640 circulants) | 1,272 cycles | at most 1,400 (specification) | `make test-one TB=tb_code_table` |
| setup slack of ks_large at the slow corner, synthesis estimate | +5 ps | 0 or more at 600 MHz | `make synth` (outside CI) |
| mutants killed or proved equivalent | 30 of 30 (3 by proof) for M001 to M030; 4 of 5 for the calibration rows M031 to M035 (M032 survives, unproved) | 30, at most 2 waived | `make mutants` (calibration rows run alone with `dv/scripts/mutants.py run --ids`) |

The frame-error figures come from the C model on the AWGN channel of the design document's section "Reference model", 3,000 frames a point on fixed seeds, and `make fer` takes about half an hour on 8 cores, so it runs outside CI. Layout was run on one unit only (ks_dispatcher, routed clean at both corners and proved equal to its RTL); the design document's section on implementation says what was and was not run. Line and branch coverage is measured by `make coverage`, which does not run in CI yet. Its last run passed with 99.9% of lines and 99.5% of branches of the RTL and every cover point of the test plan reached ([doc/coverage.rst](doc/coverage.rst)). The proofs of `make formal` are listed in the design document's section on formal verification.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, with the build lists `ks_large.f` and `ks_small.f` |
| dv/ | reference model (`dv/model`), unit tests (`dv/unit`), top-level testbench (`dv/tb`), frame-error runs (`dv/fer`), proofs (`dv/formal`), mutants, test inputs (`dv/cases`) |
| doc/ | specification, design, review table, test plan, known issues |
| syn/ | timing constraints and flow settings |
| sw/ | register header |
| tools/ | tool commands, versions and the synthesis script |
