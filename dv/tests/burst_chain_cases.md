# Burst chain cases against the specification

## 1. Scope

The top-level burst tests were run on the whole chain and every failure was
traced to its cause with internal probes in scratch builds. A failure whose
cause lies in the block is fixed in the RTL. A failure whose cause is a test
or model expectation that the specification does not support is recorded
here with its stimulus, the expectation, what the block did and the section
of the interface specification that decides it. The figures come from the
runs of `taskset -c 2-7 make test-<name> JOBS=3` and from probes of the same
stimulus.

## 2. Summary

The cases are listed in the table below.

| Case | Test | State |
|------|------|-------|
| 3.1 | top_burst_switch | Closed, the switch step now stops the carrier before it writes the coefficients |
| 3.2 | top_burst_switch | Closed, the continuous carriers now run at rate 7/8 and meet their deadlines |
| 3.3 | top_burst_sixteen | Closed, the case now runs 1,600,000 samples with a budget of 1,590,000 cycles and the test passes |
| 3.4 | top_burst_rates | Closed, the case file now places carrier 4 on R = 4 and the test passes |
| 3.5 | top_burst_switch | Closed, the verdict now pairs each packet requirement with the record of its own step and the test passes |

## 3. Cases

### 3.1 Coefficient writes to an enabled carrier at a mode switch

In the first version of the generator, the step `switch C S CYCLE` wrote the
whole shadow set of scenario carrier S to carrier C, coefficient windows
included, and then the START. Carrier C was enabled while it was written, because the switch had no
STOP before it.

| Item | Value |
|------|-------|
| Stimulus | `switch 0 1 400000` and `switch 1 3 405000`, both carriers enabled since cycles 12,049 and 13,049 |
| Expected | Every write of the windows at 0x8000 to 0x8480 and 0x8800 to 0x8C80 completes with OKAY |
| Seen | 94 writes refused with PSLVERR, 47 to each window, from cycle 390,188 on |
| Specification | Interface specification, register chapter, section 11: a write to the window of a carrier that is enabled or STARTING is refused |

The shadow registers were written without error, and both switched carriers ran
on their old coefficients, which belong to the same symbol rate and roll-off.
A STOP before the coefficient writes, or the coefficient writes left out of
the switch where they do not change, would follow the specification.

### 3.2 Continuous packet deadlines shorter than the deinterleaver fill

In the first version of top_burst_switch, carriers 0 and 2 ran in continuous
mode at rate 1/2 from cycles 12,049 and 14,049. The scoreboard asks for good
packets by fixed cycles.

| Item | Carrier 0 (QPSK 1/2, 20 Msym/s) | Carrier 2 (BPSK 1/2, 20 Msym/s) |
|------|------|------|
| Stimulus | `packets 0 3 390000` | `packets 2 20 990000` |
| Clocks per decoded bit | 16.67 | 33.33 |
| Framer lock seen (probe) | cycle 112,692 | cycle 168,127 |
| Earliest first codeword after lock, 19,576 bits | cycle 439,000 | cycle 820,700 |
| Earliest cycle for the packets asked | 493,400 (3 packets) | 1,854,300 (20 packets) |
| Seen | no packet by cycle 390,000 | no packet by cycle 990,000 |

Before lock both carriers acquire, and carrier and resolver lock follow (cycles
40,900 and 44,100 for carrier 0). The Viterbi decoder delivers their bits and
the framer holds them in the deinterleaver, as the specification requires.
The earliest cycles above assume that delivery starts at the lock itself, so
the deadlines cannot be met by a block that follows the specification.

Specification: interface specification, framer chapter, section 6 (11 codeword
periods of deinterleaver fill) and section 9 (first codeword after lock, 516,667
clocks at the latest for QPSK 1/2 at 20 Msym/s).

### 3.3 Acquisitions of eight continuous carriers exceed the budget

top_burst_sixteen starts eight continuous carriers (1, 3, ..., 15) at 5 Msym/s
between cycles 13,549 and 34,549. Carriers 5, 11 and 13 are 8PSK with four
acquisition frames, the other five QPSK with one. The acquisition engine
serves one carrier at a time.

| Item | Value |
|------|-------|
| Stimulus | `lock C 810000` for every odd C in turn, budget 815,000 cycles |
| Expected | Carrier, resolver and framer lock of all eight carriers |
| Job length seen | 74,700 cycles for one frame, 279,400 cycles for four frames |
| Jobs seen | carrier 1 from 13,543, 3 from 88,298, 5 from 162,979, 7 from 442,415, 9 from 517,101, 11 from 591,718 |
| Seen | carriers 1, 3, 5 and 7 locked, carrier 9 framer lock not reached, watchdog at cycle 815,008 |

