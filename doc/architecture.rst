================================
Sivakasi-DEMOD microarchitecture
================================

.. sectnum::

.. contents::
   :depth: 2

Chain
-----

The tuner runs one channel per carrier at the input rate. Every unit after it
is shared: it holds one context per carrier and processes items that carry
their carrier number and epoch. The units are listed below in signal order,
with the highest item rate that each must accept. The rates behind carrier
recovery are those of 80 Msym/s of 8PSK at rate 7/8, the heaviest case of the
unit rate table of the specification.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Function
     - Items per clock, all carriers
   * - svk_tuner
     - NCOs, complex mixers, five-stage CIC decimators, gain normalization
     - 1 input sample
   * - svk_filter_engine
     - Halfbands, droop compensator and matched filter on 96 multipliers
     - 2 input samples
   * - svk_timing
     - Farrow interpolator, Gardner detector, PI loop, interval controller
     - 1 matched-filter sample
   * - svk_acq
     - Nonlinearity, 1,024-point FFT, accumulation, peak search
     - symbols of one carrier at a time
   * - svk_burst
     - Unique-word correlator, local maximum, preamble estimators
     - 0.48 interpolants of waiting burst carriers
   * - svk_carrier
     - AGC, derotator, Costas loop, lock, MER and noise, soft quantizer
     - 0.24 symbols
   * - svk_resolver
     - Syndrome weights per map and puncturing phase, selection
     - 0.72 code bits
   * - svk_viterbi
     - Depuncturing, 64-state ACS, traceback
     - 0.63 trellis steps
   * - svk_framer
     - Sync search, descrambler, deinterleaver
     - 0.63 bits
   * - svk_rs_decoder
     - Syndromes, Berlekamp-Massey, Chien search, Forney
     - 0.079 bytes
   * - svk_output
     - Packet buffers, packet arbiter, AXI4-Stream
     - 1 byte
   * - svk_regs
     - APB4 registers, shadow parameters, restart, status, counters
     - APB

8PSK is part of every build and adds no build parameter. Carrier recovery
decides on the eight points and sends a soft item of six soft values per
symbol (``svk_soft_item_t``). BPSK, QPSK and OQPSK use slot 0 for I and slot 1
for Q and leave the others zero. 8PSK fills slots 0 to 2 with the triple T0
(s0, s1, s2) of the derotated symbol and slots 3 to 5 with the triple T45 of
the symbol turned by -45 degrees. The resolver picks one triple and its
permutation per hypothesis, so the units after it see code bits as for the
other modulations.

Streams and contexts
--------------------

Every stream between units is valid/ready, except the tuner outputs and the
Reed-Solomon decoder output, which cannot stall and carry a valid only. Each
item carries a tag of the carrier number and a 2-bit epoch. The register file
increments a carrier's epoch at every restart and pulses a restart line for
that carrier. A unit then invalidates the carrier's context word by word,
drops the carrier's stored items, discards arriving items with a stale epoch
and writes a context back only for items of the current epoch. Each unit
reports per carrier when it holds no item of an old epoch, and the register
file shows the carrier busy until every unit has reported. Contexts that
exceed 4,096 bits are kept in RAM behind the wrappers, with a valid flop per
carrier and word, so nothing depends on RAM contents after reset.

Timing budget
-------------

The block runs on one clock of 3,000 ps (333.33 MHz), and timing is closed unit
by unit. A unit synthesized or laid out alone sees every data input arrive
1,500 ps after the clock edge and must deliver every output 1,500 ps before
the next edge. A path from a flop in one unit to a flop in another thus has
half the period on each side of the boundary, so two units that each meet the
budget also meet the clock across it. Paths that start and end in one unit
have the full period. The table gives the budget of each kind of path.

.. list-table:: Path budgets in a unit run
   :header-rows: 1

   * - Path
     - Budget
   * - Flop to flop inside the unit
     - 3,000 ps
   * - Input port to flop
     - 1,500 ps
   * - Flop to output port
     - 1,500 ps
   * - Input port to output port
     - 0 ps

A combinational path from an input to an output of the same unit has no
budget, so every such path (a ready that follows the downstream ready, for
example) must pass through a flop. The unit runs use the same SDC as the full
build with the two boundary delays raised from 600 ps to 1,500 ps
(``SVK_IO_DELAY`` in the flow configuration). ``rst_n`` is asynchronous and
feeds only the reset synchronizer, so it is a false path. In a unit run the
same port carries the synchronized reset, and the timed-reset layout variant
(``make pnr PNR_RESET_TIMED=1``) keeps its input delays of 1,500 ps and 0 ps
instead of the false path, so recovery and removal at the unit flops are
timed after the reset net has been buffered.

