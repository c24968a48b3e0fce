Burst detector microarchitecture
--------------------------------

svk_burst is the planned unit of burst mode. Its correlator is one in-order
pipeline shared by all burst carriers that takes one interpolant per clock
and never stalls, so detections of several carriers never queue there. A
detection enters a short queue in front of one estimator pipeline, whose
result goes to timing recovery as one hand-off item. The other units change
as section 7 lists. This release of the RTL contains none of it, and the
stage names and module split below are the plan for the implementation.

The planned modules are listed below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - svk_burst_correlator
     - Stages B0 to B7: window access, products, lag-1 correlation, pair
       power, threshold and local maximum, per-carrier pair flops
   * - svk_burst_queue
     - Pending detections, one per carrier, served by symbol rate
   * - svk_burst_centre
     - Centre window read, lag-8 and lag-32 products, block sums, energy
   * - svk_burst_estimator
     - Estimator pipeline: stage tokens, the context of each detection, the
       shift search and the arctangent pipelines of the correlations
   * - svk_burst_arctangent
     - One vectoring arctangent pipeline of 18 steps, four instances
   * - svk_burst_timing
     - Integer square roots, reciprocal, delta, r_pk and tau0
   * - svk_burst_gain
     - Frequency unwrap, phase, AGC gain and soft-step noise
   * - svk_burst_handoff
     - Metric, hand-off item, status words and the estimator busy flags
   * - svk_burst_sqrt
     - Integer square root, two result bits a clock
   * - svk_burst_hold
     - A value carried from stage to stage in hops of four clocks
   * - svk_burst_pkg
     - Preamble constants, item types, widths

1. Correlator pipeline
~~~~~~~~~~~~~~~~~~~~~~

An interpolant item from timing recovery is accepted in every clock
(``timing_burst_ready`` is tied high), because timing recovery cannot hold
an interpolant once it has computed it. The table lists the stages.

.. list-table:: Correlator pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - B0
     - Issue: carrier's armed flag and epoch check, Z array read of word
       {carrier, phase}
   * - B1
     - Word from the RAM (zero when its valid flop is clear); scaling to x;
       product z of x with the carrier's last value of that phase (four
       12 x 12 multiplies)
   * - B2
     - Saturation of z; window shift, S update; Z write-back
   * - B3 to B5
     - Lag-1 correlation: two constant-sign adder trees of 63 inputs, two
       levels a stage
   * - B6
     - Pair sum with the carrier's previous C; squares of the pair (two
       20 x 20 multiplies)
   * - B7
     - THRESHOLD x Sp (16 x 32 multiply) and the comparison; local maximum
       of the carrier's pending candidate; candidate update; detection out;
       X slot write

The per-carrier flops hold the armed flag, the newest x of each phase, C of
the last three interpolants, S and P of the last interpolant, the pending
candidate and the counts of those interpolants, about 250 bits a carrier.
Because a detection needs the look-ahead, the candidate of interpolant i is
resolved in B7 of interpolant i + 1. The pair values of interpolant i are
written in B7 and read in B6 of interpolant i + 1 of the same carrier, which
comes at least 3 clocks later, so the flops need no forwarding.

2. Windows
~~~~~~~~~~

Each carrier has two words in each of two 1R1W arrays, one for its on-time
and one for its mid interpolants. The Z array holds the 63 products of 26
bits and S (31 bits), 1,669 bits a word, and the correlator reads and writes
it for every interpolant. The X array holds the 64 values of 24 bits, 1,536
bits a word, as a circular buffer: the correlator writes one slot per
interpolant with the register-file write mask, and the estimator reads the
whole word and rotates it by the carrier's slot pointer. The X slot is
written in B7, and not at all for the look-ahead interpolant of a
detection. The look-ahead has the phase of interpolant i - 1, so a write in
B2 would overwrite the oldest value of the centre window when c = i - 1.
The Z word is
shifted physically, because the adder trees take the products in a fixed
order. A carrier thus holds 2 x (1,669 + 1,536) = 6,410 bits, and sixteen
carriers 102.6 kbit in macros.

Consecutive interpolants of one carrier alternate between the on-time and
the mid word, so one word is touched at most every second interpolant of its
carrier. In the waiting state W is at most 1, so a carrier makes at most one
interpolant per matched-filter sample, and its samples are at least 3 clocks
apart. The same word is therefore read again at least 6 clocks after it was
read, later than its write-back in B2, and the arrays need no bypass. Each
word has its own valid flop, cleared at a restart and at every arming, so a
cleared window reads as zero and no RAM is cleared by a loop.

3. Peak and arming
~~~~~~~~~~~~~~~~~~

B7 compares the pair power of the new interpolant with that of the
candidate, which is the previous interpolant of the carrier. A candidate that
passed the threshold and exceeded its own predecessor becomes a detection
when the new power does not exceed it. The detection disarms the carrier
and copies to the queue entry the three correlations around the centre, the
centre's phase and count, and P and Sp of the detected interpolant.
``timing_burst_rearm[c]`` clears both valid flops of the carrier and its
pair flops, and arms it. An item of a disarmed carrier passes B0 and is
dropped.

4. Estimator
~~~~~~~~~~~~

The queue holds one entry per carrier and starts one detection every 4
clocks, taking the pending carrier of the highest symbol rate. The rate is
the carrier's term of the aggregate rate rule, which the register file
passes with the active set. The estimator is a fixed-latency pipeline with
this initiation interval of 4 clocks. Counting the clock of
``detection_valid`` as E0, the X word is read in E1 and the hand-off item is
valid in E57. The stages are listed below.

