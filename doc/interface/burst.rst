Burst mode
----------

Burst mode serves return links, in which a carrier holds short bursts from
many terminals separated by idle time. Each burst opens with a known preamble,
a unique word followed by a tail. A new unit, svk_burst, watches the
interpolants of every burst carrier that waits for a burst, detects the
unique word, and estimates timing, frequency, phase, amplitude and noise from
it. Timing recovery applies the timing estimate as one step and carrier
recovery takes the other estimates as preloads, so both loops are settled
before the first payload symbol. The preamble also fixes the absolute phase
and the start of the code, so a burst carrier needs no FFT acquisition, no
resolver search and no frame sync hunt. Burst mode is selected per carrier by
the BURST field beside MODULATION and adds no build parameter.

BPSK, QPSK and 8PSK are allowed in burst mode at every code rate. OQPSK is
not, because its half-symbol rail offset and its open timing loop do not suit
a feedforward timing estimate, and a START of an OQPSK burst carrier is
refused.

1. Burst format
~~~~~~~~~~~~~~~

1.1 Parts
^^^^^^^^^

A burst is the sequence of symbols in the table below. Symbols are numbered
k = 0, 1, 2, ... from the first symbol of the unique word. Every symbol is a
point of the carrier's constellation, so the preamble has the power of the
payload, and the whole burst is shaped by the root-raised-cosine filter of
the framing chapter.

.. list-table:: Parts of a burst
   :header-rows: 1

   * - Part
     - Symbols k
     - Length
     - Content
   * - Unique word
     - 0 to 63
     - 64
     - s(k) p0
   * - Tail
     - 64 to 95 (tail symbol t = k - 64)
     - 32
     - s(k) p0, known to the receiver and never decoded
   * - Payload
     - 96 to 95 + NS (payload symbol n = k - 96)
     - NS
     - N packets, coded as in section 1.4

A burst may start at any time. The unique word of the next burst of the same
carrier may begin in the symbol after the last payload symbol, k = 96 + NS.
A unique word that begins before the previous burst of the same carrier has
ended is not seen.

1.2 Unique word and tail
^^^^^^^^^^^^^^^^^^^^^^^^

The preamble is antipodal. Its signs s(k) come from a differential bit
sequence b(n), n = 0 to 94, which is an m-sequence of period 63:

* b(0) to b(5) = 0, 1, 1, 1, 1, 1
* b(n) = b(n - 1) XOR b(n - 6) for n = 6 to 94 (generator 1 + x + x^6 in
  delay notation)
* s(0) = +1 and s(k) = s(k - 1) (1 - 2 b(k - 1)) for k = 1 to 95

The differential product d(k) = s(k) s(k - 1) = 1 - 2 b(k - 1) is therefore
the m-sequence for k = 1 to 63, and the tail continues it with the same
period, d(k + 63) = d(k). The 63 products that a unique word window sees
correlate to 63 with the reference at the unique word and to exactly -1 at
each of the 32 window positions that follow it, because the window then
holds a cyclic shift of the m-sequence. Towards the symbols before the burst
the aperiodic sidelobes of this seed are at most 6. The script
``scripts/burst_sequences.py`` prints the sequences below and the payload
lengths of section 1.5.

The bits b(0) to b(62) are::

  011111101010110011011101101001001110001011110010100011000010000

The signs s(k) are listed below, + for +1 and - for -1, 32 symbols to a line
with the first k of each line at its left.

.. list-table:: Preamble signs
   :header-rows: 1

   * - k
     - s(k) to s(k + 31)
   * - 0
     - ``++-+-+-++--++-+++-++-+--+--+++--``
   * - 32
     - ``-+-++++--+-+---++----+-----+++++``
   * - 64 (tail 0 to 31)
     - ``+-+-+-++--++-+++-++-+--+--+++---``

1.3 Preamble point
^^^^^^^^^^^^^^^^^^

The point p0 is the point of the all-zero label in the map of the framing
chapter, and -p0 is its antipode. The table gives both.

.. list-table:: Preamble points
   :header-rows: 1

   * - Modulation
     - p0 (I, Q)
     - Label of p0
     - -p0 (I, Q)
     - Label of -p0
   * - BPSK
     - (+1, 0)
     - 0
     - (-1, 0)
     - 1
   * - QPSK
     - (+1, +1)
     - 00
     - (-1, -1)
     - 11
   * - 8PSK
     - (0.9239, 0.3827), point 0 at pi/8
     - 000
     - (-0.9239, -0.3827), point 4
     - 110

The preamble of every modulation thus lies on one line through the origin at
the angle theta0 of p0, which is 0 for BPSK, pi/4 for QPSK and pi/8 for
8PSK. The estimators of section 3 remove theta0, so the carrier phase they
report is that of the constellation's own map.

1.4 Payload
^^^^^^^^^^^

The payload carries N packets (BURST.PACKETS, 1 to 16) coded as in the
framing chapter, with the changes below. Every burst is coded on its own, so
no state passes from one burst to the next.

1. Packet 0 of the burst opens a group of eight, so its sync byte is 0xB8,
   and packets 8 to 15 form a second group that opens with 0xB8 in packet 8.
   The Reed-Solomon code is unchanged.
2. There is no interleaver. The scrambler runs on the codeword stream, is
   loaded at the 0xB8 sync byte of packet 0 and again at that of packet 8,
   and otherwise runs as the framing chapter states.
3. The encoder starts in state 0 at the first bit of packet 0. After the last
   bit of packet N - 1, six zero input bits terminate the code, so the
   encoder returns to state 0.
4. Puncturing starts at phase 0 (X1 of the table of puncturing orders) on the
   first bit of packet 0. If the termination ends inside a puncturing period,
   the period is completed with zero input bits, which are encoded and sent.
5. Code bits are mapped from the first payload symbol on, the first code bit
   on I for BPSK and QPSK and as c0 for 8PSK. If the last symbol is not full,
   its remaining code bits are zero (fill bits), which are not encoded.

The payload is therefore S = 1632 N + 6 + Z trellis steps, where Z (0 to
P - 1) completes the last of the puncturing periods of P steps, and
S x L / P code bits, where L is the number of code bits of a period. Fill
bits, termination and completion steps are not packets and are never
delivered.

1.5 Payload length
^^^^^^^^^^^^^^^^^^

With P and L of the code rate and m code bits per symbol (1 for BPSK, 2 for
QPSK, 3 for 8PSK), the payload length in symbols is

  NS = ceil(L x ceil((1632 N + 6) / P) / m)

.. list-table:: Code constants
   :header-rows: 1

   * - Rate
     - P, steps a period
     - L, code bits a period
   * - 1/2
     - 1
     - 2
   * - 2/3
     - 2
     - 3
   * - 3/4
     - 3
     - 4
   * - 5/6
     - 5
     - 6
   * - 7/8
     - 7
     - 8

The register file computes NS at START without a divider. Each quotient
ceil(x / n) is formed as floor((x + n - 1) x V(n) / 2^20) with the table
V(n) = ceil(2^20 / n) below. The first quotient has n = P and x = 1632 N + 6,
and the second has n = m and x = L times the first quotient. Both are exact
over the whole range of N, because every x is below 2^16, so the table error
adds less than 1/16 to a quotient whose fraction is at most 6/7.

.. list-table:: Reciprocal table V(n)
   :header-rows: 1

   * - n
     - V(n)
   * - 1
     - 0x100000
   * - 2
     - 0x080000
   * - 3
     - 0x055556
   * - 5
     - 0x033334
   * - 7
     - 0x024925

NS is at most 52,236 (16 packets of BPSK at rate 1/2) and fits 16 bits. The
table below gives NS for one, three and sixteen packets.

