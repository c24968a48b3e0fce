Carrier recovery microarchitecture
----------------------------------

svk_carrier is an in-order pipeline shared by all carriers, seven stages for
the loops and two more for the soft item. One symbol of a carrier is in flight
in the loops at a time. Its context is read at issue and written back seven
clocks later, and the next symbol of the carrier may issue in the clock of
that write, so the loop delay is one symbol with no forwarding path other than
the RAM bypass. The soft item enters the output queue two clocks after the
write-back and does not feed the loops. At the per-carrier limit of one
symbol per 8.33 clocks (one sample per three clocks, at least two samples per
symbol) a carrier's symbols leave timing recovery six or nine clocks apart. A
symbol that follows its predecessor by six clocks waits one clock in the input
queue, where symbols of other carriers pass it, and the next one, nine clocks
later, catches up. The seventh stage
holds the 8PSK weights, which cannot share a clock with the rounding and the
magnitude comparison before them.

The unit is split into modules at the pipeline's natural boundaries. The table
lists them.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - svk_carrier
     - Issue, preloads, AGC and derotation datapath, loop update
   * - svk_carrier_decision
     - Decision point, Costas error, AGC amplitude, lock metrics and MER terms of every modulation
   * - svk_carrier_queue
     - Input queue with a registered ready and issue out of order by carrier
   * - svk_context_store (shared)
     - Front and back contexts, one instance each
   * - svk_carrier_estimator
     - Lock state machine, lock detector, lock timer, MER and noise windows, status outputs
   * - svk_carrier_burst
     - Burst positions, drops at issue, front and back context preloads, tail mismatch count, confirmation, abandon and burst lock
   * - svk_carrier_turn
     - Quarter-turn score of a locked OQPSK carrier
   * - svk_carrier_parity
     - Preload parity of every carrier and symbol in flight
   * - svk_carrier_rotator, svk_carrier_sine
     - Derotation by the table sine and cosine
   * - svk_carrier_soft, svk_carrier_reciprocal
     - 8PSK soft triples, the six scale multipliers, soft quantizer and the noise-driven scale
   * - svk_carrier_output
     - Output queue and its issue credit, per-carrier queue counts, idle
   * - svk_carrier_pkg
     - Context types and shared arithmetic

1. Pipeline
~~~~~~~~~~~

Symbols enter through svk_carrier_queue, NUM_CARRIERS + 2 entries in flops
whose ``timing_carrier_ready`` is a flop set while an entry will be free. A
symbol is written into the lowest free entry. Two matrices of entry pairs are
written with it, one that marks every entry present as older and one that
marks the present entries of its own carrier, which it must wait for. Each
clock the queue offers to C0 the oldest entry whose carrier is free and that
has no older entry of its carrier. A carrier is free when it has no symbol in
C1 to C6, so a symbol can issue in the clock in which its predecessor is at
C7. An entry whose epoch has become stale leaves in the clock in which it is
seen. The epoch compare is kept off the selection, which works on flops
alone, so an offered stale entry is discarded at C0 instead. No RAM is
searched, and the offered entry is an AND-OR selection of the flops. A pending preload of the
carrier and its frequency are taken into the queue with the first current
symbol accepted after the preload, and the carrier's pending bit is cleared at
that acceptance. A preload therefore goes to the same symbol as
when it was captured at issue. While a symbol waits at a full input, the
preload fields offered beside it follow the carrier's pending preload until
the symbol is accepted. The unit test ``carrier_held_preload`` drives preloads
in that window on four carriers of every modulation, with the output held
while items of a filler carrier fill the input, and compares every output with
the model. The table lists the stages.

.. list-table:: Symbol pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - C0
     - Issue of the entry that the input queue offers, if it is current and the output credit allows (a dropped burst symbol needs none); front context RAM read
   * - C1
     - Front context (phase, frequency, gain) with the preload applied; AGC multiply and saturation; mid phase; sine table (sampled at interval centres, so no rounding adder)
   * - C2
     - Complex multiply of both interpolants; back context RAM read
   * - C3
     - Rounding and saturation; decision point and OQPSK pairing; Costas error, lock metric and the metric of the quarter-turned OQPSK point, ideal point and error terms; 8PSK fold into the first octant and the reference times the 8PSK weights
   * - C4
     - 8PSK error, amplitude and MER terms by shift and add, selected over the other modulations; OQPSK Gardner products; 8PSK triple inputs
   * - C5
     - Loop gain products, error and signal powers, 8PSK lock metric; weighted soft triples
   * - C6
     - Lock state read, NCO and frequency update, quarter-turn score and turn, AGC update, MER and lock windows, lock timer, lock state write and status outputs; scale read, soft products of the six slots
   * - C7
     - Context write-back; timing error out; quantization of the six soft values
   * - C8
     - Soft values and item fields registered
   * - C9
     - Soft item into the output queue
   * - R1 to R4
     - After a window end: normalize, seed, Newton-Raphson, then the carrier's scale flops

