Carrier recovery
----------------

svk_carrier takes one interpolant item per symbol from timing recovery, scales
it by an automatic gain, derotates both interpolants by a 32-bit carrier NCO
and forms hard decisions for BPSK, QPSK, OQPSK or 8PSK. A hard-decision Costas error drives a second-order
loop whose frequency integrator is preloaded by the acquisition engine. A lock
detector, an MER estimator and a noise estimator run per carrier, and a soft
quantizer whose step follows the noise estimate delivers one soft item per
symbol to the resolver. An 8PSK symbol gives six soft values, two triples of
max-log values for the two sets of symmetries that the resolver tries.

OQPSK arrives unstaggered: each item carries the mid and on-time interpolants
of both rails at the same instants. After derotation the unit pairs the I
value of the on-time interpolant of item n with the Q value of the mid
interpolant of item n + 1, which is the Q symbol instant. Pairing after
derotation keeps OQPSK correct at every carrier phase. The unit also forms the
OQPSK timing error from the derotated rails and returns it to timing recovery.

Every carrier has its own context. The results of a carrier depend only on its
own items, its preloads and its configuration.

1. Ports
~~~~~~~~

The unit has the ports below. All are synchronous to ``clk``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``regs_config[c]``, ``regs_state[c]``, ``regs_restart[c]``
     - in
     - Active parameters, run state {enable, epoch} and one-clock restart of carrier c
   * - ``timing_carrier_valid``, ``_ready``, ``_item``
     - in, out, in
     - One item per symbol: tag, mid interpolant, on-time interpolant (16-bit I and Q)
   * - ``acq_carrier_valid``, ``_item``
     - in
     - Frequency preload (tag, phase increment per symbol, 32 bits), no ready
   * - ``resolver_carrier_lock[c]``, ``framer_carrier_lock[c]``
     - in
     - Hypothesis lock of the resolver and frame sync lock of carrier c. Both high means the carrier decodes
   * - ``carrier_timing_error_valid``, ``_item``
     - out
     - OQPSK timing error of one item (tag, 16 bits), no ready
   * - ``carrier_resolver_valid``, ``_ready``, ``_item``
     - out, in, out
     - One soft item per symbol (tag, six soft values, carrier_lock, quarter_turn, preload_parity)
   * - ``carrier_regs_lock[c]``
     - out
     - Carrier c is in the locked state (section 6)
   * - ``carrier_timing_lock[c]``
     - out
     - Carrier c is locked, or in pull-in while it decodes. Closes the OQPSK timing loop
   * - ``carrier_regs_lock_lost[c]``
     - out
     - One-clock pulse when carrier c leaves the locked state
   * - ``carrier_acq_request[c]``
     - out
     - One-clock pulse when carrier c enters the acquire state
   * - ``carrier_acq_request_parity[c]``
     - out
     - Preload parity of the symbol that raised ``carrier_acq_request[c]``, valid with it
   * - ``carrier_acq_preloaded[c]``
     - out
     - One-clock pulse when a preload of carrier c has been applied
   * - ``carrier_regs_mer_error[c]``, ``carrier_regs_mer_signal[c]``
     - out
     - MER accumulators of the last complete window, 32 bits each
   * - ``carrier_regs_noise[c]``
     - out
     - Noise estimate of the last complete window, 16 bits
   * - ``carrier_regs_idle[c]``
     - out
     - No item of carrier c with a stale epoch was held or accepted in the previous clock

2. Configuration
~~~~~~~~~~~~~~~~

The unit reads the fields below from ``regs_config[c]`` while carrier c runs.
They must only change at a restart of the carrier. Sample values are in units
of 2^-15 of full scale.