.. list-table:: Payload length NS, examples
   :header-rows: 1

   * - Modulation
     - N
     - 1/2
     - 2/3
     - 3/4
     - 5/6
     - 7/8
   * - BPSK
     - 1
     - 3,276
     - 2,457
     - 2,184
     - 1,968
     - 1,872
   * - BPSK
     - 3
     - 9,804
     - 7,353
     - 6,536
     - 5,886
     - 5,608
   * - BPSK
     - 16
     - 52,236
     - 39,177
     - 34,824
     - 31,344
     - 29,856
   * - QPSK
     - 1
     - 1,638
     - 1,229
     - 1,092
     - 984
     - 936
   * - QPSK
     - 3
     - 4,902
     - 3,677
     - 3,268
     - 2,943
     - 2,804
   * - QPSK
     - 16
     - 26,118
     - 19,589
     - 17,412
     - 15,672
     - 14,928
   * - 8PSK
     - 1
     - 1,092
     - 819
     - 728
     - 656
     - 624
   * - 8PSK
     - 3
     - 3,268
     - 2,451
     - 2,179
     - 1,962
     - 1,870
   * - 8PSK
     - 16
     - 17,412
     - 13,059
     - 11,608
     - 10,448
     - 9,952

2. Detector
~~~~~~~~~~~

2.1 Input
^^^^^^^^^

Timing recovery sends every interpolant of a burst carrier in the waiting
state (section 5) to svk_burst, at most one per clock and at most 0.48 per
clock in aggregate. Items of one carrier may arrive in consecutive clocks,
and the detector gives the same result at any spacing. The item is given
below.

.. list-table:: Interpolant item to svk_burst
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - tag
     - carrier, epoch
     - As on every stream
   * - on_time
     - 1
     - 1 for an on-time interpolant, 0 for a mid interpolant
   * - count
     - 8
     - Interpolant count n of the carrier, modulo 256 (section 5.2)
   * - i, q
     - 16 each
     - Interpolant as computed by timing recovery, units of 2^-15

The on-time and mid interpolants of one carrier alternate, and consecutive
items of a carrier have consecutive counts. The detector reduces each rail
to 12 bits, x = floor(r / 16), so x lies in -2,048 to 2,047.

2.2 Windows
^^^^^^^^^^^

Each carrier has two windows, one for its on-time and one for its mid
interpolants. A window holds the last 64 values x(0) to x(63) of its phase,
x(63) the newest, the 63 lag-1 products z(1) to z(63), and their power S.
For k = 1 to 63 the product of x(k) with the conjugate of x(k - 1) is

* Re z(k) = sat13(floor((xI(k) xI(k-1) + xQ(k) xQ(k-1)) / 1,024))
* Im z(k) = sat13(floor((xQ(k) xI(k-1) - xI(k) xQ(k-1)) / 1,024))

where sat13 limits to -4,096 to 4,095. A new value of the phase shifts the
window by one place. Its product with the previous newest value becomes z(63),
and S = S + abs(z(63))^2 - abs(z_out)^2, where z_out is the product that
leaves and abs(z)^2 = Re z^2 + Im z^2. S is exact and lies below 2^31. A
window that was cleared holds zeros, so S stays equal to the sum of
abs(z(k))^2 of the window.

2.3 Correlation and statistic
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every interpolant updates the window of its phase and gives the lag-1
correlation of that window with the preamble,

  C = sum over k = 1 to 63 of d(k) z(k), with d(k) = s(k) s(k - 1)

which needs additions only. Its rails fit 19 bits. Interpolants of a carrier
are numbered i in arrival order, and C(i) and S(i) belong to the window of the
phase of interpolant i. The statistic combines the two phases. With
C(i - 1) and S(i - 1) from the previous interpolant of the carrier (zero for
the first interpolant after the windows were cleared):

* pair correlation Cp(i) = C(i) + C(i - 1), 20-bit rails
* pair power P(i) = Re Cp(i)^2 + Im Cp(i)^2, below 2^39
* pair product power Sp(i) = S(i) + S(i - 1), below 2^32

Interpolant i of a QPSK or 8PSK carrier passes the threshold when

  256 P(i) >= THRESHOLD x Sp(i)

and interpolant i of a BPSK carrier when

  128 P(i) >= THRESHOLD x Sp(i)

compared exactly, where THRESHOLD is the 16-bit field of BURST_DETECT (U8.8).
A BPSK carrier therefore works at twice the programmed threshold.

P(i) / Sp(i) is the coherent power of the window pair over its incoherent
power. On noise and on a window that holds only part of a unique word it has
about the same distribution whatever the level and whatever the number of
non-zero products, so the rate of false detections on noise does not depend
on the signal level, on the idle level or on the shape of a burst edge. On
data the ratio has a heavier tail, because a window of data can agree with
the unique word in most of its symbols by chance. The tail is heaviest for
BPSK. Its lag-1 products of data lie on one line through the origin, as those
of the unique word do, so the correlation has one degree of freedom where it
has two on noise. The doubled threshold brings the rate of false detections
of a BPSK carrier on data down to about its rate on noise. A QPSK or 8PSK
carrier on data detects more often than on noise, as section 2.6 gives. At
the unique word the ratio of one phase on the symbol centre is about
63 (Es/N0)^2 / (1 + Es/N0)^2, which is 32 at Es/N0 4 dB.

The pair sum adds the on-time and mid correlations coherently. A timing
offset of a quarter symbol places both phases a quarter symbol from the
symbol centre, where a single phase loses about 1 dB and the pair gains about
as much back. The weakest case of the pair is an offset of zero, where one
phase is on the centre and the other half a symbol off (section 10).

2.4 Local maximum
^^^^^^^^^^^^^^^^^

An armed carrier detects a burst at interpolant i when all three of the
following hold:

1. interpolant i passes the threshold
2. P(i) > P(i - 1)
3. P(i) >= P(i + 1)

The look-ahead is one interpolant, so the decision for i is taken when
interpolant i + 1 of the carrier has been correlated. P(i - 1) is zero for
the first interpolant after the windows were cleared. The detected window pair
is (i - 1, i). Behind the unique word the windows hold cyclic shifts of the
m-sequence, whose correlation is -1, so no later interpolant within the tail
can pass.

2.5 Arming
^^^^^^^^^^

A carrier is armed from its restart. A detection disarms it, and the
detector then ignores the carrier's interpolants. The carrier is armed again,
with both windows and the pair values cleared, when timing recovery reports
that the carrier has returned to the waiting state (section 5.5), that is
after the last payload symbol of the burst or after carrier recovery has
abandoned the burst. A second detection is never made inside a burst,
because over a long payload a 64-symbol window of data passes any usable
threshold too often. Clearing the windows at arming keeps the unique word of
the previous burst out of them.

2.6 Threshold
^^^^^^^^^^^^^

The reset value of THRESHOLD is 0x1400 (20.0). It was chosen by the
double-precision design study ``dv/burst/burst_study.py``, which models QPSK
at roll-off 0.35 through a root-raised-cosine transmit filter and matched
filter at 16 points per symbol, with interpolants taken exactly at
half-symbol spacing, and which implements the statistic, the local maximum
and the estimators of this chapter without their fixed-point rounding. Each
burst is preceded by 70 symbols of noise, and the scan covers the whole
record. The study gives the figures below, with carrier frequency offsets
drawn uniformly within plus and minus Rs/16 and the timing offset drawn
uniformly over the symbol in steps of 1/16 or held at the value shown.

.. list-table:: Detector design figures at the reset threshold
   :header-rows: 1

   * - Case
     - Result
   * - Noise alone, 20,000,000 symbols, local maxima above the threshold
     - 2 (0.2 per 2,000,000 symbols)
   * - QPSK, Es/N0 4 dB, 10,000 bursts, timing over the whole symbol
     - 4 missed
   * - The same, timing offset a quarter symbol
     - 0 missed
   * - The same, timing offset zero (on-time phase on the centre)
     - 7 missed
   * - The same, timing offset half a symbol (mid phase on the centre)
     - 6 missed
   * - The same, timing over the whole symbol, random QPSK data in place of
       the noise before the burst (zero guard)
     - 7 missed
   * - QPSK, Es/N0 30 dB after 70 symbols of noise, 10,000 bursts
     - 0 missed

