Tuner
-----

svk_tuner converts the wideband input stream into one decimated complex stream
per carrier. Every carrier has its own channel, and all channels run in
parallel at the input rate: a numerically controlled oscillator (NCO) whose
phase advances once per accepted input sample, a complex mixer, a five-stage
CIC decimator with ratio R and a gain normalization that removes the CIC gain
R^5. The arithmetic of a channel is stated in full below, so a model built
from this section reproduces the output bit for bit. The output of a carrier
depends only on its own parameters and on the input samples it accepted since
its last restart.

1. Ports
~~~~~~~~

The table lists the ports. ``clk`` and ``rst_n`` follow the block
conventions.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``adc_valid``
     - in
     - Input sample valid, at most one per clock
   * - ``adc_i``, ``adc_q``
     - in
     - INPUT_WIDTH-bit two's complement I and Q
   * - ``regs_config[c]``
     - in
     - Active parameters of carrier c (``nco_word``, ``cic_ratio``)
   * - ``regs_state[c]``
     - in
     - Run state of carrier c, of which the tuner reads ``enable`` only
   * - ``regs_restart[c]``
     - in
     - One-clock restart pulse of carrier c
   * - ``tuner_engine_valid[c]``
     - out
     - One clock per output sample of carrier c, no ready
   * - ``tuner_engine_sample[c]``
     - out
     - 18-bit two's complement I and Q of carrier c, valid with
       ``tuner_engine_valid[c]``

2. Parameters
~~~~~~~~~~~~~

The tuner reads two fields of ``svk_carrier_config_t``. Both may change only
with a restart of the carrier.

.. list-table:: Configuration fields
   :header-rows: 1

   * - Field
     - Format
     - Range
     - Meaning
   * - ``nco_word``
     - 32-bit unsigned
     - any
     - Phase step N per accepted sample. An input tone at
       N x Fs / 2^32 (N read modulo 2^32, so N >= 2^31 is a negative
       frequency) comes out at DC.
   * - ``cic_ratio``
     - 7-bit unsigned
     - 2 to 64
     - Decimation ratio R. Other values must not be programmed while the
       carrier is enabled, and svk_regs refuses them.

3. Samples, restart and output timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Carrier c accepts the input sample of a clock when ``adc_valid`` is high, c is
enabled and ``regs_restart[c]`` is low. The sample presented in a restart clock
is therefore not used. In the first clock after reset is released no carrier
accepts a sample.

A run of carrier c begins after a restart of c, after c is enabled and after
reset. The accepted samples of a run are numbered n = 0, 1, 2 and so on. The
NCO phase of sample n is n x N modulo 2^32, so the first sample of a run is
mixed at phase 0 and the phase advances only on accepted samples. Gaps in
``adc_valid`` do not move the phase or the decimation.

Output m of a run (m = 0, 1, 2 and so on) is complete when sample
n = m R + R - 1 is accepted. If that sample was accepted in clock t,
``tuner_engine_valid[c]`` is high in clock t + 23 with output m on
``tuner_engine_sample[c]``. The output is suppressed when carrier c is
restarted, disabled or reset in any clock from t to t + 22, or reset in clock
t + 23, and the run then ends without it. An output leaving in a clock in which
c is restarted or disabled is still presented, and the engine input drops it.
Outputs of a carrier therefore leave in order, one for every R accepted samples
and never in two adjacent clocks. A carrier that stays disabled produces no
output.

4. NCO
~~~~~~

The phase p = n x N modulo 2^32 is split into the quadrant q = p[31:30], the
table index k = p[29:24] and the offset f = p[23:0]. The table holds sine and
cosine at the centres of 64 cells of the first quadrant, scaled by 2^21:

| S_k = floor(2^21 sin((k + 1/2) pi / 128) + 1/2),  C_k = S_(63-k)

