Timing recovery microarchitecture
---------------------------------

svk_timing is one in-order pipeline shared by all carriers. A sample issues in
stage T0, where the controller recursion runs on per-carrier flops, and leaves
its item at T7. The Gardner detector and the loop filters run behind the item
path and feed the result back into a per-carrier step queue, which applies
each step change at a fixed sample count. Nothing in the pipeline stalls once a
sample has issued, so every hazard is resolved at issue.

1. Pipeline
~~~~~~~~~~~

The table lists the stages of the sample path.

.. list-table:: Sample pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - T0
     - Issue: select the carrier's eta, step and queue head; eta - W, strobe count; reserve a queue entry for an on-time strobe; window RAM read
   * - T1
     - Window from the RAM (zero when invalid) plus the new sample; window write-back; two fractional intervals (24 x 18 multiplies)
   * - T2
     - Farrow coefficients a3, b2, a1 for both lanes
   * - T3 to T5
     - Horner steps t1, t2, u (one multiply-add each)
   * - T6
     - Division by six, rounding, saturation; Gardner history RAM read
   * - T7
     - Strobe cases, Gardner history write-back, item into the output buffer
   * - T8 to T10
     - Gardner differences, products, sum and saturation
   * - P1 to P3
     - Loop filter: gain products, integrator, step and clamp; queue fill

Two Farrow lanes compute the first and second interpolant of a sample in
parallel, so a stuffing sample (two interpolants) costs no extra clock. The
OQPSK loop filter is a second copy of P1 to P3 fed by
``carrier_timing_error_item``, which has no ready and must be taken in any
clock.

2. Step queue and loop delay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each carrier has an eight-entry queue of step values in flops. An on-time
strobe in sample k reserves the tail entry with target k + 7 (a 3-bit sample
count). Loop filter results fill entries in order. At issue the head entry is
compared with the sample count. On a match the entry's step is used for this
sample and popped, and if the entry is not yet filled the sample is held. At
most one on-time strobe occurs per sample, so at most seven entries are ever
reserved.

For BPSK and QPSK the result of sample k is written at T0 + 14 clocks and
needed at sample k + 7, which is 21 clocks later at the per-carrier limit of
one sample per three clocks. For OQPSK the error returns from carrier
recovery, whose pipeline sits in the loop. With carrier recovery accepting
the item at once, the step is ready 18 clocks after T0, still inside the 21.
A carrier that is back-pressured downstream holds its samples until the error
returns, and this is the only way that back-pressure reaches the engine.

3. Memories and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~

The state that the per-sample recursion needs in the same clock (eta, W, the
mid/on-time phase, the sample count, the queue and the integrator) is in
flops. The rest is in two 1R1W RAMs through svk_ram_1r1w with read-during-write
bypass.

.. list-table:: Timing memories, default build
   :header-rows: 1

   * - Memory
     - Organization
     - Read
     - Write
   * - Window
     - 16 x 96 bits (x(m-2), x(m-1), x(m))
     - T0
     - T1
   * - Gardner history
     - 16 x 64 bits (pending mid, previous on-time)
     - T6
     - T7
   * - Controller flops
     - 16 x about 100 bits (eta, W, integrator, counters, queue pointers)
     - T0, P2
     - T0, P2
   * - Step queues
     - 16 x 8 x 28 bits, flops
     - T0
     - T0, P3

Each RAM is read one stage before it is written. A sample of the same carrier
in the next clock reads in the clock of the write, and the wrapper bypass
returns the new word. The valid flop of each carrier and RAM is forwarded in
the same way. A restart clears the valid flops, and a read of an invalid word
returns zeros.

4. Restart and epochs
~~~~~~~~~~~~~~~~~~~~~

Every write-back (window, history, integrator, queue fill, output push) checks
the item's epoch against ``regs_state``, so an item issued before a restart
leaves no trace in the new context. ``timing_regs_idle[c]`` scans every
pipeline stage and every output buffer entry for an item of carrier c with a
stale epoch.

5. Output buffer
~~~~~~~~~~~~~~~~

The output buffer has eight entries in flops. A sample issues only when the
buffer has room for its own item and for every item already between T1 and T7.
Stale items in the buffer are delivered, because withdrawing a presented item
would break the handshake rule, and carrier recovery discards them.

6. Known limits
~~~~~~~~~~~~~~~

``engine_timing_ready`` depends combinationally on the carrier of the offered
item. The T0 path (carrier select, queue head compare, 25-bit subtract, strobe
decode) is the longest in the unit and has not yet been timed at the slow
corner.
