======================================
Sivakasi-DEMOD interface specification
======================================

.. sectnum::

.. contents::
   :depth: 2

Design
------

Sivakasi-DEMOD receives one wideband complex baseband stream at the clock rate
and decodes up to NUM_CARRIERS carriers from it. Each carrier is BPSK, QPSK,
OQPSK or 8PSK at 0.25 to 40 Msym/s, protected by a punctured K = 7 convolutional code
and a shortened RS(204,188) code, and leaves the block as 188-byte packets on
AXI4-Stream with its carrier number in TID. The aggregate symbol rate of all
running carriers is at most 80 Msym/s. Software configures each carrier over
APB4 and starts it. The block finds the carrier frequency, recovers timing and
phase, resolves the phase ambiguity on the inner code and delivers corrected
packets without any further help.

This specification describes version 1.2 of the block, whose VERSION register
reads 0x00010002.

One clock (``clk``) drives the whole block, including APB. The nominal clock is
333.33 MHz, and the complex input sample rate Fs equals the clock frequency.

The build parameters are given in the table below.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - NUM_CARRIERS
     - 1 to 16
     - 16
     - Carriers decoded in parallel
   * - INPUT_WIDTH
     - 12 to 16
     - 14
     - Width of adc_i and adc_q
   * - SOFT_WIDTH
     - 3 to 5
     - 4
     - Width of the soft decisions into the Viterbi decoder

Ports
-----

The top level ``svk_demod_top`` has the ports below. Every input is sampled and
every output is driven on the rising edge of ``clk``, except ``rst_n``.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - clk
     - in
     - 1
     - Clock, equal to the input sample rate Fs
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low
   * - adc_valid
     - in
     - 1
     - Input sample valid
   * - adc_i, adc_q
     - in
     - INPUT_WIDTH
     - Input sample, two's complement
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1
     - APB4 control
   * - apb_paddr
     - in
     - 16
     - Byte address, word aligned
   * - apb_pwdata
     - in
     - 32
     - Write data
   * - apb_pstrb
     - in
     - 4
     - Write strobes
   * - apb_pprot
     - in
     - 3
     - Ignored
   * - apb_prdata
     - out
     - 32
     - Read data
   * - apb_pready, apb_pslverr
     - out
     - 1
     - Transfer done and transfer refused
   * - axis_tvalid, axis_tlast
     - out
     - 1
     - AXI4-Stream valid and last byte of a packet
   * - axis_tready
     - in
     - 1
     - AXI4-Stream ready
   * - axis_tdata
     - out
     - 8
     - Packet byte
   * - axis_tid
     - out
     - 4
     - Carrier number
   * - axis_tuser
     - out
     - 1
     - Packet failed Reed-Solomon decoding
   * - axis_carrier_ready
     - in
     - NUM_CARRIERS
     - Bit c set: the sink of carrier c can take a whole packet
   * - irq
     - out
     - 1
     - Level interrupt

Reset
-----

``rst_n`` is asserted asynchronously and released synchronously through a
two-stage synchronizer, so the block leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises. While reset is asserted, and until it has been
released internally, ``apb_pready`` and ``axis_tvalid`` are low and
``adc_valid`` is ignored, so no port accepts or offers a transfer. A transfer
that is in progress when reset is asserted is abandoned. Reset returns every
register to its reset value, stops every carrier and discards every sample,
symbol and packet held in the block. The first APB access may start in the
first cycle after the internal release, and input samples are taken from that
cycle on. The block has one clock domain, so no reset applies to a part of it.
A restart of one carrier, described in the register chapter, is the only
partial reset.

Input stream
------------

An input sample is taken in every clock in which ``adc_valid`` is high. The
numerically controlled oscillators and the decimator integrators advance only
on valid samples, so gaps in the stream stretch time for every carrier alike.
The stream cannot be stalled.

Output stream
-------------

Packets leave on AXI4-Stream, one byte per transfer, whole. Byte 0 of every
packet is the sync byte 0x47 and ``axis_tlast`` is high on byte 188. ``axis_tid``
holds the carrier number and ``axis_tuser`` is high for every byte of a packet
that failed Reed-Solomon decoding. Packets of one carrier leave in the order in
which they were received. Packets of different carriers are interleaved at
packet boundaries only.

The block starts a packet of carrier c only while ``axis_carrier_ready[c]`` is
high, which tells it that the sink of that carrier can take the whole packet.
Once a packet has started, ``axis_tvalid`` stays high until its last byte has
been transferred, and a low ``axis_tready`` only delays it. A carrier whose sink
stays unready keeps its packets in its own buffer and drops whole packets when
that buffer is full. It never delays another carrier. The ``axis_tready`` input
is shared, so a sink that holds it low in the middle of a packet stalls every
carrier for that time, and sinks must not do so for longer than the buffers
allow.

Decimation plan
---------------

Each carrier is decimated by D = R x 2^h, where R (2 to 64) is the CIC ratio
and h (0 to 3) is the number of halfband stages. The matched filter then runs
at s = Fs / (Rs x D) samples per symbol, and s must lie in [2, 4]. A suitable D
exists for every symbol rate from 0.25 to 40 Msym/s, for example D = 512 at
0.25 Msym/s (s = 2.6) and D = 4 at 40 Msym/s (s = 2.08). Software chooses R
and h, writes the coefficient sets and programs the nominal timing step
W = 2 / s. The register file refuses a start that would overload a shared unit.
The rules and their arithmetic are given in the register chapter.

Unit rates
----------

The rate rules bound the symbol rate alone, so the load on the units behind
carrier recovery depends on the modulation of each carrier. The table below
gives the highest load of each unit at 80 Msym/s in aggregate and
Fs = 333.33 MHz, with every carrier of the one modulation and the per-bit
units at rate 7/8. A carrier contributes its own share whatever the others
run, so the 8PSK column bounds every mix of modulations.

.. list-table:: Highest unit loads, per clock
   :header-rows: 1

   * - Unit
     - Quantity
     - BPSK
     - QPSK, OQPSK
     - 8PSK
   * - Carrier recovery
     - Symbols
     - 0.24
     - 0.24
     - 0.24
   * - Resolver
     - Code bits
     - 0.24
     - 0.48
     - 0.72
   * - Resolver symbol register
     - Clocks in use (1, 2 and 4 clocks a symbol)
     - 0.24
     - 0.48
     - 0.96
   * - Viterbi decoder
     - Trellis steps
     - 0.21
     - 0.42
     - 0.63
   * - Framer
     - Bits
     - 0.21
     - 0.42
     - 0.63
   * - RS decoder
     - Codeword bytes
     - 0.026
     - 0.053
     - 0.079

One carrier of 40 Msym/s brings half of each figure (0.315 trellis steps per
clock for 8PSK at rate 7/8). The Viterbi decoder must sustain 1.25 times the
8PSK figure, 0.79 steps per clock. Its capacity and the bound on its input
buffers are given in the Viterbi decoder chapter (section 5, Flow control and
capacity).

.. include:: interface/framing.rst

.. include:: interface/tuner.rst

.. include:: interface/engine.rst

.. include:: interface/timing.rst

.. include:: interface/acq.rst

.. include:: interface/carrier.rst

.. include:: interface/resolver.rst

.. include:: interface/viterbi.rst

.. include:: interface/framer.rst

.. include:: interface/rs.rst

.. include:: interface/output.rst

.. include:: interface/regs.rst

.. include:: interface/burst.rst