The scale written at R4 is four clocks after C7, and the next symbol of the
carrier reads it at its own C6, at least thirteen clocks after the window end,
so the new step applies from the next symbol without a stall.

Synthesis of the unit alone in the 16-carrier build (``make synth
SYNTH_TOP=svk_carrier``) gives 132,174 cells and a worst setup slack of
+606.6 ps on data pins at 3,000 ps and the slow corner, on a path from the
C7 carrier tag through the queue's selection and the issue into the burst
position register. The input queue is 22,236 of the cells and the soft
module, with its six scale multipliers, 23,040.

The OQPSK timing error leaves one clock later than with six stages, so timing
recovery has its step 20 clocks after the sample instead of 19, and a symbol
held for one clock in the input queue adds one more. A one-off run of the
chain testbench, outside the test suite, with one OQPSK carrier at 2.78
samples per symbol and samples exactly three clocks apart held no sample in
timing recovery with either pipeline.

2. Memories
~~~~~~~~~~~

The context is split by the stage that first needs it, so that neither word
must be carried through the pipeline.

.. list-table:: Carrier memories, default build
   :header-rows: 1

   * - Memory
     - Organization
     - Read
     - Write
   * - Front context
     - 16 x 88 bits (phase, frequency, gain)
     - C0
     - C7
   * - Back context
     - 16 x 257 bits (lock and MER sums and counts, lock timer, quarter-turn score, OQPSK history, tail mismatch count)
     - C2
     - C7
   * - Burst state
     - 16 x 2 bits, flops (burst running, burst lock)
     - C0 and C6
     - end of C6, and C0 for a late first symbol
   * - Preload
     - 16 x 33 bits, flops
     - symbol acceptance
     - preload arrival
   * - Soft scale
     - 16 x 21 bits, flops
     - C6
     - R4
   * - Lock state
     - 16 x 2 bits, flops
     - C6
     - end of C6
   * - Decoding
     - 16 x 1 bit, flops
     - C6
     - every clock

Each context is an instance of the shared context store (memories chapter,
section 7) with a read latency of one clock, ``u_front_context`` and
``u_back_context``. Both are written at C7 with the same carrier. The front
read of a symbol issued in the clock of the previous symbol's write-back is
served by the store's forwarding, and the back read happens two clocks later,
after the write. A restart returns both words to their start values, the
front word to FRONT_INITIAL (gain one, loop held) and the back word to zeros.
The store takes the width of the context types, so fields can be added to
them without changing it. In the default build both contexts are placed on
``fakeregfile_32x46`` macros, two for the front and six for the back.

3. Events and status
~~~~~~~~~~~~~~~~~~~~

The lock state, the lock-loss, acquisition-request and preload pulses and the
MER and noise outputs are written at the end of C6, in the same edge that
registers the OQPSK timing error. Timing recovery therefore sees the lock
state after a symbol together with that symbol's error. Every write checks the
item's epoch against ``regs_state``.

The lock state of a carrier lives in flops and not in the context, because
``carrier_regs_lock`` and ``carrier_timing_lock`` decode it for every carrier
in every clock. A symbol reads it at C6 through a 16 to 1 multiplexer, with a
preload at C6 read as pull-in. The previous symbol of the carrier wrote it at
least seven clocks earlier, so no forwarding is needed. The loop-closed signal of
the NCO update comes from the same read. The hypothesis lock of the resolver and
the framer lock are registered at the input, ANDed, so that no path runs
through the unit from its inputs to ``carrier_timing_lock``.

The lock timer is a 24-bit count in the back context. A preload clears it at
C3, and at C6 the count plus one is compared with carrier_lock_timeout
followed by eight zero bits, so no multiplier or divider is needed. The count
is written back as zero unless the carrier is in pull-in and not decoding. An
expiry and a loss of lock without decoding write the acquire state, which
holds the loop from the next symbol on.

4. Output queue and idle
~~~~~~~~~~~~~~~~~~~~~~~~

The output queue is an eleven-entry svk_fifo. A symbol issues only when the
queue has room for it and for every symbol between C1 and C9, so a push never
meets a full queue. Eleven entries keep a stream of BPSK or QPSK symbols at one
per clock flowing into a ready output, with nine stages and one queued item.
Per carrier, a 4-bit count holds the items of the carrier
in the queue, and a second count takes its value at a restart of the carrier.
Because the queue keeps order, the items counted at the restart are the first
of that carrier to leave, and each of them decrements the second count.
``carrier_regs_idle[c]`` is high when that count is zero and neither the input
queue, the symbol accepted in the clock, a stage nor the scale pipeline holds
an item of carrier c with a stale epoch. The result is registered, so the
output shows the previous clock. The registers ignore it in the restart clock
and the one after (interface specification, register chapter, section 10),
and counting the accepted symbol keeps an item that crosses from timing
recovery in view.

5. 8PSK datapath
~~~~~~~~~~~~~~~~