A burst counts as missed when no detection falls on it or when the timing
estimate of section 3 selects the wrong symbol. A threshold of 18 misses
at most 3 bursts in 10,000 at any of these offsets but gives 1.0 false
detection per 2,000,000 noise symbols, and one of 22 misses 19 bursts in
10,000 at a timing offset of zero.
A detector on one phase alone, at its own threshold of 14 (0.2 false
detections per 2,000,000 symbols), misses 5 bursts in 10,000 at a quarter
symbol, none at an offset of zero and 1 over the whole symbol. Both forms
meet the target of section 10 in the study. The pair is specified because
it removes the quarter-symbol loss of a single phase, at the cost of a
smaller loss at an offset of zero.

The study also renders the statistic and the local maximum on continuous
random data, with the roll-off, carrier offsets and timing offsets above and
every window full (``--part data``). The table gives the local maxima above
the threshold per 2,000,000 symbols, over 20,000,000 symbols a BPSK line and
10,000,000 symbols a QPSK or 8PSK line. A BPSK carrier compares at 40.0 and
the other carriers at 20.0 (section 2.3).

.. list-table:: False detections on data
   :header-rows: 1

   * - Data
     - Es/N0
     - At 20.0
     - At 40.0
   * - BPSK
     - 4 dB
     - 15.5
     - 0
   * - BPSK
     - 8 dB
     - 129
     - 0.1
   * - BPSK
     - 12 dB
     - 339
     - 0
   * - BPSK
     - 20 dB
     - 636
     - 0.1
   * - BPSK
     - no noise
     - 678
     - 0.2
   * - QPSK
     - 4 dB
     - 1.4
     - 0
   * - QPSK
     - 8 dB
     - 4.2
     - 0
   * - QPSK
     - 20 dB
     - 9.1
     - 0
   * - QPSK
     - no noise
     - 8.3
     - 0
   * - 8PSK
     - 12 dB
     - 5.8
     - 0
   * - 8PSK
     - 20 dB
     - 6.4
     - 0
   * - 8PSK
     - no noise
     - 6.0
     - 0

A BPSK carrier armed on data therefore detects about as often as on noise. A
QPSK or 8PSK carrier armed on data detects up to about 45 times as often as
on noise. Its threshold is not raised, because the QPSK misses above would
rise with it. Carrier recovery abandons all but about 2.7% of such false
detections of QPSK and 0.03% of 8PSK (section 6.4), and the carrier is then
armed again.

The doubled threshold costs BPSK bursts about 3.5 dB against QPSK bursts at
the reset threshold. The study, with timing over the whole symbol and 10,000
bursts a line, misses the BPSK bursts given below.

.. list-table:: BPSK bursts missed at the reset threshold
   :header-rows: 1

   * - Es/N0
     - Missed of 10,000
   * - 4 dB
     - 4,248
   * - 5 dB
     - 1,530
   * - 6 dB
     - 273
   * - 7 dB
     - 21
   * - 8 dB
     - 1

3. Estimators
~~~~~~~~~~~~~

3.1 Centre window
^^^^^^^^^^^^^^^^^

At a detection on the pair (i - 1, i) the centre interpolant c is i when
abs(C(i))^2 >= abs(C(i - 1))^2 and i - 1 otherwise, with
abs(C)^2 = Re C^2 + Im C^2 exact. The window of c holds the unique word
sampled at interpolant c and at every second interpolant before it, so
x_c(k) is the sample of unique-word symbol k for k = 0 to 63. The windows of
the other phase at interpolants c - 1 and c + 1 hold the unique word sampled
half a symbol earlier and later, and C(c - 1) and C(c + 1) are their
correlations. The unit keeps C of the last three interpolants of each
carrier, so both neighbours are at hand when the look-ahead interpolant has
been correlated.

3.2 Correlations on the centre window
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

From the values x_c(k) of the centre window the unit forms the correlations
at lags 8 and 32 and four block sums:

* C_L = sum over k = L to 63 of s(k) s(k - L) w_L(k), for L = 8 and 32, with
  Re w_L(k) = sat13(floor((xI(k) xI(k-L) + xQ(k) xQ(k-L)) / 1,024)) and
  Im w_L(k) = sat13(floor((xQ(k) xI(k-L) - xI(k) xQ(k-L)) / 1,024))
* B_m = sum over k = 60 - 4m to 63 - 4m of s(k) x_c(k), for m = 0 to 3
  (block 0 holds the last four unique-word symbols)

C_1 is C(c). The rails of C_8 and C_32 fit 19 bits and those of B_m 15 bits,
because four values of -2,048 against negative signs reach +8,192.
The window energy is E = sum over k = 0 to 63 of xI(k)^2 + xQ(k)^2, below
2^30.

3.3 Arctangent
^^^^^^^^^^^^^^

The vectoring arctangent below serves every vector. Angles are in units
of 2^-20 cycle, signed 20-bit. A vector (I, Q) of integers is first shifted
left by g bits, where g is the largest value for which every rail of the
vector, or of its group, lies in -2^20 to 2^20 - 1 after the shift. The
three correlations C(c - 1), C(c) and C(c + 1) form one group with one
shift, for which g is the largest even value with that property. Each other
vector is a group of its own. A vector whose rails are both zero gives
angle 0 and magnitude 0, and a group whose rails are all zero has g = 0.

The shifted vector (X, Y) is turned into the right half plane: if X < 0,
then X = -X, Y = -Y and A = 2^19, otherwise A = 0. Then for j = 0 to 17, with
the updates of one step taken together:

* if Y >= 0: X = X + floor(Y / 2^j), Y = Y - floor(X / 2^j), A = A + alpha(j)
* otherwise: X = X - floor(Y / 2^j), Y = Y + floor(X / 2^j), A = A - alpha(j)

The angle is A modulo 2^20, read as signed 20-bit, and the magnitude is the
final X, which is K times the magnitude of the shifted vector with
K = 1.646760258. The datapath is 23 bits signed. The angles alpha(j) are
round(2^20 atan(2^-j) / (2 pi)), as the table gives.

.. list-table:: Arctangent angles
   :header-rows: 1

   * - j
     - alpha(j)
     - j
     - alpha(j)
     - j
     - alpha(j)
   * - 0
     - 131,072
     - 6
     - 2,607
     - 12
     - 41
   * - 1
     - 77,376
     - 7
     - 1,304
     - 13
     - 20
   * - 2
     - 40,884
     - 8
     - 652
     - 14
     - 10
   * - 3
     - 20,753
     - 9
     - 326
     - 15
     - 5
   * - 4
     - 10,417
     - 10
     - 163
     - 16
     - 3
   * - 5
     - 5,213
     - 11
     - 81
     - 17
     - 1

For a shifted vector whose larger rail is at least 2^19 in magnitude, the
angle is within 6 units (2e-3 degrees) of the exact angle and the magnitude
within 2e-5 of K times the exact magnitude, over 200,000 random vectors.

Below, theta(V) is the angle of vector V and M(V) its magnitude, and
wrap(v) = ((v + 2^19) mod 2^20) - 2^19.

3.4 Frequency
^^^^^^^^^^^^^

The angles of C_1, C_8 and C_32 are unwrapped in turn, each against the one
before scaled to its lag:

* u8 = 8 theta(C_1) + wrap(theta(C_8) - 8 theta(C_1))
* u32 = 4 u8 + wrap(theta(C_32) - 4 u8)

u32 is the phase advance over 32 symbols in units of 2^-20 cycle, so the
frequency is u32 x 2^-25 cycles per symbol. The preload word for carrier
recovery, a phase increment per symbol in its 32-bit phase format, is

  F = (u32 x 2^7) mod 2^32

The first unwrap is right while the error of theta(C_1) stays below 1/16
cycle and the second while the error of u8 stays below 1/8 cycle, at any
frequency. The arctangent adds less than 2 x 10^-7
of Rs to the error of F.

3.5 Timing
^^^^^^^^^^

With M-, M0 and M+ the magnitudes of C(c - 1), C(c) and C(c + 1), the unit
takes r = floor(sqrt(256 M)) of each (an exact integer square root, 15 bits)
and forms

