Viterbi decoder
---------------

svk_viterbi decodes the K = 7, 171/133 convolutional code of every carrier
from the soft code bits that the resolver sends. It inserts erasures for the
punctured bits, runs a 64-state add-compare-select array at one trellis step
per clock, and releases decoded bits by traceback in blocks. The array is
shared by all carriers. For each carrier the decoded bits are exactly those of
one continuous decode of that carrier's steps with the arithmetic below,
whatever the other carriers do.

1. Configuration
~~~~~~~~~~~~~~~~

The unit reads code_rate (0 to 4, rates 1/2 to 7/8) from the carrier's active
parameter set. The soft width is the build parameter SOFT_WIDTH (S below).

2. Trellis steps
~~~~~~~~~~~~~~~~

Each code bit item carries a soft value and its position in the serial
puncturing order of the rate. The decoder forms trellis steps from positions
alone, as the table shows. A step holds an X and a Y value, each either
present or erased.

.. list-table:: Steps formed per position
   :header-rows: 1

   * - Rate
     - Position 0
     - Position 1
     - Positions 2 and up
   * - 1/2
     - X1 held
     - step X1 Y1
     - dropped
   * - 2/3
     - X1 held
     - step X1 Y1
     - 2: step Y2
   * - 3/4
     - X1 held
     - step X1 Y1
     - 2: step Y2, 3: step X3
   * - 5/6
     - X1 held
     - step X1 Y1
     - 2: Y2, 3: X3, 4: Y4, 5: X5, one step each
   * - 7/8
     - X1 held
     - step X1 Y1
     - 2: Y2, 3: Y3, 4: Y4, 5: X5, 6: Y6, 7: X7, one step each

The held X1 pairs only with the next code bit of the carrier, and only if that
bit has position 1. A position-1 bit with no held X1 forms a step with X
erased, and a held X1 followed by any other position is discarded. Positions
at or past the period length are dropped. The resolution_change of a step is
the OR of the resolution_change bits of its code bits. A held X1 that is
discarded passes its bit on to the next code bit of the carrier, which forms a
step or is held in turn. The bit is therefore lost only with a restart or with
a code bit dropped for its position.

Steps are numbered per carrier from k = 0 at the carrier's restart.

3. Metrics
~~~~~~~~~~

The state after step k is s_k = (u_k, u_k-1, ..., u_k-5) with u_k the most
significant bit. The branch into state s from the predecessor
((2s) mod 64) + b, b in {0, 1}, carries the encoder outputs
x = parity({s, b} AND 171 octal) and y = parity({s, b} AND 133 octal), where
{s, b} is the 7-bit register with the current input bit as its most
significant bit.

A soft value v of S bits gives m = v + 2^(S-1), from 0 to 2^S - 1. The cost of
a present bit is m for code bit 1 and 2^S - 1 - m for code bit 0. An erased
bit costs 0. The branch metric is the sum of the X and Y costs, at most
2 x (2^S - 1). Path metrics are W-bit unsigned values taken modulo 2^W, with
W = 9 for S of 3 and 4 and W = 10 for S = 5. The update for every state is

  c_b = (PM_k-1[((2s) mod 64) + b] + BM_b) mod 2^W, for b = 0, 1
  PM_k[s] = c_1 if (c_1 - c_0) mod 2^W >= 2^(W-1), otherwise c_0

so the predecessor with b = 1 survives only when its candidate is strictly
smaller, and the decision bit of state s at step k is that b. Any state is
reachable from any other in 6 steps, so the metric spread stays below
6 x 2 x (2^S - 1), and with one branch metric added it stays below 2^(W-1)
(210 of 256 for S = 4, 434 of 512 for S = 5). The modular comparison is then
exact. The path metrics are all zero before step 0.

4. Traceback and release
~~~~~~~~~~~~~~~~~~~~~~~~

The decoder works on blocks of 128 steps per carrier. When the block that ends
with step t - 1 (t a multiple of 128) is done, the best state is the state with
the lowest path metric after step t - 1, ties going to the lower state (the
comparison is the modular one above). From it the traceback walks back through
the decisions, s_k-1 = ((2 s_k) mod 64) + d_k(s_k), and the decoded bit of step
k is the most significant bit of s_k. The table gives what each traceback
releases.

