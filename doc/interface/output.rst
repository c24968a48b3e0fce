Output stage
------------

svk_output stores the packets of every carrier in its own two packet slots
and sends whole packets on AXI4-Stream. A carrier whose sink cannot take a
packet loses only its own packets, and never stalls the RS decoder or another
carrier.

1. Configuration
~~~~~~~~~~~~~~~~

The unit reads drop_uncorrectable from the carrier's active parameter set.
When it is 1, a packet with the uncorrectable flag is discarded on arrival
and not counted as a drop, because the RS decoder counts it already. When it
is 0, such a packet is stored and sent with TUSER high.

2. Packet input
~~~~~~~~~~~~~~~

A packet is stored when its byte 0 arrives and one of its carrier's two slots
is free. A slot is taken from byte 0 until the last byte of the packet has
left on the bus. When no slot is free the packet is dropped whole and
``output_regs_dropped[c]`` pulses two clocks after the clock in which its
byte 0 arrives. A
packet is complete, and can be sent, once byte 187 with ``last`` has arrived.
Items of a disabled carrier or of an earlier epoch are discarded.

3. Arbitration
~~~~~~~~~~~~~~

A carrier is eligible when it has a complete packet, is enabled and has its
``axis_carrier_ready`` bit high. The bit means that the sink of that carrier
can take a whole packet, and it is sampled only when the packet is granted.
The arbiter grants the first eligible carrier after the carrier granted last,
in increasing carrier number, wrapping at NUM_CARRIERS. The granted carrier's
oldest complete packet is then sent whole. A carrier's packets are sent in
arrival order.

A grant is made when no packet is on the bus, or once every byte of the
packet on the bus has been read from the packet buffer, which is at the
earliest in the clock of its last read. A packet granted in that clock
follows the TLAST beat of the one before without an idle clock, so packets
that are ready together leave at one beat per clock while TREADY is high.
This holds for packets of different carriers and for two packets of one
carrier. A packet granted while no packet is on the bus presents its first
beat three clocks after the grant. A packet granted behind another presents
it once the beats ahead of it are taken, so a low TREADY can hold it for
longer after its ``axis_carrier_ready`` bit was sampled.

4. AXI4-Stream
~~~~~~~~~~~~~~

The table lists the stream signals. A beat that is presented stays unchanged
until ``axis_tready`` takes it, so a low TREADY inside a packet only waits.

.. list-table:: Stream signals
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``axis_tvalid``
     - Beat valid, low during reset
   * - ``axis_tdata``
     - Packet byte, 0x47 on the first beat
   * - ``axis_tlast``
     - High on beat 188 of the packet
   * - ``axis_tid``
     - Carrier number, constant in a packet
   * - ``axis_tuser``
     - Uncorrectable flag of the packet, constant in a packet

``output_regs_delivered[c]`` pulses in the clock after the one in which the
beat with TLAST is taken. Both event outputs are driven from flops and pulse
once for every event.

5. Restart and reset
~~~~~~~~~~~~~~~~~~~~

A restart of carrier c discards its partial packet and every stored packet
of c that has not been granted. Packets of c already granted are sent to
the end. ``output_regs_idle[c]`` is driven from a flop and reports the
clock before. It is low in the clock after any clock in which such a packet
is held, an item of an earlier epoch of c is held in the input register, or
such an item is presented on ``rs_output_item``. The last term covers the
item that enters the input register in the clock of the report. From the
clock after the one with ``regs_restart[c]`` on, a high
``output_regs_idle[c]`` therefore means that the unit holds nothing of an
earlier epoch of c in that same clock. A reset empties every slot, ends the
packet on the bus without its remaining beats, and holds ``axis_tvalid`` low.
A packet whose byte 0 arrives in the first clock after reset is stored
normally.
