Known issues
============

Each line is an open item of the current design or testbench, with its reason. Tests listed in ``dv/known_failures.txt`` still run in ``make test`` and are reported, but do not fail it. No test is listed there at present.

Features not built
------------------

- Calibration is not built. Region 0x4 answers every access with SLVERR, the CALIBRATED flag is never set, and the calibration ports of the mapper and the soft buffer are tied idle at the top level. The pass result carries no calibration bit yet, the slot allocator has no hold for a claimed frame, and the writeback has no port that shows calibration its data reads, so design review finding 4 has no test.
- The decoder core has no bypass. A read of a column with a pending write waits until the write has committed to RAM. The default code's schedule keeps such waits out of the back-to-back figure (4,662 cycles a codeword), but codes whose neighbouring layers share columns written late and read early decode more slowly.

Weaknesses
----------

- The slot allocator's free list always takes back the lowest-numbered returnable slot, so a released slot can wait without limit while lower slots are granted and released within a few cycles each. The sequencer holds a slot for at least its transfers, so this needs flash failures within a few cycles of a grant. The return-bound proof assumes slots are held at least NUM_SLOTS - 3 cycles. A round-robin or FIFO return would bound it.
- That every accepted job eventually gets its completion is not proved. The sequencer proof shows that a job in flight always has a request, event or completion pending, and simulation checks that each pending step is taken.

Verification gaps
-----------------

- The top-level run at full rate with sense skew and slot occupancy (design review finding 11), and the top-level run of a dead die under full load with the throughput of other jobs measured (finding 6), have not been written. Finding 6 is covered by the sequencer's unit test only.
- The large build runs one short smoke test at the top level. The end-to-end tests run the small build with its one core.
- Line and branch coverage (``make coverage``) does not run in CI yet, although its last run passed (99.9% of lines, 99.5% of branches). Condition, toggle and state-machine coverage are not measured.
- ``make formal`` does not run in CI yet. It passes in one to four minutes.
- The equivalence proofs of mutants M018, M020 and M021 are not rerun by ``make mutants``, which counts their committed results. ``make mutant-proofs`` reruns them in about 40 minutes.
- tb_front_end has no case with two failed completion writes retried back to back, and tb_writeback has no destination whose page number carries across address bit 38. Both were run once as directed tests outside the suite when the paths were retimed.
- Each Verilator build takes 1 to 5 minutes, which dominates ``make test``.

Implementation
--------------

- ks_soft_buffer has not been laid out. With the flow's macro placer its 96 macros took 19 minutes to place and the power grid failed on two rail segments between macros. With the macros set in a grid the power grid was built, but global placement had not converged after 26 minutes and the run was stopped. The best figure is its synthesis estimate (+48 ps). It is left out of the units of ``make pnr``.
- The decoder core, the LLR tables, the writeback, the dispatcher, the slot allocator, the calibration unit and ks_top have not been laid out with ``make pnr``, nor has ks_large or ks_small as a whole. The dispatcher's layout is from an earlier RTL and flow.
- The setup slack of ks_large at the slow corner is -13 ps in the latest synthesis estimate (+5 ps in an earlier run). The latest path runs from the pending mask of expired dies in the flash port of the sequencer, through the pick of the lowest pending die, to the read of the owner table. The estimate moves by tens of picoseconds between runs, and the syndrome weight count of the sense path (+1 ps) and the layer read of the decoder core (+3 ps) are next.
- The netlist simulation covers one top-level test on the synthesized ks_small, without cell delays. No routed netlist has been simulated.
- Equivalence checking runs without the inner stages of synthesis as hints on units with macros, because the stages name the macros by their Liberty cells and the job compares them as black boxes. The proofs of the routed front end and code table passed without them in under a minute, but that of ks_seq was still searching after 26 minutes and was stopped, so the routed ks_seq has not been proved equal to its RTL.
- The macro Liberty files have a typical corner only, which stands in for both corners.

Figures
-------

- The sum-product decoder saw no frame error at 1.4 dB with two replicas, so its FER 1e-2 crossing is extended from the slope between 1.2 and 1.3 dB.
- Below FER 1e-2 the two-replica fixed-point curve flattens near 2e-3, partly from a weight of 1/2 given to one of two equal replicas by a chance difference in syndrome weight.
