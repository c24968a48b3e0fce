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
- Frame sync that tests every sync candidate of a codeword period in
  parallel, with stated bounds on the time to lock and to the first packet.
- Per-carrier packet buffers and a per-carrier packet-ready input, so a
  stalled sink drops only its own carrier's packets.
- Per-carrier shadowed parameter sets applied at restart, start checks
  against the shared units' rate limits, 32-bit saturating counters and an
  interrupt. The C header is `sw/svk_regs.h`.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, the verification plan in `doc/verification.rst` and
the review of the architecture in `doc/design_review.rst`.

## Building and testing

The checks use Verilator, slang, Yosys, SymbiYosys, eqy and Python 3. `make
venv` creates a virtual environment in `build/venv` with NumPy, SciPy and
reedsolo for the reference models. `.ci/run` installs what is missing and
runs `make ci`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the parameter corners, and on the ASAP7 macro view of the RAM wrappers |
| `make test` | Every unit and top-level test, side by side, with the known-failure list applied; every build carries coverage counters |
| `make elab` | Yosys elaboration of the whole design, failing on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Line and branch coverage of the RTL and every cover point, merged from the data that `make test` left |
| `make formal` | SymbiYosys proofs on two-carrier wrappers of the deinterleaver, output stage, Viterbi ACS array and engine adder tree |
| `make mutants` | The one-line RTL faults of `dv/mutants/table.tsv`, each run against the test that catches it |
| `make ci` | `lint`, `test`, `elab`, `coverage`, `formal` and `mutants` |
| `make synth` | OpenROAD flow synthesis of the full build, or of one unit with `SYNTH_TOP=<unit>` (outside CI) |
| `make pnr` | OpenROAD flow layout of each unit of `PNR_UNITS` at two carriers, from the one config and SDC (outside CI) |

A single test runs with `make test-<name>`. The long runs
`test-viterbi_ber_long_target`, `test-top_rate_extremes_long` and
`test-top_sixteen_reprogram` are outside `make test`.

## Measured results

