=====================
Design review results
=====================

.. sectnum::

Review of the architecture
--------------------------

The architecture was reviewed before design work by reviewers who took no part
in it and had only the requirements and the plan. They worked concrete cases
through the plan and recomputed its budgets. Each fault that they could show is
listed in the table below with its fix and the run that covers it. A second
review of the same plan, done by reading alone, added the cases SR-1 to SR-4.
The 8PSK addition to the architecture was reviewed in the same way before its
design work, and DR-12 to DR-16 are its findings. Burst mode was reviewed in
the same way before its design work, partly with a NumPy simulation of the
detector, and DR-17 to DR-21 are its findings. Where no test covers a case
yet, the last column says so. A named top-level test runs in ``make
test`` unless the verification plan lists it under ``make test-extended``.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - DR-01
     - critical
     - OQPSK locked at plus or minus 90 degrees makes timing pair Q of one
       symbol with I of the next, an odd code-bit offset that the QPSK
       puncturing phases cannot express, so the carrier reacquires forever
       at four of the five rates.
     - OQPSK uses the bit-level puncturing phases (2, 3, 4, 6, 8) with all
       four maps.
     - ``resolver_hypotheses`` (every rate, map and odd OQPSK offset).
       ``top_sixteen`` runs OQPSK at every rate, each at one carrier phase,
       and ``top_corner_2_16_5`` and ``top_corner_5_12_5`` run OQPSK at
       rates 2/3 and 3/4. ``top_oqpsk_phases`` runs OQPSK at every rate and
       at phases 0, 45, 90, 135, 180 and 270 degrees with frequency and
       symbol-rate offset, and delivers bit-exact packets at every rate.
   * - DR-02
     - major
     - With the OQPSK rails realigned before timing recovery, the Gardner
       S-curve scales with cos 2 theta of the carrier phase error and changes
       sign every 40 symbols at 8 Msym/s and 50 kHz offset, so timing cannot
       lock.
     - The OQPSK timing loop runs open at the nominal step until carrier lock.
       SR-1 moved the OQPSK detector after derotation.
     - ``carrier_chain`` (OQPSK with frequency and symbol-rate offset reaches
       timing and carrier lock) and ``top_oqpsk_45`` (OQPSK acquisition with
       40 kHz and 15 ppm offset, packets delivered).
   * - DR-03
     - major
     - A payload of identical packets with a per-packet scrambler reload has
       a 204-byte period with about 13 false sync positions, and the framer
       locks on one about 93% of the time.
     - Eight-packet groups with the first sync inverted, the scrambler
       reloaded at 0xB8 and run through the group, polarity from the
       one-in-eight pattern.
     - ``framer_sync`` (identical-packet carrier locks at the true position)
       and ``top_identical`` (identical payload through the whole chain).
   * - DR-04
     - minor
     - At +Rs/8 the fourth-power line reads as bin -512, and the carrier loop
       false-locks 90 degrees per symbol away.
     - The fold sign comes from the correlation of the nonlinearity of the mid
       and on-time interpolants, used within two bins of the fold.
     - ``acq_sweep`` (plus and minus Rs/8 and just inside both, within one
       bin) and ``top_fold`` (offsets of plus and minus 0.99 Rs/8 through the
       whole chain to bit-exact packets).
   * - DR-05
     - critical
     - A carrier disabled during its acquisition leaves the engine waiting for
       symbols that never come, and every later request hangs.
     - One pending bit per carrier, and a job is dropped when its carrier's
       epoch changes or the carrier is disabled.
     - ``acq_control`` and ``acq_random`` (restart and disable in mid-job,
       then other carriers served).
   * - DR-06
     - major
     - A legal restart of one carrier raises its lane above one job per clock,
       and an untouched carrier on the same lane overruns.
     - The register file refuses a start that breaks the lane, matched-filter
       or D rule.
     - ``regs_unit`` (boundary sets accepted and refused). ``top_reprogram``
       reprograms one carrier while another runs, and the untouched carrier
       delivers throughout, but that test fails for another reason (the
       reprogrammed BPSK carrier's first packet comes after the test's cycle
       budget, listed in the known issues).
   * - DR-07
     - major
     - One valid flop over several window words lets a never-written word
       reach the filters, traceback can read unwritten decisions, and an item
       issued before a restart can revalidate a context at retire.
     - A valid flop per carrier and word, a written-step count for traceback,
       and write-back only for items of the current epoch.
     - ``engine_filters``, ``engine_control``, ``viterbi_decode``,
       ``timing_recovery`` and ``carrier_loops`` start from random RAM
       contents and restart carriers in mid-traffic. The top-level tests run
       from random initial state.
   * - DR-08
     - minor
     - A -90 degree slip is counted as a cycle slip by the resolver and again
       as a 180 degree slip by the framer.
     - The resolver marks the decoded stream at every re-resolution and the
       framer does not count the polarity change that follows.
     - ``resolver_hypotheses`` and ``framer_sync``. At the top level
       ``top_irq`` puts a -90 degree phase jump into a locked QPSK carrier
       and expects the CYCLE_SLIP event and no POLARITY_SLIP event in the
       200,000 clocks that follow, then POLARITY_SLIP for a 180 degree jump,
       and it checks that no CYCLE_SLIP comes before the jump. ``top_slip``
       steps a locked
       QPSK carrier by 180, +90 and -90 degrees and counts exactly 2 cycle
       slips and 1 polarity slip, with no packet index lost.
   * - DR-09
     - major
     - Four restarts in a few microseconds wrap the 2-bit epoch while a
       codeword or packet of the old run is still stored, and stale data is
       delivered as current.
     - A restart purges the carrier's stored items, RESTART_BUSY holds until
       every unit reports none left, and a restart is refused while busy.
     - ``regs_unit`` (busy and refusal), ``rs_decoder`` (queued codewords
       purged), ``output_stage`` (restart with a packet on the bus) and
       ``top_restarts`` (four STARTs in a row of a carrier with a stalled
       sink and queued packets, and no packet of an earlier run delivered
       after them).
   * - DR-10
     - minor
     - Sixteen timing contexts of about 320 bits exceed the 4,096-bit flop
       limit, and a RAM read inside the per-sample recursion would not meet
       the clock.
     - Eta, step and integrator in flops, the history in a 1R1W RAM with
       forwarding.
     - ``timing_recovery`` (one carrier at one sample per clock). The
       synthesis report (``make synth``) has not been run.
   * - DR-11
     - minor
     - 1/R^5 has no finite binary form for 57 of the 63 ratios, so the CIC
       gain cannot be normalized exactly.
     - The tuner chapter states the mantissa width, the rounding and the
       bound, and the model uses the same table.
     - ``tuner_gain`` (every R from 2 to 64).
   * - DR-12
     - critical
     - 8PSK at rate 2/3 with c0 on X1: a 180 degree rotation inverts X1 and
       Y1 of every period, and 110 per period is the codeword of the input
       1010..., so a symmetry and its 180 degree partner give equal
       syndromes. The resolver picks the wrong one about half the time, the
       decoded data are XORed with 1010..., the framer never locks, and no
       timeout fires because carrier and resolver stay locked. Rates 5/6 and
       7/8 tie in pairs and in groups of four.
     - The resolver chapter lists the tie groups per rate and phase. The
       framer's map flip request moves the resolver to the next member of
       its tie group, each flip counted as one cycle slip. A step within a
       group costs one sync loss and is recovered by the flips. A START of
       an 8PSK carrier is refused when CARRIER_TIMEOUT leaves no room for
       the flips.
     - ``resolver_checks`` (tie list against an independent computation
       from the check equations), ``resolver_8psk`` and
       ``resolver_8psk_corner`` (every symmetry at every rate and phase,
       flips through each group), ``regs_small`` (lock-timer rule per rate),
       ``top_8psk_tie_start`` (first lock from every tie member at 2/3, 5/6
       and 7/8) and ``top_8psk_steps`` (steps of 45, 90 and 180 degrees).
   * - DR-13
     - critical
     - The traceback read one step per clock for 226 clocks a block, so the
       decoder sustained 0.566 steps per clock. 80 Msym/s of 8PSK at rate
       7/8 needs 0.63, or 0.79 with the 1.25 margin. One 40 Msym/s rate 7/8
       carrier waiting behind fifteen others reaches 1,337 steps in a
       1,024-step input buffer, stalls the resolver for every carrier, and
       the engine input FIFOs overrun.
     - The traceback reads two steps per clock from two-step ring words of
       130 bits, in the same ring size. A block period is 136 clocks, the
       decoder sustains 0.941 steps per clock, and the input-buffer bound is
       854 steps.
     - ``viterbi_decode`` (capacity run of at least 0.79 steps per clock,
       and one carrier at 0.315 steps per clock behind fifteen others
       peaking at 845 of the 854 steps) and ``top_8psk_sixteen`` (sixteen
       carriers at 80 Msym/s in aggregate at rate 7/8).
   * - DR-14
     - major
     - The eighth power of the mid and on-time interpolants correlates with
       a mean of 2p^8 (about 0.04 at roll-off 0.35) against a spread of about
       22 per symbol at Es/N0 14 dB, so the fold sign is wrong about 40% of
       the time even at K = 16. A wrong alias leaves the loop Rs/8 off and
       the lock detector reports a false lock.
     - For 8PSK the fold sign comes from the fourth-power correlation, whose
       phase at the fold is plus or minus pi/4. A START of an 8PSK carrier
       with fewer than 4 acquisition frames is refused.
     - ``acq_8psk_sweep`` (offsets to plus and minus Rs/16 and just inside
       both sides of the fold, within one bin), ``regs_small`` (FRAMES rule)
       and ``top_8psk_fold`` (offsets near plus and minus Rs/16 through the
       whole chain).
   * - DR-15
     - minor
     - STATUS.HYPOTHESIS and the resolver's hypothesis output were 5 bits,
       so a T45 symmetry at phase 7 could not be reported.
     - Both are 7 bits wide, STATUS.HYPOTHESIS at bits 22:16.
     - ``regs_small`` and ``regs_unit`` (hypotheses with maps 8, 13 and 15
       at phase 7 read back), ``resolver_8psk``.
   * - DR-16
     - minor
     - Soft values of c0 and c1 taken linearly from Q and I are the max-log
       values only where the point lies nearer its own axis. At 67.5 degrees
       the linear form gives 0.707 where max-log gives 1.00, 3 dB low on half
       the points, and a target against the same demapper cannot see it.
     - The carrier chapter states the exact max-log forms, with the
       max(0, abs(Q) - abs(I)) term in s0 and the matching term in s1.
     - ``carrier_loops`` (both triples against the model at every sector,
       points near 67.5 degrees included) and ``viterbi_ber_8psk_target``
       (rate 2/3 against the floating-point decoder with the same
       demapper).
   * - DR-17
     - critical
     - QPSK at 40 Msym/s with D = 4: the local maximum waits for the next
       interpolant (about 4 clocks), the correlator takes about 5 more, the
       estimation 33 and the wait for the next sample up to 4. The step then
       lands about 46 clocks after the last unique-word symbol, after tail
       symbol 3 (33 clocks) has passed, so the rule of the first plan abandoned
       every burst at 40 Msym/s. The plan also preloaded a carrier phase that
       no unit computed.
     - A tail of 32 symbols and a budget of 100 clocks from the last
       unique-word interpolant to the step, split by stage with the look-ahead,
       the estimator queue and the wait for the next sample (burst mode
       chapter, section 4). Tail symbol 15 is the first tagged symbol of every
       burst, and a step that lands later abandons the burst, which leaves 29
       clocks of margin at 40 Msym/s. svk_burst computes the phase of the last
       unique-word symbol from a coherent sum of its last 16 symbols, in four
       blocks derotated by the frequency estimate (burst mode chapter, section
       3.6).
     - ``burst_latency`` (unit, two 40 Msym/s carriers detecting within a
       few symbols, 67 to 70 clocks from the look-ahead interpolant to the
       hand-off against 73), ``burst_queue`` (unit, a 40 Msym/s detection
       behind fifteen slower ones), ``timing_burst`` (unit, steps at tail 15
       and later) and ``top_burst_40m`` (a burst carrier at 40 Msym/s with
       every stage at its full latency, packets bit-exact).
   * - DR-18
     - major
     - On noise alone a threshold below 0.20 of the normalized lag-1 statistic
       gives more than 2 false maxima in 2,000,000 symbols. At that threshold,
       Es/N0 3 dB and a quarter-symbol timing offset, one interpolant phase
       misses 1.1% of bursts (1.3% at Rs/16), ten times the target of the first
       plan.
     - The statistic is the coherent power of the on-time and mid correlations
       summed over the incoherent power of their products (burst mode chapter,
       section 2.3), which keeps the false-detection rate independent of level
       and of partial windows, and the miss target is set at Es/N0 4 dB across
       the whole symbol. The reset threshold of 20.0 gives, in the design study
       ``dv/burst/burst_study.py``, 0.2 false detections per 2,000,000 symbols
       and at most 7 misses in 10,000 bursts at any timing offset (burst mode
       chapter, section 2.6).
     - ``burst_detect_sweep`` (unit, 10,000 bursts at timing offsets over
       the whole symbol in steps of 1/16, frequency offsets to plus and minus
       Rs/16, at most 1 in 1,000 missed) and ``burst_false`` (unit,
       2,000,000 noise-only symbols). The design study is not a test.
   * - DR-19
     - major
     - With the soft step carried over from burst to burst, a terminal at 3 dB
       that follows one at 20 dB (step about 0.04 A where 0.25 A is needed) has
       its soft values six times too large and clipped, about 1 dB lost at the
       packet-error knee over the first 1,024 decisions.
     - Every burst starts its soft step from the unique word's noise estimate
       scaled by the AGC preload (burst mode chapter, sections 3.7 and 6.2),
       never from an earlier burst, and the noise windows restart at payload
       symbol 0.
     - ``carrier_burst`` (unit, QPSK bursts at 20 dB then 4 dB, soft items
       against the carrier model) and ``top_burst_levels`` (consecutive
       bursts alternating between Es/N0 20 dB and 4 dB, packets and counters
       as the model's).
   * - DR-20
     - major
     - A frequency error of 0.3% of Rs handed to a loop with B_L T = 0.005
       gives a peak phase error of about 52 degrees after 120 symbols, a QPSK
       quadrant slip for 38% of bursts, and the first plan turned slip
       detection off in burst mode.
     - The estimate unwraps the lag-8 and lag-32 correlations in turn from the
       lag-1 one (burst mode chapter, section 3.4), 0.064% of Rs RMS at Es/N0 4
       dB in the design study. The carrier loop runs with burst gains over the
       tail and the first BURST.GEAR payload symbols, section 6.6 of that
       chapter states the rule that bounds the hand-off phase error, and the
       resolver's slip detection and the framer's polarity rule stay on for
       burst carriers (section 7 of that chapter). The design study meets the
       target for 8PSK at 12 dB and BPSK at 4 dB but not for QPSK at 4 dB
       (section 6.6 of that chapter), where the hand-off remains open.
     - ``burst_estimators`` (unit, frequency and timing errors against the
       model over offsets to plus and minus Rs/16) and ``top_burst_handoff``
       (a short run of 16-packet bursts at QPSK 4 dB and 8PSK 12 dB). The
       target of 1,000 bursts has the named long case
       ``top_burst_handoff_long``, outside ``make test``, which was not run
       on the block.
   * - DR-21
     - major
     - A three-packet burst at rate 5/6 has 4,905 steps, 38 blocks and a flush
       of 41 steps. The two-step ring holds each even step for its odd partner,
       so the lone last step is never written and the traceback from state 0
       reads a stale decision. The next burst then starts on an odd slot, and
       every later word pairs steps of different blocks.
     - A lone last step is written as a padded word, a traceback may start on
       either half of a word, and every burst starts on an even slot with the
       ring base, the written-step count and the first-traceback rule reset
       (burst mode chapter, section 7.2).
     - ``viterbi_flush`` (unit, flush blocks of every length from 1 to 128
       at every rate, three-packet bursts back to back at 5/6 and 7/8 with
       odd flush blocks of 41 and 43 steps) and ``top_burst_back_to_back``
       (three-packet bursts back to back at zero guard at rates 5/6 and 7/8,
       packets bit-exact).
   * - SR-1
     - critical
     - OQPSK realigned before carrier derotation works only near multiples of
       90 degrees. At 45 degrees the paired rails mix a0 with mid-transition
       values, and no later rotation recovers the symbol.
     - Timing sends unstaggered on-time and mid interpolants, carrier
       recovery derotates both and then delays I, and computes the OQPSK
       Gardner error from the derotated rails for the timing loop.
     - ``carrier_chain`` and ``top_oqpsk_45`` (OQPSK at 45 degrees with
       frequency and rate offset, packets delivered).
   * - SR-2
     - major
     - At rate 5/6 inverting every Q bit adds a codeword, so each map ties
       with its mirror image and a carrier can stay on the wrong map with no
       packets.
     - The framer pulses a flip request after a programmed time without lock
       and the resolver then takes the other map of the pair.
     - ``resolver_hypotheses`` (flip cases), ``framer_sync`` (flip
       timeout) and ``top_iq_swap`` (rate 5/6 QPSK with I and Q exchanged in
       the channel, packets bit-exact).
   * - SR-3
     - major
     - One TREADY for every carrier lets one carrier's stalled sink stop all
       carriers, because AXI4-Stream forbids withdrawing a presented byte.
     - A per-carrier packet-ready input; a packet starts only when its bit is
       set.
     - ``output_stage`` (one carrier's sink held unready while the others
       deliver) and ``top_restarts`` (one sink unready for 250,000 clocks
       while the other carrier delivers every packet).
   * - SR-4
     - major
     - Three 40 Msym/s carriers at rate 7/8 pass the lane, matched-filter and
       D rules but need 0.63 trellis steps per clock from the decoder.
     - The start check also bounds the sum of W/(2D), the aggregate symbol
       rate, by 80/333.33.
     - ``regs_unit`` (three 40 Msym/s carriers refused, two accepted).

Review of the sync hunt, slip rule and lock timer
-------------------------------------------------

The parallel sync hunt of the framer, the resolver's slip rule under carrier
lock, the carrier lock timer and the MER snapshot were reviewed after they
were built, by a reviewer who took no part in them and read the requirements
and the interface and architecture chapters but not the RTL. The reviewer
worked cases through the chapters and recomputed the hunt queue size, the
lock and delivery bounds and the resolver settings, which all held. The
faults shown are listed in the table below.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - RV-01
     - critical
     - Two stream inversions during the hunt, the first between the first
       sync byte and the next, the second after lock, make the framer lock on
       a group phase one codeword off and confirm it. Every later group gives
       two polarity slips and reloads the descrambler one codeword late, so
       every packet is uncorrectable and sync is never lost.
     - The group phase is confirmed only at the next group start seen as
       0xB8 with no slip before it, and dropped on any slip before that.
     - ``framer_sync`` (double-inversion cases) and ``framer_bounds``.
   * - RV-02
     - major
     - The lock threshold reset value 0x4000 equals the AGC reference, so the
       QPSK lock metric never reaches it in noise. The lock timer then
       restarts acquisition every 8,192 decisions and holds the loop during
       each job.
     - The reset threshold is A/4 (0x1000), reached from about Es/N0 7 dB.
       Each carrier runs one lock state machine (acquire, pull-in, locked).
       Its timer counts only pull-in decisions while resolver and framer are
       not both locked, and a decoding carrier that loses lock returns to
       pull-in with no request. Stopping the timer at resolver lock had
       livelocked an OQPSK carrier of ``top_corner_5_12_5``, because its
       timing loop closed on carrier lock alone. It decoded at an open-loop
       sampling point whose lock metric stayed below the threshold, so it
       never locked, and nothing retried it once it drifted off. OQPSK timing
       now also closes in pull-in while the carrier decodes. The RV-05 fix
       made resolver lock (RESOLVER_LOCK) need carrier lock, so the state
       machine now takes the resolver's hypothesis lock on its own port
       (resolver_carrier_lock), in which code bits are sent whatever the
       carrier lock. RESOLVER_LOCK and the slip count keep their meaning.
     - ``regs_unit`` (reset values), ``carrier_loops`` (a decoding carrier
       below its threshold, a lock loss while decoding),
       ``top_carrier_timeout``, ``top_corner_5_12_5`` and ``top_lock_fsm``
       (a carrier whose threshold is out of reach decodes with no
       acquisition after framer lock). ``resolver_hypotheses`` checks the
       hypothesis lock against the reference.
   * - RV-03
     - major
     - With CARRIER_TIMEOUT at 0 a preload that never reaches carrier lock is
       never retried, because the resolver timeout counts only under carrier
       lock.
     - With the lock timer off, the resolver timeout also counts without
       carrier lock.
     - ``resolver_hypotheses`` and ``resolver_hypotheses_corner``
       (``timeout_open`` case).
   * - RV-04
     - major
     - A 90 degree slip in the middle of a resolver window can leave no
       valid hypothesis for that window. The window's code bits are not sent,
       the framer's flywheel is off by their number of bits, and sync is lost
       and hunted again (about one slip in ten at rate 1/2).
     - A locked carrier with no valid hypothesis keeps sending on the one it
       holds for one more window (a hold-over), and only a second such window
       in a row unlocks it, so no code bit of a step is dropped. The resolver
       chapter bounds the packets flagged per step at each rate (14 or 15,
       none lost) from the window, the re-resolution time and the
       deinterleaver spread.
     - ``resolver_steps`` (a 90 degree step at every symbol of a window at
       every rate, one slip and every code bit sent), ``top_slip``, and
       ``top_slip_random`` (twenty 90, -90 and 180 degree QPSK steps at
       drawn window positions at rates 1/2, 3/4 and 7/8, in ``make
       test-extended``). An OQPSK 90 degree step is met by one quarter turn
       of the carrier loop at held timing, which the resolver counts as the
       cycle slip, and ``top_slip_random_oqpsk`` runs eleven such steps and
       seven 180 degree steps on three OQPSK carriers at the same rates.
   * - RV-05
     - minor
     - A slip within one and a half windows after carrier lock rises is
       re-resolved with no event, because a slip needs two steady windows.
     - Slips are counted in resolver lock, which RESOLVER_LOCK shows. It is
       entered at a decision on a steady window and left at any code bit
       without carrier lock, and every switch in it is a cycle slip, a leading
       hypothesis included. Every 90 degree step after resolver lock is
       therefore counted once, and the events table states that rule. Code
       bits sent outside resolver lock are marked, so the framer settles the
       polarity again before it counts a 180 degree inversion, and a turn of
       the carrier loop at the end of pull-in is no longer counted as a
       polarity slip.
     - ``resolver_steps``, ``resolver_hypotheses`` (pull-in and carrier lock
       dropout with no slip), ``top_slip``. ``top_reprogram`` checks that
       neither carrier counts a slip, and ``top_irq`` that the -90 degree
       jump raises CYCLE_SLIP once and nothing before it.
   * - RV-06
     - minor
     - The steady flag samples the live carrier lock when a code bit reaches
       the resolver, so whether a slip right after lock is counted depends
       on other carriers' traffic in the shared queues.
     - Every symbol carries the carrier lock taken after its own lock update,
       and the resolver reads the lock of a code bit from it alone.
     - ``resolver_hypotheses`` (the reference follows the flags of the
       stimulus whatever the interleaving of 16 carriers). ``top_determinism``
       (in ``make test-extended``) compares one carrier alone and beside
       fifteen others, whose bursts hold its last symbol without lock in the
       queue past the lock rise, so the design before this fix, kept as the
       deliberate test bug D1, fails it.
   * - RV-07
     - minor
     - A resolver timeout or lock loss from a symbol already in flight when
       an acquisition result arrives starts a second job for the carrier.
     - A carrier has at most one request outstanding, from the request
       until carrier recovery applies its preload. Requests from any source
       in that time are merged into it.
     - ``acq_merge`` (jobs started and results per request source), and
       ``top_acq_single`` (ACQ_DONE event and ACQ_DONE_COUNT). A request
       from a symbol issued before the current preload is ignored by its
       preload parity: ``acq_stale`` at unit level and ``top_acq_stale`` at
       the top, which the deliberate test bug D2 fails.
   * - RV-08
     - minor
     - RESOLVER left at its rate-1/2 reset value with CODE_RATE 7/8 lets
       noise lock the resolver, because a wrong hypothesis weighs 16 per 256
       code bits.
     - The register chapter pairs RESOLVER with CODE_RATE, and a START is
       refused when the threshold times the puncturing period is 128 or
       more.
     - ``regs_unit`` and ``regs_small`` (pairing scenario at every rate).
   * - RV-09
     - minor
     - At rate 5/6 with a map timeout of 2 periods and three hits needed, the
       map flips before any candidate can lock, so lock never comes.
     - The map flip request is held while a candidate keeps scoring.
     - ``framer_sync``.
   * - RV-10
     - minor
     - A MER snapshot held across a STOP and START makes a later MER_SIGNAL
       read return the previous run's signal sum.
     - Every restart of the carrier releases its snapshot.
     - ``regs_unit``, ``regs_small`` and ``regs_single``.

Review of the search before confirmation and the resolver symbol FIFO
---------------------------------------------------------------------

The search of the framer that goes on beside a lock until it is confirmed,
and the symbol FIFO of the resolver, were reviewed from the interface and
architecture chapters, without the RTL, by a reviewer who took no part in
them. The reviewer worked false and true candidates through the framer
chapter in every order, recomputed the lock and delivery bounds, the flip
bound F, the Viterbi buffer level and the FIFO depth, and found the faults
below. RF-10 and RF-11 were found afterwards, by the load tests and by the
unit tests of the framer.

.. list-table:: Findings of the review of the search before confirmation
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - RF-01
     - major
     - A candidate held at framer_hits that hits again has no defined count.
       At framer_hits 15 a four-bit count wraps, and a true candidate held
       behind a standby may never lock while it holds every flip off.
     - Hit counts stop at framer_hits, and a candidate whose count is
       framer_hits after a hit or a slip reaches framer_hits at that bit.
     - ``framer_false_lock`` (a candidate held at framer_hits 15).
   * - RF-02
     - major
     - The window is corrected bit by bit with the carrier's flag, and a
       takeover changes the flag anywhere in the period. A true sync byte
       within seven bits of it reads as neither value and misses.
     - The window is kept as received, and each check and each delivered
       byte reads it through one flag.
     - ``framer_false_lock`` (a takeover seven bits before a true sync
       position on an inverted stream).
   * - RF-03
     - major
     - A false lock entered less than a period before the true candidate
       reaches framer_hits has a miss count of zero, so the true candidate
       waits as the standby for up to 1,631 bits. Lock and delivery miss
       the framer chapter's bounds and the flip bound F in about one visit
       in ten at framer_hits 2.
     - A candidate at framer_hits takes over a flywheel that has not scored
       since its lock bit, at the bit at which it would lock in HUNT. A
       displaced flywheel that has reached no sync position waits as the
       standby.
     - ``framer_false_lock`` (false locks before the true candidate at
       framer_hits 2 and 3, and a false takeover of a true lock that is
       handed back).
   * - RF-04
     - major
     - One errored sync byte between lock and confirmation leaves no score
       within 1,632 bits, and a flip request that has fallen due is
       released and moves the resolver off the transmitted member.
     - None. The rule predates the search before confirmation, and the
       bounds of the framer chapter assume sync bytes without error. The
       case is listed in the known issues of the README.
     - None.
   * - RF-05
     - minor
     - One errored sync byte hands an unconfirmed true lock to a false
       standby, which the earlier rule did not.
     - The standby takes over only a flywheel that has not scored since its
       lock bit, or at the miss that would lose the lock.
     - ``framer_false_lock`` (a proven true lock with one errored sync byte
       beside a false standby, at framer_misses 1, 2 and 3).
   * - RF-06
     - minor
     - A re-resolution mark during an unconfirmed lock reaches the carrier
       only, so a takeover can count a polarity slip that the resolver
       announced.
     - In LOCK a mark also reaches the standby, and before confirmation
       every candidate that started before the marked bit.
     - No case of its own. ``framer_sync`` places marks in HUNT and in
       LOCK, but none while a standby is held.
   * - RF-07
     - minor
     - Read literally, a slip of a candidate or the standby while the
       carrier is in LOCK pulses the polarity slip event.
     - Only a slip of the carrier at its own sync position pulses it.
     - ``framer_false_lock`` and ``framer_sync`` (event counts as the
       model gives).
   * - RF-08
     - minor
     - Text of the register, framer, carrier and architecture chapters
       still described the earlier search and the four-clock resolver.
     - Corrected.
     - None (text).
   * - RF-09
     - minor
     - The FIFO depth of the resolver was argued from the mean load, which
       bounds no queue.
     - The resolver architecture chapter derives 32 entries from at most
       two symbols per carrier above the mean rate.
     - ``resolver_flow`` (peak level 21 of 32, no hold),
       ``top_8psk_load``, ``top_8psk_load_random`` and
       ``top_burst_8psk_load`` (carrier_resolver never held).
   * - RF-10
     - major
     - With the resolver mended, fifteen 8PSK symbols of one instant still
       took carrier recovery 45 clocks, because it started one 8PSK symbol
       in three clocks, and a symbol waiting for its carrier's previous one
       blocked every symbol behind it. Timing recovery then held the engine
       and a 38.7 Msym/s carrier overran.
     - Carrier recovery takes one symbol a clock at every modulation, and
       its input queue issues the oldest symbol whose carrier is free, so a
       waiting symbol is passed by the others.
     - ``carrier_load``, ``top_8psk_load``, ``top_8psk_load_random`` and
       ``top_burst_8psk_load`` (timing_carrier never held, no overrun).
   * - RF-11
     - major
     - Found by the unit tests of the rule above. At framer_hits 1 every
       random match displaced an unproven flywheel at its first sync byte,
       so on random payload a true lock was displaced within about 128
       bits and never returned. A true flywheel displaced while a false one
       waited as the standby was dropped.
     - Beside a lock a candidate reaches framer_hits only at a score, and a
       displaced fresh flywheel replaces a standby that has not scored.
     - ``framer_bounds`` (framer_hits 1) and ``framer_false_lock``.
