Framer
------

The framer is a three-stage pipeline shared by all carriers: a sync stage
that takes one bit per clock, a byte queue, and a descrambler and
deinterleaver stage that takes one byte per two clocks. Per-carrier state
lives in flops and is read and written in the clock that uses it, so items
of one carrier can follow each other in consecutive clocks without a hazard.

1. Sync stage
~~~~~~~~~~~~~

``svk_framer_sync`` registers the input item, then reads the carrier's sync
context, computes the next context and writes it back in one clock. The
context holds the search state, the eight-bit window, the bit counter of the
1,632-bit period, hit and miss counters, the polarity flag, the polarity and
group-phase knowledge, the group slot, the delivery flag, the pending
re-resolution and the map timeout counters, 66 bits per carrier. The search runs on the bits as they
pass, so no memory is searched. A bit that completes a delivered byte is held
in the input register until the byte queue has room, which is the only
source of back-pressure on ``viterbi_framer``.

The stage emits each delivered byte with the flags that the next stage needs:
sync position, group start and delivery start.

2. Descrambler and deinterleaver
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

3. Queues and back-pressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A four-entry byte queue separates the stages, because several carriers can
complete a byte in consecutive clocks while the deinterleaver takes two
clocks per byte. A two-entry output buffer drives ``framer_rs``. The
deinterleaver starts a byte only when the output buffer has room for it and
for the byte still in flight, so a low ``framer_rs_ready`` stops the
deinterleaver, then fills the byte queue, then holds the sync stage. The
queues expose their entries so that the idle outputs see every stored tag.

4. Restart
~~~~~~~~~~

A restart resets the carrier's sync context, fill counter, branch counter and
pointers in the restart clock. Stale bytes in the byte queue are popped
without a memory access, because their epoch no longer matches. Bytes in the
output buffer are left to drain, to keep the valid/ready contract.
