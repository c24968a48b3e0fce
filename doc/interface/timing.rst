Timing recovery
---------------

svk_timing recovers the symbol timing of every carrier from its matched-filter
samples. A fractional-interval controller decides, sample by sample, where the
interpolants fall, and a cubic Farrow interpolator computes them. Exactly two
interpolants are produced per symbol, a mid interpolant and an on-time
interpolant half a symbol later, and one item carrying both leaves for carrier
recovery per symbol. The rails are never realigned: the Q rail of an OQPSK
carrier is delivered at the same instants as the I rail, and carrier recovery
pairs the rails after derotation. The acquisition engine snoops the same
stream, so it also sees unstaggered interpolants. A proportional-integral loop adjusts the
controller step from a Gardner timing error. For BPSK and QPSK the unit forms
the error itself from its own interpolants. For OQPSK it uses the error that
carrier recovery returns.

Each carrier has its own context, and items of different carriers may arrive
in any interleaving. The results of a carrier depend only on its own accepted
samples and, for OQPSK, on the errors and lock state returned for its own
symbols.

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
   * - ``engine_timing_valid``, ``_ready``, ``_item``
     - in, out, in
     - Matched-filter samples (tag, 16-bit I and Q), at most one per clock
   * - ``carrier_timing_lock[c]``
     - in
     - Carrier lock of carrier c, used for OQPSK carriers only
   * - ``carrier_timing_error_valid``, ``_item``
     - in
     - OQPSK timing error of one symbol (tag, 16-bit error), no ready
   * - ``timing_carrier_valid``, ``_ready``, ``_item``
     - out, in, out
     - One item per symbol: tag, mid interpolant, on-time interpolant
   * - ``timing_regs_idle[c]``
     - out
     - No item of carrier c with a stale epoch was held or accepted in the previous clock

2. Configuration
~~~~~~~~~~~~~~~~

The unit reads the fields below from ``regs_config[c]`` while carrier c runs.
They must only change at a restart of the carrier.

.. list-table:: Fields read
   :header-rows: 1

   * - Field
     - Format
     - Range
     - Meaning
   * - ``timing_step``
     - unsigned U1.23
     - 0x400000 to 0x800000
     - Nominal step W_n = 2 / s, where s is the number of matched-filter samples per symbol (s = 2 to 4)
   * - ``timing_step_recip``
     - unsigned U2.16
     - 0x10000 to 0x20000
     - 1 / W_n, written by software, used for the fractional interval
   * - ``timing_kp``
     - unsigned U0.16
     - 0 to 65,535
     - Proportional gain K_p = timing_kp / 2^16 (step change per unit error)
   * - ``timing_ki``
     - unsigned, 16 bits
     - 0 to 65,535
     - Integral gain K_i = timing_ki / 2^20 (step change per unit error and symbol)
   * - ``modulation``
     - enum
     - BPSK, QPSK, OQPSK
     - OQPSK selects the error returned by carrier recovery

3. Controller and interpolator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller of a carrier holds eta (U1.23, always below 1.0) and the
current step W (U1.23). Samples of the carrier are numbered m = 0, 1, 2, ...
from its start. For sample x(m) the window is x(m-3), x(m-2), x(m-1), x(m),
and interpolants fall between x(m-2) and x(m-1). Samples before the first one
of the carrier count as zero.

With d = eta - W, sample m produces no interpolant when d >= 0, one interpolant
when -1 <= d < 0, and two when d < -1. The new eta is d plus the number of
interpolants. The fractional intervals are computed with the programmed
reciprocal, never with W itself:

* first interpolant: mu = min(floor(eta x timing_step_recip / 2^23), 0xFFFF)
* second interpolant: mu = min(floor((eta + 2^23) x timing_step_recip / 2^23), 0xFFFF)

where eta and timing_step_recip are the raw register values and mu is U0.16.
Interpolants alternate between mid and on-time, and the first interpolant
after a start is a mid interpolant. An item is emitted at every on-time
interpolant, with the on-time value and the last mid value (zero if none has
been produced yet).

