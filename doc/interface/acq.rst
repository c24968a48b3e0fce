Acquisition engine
------------------

svk_acq estimates the carrier frequency offset of one carrier at a time and
preloads the carrier loop with it. It snoops the interpolant stream from
timing recovery to carrier recovery, raises the symbols of the carrier in
service to the power P of the modulation (P = 2 for BPSK, 4 for QPSK and
OQPSK, 8 for 8PSK), and accumulates the power spectrum of K frames of 1,024
symbols. The strongest bin k gives the phase increment per symbol. Near the
point where the line folds, the sign of a second statistic decides between
the two aliases.
The engine never stalls the stream. It has no ready signal and takes any item
in any clock.

1. Ports
~~~~~~~~

The unit has the ports below. All are synchronous to ``clk``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``regs_config[c]``
     - in
     - Active parameter set of carrier c (fields in section 2)
   * - ``regs_state[c]``
     - in
     - Run state {enable, epoch} of carrier c
   * - ``regs_restart[c]``
     - in
     - One-clock restart pulse of carrier c
   * - ``regs_acq_request[c]``, ``carrier_acq_request[c]``, ``resolver_acq_request[c]``
     - in
     - One-clock acquisition requests for carrier c from the registers,
       carrier recovery and the resolver
   * - ``carrier_acq_request_parity[c]``, ``resolver_acq_request_parity[c]``
     - in
     - Preload parity of the symbol that raised the request of carrier recovery
       or the resolver, read with the request only
   * - ``carrier_acq_preloaded[c]``
     - in
     - One-clock pulse when carrier recovery has applied a preload of carrier c
   * - ``timing_carrier_valid``, ``_ready``, ``_item``
     - in
     - Interpolant stream from timing recovery to carrier recovery (tag, mid,
       on-time). An item is transferred when valid and ready are both high
   * - ``acq_carrier_valid``, ``acq_carrier_item``
     - out
     - One-clock preload to carrier recovery, tag {carrier, epoch of the job}
   * - ``acq_regs_result_valid``, ``acq_regs_result``
     - out
     - One-clock result {carrier, bin, frequency}, in the same clock as the preload
   * - ``acq_regs_busy``, ``acq_regs_carrier``
     - out
     - A job is in progress, and its carrier
   * - ``acq_regs_idle[c]``
     - out
     - No job of carrier c with a stale epoch was held in the previous clock

2. Configuration
~~~~~~~~~~~~~~~~

The engine reads three fields of ``regs_config[c]`` when it starts a job of
carrier c. They cannot change during the job, because a change comes with a
restart, which ends the job.

.. list-table:: Fields read
   :header-rows: 1

   * - Field
     - Format
     - Range
     - Meaning
   * - ``modulation``
     - enum
     - BPSK, QPSK, OQPSK, 8PSK
     - BPSK selects the square law (P = 2), QPSK and OQPSK the fourth power
       (P = 4), 8PSK the eighth power (P = 8)
   * - ``acq_frames``
     - unsigned, 5 bits
     - 1 to 16, 4 to 16 for 8PSK
     - Number of frames K. The engine treats 0 as 1 and values above 16 as 16.
       The fold sign of 8PSK needs K of at least 4, which the start check of
       the registers enforces
   * - ``acq_settle``
     - unsigned, 16 bits
     - 0 to 65,535
     - Items of the carrier discarded at the start of the job

3. Requests and scheduling
~~~~~~~~~~~~~~~~~~~~~~~~~~

A carrier has at most one acquisition request outstanding. Its request is
pending until its job starts, in service while the job runs, and preloading
from the clock of its result until ``carrier_acq_preloaded[c]``. The three
request inputs are ORed. A request of carrier c in a clock where it is
pending, in service or preloading is merged into the outstanding one, and is
not counted or answered again. Such requests come from symbols decided before
the preload took effect, for example a resolver timeout or a loss of lock from
a symbol still in flight when the result arrives. A request in the clock of
``carrier_acq_preloaded[c]`` is merged too.

