Burst detector microarchitecture
--------------------------------

svk_burst is the planned unit of burst mode. Its correlator is one in-order
pipeline shared by all burst carriers that takes one interpolant per clock
and never stalls, so detections of several carriers never queue there. A
detection enters a short queue in front of one estimator pipeline, whose
result goes to timing recovery as one hand-off item. The other units change
as section 7 lists. The RTL contains the unit top, the correlator, the
queue and the estimator.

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

An interpolant item from timing recovery is accepted in every clock, because
timing recovery cannot hold an interpolant once it has computed it. The
correlator takes one item per clock, never stalls and sends a detection
record to the queue 8 clocks after the look-ahead item entered. Its stages
are given in the table below.

.. list-table:: Correlator pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - B0
     - Input port: epoch and enable check, armed flag, Z array read of word
       {carrier, phase}, x = floor(r / 16)
   * - B1
     - Word from the RAM, zero when its valid flop is clear; z(63) from
       four 12 x 12 multiplies and sat13; window shift
   * - B2
     - S update and Z write-back; levels 1 and 2 of the lag-1 trees
   * - B3
     - Tree levels 3 and 4; Sp = S(i) + S(i - 1)
   * - B4
     - Tree levels 5 and 6 give C(i); THRESHOLD x Sp (16 x 32 multiply)
   * - B5
     - Pair sum Cp(i) = C(i) + C(i - 1), with C(i - 1) forwarded from B6 or
       B7; THRESHOLD x Sp doubled for a BPSK carrier
   * - B6
     - P(i) from two 20 x 20 squares; abs(C(i))^2 and abs(C(i - 1))^2
   * - B7
     - Threshold compare 256 P(i) >= THRESHOLD x Sp(i); local maximum of
       the carrier's candidate; candidate update; detection record; X slot
       write

The window is shifted in B1, so the shifted word is registered once and
feeds both the write-back and the adder trees in B2. Each tree first pairs
each of the 31 products of positive sign with one of the 32 of negative
sign and subtracts the last negative one from zero, so the five levels
that follow only add. The rails grow from 13 bits to the 19 bits of C.

The per-carrier state is held in flops. The table gives its content, the
stage that reads it and the stage that writes it.

.. list-table:: Per-carrier state
   :header-rows: 1

   * - State
     - Bits
     - Read
     - Written
   * - Armed flag (unit top)
     - 1
     - B0, B7
     - After a detection, at a clear
   * - Z word valid flops (unit top)
     - 2
     - B0
     - B2
   * - Last x of each phase
     - 48
     - B1
     - B1
   * - S of the last interpolant
     - 31
     - B3
     - B3
   * - C of the last three interpolants
     - 114
     - B5 (or forwarded from B6 and B7), B7
     - B7
   * - Candidate flag, centre choice, phase, count, P and Sp
     - 82
     - B7
     - B7
   * - X slot pointer and full flag of each phase
     - 14
     - B7
     - B7

A carrier holds 292 bits. Items of one carrier may follow each other in
consecutive clocks. The last x, S, candidate and slot state are read and
written in one stage, so they need no forwarding. The history of C is written
in B7, and the next interpolant of the carrier reads C(i - 1) in B5. When the
previous item of the carrier is still in B6 or B7, its C is taken from that
stage instead of the history. If that item is dropped, by a clear or because
the carrier was disarmed, the item in B5 is dropped too, so the forwarded
value is never used wrongly.

The threshold and the modulation of the carrier are selected in B3, a stage
ahead of the multiply, because the configuration port arrives late in the
clock. For a BPSK carrier the product THRESHOLD x Sp is shifted left by one
bit on its way from B5 to B6, off the multiply and square paths, and the
compare in B7 is one bit wider.

2. Windows
~~~~~~~~~~

