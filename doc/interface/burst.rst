Burst mode
----------

Burst mode serves return links, in which a carrier holds short bursts from
many terminals separated by idle time. Each burst opens with a known preamble,
a unique word followed by a tail. A new unit, svk_burst, watches the
interpolants of every burst carrier that waits for a burst, detects the
unique word, and estimates timing, frequency, phase, amplitude and noise from
it. Timing recovery applies the timing estimate as one step and carrier
recovery takes the other estimates as preloads, so both loops are settled
before the first payload symbol. The preamble also fixes the absolute phase
and the start of the code, so a burst carrier needs no FFT acquisition, no
resolver search and no frame sync hunt. Burst mode is selected per carrier by
the BURST field beside MODULATION and adds no build parameter.

This chapter specifies burst mode for the next release. The RTL of release 1.1
does not contain burst mode: svk_burst does not exist, the other units ignore
the burst fields, and the registers of section 8 are not mapped.

BPSK, QPSK and 8PSK are allowed in burst mode at every code rate. OQPSK is
not, because its half-symbol rail offset and its open timing loop do not suit
a feedforward timing estimate, and a START of an OQPSK burst carrier is
refused.

1. Burst format
~~~~~~~~~~~~~~~

1.1 Parts
^^^^^^^^^

A burst is the sequence of symbols in the table below. Symbols are numbered
k = 0, 1, 2, ... from the first symbol of the unique word. Every symbol is a
point of the carrier's constellation, so the preamble has the power of the
payload, and the whole burst is shaped by the root-raised-cosine filter of
the framing chapter.

.. list-table:: Parts of a burst
   :header-rows: 1

   * - Part
     - Symbols k
     - Length
     - Content
   * - Unique word
     - 0 to 63
     - 64
     - s(k) p0
   * - Tail
     - 64 to 95 (tail symbol t = k - 64)
     - 32
     - s(k) p0, known to the receiver and never decoded
   * - Payload
     - 96 to 95 + NS (payload symbol n = k - 96)
     - NS
     - N packets, coded as in section 1.4

A burst may start at any time. The unique word of the next burst of the same
carrier may begin in the symbol after the last payload symbol, k = 96 + NS.
A unique word that begins before the previous burst of the same carrier has
ended is not seen.

1.2 Unique word and tail
^^^^^^^^^^^^^^^^^^^^^^^^

The preamble is antipodal. Its signs s(k) come from a differential bit
sequence b(n), n = 0 to 94, which is an m-sequence of period 63:

* b(0) to b(5) = 0, 1, 1, 1, 1, 1
* b(n) = b(n - 1) XOR b(n - 6) for n = 6 to 94 (generator 1 + x + x^6 in
  delay notation)
* s(0) = +1 and s(k) = s(k - 1) (1 - 2 b(k - 1)) for k = 1 to 95

The differential product d(k) = s(k) s(k - 1) = 1 - 2 b(k - 1) is therefore
the m-sequence for k = 1 to 63, and the tail continues it with the same
period, d(k + 63) = d(k). The 63 products that a unique word window sees
correlate to 63 with the reference at the unique word and to exactly -1 at
each of the 32 window positions that follow it, because the window then
holds a cyclic shift of the m-sequence. Towards the symbols before the burst
the aperiodic sidelobes of this seed are at most 6. The script
``scripts/burst_sequences.py`` prints the sequences below and the payload
lengths of section 1.5.

The bits b(0) to b(62) are::

  011111101010110011011101101001001110001011110010100011000010000

The signs s(k) are listed below, + for +1 and - for -1, 32 symbols to a line
with the first k of each line at its left.

.. list-table:: Preamble signs
   :header-rows: 1

   * - k
     - s(k) to s(k + 31)
   * - 0
     - ``++-+-+-++--++-+++-++-+--+--+++--``
   * - 32
     - ``-+-++++--+-+---++----+-----+++++``
   * - 64 (tail 0 to 31)
     - ``+-+-+-++--++-+++-++-+--+--+++---``

1.3 Preamble point
^^^^^^^^^^^^^^^^^^

The point p0 is the point of the all-zero label in the map of the framing
chapter, and -p0 is its antipode. The table gives both.

.. list-table:: Preamble points
   :header-rows: 1

   * - Modulation
     - p0 (I, Q)
     - Label of p0
     - -p0 (I, Q)
     - Label of -p0
   * - BPSK
     - (+1, 0)
     - 0
     - (-1, 0)
     - 1
   * - QPSK
     - (+1, +1)
     - 00
     - (-1, -1)
     - 11
   * - 8PSK
     - (0.9239, 0.3827), point 0 at pi/8
     - 000
     - (-0.9239, -0.3827), point 4
     - 110