.. table:: Sine table S_k, row k plus column

   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   | k  | +0      | +1      | +2      | +3      | +4      | +5      | +6      | +7      |
   +====+=========+=========+=========+=========+=========+=========+=========+=========+
   |  0 |   25735 |   77190 |  128599 |  179930 |  231153 |  282236 |  333150 |  383862 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   |  8 |  434344 |  484564 |  534492 |  584098 |  633352 |  682225 |  730687 |  778709 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   | 16 |  826261 |  873316 |  919845 |  965820 | 1011213 | 1055997 | 1100144 | 1143629 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   | 24 | 1186426 | 1228507 | 1269849 | 1310425 | 1350213 | 1389187 | 1427324 | 1464601 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   | 32 | 1500996 | 1536487 | 1571053 | 1604672 | 1637325 | 1668991 | 1699652 | 1729289 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   | 40 | 1757885 | 1785421 | 1811882 | 1837252 | 1861515 | 1884657 | 1906663 | 1927521 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   | 48 | 1947218 | 1965742 | 1983082 | 1999228 | 2014169 | 2027897 | 2040403 | 2051680 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+
   | 56 | 2061722 | 2070521 | 2078073 | 2084374 | 2089419 | 2093205 | 2095731 | 2096994 |
   +----+---------+---------+---------+---------+---------+---------+---------+---------+

The offset from the cell centre is converted to radians (the constant 51,472
is round(2 pi 2^13), so delta is in units of 2^-20 rad) and the sine and
cosine are corrected with a second-order Taylor series. All divisions below
are floor divisions of signed integers.

| d = floor(f / 2^8) - 2^15
| delta = floor((51472 d + 2^16) / 2^17)
| a_s = floor((delta floor(C_k / 2^5) + 2^14) / 2^15)
| a_c = floor((delta floor(S_k / 2^5) + 2^14) / 2^15)
| h = floor(floor(delta / 2^3)^2 / 2^13)
| b_s = floor(h floor(S_k / 2^11) / 2^11)
| b_c = floor(h floor(C_k / 2^11) / 2^11)
| s = clamp(floor((S_k + a_s - b_s + 8) / 16), -131071, 131071)
| c = clamp(floor((C_k - a_c - b_c + 8) / 16), -131071, 131071)

The quadrant then gives sin and cos of the phase as 18-bit values of amplitude
2^17.

.. list-table:: Quadrant
   :header-rows: 1

   * - q
     - sin
     - cos
   * - 0
     - s
     - c
   * - 1
     - c
     - -s
   * - 2
     - -s
     - -c
   * - 3
     - -c
     - s

Over a sweep of 2^22 phases the NCO error against 2^17 sin(2 pi p / 2^32)
stays below 0.73 LSB, and reaches 1 LSB only where the clamp at 131,071
applies.

5. Mixer
~~~~~~~~

The input is left-aligned to 16 bits, x_I = ``adc_i`` x 2^(16 - INPUT_WIDTH)
and x_Q likewise, so every input width has the same full scale. The channel
multiplies x_I + j x_Q by exp(-j 2 pi p / 2^32) and rounds half up to 18 bits:

| m_I = floor((x_I cos + x_Q sin + 2^15) / 2^16)
| m_Q = floor((x_Q cos - x_I sin + 2^15) / 2^16)

The magnitude of m_I and m_Q is at most 92,682, so no saturation is needed.

6. CIC decimator
~~~~~~~~~~~~~~~~

The CIC has five stages and a differential delay of 1. Its output is exact:

| z_m = sum over i = 0 .. 5 (R - 1) of g_R[i] m_(mR + R - 1 - i)

where g_R[i] are the coefficients of (1 + x + ... + x^(R-1))^5 and samples
before n = 0 of the run count as zero, so outputs 0 to 3 of a run carry the
start-up transient of the filter. The sum of g_R is R^5,
and the magnitude of z_m is below 2^47.

7. Gain normalization
~~~~~~~~~~~~~~~~~~~~~

The gain R^5 is removed by a right shift s_R, a multiplication by an 18-bit
mantissa G_R and a final shift by 22 with rounding half up and saturation:

| y_m = clamp(floor((floor(z_m / 2^s_R) G_R + 2^21) / 2^22), -131072, 131071)

for I and Q alike. With L_R the smallest integer for which 2^L_R >= R^5, the
table entries are

| s_R = L_R - 5
| G_R = floor(2^(22 + s_R) / R^5 + 1/2)

so G_R lies in [2^17, 2^18). The first floor division truncates at most 1/16
of an output LSB. The mantissa is exact for the six powers of two and rounded
half up for the other 57 ratios. The gain error
e_R = G_R R^5 / 2^(22 + s_R) - 1 is at most 2.73e-6 in magnitude (R = 47,
-2.4e-5 dB). The saturation cannot be reached, because m never exceeds 92,682 in magnitude.

Together these bounds mean that a constant mixer output m gives y = m exactly
for every R once the CIC has filled (from output 4 on).

