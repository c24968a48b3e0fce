Output stage
------------

The output stage has a write side that stores packets in per-carrier slots
and a read side that sends them on AXI4-Stream. Both sides
work on one packet buffer, ``svk_ram_1r1w`` of NUM_CARRIERS x 2 x 188 bytes,
where slot s of carrier c starts at (2c + s) x 188.

1. Write side
~~~~~~~~~~~~~

Input items are registered, then the slot decision is made from per-carrier
flops: write in progress, write slot and index, head and tail slot pointers,
used slots and complete packets. All updates for one carrier in a clock
(packet start, packet completion, send start, send end, restart) are merged
in one process, so they can meet in any combination.

2. Read side
~~~~~~~~~~~~

The round-robin arbiter picks a carrier when the bus is idle, when the
packet on the bus has issued all of its reads, or in the clock of its last
read. Reads then issue one per clock into a three-entry beat buffer
(``svk_fifo``) with a credit check that counts the read in flight, which
sustains one beat per clock under continuous TREADY. Each read carries the
TLAST, TID and TUSER of its own packet into the beat buffer, because the
bus registers move on to the next packet before the last beats leave. The
beat buffer output drives the AXI4-Stream signals, so a presented beat
stays stable.

A grant made while a packet still has beats to send hands that packet to
the drain registers (carrier and epoch), and the bus registers take the new
packet. At most one packet drains, because the new packet cannot read its
third byte before the older one's TLAST has left the three-entry buffer. A
slot is freed when the beat with TLAST of its packet is taken, and the
drained packet ends before the packet on the bus. The clock of the last
read reaches the grant through the credit check, a path of a few gates
from flops beside the arbiter's own input path.

3. Restart
~~~~~~~~~~

A restart sets the carrier's tail pointer to its head pointer and its
counters to its packets in the bus and drain registers, if any. Each of
these keeps its slot until its TLAST, then the slot returns to the free
pool.

4. Events and idle
~~~~~~~~~~~~~~~~~~

The DELIVERED and DROPPED pulses and the idle bits are computed in the clock
of the event and registered, so that no path runs from a unit input to a unit
output. Without this register the epoch and restart inputs and TREADY reached
these outputs through the epoch compare and the TLAST handshake, and the unit
missed its half-period budget at the boundary.

The register delays the idle report by one clock. An item of an earlier epoch
that the RS decoder presents in clock k sits in the input register in clock
k + 1, where the decoder no longer reports it, so the idle flop also clears for
an item of an earlier epoch on ``rs_output_item``. The epoch moves in the clock
of ``regs_restart``, which the idle flop reports one clock later. From the
next clock on, a high idle bit means that nothing of an earlier epoch is held
in the clock in which it is sampled. The register file ignores idle in the
clock of the restart and the clock after, so the delay needs no change there.
