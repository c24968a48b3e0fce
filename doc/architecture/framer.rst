Framer
------

The framer is a three-stage pipeline shared by all carriers: a sync stage
that takes one bit per clock with its candidate queues, a byte queue, and a
descrambler and deinterleaver stage that takes one byte per two clocks. Per-carrier state
lives in flops and is read and written in the clock that uses it, so items
of one carrier can follow each other in consecutive clocks without a hazard.

1. Sync stage
~~~~~~~~~~~~~

``svk_framer_sync`` registers the input item, then reads the carrier's sync
context and the head of its candidate queue, computes the next context and
writes it back in one clock. The context holds the search state, the
eight-bit window, the period count of the flywheel, the search count, the
miss counter, the proven flag of the flywheel, the delivery flag, the bits
since the last re-resolution mark, the map timeout counters, the bits since
the carrier last scored, the held flip request, the count of scores in a row
that confirms a lock, the codeword count of a burst, the carrier's candidate
state (hit count, polarity flag, polarity and group-phase knowledge, group
slot and pending re-resolution) and the standby (valid flag, its own period
count, its scores in a row and candidate state), 134 bits per carrier.

The window keeps the bits as received. The flywheel, the standby and each
candidate read it through their own polarity flag, and a delivered byte is
read through the carrier's flag, so a flag that changes at a sync position
applies to all eight bits of the next byte.

The period count restarts at the bit that gives lock and places the sync
position of the flywheel at every 1,632nd bit. The search count runs modulo
1,632 from restart on, in HUNT and LOCK alike, and gives each queued
candidate its position. The standby's period count runs from its last sync
position like the flywheel's, so a takeover copies it into the period count
and needs no subtraction. In a bit at most one of the flywheel, the standby
and the head candidate is at its sync position, and one classification
datapath serves whichever it is. The candidate state passes through it and
comes back with the hit or slip, the polarity, the group slot and the
sync value of the window as that candidate sees it.

Hit counts stop at framer_hits. In LOCK a candidate reaches framer_hits
only when it scores at its own sync position and never in the bit that
starts it, so at framer_hits 1 a candidate that starts beside a lock is
pushed with a count of 1 and acts at its next check. The proven flag is set
when the flywheel scores at its own sync position and cleared at lock entry
and in HUNT. The table gives what a candidate does at the bit at which it
reaches framer_hits.

.. list-table:: Candidate at framer_hits
   :header-rows: 1

   * - Carrier
     - Action
   * - HUNT, or LOCK with the flywheel not proven
     - Enters LOCK at that bit. A displaced flywheel with a zero miss count
       becomes the standby, with its period count, if no standby is held or
       the one held has no score yet, which it replaces
   * - LOCK, flywheel proven, no standby
     - Becomes the standby with its period count and scores in a row at zero
   * - LOCK, flywheel proven, standby held
     - Is pushed back with its hit count at framer_hits

The standby takes over at a sync position of the flywheel that misses while
the flywheel is not proven or when the miss would reach framer_misses. That
miss is not counted. The period count, candidate state and scores in a row
of the standby are copied, the miss count and the delivery flag are
cleared, and the flywheel is proven if the standby has scored. A standby
with two scores in a row therefore confirms the lock in the bit of the
takeover. The flywheel and the standby collect re-resolution marks bit by
bit, and a queued candidate takes them from the mark age at its sync
position.

A bit at a sync position of the flywheel or of the head candidate, or at a
byte end while the carrier delivers, is held in the input register until
the byte queue has room, whether it emits a byte or not. The test reads the
stored context and the queue head only. This keeps the classification off
the path to the context write enables and to ``viterbi_framer_ready``, and
it is the only source of back-pressure on ``viterbi_framer``. A standby at
its sync position never emits a byte, so it is not held.

The stage emits each delivered byte with the flags that the next stage needs:
sync position, group start and delivery start.

2. Candidate queues
~~~~~~~~~~~~~~~~~~~

``svk_framer_hunt_queue`` keeps one queue of candidates per carrier in
arrival order. An entry is 24 bits: the 11-bit position and the 13-bit
candidate state. Candidates start in bit order and each is checked exactly
1,632 bits after its start or its last check, so the oldest entry is always
the next one due. The sync stage compares only the head's position with the
search count. A head that is due is popped, and a hit that neither locks
nor becomes the standby is pushed again at the tail with the same position, so at most
one pop and one push happen per bit and no memory is searched. The queue
keeps its entries through lock entry, takeover and the loss of a lock that
was not confirmed. Confirmation and restart flush the carrier's queue by
resetting its pointers, and no candidate is pushed in a confirmed lock.

The head of every queue is held in flops, so the comparison and the
candidate update use it in the clock of the bit. The other entries wait in
a 1R1W RAM (``svk_ram_1r1w``) of NUM_CARRIERS x 32 entries, 12,288 bits in
the default build, with per-carrier read and write pointers and a fill count
in flops. The table gives the schedule of a bit that pops or pushes.

.. list-table:: Candidate queue schedule
   :header-rows: 1

   * - Clock
     - Action
   * - t
     - Compare the head, classify, update pointers, choose head or RAM for a push
   * - t + 1
     - Write the pushed entry, read the next entry after a pop
   * - t + 2
     - Load the read entry into the head flops