Each carrier has two words in each of two 1R1W arrays, one for its on-time
and one for its mid interpolants, at address 2 x carrier + on_time. The Z
word holds S (31 bits) above the 63 products of 26 bits, with z(k) in
product k - 1, so z(1) is at the bottom. It is shifted physically, because
the adder trees take the products in a fixed order. The correlator reads
the word in B0 and writes it back in B2. Consecutive interpolants of one
carrier alternate between the on-time and the mid word, so a word is read
again at least 2 clocks after its last read. A read in the clock of the
write-back takes the write data through the read-during-write bypass of
svk_ram_1r1w, and the Z valid flop, which is set only in the clock after
the write, is forwarded from the write port in B0.

The X word holds 64 values of 24 bits as a circular buffer. The correlator
writes one slot per interpolant in B7 through the bit mask of
svk_ram_1r1w_mask. Slot k receives the value written while the carrier's
slot pointer of that phase was k, and the pointer is zero after a clear. A
full flag is set when slot 63 is written. The detection record carries the
slot of x_c(63), one below the pointer of the centre's phase. The look-ahead
interpolant of a detection writes no slot, because it has the phase of
interpolant i - 1 and would overwrite the oldest value of the centre window
when c = i - 1.

The estimator reads the whole X word one clock after its enable, and the
unit top forces to zero every slot at or above the pointer of a window that
is not full. The estimator therefore sees the zero-filled window of a
cleared carrier as the specification defines it, without any clearing of
the RAM.

A restart or a rearm of a carrier clears its Z valid flops, slot pointers,
full flags and pair state in one clock. A cleared Z word reads as zero, so
S stays the sum of its products.

3. Peak and arming
~~~~~~~~~~~~~~~~~~

B7 compares the pair power of the new interpolant with that of the
candidate, which is the previous interpolant of the carrier. A candidate that
passed the threshold and exceeded its own predecessor becomes a detection
when the new power does not exceed it. The centre choice abs(C(i))^2 >=
abs(C(i - 1))^2 is made when the candidate is written, so the detection clock
only selects the three correlations of the record from the history. The
record leaves B7 through a flop and disarms the carrier in the next clock.
An item of the carrier that reaches B7 while the record is in that flop is
dropped in B7, because the armed flag has not yet fallen.

The armed flag is checked in B0 and again in B7. An item that passed B0
before the detection is dropped in B7 without a state update or an X write.
``timing_burst_rearm[c]`` and a restart clear the carrier's windows and
arm it, and its items in B1 to B7 are dropped. An item of the carrier in B0
in the clock of the clear is kept as the first item of the cleared windows.

4. Estimator
~~~~~~~~~~~~

The queue holds one entry per carrier and starts one detection every 4
clocks, taking the pending carrier of the highest symbol rate and, among
equal rates, the one that arrived first. The rate is burst_rate, the
carrier's term of the aggregate rate rule, which the register file passes
with the active set. Two matrices of flops give the order. The rate matrix
holds burst_rate of every carrier compared with that of every other, and is
registered because the rates change only at a restart. The age matrix marks,
at each arrival, every entry already pending as older. An entry is issued
when no other eligible entry beats it, into an output register that feeds
the estimator. A restart clears the carrier's entry and blocks its issue in
the same clock.

An entry that arrives while the estimator is free is issued in the next
clock. Behind a detection issued in the clock before and one entry of the
same or a higher rate, it waits 8 clocks, the share of the latency budget.
The estimator is a fixed-latency pipeline with this initiation interval of
4 clocks. Counting the clock of ``detection_valid`` as E0, the X word is
read in E1 and the hand-off item is valid in E57. The stages are listed
below.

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

A restart of carrier c clears its windows and pair state, drops its items
in the correlator, clears its queue entry and arms it. A detection of c
already in the output register or inside the estimator runs on and is
dropped at the hand-off by its stale epoch, which is compared with the
carrier's epoch in E56. The carrier's ``estimator_busy[c]`` is set from E1 to
E57 of each of its detections, whether the item is handed over or dropped.