* D = 2 r0 - r- - r+ and N = r+ - r-

A parabola through the square roots of the three magnitudes, which follow the
pulse shape near its peak, places the symbol centre. If D <= 0 the offset is
delta = 0 and r_pk = r0. Otherwise, with the reciprocal of section 3.8
applied to D (leading zeros z and result x1):

* delta = clamp(-floor(N x1 / 2^(17 - z)), -16,384, 16,384)
* r_pk = min(r0 + floor(N^2 x1 / 2^(34 - z)), 65,535)

delta is the time of interpolant c after the centre of unique-word symbol
63, in units of 2^-16 symbol, and r_pk is the square root at the peak of the
parabola. Without noise the fit is within 0.016 symbol of the true offset for
roll-off 0.2 to 0.5.

The timing result is the position of the centre of tail symbol 0 on the
carrier's interpolant grid, in units of 2^-16 interpolant with 8 integer bits:

  tau0 = ((n_c + 2) x 2^16 - 2 delta) mod 2^24

where n_c is the count of interpolant c. One interpolant interval is half a
symbol, so tail symbol t lies at tau0 + 2t interpolants, and its mid
interpolant one interval earlier.

3.6 Phase
^^^^^^^^^

The phase of unique-word symbol 63 comes from a coherent sum of the last 16
unique-word symbols with the modulation removed. The four block sums B_m,
coherent over four symbols each, are turned by the frequency estimate to
symbol 63 and added, so the frequency costs at most 0.9 dB (at Rs/16) within
a block and nothing between blocks:

* a_m = floor(h_m x u32 / 64) mod 2^20, with h_m = 3, 11, 19 and 27 (twice
  the distance in symbols from the centre of block m to symbol 63)
* index k = floor(a_m / 2^10), and cos_k and sin_k the table values of the
  carrier recovery chapter (section 3, step 4) for that index
* B'_m = (floor((Re B_m cos_k - Im B_m sin_k + 2^13) / 2^14),
  floor((Im B_m cos_k + Re B_m sin_k + 2^13) / 2^14))
* V = B'_0 + B'_1 + B'_2 + B'_3
* theta_63 = (theta(V) - theta0 - floor(delta x u32 / 2^21)) mod 2^20

theta0 is the angle of p0: 0 for BPSK, 2^17 for QPSK and 2^16 for 8PSK. The
last term moves the phase from the sampling instant of interpolant c to the
symbol centre. The table index adds at most 1/2,048 cycle of error. The
preload phase of unique-word symbol 63 in the carrier's 32-bit phase format
is P63 = theta_63 x 2^12.

3.7 Amplitude, gain and noise
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The square root r_pk gives the amplitude of the received points at the symbol
centre, and the window energy E less the signal power of the centre window
gives the noise. With g the shift of the group of section 3.3, A_ref the
carrier's agc_reference, and the reciprocal of section 3.8 applied to r_pk
(leading zeros z and result x1):

* AGC gain G = clamp(floor(A_ref x Gamma x x1 x 2^(z + g/2 - 27)), 0,
  2^24 - 1), in the U4.20 format of the carrier's gain
* noise N64 = max(0, E - floor(M0 x LAMBDA / 2^(g + 16))), which is 64 times
  the noise power per sample in units of x^2
* q = floor(sqrt(N64)), an exact integer square root
* soft-step noise N_pre = min(floor(A_ref x q x Psi x x1 x 2^(z + g/2 - 46)),
  65,535)

where a negative power of two means a floor division. The constants are
given in the table below, with K the gain of section 3.3.

.. list-table:: Estimator constants
   :header-rows: 1

   * - Constant
     - Definition
     - Value
   * - Gamma, BPSK and 8PSK
     - round(2^16 sqrt(63 K / 1,024))
     - 20,860
   * - Gamma, QPSK
     - round(2^16 sqrt(2) sqrt(63 K / 1,024))
     - 29,501
   * - Psi, BPSK and 8PSK
     - round(2^16 sqrt(1 / pi) sqrt(63 K / 1,024))
     - 11,769
   * - Psi, QPSK
     - round(2^16 sqrt(2 / pi) sqrt(63 K / 1,024))
     - 16,644
   * - LAMBDA
     - round(2^32 / (63 K))
     - 41,398,913

G brings the received radius to the radius at which the carrier's AGC
settles (A_ref for BPSK and 8PSK, 1.414 A_ref for QPSK). N_pre is the mean
absolute error per rail that the carrier's noise estimator (carrier recovery
chapter, section 8) would measure for that noise after the gain G, so the
soft step of section 6.2 starts at the value the noise window will confirm.
The noise term includes the intersymbol interference of the centre window's
sampling offset, up to about 0.11 of the signal power at a quarter symbol.
At Es/N0 4 dB this raises the estimate by about 1.3 times in power at a
quarter symbol and by 1.13 times on average over the symbol. At high
Es/N0 the first soft step is therefore larger than the noise alone gives, and
the soft values sit near full scale, which costs nothing there.

3.8 Reciprocal
^^^^^^^^^^^^^^

Every quotient uses the reciprocal of the carrier recovery chapter (section
9): for an integer D of 1 to 65,535, z is the number of leading zeros of D in
16 bits, m = D x 2^z, the seed is x0 = round(2^16 / (1 + (j + 0.5) / 64)) with
j = bits 14 to 9 of m, and one Newton-Raphson step gives p = m x0,
e = floor((2^32 - p) / 2^15) and x1 = floor(x0 e / 2^16). Then 1 / D is
close to x1 x 2^z / 2^31. For a value D of up to 32 bits, such as Sp below,
z counts leading zeros in 32 bits, m = floor(D x 2^z / 2^16) holds the 16
bits from the leading one down, and 1 / D is close to x1 x 2^z / 2^47.
A value of 0 takes the reciprocal of 1. For r_pk = 0 the gain G then
saturates, and for Sp = 0 the metric is 0.

3.9 Status
^^^^^^^^^^

Each detection stores the status words of section 8 for software:

* BURST_METRIC = min(floor(P(i) x x1 / 2^(39 - z)), 65,535), the statistic
  P(i) / Sp(i) of the detected interpolant in U8.8, with the reciprocal of
  Sp(i)
