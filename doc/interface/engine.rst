Filter engine
-------------

svk_filter_engine filters the decimated stream of every carrier through up to
three halfband decimators, a CIC droop compensator and the matched filter, and
applies the carrier's output gain. All carriers share one engine. The result of
a carrier depends only on its own accepted input samples, its coefficient banks,
its halfband count h and its output gain, so a model needs no knowledge of the
other carriers or of the clock at which each job runs.

1. Ports
~~~~~~~~

The table lists the ports that carry data and events. ``clk`` and ``rst_n``
follow the block conventions.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``regs_config[c]``
     - in
     - Active parameters of carrier c (``halfband_count``, ``output_gain``,
       ``output_exponent``)
   * - ``regs_state[c]``, ``regs_restart[c]``
     - in
     - Run state {enable, epoch} and the one-clock restart pulse
   * - ``tuner_engine_valid[c]``, ``tuner_engine_sample[c]``
     - in
     - Input samples of carrier c at Fs/R, 18-bit I and Q, no ready
   * - ``regs_engine_coef_valid``, ``_address``, ``_data``
     - in
     - One coefficient write per clock
   * - ``regs_engine_norm_valid``, ``_carrier``
     - in
     - Norm measurement request
   * - ``engine_regs_norm_valid``, ``_carrier``, ``_error``
     - out
     - Norm measurement answer, one clock
   * - ``engine_regs_overrun[c]``
     - out
     - One-clock pulse per dropped input sample
   * - ``engine_timing_valid``, ``_ready``, ``_item``
     - out, in, out
     - Output stream of ``svk_mf_item_t``, 16-bit I and Q
   * - ``engine_regs_idle[c]``
     - out
     - No item of carrier c with a stale epoch is held

2. Configuration fields
~~~~~~~~~~~~~~~~~~~~~~~

The engine reads three fields of ``regs_config[c]``. It does not read
``cic_ratio``, because svk_regs enforces the rate rules of section 9 at start.

.. list-table:: Fields read
   :header-rows: 1

   * - Field
     - Format
     - Range
     - Meaning
   * - ``halfband_count``
     - unsigned
     - 0 to 3
     - Number h of halfband stages, each decimating by 2
   * - ``output_gain``
     - 18-bit two's complement, 16 fraction bits
     - any
     - Mantissa M of the gain from the 18-bit matched-filter output to the
       16-bit output. A negative M inverts the output
   * - ``output_exponent``
     - 3-bit unsigned
     - 0 to 7
     - Exponent E. The gain is G = M x 2^E / 2^16, and G = 1 (M = 0x10000,
       E = 0) keeps full scale

The fields are read while the carrier runs and must only change at a restart,
which is how svk_regs drives them.

3. Coefficient banks
~~~~~~~~~~~~~~~~~~~~

Every carrier has five banks. A coefficient is 18-bit two's complement with 17
fraction bits, so its value is the integer divided by 2^17 and lies in
[-1, 1). All filters are symmetric and odd in length. A bank holds one side of
the impulse response, outer tap first. A shorter filter is written with zeros
in its outer indices and stays centred. Indices past the last one of a bank,
bank values above 4 and carriers at or above NUM_CARRIERS are ignored.

.. list-table:: Banks
   :header-rows: 1

   * - Bank
     - Indices
     - Index k holds the taps at offsets
     - Centre tap
     - Longest filter
   * - BANK_HALFBAND1 to 3 (0 to 2)
     - 0 to 6
     - plus and minus (13 - 2k)
     - fixed at 1/2, not stored
     - 27 taps
   * - BANK_COMPENSATOR (3)
     - 0 to 6
     - plus and minus (6 - k), index 6 is the centre
     - index 6
     - 13 taps
   * - BANK_MATCHED (4)
     - 0 to 32
     - plus and minus (32 - k), index 32 is the centre
     - index 32
     - 65 taps

The taps of a halfband at even nonzero offsets are zero by construction and
have no storage. svk_regs refuses coefficient writes to a carrier that is
enabled or starting, so the engine never reads a bank while it is written.

4. Arithmetic
~~~~~~~~~~~~~

Samples are integers in [-2^17, 2^17 - 1] on I and Q, and both rails use the
same coefficients. Each stage keeps its own window of past inputs, which is all
zero after a restart. Let x[n] be the newest input of a stage, c_k the
coefficient integers of its bank and A its accumulator. Every accumulator is
exact, because no partial sum can overflow within the norm limits of section 6.

