Framing
-------

The transmitter described here is the one that the receiver inverts. Every
bit order is stated, so a model written from this section produces a stream
that the block decodes bit for bit.

Packets and groups
~~~~~~~~~~~~~~~~~~

A packet is 188 bytes, and byte 0 is the sync byte 0x47. Packets are sent in
groups of eight. The transmitter replaces the sync byte of the first packet of
each group by 0xB8 before any further coding, so the Reed-Solomon parity of
that packet covers 0xB8. The receiver delivers every packet with 0x47 as byte
0.

Reed-Solomon code
~~~~~~~~~~~~~~~~~

The outer code is RS(204,188), shortened from RS(255,239) over GF(256). The
field polynomial is x^8 + x^4 + x^3 + x^2 + 1 (0x11D) and the primitive
element is alpha = 0x02. The generator polynomial is
g(x) = (x - alpha^0)(x - alpha^1) ... (x - alpha^15). The code is systematic.
A codeword is the 188 packet bytes followed by 16 parity bytes, and byte 0 of
the codeword is the coefficient of x^203. Shortening prepends 51 zero bytes
that are never sent. This is the convention of the reedsolo package with
``nsym = 16``, ``fcr = 0``, ``prim = 0x11d`` and ``generator = 2``.

Convolutional interleaver
~~~~~~~~~~~~~~~~~~~~~~~~~

The interleaver has 12 branches and 17-byte cells. Byte k of the continuous
codeword stream (k counted from the first byte sent after reset) enters branch
k mod 12, and branch j delays it by 17 j branch-12 periods, that is by 17 j x
12 bytes of the stream. Because 204 = 12 x 17, every codeword starts on branch
0, so sync bytes pass undelayed and stay 204 bytes apart in the interleaved
stream. The delay cells of the transmitter hold 0x00 at start. The
deinterleaver branch j delays by 17 (11 - j) branch periods, so the total
delay is 11 x 17 x 12 = 2,244 bytes on every branch.

Scrambler
~~~~~~~~~

The scrambler runs on the interleaved stream. Its generator is
1 + x^14 + x^15, a 15-bit shift register r1 to r15. At each step the output
bit is r14 XOR r15, the register shifts by one place towards r15 and the
output enters r1. The register is loaded with r1 ... r15 = 100101010000000 at
every 0xB8 sync byte, which is sent in clear and does not step the register.
The first output bit after the load applies to the most significant bit of the
byte that follows the 0xB8 byte, and the register then steps eight times for
every byte of the group. The register keeps stepping through the seven 0x47
sync bytes of the group, whose bits are sent in clear with that output unused.
Every other byte is XORed with the register output, most significant bit
first.

Convolutional code and puncturing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bytes enter the encoder most significant bit first. The encoder is K = 7 with
two outputs, X from the generator 171 octal and Y from 133 octal. The most
significant generator bit taps the current input bit and the least
significant one taps the input bit six steps earlier. The encoder state is
zero at start and the code runs continuously, with no tail.

Each step yields the pair X_k Y_k. The punctured stream sends, per puncturing
period, the bits below in the order given. The first period starts with the
first encoded step after reset.

.. list-table:: Puncturing orders
   :header-rows: 1

   * - Rate
     - Steps per period
     - Serial order
   * - 1/2
     - 1
     - X1 Y1
   * - 2/3
     - 2
     - X1 Y1 Y2
   * - 3/4
     - 3
     - X1 Y1 Y2 X3
   * - 5/6
     - 5
     - X1 Y1 Y2 X3 Y4 X5
   * - 7/8
     - 7
     - X1 Y1 Y2 Y3 Y4 X5 Y6 X7

Mapping
~~~~~~~

MODE.MODULATION selects the map. BPSK carries one code bit per symbol on I,
with Q = 0. QPSK and OQPSK carry two consecutive code bits of the serial
stream per symbol, the first on I and the second on Q. Bit 0 maps to +1 and
bit 1 to -1 on each rail. OQPSK delays the Q rail by half a symbol.

8PSK (MODULATION = 3) carries three consecutive code bits c0, c1 and c2 of the
serial stream per symbol, c0 first, which form the label 4 c0 + 2 c1 + c2.
Point k, for k from 0 to 7, lies at the angle (2k + 1) pi/8 with unit
amplitude and carries the label k XOR (k >> 1). The map is a Gray map, as the
table below shows. Bit c0 is 1 in the lower half plane, c1 is 1 in the left
half plane and c2 is 1 where abs(Q) > abs(I). Label 000 sits at pi/8, next to
the QPSK point of the bit pair 00.

.. list-table:: 8PSK points
   :header-rows: 1

   * - Point k
     - Angle
     - I
     - Q
     - Label c0 c1 c2
   * - 0
     - pi/8 (22.5 degrees)
     - 0.9239
     - 0.3827
     - 000
   * - 1
     - 3 pi/8 (67.5 degrees)
     - 0.3827
     - 0.9239
     - 001
   * - 2
     - 5 pi/8 (112.5 degrees)
     - -0.3827
     - 0.9239
     - 011
   * - 3
     - 7 pi/8 (157.5 degrees)
     - -0.9239
     - 0.3827
     - 010
   * - 4
     - 9 pi/8 (202.5 degrees)
     - -0.9239
     - -0.3827
     - 110
   * - 5
     - 11 pi/8 (247.5 degrees)
     - -0.3827
     - -0.9239
     - 111
   * - 6
     - 13 pi/8 (292.5 degrees)
     - 0.3827
     - -0.9239
     - 101
   * - 7
     - 15 pi/8 (337.5 degrees)
     - 0.9239
     - -0.3827
     - 100

Every code rate is allowed with every modulation. The groups of two or three
code bits run on across puncturing periods and across packets, so a packet's
code bits need not start at a symbol boundary. The first symbol after reset
starts with the first code bit of the serial stream. Packets, groups, the
Reed-Solomon code, the interleaver and the scrambler are the same for every
modulation. Symbols are shaped by a root-raised-cosine filter of the
programmed roll-off.

Soft decisions
~~~~~~~~~~~~~~

Soft decisions inside the block are two's complement values of SOFT_WIDTH bits.
A value v stands for (v + 1/2) times the quantizer step, so the levels are
symmetric about zero and none of them is an erasure. A value of zero or more
means that code bit 0 is the more likely. Carrier recovery gives one soft
value per code bit for BPSK, QPSK and OQPSK, and two triples per 8PSK symbol,
which the carrier recovery chapter defines.