.. list-table:: Fields read
   :header-rows: 1

   * - Field
     - Format
     - Range
     - Meaning
   * - ``modulation``
     - enum
     - BPSK, QPSK, OQPSK, 8PSK
     - Decision rule, error detector and soft mapping
   * - ``carrier_kp``
     - unsigned U0.16
     - 0 to 65,535
     - Proportional gain: phase step of carrier_kp x e / 2^16 cycles per unit error
   * - ``carrier_ki``
     - unsigned, 16 bits
     - 0 to 65,535
     - Integral gain: frequency step of carrier_ki x e / 2^22 cycles per symbol per unit error
   * - ``agc_reference``
     - unsigned, 16 bits
     - 1 to 32,767
     - Target magnitude A of each rail at the decision point, and for 8PSK the target radius
   * - ``agc_shift``
     - unsigned, 5 bits
     - 0 to 31
     - AGC step 2^-agc_shift per unit amplitude error
   * - ``lock_threshold``
     - unsigned, 16 bits
     - 0 to 65,535
     - Lock is declared at a window mean of at least T and lost below T / 2
   * - ``lock_window_log2``
     - unsigned, 4 bits
     - 0 to 15
     - Lock window of 2^lock_window_log2 symbols
   * - ``mer_window_log2``
     - unsigned, 4 bits
     - 0 to 15
     - MER and noise window of 2^mer_window_log2 symbols
   * - ``carrier_lock_timeout``
     - unsigned, 16 bits
     - 0 to 65,535
     - Lock timer after a preload, in units of 256 decisions; 0 disables the timer

3. Symbol processing
~~~~~~~~~~~~~~~~~~~~

The context of a carrier holds the NCO phase P and frequency F (32-bit phase
words, 2^32 = one cycle), the gain G (U4.20) and the lock state of section 6.
A start or restart sets P = 0, F = 0, G = 1.0 (2^20) and the acquire state.
The steps below run once per item, in this order.

1. Preload. If a preload arrived since the previous item of the carrier, F is
   set to the preload word, the carrier enters pull-in, the lock detector
   window restarts and the lock timer starts from zero.
2. AGC. With g = floor(G / 2^8) (U4.12), each rail of both interpolants becomes
   sat16(floor(x g / 2^12)).
3. Phases. The on-time phase is P. The mid phase is P - floor(F_s / 2), where F_s
   is F read as signed, because the mid interpolant is half a symbol earlier.
4. Derotation. The table index is the top 10 bits of the phase,
   k = floor(phase / 2^22), and the table gives c = round(16,384 cos(2 pi (k + 0.5) / 1,024))
   and s = round(16,384 sin(2 pi (k + 0.5) / 1,024)) from a 256-entry quarter wave
   sampled at the centre of each interval. The derotated point is
   I' = sat16(floor((I c + Q s + 2^13) / 2^14)) and
   Q' = sat16(floor((Q c - I s + 2^13) / 2^14)).
5. Decision point (d_I, d_Q). BPSK, QPSK and 8PSK use the derotated on-time
   point. OQPSK uses d_I = I' of the on-time point of the previous item and
   d_Q = Q' of the mid point of this item. The first OQPSK item after a start
   has no previous item. It only primes the history: no decision, loop, AGC or
   estimator update, and no soft item.
6. Costas error, with sgn(0) = +1. BPSK: e = sat16(d_Q sgn d_I). QPSK and OQPSK:
   e = sat16(d_Q sgn d_I - d_I sgn d_Q). 8PSK: e = floor((d_Q p_I - d_I p_Q) / 2^12)
   with the decided point p of section 11, which is Im(y conj(p)) for
   y = d_I + j d_Q. Its magnitude never exceeds 17,736, so it needs no saturation.
7. Loop. In pull-in and locked: F = F + floor(carrier_ki x e / 2^5) and then
   P = P + F + 2 x carrier_kp x e, both modulo 2^32. In the acquire state the
   loop is held and P = P + F.
8. Quarter turn, OQPSK only (section 5). A quarter turn adds 2^30 to the new P.
9. AGC update. With a = abs(d_I) for BPSK, a = floor((d_I p_I + d_Q p_Q) / 2^12)
   for 8PSK (the projection on the decided point) and
   a = floor((abs(d_I) + abs(d_Q)) / 2) otherwise,
   G = clamp(G + floor(32 (A - a) / 2^agc_shift), 0, 2^24 - 1). An 8PSK
   carrier therefore settles at radius A, where a QPSK carrier has rails of A
   and radius 1.414 A.

The loop delay is one symbol: the error of symbol n changes the phase and the
frequency used by symbol n + 1 of the same carrier. The AGC delay is also one
symbol. The 8PSK error has a gain of A per radian, as for BPSK, where QPSK has
2 A, so an 8PSK carrier needs twice the QPSK carrier_kp and carrier_ki for
the same loop bandwidth.

4. OQPSK timing error
~~~~~~~~~~~~~~~~~~~~~