.. list-table:: Stage equations
   :header-rows: 1

   * - Stage
     - New inputs per output
     - Accumulator
   * - Halfband
     - 2
     - A = 2^16 x[n-13] + sum over k = 0..6 of c_k (x[n-2k] + x[n-26+2k])
   * - Compensator
     - 1
     - A = c_6 x[n-6] + sum over k = 0..5 of c_k (x[n-k] + x[n-12+k])
   * - Matched filter
     - 1
     - A = c_32 x[n-32] + sum over k = 0..31 of c_k (x[n-k] + x[n-64+k])

For a halfband, x[n] is the newer of the two new samples.

Every stage output y, including the matched filter before the gain, is
rounded half up and saturated to 18 bits:

   y = sat18(floor((A + 2^16) / 2^17))

The output gain then gives the 16-bit output on each rail:

   out = sat16(floor((y x M x 2^E + 2^17) / 2^18))

G therefore ranges up to 256 in steps of 2^(E-16), which covers the level
plan of section 13.

where sat_w clips to [-2^(w-1), 2^(w-1) - 1]. No other rounding or saturation
point exists.

5. Sample flow
~~~~~~~~~~~~~~

The stage order is HB1 to HBh, compensator, matched filter. The first accepted
sample after a restart is the older sample of the first HB1 pair, and each
halfband pairs its inputs in the same way. A carrier with h halfbands and N
accepted input samples since its restart therefore gives floor(N / 2^h)
outputs. Output m of the carrier (counted from 0) is produced by accepted input
(m + 1) x 2^h - 1. Outputs of one carrier leave in order. The interleaving of
different carriers on the output stream is not specified.

An input sample is accepted when ``tuner_engine_valid[c]`` is high, c is
enabled and ``regs_restart[c]`` is low. Samples of a disabled carrier and the
sample in the restart clock are ignored.

6. Norm limits and measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L1 norm of a bank counts every tap of the full filter, in units of 2^-17.
The table gives the measured quantity and the limit of each stage. A bank
passes when its norm is below the limit.

.. list-table:: Norm limits
   :header-rows: 1

   * - Stage
     - Norm in coefficient units
     - Limit
     - Limit as filter gain
   * - Halfband
     - 2 sum(abs(c_0..c_6)) + 2^16
     - 2^18
     - 2
   * - Compensator
     - 2 sum(abs(c_0..c_5)) + abs(c_6)
     - 2^19
     - 4
   * - Matched filter
     - 2 sum(abs(c_0..c_31)) + abs(c_32)
     - 2^19
     - 4

A request with ``regs_engine_norm_valid`` high in clock Q for carrier c
measures the banks HB1 to HBh, with h = ``halfband_count`` of c when the
measurement starts, and the compensator and matched-filter banks. Unused
halfband banks are not measured. The answer is one clock with
``engine_regs_norm_valid`` high, ``engine_regs_norm_carrier`` = c and
``engine_regs_norm_error`` high if any measured bank reaches its limit.

A measurement needs h + 1 job slots on the carrier's prefilter lane and one
slot on the matched-filter lane. Its jobs take slots that no carrier job
claims. Once a measurement has waited 1,024 clocks for its jobs, each remaining
job takes the next slot of its lane ahead of the carrier jobs, so the slots
taken from running carriers are at most h + 1 per lane and measurement, and
the carriers see the same outputs a few clocks later.

The answer comes in clock Q + 13 at the earliest and in clock Q + 1,037 at the
latest when no other measurement is pending. Requests are held as one pending
bit per carrier, and a repeated request for a pending carrier is merged with
it. Pending measurements run one at a time in ascending carrier order. Each
starts in the clock of the previous answer and answers 12 to 1,036 clocks
later.

7. Input FIFOs and overrun
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each carrier has an input FIFO of eight entries. With h = 0 an entry is one
sample. With h of 1 or more an entry is an HB1 pair, and the first sample of a
pair waits in a holding register outside the FIFO. An accepted sample that
completes an entry while the FIFO is full is dropped, the holding register keeps
its sample, and ``engine_regs_overrun[c]`` is high in the next clock. After an
overrun the carrier's output no longer follows section 5 until its next
restart.

8. Output stream
~~~~~~~~~~~~~~~~