Each figure below was measured by the make target named beside it, on the
default build unless the row says otherwise. The targets are the figures of
the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MER at the decision point, QPSK, roll-off 0.35, 8 Msym/s, Es/N0 12 dB, 20,480 symbols after lock | within 0.3 dB of the double-precision model | 11.91 dB against 11.90 dB (+0.02 dB) | `make test-top_mer` |
| MER at roll-off 0.20, otherwise as above, with 4 bit-exact packets | within 0.3 dB of the model | 11.87 dB against 11.84 dB (+0.03 dB) | `make test-top_rolloff_020` |
| Acquisition, 8 Msym/s, 50 kHz offset, Eb/N0 8 dB, 1,024 points | within one bin (1,953 Hz) | bin 26 for a true 25.6 (781 Hz) | `make test-acq_target` |
| Acquisition sweep to plus and minus Rs/8, both sides of the fold | within one bin | at most 0.5 bin | `make test-acq_sweep` |
| Offsets of plus and minus 0.99 Rs/8 through the whole chain | bins as the model, packets bit-exact | bins 507 and -507 as the model, 3 packets each | `make test-top_fold` |
| Rate-1/2 decoding with 4-bit soft decisions at BER 1e-4, 200,000 bits per point, soft values scaled by the carrier-recovery noise rule | within 0.2 dB of the floating-point soft decoder | 0.042 dB | `make test-viterbi_ber_target` |
| The same comparison on 2,000,000 bits per point (3.0, 3.5 and 4.0 dB) | within 0.2 dB | 0.056 dB | `make test-viterbi_ber_long_target` |
| Tuner SFDR, 16,384-point FFT, 32 tone, NCO and ratio cases | at least 90 dBc | 109.3 dBc worst case | `make test-tuner_sfdr` |
| Tuner gain error after normalization, every R from 2 to 64 | bound stated in the tuner chapter (2.72e-6) | every R within the bound | `make test-tuner_gain` |
| Sixteen carriers, 79.5 Msym/s, every rate and modulation, phase noise on two | every packet after lock bit-exact, counters as the scoreboard saw | every carrier locks and delivers bit-exact packets in order with its counters as the scoreboard saw; carrier 4's bin fails the test's one-bin check under 300 Hz phase noise (known issues) | `make test-top_sixteen` |
| 40 Msym/s at D = 3 beside 0.25 Msym/s at D = 512 | lock, bit-exact packets | fast carriers bit-exact, slow carrier in carrier and resolver lock | `make test-top_rate_extremes` |
| Exact integer samples per symbol (2 and 4), no rate offset | packets bit-exact | 12 and 4 packets | `make test-top_integer_sps` |
| OQPSK at every code rate and at carrier phases 0, 45, 90, 135, 180 and 270 degrees | bins as the model, packets bit-exact | six bins as the model, 2 packets per carrier | `make test-top_oqpsk_phases` |
| Cycle and polarity slips for 180, +90 and -90 degree steps | one cycle slip per 90 degree step, one polarity slip per 180 degree step, no packet index lost | 2 and 1, none lost, 34 flagged | `make test-top_slip` |
| TUSER and RS counters after fades and phase steps | packets without TUSER bit-exact, UNCORRECTABLE_COUNT equal to the TUSER packets | 26 bit-exact, 32 with TUSER, counter 32 | `make test-top_fades` |
| Four restarts with a stalled sink, and a long stall beside a running carrier | no packet of an earlier run, the other carrier untouched | pass | `make test-top_restarts` |
| Rate 5/6 QPSK with I and Q swapped in the channel | packets bit-exact | 12 packets | `make test-top_iq_swap` |
| One carrier reprogrammed to BPSK 30 Msym/s while another runs | 3 packets of the new signal by cycle 2,100,000 | by cycle 1,673,829 | `make test-top_reprogram` |
| Re-acquisition by the carrier lock timer after a missed preload | packets after re-acquisition | bin 297 then 7 (model 7), 6 packets | `make test-top_carrier_timeout` |
| Cycle slips counted after every start, no slip injected | 0 | 0 | `make test-top_qpsk_basic`, `make test-top_reset` |
| Framer lock and first codeword after the first error-free sync byte, random payload, framer_hits = 3 | at most 3,264 and 34,264 bits (framer chapter, section 9) | at the bound, every case at the bit the model gives | `make test-framer_bounds` |
| Build corners 1/12/3, 2/16/5 and 5/12/5 (carriers, input width, soft width) | packets bit-exact | pass | `make test-top_corner_*` |
| Line and branch coverage of the RTL | at least 90 % each | 99.09 % line (1,089 of 1,099 points), 99.59 % branch (1,205 of 1,210); 20 of 21 cover points hit (known issues) | `make coverage` |
| SymbiYosys proofs at NUM_CARRIERS = 2 | every proof passes, a bounded one at its stated depth | 6 of 6, 5 unbounded by k-induction, `viterbi_spread` bounded at 12 clocks | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 31 rows: 26 killed, 3 proved equivalent by eqy, 2 waived | `make mutants` |
| `.ci/run` wall time, 8 cores, clean clone, empty HOME | about 30 minutes | 22.2 minutes, with a synthesis and a layout run on the same machine; 99 CPU-minutes in all | `.ci/run` |
| `.ci/run` wall time, 2 cores | well under 100 minutes | not measured; 99 CPU-minutes give about 50 to 60 minutes (estimate) | `taskset -c 0,1 .ci/run` |

## Synthesis and layout

Timing is closed unit by unit. A unit synthesized or laid out alone sees
every input arrive and every output required at 1,500 ps, half the 3,000 ps
period, so two units that meet this budget also meet the clock across their
boundary (architecture document, section Timing budget). The target for every
row is a worst setup slack of at least 0 ps at the slow corner. Areas include
the macros.

The table below gives each unit synthesized alone at 16 carriers with the
flow's ABC speed script, unless the row says otherwise.