A symbol can still be in the output queue of carrier recovery or in the
resolver when the preload of its carrier lands, and its request can then
arrive after ``carrier_acq_preloaded[c]``. To keep such a request from
starting a second job, every request from carrier recovery or the resolver
comes with the preload parity of the symbol that raised it. The preload
parity of a symbol is the number of preloads applied to its carrier since the
carrier's last restart, up to and including the symbol itself, modulo 2. The
engine counts the same preloads. Its parity of carrier c toggles in the clock
after ``carrier_acq_preloaded[c]`` and is cleared in the clock after
``regs_restart[c]``. A request of carrier recovery or the resolver whose
parity differs from the engine's parity of the carrier in the clock of the
request is ignored, as if it had not been raised. Requests from the registers
carry no parity and are never ignored. One bit is enough because a job uses
more than 1,024 items of its carrier, far more symbols than carrier recovery
and the resolver can hold, so no symbol is in flight across two preloads of
its carrier.

The pending bit of carrier c is set in the clock after a request that is not
merged, or after ``regs_restart[c]``, while ``regs_state[c].enable`` is high.
It is cleared when carrier c is disabled or its job starts. The preloading bit
is high from the clock of the result and cleared in the clock after
``carrier_acq_preloaded[c]``, a restart of c or its disable. A restart with a
request, and repeated requests, therefore give one job, and a restart while
preloading gives a new job for the new epoch. The engine takes a burst
carrier (``regs_config[c].burst_mode`` high) as disabled in every rule of
this section, so a burst carrier never has a pending bit or a job, and a job
of a carrier that becomes a burst carrier is dropped when its new active set
takes effect.

A job starts in the first clock in which no job runs and a pending bit of an
enabled carrier is set. The carrier served is the first pending one in
round-robin order, counting upwards from the carrier of the previous job and
wrapping. After reset the count starts as if carrier 0 had been served last.
The job records the carrier's epoch from ``regs_state`` in its start clock.
``acq_regs_busy`` is high, with ``acq_regs_carrier`` showing the carrier, from
the clock after the start clock to the clock before the result. It is low in
the clock of the result.

A job is dropped, with its frame, accumulator and counts, in the clock in
which the carrier's ``regs_state`` shows a different epoch or enable low.
``acq_regs_busy`` is low in the following clock and the next job can start
there. No result is produced for a dropped job. A restart of the carrier in
service therefore ends the job and, with the carrier enabled, sets its pending
bit again. ``acq_regs_idle[c]`` is registered and is low only in the clock
after that one, which reports that the engine held a job of c with a stale
epoch. A reset drops the job and
every pending bit.

4. Items used
~~~~~~~~~~~~~

An item is used if it is transferred while ``acq_regs_busy`` is high and its
tag equals {``acq_regs_carrier``, epoch of the job}. Items of other carriers
and of stale epochs are ignored. Counting the used items from 0, the job
discards items 0 to S - 1 (S = ``acq_settle``), uses item S only for its
on-time interpolant, and then forms symbol n of frame f (n = 0 to 1,023,
f = 0 to K - 1) from item j = S + 1,024 f + n:

* on-time symbol s = on-time interpolant of item j,
* mid symbol m = mid interpolant of item j + 1, half a symbol after s.

Items after item S + 1,024 K are ignored. OQPSK uses the unstaggered
interpolants in the same way. Each raw OQPSK interpolant has one rail at its
centre and the other at a transition, and the mean of its fourth power is
real and independent of the data, so the line lies at 4 delta-f as for QPSK.
Symbols realigned into (I of item j, Q of the mid interpolant of item j + 1)
would mix the two rails under a frequency offset and split the line.

The engine needs at least 2,084 clocks (2,087 for 8PSK) between the
completions of two frames of a job, so the carrier in service must not
deliver 1,024 items in fewer clocks. The per-carrier rate limit of one symbol
per 8.33 clocks meets this with a margin of four.

5. Arithmetic
~~~~~~~~~~~~~

Values are integers. round(v / 2^s) means (v + 2^(s-1)) >> s with an
arithmetic shift, that is rounding half up. The steps per frame are the
following.

1. Block shift. Over the 1,024 pairs (s, m) of the frame, add up the ones'
   complement magnitudes (x for x >= 0, -x - 1 for x < 0) of the four 16-bit
   rails, and let A be that sum shifted right by 12 (the mean magnitude,
   rounded down). L is 13 minus the bit length of A, or 0 if that is
   negative. Every rail is shifted left by L and saturated to
   [-32,767, 32,767]. The mean rather than the largest magnitude sets L
   because the fourth power of one outlier would otherwise leave the rest of
   the frame near zero.
