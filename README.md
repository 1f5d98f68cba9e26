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

The specification is [doc/interface.rst](doc/interface.rst) (ports, registers, formats) together with the arithmetic rules in [doc/design.rst](doc/design.rst). The review table is [doc/design_review.rst](doc/design_review.rst), the test plan [doc/testplan.rst](doc/testplan.rst), and open items are listed in [doc/known_issues.rst](doc/known_issues.rst). A C register header is in [sw/include/ks_regs.h](sw/include/ks_regs.h).

## Build and test

```
make lint test elab
```

This is the command CI runs (`.ci/run`). `make lint` runs Verilator with -Wall and slang on both builds (`ks_large`, `ks_small`), `make test` runs every test of `dv/tests.list` under the simulator and under Verilator, and `make elab` runs the synthesis lint on both builds. Other targets: `make test-one TB=<name>`, `make mutants`, `make formal`, `make fer` (frame-error figures, outside CI), `make synth` and `make synth-unit UNIT=<module>` (outside CI). Which tool runs each step, and the versions used, are listed in [tools/README.rst](tools/README.rst).

## Measured results

RESULTS_TABLE

## Layout

| folder | contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, with the build lists `ks_large.f` and `ks_small.f` |
| dv/ | reference model (`dv/model`), unit tests (`dv/unit`), top-level testbench (`dv/tb`), frame-error runs (`dv/fer`), proofs (`dv/formal`), mutants, test inputs (`dv/cases`) |
| doc/ | specification, design, review table, test plan, known issues |
| syn/ | timing constraints and flow settings |
| sw/ | register header |
| tools/ | tool commands, versions and the synthesis script |