* BURST_FREQUENCY = F
* BURST_TIMING = delta in bits 16:0 (two's complement) and, in bit 24, 1
  when c is an on-time interpolant

3.10 Design figures
^^^^^^^^^^^^^^^^^^^

The design study gives the RMS errors below for detected bursts (10,000 a
line) at the reset threshold, with the estimators of this chapter in double
precision, frequency offsets within plus and minus Rs/16 and the timing
offset over the whole symbol.

.. list-table:: Estimator design figures
   :header-rows: 1

   * - Case
     - Frequency RMS
     - Timing RMS
     - Phase RMS
   * - QPSK, Es/N0 4 dB
     - 0.064% of Rs
     - 0.043 symbol
     - 7.8 degrees
   * - BPSK, Es/N0 4 dB
     - 0.065% of Rs
     - 0.043 symbol
     - 7.7 degrees
   * - 8PSK, Es/N0 12 dB
     - 0.024% of Rs
     - 0.018 symbol
     - 3.2 degrees
   * - QPSK, Es/N0 20 dB
     - 0.010% of Rs
     - 0.010 symbol
     - 1.5 degrees

At a fixed timing offset of a quarter symbol the QPSK figures at 4 dB are
0.071% of Rs and 0.052 symbol, and at offsets of zero and half a symbol
0.062% of Rs and 0.036 symbol. The noise estimate of section 3.7 averages
1.13 times the true noise power at QPSK 4 dB and 1.87 times at 8PSK 12 dB.

The study also renders sections 2 and 3 in fixed point, as stated above,
and runs them on the same interpolants scaled to 16 bits (400 bursts a
line). The table gives how far the fixed-point results lie from the
double-precision ones, with the signal level given as the QPSK rail
amplitude at the detector input.

.. list-table:: Fixed point against double precision
   :header-rows: 1

   * - Case
     - Detected
     - Frequency RMS
     - Symbol centre RMS
     - Phase RMS
   * - QPSK 4 dB, rail 0.3 of full scale
     - 400 of 400
     - 2e-6 of Rs
     - 8e-5 symbol
     - 0.06 degrees
   * - QPSK 4 dB, rail 0.075 of full scale
     - 399 of 400
     - 5e-5 of Rs
     - 8e-4 symbol
     - 0.6 degrees
   * - QPSK 4 dB, rail 0.025 of full scale
     - 396 of 400
     - 2.4e-4 of Rs
     - 6e-3 symbol
     - 0.8 degrees
   * - 8PSK 12 dB, rail 0.075 of full scale
     - 400 of 400
     - 3e-5 of Rs
     - 7e-4 symbol
     - 0.16 degrees

G and N_pre agree within 0.1% (median) except at a rail of 0.025 of full
scale, where the received radius is below 1/16 of the AGC target and G
saturates at its largest value, as the carrier's own AGC would. The detector
input should therefore carry a burst at a rail amplitude of at least about
0.04 of full scale, which a matched-filter output of 2^12 RMS meets from
Es/N0 0 dB upwards.

4. Latency
~~~~~~~~~~

The budget runs from the clock in which interpolant i, the later one of the
detected pair, leaves timing recovery to the clock in which the timing step
of section 5.3 changes the carrier's controller. It is 100 clocks, which is
12 symbols at 40 Msym/s. The table splits it by stage. Each stage of
svk_burst has a fixed latency no longer than its share, and the wait stages
are worst cases at 40 Msym/s with D = 4. Detections wait for the estimator in
order of their carriers' symbol rates, highest first, and within one rate in
order of arrival. Because the aggregate rate is at most 80 Msym/s, at most
80 / Rs carriers (Rs in Msym/s) have a rate of Rs or more, so the queue
costs any carrier about one of its own symbols at most.

.. list-table:: Latency budget, clocks
   :header-rows: 1

   * - Stage
     - Clocks
     - Content
   * - Look-ahead
     - 10
     - Interpolant i + 1 of the carrier leaves timing recovery, at most two
       of its matched-filter samples (8 clocks) after interpolant i, with 2
       clocks of engine jitter
   * - Correlator
     - 8
     - Window read, products, correlation, pair power, threshold and local
       maximum of interpolant i + 1
   * - Queue
     - 8
     - Wait for the estimator behind the detection in progress and those of
       carriers of the same or a higher symbol rate (at 40 Msym/s one other
       carrier at most), 4 clocks each
   * - Centre window
     - 8
     - Read of the centre window, C_8, C_32, the block sums and E
   * - Arctangent
     - 21
     - Five vectors on three arctangent pipelines of 18 steps, with the shift
   * - Timing
     - 16
     - Square roots, reciprocal of D, delta and r_pk. Frequency and phase
       run beside this stage and the next (unwraps, rotation and sum of the
       block sums, and V through the arctangent, 25 clocks)
   * - Gain and noise
     - 10
     - Reciprocal of r_pk, G and N_pre. The square root of N64 runs beside
       the timing stage
   * - Hand-off
     - 2
     - Estimate item to timing recovery
   * - Next sample
     - 10
     - The carrier's next matched-filter sample reaches the controller, at
       most 8 clocks of spacing and 2 of engine jitter
   * - Total
     - 93
     -

A slower carrier spends more clocks in the look-ahead and next-sample stages,
but no more symbols. The step must land before the mid interpolant of tail
symbol 15, which at 40 Msym/s comes at least 14.75 symbols (122 clocks)
after interpolant i, so the budget leaves 29 clocks of margin there. A step
that lands later makes carrier recovery abandon the burst (section 6.4).

5. Timing recovery in burst mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

5.1 Burst state
^^^^^^^^^^^^^^^

Timing recovery keeps a burst state per burst carrier: waiting, tail or
payload. A restart puts the carrier in the waiting state. The table gives
the loop and the outputs in each state.

.. list-table:: Timing recovery per burst state
   :header-rows: 1

   * - State
     - Loop
     - Interpolants to svk_burst
     - Items to carrier recovery
   * - waiting
     - open, W = W_n, integrator I = 0
     - every interpolant
     - every symbol, with position none
   * - tail
     - closed, burst gains
     - none
     - every symbol, with its tail position
   * - payload
     - closed, burst gains for payload symbols 0 to BURST.GEAR - 1, then
       timing_kp and timing_ki
     - none
     - every symbol, with its payload position

The burst gains are the KP and KI fields of BURST_TIMING_GAIN, with the
formats and scaling of timing_kp and timing_ki (timing recovery chapter,
section 4). The loop filter, its delay of seven samples and the Gardner
detector are unchanged.

5.2 Interpolant count
^^^^^^^^^^^^^^^^^^^^^

Every interpolant of a carrier, mid or on-time, in any state, carries a
count n that starts at 0 at the carrier's restart and adds one per
interpolant, modulo 256. In the waiting state the loop is open, so
consecutive interpolants are exactly one interval apart on the controller's
time scale, and the count is a position on that scale.

5.3 Timing step
^^^^^^^^^^^^^^^

svk_burst hands the estimates of a detection to timing recovery in one item
(microarchitecture, burst detector chapter). The step is applied at the
first sample of the carrier accepted after the clock in which the item
arrives, before that sample's controller update. Let nu be the count that
the next interpolant of the open-loop grid would carry. With tau0 from
section 3.5:

* a = (((nu + 1) mod 256) x 2^16 - tau0) mod 2^24, read as signed 24-bit
* t1 = max(15, ceil(a / 2^17)), the first tagged tail symbol
* Delta = t1 x 2^17 - a, in units of 2^-16 interpolant

The controller's eta becomes eta + 128 Delta (eta in units of 2^-23), which
delays the next interpolant by Delta intervals. The next interpolant is then
the mid interpolant of tail symbol t1 and the one after it the on-time
interpolant of tail symbol t1. Tail symbol 15 is the first tagged symbol of
every burst whose step lands in time, whatever the latency, so the block and
the model tag the same symbols. t1 is above 15 only when the step lands
after the mid interpolant of tail symbol 15 would have come, and carrier
recovery then abandons the burst. Positions continue from t1 as in section
5.4, past tail symbol 31 into the payload if t1 is above 31. The step never
moves an interpolant earlier, so no interpolant is computed outside the
interpolator window. Relative to the open-loop grid it skips the
interpolants of up to 15 symbols and never adds one.

The tags follow from the estimate alone: tail symbol t is the symbol whose
estimated centre lies t + 1 symbols after the estimated centre of unique-word
symbol 63, and payload symbol 0 is the symbol 33 symbols after that centre.
The step therefore never shifts the payload.

eta may exceed 1 after the step. It stays below 31 intervals, so it is
U5.23. A sample with d = eta - W >= 0 yields no interpolant and leaves eta =
d, as in the timing recovery chapter (section 3), and the fractional
intervals are formed only when d < 0, where eta < W. In the clock of the
step the integrator I is cleared, W returns to W_n, the Gardner history is
cleared so that the first error after the step uses P = 0, and the loop
closes with the burst gains. The interpolant alternation restarts with the
mid interpolant.

5.4 Position tags
^^^^^^^^^^^^^^^^^

From the step on, every item to carrier recovery carries a burst position:
tail t for t = t1 to 31 (t1 = 15 for a burst in time), then payload 0 to NS
- 1. The item of tail t1 is flagged first and carries the preloads of
section 6.2, and the item of payload NS - 1 is flagged last. Items of a
waiting carrier carry position none.

5.5 Return to waiting
^^^^^^^^^^^^^^^^^^^^^

A carrier returns to the waiting state at the first sample after the on-time
interpolant of payload symbol NS - 1, or at the first sample after the clock
in which carrier recovery reports that it abandoned the burst
(``carrier_timing_abandon[c]``). The loop opens with W = W_n and I = 0, the
interpolants go to svk_burst again, and timing recovery reports the return
with a one-clock pulse (``timing_burst_rearm[c]``) that arms the detector
(section 2.5). The abandon always arrives while the burst is still in its
tail or payload, because carrier recovery decides by tail symbol 31 and a
payload has at least 624 symbols. The unique word of the next burst may
begin right after the last payload symbol, so the detector sees it from its
first symbol on.

6. Carrier recovery in burst mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

6.1 Symbols
^^^^^^^^^^^

Carrier recovery ignores every item of a burst carrier whose position is
none, and every item of a burst that it has abandoned, up to the next item
flagged first. Such items change no state and give no soft item. The tail
and payload items of a burst run through the steps of the carrier recovery
chapter (section 3) with the changes of this section. The acquire, pull-in
and locked states, the lock timer, acquisition requests and quarter turns do
not exist for a burst carrier.

6.2 Preloads
^^^^^^^^^^^^

The item flagged first, tail symbol 15 for a burst in time, carries F, P63,
G and N_pre of section 3. Before its own step 2 (AGC) the carrier takes:

* frequency F
* phase P = (P63 + 16 F) mod 2^32, the phase of unique-word symbol 63
  advanced to tail symbol 15
* AGC gain G
* noise N_pre in place of the noise estimate N, so the soft step is
  max(floor(N_pre / 2), 1) from this item on (carrier recovery chapter,
  section 9)
* a mismatch count of zero and the burst gains

The preloads travel in the item, so no symbol of a burst is ever derotated
with the state of an earlier burst. The burst gains are the KP and KI
fields of BURST_CARRIER_GAIN, with the formats and scaling of carrier_kp
and carrier_ki.

6.3 Tail
^^^^^^^^

Over the tail the loop is data-aided. The known point of tail symbol t is
q = s(64 + t) p0, and the error is the Costas error of the carrier recovery
chapter (section 3, step 6) with the decided point replaced by q:

* BPSK: e = sat16(s d_Q)
* QPSK: e = sat16(s (d_Q - d_I))
* 8PSK: e = floor((d_Q q_I - d_I q_Q) / 2^12), with q = (s C8, s S8)

where s = s(64 + t). The loop update of step 7 runs with the burst gains.
The AGC update of step 9 uses q in place of the decided point for 8PSK.
Tail symbols give no soft item and do not enter the lock, MER or noise
estimators. For each of the tail symbols 16 to 31 the unit also forms the
ordinary hard decision and adds one to the mismatch count when it differs
from q. Tail symbol 15, the preloaded one, only updates the loop.

6.4 Confirmation and abandon
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A burst is abandoned when its first item is a tail symbol other than 15 (the
step landed late), at that item, or when the mismatch count after tail
symbol 31 is above BURST.CONFIRM. Carrier recovery then drops the rest of
the burst, pulses ``carrier_timing_abandon[c]`` and the abandoned-burst
event, and sends nothing of the burst on. Otherwise the burst is confirmed
after tail symbol 31 and the confirmed-burst event pulses.

With the reset CONFIRM of 8, and decisions on noise that match the known
point at random, a false detection passes the test with a probability of
about 2.7% for QPSK, 0.03% for 8PSK and 60% for BPSK. A true QPSK burst
with ideal phase fails it with a probability of about 0.13% at Es/N0 2 dB,
where the symbol error rate is about 0.20, and of about 10^-5 at 4 dB
(binomial figures over the 16 symbols).

6.5 Payload
^^^^^^^^^^^

The payload runs decision-directed as in the carrier recovery chapter, with
the burst gains for payload symbols 0 to BURST.GEAR - 1 and carrier_kp and
carrier_ki from payload symbol BURST.GEAR on. The MER and noise windows
restart at payload symbol 0, and the first window of the burst replaces
N_pre with the measured noise as in section 8 of that chapter. Each payload
symbol gives one soft item, with carrier_lock = 1, quarter_turn = 0 and two
new flags: burst_start on payload symbol 0 and burst_end on payload symbol
NS - 1. ``carrier_regs_lock[c]`` is high from the confirmation to the item
of payload symbol NS - 1. The soft step of every burst starts from N_pre,
never from an earlier burst, because consecutive bursts come from terminals
at different levels.

6.6 Hand-off rule
^^^^^^^^^^^^^^^^^

The frequency error of the estimate is a step that the loop must absorb
without a cycle slip. For a second-order loop of natural frequency w_n
(radians per symbol) and damping 0.707, a frequency error of dw radians per
symbol gives a peak phase error of 0.456 dw / w_n. The phase error of the
estimate adds to it, reduced by the data-aided tail. The rule is that, with
the estimators' errors at three standard deviations (3 sigma_f and
3 sigma_phi) and the same sign, the peak phase error of the noise-free
linear loop over the payload, started at tail symbol 15 with the burst gains,
switching to the carrier's own gains at payload symbol BURST.GEAR, stays
below a quarter of the decision sector: 45 degrees for BPSK, 22.5 degrees for
QPSK and 11.25 degrees for 8PSK. The frequency part alone needs

  w_n >= 0.456 x 3 sigma_w / theta_q