For every accepted item m of an OQPSK carrier the unit returns one error on
``carrier_timing_error_valid``, in item order, tagged with the item's tag. The
error is zero while the carrier is locked and the quarter-turn score R' of
section 5 is above its hold level. The I rail uses its own on-time points and the mid point between them. The Q rail
has its symbol instants at the mid interpolants, so its midpoint is the
on-time interpolant between them. With derotated values of item m (on-time O,
mid M) and of item m - 1 (on-time O_p, mid M_p, all zero for the first item):

  e(m) = sat16(floor((M_I (O_pI - O_I) + O_pQ (M_pQ - M_Q)) / 2^15))

The error leaves in the same clock in which ``carrier_regs_lock[c]`` first
shows the lock state after item m.

5. Lock detector
~~~~~~~~~~~~~~~~

While the loop runs, each decision adds a metric to the window sum S:
abs(d_I) - abs(d_Q) for BPSK, 2 min(abs(d_I), abs(d_Q)) - max(abs(d_I), abs(d_Q))
for QPSK and OQPSK, and a - 5 abs(e) for 8PSK, with the AGC amplitude a and
the Costas error e of section 3. A locked loop gives about A, and an unlocked
one a mean near or below zero. After 2^lock_window_log2 decisions the mean
floor(S / 2^lock_window_log2) is compared with T = lock_threshold, and S is
cleared. A mean of at least T is a good window, and a mean below floor(T / 2)
is a bad window. The lock state machine acts on them.

The lock threshold should be reachable at the lowest Es/N0 of the link. A
simulation of the QPSK lock metric with AWGN, ideal phase and settled AGC
gives a mean of about 0.58 A at Es/N0 12 dB, 0.47 A at 10 dB, 0.33 A at 8 dB
and 0.26 A at 7 dB, and a turning constellation gives about -0.22 A. The reset
threshold is therefore A / 4 (0x1000 with the reset AGC reference 0x4000),
which is reached from about 7 dB. A carrier whose link stays below the
threshold still decodes, because the state machine keeps it in pull-in, but
it never shows carrier lock.

The 8PSK metric is A at the ideal points and falls by five times the
tangential error, because the points are only 22.5 degrees from a decision
boundary. A double-precision simulation with AWGN, ideal phase and radius A,
printed by ``make test-carrier_loops``, gives a mean of 0.55 A at Es/N0 16 dB,
0.44 A at 14 dB, 0.31 A at 12 dB, 0.25 A at 11 dB and 0.19 A at 10 dB, and
about +0.005 A for a turning constellation at any Es/N0. The reset threshold
A / 4 therefore applies to 8PSK unchanged and is reached from about 11 dB. With
the reset reference 0x4000 the 8PSK radius is 0x4000.

A 90 degree step of an OQPSK carrier at fixed timing leaves the loop at an
unstable point. Its decision point then pairs each rail with the other rail's
transitions, and the lock metric falls to about -0.25 A. The same signal is
also a valid constellation at half a symbol of timing, so a closed timing loop
would otherwise move there and the decoded stream would gain or lose a code
bit. The unit therefore compares, for every OQPSK decision, the metric m with
the metric m90 of the decision point turned by a quarter cycle, which pairs
d_I90 = Q' of the previous on-time point with d_Q90 = I' of this mid point
(same formula as m). A score R per carrier sums the difference, is held at
or above zero and is limited to H = 16 x agc_reference:

  R' = min(max(R + m90 - m, 0), 16 x agc_reference)

R is unsigned and 19 bits wide, and the sum before the limits needs 21 bits
with sign. R is cleared at a start, by a preload before the update of the
preloaded item, and on every item that is not an OQPSK decision. A carrier in
the locked state whose R' reaches H makes a quarter turn: 2^30 is added to P
after the loop update, R is cleared, and the soft item of the symbol carries
quarter_turn = 1. Otherwise R = R'. The turn restores the constellation at
unchanged timing, either unrotated or inverted, and the resolver counts it as
a cycle slip (resolver chapter, section 5). While the carrier is in the
locked state and R' is above the hold level of 4 x agc_reference, the OQPSK
timing error of the item is returned as zero, so timing holds its sampling
point until the turn. BPSK and QPSK carriers never turn.

The hold needs lock because a turn does. In pull-in a carrier can sit for
thousands of symbols near the point a quarter cycle off, where the score
has no drift and rises to H. A timing loop closed on decoding (carrier_timing_lock)
and held there would keep the carrier at that point until noise moved it a
quarter cycle, which shifts the code bits by one and costs framer sync.

