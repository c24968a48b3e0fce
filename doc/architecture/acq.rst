Acquisition engine
------------------

svk_acq holds one job at a time and processes it in three parts: the job
control in ``svk_acq``, the collection of symbols into the frame buffer in
``svk_acq_collect``, and the per-frame pass in ``svk_acq_pass``, which reads
the frame, forms both nonlinearities, runs the transform and updates the
accumulator and the fold correlation. Frames arrive no faster than one per
8,533 clocks at the highest symbol rate, while a pass takes 2,084 clocks
(2,087 for 8PSK), so the pass runs at one point per clock and then idles. Its
whole data path advances only while a pass runs.

1. Job control
~~~~~~~~~~~~~~

The request OR, the pending and preloading vectors, the round-robin grant and
the job registers (tag, P, K) sit in ``svk_acq``. A request is taken into the
pending vector only when its carrier has no bit set in the pending vector, the
job tag or the preloading vector. A burst carrier is left out of the enable
vector, so neither its restarts nor any request give it a pending bit, and a
bit left from before its START is cleared with the new active set. The
result of a job sets the carrier's preloading bit, and
``carrier_acq_preloaded`` clears it. The grant is a pair of priority
encoders, one over the pending carriers above the last one served and one
over all of them. The abort compares the run state of the carrier in service
with the job tag in the same clock and resets the control state of the
collection and the pass.
Data-path registers keep their contents, and the next job overwrites them
before it reads them.

``acq_regs_idle[c]`` is registered, so it is low in the clock after an abort
of a job of carrier c and not in the abort clock itself. The registers ignore
it in the restart clock and the one after (interface specification, register
chapter, section 10), and the flop keeps ``regs_state`` off a path to an
output.

2. Collection
~~~~~~~~~~~~~

The item filter registers a match of the tag against the job, and the
collection state machine (settle, prime, symbols, done) acts one clock later.
Each used item writes one frame word {on-time of the previous item, mid of
this item} at the symbol count, and adds the four rail magnitudes to the
frame magnitude sum. The leading-zero count of the mean magnitude gives the
block shift L when the frame completes.

A second pipeline of four clocks (squares, level, square of the level, sum)
adds up the fourth moment Q of the on-time symbols for the eighth-power shift
of 8PSK. It runs for every modulation. The total of a frame is latched in the
fourth clock after the frame ends, which is pass count 2.

3. Pass schedule
~~~~~~~~~~~~~~~~

A pass starts in the clock after the last frame write and is counted by
``pass_count_q``. Every stage is keyed to a fixed count, as the table below
gives for point 0 (point n follows n clocks later). From the transform on,
stages are keyed to ``transform_count_q`` instead, which equals the pass count
for BPSK, QPSK and OQPSK and trails it by three clocks for 8PSK, the latency of
the eighth-power stage. The counts in the table from 1,055 on are transform
counts.

.. list-table:: Pass schedule
   :header-rows: 1

   * - Count
     - Stage
   * - 0
     - Frame buffer read
   * - 2
     - Normalized rails (shift by L, saturation)
   * - 2 and 3
     - Eighth-power shift L8 from Q and L, then the power exponent (8PSK)
   * - 6
     - Nonlinearities of s and m (four stages: products, y, products, z)
   * - 9
     - Eighth power of s for 8PSK (three stages: scaled rails, products, z8)
   * - 8 to 1,031
     - Correlation terms summed into the frame correlation
   * - 1,032 and 1,033
     - Frame correlation aligned and added to the job correlation
   * - 1,055
     - Transform output, position 0 (1,049 clocks of transform latency)
   * - 1,056
     - Squares of the rails, accumulator read issued
   * - 1,057 and 1,058
     - Power, then both operands aligned
   * - 1,059
     - Accumulator write and streaming maximum
   * - 2,083
     - Peak and correlation sign to the job control (last frame only)

The transform input is forced to zero outside its 1,024 points, and the pass
runs on until the last point has left the transform.

4. Transform
~~~~~~~~~~~~

The transform is the radix-2^2 single-path delay-feedback pipeline: ten
butterflies with feedback delays 512, 256, ..., 1 and four twiddle
rotations. A butterfly reads its delay line, adds or passes, and writes the
line in the same clock, so the loop delay is exact. Its output is registered.
The -j of every second butterfly is folded into the adders by swapping the
rails of the input. A rotation takes four clocks: angle, table, four
products, sums. The angle is computed from the stage position, and a
257-entry quarter-wave table serves all four rotations. The positions of all
elements are constant offsets of the pass count, so no control travels with
the data.

Rails are 18 bits throughout. Each butterfly halves its result, so no stage
can overflow, and the block shift of the input sets the level of the frame.

5. Memories
~~~~~~~~~~~

All memories use the wrappers, as the table below lists for the default
build. Delay lines of 32 words and more use RAM, and shorter ones are shift
registers. The 32- and 64-word lines set FORCE_MACROS, so they are placed on
register-file macros in synthesis (memories chapter, section 6).

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Organization
     - Kind
   * - Frame buffer
     - 1,024 x 64 (on-time and mid symbols)
     - svk_ram_1r1w
   * - Accumulator
     - 1,024 x 36
     - svk_ram_1r1w
   * - Delay lines 512, 256, 128, 64, 32
     - 992 x 36 in five RAMs
     - svk_ram_1r1w
   * - Delay lines 16 to 1
     - 31 x 36
     - flops

The frame buffer is twice the width of an on-time frame because the fold
correlation needs the mid symbols under the same block shift.

6. Hazards
~~~~~~~~~~

The frame buffer has no second bank. The pass reads word n in clock n of the
pass, while the next frame of the job writes word n no earlier than n items
after the frame completed, so the reader always stays ahead. A delay line in
RAM reads the word one ahead of its write pointer, so a read never meets the
write of the same clock. The accumulator is read and written once per word
and pass, at addresses three clocks apart, and two passes are thousands of
clocks apart, so no forwarding is needed. The first frame of a job does not
read the accumulator, and nothing depends on RAM contents after reset.