.. list-table:: Traceback per block end t
   :header-rows: 1

   * - Block end t
     - Steps traced
     - Steps released
   * - 128
     - none
     - none
   * - 256
     - 255 down to 0
     - 0 to 159
   * - 384 and up
     - t - 1 down to t - 224
     - t - 224 to t - 97

Every released bit is at least 96 steps older than the start of its
traceback, and the decoder never reads decisions of steps that its carrier has
not written since the restart. A step k is therefore released when the block
ending at t = max(256, 128 x ceil((k + 97) / 128)) is done. Steps of an
incomplete block wait for the rest of the block, and the decoder has no flush.

Decoded bits leave on viterbi_framer as svk_bit_item_t in step order per
carrier, with the tag of the carrier's epoch, data = the decoded bit and
resolution_change = that of the same step. Releases of different carriers
follow the order in which their blocks complete and never interleave within a
release. The order between carriers is otherwise free.

5. Flow control and capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every carrier has an input buffer of 1,024 steps. resolver_viterbi_ready is
low only when the item's carrier is current and its buffer holds 1,024 steps.
Items of a stale epoch, of a disabled carrier or of a carrier in the clock of
its restart are accepted and dropped. viterbi_framer may stall for any time.
The decoder then stops releasing, the input buffers fill and ready falls per
carrier. No other carrier loses data.

The table gives the rate figures of the default build. The traceback reads
two steps per clock, so the traceback of one block is shorter than the next
block in the array, and the array sets the rate with several carriers active.

.. list-table:: Unit rate figures
   :header-rows: 1

   * - Figure
     - Value
   * - Array occupancy per block, issue to best state
     - 135 clocks
   * - Block period, without and with a traceback job handed over
     - 135 and 136 clocks
   * - Traceback, later blocks (112 two-step reads)
     - 115 clocks
   * - Traceback, first of a carrier (128 two-step reads)
     - 131 clocks
   * - Sustained rate, several carriers
     - 128 / 136 = 0.941 steps per clock
   * - One carrier alone, block and own traceback
     - 128 / 250 = 0.51 steps per clock
   * - Input-buffer bound, 0.315 steps per clock
     - 854 of 1,024 steps

The sustained rate meets 1.25 times the 0.63 steps per clock of 80 Msym/s of
8PSK at rate 7/8, which is 0.79. A carrier waits while its own traceback
runs. The fastest carrier, 40 Msym/s of 8PSK at rate 7/8, needs 0.315 steps
per clock, below the 0.51 of a carrier alone.

Blocks go to carriers that hold at least 128 steps in round-robin order. A
carrier that reaches 128 steps is served after at most the block in progress,
15 blocks of other carriers and its own traceback, 16 x 136 + 131 = 2,307
clocks. At 0.315 steps per clock it gains at most 727 steps meanwhile, so it
holds at most 127 + 727 = 854 steps, within the 1,024 of its buffer.

The ``viterbi_decode`` test checks the block periods, traceback lengths and
one-carrier period of the table, and the peak level against the bound. Its
16-carrier capacity run offers one code bit per clock, 0.875 steps per clock
at rate 7/8, so it measures 0.878 steps per clock, limited by the input and
not by the array.

6. Restart and idle
~~~~~~~~~~~~~~~~~~~

A restart of carrier c empties c's input buffer and held X1, marks its path
metrics as zero and its written-step count as zero, and starts a new ring. A
block or traceback of c that is in progress runs to its end, but it writes
nothing back and its decoded bits are dropped.

The rule does not rely on the epoch tag, which wraps after four restarts. A
restart of c cancels every block, waiting or running traceback and filled
release bank of c that exists in its clock, and a block of c that issues in
that clock. A cancelled block writes neither its path metrics nor the valid
flag, written-step count or ring base of c and creates no traceback job, and a
cancelled job or bank releases no bit. The next block of c therefore starts
from zero path metrics and decodes as after reset, however many restarts of c
fell within one block. Bits of c that already sit in the two-entry output
queue leave with their old epoch. viterbi_regs_idle[c] is driven from a flop
and reports the clock before. It is low in the clock after any clock in which
a step, block, traceback or decoded bit of c with an old epoch is held, or
such a code bit is presented on resolver_viterbi_item. From the clock after
the one with regs_restart[c] on, a high viterbi_regs_idle[c] therefore means
that the unit holds nothing of an earlier epoch of c in that same clock.
