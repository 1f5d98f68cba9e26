Known issues
============

Each line is an open item of the current design or testbench, with its reason. Tests listed in ``dv/known_failures.txt`` still run in ``make test`` and are reported, but do not fail it.

Features not built
------------------

- Calibration is not built. Region 0x4 answers every access with SLVERR, the CALIBRATED flag is never set, and the calibration ports of the mapper and the soft buffer are tied idle at the top level. The pass result carries no calibration bit yet, and the slot allocator has no hold for a claimed frame (design review finding 4 has no test).
- The decoder core has no bypass. A read of a column with a pending write waits until the write has committed to RAM. The default code's schedule keeps such waits out of the back-to-back figure, but codes whose neighbouring layers share late-written columns decode more slowly.
- Line and branch coverage, the coverage target and its exclusions are not in the build yet.

Open items
----------