In normal tracking m90 - m has a negative mean, about -1.0 A at Es/N0 20 dB,
-0.77 A at 12 dB and -0.45 A at 7.5 dB, so R stays near zero. A 90 degree
step changes the sign of the mean, and R then rises to H. The limit is set by
the lowest Es/N0 at which rate 1/2 decodes, 7.5 dB. There the double-precision
receiver model reached at most about 12 A in 955,000 locked symbols without a
step, and the number of excursions above a level fell by a factor of about
nine for every further 2 A, which extrapolates to fewer than one false turn in
10^8 symbols.
The same model turns 12 to 37 symbols after a 90 degree step at 12 and 20 dB
and at most 51 symbols after it at 10 dB, within the bound of the resolver
chapter (section 5). Between 7.5 and 8.5 dB the turn can take up to about 90
symbols. The score of a locked carrier whose signal is lost drifts without
bias, so such a carrier can still turn before a bad window ends its lock.

6. Lock state machine
~~~~~~~~~~~~~~~~~~~~~

Each carrier has one state machine for its acquisition, pull-in, lock and
re-acquisition. A carrier decodes when ``resolver_carrier_lock[c]`` and
``framer_carrier_lock[c]`` are both high. Both are registered at the unit's
input and read by the decision of each item.

The resolver input is the hypothesis lock, in which the resolver sends code
bits on the hypothesis it holds (resolver chapter, section 9). It does not
wait for carrier lock, so a carrier whose link stays below the lock threshold
is still seen as decoding. Resolver lock (RESOLVER_LOCK) cannot serve here,
because it is entered only under carrier lock, and the timer would then
acquire such a carrier again while it delivers packets.

The transitions are listed below. A preload, a start and a restart act in
every state and take precedence over the rows of the table.

.. list-table:: Lock state transitions
   :header-rows: 1
   :widths: 12 40 12 36

   * - State
     - Condition
     - Next state
     - Loop and outputs
   * - any
     - start or restart
     - acquire
     - Loop held, lock low, no request
   * - any
     - preload applied to an item
     - pull-in
     - Loop runs from the preload word, window and timer restart,
       ``carrier_acq_preloaded[c]`` pulses
   * - acquire
     - no preload
     - acquire
     - Loop held (P = P + F), no lock window, timer stopped
   * - pull-in
     - good window
     - locked
     - Lock rises
   * - pull-in
     - timer reaches its period, and the same decision gives no good window
     - acquire
     - ``carrier_acq_request[c]`` pulses, loop held
   * - pull-in
     - otherwise
     - pull-in
     - Loop runs, timer counts decisions without decoding
   * - locked
     - bad window while the carrier decodes
     - pull-in
     - ``carrier_regs_lock_lost[c]`` pulses, loop runs on, timer from zero
   * - locked
     - bad window while the carrier does not decode
     - acquire
     - ``carrier_regs_lock_lost[c]`` and ``carrier_acq_request[c]`` pulse,
       loop held
   * - locked
     - otherwise
     - locked
     - Loop runs

The machine requests acquisition only on its way into the acquire state, so a
carrier that decodes is never sent back to acquisition by its own lock timer
or by a low lock metric. Requests from the registers or the resolver are not
visible to this unit, and the loop keeps running until their preload arrives.
The acquisition engine merges every request of a carrier, from any source,
into the outstanding one until ``carrier_acq_preloaded[c]`` (acquisition
engine chapter, section 3). A request of this unit that follows one of the
resolver therefore starts no second job, and the preload that answers the
first one also ends the acquire state.

Every symbol carries a preload parity, the number of preloads applied to its
carrier since the last restart, up to and including its own, modulo 2. The
parity of carrier c toggles when a preload is applied to an item, in the
clock of the ``carrier_acq_preloaded[c]`` pulse, and is cleared by a restart.
The soft item gives it in ``preload_parity``, and ``carrier_acq_request_parity[c]``
gives it with each request. The acquisition engine ignores a request whose
parity is not the one of the carrier's last preload (acquisition engine
chapter, section 3). A request of this unit always carries the current parity,
because the next item of a carrier is taken only after the previous one has
left the lock detector.

``carrier_timing_lock[c]`` is high in the locked state and in pull-in while
the carrier decodes. A decoding carrier tracks its phase, so the OQPSK timing
error of section 4 is valid. Timing recovery closes its OQPSK loop on it,
which lets a carrier whose open-loop sampling point keeps the lock metric
below T converge in timing and then reach lock. If timing were closed on lock
alone, such a carrier could decode without ever locking, and with the timer
held by decoding it would drift until it lost the signal.

