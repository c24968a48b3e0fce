Timing recovery microarchitecture
---------------------------------

svk_timing is one in-order pipeline shared by all carriers. A sample issues in
stage T0, where the controller recursion runs on per-carrier flops, and leaves
its item at T7. The Gardner detector and the loop filters run behind the item
path and feed the result back into a per-carrier step queue, which applies
each step change at a fixed sample count. Nothing in the pipeline stalls once a
sample has issued, so every hazard is resolved at issue.

The unit is split into the modules listed below. The top module holds the
sample pipeline registers, the fractional interval, the strobe cases and the
idle report.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - svk_timing_input
     - Two-entry input buffer with a registered ready
   * - svk_timing_control
     - T0 controller recursion on per-carrier flops and the step queues
   * - svk_timing_burst
     - Burst state, interpolant count, hand-off register and the timing step
       of burst carriers (section 8)
   * - svk_context_store (shared)
     - Per-carrier window and Gardner history, one instance each
   * - svk_timing_farrow
     - One Farrow lane, T2 to T7
   * - svk_timing_detector
     - Gardner detector, T8 to T10
   * - svk_timing_loop
     - Both loop filters, P1 to P3, with the integrators
   * - svk_timing_output
     - Output queue (svk_fifo) and the per-carrier stale counts
   * - svk_timing_pkg
     - Pipeline control type, staleness test and word saturation

1. Pipeline
~~~~~~~~~~~

Samples enter through svk_input_buffer, a two-entry buffer whose
``engine_timing_ready`` is high exactly when its second entry is empty. The
ready therefore comes from a flop, and the issue decision of T0 works on the
buffer head. A sample that issues in the clock after it is accepted keeps one
entry free, so an unheld stream passes with one clock of extra latency and no
gap. The table lists the stages of the sample path.

.. list-table:: Sample pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - T0
     - Issue: select the carrier's eta, step and queue head; burst events and timing step; eta - W, strobe count; reserve a queue entry for an on-time strobe; window RAM read
   * - T1
     - Window from the RAM (zero when invalid) plus the new sample; window write-back; two fractional intervals (24 x 18 multiplies)
   * - T2
     - Farrow coefficients a3, b2, a1 for both lanes
   * - T3 to T5
     - Horner steps t1, t2, u (one multiply-add each)
   * - T6
     - Division by six, rounding, saturation; Gardner history RAM read
   * - T7
     - Strobe cases, Gardner history write-back, position tag and preload, item into the output queue
   * - T8
     - Interpolant of a waiting burst carrier to svk_burst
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
the item into its input buffer at once, the step is ready 20 clocks after T0,
still inside the 21. It is ready after 21 clocks when the carrier's previous
symbol entered carrier recovery six clocks before, because the input buffer
then holds the item for one clock.
A carrier that is back-pressured downstream holds its samples until the error
returns, and this is the only way that back-pressure reaches the engine.

3. Memories and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~

The state that the per-sample recursion needs in the same clock (eta, W, the
mid/on-time phase, the sample count, the queue and the integrator) is in
flops. The rest is in two instances of the shared context store (memories
chapter, section 7), ``u_window`` and ``u_history``, each with a read latency
of one clock. In the default build both are placed on register-file macros.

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
     - 16 x about 104 bits (eta, W, integrator, counters, queue pointers)
     - T0, P2
     - T0, P2
   * - Burst flops
     - 16 x 33 bits (state, count, position, event flags and marks)
     - T0
     - T0
   * - Hand-off registers
     - 16 x 128 bits, flops
     - T0, T7
     - On a taken hand-off
   * - Step queues
     - 16 x 8 x 28 bits, flops
     - T0
     - T0, P3

Each store is read one stage before it is written. A sample of the same
carrier in the next clock reads in the clock of the write, and the store
forwards the new word. A restart returns the carrier's words to zeros, which
is also what a carrier reads before its first write.

4. Restart and epochs
~~~~~~~~~~~~~~~~~~~~~

Every write-back (window, history, integrator, queue fill, output push) checks
the item's epoch against ``regs_state``, so an item issued before a restart
leaves no trace in the new context. ``timing_regs_idle[c]`` scans the input
buffer, the sample accepted in the clock and every pipeline stage for an item
of carrier c with a stale epoch, and takes the output queue from its stale
count (section 5). The result is registered, so the output shows the previous
clock. The registers ignore it in the restart clock and the one after
(interface specification, register chapter, section 10), and counting the
accepted sample keeps an item that crosses from the engine in view.

The unit reads its configuration from a copy of ``regs_config`` that is one
clock late. The configuration only changes in a restart clock, and an item of
an enabled carrier can only follow the second restart of a start, which comes
at least three clocks after the first. The copy therefore always holds the
new set when a current item uses it, and ``regs_config`` no longer reaches
the T0 recursion or the loop-filter products.

5. Output queue
~~~~~~~~~~~~~~~

