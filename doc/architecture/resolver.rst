Ambiguity and node-sync resolver
--------------------------------

The resolver queues the symbols of all carriers in one FIFO, splits each
symbol into code bits and runs them through a four-stage pipeline at one code
bit per clock. All stages advance together and stop while the output register
is stalled. The per-carrier state of a stage is read and written by that stage
alone, so consecutive code bits of one carrier need no forwarding between
stages.

1. Pipeline
~~~~~~~~~~~

The table gives the work of each stage.

.. list-table:: Pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - symbol FIFO
     - 32 symbols in arrival order (svk_fifo), with the per-carrier counts of
       queued and stale entries
   * - symbol register
     - holds one symbol for one clock per code bit, with its carrier lock flag
       and the slot of the bit in the symbol
   * - s0
     - hard bits into the four 50-bit histories, the check mask of the rate,
       four syndromes, the rail-parity and slot-parity constants, sixteen
       syndromes, the phase that completes at this bit and whether the
       modulation allows it, window position, count word read
   * - s1
     - count word update and write, best map of the word in a four-level tree
   * - s2
     - running best hypothesis over the L words swept after a window boundary
   * - s3
     - current weight, steady flags, window decision, tie member of a switch,
       hold-over, resolver lock, flip, timeout, map and position of the code
       bit, output register

The direct history holds the hard bits in the order (I, Q) and the swapped
history in the order (Q, I). Maps 1 and 3 differ from maps 2 and 0 by an
inverted second bit, and because every check has even weight this adds the
same constant (the parity of the even taps) to the syndrome whatever the
alignment. The constant is 1 at every rate except 5/6, where it is 0 and the
pairs tie.

The two diagonal histories hold the same orders taken from T45 and serve
8PSK alone. An 8PSK symbol stays three clocks in the symbol register, and a
symmetry's syndrome is that of the history it reads (T0 or T45, direct or
swapped) plus a constant for the code bits it inverts. An inverted slot k of
every symbol adds the parity of the taps at distances of (s - k) mod 3 from
the current bit, where s is the current bit's slot, so the package folds the
taps into three residue parities per rate and s0 rotates them by the slot.
Sixteen syndromes then need four parity trees, as QPSK needs two.

The register loads the FIFO head in the clock in which its last code bit
leaves, so a BPSK symbol takes one clock, a QPSK or OQPSK symbol two and an
8PSK symbol three. A stale symbol leaves in one clock. At 80 Msym/s of 8PSK
the register is busy 72% of the time, and every stage behind it takes one code
bit per clock.

A BPSK symbol gives one hard bit from I to the direct history. Stage s1 offers
map 0 alone to the sweep for a BPSK carrier, s3 drops its flip requests and
maps its code bits from I, so soft_q never reaches a BPSK syndrome or output.

2. Window counts
~~~~~~~~~~~~~~~~

Counts live in one svk_ram_1r1w word per carrier and phase, sixteen 15-bit
counts wide (NUM_CARRIERS x 8 words of 240 bits). BPSK, QPSK and OQPSK use
the first four counts, and the others count syndromes that stay zero. Every code bit completes
exactly one phase, so every code bit reads and writes one word. Each of the
first L code bits after a window boundary reaches a different phase. That bit
reads the word's counts for the window just closed, restarts the word with its
own syndromes and offers the word's best map to the sweep. The L-th bit holds
the best over all words, so the decision needs no second pass over the RAM.

A word written by the bit in s1 is never the word read by the bit in s0. Two
bits of one carrier touch the same word only L code bits apart, and the bit
between them is always in the pipeline between them. A valid flop per
carrier and word, cleared at restart, makes an unwritten word read as zero.

3. Storage
~~~~~~~~~~

Per carrier the flops hold the code bit count, the position in the period,
four 50-bit histories, the sweep best, the hypothesis, lock, resolver lock,
hold-over, current weight, timeout count, two steady flags and the pending
resolution change and flip, about 300 bits. The symbol FIFO holds 32 soft
items of 41 bits in flops, and every carrier has a 6-bit count of its queued
entries and a 6-bit count of its stale ones.

The carrier lock flag travels with its symbol through the symbol register and
with each code bit through s1 and s2, and s3 reads it from the code bit. No
state of the unit samples the live lock of carrier recovery, so queueing of
other carriers' symbols cannot move a carrier's lock relative to its code
bits.

The steady flags are kept at s3. The open flag is set by the first code bit of
a window that carries carrier lock and cleared by any later bit of the window
without it. The first bit of the next window copies it into the closed flag,
which the decision L - 1 bits later reads together with the flag of its own
bit.

The resolver lock flop (``confirmed``) is set by a decision on a steady window that leaves a
valid hypothesis and cleared by any code bit without carrier lock, by an
unlock and by a restart. A switch raises the slip event when the flop was set
and the decision's own bit carries carrier lock. The hold-over flop (``holdover``) is written
by every decision, set when neither the current nor the best hypothesis is
valid and the flop was clear, so the next such decision unlocks. At rate 5/6
the switch complements the best map when its swap bit (map bit 1) differs
from that of the current map, which picks the other map of the tied pair.

