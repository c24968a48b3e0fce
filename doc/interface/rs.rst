RS decoder
----------

svk_rs_decoder corrects the RS(204,188) codewords of every carrier and sends
the 188-byte packets to the output stage. The code is the one defined in the
framing chapter. Each carrier has two codeword buffers, and the decoding
chain is shared by all carriers in codeword order.

1. Input
~~~~~~~~

Each item on ``framer_rs`` is one codeword byte, and ``first`` marks byte 0.
A codeword of a carrier is the byte with ``first`` set and the 203 bytes of
that carrier that follow it. A byte with ``first`` set that arrives before the
previous codeword of its carrier is complete discards that partial codeword
and starts a new one in the same buffer. Bytes without ``first`` that arrive
outside a codeword are discarded. Items of a disabled carrier, items of an
earlier epoch and items that arrive in the clock of their carrier's restart
are accepted and discarded.

``framer_rs_ready`` is low only for a byte with ``first`` set whose carrier has
no codeword in progress and both buffers occupied. A buffer is occupied from
the byte 0 of its codeword until the last byte of the packet has been read
for output. The chain frees one buffer about every 210 clocks, so ready falls
only if a carrier starts a third codeword while two of its own wait. At the
specified aggregate rate of 0.0525 bytes per clock a carrier takes at least
3,886 clocks to send a codeword, in which time the chain completes more than
18 codewords. Ready can therefore fall only when 18 or more codewords wait
ahead of the carrier's older codeword, which needs a burst above the
specified rate from the framer.

2. Decoding
~~~~~~~~~~~

The syndromes are S_i = r(alpha^i) for i = 0 to 15, with byte 0 as the
coefficient of x^203. The error locator comes from the Berlekamp-Massey
recursion, and errors are located and valued over the 204 sent positions
(Chien search and Forney). A codeword is uncorrectable in any of these cases:

* the recursion gives a register length L above 8
* the degree of the locator differs from L
* the number of locator roots among the 204 positions differs from L
* a root is repeated

Otherwise the L errors are corrected, parity bytes included. A codeword that
is within distance 8 of a codeword other than the one sent is corrected to
that codeword, as any bounded-distance decoder does. The result equals the
reedsolo decoder (nsym 16, fcr 0, prim 0x11D, generator 2, 51 zero bytes
prepended) whenever reedsolo corrects no position in the zero prefix.

3. Output
~~~~~~~~~

The packet of a codeword leaves on ``rs_output`` as 188 items in 188
consecutive clocks, with ``first`` on byte 0, ``last`` on byte 187 and
``uncorrectable`` on every byte. Packets leave in the order in which their
codewords completed, across all carriers, and never interleave. Byte 0 is
always 0x47. The other bytes are the corrected bytes, or the bytes as
received when the codeword is uncorrectable. The stream has no ready, and at
least one clock separates two packets.

4. Events
~~~~~~~~~

Both events are issued in the clock of the packet's first byte, so a packet
purged by a restart is never counted.

.. list-table:: Events
   :header-rows: 1

   * - Output
     - Meaning
   * - ``rs_regs_corrected_valid``, ``rs_regs_corrected``
     - The packet was corrected. ``count`` is L (1 to 8), the number of
       codeword bytes corrected, parity included, and ``carrier`` its carrier
   * - ``rs_regs_uncorrectable[c]``
     - The packet is uncorrectable

5. Restart
~~~~~~~~~~

A restart of carrier c discards its partial codeword, frees both of its
buffers and purges its codewords from the queue and from every stage of the
chain in the same clock. A packet of c being sent stops, and no byte of an
earlier epoch of c leaves after the clock of the restart.
``rs_regs_idle[c]`` is driven from a flop and reports the clock before. It is
low in the clock after the restart clock when the unit held such items then,
and in the clock after any clock in which a byte of an earlier epoch of c is
presented on ``framer_rs_item``. The decoder reads no field of the parameter set.
