# Sivakasi-DEMOD

Sivakasi-DEMOD is a 16-carrier BPSK, QPSK and OQPSK receiver in synthesizable
SystemVerilog. It takes one wideband complex baseband stream at the clock rate
(333.33 MHz nominal, one 14-bit I/Q sample per clock), demodulates carriers of
0.25 to 40 Msym/s each up to an aggregate of 80 Msym/s, and delivers 188-byte
packets per carrier on AXI4-Stream after soft-decision Viterbi and
Reed-Solomon decoding. Configuration and status are on APB4. The target
technology is ASAP7.

## Block diagram

```
              +-----------+    +-------------------+    +-----------+    +-------------+
 adc_i/q ---->| svk_tuner |--->| svk_filter_engine |--->| svk_timing|--->| svk_carrier |
              | 16 NCOs,  | 16 | halfbands, droop  |    | Farrow,   |    | AGC, Costas,|
              | mixers,   |--->| comp., matched    |    | Gardner,  |<---| MER, soft   |
              | CIC       |    | filter (96 mult.) |    | PI loop   | err| quantizer   |
              +-----------+    +-------------------+    +-----+-----+    +------+------+
                                                              |  preload ^      |
                                                              v          |      v
                                                         +---------+     |  +--------------+
                                                         | svk_acq |-----+  | svk_resolver |
                                                         | x^2/x^4,|        | syndrome     |
                                                         | FFT     |        | hypotheses   |
                                                         +---------+        +------+-------+
                                                                                   |
   axis_* <---+------------+    +----------------+    +------------+    +----------v--+
              | svk_output |<---| svk_rs_decoder |<---| svk_framer |<---| svk_viterbi |
              | buffers,   |    | BM, Chien,     |    | sync, de-  |    | 64 states,  |
              | arbiter    |    | Forney         |    | scrambler, |    | traceback   |
              +------------+    +----------------+    | deinterl.  |    +-------------+
                                                      +------------+
   apb_* <--> svk_regs: shadowed per-carrier parameters, start checks, status, counters, irq
```

## Features

- NUM_CARRIERS (1 to 16), INPUT_WIDTH (12 to 16) and SOFT_WIDTH (3 to 5) build
  parameters; default 16, 14 and 4.
- Per-carrier tuner with a 32-bit NCO, quarter-wave table with Taylor
  correction, and a five-stage CIC decimator (R = 2 to 64) with tabulated gain
  normalization.
- One shared filter engine for all carriers: up to three halfbands, a droop
  compensator and a matched filter of up to 65 taps on 96 multipliers, with
  delay lines and coefficients in RAM.
- Timing recovery with a cubic Farrow interpolator, Gardner detector and PI
  loop; acquisition by a 1,024-point FFT of the squared or fourth-power
  symbols with fold-sign correction; carrier recovery with AGC, a Costas loop,
  lock detection, MER and noise estimation and a noise-scaled soft quantizer.
- Phase-ambiguity and node-sync resolution on the inner code, so no
  differential coding is needed; a 64-state Viterbi decoder shared across
  carriers; frame sync with flywheel, descrambler and convolutional
  deinterleaver; RS(204,188) decoding.
- Per-carrier packet buffers and a per-carrier packet-ready input, so a
  stalled sink drops only its own carrier's packets.
- Per-carrier shadowed parameter sets applied at restart, start checks
  against the shared units' rate limits, 32-bit saturating counters and an
  interrupt. The C header is `sw/svk_regs.h`.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, the verification plan in `doc/verification.rst` and
the review of the architecture in `doc/design_review.rst`.

## Building and testing

The checks use Verilator, slang, Yosys and Python 3. `make venv` creates a
virtual environment in `build/venv` with NumPy, SciPy and reedsolo for the
reference models.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the parameter corners, and on the ASAP7 macro view of the RAM wrappers |
| `make test` | Every unit and top-level test, side by side, with the known-failure list applied |
| `make elab` | Yosys elaboration of the whole design, failing on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The one-line RTL faults of `dv/mutants/table.tsv` for the units listed in `dv/mutants/enabled_units.txt` |
| `make ci` | `lint`, `test`, `elab` and `mutants`; this is the command that `.ci/run` calls |
| `make synth` | OpenROAD flow synthesis of the full build (not part of CI) |
| `make pnr` | OpenROAD flow layout of the 2-carrier build (not part of CI) |

A single test runs with `make test-<name>`.

## Measured results

