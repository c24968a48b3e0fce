Tuner microarchitecture
-----------------------

The tuner is one shared input register and delay line followed by NUM_CARRIERS
identical channels. A channel never stalls. Every pipeline register carries a
valid bit, and a carrier's restart, disable or the first clock after reset
clears its valid bits and its filter state in a single clock. Each channel
takes one sample per clock, so every carrier can run at R = 2 with
``adc_valid`` high in every clock.

1. Modules
~~~~~~~~~~

The table lists the modules of rtl/tuner.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``svk_tuner``
     - Start flop, per-carrier clear, input register and the shared delay line
       that aligns input data with the NCO output
   * - ``svk_tuner_channel``
     - Acceptance flop, NCO, mixer, CIC
   * - ``svk_tuner_nco``
     - Phase accumulator, table, Taylor correction, quadrant unfolding
   * - ``svk_tuner_cic``
     - Integrators, decimation counter, shared comb section, normalization
   * - ``svk_tuner_tables_pkg``
     - Sine/cosine and gain tables, written by ``svk_tuner_tables.py``

2. Pipeline
~~~~~~~~~~~

A sample accepted in clock t passes the stages below. The clear of a carrier
(``regs_restart``, enable low or the first clock after reset) zeroes the
valid bits of every stage of that channel, the phase accumulator, the
integrators, the comb delays and the decimation counter at the end of the
clock. ``tuner_engine_valid`` is not gated with the clear, so a sample leaving
in a restart or disabled clock is still presented. The engine input drops
every sample of such a clock, so no sample of an ended run is seen by the
engine under the new epoch, and no path runs from ``regs_restart`` to the
tuner output.

.. list-table:: Channel pipeline
   :header-rows: 1

   * - Clock
     - Stage
     - Work
   * - t
     - input
     - Shared input register, channel acceptance flop
   * - t + 1
     - s1
     - Phase accumulator (32-bit add, advances on accepted samples only)
   * - t + 2
     - s2
     - 64-entry table, offset times 51,472 (constant, five partial products)
   * - t + 3
     - s3
     - First-order products 15 x 17 for sine and cosine, offset square 12 x 12
   * - t + 4
     - s4
     - First-order rounding, second-order products 9 x 10
   * - t + 5
     - s5
     - Taylor sum, 23 bits
   * - t + 6
     - s6
     - Rounding to 18 bits, clamp, quadrant swap and negation
   * - t + 7
     - s7
     - Mixer pre-adds (x_I + x_Q, cos + sin, cos - sin) and three products,
       15 x 18 and two 14 x 19
   * - t + 8
     - s8
     - Mixer sums with rounding
   * - t + 9 to t + 13
     - integrators
     - Five 48-bit integrators per rail. Integrator k updates one clock after
       integrator k - 1 with that stage's valid, and the decimation counter
       runs with the last one
   * - t + 14 to t + 18
     - combs
     - Five 48-bit combs, I in the first clock and Q in the next
   * - t + 19
     - n1
     - Barrel shift by s_R to 24 bits
   * - t + 20
     - n2
     - Mantissa multiply 24 x 18
   * - t + 21, t + 22
     - n3
     - Rounding and saturation, I held, sample completed with Q
   * - t + 23
     - output
     - ``tuner_engine_valid`` and ``tuner_engine_sample``

3. Shared comb section
~~~~~~~~~~~~~~~~~~~~~~

The combs run at Fs / R, and R is at least 2, so two decimation dumps are
always at least two clocks apart. The I rail enters the combs in the clock
after its dump and the Q rail, held in a 48-bit register, in the clock after
that. Each comb stage keeps separate delay registers for I and Q and selects
them with a rail bit that travels with the data. One set of five subtractors,
one barrel shifter and one mantissa multiplier per channel therefore serve
both rails, and the output register collects I before Q completes the sample.
The bound checker asserts that outputs are never adjacent, which is what this
sharing relies on.

4. Arithmetic cost
~~~~~~~~~~~~~~~~~~

The table counts the multipliers of one channel at the default input width of
14 bits. The build with 16 carriers has 16 times as many. The mixer multiplies
the input before its left alignment to 16 bits and rounds at bit INPUT_WIDTH
instead of bit 16. The products then carry no constant zero bits, and the
rounded sums are those of the aligned input.

.. list-table:: Multipliers per channel
   :header-rows: 1

   * - Use
     - Count
     - Size
   * - Mixer
     - 3
     - 15 x 18, 14 x 19
   * - Gain mantissa
     - 1
     - 24 x 18
   * - Taylor first order
     - 2
     - 15 x 17
   * - Offset square
     - 1
     - 12 x 12
   * - Taylor second order
     - 2
     - 9 x 10
   * - Radian conversion
     - 1
     - 16 x constant, shift and add

The 48-bit integrators (ten adders) and combs (five subtractors) hold about
960 bits of filter state per channel. The integrator width is the mixer width
plus 5 x log2(64) = 30 bits. The comb section is not pruned, so every ratio
uses the same datapath and the result is exact modulo 2^48, which the final
value never exceeds.

5. Timing
~~~~~~~~~

Every stage holds at most one carry chain of 48 bits or one multiplier,
except the mixer stage, where a 19-bit pre-add comes ahead of the multiplier.
The mixer forms cos (x_I + x_Q) once and subtracts x_Q (cos - sin) for I and
x_I (cos + sin) for Q. Every product is exact, so the rounded sums are those
of the four-product form of the interface chapter. The
table and gain look-ups read flops (the phase register and a gain entry
register refreshed every clock), and the gain entry may be one clock stale
only while the pipeline is empty after a restart. ``regs_restart`` and
``regs_state.enable`` reach the output valid through one AND gate and fan out
to the clears of their channel only.

6. Verification
~~~~~~~~~~~~~~~

The bound checker asserts that a stopped or restarting carrier has no output,
that outputs are never adjacent, that exactly R accepted samples stand behind
every output and that an undisturbed run emits every output it owes. The
reference model in dv/tuner evaluates the CIC as one FIR sum per output, so it
shares no structure with the integrators and combs. The table lists the
tests, all started from random flop state.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Content
   * - ``tuner_exact``
     - 16 carriers with R from 2 to 64 and assorted NCO words, bursty
       ``adc_valid``, random input with stretches at the rails, restarts with
       new parameters (back to back, on the edges of the output window),
       disable with and without restart, reset in mid-traffic. Every output
       and its clock compared with the model
   * - ``tuner_restart``
     - Two runs that differ only in restarts and a disable of one carrier. The
       other carriers' outputs must be identical, and both runs match the model
   * - ``tuner_gain``
     - Every R from 2 to 64 with five constant inputs up to full scale,
       compared with the model and with the bound of the interface section
   * - ``tuner_sfdr``
     - 32 tone, NCO and R cases, SFDR of at least 90 dBc from a 16,384-point
       FFT (Kaiser window, beta 16) of each carrier's output
   * - ``tuner_corners``
     - ``tuner_exact`` in a build with one carrier and 16-bit input