7. Lock timer
~~~~~~~~~~~~~

The timer catches a preload that does not lead to lock, and a signal that is
lost in pull-in, so that the carrier asks for acquisition again without
waiting for the resolver. It is a count of decisions in pull-in. Every
decision in pull-in while the carrier does not decode adds one. A decision
while the carrier decodes, and every decision in another state, sets it to
zero, and a preload sets it to zero before the decision of the preloaded item,
which therefore counts as the first. When the count reaches
256 x carrier_lock_timeout and that decision does not raise lock, the carrier
enters the acquire state. A carrier_lock_timeout of 0 disables the timer, and
the resolver timeout then retries a preload that never reaches lock (resolver
chapter, section 7).

Lock can only be set at the end of a lock window, so the timeout should be a
whole number of lock windows with room for the loop to pull in. The reset
value of 64 units (16,384 decisions) is 64 windows at the default lock window
of 256 decisions. A carrier that has lost its signal while locked first needs
a bad window. If it still decodes then, it enters pull-in, and it is requested
again one timer period after decoding stops.

A link that stays below the lock threshold is held only by decoding. Its
resolver and framer must therefore both lock within one timer period of the
preload, and the timeout must be set with room for the frame sync hunt at the
carrier's code rate. At a code rate with tie groups (8PSK at 2/3, 5/6 and
7/8, QPSK and OQPSK at 5/6) the hunt also contains the framer's map flips. The
register chapter (section 5) gives the least timeout for each modulation and
rate, and the reset value covers all of them.

8. MER and noise estimators
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The MER estimator works on the decision point (d_I, d_Q) after AGC and
derotation. The ideal point is (A sgn d_I, A sgn d_Q) for QPSK and OQPSK,
(A sgn d_I, 0) for BPSK and (A p_I, A p_Q) for 8PSK, with A = agc_reference.
For 8PSK, A p_I and A p_Q stand for sgn(p_I) floor(A abs(p_I) / 2^12) and
sgn(p_Q) floor(A abs(p_Q) / 2^12), the decided point of section 11 at
radius A. With the errors
E_I = d_I - ideal_I and E_Q = d_Q - ideal_Q, every decision adds, with 32-bit
saturation:

* to the error sum: floor((E_I^2 + E_Q^2) / 2^16)
* to the signal sum: floor((ideal_I^2 + ideal_Q^2) / 2^16)
* to the noise sum: abs(E_I) + abs(E_Q)

After 2^mer_window_log2 decisions the error and signal sums are latched into
``carrier_regs_mer_error[c]`` and ``carrier_regs_mer_signal[c]``, and the noise
estimate N = min(floor(noise sum / 2^(mer_window_log2 + 1)), 65,535), the mean
absolute error per rail, is latched into ``carrier_regs_noise[c]``. The sums
then restart. MER in dB is 10 log10(signal / error). A restart clears the three
outputs.

9. Soft quantizer
~~~~~~~~~~~~~~~~~

Each decision gives soft values from pre-scale values w in units of the
decision point, following the soft-decision convention of the framing
section. The soft item has six slots, filled as the table shows. For BPSK,
QPSK and OQPSK w is d_I or d_Q, and for 8PSK w is one of the triple values of
section 11. Unused slots are zero.

.. list-table:: Soft item slots
   :header-rows: 1

   * - Modulation
     - Slot 0
     - Slot 1
     - Slot 2
     - Slots 3 to 5
   * - BPSK
     - d_I
     - 0
     - 0
     - 0
   * - QPSK, OQPSK
     - d_I
     - d_Q
     - 0
     - 0
   * - 8PSK
     - s0 of T0
     - s1 of T0
     - s2 of T0
     - s0, s1, s2 of T45

The step is
D = max(floor(N / 2), 1) from the latest noise estimate. The scale 1/D is found
without a divider:

1. z = number of leading zeros of D in 16 bits, mantissa m = D x 2^z (bit 15 set).
2. Seed x0 = round(2^16 / (1 + (j + 0.5) / 64)) with j = bits 14 to 9 of m.
3. Newton-Raphson step: p = m x0, c = floor((2^32 - p) / 2^15),
   x1 = floor(x0 c / 2^16).