``engine_timing_item`` carries the tag {carrier, epoch} of the input samples
and the 16-bit I and Q outputs. At most one item is transferred per clock.
``engine_timing_valid`` does not depend on ``engine_timing_ready``, and an
offered item stays unchanged until it is accepted. An item whose carrier has
been disabled or restarted since it entered the engine is dropped instead of
being offered. The check uses the run state of the previous clock, so an item
can be offered for the first time in the clock of its carrier's restart. Such
an item, and any item that was already offered when its carrier restarted, is
still delivered, and svk_timing discards it by its epoch.

While ``engine_timing_ready`` is low, the engine holds up to 16 outputs and
then stops starting matched-filter jobs, and the input FIFOs absorb the rest.
A long stall overflows them as section 7 describes.

9. Rate rules
~~~~~~~~~~~~~

Carriers with even numbers share prefilter lane 0 and odd carriers share lane
1. Each lane starts one job per clock, and every accepted input sample costs
exactly one prefilter job. The matched-filter lane starts one job per clock.
svk_regs starts a carrier only if the rules below hold, and within them no
input FIFO overflows while ``engine_timing_ready`` stays high.

.. list-table:: Rate rules
   :header-rows: 1

   * - Rule
     - Bound
   * - Each prefilter lane
     - sum of Fs/R over its running carriers at most Fs
   * - Matched-filter lane
     - sum of Fs/D over all running carriers at most Fs, with D = R x 2^h
   * - Each carrier
     - D at least 3

10. Restart and idle
~~~~~~~~~~~~~~~~~~~~

In the clock of ``regs_restart[c]`` the engine drops the FIFO contents, the
holding register and the intermediate samples of carrier c and marks its
windows as zero. Jobs of c already started finish without updating any window
and their results are dropped. ``engine_regs_idle[c]`` is low from the clock
after a restart for as long as any of those items, or any output of c with the
old epoch, is held. It is high at all other times, including after reset.

11. Reset
~~~~~~~~~

While ``rst_n`` is low the engine drops every stored and in-flight item, every
pending norm measurement and every window, and ``engine_timing_valid``,
``engine_regs_norm_valid`` and ``engine_regs_overrun`` are low. The
coefficient banks are not cleared and hold undefined values after reset, so
they must be written before the next start. Every port accepts its first
transfer in the first clock after reset ends.

12. Concurrent requests
~~~~~~~~~~~~~~~~~~~~~~~

The table gives the outcome where two requests meet on one resource.

.. list-table:: Concurrent requests
   :header-rows: 1

   * - Requests
     - Outcome
   * - Norm job and carrier job on one lane in one clock
     - Carrier job first, until the measurement has waited 1,024 clocks
   * - Outputs of both prefilter lanes waiting for the matched filter
     - Alternate between the lanes
   * - Several carriers ready on one prefilter lane
     - Round robin over the carriers of the lane
   * - Restart of c and an item of c finishing in the same clock
     - The item is dropped
   * - Coefficient write and a read of the same bank
     - Cannot occur, svk_regs refuses the write

13. Output gain range
~~~~~~~~~~~~~~~~~~~~~

The output gain sets the level of the 16-bit output, which svk_timing and
svk_carrier expect near 4,096 RMS per rail. The tuner gain is 2 for every R
(tuner chapter, section 7), the halfbands have unit gain at DC and the
compensator and matched filter are limited by their norms, so the gain that a
carrier needs grows as its share of the input power falls. The table gives the
gain that the reference model's level plan chose for a QPSK carrier (roll-off
0.35) in an input stream at 0.2 of full scale RMS, over three or four allowed
decimations per symbol rate. In the loaded case the rest of the band carries
other signals 12 dB above the noise density.

.. list-table:: Output gain needed for 4,096 RMS
   :header-rows: 1

   * - Symbol rate
     - Es/N0 12 dB, alone
     - Es/N0 0 dB, alone
     - Es/N0 0 dB, loaded band
   * - 40 Msym/s
     - 1.8 to 2.3
     - 3.1 to 4.2
     - 3.9 to 5.1
   * - 8 Msym/s
     - 2.7 to 3.1
     - 6.6 to 7.6
     - 8.9 to 10.4
   * - 1 Msym/s
     - 6.4 to 7.5
     - 18 to 21
     - 25 to 29
   * - 0.25 Msym/s
     - 12.7 to 13.9
     - 36 to 39
     - 49 to 54

The largest gain, 54, is below the upper end of 256 by 14 dB.