An 8PSK switch applies the tie list of the package to the best hypothesis.
It changes map bit 3 (conjugation) to that of the current map where the
group allows it, and then, where the group holds the 180 degree partner
(map XOR 4), takes the partner when the rotation in map bits 2:0 would
otherwise move by 3 to 6 steps of 45 degrees. A flip takes map XOR the single
tie value of a pair, and in a group of four alternates XOR 4 and XOR 8 by
comparing map bits 3 and 2. A flip of an 8PSK carrier raises the slip event.

The status output resolver_regs_lock is the resolver lock flop, while the
lock flop alone gates the code bits and the timeout counter. The lock flop
also drives resolver_carrier_lock, which carrier recovery reads as the
resolver's part of decoding. A code bit sent
while the resolver lock flop is clear, or without carrier lock, leaves with
resolution_change set.

3.1 Symbol FIFO depth
^^^^^^^^^^^^^^^^^^^^^

carrier_resolver_ready is the level compare of the FIFO. A carrier i with
symbol rate r_i (symbols per clock) delivers at most r_i T + b symbols in any
T consecutive clocks. Every symbol holds the register for at most three
clocks, so in a busy period of T clocks at least (T - 2) / 3 symbols leave,
while at most T times the sum of r_i plus N b arrive for N carriers. The rate
rules keep the sum of r_i at or below 80 / 333.33 = 0.24, which is less than
1/3, so the FIFO and the register together never hold more than N b + 2/3
symbols. The FIFO therefore needs N b entries.

The burst term b is 2. One symbol comes from the symbol instants, which fall
on the carrier's sample clocks, so T clocks can hold one instant more than
r_i T. The other covers a symbol that the shared queues of timing recovery
and carrier recovery hold back while the carrier's next symbol catches up
with it. With 16 carriers this gives 32 entries. Carrier recovery delivers
symbols of every modulation at up to one a clock, so a run of 8PSK symbols of
carriers that share their symbol instants fills the FIFO by two symbols for
every three of the run, and the register drains it at its own pace. Groups of two 8PSK
symbols of each of 16 carriers, offered back to back at 0.24 symbols a clock,
reach a level of 21 in the ``resolver_flow`` test.

3.2 Stale symbols and idle
^^^^^^^^^^^^^^^^^^^^^^^^^^

The FIFO keeps order, so the entries of carrier c that are queued at its
restart are the next ones of c to leave. The restart copies c's queued count,
with the entry pushed in that clock, into its stale count. A symbol that
arrives with an old epoch adds one, and every entry of c that leaves while the
stale count is not zero is marked stale in the register and takes one from
it. No entry is searched, and the mark does not rely on the 2-bit epoch,
which wraps after four restarts. The front reports c not idle while the stale
count of c is not zero, in the restart clock when c has queued entries, and
while the register holds a stale or old-epoch symbol of c.

4. Burst carriers
~~~~~~~~~~~~~~~~~

``svk_resolver_burst`` sits beside the symbol register and keeps one flag per
carrier that is set by the first code bit of a burst and cleared by its last
code bit or a restart. A symbol of a burst carrier that neither carries
``burst_start`` nor arrives inside a burst leaves the register without a code
bit, as a stale symbol does. For the symbol flagged ``burst_end`` the last
slot is moved down by ``burst_fill``, so the fill bits never enter the
histories, the windows or a decision, and the code bit in that slot is
flagged as the burst's last one.

The first code bit of a burst is flagged ``burst_first`` in s0, which reads
the code bit count, the position, the history-full flag and the window-done
flag as zero for that bit and writes them back from there. The first L
code bits then sweep the count words as after any window boundary. They
restart the words, and because no decision falls in the first window the
weights of an earlier burst are never read. The valid flops of the words are
not cleared. A burst carrier offers only the phase-0 words to the sweep.

At s3 the flag makes the first bit see map 0, phase 0, lock and no pending
resolution change, whatever the flops hold. For a burst carrier the resolver
lock flop reads as set, and both lock flops follow the burst and are cleared
by its last code bit, so a hold-over or unlock decision has no effect. The
flip and the timeout are disabled. Every switch is therefore counted as a
slip and marks the next code bit. A switch decided on the last code bit of a
burst is counted but marks nothing, because the next code bit sent opens a
new burst. The code bit item carries ``burst_start`` and ``burst_last`` from
the two flags.

The output mapping and register are placed in ``svk_resolver_emit``, which
``svk_resolver_select`` instantiates for s3.

A burst that starts before the previous burst of the same carrier has ended
can meet the last bit of that burst in s1 while its own first bit reads the
same word in s0, because the position jumps to 0. This never happens with
carrier recovery, which always delivers ``burst_end``. The word is swept and
restarted by the new burst, so only the assertion on concurrent access of one
word would report it.