with sigma_w = 2 pi sigma_f in radians per symbol and theta_q the quarter
sector in radians, for the burst gains and, unless the burst loop has
settled by payload symbol BURST.GEAR, for the own gains too.

The table applies the rule to the estimator errors of the design study at
the lowest Es/N0 of each modulation in the targets, with own gains of
B_L T = 0.005 and the reset GEAR of 512. B_L T is the loop noise bandwidth,
from which the model derives its loop gains.

.. list-table:: Peak hand-off phase error at three standard deviations, degrees
   :header-rows: 1

   * - Case
     - 3 sigma_f, 3 sigma_phi
     - Limit
     - Burst B_L T 0.0075
     - 0.01
     - 0.013
   * - BPSK, Es/N0 4 dB
     - 0.197% of Rs, 23.0 degrees
     - 45
     - 27.0
     - 23.4
     - 20.4
   * - QPSK, Es/N0 4 dB
     - 0.193% of Rs, 23.3 degrees
     - 22.5
     - 26.7
     - 23.3
     - 20.3
   * - 8PSK, Es/N0 12 dB
     - 0.072% of Rs, 9.4 degrees
     - 11.25
     - 10.3
     - 9.1
     - 7.9

The rule therefore asks for burst gains of at least B_L T = 0.0075 for BPSK
and 8PSK and of about 0.013 for QPSK at these Es/N0. The study also ran the
noisy hand-off, with the carrier loop at symbol level from the estimates of
each burst, the timing fixed at its estimate, own gains of 0.005 and GEAR
512, over 1,000 bursts of 16 packets at offsets to plus and minus Rs/16.
With burst gains of 0.01, BPSK at 4 dB (rate 1/2) and 8PSK at 12 dB (rate
2/3) ended every burst unrotated and never came within half a sector of a
slip, with largest phase errors of 37 and 16 degrees. QPSK at 4 dB (rate
1/2) ended 39 of 999 bursts rotated with burst gains of 0.01 and 24 of 1,000
with 0.013. With exact preloads the QPSK loop slipped in 1 of 1,000, so most
of those slips come from the hand-off. The rule is therefore necessary but
not sufficient for the hard-decision QPSK loop at 4 dB, where decision
errors lower its gain, and the QPSK hand-off target of section 10 is not met
by this design in the study and remains open.

7. Decoding a burst
~~~~~~~~~~~~~~~~~~~

7.1 Resolver
^^^^^^^^^^^^

The resolver takes a burst from the soft item flagged burst_start. At that
symbol its code bit count restarts at n = 0, its windows restart, and it
holds hypothesis lock and resolver lock on map 0 (the identity) at phase 0.
The initial search, the timeout, the steady-window condition for lock and
the map flips do not run for a burst carrier. The hypotheses weighed are the
maps at phase 0 only: the four maps for QPSK, map 0 alone for BPSK and the
sixteen symmetries for 8PSK. The switch rules of the window decision
(resolver chapter, section 4) run as in resolver lock, and every switch is a
cycle slip, counted once and marked with resolution_change as in that
chapter. A slip therefore costs only the packets around it. A slip of an
8PSK carrier into a member of its tie group (resolver chapter, section 8.2)
changes no syndrome, is not seen, and is not recovered within the burst. Its
packets fail until the burst ends.

