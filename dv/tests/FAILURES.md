# Top-level test failures

Each case gives the stimulus, the outcome the interface guide requires, what the design did, and the unit it most likely comes from. A case is removed when its test passes.

No top-level test has run against the design yet, because `mz_top` does not elaborate so far. The testbench compiles in the simulator and in Verilator against a ports-only stand-in of `mz_top`, and the test `model_selfcheck`, which needs no design, passes in both.