A push goes straight into the head flops when the queue is empty. Two
candidates of one carrier are at least seven bits apart (0x47 and 0xB8 overlap
only in one bit), and a carrier delivers at most one bit per clock, so the
refilled head is in place at least four clocks before it can fall due. When
the RAM part is full, a pop and a push of one carrier write and read the same
word in one clock, and the wrapper returns the old word, which is the entry
wanted. Capacity is the head and 32 RAM entries. The bound checker keeps a
shadow of every queue and asserts the head order, the check exactly 1,632 bits
after each push, a present head when it is due, and the overflow pulse of
every dropped push. It also asserts that the flywheel, the standby and the
head never fall due in one bit, that a confirmed lock holds no candidate and
no standby, that a candidate takes over only an unproven flywheel and
becomes the standby only beside a proven one, that a candidate beside a lock
reaches framer_hits only at its own check, that a displaced flywheel becomes
the standby exactly when it has reached no sync position and no standby with
a score is held, that the standby takes over exactly at the misses that the
rule gives, and that a lock is never lost while a standby is held.

A synthesis of ``svk_framer`` alone at 16 carriers, with the flow settings
of the block, maps the candidate RAM onto two 128 x 64 register-file macros
and the deinterleaver onto 36 512 x 8 macros, in 34,170 cells and
11,259.0 um2. Before placement the worst setup slack at the slow corner is
250.3 ps, on the path from the carrier register through the queue head to
``viterbi_framer_ready`` with 1,500 ps of output delay. It is 266.4 ps from
a configuration input with 1,500 ps of input delay to the queue head flops,
and 1,089.0 ps between registers. The layout of
the unit was made on the RTL before the search beside an unconfirmed lock.

3. Descrambler and deinterleaver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``svk_framer_deinterleave`` keeps per carrier the 15-bit scrambler, the branch
counter, the fill counter (0 to 11) and eleven 8-bit cell pointers, 111 bits
in flops.
The scrambler advances eight steps per byte in one clock. Branch j of carrier
c occupies addresses c x 1,122 + 17 (11j - j(j-1)/2) up to 17 (11 - j)
bytes further in one single-port SRAM (``svk_ram_1rw``) of NUM_CARRIERS x
1,122 bytes. Branch 11 has no cells and bypasses the memory.

The table gives the two-clock schedule of a byte.

.. list-table:: Byte schedule
   :header-rows: 1

   * - Clock
     - Action
   * - t
     - Pop the byte, descramble, update the carrier's context, read the cell
   * - t + 1
     - Write the descrambled byte to the same cell, take the old cell value as
       the output byte

The port is busy at most two clocks per byte, so it serves 0.5 bytes per
clock. The specified aggregate load is 0.0525 bytes per clock, which uses
10.5 percent of the port. The cell pointers are control state and are reset,
so every access stays inside its branch. Cell contents are never cleared:
the fill counter suppresses delivery until every cell of the carrier has been
written since the delivery start, which takes 11 codeword periods.

4. Queues and back-pressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A four-entry byte queue separates the stages, because several carriers can
complete a byte in consecutive clocks while the deinterleaver takes two
clocks per byte. A two-entry output buffer drives ``framer_rs``. The
deinterleaver starts a byte only when the output buffer has room for it and
for the byte still in flight, so a low ``framer_rs_ready`` stops the
deinterleaver, then fills the byte queue, then holds the sync stage. The
queues expose their entries so that the idle outputs see every stored tag.

5. Restart
~~~~~~~~~~

A restart resets the carrier's sync context, candidate queue, fill counter,
branch counter and pointers in the restart clock. Stale bytes in the byte queue are popped
without a memory access, because their epoch no longer matches. Bytes in the
output buffer are left to drain, to keep the valid/ready contract.

6. Burst path
~~~~~~~~~~~~~

A burst carrier uses the sync context of section 1 with a different rule set
and no candidate queue. The bit flagged ``burst_start`` replaces the stored
context with a fixed opening context before the bit is processed. That
context is in LOCK with the polarity flag cleared, the group phase known and
confirmed at slot 7, and the period count at 1,624, so the flywheel finds
its first sync position on bit 7 of the burst and classifies it as group
slot 0 against 0xB8. Codeword 8 is slot 0 again, so the descrambler reloads
there as it does in continuous mode. A 5-bit codeword count in the context
counts codeword ends (period count 1,623) up to ``burst_packets``.

The flywheel rules are those of LOCK with two changes. A miss pulses
``framer_regs_sync_error[c]`` and leaves the miss count alone, so lock is
never lost inside a burst. The map timeout, the hunt and the flip request
are disabled for the carrier. After the last codeword the delivery flag
falls, and every later bit is dropped without changing the context. The bit
flagged ``burst_last`` returns the carrier to HUNT, which for a burst
carrier only waits for the next ``burst_start``. Lock therefore covers the
bits from ``burst_start`` to ``burst_last``.

Bytes of a burst carry a ``burst`` flag to the descrambler stage, which sends
them through the bypass branch of the deinterleaver. They never touch the
memory and leave with the sync byte as byte 0, one codeword after the other.
The hold of section 1 reads the stored context only. The opening bit of a
burst never emits a byte, so the hold can only be longer than needed for it.

The bound checker of the unit asserts that the bypass is taken, that a burst
carrier raises no flip, sync loss or hunt overflow, that a sync error comes
only from a burst carrier in lock, and that lock of a burst carrier rises
only on a ``burst_start`` bit and falls only on a ``burst_last`` bit or a
restart.