The code bits of the last symbol (burst_end) that lie beyond the last code
bit of the terminated code are fill bits. There are NS x m - B of them, with
B = L x ceil((1632 N + 6) / P) the code bits of the burst, and the resolver
drops them. It sets burst_start on the first code bit that it sends for the
burst and burst_last on code bit B - 1, the last one. The carrier's resolver
context then waits for the next burst_start.

7.2 Viterbi decoder
^^^^^^^^^^^^^^^^^^^

At the code bit flagged burst_start the decoder starts the carrier's
context afresh, as after a restart but with the input buffer kept, with
three differences. Steps are numbered from k = 0
at the burst's first step, the path metrics are set for a known state 0
(state 0 at zero, every other state at Delta0 = 2^(S + 1)), and the ring
base, the written-step count and the first-traceback rule of the Viterbi
decoder chapter (section 4) are reset, with the burst's first step on an even
ring slot. Delta0 plus the growth over the first six steps and one branch
metric stays below 2^(W - 1): 16 + 98 = 114 of 256 for S = 3,
32 + 210 = 242 of 256 for S = 4 and 64 + 434 = 498 of 512 for S = 5, so the
modular comparison stays exact.

Blocks of 128 steps run and release bits as in the Viterbi decoder chapter.
The step that holds the code bit flagged burst_last is the last step of the
burst. When it arrives, the decoder runs the carrier's last block at once,
whatever its length (1 to 128 steps), traces back from state 0 at the last
step through every step not yet released, and releases every remaining bit
of the burst. This flush is the only path on which a block of fewer than 128
steps is issued. A flush block may hold an odd number of steps, so its lone
last step is written to the two-step ring as a padded word, and a traceback
may start on either half of a word. The steps of the carrier's next burst
wait in the input buffer until the flush has been issued. Decoded bits carry
burst_start on step 0 and burst_last on the last step.

The flush adds at most one short block and one traceback per burst. The
heaviest case is a one-packet 8PSK burst at rate 7/8 on every carrier at
80 Msym/s in aggregate: 96 + 624 symbols a burst and 1,638 steps, so the
decoder sees 0.546 steps per clock. A burst takes 12 blocks of 136 clocks
and a flush block of 102 steps, about 110 clocks, that is 1,742 clocks of
the array for 1,638 steps, or 0.94 steps per clock, above 1.25 x 0.546 =
0.68. Its tracebacks (131 clocks for the first, 115 for each of the next 10
and about 102 for the flush traceback of 198 steps) take about 1,380 clocks,
less than its array time, so the traceback engine keeps up. A carrier whose
steps wait behind 16 blocks and a traceback (2,307 clocks, as in the Viterbi
decoder chapter) and then behind its own flush block and flush traceback
(about 212 clocks) gains at most 794 steps at 0.315 steps per clock and holds
at most 921 of its 1,024 steps.

7.3 Framer
^^^^^^^^^^

The framer takes a burst from its first bit (burst_start). There is no hunt,
flywheel or deinterleaver. The polarity flag is cleared at the burst's first
bit, the group phase is slot 0 at codeword 0, and the carrier is in LOCK
(``framer_regs_lock[c]`` high) until the burst's last bit. The bits form N
codewords of 1,632 bits in order, codeword j starting at bit 1,632 j. The
descrambler is loaded at bit 0, the first bit of the 0xB8 sync byte, and
again at the sync byte of codeword 8, and runs as the framing chapter
states, with sync bytes in clear.

The sync byte of each codeword is classified against its expected value
(0xB8 for codewords 0 and 8, 0x47 otherwise) as in the framer chapter
(section 3). A hit passes. A slip inverts the polarity flag and is counted as
a polarity slip, or settles a pending re-resolution without being counted,
as in that chapter (section 5). A miss pulses ``framer_regs_sync_error[c]``,
and the codeword is still decoded. There is no sync loss and no map flip
request. A 180 degree slip inside a burst therefore inverts the bits only up
to the next sync byte. The bits after codeword N - 1 (the six termination
bits and the completion steps) are dropped, and the carrier then waits for
the next burst_start. Codewords leave for the Reed-Solomon decoder as in
continuous mode, and the Reed-Solomon decoder and the output stage are
unchanged.

8. Registers
~~~~~~~~~~~~

8.1 Carrier registers
^^^^^^^^^^^^^^^^^^^^^

Burst mode adds the registers below to the block of each carrier, at
offsets that the register chapter leaves unmapped. BURST to
BURST_CARRIER_GAIN belong to the shadow parameter set and reach the active
set at a restart, like the other shadow registers. Access types and reset
conventions are those of the register chapter.

.. list-table:: Burst registers
   :header-rows: 1

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x02C
     - BURST_METRIC
     - VALUE
     - 15:0
     - RO
     - 0x0000
     - Statistic of the last detection, U8.8 (section 3.9)
   * - 0x030
     - BURST_FREQUENCY
     - WORD
     - 31:0
     - RO
     - 0x00000000
     - Frequency estimate F of the last detection
   * - 0x034
     - BURST_TIMING
     - OFFSET
     - 16:0
     - RO
     - 0x00000
     - delta of the last detection, two's complement, 2^-16 symbol
   * - 0x034
     - BURST_TIMING
     - ON_TIME
     - 24
     - RO
     - 0x0
     - The centre interpolant of the last detection was an on-time one
   * - 0x038
     - BURST_STATE
     - STATE
     - 1:0
     - RO
     - live
     - Timing recovery's burst state: 0 waiting, 1 tail, 2 payload
   * - 0x070
     - BURST_CONFIRMED_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 12, confirmed bursts
   * - 0x074
     - BURST_ABANDONED_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 13, abandoned bursts
   * - 0x078
     - SYNC_ERROR_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 14, sync bytes that matched neither the expected value nor
       its complement inside a burst
   * - 0x0BC
     - BURST
     - ENABLE
     - 0
     - RW
     - 0x0
     - burst_mode, the carrier runs in burst mode
   * - 0x0BC
     - BURST
     - PACKETS
     - 12:8
     - RW
     - 0x01
     - burst_packets N, legal 1 to 16
   * - 0x0BC
     - BURST
     - CONFIRM
     - 20:16
     - RW
     - 0x08
     - burst_confirm, legal 0 to 16
   * - 0x0C0
     - BURST_DETECT
     - THRESHOLD
     - 15:0
     - RW
     - 0x1400
     - burst_threshold, U8.8
   * - 0x0C4
     - BURST_GEAR
     - GEAR
     - 15:0
     - RW
     - 0x0200
     - burst_gear, payload symbols with the burst gains
   * - 0x0C8
     - BURST_TIMING_GAIN
     - KP
     - 15:0
     - RW
     - 0x0000
     - burst_timing_kp
   * - 0x0C8
     - BURST_TIMING_GAIN
     - KI
     - 31:16
     - RW
     - 0x0000
     - burst_timing_ki
   * - 0x0CC
     - BURST_CARRIER_GAIN
     - KP
     - 15:0
     - RW
     - 0x0000
     - burst_carrier_kp
   * - 0x0CC
     - BURST_CARRIER_GAIN
     - KI
     - 31:16
     - RW
     - 0x0000
     - burst_carrier_ki

The status words of 0x02C to 0x034 are written at each detection and kept
across restarts, like ACQ_FREQUENCY. The counters follow the rules of the
register chapter (section 8). Three events are added, with their counters:

.. list-table:: Burst events
   :header-rows: 1

   * - Bit
     - Event
     - Source
     - Counter
   * - 13
     - BURST_ABANDONED
     - ``carrier_regs_burst_abandoned[c]``
     - 13
   * - 14
     - BURST_CONFIRMED
     - ``carrier_regs_burst_confirmed[c]``
     - 12
   * - 15
     - SYNC_ERROR
     - ``framer_regs_sync_error[c]``
     - 14