.. list-table:: Estimator pipeline
   :header-rows: 1

   * - Stage
     - Clocks
     - Work
   * - Centre
     - E0 to E7 (8)
     - X array read in E1 and rotation by the slot pointer in E2. 88 lag
       products on 22 complex multipliers and 64 squares in E3 to E6, summed
       into C_8, C_32 and E in E4 to E7. Block sums in E3
   * - Arctangent
     - E8 to E28 (21)
     - Shift search in E8, the group on three pipelines in E9, and C_8 and
       C_32 on two of them in E10. A pipeline takes 19 clocks with the turn
       into the right half plane
   * - Timing
     - E29 to E44 (16)
     - Three square roots in E29 to E36, D and N in E37, reciprocal of D in
       E38 to E41, delta, r_pk and tau0 in E42 to E44
   * - Frequency and phase
     - E29 to E53 (25)
     - u8, u32, F and the table indices in E29, rotation of the block sums
       in E30 and E31, their sum V in E32 and its shift in E33. The angle of
       V in E34 to E52 and P63 in E53, beside the timing and gain stages
   * - Gain and noise
     - E45 to E52 (8)
     - Reciprocal of r_pk in E45 to E48, G and N_pre in E49 to E52. N64, its
       square root and A_ref Psi q run beside the timing stage (E29 to E41)
   * - Metric
     - E0 to E7 (8)
     - Reciprocal of Sp and BURST_METRIC, beside the centre stage
   * - Hand-off
     - E55 and E56 (2)
     - Item and status words in E55, epoch check and output registers in
       E56

V has an arctangent pipeline of its own. On a grid of exactly 4 clocks it
could use the free slot of the third group pipeline, but detections may
also arrive with longer gaps, and the group of a detection 25 clocks later
would then meet V on that pipeline. A value that is needed more than 4 clocks
after it was formed is carried in registers loaded every 4 clocks (module
svk_burst_hold), because the next detection reaches a register no earlier
than 4 clocks after the previous one.

The reciprocals use the seed table and Newton-Raphson step of carrier
recovery (module svk_carrier_reciprocal), and the block sums are turned by
the carrier rotator (module svk_carrier_rotator) with the mirrored table
index 1,023 - k, because that rotator turns by minus its phase. No stage
holds a divide operator or a loop over a RAM. Every multiplier has operands of
at most 18 bits, except the two 22 x 13 products of M0 and LAMBDA.

5. Hand-off
~~~~~~~~~~~

The hand-off item to timing recovery carries the fields below. It has a
valid and no ready. Timing recovery holds one item per carrier, and a carrier
can have only one outstanding, because it is disarmed until its burst ends.

.. list-table:: Hand-off item
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - tag
     - carrier, epoch
     - Carrier of the detection
   * - tau0
     - 24
     - Position of tail symbol 0, 8.16 interpolants
   * - frequency
     - 32
     - F
   * - phase
     - 32
     - P63
   * - gain
     - 24
     - G, U4.20
   * - noise
     - 16
     - N_pre

An item whose epoch is stale when it leaves the estimator is dropped, and
``burst_regs_idle[c]`` follows the rule of the other units.

6. Restart
~~~~~~~~~~

A restart of carrier c clears its valid flops, pair flops, candidate and
queue entry and arms it. A detection of c already inside the estimator runs
on and is dropped at the hand-off by its stale epoch, which is compared with
the carrier's epoch in E56. The carrier's estimator busy flag is set from E1
to E57 of each of its detections, whether the item is handed over or
dropped.

7. Changes in the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Burst mode changes the other units as the table lists.

.. list-table:: Planned changes
   :header-rows: 1

   * - Unit
     - Change
   * - svk_timing
     - Burst state and interpolant count per carrier in flops; interpolant
       port to svk_burst; hand-off register per carrier; the step at T0 with
       eta widened to U5.23; burst gains and the gear count in the loop
       filter; position tags, first and last flags and the preload fields on
       the item to carrier recovery; rearm pulse and abandon input
   * - svk_carrier
     - Drop of untagged items; preload on the first item; data-aided error
       with the known tail point; mismatch count, confirmation and abandon;
       burst gains until BURST.GEAR; N_pre into the soft step; burst_start
       and burst_end on the soft item; the lock state machine and timer
       bypassed for burst carriers
   * - svk_resolver
     - Burst start at map 0 and phase 0; weights over the phase-0
       hypotheses only; timeout and flips off; fill drop from burst_fill;
       burst_start and burst_last on code bits
   * - svk_viterbi
     - Known-state path metrics at burst start; ring base, written-step
       count and first-traceback rule reset at burst start; flush block and
       traceback from state 0 at burst_last; padded lone step in the
       two-step ring; traceback starting on either half of a word
   * - svk_framer
     - Burst path beside HUNT and LOCK: polarity and group phase from the
       burst start, sync classification with the sync-error event, no
       deinterleaver, drop of the bits after codeword N - 1
   * - svk_acq
     - No request is ever raised for a burst carrier
   * - svk_regs
     - Burst registers, counters and events; NS and the fill count from
       the V(n) table at START; the OQPSK check; the 8PSK acquisition and
       lock timer checks skipped for burst carriers; ``burst_regs_idle`` in
       the idle AND
   * - svk_demod_top
     - svk_burst instance and its connections, and no other logic

8. Memories
~~~~~~~~~~~

The two window arrays are added to the memory table of the block. Both are
1R1W on macros at 16 carriers.

.. list-table:: Burst memories, default build
   :header-rows: 1

   * - Memory
     - Organization
     - Ports
   * - Z windows
     - 32 x 1,669 bits
     - 1R1W
   * - X windows
     - 32 x 1,536 bits, 64 slots of 24 bits with write mask
     - 1R1W