The 8PSK terms are formed in the first octant. C3 registers the larger and
the smaller rail magnitude and a flip bit, the XOR of the two rail signs and
of the magnitude comparison, which is the parity of the reflections that fold
the point into the octant. At C4 the error is C8 x smaller - S8 x larger with
the sign of the flip, and the amplitude is C8 x larger + S8 x smaller. The
flip is applied to the operands as a bit inversion, with the constant
C8 - S8 added in the same adder tree, so that no negation precedes the tree.
The MER terms of the folded point are the larger magnitude less
floor(A C8 / 2^12) and the smaller less floor(A S8 / 2^12). The reflections
keep both the squared error and the sum of absolute rail errors, so they equal
those against the decided point. The lock metric a - 5 abs(e) follows at C5.

The soft triples take the rails and their magnitudes from the C4 registers of
the decision. T45 works on (I + Q, Q - I), whose magnitudes are the sum and
the difference of the rail magnitudes, swapped when the rail signs differ. C4
forms the excess of the larger magnitude with its rail's sign, and C5 applies
the weights by shift and add with the floor as an arithmetic shift. Every
weight product is a tree of at most five shifted terms.

The six values are multiplied by the carrier's scale at C6 on one 18 by 17
bit multiplier per slot, quantized at C7 and registered at C8, so every
modulation issues at one symbol a clock. Slots 2 to 5 of a symbol of another
modulation enter as zero and leave as zero. The scale is read at C6 from the
carrier's flops.

A run of 8PSK symbols of many carriers, such as the symbols of carriers that
share their symbol instants, leaves the unit at one symbol a clock. The
resolver takes one 8PSK symbol in three clocks and holds the run in its
symbol FIFO (resolver microarchitecture, section 3.1).

6. Configuration copy
~~~~~~~~~~~~~~~~~~~~~

The unit reads its configuration from a copy of ``regs_config`` that is one
clock late. The configuration only changes in a restart clock, and a symbol
of an enabled carrier can only follow the second restart of a start, which
comes at least three clocks after the first. The copy therefore always holds
the new set when a current symbol uses it, and ``regs_config`` no longer
reaches the AGC update, the loop gain products or the decision logic.

7. Burst mode
~~~~~~~~~~~~~

A burst carrier shares the pipeline and the contexts of a continuous one.
svk_carrier_burst reads the position of the head symbol at C0 and carries
the decoded flags (burst item, tail, first, last, payload 0, sign of the
known point, counted tail, tail 31 and burst gains) down the pipeline beside
the control word. The flags are zero for a continuous carrier, so its path is
unchanged.

A symbol of a burst carrier leaves the input queue without issue when its
position is none, when it is flagged first but is not tail 15, or when it is
not flagged first and the carrier has no burst running. Such a symbol waits,
like an issued one, until the previous symbol of its carrier has reached C7,
because that symbol can still abandon or end the burst. A first symbol that
is not tail 15 pulses the abandon outputs in the next clock.

The first symbol takes its preloads at C1. The phase P63 + 16 F is added at
issue from the offered entry and registered with F and G, so C1 only selects
the preloaded front word in place of the stored one. At C3 the first symbol
clears the mismatch count and payload symbol 0 clears the MER and noise sums
and count. N_pre travels to C7 and enters the scale pipeline of the soft
quantizer as a window end would, so the scale is in place long before
payload symbol 0 reaches C6.

The table lists what the decision and loop stages do with a tail symbol.

.. list-table:: Tail symbol in the pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - C3
     - The signs of the Costas terms are taken from s in place of the rail
       signs. For 8PSK the rails times s replace the folded magnitudes and the
       flip is cleared, so the octant datapath gives the error and the
       amplitude against s p0 unchanged
   * - C4
     - Hard decision against s p0 in svk_carrier_burst
   * - C5
     - Burst gains for the loop products (also for payload symbols below
       BURST.GEAR)
   * - C6
     - Loop closed and AGC update. The decision flag to the estimator is
       cleared, so the MER and noise windows are not touched. Mismatch count
       update, and at tail 31 the comparison with BURST.CONFIRM
   * - C7 to C9
     - The decision flag to the soft quantizer is cleared, so no soft item
       is pushed

The 8PSK error against the known point is not bounded by the octant fold
and reaches 42,808, so the Costas error leaves svk_carrier_decision with 17
bits. The loop gain products keep their width because 65,535 x 42,808 still
fits 33 bits.

The burst state of a carrier is the running bit and the burst lock bit in
flops, written at the end of C6, and the mismatch count of five bits in the
back context. The estimator treats a symbol of a burst carrier as one in the
acquire state, so the lock window, the lock timer and the acquisition
request never run, and ``carrier_regs_lock`` is the OR of the lock state and
the burst lock. The soft item of a payload symbol carries carrier_lock = 1
directly, because the burst lock falls at C6 of the last payload symbol,
before its item is formed at C7. Confirmation and abandon at tail 31 are
registered at the end of C6 like the other events.