``burst_regs_idle[c]`` is registered and goes low while any of the places
below holds an item of c whose epoch is not the current one: the correlator
stages B1 to B7, the record between the correlator and the queue, the queue
entry, the queue output and the estimator. The estimator can hold a
detection of the old epoch beside a new one, so a restart marks everything
that it holds of c as stale, and the mark stays until ``estimator_busy[c]``
has fallen and no issue of c is on its way in.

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
1R1W on ``fakeregfile_32x46`` macros at 16 carriers and in flops at one
carrier, where each holds two words.

.. list-table:: Burst memories, default build
   :header-rows: 1

   * - Memory
     - Organization
     - Ports
     - Macros
   * - Z windows
     - 32 x 1,669 bits
     - 1R1W
     - 37
   * - X windows
     - 32 x 1,536 bits, 64 slots of 24 bits with bit mask
     - 1R1W, svk_ram_1r1w_mask
     - 34

9. Verification
~~~~~~~~~~~~~~~

The unit test ``burst_detector`` compares every detection record at the
estimator input, the centre window that the estimator reads for it, and C(i),
P(i) and Sp(i) of every item that reaches B7 of an armed carrier with the
fixed-point detector model ``dv/burst/detector_model.py``. The model is
written from sections 2.1 to 2.5 of the burst mode chapter. It also
generates the stimulus, QPSK bursts at Es/N0 4 dB and 20 dB with random
timing and frequency offsets (within plus and minus Rs/16) in continuous
noise, on six carriers interleaved at random gaps with the items of a
carrier at least 3 clocks apart. Carriers 0, 1 and 3 share one burst plan
and one item spacing, so their detections meet in the queue, and 1 and 3
share a burst_rate. Carriers 6 and 9 run at thresholds of 8 and 3 and detect
often on noise. Each detection is followed by a rearm 400 clocks later, half
of them in the clock of an item of the carrier, and each carrier is
restarted once in the middle of a window, one clock after one of its items.
In the nominal passes an item of the old epoch follows the restart and must
be dropped, and the dense passes leave no free clock for it.

The test ``burst_detector_close`` runs the same carriers and checks in runs
of items 1 and 2 clocks apart: one carrier in consecutive clocks, two
carriers alternating, or a mix of both, with idle clocks between some runs.
About 70% of its items come within 2 clocks of the previous item of their
carrier. The test ``burst_detector_data`` feeds eight BPSK carriers with
125,000 symbols of random data each, at Es/N0 20 dB on the even carriers and
near noise-free on the odd ones, followed by three real bursts, the first 60
symbols after the data. Its testbench rearms a carrier 400 clocks after each
detection of the block, so every false detection is counted, and fails when
the block makes more detections than the real bursts plus 2 per 2,000,000
symbols. The model fails the test if it misses a real burst. The passes are
given in the table below.

.. list-table:: Detector unit test passes
   :header-rows: 1

   * - Test
     - Pass
     - Stimulus
   * - burst_detector
     - 1
     - Six bursts a carrier, below 0.48 items a clock, seed 1
   * - burst_detector
     - 2
     - Six bursts a carrier, about 0.85 items a clock, seed 2
   * - burst_detector
     - 3
     - Ten bursts a carrier, below 0.48 items a clock, seed 3
   * - burst_detector
     - 4
     - Ten bursts a carrier, about 0.97 items a clock, seed 5
   * - burst_detector_close
     - 1
     - Six bursts a carrier, runs 1 and 2 clocks apart, seed 7
   * - burst_detector_close
     - 2
     - Ten bursts a carrier, runs 1 and 2 clocks apart, seed 8
   * - burst_detector_data
     - 1
     - 1,000,000 BPSK data symbols and 24 bursts on eight carriers, about
       0.8 items a clock, seed 21