2. Nonlinearity, for a = s or m after the shift:
   y = (round((a_re^2 - a_im^2) / 2^14), round(a_re a_im / 2^13)).
   For P = 4, z = (round((y_re^2 - y_im^2) / 2^18), round(y_re y_im / 2^17)).
   For P = 2, z = (round(y_re / 2), round(y_im / 2)). For P = 8, z is the
   fourth power (as for P = 4), written z4 below. The rails of z fit in 18
   bits and the magnitude of z stays below about 2^16.
3. Eighth power (P = 8 only). The frame's fourth moment is
   Q = sum of floor((s_re^2 + s_im^2) / 2^15)^2 over the 1,024 on-time symbols
   s before the block shift (43 bits unsigned). The eighth-power shift is
   L8 = 39 - 4 L - bitlen(Q), limited to [-4, 15], which brings the mean
   magnitude of the scaled fourth powers near 2^12. Each rail r of z4_s
   becomes w = r x 2^L8 for L8 >= 0 and w = round(r / 2^(-L8)) otherwise,
   saturated to [-32,767, 32,767]. Then
   z8 = (round((w_re^2 - w_im^2) / 2^15), round(w_re w_im / 2^14)), whose
   magnitude stays below 2^16. Only the on-time symbols are raised to the
   eighth power.
