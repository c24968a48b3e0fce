# Top-level burst cases

## 1. Purpose

Every top-level burst test that fails on the block is recorded here as a
short case for the designers of the units: the stimulus, what the model
expects and what the block did. The expected packets and counters of every
case come from the model's burst receiver on the test's own stimulus
(verification plan, section 2), never from the RTL. A case stays here until
its test passes.

## 2. Running a case

A case is run with `make test-<name>`, which writes the stimulus, the
program, `model.txt` and the simulation log to `build/<name>`.
The generator prints one line per burst detected by the model, with the
statistic, the tail mismatches, the position of the on-time interpolant
against the symbol centre and the packets decoded.

## 3. Failing cases

The cases below were seen on the integration branch with the burst
detector, timing, carrier recovery, register file, resolver, Viterbi decoder
and framer merged, and with no burst change of the acquisition engine merged.
`top_burst_first`, `top_burst_wrong_tail` and `top_burst_levels` pass there.

### 3.1 Acquisition preload inside a burst

The table below gives the cycle at which the carrier checker's assertion
`a_preload_leaves_acquire` stops each test, with the carrier's enable and the
symbols between them.

| Test | Carrier, Rs | Enable cycle | Assertion cycle | Symbols after enable |
|------|-------------|--------------|-----------------|----------------------|
| `top_burst_basic` | 0, 20 Msym/s | 12,049 | 100,066 | 5,281 |
| `top_burst_back_to_back` | 0, 20 Msym/s | 12,049 | 99,886 | 5,270 |
| `top_burst_restart` | 0, 20 Msym/s | 12,049 | 99,706 | 5,259 |
| `top_burst_offsets` | 0, 16 Msym/s | 12,049 | 121,600 | 5,259 |
| `top_burst_rates` | 0, 16 Msym/s | 12,049 | 121,104 | 5,235 |
| `top_burst_40m` | 0, 40 Msym/s | 12,049 | 57,005 | 5,395 |
| `top_burst_handoff` | 0, 40 Msym/s | 12,049 | 56,913 | 5,384 |
| `top_burst_switch` | 1, 20 Msym/s | 13,049 | 119,948 | 6,414 |

- Stimulus: any burst carrier that is inside a burst about 5,120 symbols
  after its START, for example carrier 0 of `top_burst_basic` (QPSK rate 1/2,
  20 Msym/s, Es/N0 10 dB, one-packet bursts), whose third burst runs from
  about cycle 72,000 to 101,900.
- Expected: no acquisition job for a burst carrier (burst mode chapter,
  section 8.4), all bursts decoded bit-exact, BURST_CONFIRMED_COUNT 4.
- Seen: the assertion fails in the payload of the third burst. Every cycle
  lies 5,120 symbols (1,024 settle items and four frames of 1,024, the reset
  ACQUISITION values) plus about the acquisition result latency of 2,087
  clocks after the enable, where a continuous carrier takes its FFT
  preload. In `top_burst_switch` carrier 1 waits behind the job of the
  continuous carrier 0. The tests that pass have their carrier waiting
  between bursts at that time or end before it. The cause is inferred from
  these times alone, and no RTL body was read.
- Probe: the same cases with ACQUISITION FRAMES 16 and SETTLE 65,535 on the
  burst carriers, which moves the job past the end of each stimulus, pass
  whole (`top_burst_basic`, `top_burst_back_to_back`, `top_burst_40m`,
  `top_burst_restart`, `top_burst_offsets`, `top_burst_rates` and
  `top_burst_handoff`). The probe is not part of the suite, because the
  START job of a burst carrier must not depend on these fields.

### 3.2 Burst assertion on a continuous carrier

- Stimulus: `top_burst_sixteen`, carrier 13, a continuous 8PSK rate 3/4
  carrier at 5 Msym/s (ENABLE of BURST written 0, four acquisition frames,
  enabled at cycle 31,549), beside the burst carriers 12 and 14.
- Expected: carrier, resolver and framer lock of carrier 13, with the
  framer's hunt as in continuous mode.
- Seen: the framer checker's assertion `a_burst_no_hunt_events` of
  `g_burst[13]` fails at cycle 274,997 and stops the test. The burst carriers
  0 to 14 had delivered 22 packets bit-exact and in order by then.
  `top_8psk_minus90`, with continuous 8PSK carriers alone, passes on the same
  merge.
- Second instance: the probe of section 3.1 applied to `top_burst_switch`.
  Carrier 2 is a continuous QPSK rate 7/8 carrier that is never in burst
  mode. Carrier 0 leaves continuous mode for burst mode with a START at
  cycle 400,049 and carrier 1 leaves burst mode for continuous mode at
  405,049. The same assertion fails for `g_burst[2]` at cycle 420,476. Up
  to the switch, carrier 0 had delivered its continuous packets 8 to 10 and
  carrier 1 its five burst packets bit-exact, with the burst counters of
  carrier 1 as the model's.
- Shortest instance, a probe outside the suite: carrier 0 a burst carrier
  (QPSK rate 1/2, 20 Msym/s, Es/N0 12 dB, three one-packet bursts with guards
  of 30 symbols, its acquisition job moved past the stimulus as in section
  3.1) and carrier 1 a continuous QPSK rate 7/8 carrier at 20 Msym/s and
  Es/N0 20 dB (one acquisition frame, settle 64), started at cycles 12,000
  and 13,000. Carrier 0 delivers its three packets bit-exact by cycle
  101,797, and the assertion fails for `g_burst[1]` at cycle 126,840, before
  carrier 1 has delivered a packet.