The soft value is v = clamp(floor(w x1 / 2^(31 - z)), -2^(SOFT_WIDTH-1),
2^(SOFT_WIDTH-1) - 1), carried sign-extended in the 5-bit fields. Until the
first window of a start completes, x1 = 65,536 and z = 3 (D = 4,096). A new step
applies from the symbol after the one that completed the window.

10. Flow control, preloads and restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both streams are valid/ready. The unit takes items into an input queue of
NUM_CARRIERS + 2 entries, and ``timing_carrier_ready`` is high while the queue
has a free entry, so the ready comes from a flop and never depends on the
offered item. In every clock the oldest queued item that may start is
started. An item may start when the previous item of its carrier has spent
its seven clocks in the loops, no earlier item of its carrier is queued, and
the output buffer can take every item under way. Items of one carrier
therefore start in order, an item that waits for its carrier is passed by
the items of other carriers, and every modulation starts at up to one item a
clock. An item with a stale epoch, or of a disabled carrier, is accepted and
discarded.

Within the rate rules of the register chapter (section 7) the unit never
holds timing recovery while ``carrier_resolver_ready`` is high. A carrier
runs at up to 40 Msym/s, 0.12 items a clock, and timing recovery hands over
at most 0.12 T + 2 items of one carrier in any T clocks, one item more for
the symbol instants on the carrier's sample clocks and one for an item held
back in a shared queue (resolver microarchitecture, section 3.1). Three
items of a carrier are therefore at least eight clocks apart, and a carrier
has at most one item that waits for its previous one. Only carriers with an
item in the first six clocks of the loops are busy, so at most six queued
items wait for their carrier. The other queued items are free to start and
leave one a clock, and their number grows only in a clock in which an item
arrives as a waiting item becomes free. With sixteen carriers the queue
keeps room for twelve of them.

A preload applies to the first item of its carrier accepted after the clock in
which it arrives. An item accepted in the same clock as the preload does not
see it. A second preload before the next item replaces the first. A preload
with a stale tag is ignored. In the clock of ``regs_restart[c]`` the context
of carrier c is invalidated, a pending preload is dropped, and the lock, MER
and noise outputs are cleared. Items of the old epoch already in the output
buffer are delivered with their old tag, and ``carrier_regs_idle[c]`` stays
low until they have left.

11. 8PSK decisions and soft values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 8PSK map of the framing chapter places point k (0 to 7) at angle
(2k + 1) pi/8 with unit amplitude and gives it the label k XOR (k >> 1) of the
code bits c0 c1 c2. The unit uses the four weights below, each
round(4,096 x) of the value x shown, and applies them by shift and add.

.. list-table:: 8PSK weights
   :header-rows: 1

   * - Weight
     - Value x
     - Integer
   * - C8
     - cos(pi/8) = 0.92388
     - 3,784
   * - S8
     - sin(pi/8) = 0.38268
     - 1,567
   * - a
     - 2 sin(pi/8) = 0.76537
     - 3,135
   * - b
     - cos(pi/8) - sin(pi/8) = 0.54120
     - 2,217

The decided point p is the nearest of the eight points, found from the signs
of the rails and the comparison of their magnitudes, with sgn(0) = +1:

* p = (sgn(d_I) C8, sgn(d_Q) S8) when abs(d_I) >= abs(d_Q)
* p = (sgn(d_I) S8, sgn(d_Q) C8) otherwise

A tie abs(d_I) = abs(d_Q) goes to the point nearer the I axis. The label of p
has c0 = 1 when d_Q < 0, c1 = 1 when d_I < 0 and c2 = 1 when
abs(d_Q) > abs(d_I). The Costas error, the AGC amplitude, the lock metric and
the MER and noise estimates of sections 3, 5 and 8 use this point.

Every 8PSK decision gives two soft triples. A triple (s0, s1, s2) holds the
soft values of c0, c1 and c2 and is formed from an in-phase value x and a
quadrature value z with the weights alpha and beta:

* s0 = floor((alpha z + beta sgn(z) max(0, abs(z) - abs(x))) / 2^12)
* s1 = floor((alpha x + beta sgn(x) max(0, abs(x) - abs(z))) / 2^12)
* s2 = floor(beta (abs(x) - abs(z)) / 2^12)

The two triples take the inputs below.

.. list-table:: 8PSK soft triples
   :header-rows: 1

   * - Triple
     - x
     - z
     - alpha
     - beta
   * - T0
     - d_I
     - d_Q
     - a
     - b
   * - T45
     - d_I + d_Q
     - d_Q - d_I
     - b
     - S8