The interpolant is the cubic Lagrange polynomial through the window, evaluated
in Farrow form with coefficients scaled by six. With x(-1) = x(m-3),
x0 = x(m-2), x1 = x(m-1), x2 = x(m), all integers in units of 2^-15:

.. list-table:: Interpolator arithmetic, per rail
   :header-rows: 1

   * - Step
     - Value
   * - a3
     - (x2 - x(-1)) + 3 (x0 - x1)
   * - b2
     - 3 (x1 + x(-1) - 2 x0)
   * - a1
     - 6 x1 - 3 x0 - 2 x(-1) - x2
   * - t1
     - b2 + floor(mu a3 / 2^16)
   * - t2
     - a1 + floor(mu t1 / 2^16)
   * - u
     - floor(mu t2 / 2^16)
   * - y
     - x0 + floor((43,691 u + 2^17) / 2^18), saturated to 16 bits

The constant 43,691 is round(2^18 / 6). Both rails use the same mu.

4. Timing error and loop filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For BPSK and QPSK carriers the error of symbol n is the Gardner detector on the
undrotated interpolants, which is independent of the carrier phase:

  e(n) = sat16(floor((M_I (P_I - O_I) + M_Q (P_Q - O_Q)) / 2^15))

where O is the on-time interpolant of symbol n, M its mid interpolant and P the
on-time interpolant of symbol n - 1 (zero for the first symbol).

For OQPSK carriers the error is the one that carrier recovery returns for the
symbol (see the carrier recovery section), and the loop is closed only while
``carrier_timing_lock[c]`` is high in the clock in which the error arrives,
which is the lock state after carrier recovery has processed that symbol.

The loop filter holds an integrator I (signed, 32 bits, saturating) per
carrier. For each symbol error e, in symbol order:

* closed loop: I = sat32(I + timing_ki x e), then
  W = clamp(W_n - floor(timing_kp x e / 2^8) - floor(I / 2^12), 1, 2^24 - 1)
* open loop (OQPSK without ``carrier_timing_lock[c]``): I is held, and
  W = clamp(W_n - floor(I / 2^12), 1, 2^24 - 1)

I is cleared only at a restart. Before the first carrier lock it is zero, so
an OQPSK carrier then runs at W = W_n. A carrier that loses lock keeps the
symbol rate that it tracked, and its sampling point does not move while the
carrier loop alone settles. This matters at a 90 degree phase step of an
OQPSK carrier, which a closed timing loop would meet by moving half a symbol
and so by gaining or losing a code bit. Carrier recovery also returns a zero
error while it is locked and its quarter-turn score is above its hold level
(carrier recovery section), so the step is held in the same way while the
carrier stays locked.

W is in units of 2^-23, so the step changes by K_p e + K_i sum(e), with e
taken as e / 2^15. The new W takes effect from sample k + 7 of the carrier,
where k is the sample that produced the on-time interpolant of the symbol. The
loop delay is therefore seven of the carrier's own samples in every mode, and
it does not depend on the clock spacing of the samples. Until the first
result takes effect W equals W_n.

5. Flow control, start and restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both streams are valid/ready. A sample whose result is not ready (the step
that must apply to it is still being computed, or an OQPSK error has not yet
returned) is held with ``engine_timing_ready`` low. The unit also holds
samples while its output queue cannot take every item already under way.
Samples of one carrier spaced three or more clocks apart are never held for a
BPSK or QPSK carrier when the output is ready. Holding a sample holds the
whole input stream, since it is shared by all carriers. The unit takes samples
into a two-entry input buffer, so ``engine_timing_ready`` comes from a flop
and never depends on the offered sample. A held sample waits in the buffer,
and the ready falls once a second sample has been taken behind it.

A sample whose tag epoch differs from ``regs_state[c].epoch``, or whose carrier
is disabled, is accepted and discarded. In the clock of ``regs_restart[c]``
the carrier's controller, integrator, history and pending step changes are
cleared and W returns to the new ``timing_step``. Items of the old epoch that
are already in the output queue are still delivered with their old tag, and
``timing_regs_idle[c]`` stays low until they have left. An OQPSK error whose
tag is stale, or that arrives for a carrier that is not OQPSK, is ignored.
