# Top-level burst cases

## 1. Purpose

Every top-level burst test that fails on the block is recorded here as a
short case for the designers of the units: the stimulus, what the model
expects and what the block did. The expected packets and counters of every
case come from the model's burst receiver on the test's own stimulus
(verification plan, section 2), never from the RTL. A case stays here until
its test passes.

## 2. Running a case

A case is run with `taskset -c 2-7 make test-<name> JOBS=3`, which writes the
stimulus, the program, `model.txt` and the simulation log to `build/<name>`.
The generator prints one line per burst detected by the model, with the
statistic, the tail mismatches, the position of the on-time interpolant
against the symbol centre and the packets decoded.

## 3. Failing cases

@@CASES@@