The port delays of a unit run are referred to a virtual clock
(``clk_boundary``) whose source latency is 200 ps, and until its own tree is
built the unit's clock carries the same latency as an ideal figure. The
figure stands for the insertion delay that the flops on the far side of the
boundary see. It lies between the tree latencies of the framer, RS decoder
and register file after clock tree synthesis at two carriers, which are 137
to 187 ps at the fast corner and 211 to 262 ps at the slow corner (``make
pnr`` reports them for every unit as ``BC_clock_latency_ps`` and
``WC_clock_latency_ps``). Minimum delays refer to the same clock and are
0 ps on inputs and outputs alike. An output of unit A then must not change
before the boundary instant, and an input of unit B is taken to change no
earlier than that instant, so the two hold checks meet there. The full-chip
SDC keeps its own port delays against ``clk``.

The latency of the virtual clock and of each unit's own tree cancel when two
unit runs are put together. For a path from unit A to unit B, where the chip
clock reaches the clock pin of A at C\ :sub:`A` and that of B at C\ :sub:`B`,
the chip's setup slack is the sum of the two units' setup slacks at the
boundary plus C\ :sub:`B` - C\ :sub:`A`, and its hold slack is the sum of
the two hold slacks plus C\ :sub:`A` - C\ :sub:`B`. Integration must
therefore deliver the clock to the clock pins of neighbouring units with a
skew below the smaller of these sums. A balanced chip tree with zero skew
between unit clock pins meets the budget, and each unit's own tree may be as
deep as its run has built it. The figure of 200 ps only sets how the budget
of each side is shared between the unit's tree and its logic.

The budget composes only if nothing lies between the units. ``svk_demod_top``
therefore contains the unit instances, their connections and the reset
synchronizer, and no other logic. A term that combines the outputs of several
units is formed in the unit that receives it. The AND of the nine idle flags,
for example, is placed in ``svk_regs``, which takes one idle input per unit.

Hard macros and unit models
---------------------------

The tap multiplier (``svk_engine_multiplier`` at its default widths, 19 by 18
bits) is hardened once by ``make harden-multiplier``. The block is
synthesized, placed and routed alone, and OpenSTA writes a timing model per
corner from its synthesized netlist, as cell ``svk_engine_tap_multiplier``.
The abstract and the layout come from the routed block. The block is routed
on M2 to M5, because its abstract obstructs every layer that its routing uses
and the parent must reach its M5 power rails from M6. Every run whose top
contains the filter engine maps each tap multiplier instance onto this cell
during elaboration and reads the model, the abstract and the layout. The two
output gain multipliers of the matched filter are 18 by 18 bits and stay in
the engine's own logic. The multiplier has no flops, so its arcs run from the
presum and coefficient flops to the product flops within one period.

``make synth-models`` times the full build in the same way one level up.
Each unit is synthesized alone, OpenSTA writes its timing model, and the top
is synthesized with every unit as a black box and timed with the full-chip
constraints against the unit models. This times every path between units and
at the chip ports. Paths inside a unit are timed by the unit's own run.

Gate-level reset check
----------------------

``make gls`` simulates a synthesized netlist of ``GLS_TOP`` (the full build or
one unit, at two carriers) in Icarus with the ASAP7 cell models, the macro
models of ``rtl/common/asap7`` and the netlist of the hardened multiplier.
Every flop and RAM word starts unknown. The testbench holds every input idle
(valid low, ready high, data zero), releases reset and then checks at every
clock that each control output and each valid, ready and idle net of the
netlist top is known.

Memories
--------

Every memory sits behind ``svk_ram_1r1w`` or ``svk_ram_1rw``. In simulation the
wrappers are behavioural and start with unknown contents. For synthesis an
array over 4,096 bits is tiled onto the ASAP7 platform macros and a smaller one
stays in flops.

.. include:: architecture/memories.rst

.. include:: architecture/regs.rst

.. include:: architecture/tuner.rst

.. include:: architecture/engine.rst

.. include:: architecture/timing.rst

.. include:: architecture/acq.rst

.. include:: architecture/carrier.rst

.. include:: architecture/resolver.rst

.. include:: architecture/viterbi.rst

.. include:: architecture/framer.rst

.. include:: architecture/rs.rst

.. include:: architecture/output.rst

.. include:: architecture/burst.rst