EVENT_STATUS and EVENT_ENABLE therefore widen to bits 15:0 and
COUNTER_CLEAR to bits 14:0. Each new counter has exactly one source, as the
register chapter requires.

The gain fields have the formats of TIMING_GAIN and CARRIER_GAIN and reset to
0 like them, so software must program them. Section 6.6 gives burst
carrier gains for a loop noise bandwidth B_L T of 0.013 for QPSK and 0.01 for
BPSK and 8PSK, with own gains of 0.005 and the reset GEAR of 512. At the
reset agc_reference (0x4000) that is KP = 355 and KI = 394 for QPSK, and
KP = 549 and KI = 468 for BPSK and 8PSK, whose error has half the gain per
radian.

8.2 Illegal values and START checks
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A write that would set PACKETS outside 1 to 16 or CONFIRM above 16 is refused
with PSLVERR, as for the illegal values of the register chapter (section 5).
The START checks below are added, and a START is refused when one fails.

.. list-table:: Start checks of burst mode
   :header-rows: 1

   * - Check
     - START refused when
   * - OQPSK in burst mode
     - ENABLE of BURST = 1 and MODULATION = 2

The START of a burst carrier also computes NS and the fill count
NS x m - B of section 7.1 with the table of section 1.5 and loads them into
the active set with the other fields (burst_symbols and burst_fill). The
8PSK acquisition frames check and the lock timer checks of the register
chapter (every modulation and rate at which they apply) do not apply to a
burst carrier, because it uses neither the FFT acquisition nor the lock
timer. The rate rules apply unchanged, because a
burst carrier never runs faster than its symbol rate.

8.3 Fields read by the units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The burst fields of the active set are read by the units below. Like every
field of the active set they change only at a restart.

.. list-table:: Burst fields of the active set
   :header-rows: 1

   * - Field
     - Read by
   * - burst_mode
     - svk_burst, timing and carrier recovery, resolver, Viterbi decoder,
       framer, acquisition engine
   * - burst_threshold
     - svk_burst
   * - burst_symbols (NS)
     - timing recovery
   * - burst_gear
     - timing and carrier recovery
   * - burst_timing_kp, burst_timing_ki
     - timing recovery
   * - burst_carrier_kp, burst_carrier_ki, burst_confirm
     - carrier recovery
   * - burst_fill
     - resolver
   * - burst_packets (N)
     - framer
   * - burst_rate, the carrier's term of rate rule 4 of the register
       chapter (Rs / Fs at 47 fractional bits), formed at START
     - svk_burst, for the order of its estimator queue

svk_burst also reads modulation and agc_reference.

8.4 Features that do not apply
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A burst carrier uses none of the features below. Their registers keep their
values and have no effect on it.

.. list-table:: Features off for a burst carrier
   :header-rows: 1

   * - Feature
     - In burst mode
   * - FFT acquisition
     - No request after a start or from any unit. ACQ_DONE stays 0
   * - Carrier lock timer, CARRIER_TIMEOUT
     - Not run. Lock follows section 6.5
   * - Resolver timeout, RESOLVER_TIMEOUT
     - Not run, no timeout event
   * - Resolver initial search and map flips
     - Not run (section 7.1)
   * - Frame sync hunt and flywheel, FRAMER.HITS, MISSES and MAP_TIMEOUT
     - Not run, no sync loss (SYNC_LOSS_COUNT stays unchanged) and no hunt
       overflow
   * - Deinterleaver
     - Not used

STATUS.CARRIER_LOCK shows ``carrier_regs_lock[c]`` of section 6.5, and
STATUS.FRAMER_LOCK shows that the framer is inside a burst. RESOLVER_LOCK and
HYPOTHESIS_LOCK are high from the first code bit of a burst to its last.

9. Restart and mode switch
~~~~~~~~~~~~~~~~~~~~~~~~~~

A restart of a burst carrier in the middle of a burst purges the carrier as
every restart does: each unit invalidates its contexts, drops the carrier's
stored items and discards items with the old epoch, and RESTART_BUSY holds
until every unit has reported. The table gives what each unit holds of a
burst and what the restart does to it.

.. list-table:: Restart of a burst carrier
   :header-rows: 1

   * - Unit
     - Effect
   * - svk_burst
     - Both windows and the pair values are cleared and the carrier is
       armed. A detection or estimation of the carrier in progress is
       dropped and hands nothing over
   * - Timing recovery
     - Waiting state, count n = 0, no pending hand-off item
   * - Carrier recovery
     - No burst in progress, mismatch count and abandon state cleared
   * - Resolver
     - Context cleared, waits for burst_start
   * - Viterbi decoder
     - Restart of the decoder chapter (section 6): buffer emptied, ring
       and written-step count reset, a pending flush cancelled
   * - Framer
     - Waits for burst_start. A partial codeword is cut short and discarded
       by the Reed-Solomon decoder as in continuous mode
   * - Reed-Solomon decoder, output stage
     - Purge as in continuous mode
   * - Tuner, filter engine
     - As for any restart
   * - Acquisition engine
     - Has no job of a burst carrier. A job that a carrier had before it
       became a burst carrier is dropped at the epoch change

BURST is a shadow field, so a carrier changes between continuous and burst
mode only through a START, which stops, purges and restarts it. Nothing of
the previous mode survives the purge. A carrier that becomes continuous
starts its FFT acquisition after the start, and a job of a carrier that
becomes a burst carrier is dropped by the acquisition engine at the epoch
change. Other carriers are not touched, as for any restart.

10. Targets
~~~~~~~~~~~

The targets of burst mode are given in the table below. The reference model
implements the detector, the estimators and the loops of this chapter in
double precision, and "the model" below means that receiver.

.. list-table:: Targets of burst mode
   :header-rows: 1

   * - Figure
     - Conditions
     - Target
   * - Missed bursts
     - QPSK, roll-off 0.35, 8 Msym/s, Es/N0 4 dB, carrier offsets up to plus
       and minus Rs/16, timing offsets across the whole symbol including a
       quarter symbol, reset threshold, unit level, 10,000 bursts
     - at most 1 in 1,000
   * - False detections
     - Noise alone, reset threshold, unit level
     - at most 2 over 2,000,000 symbols
   * - Frequency and timing error at detection
     - Es/N0 4 dB, offsets up to plus and minus Rs/16
     - RMS within 10% of the model's, and the model's RMS at most 0.1% of
       Rs and 0.05 symbol
   * - Hand-off
     - Es/N0 4 dB (QPSK) and 12 dB (8PSK), 1,000 bursts of 16 packets,
       offsets up to plus and minus Rs/16
     - no cycle slip in the model or the block
   * - Packet error rate
     - One-packet QPSK rate-1/2 bursts, at least 1,000 bursts a point
     - Es/N0 at a packet error rate of 1e-2 within 0.3 dB of the model's
   * - Whole chain
     - Bursts of 1, 3 and 16 packets, every code rate, BPSK, QPSK and 8PSK,
       with frequency, timing and symbol-rate offset, noise and phase noise
     - packets bit-exact against the model, counters as the model's

The special cases at the top level are:

* bursts at zero guard, including three-packet bursts back to back at rates
  5/6 and 7/8, whose flush blocks hold an odd number of steps
* consecutive bursts alternating between Es/N0 20 dB and 4 dB
* a burst at 40 Msym/s with every estimator stage at its full latency
* bursts at a timing offset of half a symbol and at carrier offsets of plus
  and minus Rs/16
* a unique word followed by a wrong tail, then a real burst
* a restart in the middle of a burst
* a first burst in the first symbols after START
* a carrier switched between continuous and burst mode while the others run
* sixteen carriers at 80 Msym/s in aggregate, eight of them burst carriers
  whose unique words end within a few symbols of one another, with no
  overrun

The design study of sections 2.6, 3.10 and 6.6 meets the detection and
estimator figures in double precision. Its hand-off runs at QPSK Es/N0 4 dB
do not meet the hand-off target (section 6.6), and that target is open.