| Unit | Cells | Area (um2) | Macros | Worst setup slack | Make target |
|---|---|---|---|---|---|
| `svk_regs` | 119,157 | 15,513.4 | 0 | +484.5 ps | `make synth SYNTH_TOP=svk_regs` |
| `svk_tuner` (ABC area script) | 688,169 | 78,378.6 | 0 | -45.0 ps | `make synth SYNTH_TOP=svk_tuner ABC_AREA=1` |
| `svk_tuner_channel`, one channel | 29,331 | 3,691.4 | 0 | +4.2 ps | `make synth SYNTH_TOP=svk_tuner_channel SYNTH_CARRIERS=1` |
| `svk_filter_engine` | not run | | | | `make synth SYNTH_TOP=svk_filter_engine` |
| `svk_timing` | not run | | | | `make synth SYNTH_TOP=svk_timing` |
| `svk_acq` | not run | | | | `make synth SYNTH_TOP=svk_acq` |
| `svk_carrier` | not run | | | | `make synth SYNTH_TOP=svk_carrier` |
| `svk_resolver` | 23,091 | 3,288.8 | 1 | -310.7 ps | `make synth SYNTH_TOP=svk_resolver` |
| `svk_viterbi` (input and output delays of 600 ps) | 34,574 | | 79 | +844 ps | `make synth SYNTH_TOP=svk_viterbi` |
| `svk_framer` | 28,635 | 10,572.3 | 38 | -232.3 ps | `make synth SYNTH_TOP=svk_framer` |
| `svk_rs_decoder` (input and output delays of 600 ps) | 20,676 | | 13 | +1,347 ps | `make synth SYNTH_TOP=svk_rs_decoder` |
| `svk_output` | 4,746 | 2,198.7 | 6 | -500.0 ps | `make synth SYNTH_TOP=svk_output` |
| `svk_demod_top`, two carriers (ABC area script) | not finished | | | | `make synth SYNTH_CARRIERS=2 ABC_AREA=1` |

Every failing endpoint above is a path from a unit input straight to a unit
output, which has no budget: `regs_restart` to `tuner_engine_valid` in the
tuner, `regs_state` to the idle flags in the resolver and the framer, and
`regs_state` and `axis_tready` to the delivered, dropped and idle flags of
the output stage. Each of these units meets the clock on every other path.
The register file was 128,136 cells and 16,316.5 um2 (+466.6 ps) before its
shadow sets were changed to load each field under its own enable. The run
in the table also carried a rippled counter carry, which saved 532 cells
and no area and was taken out again, so the counters of the present RTL are
those of the earlier run (35,874 cells, 4,958.8 um2). One tuner channel went
from 30,167 cells and 3,788.8 um2 to the figures in the table when the mixer
moved ahead of the input alignment. Its data ports are driven by flops
inside the tuner, so the 1,500 ps budget on them is stricter than in the
tuner. The 16-carrier tuner was mapped with the ABC area script to finish
in the time available, and that script gives larger channels here (42,971
cells against 29,331 with the speed script). Its timing report was run from
the flow's netlist after the flow's metrics step had been stopped.

The table below gives the layout of each unit at two carriers, after
detailed routing, with the slack of the worst path at each corner.

| Unit | Cells | Area (um2) | Macros | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Make target |
|---|---|---|---|---|---|---|---|---|---|
| `svk_output` | 970 | 406.1 | 1 | -295.8 ps | +20.9 ps | -139.7 ps | +25.1 ps | 0 | `make pnr PNR_UNITS=svk_output` |
| `svk_resolver` | not routed | | 0 | | | | | | `make pnr PNR_UNITS=svk_resolver` |
| `svk_framer` | not routed | | 5 | | | | | | `make pnr PNR_UNITS=svk_framer` |

## Known issues

Each line names an unmet target, a failing test, a feature not yet built or a
weakness found by a test, a review or by reading, with its reason. Failing
tests stay in `make test` and are listed in `dv/known_failures.txt`.

- `top_sixteen` fails on carrier 4's acquisition bin (-19 against the
  model's -21), where 300 Hz of phase noise widens the fourth-power line to
  about three bins, outside the one-bin check of the test.