The output queue is an eight-entry svk_fifo. A sample issues only when the
queue has room for its own item and for every item already between T1 and T7,
so a push never meets a full queue. Stale items in the queue are delivered,
because withdrawing a presented item would break the handshake rule, and
carrier recovery discards them.

The queue entries are not visible outside the FIFO, so the unit keeps two
counts per carrier: the items of the carrier in the queue and, of those, the
items queued before its last restart. A restart copies the first count into
the second. Because the queue is in order, the stale items of a carrier leave
ahead of its current ones, and each pop of the carrier decrements the stale
count until it is zero. In the restart clock itself any queued item of the
carrier counts as stale.

6. Verification
~~~~~~~~~~~~~~~

The unit test ``timing_recovery`` compares every item with the timing model,
which is written from the interface chapter, and runs the passes listed below
on one build with the bound checkers.

.. list-table:: Timing unit test passes
   :header-rows: 1

   * - Pass
     - Stimulus
   * - 1
     - Five carriers interleaved (one disabled), restarts and a reset in
       mid-traffic, random gaps, 30% output stalls
   * - 2
     - One carrier at one sample per three clocks, no input stall allowed
   * - 3
     - One carrier back to back, 10% output stalls
   * - 4
     - Pass 1 with the output stalled for 16 clocks before and after every
       restart, so that the output queue holds items of the old epoch

The unit test ``timing_burst`` runs four burst carriers beside two
continuous ones. Each burst carrier follows a script of hand-offs, abandons
and restarts, and the testbench compares every item with its position tag and
preload, every interpolant to svk_burst with its count, every rearm pulse and
every change of ``timing_regs_burst_state`` with the model. There are three
vector sets. The scripted set holds the cases listed further below, and the
random set draws 14 bursts a carrier with random lateness, hand-off mode and
ending. The stalled set runs the scripted bursts with every hand-off and
abandon arriving while the next sample of its carrier waits at a full input.
The testbench fills the input with samples of a third continuous carrier while
the output is held, offers the sample, drives the event and then releases the
output, so the event applies to that sample. It also checks that every such
event changes the marks beside the held sample. Each set runs the passes in
the table below.

.. list-table:: Burst unit test passes
   :header-rows: 1

   * - Pass
     - Stimulus
   * - 1
     - Random gaps, 30% output stalls
   * - 2
     - Samples back to back, 10% output stalls
   * - 3
     - Pass 1 with the output stalled for 16 clocks before and after every
       restart

The scripted set contains the cases listed below.

.. list-table:: Burst unit test cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - Step in time
     - a from 2 to 28 intervals, t1 = 15
   * - Step boundary
     - a of exactly 30 intervals (t1 = 15, Delta = 0) and one unit more
       (t1 = 16)
   * - Earliest step
     - a of half an interval, so eta reaches 29.5 intervals
   * - Late step
     - t1 of 17 to 31, t1 of 32 to 50 (first tag in the payload) and t1 = 64
   * - Hand-off beside a sample
     - The hand-off arrives in the clock in which a sample of its carrier is
       accepted, so the step falls on the sample after it
   * - Step under stall
     - The output is stalled for 12 clocks from the hand-off clock
   * - Stale hand-off
     - Epoch of the previous run, dropped
   * - Abandon
     - Before the first tagged item, in the tail, in the payload and beside
       a sample
   * - Restart
     - In waiting, tail and payload, with a hand-off pending and with an
       abandon pending
   * - Continuous carrier
     - A hand-off and an abandon, both ignored
   * - Gear
     - GEAR inside the payload, and GEAR = 0

The testbench also checks that ``timing_regs_idle`` is high for every
carrier that has not restarted since the last reset, and high for all at the
end. The bound checkers assert the handshakes, that the input buffer fills
from its head and is ready exactly when its second entry is free, that a
stalled sample is held while the marks beside it follow its carrier, that a push
never meets a full queue, that every loop-filter result finds its reserved
queue entry, that the step queue never holds more than seven entries, and
that an item of an earlier epoch at the head of the output queue keeps
``timing_regs_idle`` of its carrier low from the clock after a restart.

For burst mode they assert that an interpolant reaches svk_burst only from a
sample issued in the waiting state, with a count one above the previous one
and the other phase, that a waiting sample never strobes twice, that the
stepped eta stays within U5.23, that a rearm pulse marks exactly every return
to waiting other than a restart, and that the position tags of a burst start
with a first item at tail 15 to 31 or payload 0 to 32, run consecutively from
tail 31 into the payload and carry last exactly on payload NS - 1. Items of a
continuous carrier and of a waiting one carry a zero position field, and only
a first item carries a preload. The input rules of section 8 are asserted as
well.

7. Timing closure
~~~~~~~~~~~~~~~~~

The burst additions to T0 (the count plus the stored offset, the comparison
with 15 symbols and the subtraction that gives Delta) run beside the queue
head compare and the step select, and their sum enters eta before the
existing subtraction of W. The synthesis below predates burst mode and has not
been repeated.