The testbench checks every record and statistic bit by bit, that no other
detection is issued, that every centre window read matches the model's
window, and that ``burst_regs_idle`` is high at the end. The bound checker
``svk_burst_checker`` asserts that a detection comes only from an armed
carrier, that a carrier never has two detections outstanding, that the X
window of an outstanding detection is never written, that the on-time and
mid items of a carrier alternate and a Z word is never read in the clock
after its read, that the queue issues at most once in 4 clocks and in order
of rate and then arrival, that a rearm never meets an outstanding detection,
and that a stale entry keeps the carrier busy.

The results of the last run, with the estimator of this unit in place, are
given in the table below. The wait runs from the record leaving the
correlator to the record at the estimator input. Its longest value of 12
clocks comes from carriers 0, 1 and 3 detecting within a few clocks of one
another, three carriers at about 15 Msym/s each, where the budget allows
the queue about one symbol (22 clocks). The 24 detections of the data pass
are its 24 real bursts.

.. list-table:: Detector unit test results
   :header-rows: 1

   * - Test, pass
     - Items
     - Rearms, restarts
     - Statistics matched
     - Detections matched
     - Longest wait, clocks
   * - burst_detector, 1
     - 23,316
     - 137, 6
     - 20,149
     - 138 of 138
     - 4
   * - burst_detector, 2
     - 23,128
     - 86, 6
     - 17,080
     - 87 of 87
     - 8
   * - burst_detector, 3
     - 37,421
     - 259, 6
     - 31,575
     - 260 of 260
     - 12
   * - burst_detector, 4
     - 38,152
     - 128, 6
     - 28,934
     - 129 of 129
     - 9
   * - burst_detector_close, 1
     - 24,722
     - 87, 6
     - 19,776
     - 88 of 88
     - 2
   * - burst_detector_close, 2
     - 37,296
     - 144, 6
     - 29,017
     - 145 of 145
     - 3
   * - burst_detector_data, 1
     - 2,016,180
     - 24, 0
     - not kept
     - 24 of 24
     - 2

The unit test ``burst_estimator`` drives svk_burst_estimator alone with
detection records and X words from the fixed-point estimator model
``dv/burst/estimator_model.py``, written from section 3 of the burst mode
chapter. The records of real bursts come from a fixed-point detector of
sections 2.2 to 2.4 in the same program, run on interpolants of the design
study with frequency offsets within plus and minus Rs/16 (both ends
included) and timing offsets over the symbol. The cases are QPSK at Es/N0
4 dB with rails of 0.3, 0.075 and 0.025 of full scale, QPSK at 20 dB with
rails of 0.3 and 0.9, BPSK at 4 dB and 8PSK at 12 dB with rails of 0.075
and 0.5. Edge records (zero vectors, D of zero and below, both delta
clamps, the r_pk and G clamps, G of zero, N64 of zero, vectors on the axes,
full-scale windows, Sp of zero and the metric clamp) and random records
follow. The sixteen carriers mix BPSK, QPSK and 8PSK with agc_reference from
0 to 0xFFFF. Detections come every 4 clocks with gaps of 5 to 80 clocks
between groups, a train of twenty detections of one carrier fills the
pipeline, and restarts land from 1 to 90 clocks after a detection, on both
sides of the epoch check in E56.

The testbench compares every hand-off item and status word bit by bit,
checks that each leaves exactly 57 clocks after its detection and that every
stale one is dropped, and checks the X read and ``estimator_busy`` in every
clock. The model fails the test when its vectors miss one of 32 listed
estimator paths, the even group shifts 0 to 20 among them. The bound checker
``svk_burst_estimator_checker`` asserts the initiation interval, the
latency, that an item leaves only with its carrier's current epoch, and the
rise and fall of the busy flags. The results of the last run are given in
the table below.

.. list-table:: Estimator unit test results
   :header-rows: 1

   * - Seed
     - Detections
     - From real bursts
     - Items matched
     - Dropped as stale
   * - 11
     - 332
     - 96
     - 317
     - 15
   * - 29
     - 1,196
     - 160
     - 1,121
     - 75

On every real burst of both seeds the model gives the same delta, F, P63, G
and N_pre as the fixed-point render of the design study.