- At rate 5/6 with QPSK or OQPSK the resolver cannot tell the two maps of a
  pair apart and the framer's map flip request moves the carrier to the
  other one. FRAMER.MAP_TIMEOUT must be at least 2 there. Its reset value is
  now 4 periods; at the former 4,096 periods a carrier could stay on the
  wrong map for about 6.7 million decoded bits.
- `top_irq` fails: a -90 degree jump a short time after carrier lock raises
  no CYCLE_SLIP event, because a slip is counted only between two steady
  windows (review finding RV-05). The other ten event sources pass.
- Review findings RV-04 (a slip in mid-window can drop a window of code bits
  and cost framer sync), RV-06 (whether a slip right after lock is counted
  depends on other carriers' traffic) and RV-07 (a late request can start a
  second acquisition job) are not fixed (`doc/design_review.rst`).
- The resolver and framer chapters state no bound on packets lost or flagged
  after a slip. `top_slip` and `top_fades` test against a bound derived in
  the verification plan (no index lost, at most 14 packets flagged per
  disturbance).
- A 20 dB fade of 720 symbols costs carrier lock and framer sync, so
  `top_fades` makes its uncorrectable codewords with 180 degree steps, not
  with long fades. Corrected-byte counts are bounded there, not predicted.
- The framer's lock and first-codeword bounds hold only while no sync
  candidate is dropped (HUNT_OVERFLOW_COUNT stays 0) and no false candidate
  reaches framer_hits first, which with random payload happens with a
  probability of about 8e-4 per codeword period at framer_hits = 3.
- `top_reprogram` counts one 180 degree slip on carrier 1 after the
  reprogram while every packet is correct. The cause is not investigated.
- The full build has not been timed. Its run at two carriers with the ABC
  area script (`make synth SYNTH_CARRIERS=2 ABC_AREA=1`) was still in ABC,
  on the matched-filter datapath, three hours after it started, so the
  composition of the units is not yet checked. At 16 carriers the timing,
  acquisition and carrier-recovery units and the filter engine have
  no figure under the 1,500 ps budget, and the Viterbi and RS figures date
  from boundary delays of 600 ps. The slang front end gives every instance
  its own module, so the 16 tuner channels are mapped 16 times (70 minutes
  of Yosys with the ABC area script).
- Four units fail the timing budget, each only on paths from an input
  straight to an output. The tuner gates `tuner_engine_valid` with
  `regs_restart` and the enable in the same clock (-45.0 ps). The filter
  engine's input already drops a sample in the clock of its carrier's
  restart and while the carrier is disabled, so the tuner's gate can go once
  the tuner interface and its checker no longer require it. The resolver's `resolver_regs_idle`
  (-310.7 ps), the framer's `framer_regs_idle` (-232.3 ps) and the output
  stage's `output_regs_delivered`,
  `output_regs_dropped` and `output_regs_idle` (-500.0 ps) need an output
  flop. The register file ignores the idle flags for two clocks after a
  restart, which covers one extra clock of delay on them.
- `svk_demod_top` still holds three terms of logic outside the budget: the
  AND that forms `timing_acq_valid`, the OR of the three acquisition
  requests and the AND of the nine idle flags. Each should move into the
  unit that receives it (`svk_acq`, `svk_acq` and `svk_regs`).
- No run checks recovery and removal of the synchronized reset. The unit
  runs treat `rst_n` as a false path, the synthesis timing script skips
  recovery checks, and the full build has not been placed.
- Yosys maps every flop without reset onto DFFHQx4 (0.36 um2), the only
  ASAP7 flop with a true output, and every flop with reset onto
  DFFASRHQNx1, whose output is inverted. These flops are 28 % of the area of a tuner
  CIC. All figures above are with this mapping.
- `make pnr` has routed only the output stage, with no DRC violation and
  positive hold slack at both corners. It fails setup only on the
  input-to-output paths of its flags (-295.8 ps at WC). The resolver was
  still in detailed routing when these figures were taken. After global
  routing it held 11,227 instances including tap cells and 1,499.3 um2, with
  a worst setup slack of -268.4 ps (its idle flags) and a worst hold slack
  of +20.3 ps over both corners. The framer had passed clock tree synthesis
  with 14,032 instances and 2,778.6 um2, setup -234.7 ps and hold +10.6 ps.
  The other units were not laid out in the time available. Cells and area in the layout table leave out fill
  and tap cells. The output stage gets a core at 20 % utilization because its
  packet-buffer macro is taller than a square core at 40 %.