The unit is synthesized alone with every input arriving and every output
required at 1,500 ps of the 3,000 ps period, so that it also meets the clock
next to a unit that does the same. No path runs from an input to an output, because
``engine_timing_ready`` comes from the input buffer and ``timing_regs_idle``
from a flop. The T0 path (carrier select, queue head compare, 25-bit subtract,
strobe decode) starts at the buffer head and the configuration copy, and
``regs_state`` only enters it through the staleness test of the head. With
16 carriers at the slow corner, synthesis of the unit alone gives a worst setup
slack of 641 ps on data pins and no failing endpoint.

8. Burst mode
~~~~~~~~~~~~~

svk_timing_burst holds the burst state of every carrier in flops beside the
controller: the state, the interpolant count n, the tail or payload index of
the carrier's next item, and a first flag and a finish flag. The hand-off
register of a carrier holds 2^16 - tau0 and the preload words of the item
that svk_burst handed over. The unit reads burst_mode, burst_symbols,
burst_gear and the burst gains from the configuration copy, and a continuous
carrier never leaves the waiting state and carries a zero position field.

8.1 Events and marks
^^^^^^^^^^^^^^^^^^^^

A hand-off item is taken when its epoch is current and its carrier is a burst
carrier in the waiting state with no hand-off pending. Any other hand-off
item is dropped. An abandon pulse of a burst carrier sets its abandon flag.

Each carrier has one mark bit for hand-offs and one for abandons, and a taken
event inverts its mark. The input buffer stores the two marks of the
sample's carrier beside every sample it accepts. At T0 a pending event
applies to the issuing sample only when the sample's mark equals the
carrier's mark, so a sample that was accepted in the event clock or before
it, and still waits in the buffer, never takes the event. The abandon follows
the same rule as the hand-off, so both apply at the first sample of the
carrier accepted after the clock of the event. An abandon that finds its
carrier waiting is consumed without effect.

8.2 Timing step
^^^^^^^^^^^^^^^

The stored offset makes a the sum of the count and the offset's upper byte,
with the offset's lower 16 bits below it, so T0 needs one 8-bit addition to
form a. The comparison with 15 symbols (2^17 units each) chooses between the
remainder of -a modulo 2^17 and 15 x 2^17 - a as Delta, and 128 Delta is
added to eta before W is subtracted. eta is 28 bits (U5.23) for every
carrier, and mu is formed from its lower 24 bits, which hold it whenever a
strobe occurs.

The step sample runs at W_n, drops the carrier's queued step changes and
clears its integrator, and its first interpolant is a mid interpolant. It
carries a step flag to T7, where the Gardner history word of the carrier is
read as zero and written back, so the first error of the burst uses P = 0.

8.3 Return to waiting
^^^^^^^^^^^^^^^^^^^^^

The item of payload NS - 1 sets the finish flag, and the next sample of the
carrier returns to waiting. A sample that takes an abandon while its carrier
is in the tail or the payload returns as well. The returning sample runs at
W_n, drops the queued step changes and clears the integrator, and a flop
raises ``timing_burst_rearm[c]`` in the following clock.

Loop errors of the burst that are still in flight would otherwise reach the
integrator and the step queue after the return. While the returning sample is
at the head of the input buffer, every stage from T1 to P2 therefore clears
the loop flags of the items of its carrier (the closed flag from T1 to T7,
the detector valid from T8 to T10 and the loop-filter valid at P1 and P2).
No earlier sample of the carrier is left to need those results. The
interpolants of these items still reach the output queue.

8.4 Outputs
^^^^^^^^^^^

The position of a sample's item (kind, index, first and last) and the count
of its first interpolant are formed at T0 and travel to T7 beside the
control word. At T7 a first item takes the preload words from the hand-off
register of its carrier. Every other item carries a zero preload.

The interpolant of a waiting sample is registered at T8 and leaves on
``timing_burst_valid``. An open loop runs at W_n, which is at most one
interval, so a waiting sample yields at most one interpolant and the port
needs no queue. The item carries the on-time flag of the strobe and the count
of the interpolant. ``timing_regs_burst_state`` is the state flop.

8.5 Input rules
^^^^^^^^^^^^^^^

The unit relies on the rules below, which svk_burst and carrier recovery
meet by construction. The bound checker asserts each of them.

.. list-table:: Rules of the burst inputs
   :header-rows: 1

   * - Rule
     - Reason
   * - A hand-off of a current burst carrier arrives while the carrier is
       waiting with no hand-off pending
     - svk_burst disarms at a detection and is armed again only by the
       rearm pulse
   * - No hand-off is taken within 8 clocks of the carrier's rearm pulse
     - The preload of the previous burst is read from the hand-off register
       at T7 of its first item, up to 7 clocks after that item issued
   * - An abandon pulse never meets a pending abandon of its carrier
     - Carrier recovery abandons a burst at most once
   * - The stepped eta fits U5.23
     - Holds for a from 0 to 2^23 - 1 with eta below 2 intervals before the
       step, which a step that lands less than 128 intervals after the
       centre interpolant of a detection made after the rearm always meets