The preamble of every modulation thus lies on one line through the origin at
the angle theta0 of p0, which is 0 for BPSK, pi/4 for QPSK and pi/8 for
8PSK. The estimators of section 3 remove theta0, so the carrier phase they
report is that of the constellation's own map.

1.4 Payload
^^^^^^^^^^^

The payload carries N packets (BURST.PACKETS, 1 to 16) coded as in the
framing chapter, with the changes below. Every burst is coded on its own, so
no state passes from one burst to the next.

1. Packet 0 of the burst opens a group of eight, so its sync byte is 0xB8,
   and packets 8 to 15 form a second group that opens with 0xB8 in packet 8.
   The Reed-Solomon code is unchanged.
2. There is no interleaver. The scrambler runs on the codeword stream, is
   loaded at the 0xB8 sync byte of packet 0 and again at that of packet 8,
   and otherwise runs as the framing chapter states.
3. The encoder starts in state 0 at the first bit of packet 0. After the last
   bit of packet N - 1, six zero input bits terminate the code, so the
   encoder returns to state 0.
4. Puncturing starts at phase 0 (X1 of the table of puncturing orders) on the
   first bit of packet 0. If the termination ends inside a puncturing period,
   the period is completed with zero input bits, which are encoded and sent.
5. Code bits are mapped from the first payload symbol on, the first code bit
   on I for BPSK and QPSK and as c0 for 8PSK. If the last symbol is not full,
   its remaining code bits are zero (fill bits), which are not encoded.

The payload is therefore S = 1632 N + 6 + Z trellis steps, where Z (0 to
P - 1) completes the last of the puncturing periods of P steps, and
S x L / P code bits, where L is the number of code bits of a period. Fill
bits, termination and completion steps are not packets and are never
delivered.

1.5 Payload length
^^^^^^^^^^^^^^^^^^

With P and L of the code rate and m code bits per symbol (1 for BPSK, 2 for
QPSK, 3 for 8PSK), the payload length in symbols is

  NS = ceil(L x ceil((1632 N + 6) / P) / m)

.. list-table:: Code constants
   :header-rows: 1

   * - Rate
     - P, steps a period
     - L, code bits a period
   * - 1/2
     - 1
     - 2
   * - 2/3
     - 2
     - 3
   * - 3/4
     - 3
     - 4
   * - 5/6
     - 5
     - 6
   * - 7/8
     - 7
     - 8

The register file computes NS at START without a divider. Each quotient
ceil(x / n) is formed as floor((x + n - 1) x V(n) / 2^20) with the table
V(n) = ceil(2^20 / n) below. The first quotient has n = P and x = 1632 N + 6,
and the second has n = m and x = L times the first quotient. Both are exact
over the whole range of N, because every x is below 2^16, so the table error
adds less than 1/16 to a quotient whose fraction is at most 6/7.

.. list-table:: Reciprocal table V(n)
   :header-rows: 1

   * - n
     - V(n)
   * - 1
     - 0x100000
   * - 2
     - 0x080000
   * - 3
     - 0x055556
   * - 5
     - 0x033334
   * - 7
     - 0x024925

NS is at most 52,236 (16 packets of BPSK at rate 1/2) and fits 16 bits. The
table below gives NS for one, three and sixteen packets.

.. list-table:: Payload length NS, examples
   :header-rows: 1

   * - Modulation
     - N
     - 1/2
     - 2/3
     - 3/4
     - 5/6
     - 7/8
   * - BPSK
     - 1
     - 3,276
     - 2,457
     - 2,184
     - 1,968
     - 1,872
   * - BPSK
     - 3
     - 9,804
     - 7,353
     - 6,536
     - 5,886
     - 5,608
   * - BPSK
     - 16
     - 52,236
     - 39,177
     - 34,824
     - 31,344
     - 29,856
   * - QPSK
     - 1
     - 1,638
     - 1,229
     - 1,092
     - 984
     - 936
   * - QPSK
     - 3
     - 4,902
     - 3,677
     - 3,268
     - 2,943
     - 2,804
   * - QPSK
     - 16
     - 26,118
     - 19,589
     - 17,412
     - 15,672
     - 14,928
   * - 8PSK
     - 1
     - 1,092
     - 819
     - 728
     - 656
     - 624
   * - 8PSK
     - 3
     - 3,268
     - 2,451
     - 2,179
     - 1,962
     - 1,870
   * - 8PSK
     - 16
     - 17,412
     - 13,059
     - 11,608
     - 10,448
     - 9,952