The eight jobs take about 5 x 74,700 + 3 x 279,400 = 1,212,000 cycles, so the
job of carrier 15 ends near cycle 1,226,000, after the budget. The model
starts every acquisition at its own carrier's start and does not queue them.
Every burst carrier of the test delivered its 5 packets bit-exact before the
watchdog.

Specification: interface specification, acquisition engine chapter, section 3
(one job at a time, round robin) and register chapter, section 5 (four frames
at least for 8PSK).

The case now runs 1,600,000 samples with a budget of 1,590,000 cycles, and
every `lock` step waits up to 1,580,000 cycles. The eight carriers, their
rates and starts and the burst carriers are unchanged. The `burst_packets`
steps now come ahead of the `lock` steps, so the burst packets are checked
by their own deadline of cycle 810,000 and not at the later cycle at which
a step behind a lock would run. The eight burst carriers had their 5
packets each bit-exact by cycle 730,694. Carrier 15 reached carrier,
resolver and framer lock at about cycle 1,443,500, about 218,000 cycles
after the end of its acquisition job, and the run ended after 1,444,523
cycles (235 s of simulation), which leaves about 145,000 cycles of the
budget.

### 3.4 Three carriers of R = 3 on prefilter lane 0

The first version of top_burst_rates placed carriers 0, 2 and 4 on lane 0, each
with a CIC ratio of 3. The START of carrier 4 was refused with PSLVERR and its
12 packets were missing.

| Item | Value |
|------|-------|
| Stimulus | `start_at 4 16000` with carriers 0 and 2 enabled, all three R = 3 |
| Expected | START accepted |
| Seen | START refused, lane 0 sum 3 x 349,526 = 1,048,578 |
| Specification | Interface specification, register chapter, section 7, rule 1: at most 2^20 = 1,048,576 per lane |

Carriers 0 to 3 delivered their 9, 6, 4 and 16 packets bit-exact in the same
run.

### 3.5 Packet count of a switched carrier in the verdict

With cases 3.1 and 3.2 closed, every step of top_burst_switch passes in the
simulation, and the verdict still fails. The verdict keeps the last `packets`
record of each carrier and compares it with every `packets_required` line of
that carrier. Carrier 1 is asked for 5 burst packets before its switch and 3
continuous packets after it, and the scoreboard restarts its count at the
switch.

| Item | Value |
|------|-------|
| Stimulus | `burst_packets 1 390000`, then `switch 1 3 405000` and `packets 1 3 990000` |
| Expected | The 5 burst packets by cycle 390,000 and 3 continuous packets after the switch |
| Seen | 5 burst packets by cycle 344,717 and 3 continuous packets by cycle 837,063, all bit-exact, simulation PASSED |
| Verdict | "carrier 1: 3 of 5 packets after lock" |

The other carriers of the run deliver carrier 0 its 3 continuous and then 5
burst packets, and carrier 2 its 20 packets (34 by the end), all bit-exact.
The burst counters of carriers 0 and 1 equal the model's. A requirement that
is checked against the count of its own step would follow the sequence.

The verdict now pairs the n-th `packets_required` line of a carrier with the
n-th `packets` record of that carrier, and a requirement without its record
fails. The burst span of carrier 1 is judged on its 5 packets and the
continuous span on its 3, each bit-exact in the scoreboard. The test passes
after 838,111 cycles (154 s of simulation). Copies of its results with 4
burst packets, with 2 continuous packets or without the second record each
fail the verdict.

## 4. Model weakness

The generator runs the model's burst receiver of a carrier from its start to
the end of the stimulus, and a `switch` step does not end it. In
top_burst_switch, scenario carriers 2 and 3 share the tuner frequency of 40 MHz,
so after the switch the receiver of burst carrier 2 runs on the continuous QPSK
signal of carrier 3. The case as written gives no detection there. A scratch
copy with the switch moved to cycle 800,000 and 1,900,000 samples gave one
false detection on that signal with each of two seeds (statistic 20.1 and
20.2, 7 and 9 tail mismatches), and the generator then refused the scenario.
The receiver of a switched carrier should stop at the sample of its switch,
as it already stops at a restart.