4. Transform of z_s (the nonlinearity of s, z8 of s for P = 8), n = 0 to
   1,023, by a
   decimation-in-frequency radix-2^2 FFT of five stages. Each radix-2
   butterfly on a pair (a, b) gives round((a + b) / 2) and round((a - b) / 2)
   per rail. In each stage on blocks of M points, the first butterfly pairs
   points n and n + M/2 and puts sums at positions 0 to M/2 - 1 and
   differences at M/2 to M - 1. The second pairs n and n + M/4 within each
   half and multiplies the second point of the upper half by -j before the
   butterfly. After stages 1 to 4 the point at position r of the block is
   rotated by W = cos t - j sin t, t = 2 pi e 4^(stage - 1) / 1,024, with
   e = (r mod M/4) (k1 + 2 k2), where k1 and k2 are the two top bits of r (k1
   the higher). The rotation is round((x_re c + x_im s') / 2^15) for the real
   rail and round((x_im c - x_re s') / 2^15) for the imaginary rail, with c and s'
   from the table T(i) = min(32,767, floor(32,768 sin(2 pi i / 1,024) + 0.5)),
   i = 0 to 256: for t index a = 256 q + i, (c, s') is (T(256 - i), T(i)),
   (-T(i), T(256 - i)), (-T(256 - i), -T(i)) or (T(i), -T(256 - i)) for
   q = 0, 1, 2, 3. Output position p holds bin bit_reverse(p) of
   X = DFT(z_s) / 1,024.
5. Power. The frame gives the squared magnitude of X shifted right by 2 per position, 32 bits unsigned.
6. Accumulation. The frame exponent is G = 2 P L for P = 2 and 4, and
   G = 16 L + 4 (L8 + 4) for P = 8. The first frame stores the
   powers and sets the job exponent E = G. A later frame with G >= E adds
   (power >> min(G - E, 63)) to each word. A frame with G < E shifts each
   word right by min(E - G, 63) before it adds the unshifted power, and E
   becomes G. Words are 36 bits unsigned and never overflow.
7. Correlation. The frame sum of Im(z_m conj(z_s)) = z_m,im z_s,re -
   z_m,re z_s,im over the 1,024 symbols, from the fourth powers for P = 8, is
   added to the job correlation C with the shifts of step 6 (arithmetic
   shifts, 48 bits signed). The shifts come from the correlation's own frame
   exponent G_C = 2 P_C L with P_C = min(P, 4) and its own job exponent,
   which for P = 2 and 4 equal G and E.

After the last frame the peak is the largest accumulator word. A tie goes to
the word that is first in position order (p = 0 to 1,023). The peak bin
u = bit_reverse(p) is read as signed, k = u for u < 512 and k = u - 1,024
otherwise.

6. Fold sign and result
~~~~~~~~~~~~~~~~~~~~~~~

A positive offset delta-f gives a positive bin near 1,024 P delta-f / Rs
(2,048, 4,096 and 8,192 delta-f / Rs for P = 2, 4 and 8). An offset of
+Rs/(2P) lies on the fold and reads as k = -512. The phase of C is
pi P_C delta-f / Rs, so the sign of C tells the sign of the offset there. For
8PSK the eighth power of the interpolants correlates too weakly to settle the
fold, and the correlation of the fourth powers is used, whose phase is plus or
minus pi/4 at the fold. The result bin is, for every P:

* k - 1,024 if k >= 510 and C < 0,
* k + 1,024 if k <= -510 and C > 0,
* k otherwise.

The result bin therefore lies in [-514, 514]. The frequency word is the result
bin times 2^(22 - log2 P), that is 2^21, 2^20 and 2^19 for P = 2, 4 and 8,
modulo 2^32. It is the phase increment per symbol that the carrier NCO must
follow, with 2^32 for one cycle, so a positive offset gives a positive word.
The estimate is within one bin of the offset for offsets up to Rs/(2P) at
the conditions of section 7.

``acq_carrier_valid`` and ``acq_regs_result_valid`` are high for one clock,
2,087 clocks (2,090 for 8PSK) after the transfer of the last used item, unless
the job was dropped before. The preload carries the tag {carrier, epoch of the job}.

7. Measured accuracy
~~~~~~~~~~~~~~~~~~~~

The unit tests compare every accumulator word, the correlation and the result
with a bit-exact model of section 5, on items from a symbol-level transmitter
(roll-off 0.35, Eb/N0 8 dB per channel bit (Es/N0 11 dB), K = 1 or 2 mostly,
and Es/N0 14 dB with K = 4 for 8PSK, whose point k lies at angle
(2k + 1) pi/8). The table gives the cases
and the make targets that run them.

.. list-table:: Unit tests
   :header-rows: 1

   * - Target
     - Cases
     - Result
   * - ``make test-acq_target``
     - QPSK, 8 Msym/s, 50 kHz (true bin 25.6), Eb/N0 8 dB per channel bit (Es/N0
       11 dB), K = 1 and K = 2
     - bin 26 in both, error 781 Hz against a bin of 1,953 Hz
   * - ``make test-acq_sweep``
     - QPSK at plus and minus Rs/8, 0.5, 1.6 and 3 bins inside, and three more
       offsets (zero offset with ``acq_frames`` = 0, run as K = 1); QPSK at
       -0.1248 Rs with K = 2 and a second frame 12 dB louder, so that a
       negative job correlation is shifted down; OQPSK at three offsets; BPSK
       at four offsets; a full-scale tone with K = 16; an all-zero input, where
       every bin ties
     - all 21 within 0.5 bin of the offset
   * - ``make test-acq_8psk_target``
     - 8PSK, 8 Msym/s, plus and minus 50 kHz (true bin 51.2), Es/N0 14 dB,
       K = 4
     - bins 51 and -51, error 195 Hz against a bin of 977 Hz
   * - ``make test-acq_8psk_sweep``
     - 8PSK at plus and minus Rs/16, 0.5, 1.6 and 3 bins inside, and three more
       offsets, K = 4; frames with block exponents that differ; a full-scale
       tone with K = 16; an all-zero input
     - all 14 within 0.5 bin of the offset
   * - ``make test-acq_control``
     - restart, disable and reset during a job, collapsed requests, round robin,
       block exponents that differ between frames, one item at 30 times the
       level of the others, items of the carrier every third clock
     - expected jobs only, all within 0.4 bin
   * - ``make test-acq_merge``
     - requests from each source while a preload is outstanding (applied 600
       clocks after its result), with items of the carrier streaming; a
       request after the preload; a restart while preloading; all three
       sources in one clock
     - exactly four jobs started and four results, each equal to the model
   * - ``make test-acq_stale``
     - requests from carrier recovery and the resolver with the parity from
       before the last preload, after the preload (applied 600 clocks after its
       result) and after a restart and its preload, with items of the carrier
       streaming; requests with the current parity
     - exactly four jobs started and four results, each equal to the model
   * - ``make test-acq_random``
     - three carriers streaming, random requests, restarts, disables and a
       reset, then a last request of each carrier
     - every result within one bin, every carrier served after its last request