Each figure below was measured by the make target named beside it, on the
default build. The targets are the figures of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MER at the decision point, QPSK, roll-off 0.35, 8 Msym/s, Es/N0 12 dB, 20,480 symbols after lock | within 0.3 dB of the double-precision model | 11.92 dB against 11.91 dB (+0.02 dB) | `make test-top_mer` |
| Acquisition, 8 Msym/s, 50 kHz offset, Eb/N0 8 dB, 1,024 points | within one bin (1,953 Hz) | bin 26 for a true 25.6 (781 Hz) | `make test-acq_target` |
| Acquisition sweep to plus and minus Rs/8, both sides of the fold | within one bin | at most 0.5 bin | `make test-acq_sweep` |
| Rate-1/2 decoding with 4-bit soft decisions at BER 1e-4, 200,000 bits per point | within 0.2 dB of the floating-point soft decoder | 0.345 dB (missed, see known issues) | `make test-viterbi_ber_target` |
| The same comparison on 2,000,000 bits per point | within 0.2 dB | 0.046 dB | `make test-viterbi_ber_long_target` (outside `make test`) |
| Tuner SFDR, 16,384-point FFT, 32 tone, NCO and ratio cases | at least 90 dBc | 109.3 dBc worst case | `make test-tuner_sfdr` |
| Tuner gain error after normalization, every R from 2 to 64 | bound stated in the tuner chapter (2.72e-6) | every R within the bound | `make test-tuner_gain` |
| One QPSK carrier through the whole chain | every packet after lock bit-exact | 8 of 8 packets bit-exact, no drop | `make test-top_qpsk_basic` |

## Known issues

Each line names an unmet target, a failing test, a feature not yet built or a
weakness found by a test or by reading, with its reason.

- `viterbi_ber_target` fails: seven points of 200,000 bits give 0.345 dB
  against the 0.2 dB target. Near BER 1e-4 a point holds about 20 errors and
  the interpolated crossing is noisy; 2,000,000 bits per point give 0.046 dB.
  The test stays in `make test` and is listed in `dv/known_failures.txt`.
- `top_reprogram` fails: after carrier 1 is reprogrammed to a BPSK signal
  (rate 1/2, 30 Msym/s) it reaches carrier, resolver and framer lock, but the
  framer's hunt and the deinterleaver delay put its first packet past the
  test's cycle budget. Carrier 0 delivers every packet throughout, and
  carrier 1's stalled sink drops only its own packets. The test stays in
  `make test` and is listed in `dv/known_failures.txt`.
- Coverage (line, branch and cover points) and the SymbiYosys proofs of the
  requirements are not built, so `make coverage` and `make formal` do not
  exist yet. Cover properties are written in the bound checkers but are not
  collected.
- The full build has not been synthesized or timed (`make synth`), and the
  2-carrier layout (`make pnr`) has not been run to the end. Trial syntheses
  of single units with the same flow settings found three problems, which are
  not fixed yet: the Viterbi input buffer's write mask is one gate driving
  every macro column and fails the clock before placement buffers it; the
  Reed-Solomon syndrome store (exactly 4,096 bits) stays in flops at about
  ten times a macro's area; and synthesis of the 16-channel tuner and of the
  filter engine's matched-filter datapath did not finish within 25 minutes.
  No figure in this file comes from synthesis.
- Top-level scenarios not covered yet: a cycle slip in mid-stream with the
  slip counters checked, the Rs/8 fold, an exact integer number of samples per
  symbol, roll-off 0.20, one carrier reprogrammed while fifteen run, OQPSK at
  every rate and carrier phase, repeated restarts with a stalled sink, phase
  noise, rates 5/6 and 7/8, RS corrections and TUSER, the interrupt, and the
  build corners. The unit tests cover most of these at unit level
  (`doc/verification.rst`, section 6).
- The resolver counts 15 to 21 cycle slips during pull-in after every start
  at high Es/N0 (`top_qpsk_basic`, `top_reset`), before the first packet. No
  expected value exists for these counts, and they make the cycle-slip counter
  useless until lock settles.
- The resolver's thresholds and margins must be set per code rate; a fixed
  setting gave false slips at noise sigma 0.3 with a 256-bit window.
- The framer checks one sync candidate at a time, and no bound on the time to
  lock is stated. A first start took 16 codeword periods to the first packet
  and a restart after reset 33.
- A 180-degree slip that no re-resolution announced leaves the bytes up to the
  next sync inverted, and the deinterleaver spreads them over up to 12
  codewords, which are likely to be uncorrectable.
- The Viterbi decoder has no flush: the last partial block of a carrier waits
  for more input, so latency is long for slow carriers.
- Carrier recovery does not request acquisition again when a preload never
  leads to lock; it relies on the resolver's timeout.
- The engine's output gain is below 2 (16 fraction bits in 18), which limited
  the level plan at 8 Msym/s to 3,521 RMS instead of 4,096.
- MER error and signal accumulators are read in two APB transfers with no
  snapshot, so a pair can straddle a window end.
- OQPSK timing recovery at the limit of one sample per 3 clocks is only
  exercised for BPSK and QPSK at unit level.
- Several unit testbenches read internal signal names for coverage counters
  and checks, so renaming those signals breaks the tests.
- Code is repeated where a shared piece would serve: the two RAM wrappers
  carry the same macro-selection functions, and carrier and timing recovery
  each hold a hand-written output queue instead of `svk_fifo`.
- `svk_regs.sv` (about 700 lines of logic) and `svk_carrier.sv` (about 640)
  are past the 600-line mark at which a module is split.
- A full `.ci/run` took 23 minutes on this machine against an aim of ten minutes;
  the whole-design Verilator build of the top-level tests and the mutant runs
  dominate.