T0 comes from the decision point y = d_I + j d_Q. T45 comes from
y e^(-j pi/4), whose rails are (x, z) / 1.414, and its weights are a / 1.414
and b / 1.414, so both triples have the same scale. Apart from the rounding
of the weights, each value is the max-log soft value of its bit: the largest
Re(y conj(q)) over the points q whose bit is 0, less the largest over the
points whose bit is 1. It is positive for a 0, and the signs of T0 are the
code bits of the decided point. The values stay within -60,544 and 60,544.
Each of the six values is then scaled to SOFT_WIDTH bits as w in section 9.

12. Unit tests
~~~~~~~~~~~~~~

The unit tests compare the unit bit-exactly with a Python model of this
chapter, written from the specification.

.. list-table:: Carrier recovery unit tests
   :header-rows: 1

   * - Target
     - Stimulus
     - Checks
   * - ``make test-carrier_loops``
     - Ten carriers: QPSK pull-in and a 100 degree step, BPSK lock loss and
       new preload, OQPSK at 45 degrees, OQPSK locked through a 90 degree
       and a 180 degree step, QPSK restarted in mid-stream, QPSK
       preloaded 0.03 cycles per symbol off with a lock timer of one unit,
       QPSK with a threshold above A that decodes, then has resolver lock
       alone, then decodes again, and QPSK that loses lock to a frequency
       step while it decodes and then has framer lock alone, 8PSK pull-in
       with a 30 degree and a 100 degree step, and 8PSK with the loop
       gains at zero whose decision points sweep every sector at several
       radii, with points on the sector boundaries and next to 22.5 and
       67.5 degrees, decoding with lock windows of four decisions; a reset of the unit late in the stream; 3-bit and 5-bit
       soft values, with output stalls and with items seven clocks apart
     - Soft items (all six slots) with their quarter-turn flags; for every
       decision the six values w ahead of the soft scale, the lock metric,
       the Costas error, the AGC amplitude and G after the update; OQPSK
       timing errors, MER and noise windows, lock rises, lock losses,
       acquisition requests, applied preloads and timing lock rises against
       the model, idle at the end. The OQPSK step carrier must turn exactly once and end locked, and
       no other carrier may turn. The last three carriers must show one timer
       request, two timer requests and no lock, and one loss without a
       request followed by one timer request and a new lock. The 8PSK
       pull-in carrier must end locked. Before the run, the triples of the
       model at every sweep point must agree with a max-log demapper that
       searches the eight points of the map, within the rounding of the
       weights
   * - ``make test-carrier_corners``
     - OQPSK, QPSK, BPSK and 8PSK carriers at phase 0 with the loop gains
       at zero, AGC reference 0x4000 and agc_shift 4. Small points raise G
       to about 3.8, and each carrier is then driven to full-scale decision
       points. The OQPSK carrier reaches all four corners of the rails,
       (-32,768, -32,768) among them. The other modulations reach full scale
       on one rail, because a single derotated point cannot saturate both.
       The run has output stalls, and then items seven clocks apart
     - Soft items, values ahead of the soft scale, Costas errors, AGC
       amplitudes, G after every decision, OQPSK timing errors and the MER
       and noise windows against the model
   * - ``make test-carrier_load``
     - Fifteen 8PSK carriers of 2.58 Msym/s beside one carrier of 38.7
       Msym/s, 8PSK in one pass and QPSK in the other, 10,800 items each.
       The slow carriers share their symbol instants for the first half and
       are spread for the second. Each item is offered in the clock in which
       timing recovery would hand it over, one item a clock in the order of
       the sample instants, and the output is always ready
     - Soft items, values ahead of the soft scale, Costas errors, AGC
       amplitudes, MER windows and lock events against the model, and no
       clock in which an offered item is not taken
   * - ``make test-carrier_chain``
     - Timing and carrier recovery together on QPSK, OQPSK and 8PSK
       carriers. The QPSK carrier runs at roll-off 0.35, 8 Msym/s, Es/N0
       12 dB and the 8PSK carrier at the same rate and roll-off with Es/N0
       16 dB, 20,000 symbols each
     - Streams of both units against their bit-exact models, the MER of the
       QPSK and of the 8PSK carrier each within 0.3 dB of the
       double-precision model with the same loop gains, and the 8PSK
       decisions after lock against the sent points, with fewer than one
       error in 300 symbols under the best of the eight rotations