.. table:: Gain table: shift s, mantissa G and gain error in parts per million

   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | R  | s  | G      | ppm    | R  | s  | G      | ppm    | R  | s  | G      | ppm    |
   +====+====+========+========+====+====+========+========+====+====+========+========+
   |  2 |  0 | 131072 | +0.000 | 23 | 18 | 170829 | +2.192 | 44 | 23 | 213347 | +0.272 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   |  3 |  3 | 138084 | -0.596 | 24 | 18 | 138084 | -0.596 | 45 | 23 | 190672 | -0.723 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   |  4 |  5 | 131072 | +0.000 | 25 | 19 | 225180 | +0.083 | 46 | 23 | 170829 | +2.192 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   |  5 |  7 | 171799 | +1.794 | 26 | 19 | 185082 | +2.536 | 47 | 23 | 153412 | -2.725 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   |  6 |  8 | 138084 | -0.596 | 27 | 19 | 153254 | +1.882 | 48 | 23 | 138084 | -0.596 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   |  7 | 10 | 255546 | -1.321 | 28 | 20 | 255546 | -1.321 | 49 | 24 | 249115 | +1.101 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   |  8 | 10 | 131072 | +0.000 | 29 | 20 | 214422 | -1.119 | 50 | 24 | 225180 | +0.083 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   |  9 | 11 | 145471 | -2.039 | 30 | 20 | 180990 | +2.385 | 51 | 24 | 203952 | -2.191 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 10 | 12 | 171799 | +1.794 | 31 | 20 | 153621 | -1.752 | 52 | 24 | 185082 | +2.536 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 11 | 13 | 213347 | +0.272 | 32 | 20 | 131072 | +0.000 | 53 | 24 | 168268 | +2.487 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 12 | 13 | 138084 | -0.596 | 33 | 21 | 224761 | +1.938 | 54 | 24 | 153254 | +1.882 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 13 | 14 | 185082 | +2.536 | 34 | 21 | 193595 | -2.514 | 55 | 24 | 139819 | -0.372 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 14 | 15 | 255546 | -1.321 | 35 | 21 | 167475 | +0.909 | 56 | 25 | 255546 | -1.321 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 15 | 15 | 180990 | +2.385 | 36 | 21 | 145471 | -2.039 | 57 | 25 | 233903 | +0.631 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 16 | 15 | 131072 | +0.000 | 37 | 22 | 253695 | +1.656 | 58 | 25 | 214422 | -1.119 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 17 | 16 | 193595 | -2.514 | 38 | 22 | 222025 | +0.121 | 59 | 25 | 196856 | -2.491 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 18 | 16 | 145471 | -2.039 | 39 | 22 | 194983 | -0.060 | 60 | 25 | 180990 | +2.385 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 19 | 17 | 222025 | +0.121 | 40 | 22 | 171799 | +1.794 | 61 | 25 | 166633 | +0.903 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 20 | 17 | 171799 | +1.794 | 41 | 22 | 151845 | -0.068 | 62 | 25 | 153621 | -1.752 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 21 | 17 | 134609 | +1.706 | 42 | 22 | 134609 | +1.706 | 63 | 25 | 141810 | -0.442 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+
   | 22 | 18 | 213347 | +0.272 | 43 | 23 | 239336 | +1.155 | 64 | 25 | 131072 | +0.000 |
   +----+----+--------+--------+----+----+--------+--------+----+----+--------+--------+

8. Scaling and performance
~~~~~~~~~~~~~~~~~~~~~~~~~~

From the left-aligned input to the output the gain is 2 (+6.02 dB) at DC, and
the CIC response (sin(pi f R) / (R sin(pi f)))^5 applies at frequency f (in
cycles per input sample) after mixing. A full-scale complex input tone placed
in the passband gives an output amplitude near 65,536, and the output range of
+/-131,071 leaves room for independent full-scale I and Q inputs.

The table lists the measured spurious-free dynamic range.

.. list-table:: Measured performance
   :header-rows: 1

   * - Quantity
     - Result
     - Condition
     - Target
   * - SFDR, worst of 32 cases
     - 109.3 dBc
     - INPUT_WIDTH 14, full-scale complex tone, R from 2 to 64, 16,384-point
       FFT of I + jQ with a Kaiser window (beta 16), spurs counted beyond
       12 bins from the tone (``make test-tuner_sfdr``)
     - at least 90 dBc
   * - DC gain, every R from 2 to 64
     - exact (y = m)
     - five constant inputs up to full scale (``make test-tuner_gain``)
     - within the bound of section 7
