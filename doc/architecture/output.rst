Output stage
------------

The output stage has a write side that stores packets in per-carrier slots
and a read side that sends one packet at a time on AXI4-Stream. Both sides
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

The round-robin arbiter picks a carrier when the bus is idle. Reads then
issue one per clock into a three-entry beat buffer (``svk_fifo``) with a
credit check that counts the read in flight, which sustains one beat per
clock under continuous TREADY. The beat buffer output drives the AXI4-Stream
signals, so a presented beat stays stable. The slot is freed when the beat
with TLAST is taken.

3. Restart
~~~~~~~~~~

A restart sets the carrier's tail pointer to its head pointer and its
counters to the packet on the bus, if any. The bus packet keeps its slot
until TLAST, then the slot returns to the free pool.
