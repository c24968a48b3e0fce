Carrier recovery microarchitecture
----------------------------------

svk_carrier is an in-order pipeline of six stages shared by all carriers. One
symbol of a carrier is in flight at a time. Its context is read at issue and
written back six clocks later, and the next symbol of the carrier may issue in
the clock of that write, so the loop delay is one symbol with no forwarding
path other than the RAM bypass. At the per-carrier limit of one symbol per
8.33 clocks (one sample per three clocks, at least two samples per symbol) a
carrier's symbols leave timing recovery six or nine clocks apart, so they are
not held unless timing recovery delivers them in a burst.

The unit is split into modules at the pipeline's natural boundaries. The table
lists them.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - svk_carrier
     - Issue, preloads, AGC and derotation datapath, decisions, loop update, output queue, idle
   * - svk_carrier_input
     - Two-entry input buffer with a registered ready
   * - svk_context_store (shared)
     - Front and back contexts, one instance each
   * - svk_carrier_estimator
     - Lock state machine, lock detector, lock timer, MER and noise windows, status outputs
   * - svk_carrier_rotator, svk_carrier_sine
     - Derotation by the table sine and cosine
   * - svk_carrier_soft, svk_carrier_reciprocal
     - Soft quantizer and the noise-driven scale
   * - svk_carrier_pkg
     - Context types and shared arithmetic

1. Pipeline
~~~~~~~~~~~

Symbols enter through svk_input_buffer, a two-entry buffer whose
``timing_carrier_ready`` is high exactly when its second entry is empty, so
the ready comes from a flop and C0 issues from the buffer head. A pending
preload of the carrier and its frequency are taken into the buffer with the
first current symbol accepted after the preload, and the carrier's pending bit
is cleared at that acceptance. A preload therefore goes to the same symbol as
when it was captured at issue. The table lists the stages.

.. list-table:: Symbol pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - C0
     - Issue from the input buffer head (carrier not busy, output credit); front context RAM read
   * - C1
     - Front context (phase, frequency, gain) with the preload applied; AGC multiply and saturation; mid phase; sine table (sampled at interval centres, so no rounding adder)
   * - C2
     - Complex multiply of both interpolants; back context RAM read
   * - C3
     - Rounding and saturation; decision point and OQPSK pairing; Costas error, lock metric, ideal point and error terms
   * - C4
     - Loop gain products, error and signal powers, OQPSK Gardner products
   * - C5
     - Lock state read, NCO and frequency update, AGC update, MER and lock windows, lock timer, lock state write and status outputs; soft products
   * - C6
     - Context write-back; soft quantization into the output queue; timing error out
   * - R1 to R4
     - After a window end: normalize, seed, Newton-Raphson, then the carrier's scale flops

The scale written at R4 is four clocks after C6, and the next symbol of the
carrier reads it at its own C5, at least eleven clocks after the window end,
so the new step applies from the next symbol without a stall.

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
     - C6
   * - Back context
     - 16 x 233 bits (lock and MER sums and counts, lock timer, OQPSK history)
     - C2
     - C6
   * - Preload
     - 16 x 33 bits, flops
     - symbol acceptance
     - preload arrival
   * - Soft scale
     - 16 x 21 bits, flops
     - C5
     - R4
   * - Lock state
     - 16 x 2 bits, flops
     - C5
     - end of C5
   * - Decoding
     - 16 x 1 bit, flops
     - C5
     - every clock

Each context is an instance of the shared context store (memories chapter,
section 7) with a read latency of one clock, ``u_front_context`` and
``u_back_context``. Both are written at C6 with the same carrier. The front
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
MER and noise outputs are written at the end of C5, in the same edge that
registers the OQPSK timing error. Timing recovery therefore sees the lock
state after a symbol together with that symbol's error. Every write checks the
item's epoch against ``regs_state``.

The lock state of a carrier lives in flops and not in the context, because
``carrier_regs_lock`` and ``carrier_timing_lock`` decode it for every carrier
in every clock. A symbol reads it at C5 through a 16 to 1 multiplexer, with a
preload at C5 read as pull-in. The previous symbol of the carrier wrote it at
least six clocks earlier, so no forwarding is needed. The loop-closed signal of
the NCO update comes from the same read. The hypothesis lock of the resolver and
the framer lock are registered at the input, ANDed, so that no path runs
through the unit from its inputs to ``carrier_timing_lock``.

The lock timer is a 24-bit count in the back context. A preload clears it at
C3, and at C5 the count plus one is compared with carrier_lock_timeout
followed by eight zero bits, so no multiplier or divider is needed. The count
is written back as zero unless the carrier is in pull-in and not decoding. An
expiry and a loss of lock without decoding write the acquire state, which
holds the loop from the next symbol on.

4. Output queue and idle
~~~~~~~~~~~~~~~~~~~~~~~~

The output queue is an eight-entry svk_fifo. A symbol issues only when the
queue has room for it and for every symbol between C1 and C6, so a push never
meets a full queue. Per carrier, a 4-bit count holds the items of the carrier
in the queue, and a second count takes its value at a restart of the carrier.
Because the queue keeps order, the items counted at the restart are the first
of that carrier to leave, and each of them decrements the second count.
``carrier_regs_idle[c]`` is high when that count is zero and neither the input
buffer, the symbol accepted in the clock, a stage nor the scale pipeline holds
an item of carrier c with a stale epoch. The result is registered, so the
output shows the previous clock. The registers ignore it in the restart clock
and the one after (interface specification, register chapter, section 10),
and counting the accepted symbol keeps an item that crosses from timing
recovery in view.

5. Configuration copy
~~~~~~~~~~~~~~~~~~~~~

The unit reads its configuration from a copy of ``regs_config`` that is one
clock late. The configuration only changes in a restart clock, and a symbol
of an enabled carrier can only follow the second restart of a start, which
comes at least three clocks after the first. The copy therefore always holds
the new set when a current symbol uses it, and ``regs_config`` no longer
reaches the AGC update, the loop gain products or the decision logic.