- Single-row wide RAMs (the matched-filter windows, 51 macros) drive every
  macro column from one address or enable net until placement buffers it.
  The carrier-context, timing-history and fourth-stage FFT arrays stay in
  flops, although each would take less area on register-file macros (the
  memories chapter, section 6).
- The 0.25 Msym/s carrier's packets and MER are checked only by `make
  test-top_rate_extremes_long` (40 million cycles), which has not been run.
  One carrier reprogrammed while fifteen run is checked only by `make
  test-top_sixteen_reprogram`, which ran once on the design before the last
  carrier-recovery change: every carrier including the reprogrammed one
  delivered bit-exact packets, and it failed only on carrier 4's bin, as
  `top_sixteen` does.
- The OVERRUN event cannot be raised by a legal configuration, and no test
  raises HUNT_OVERFLOW at the top level (the framer unit test does).
- The formal proofs leave out the path-metric spread beyond the first 12
  clocks of a block (across context reloads only the simulation assertion
  `a_metric_spread` checks it), the engine multipliers, pre-adders and full
  33-term tree (the tree is proved at 9 terms), the byte order inside an
  output packet, and ownership proofs of the timing, carrier-recovery and RS
  syndrome contexts.
- The output stage trusts the decoder's packet framing: a packet without
  TLAST at byte 188 keeps writing past its slot. This cannot occur with whole
  packets from the RS decoder and was seen only in formal counterexamples
  with free input.
- `viterbi_ber_target` passes at 0.042 dB, but a 200,000-bit point near BER
  1e-4 holds about 20 errors in bursts, so the figure moves by tenths of a
  decibel with the noise draw (an earlier draw gave 0.345 dB).
- The START check refuses a RESOLVER threshold at or above the
  wrong-hypothesis weight but accepts the rate-1/2 reset value at rate 2/3,
  so software must still write the per-rate value with CODE_RATE.
- The carrier lock timer runs on while data decode with a carrier lock
  threshold that the link cannot reach, and then requests acquisition and
  holds the loop after every preload (review finding RV-02, only its reset
  threshold part fixed). Stopping the timer at resolver lock and running the
  loop on after an expiry kept an OQPSK carrier from ever reaching carrier
  lock, so both were taken out again. Software must set LOCK.THRESHOLD for
  the link (the reset A/4 is reached from about Es/N0 7 dB for QPSK).
- The cover point `c_back_to_back` of the top-level AXI4-Stream checker is
  not hit by any test: the output stage may always leave a gap between two
  packets. It is listed in `dv/known_failures.txt`.
- The register testbench presets counters for its saturation test with a
  hierarchical `force` on the counter flops.
- Carrier and timing recovery each hold a per-carrier context store with
  forwarding (`svk_carrier_context`, `svk_timing_context`) that one shared
  module could serve.
- A 180 degree slip that no re-resolution announced leaves the bytes up to
  the next sync inverted, and the deinterleaver spreads them over up to 12
  codewords, which are then flagged uncorrectable (about 11 packets per step
  in `top_slip`).
- OQPSK timing recovery at the limit of one sample per 3 clocks is exercised
  at unit level only for BPSK and QPSK.
- The Viterbi decoder has no flush: the last partial block of a carrier
  waits for more input, so latency is long for slow carriers.
- Two mutants are waived with their reasons in the table (rows 13 and 31),
  the most allowed.
- `.ci/run` has been timed on eight cores only (22.2 minutes, beside a
  synthesis and a layout run). The two-core time is an estimate from the 99
  CPU-minutes of that run, not a measurement.
- Formal property 1 (one owner per context slot, no state leaking between
  carriers) is proved for the deinterleaver and the output stage, and for
  the Viterbi path-metric context only as its write-back rule. No proof
  compares two copies of the ACS array to show that the carriers' metrics
  stay apart.
