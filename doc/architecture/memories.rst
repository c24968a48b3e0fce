Memories
--------

Every RAM of the block is an instance of one of two wrappers,
``svk_ram_1r1w`` (one read port and one write port) and ``svk_ram_1rw`` (one
port). Each wrapper has two views. The behavioural view is the default and is
what simulation, lint and the elaboration check read. The synthesis scripts
define ``SVK_ASAP7_MACROS``, which maps every array of more than 4,096 bits
onto ASAP7 macros. Arrays of 4,096 bits or less are flops in both views unless
the instance sets FORCE_MACROS, which places a smaller array on macros in the
synthesis view where the macros take less area than the flops (section 6).
The per-carrier context stores of carrier and timing recovery are built on
``svk_ram_1r1w`` by one shared module, ``svk_context_store`` (section 7).
The two views behave identically at the wrapper ports, including the
read-during-write bypass.

1. Wrapper behaviour
~~~~~~~~~~~~~~~~~~~~

The table gives the port behaviour that both views share. Contents are
undefined after power-up and reset, and no wrapper clears itself.

.. list-table:: Wrapper behaviour
   :header-rows: 1

   * - Wrapper
     - Read
     - Same address written and read in one clock
   * - ``svk_ram_1r1w``
     - ``read_data`` one clock after ``read_enable``, held until the next read
     - Old word when BYPASS = 0, the word being written when BYPASS = 1
   * - ``svk_ram_1rw``
     - ``read_data`` one clock after ``enable`` with ``write_enable`` low,
       held through write and idle clocks
     - Not possible (one access per clock)

Addresses must be below DEPTH. In the macro view an address past DEPTH can
reach the padding rows of the last macro, so the bound checkers assert the
range on every access.

2. Macro mapping
~~~~~~~~~~~~~~~~

An array of DEPTH x WIDTH bits, or each part of a split array (below), is
tiled with ROWS by COLUMNS macros of one type (D words of W bits). Rows are
selected by the upper address bits, every row of a column receives the same
slice of the write data, and unused bits of the last column are never written
or read. A read enables only the addressed
row, and the row number is registered with the read so that the output
multiplexer follows the macro read latency of one clock.

A 1R1W array whose words are narrow is also folded: FOLD words (a power of two
up to 64) share one macro word, the low FOLD_BITS address bits select the lane
and the register-file write mask writes that lane alone. Every lane carries
the write data, and the lane number is registered with the read like the row.
Single-port macros have no write mask, so 1RW arrays are never folded. With
the fold, ROWS = ceil(ceil(DEPTH / FOLD) / D) and
COLUMNS = ceil(WIDTH x FOLD / W).

The width can also be split in two parts: whole columns of one macro type
for the lower bits, and the remaining upper bits as a second array with its
own type and fold. Both parts share the address and the read register timing.

The type, fold and split are chosen at elaboration by the functions of
``svk_ram_pkg``, which both wrappers share with the macro table below.
``svk_ram_1r1w`` uses the 1R1W register-file macros and ``svk_ram_1rw`` the
single-port macros. For each
part the wrapper picks, among the types of its class and the folds that fit one
macro word, the least total footprint,
ROWS x COLUMNS x (x + 4 um) x (y + 4 um), where x by y is the macro outline in
its LEF file and 2 um is the placement halo on each side. A tie goes to the
choice with fewer macros, then to the earlier type in the table below and the
smaller fold. A split is used only when its two parts together have a smaller
footprint (or, at equal footprint, fewer macros) than the best single choice,
and the first split type in table order wins a tie. The footprint counts the
halo because many small macros cost more floor than their cell area suggests.

.. list-table:: Macros and footprints
   :header-rows: 1

   * - Class
     - Macro
     - Words x bits
     - Outline (um)
     - Footprint (um^2)
   * - 1R1W
     - ``fakeregfile_128x64``
     - 128 x 64
     - 8.36 x 33.60
     - 464.7
   * - 1R1W
     - ``fakeregfile_64x64``
     - 64 x 64
     - 8.36 x 28.00
     - 395.5
   * - 1R1W
     - ``fakeregfile_32x46``
     - 32 x 46
     - 6.08 x 16.80
     - 209.7
   * - 1RW
     - ``fakeram7_128x64``
     - 128 x 64
     - 16.72 x 21.60
     - 530.4
   * - 1RW
     - ``fakeram7_2048x39``
     - 2,048 x 39
     - 20.33 x 166.60
     - 4,150.7
   * - 1RW
     - ``fakeram7_256x256``
     - 256 x 256
     - 33.25 x 84.00
     - 3,278.0
   * - 1RW
     - ``fakeram7_256x32``
     - 256 x 32
     - 8.36 x 42.00
     - 568.6
   * - 1RW
     - ``fakeram7_256x34``
     - 256 x 34
     - 8.93 x 42.00
     - 594.8
   * - 1RW
     - ``fakeram7_64x21``
     - 64 x 21
     - 5.51 x 11.20
     - 144.6
   * - 1RW
     - ``fakeram7_64x25``
     - 64 x 25
     - 13.11 x 6.00
     - 171.1
   * - 1RW
     - ``fakeram7_64x256``
     - 64 x 256
     - 33.25 x 46.80
     - 1,892.3
   * - 1RW
     - ``fakeram7_64x28``
     - 64 x 28
     - 14.63 x 6.00
     - 186.3
   * - 1RW
     - ``fakeram_256x128``
     - 256 x 128
     - 16.72 x 84.00
     - 1,823.4
   * - 1RW
     - ``fakeram_256x64``
     - 256 x 64
     - 16.72 x 42.00
     - 953.1
   * - 1RW
     - ``fakeram_32x46``
     - 32 x 46
     - 6.08 x 11.20
     - 153.2
   * - 1RW
     - ``fakeram_512x8``
     - 512 x 8
     - 4.18 x 42.00
     - 376.3
   * - 1RW
     - ``fakeram_64x20``
     - 64 x 20
     - 5.32 x 11.20
     - 141.7
   * - 1RW
     - ``fakeram_64x22``
     - 64 x 22
     - 5.89 x 11.20
     - 150.3

The table below applies the rule to the arrays of more than 4,096 bits in the
default build and to the arrays that set FORCE_MACROS.

.. list-table:: Mappings of the default build
   :header-rows: 1

   * - Array
     - Words x bits
     - Fold
     - Macros
   * - Matched-filter windows
     - 16 x 2,304
     - 1
     - 1 x 51 ``fakeregfile_32x46``
   * - Prefilter windows, per lane
     - 32 x 900
     - 1
     - 1 x 20 ``fakeregfile_32x46``
   * - Burst Z windows
     - 32 x 1,669
     - 1
     - 1 x 37 ``fakeregfile_32x46``
   * - Burst X windows
     - 32 x 1,536
     - 1
     - 1 x 34 ``fakeregfile_32x46``, bit mask
   * - Acquisition frame buffer
     - 1,024 x 64
     - 1
     - 8 x 1 ``fakeregfile_128x64``
   * - Acquisition accumulator
     - 1,024 x 36
     - 1
     - 8 x 1 ``fakeregfile_128x64``
   * - FFT delay lines
     - 512, 256 and 128 x 36
     - 1
     - 4, 2 and 1 ``fakeregfile_128x64``
   * - FFT delay line, fourth stage (FORCE_MACROS)
     - 64 x 36
     - 1
     - 1 ``fakeregfile_64x64``
   * - FFT delay line, fifth stage (FORCE_MACROS)
     - 32 x 36
     - 1
     - 1 ``fakeregfile_32x46``
   * - Carrier front context (context store)
     - 16 x 89
     - 1
     - 1 x 2 ``fakeregfile_32x46``
   * - Carrier back context (context store)
     - 16 x 234
     - 1
     - 1 x 6 ``fakeregfile_32x46``
   * - Timing sample window (context store)
     - 16 x 96
     - 1
     - 1 ``fakeregfile_64x64`` for 64 bits, 1 ``fakeregfile_32x46`` for the
       other 32
   * - Timing Gardner history (context store)
     - 16 x 64
     - 1
     - 1 ``fakeregfile_64x64``
   * - Resolver counts
     - 128 x 240
     - 1
     - 1 x 4 ``fakeregfile_128x64``
   * - Viterbi path metrics
     - 16 x 576
     - 1
     - 1 x 13 ``fakeregfile_32x46``
   * - Viterbi input buffer
     - 16,384 x 11
     - 4
     - 32 x 1 ``fakeregfile_128x64``
   * - Viterbi decision ring
     - 2,048 x 130
     - 1 and 32
     - 16 x 2 ``fakeregfile_128x64`` for 128 bits, 1 ``fakeregfile_64x64``
       for the last 2 bits
   * - Viterbi release banks (FORCE_MACROS)
     - 256 x 4
     - 8
     - 1 ``fakeregfile_32x46``
   * - Deinterleaver
     - 17,952 x 8
     - 1
     - 36 x 1 ``fakeram_512x8``
   * - Framer hunt queues
     - 512 x 24
     - 2
     - 2 x 1 ``fakeregfile_128x64``
   * - RS codeword buffers
     - 6,528 x 8
     - 8
     - 7 x 1 ``fakeregfile_128x64``
   * - RS final syndromes (FORCE_MACROS)
     - 32 x 128
     - 1
     - 1 x 3 ``fakeregfile_32x46``
   * - RS running syndromes (FORCE_MACROS)
     - 16 x 128
     - 1
     - 1 x 3 ``fakeregfile_32x46``
   * - Output packet buffers
     - 6,016 x 8
     - 8
     - 6 x 1 ``fakeregfile_128x64``

No macro is wider than 256 bits, and no 1R1W macro wider than 64, so the wide
and shallow windows need many narrow macros with half their words unused.
Folding a wide word over several macro rows would need more than one clock per
access, so the wrappers do not do it. With the forced arrays of section 6
and the context stores of section 7 the default build uses 264 macros.

3. Macro input drive
~~~~~~~~~~~~~~~~~~~~

Before placement no net is buffered, and a macro input pin loads its driver
with 5 fF. A write mask shared by every row of the 16,384 x 11 Viterbi input
buffer drove 352 pins and took 11 ns. When an array has more than one row or a
fold, the wrapper therefore gates every write address, read address, write
data and mask bit with the select of its own row and lane. Each row then has
drivers of its own, the shared address and data nets fan out to gates that
synthesis buffers, and idle rows see no toggling. The heaviest remaining net
is a folded lane mask, which drives one lane of one row (at most 32 pins).
An array of one row and no fold takes the ports directly. Its enables and
addresses still drive every column, which is 51 pins for the matched-filter
windows.

4. Macro ports and models
~~~~~~~~~~~~~~~~~~~~~~~~~

The liberty files give the pins and the read timing. The single-port macros
have ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and ``rd_out``, and
the register files have ``rclk``, ``wclk``, ``ren_in``, ``wen_in``,
``raddr_in``, ``waddr_in``, ``wdata_in``, ``wmask_in`` and ``rdata_out``.
``rd_out`` and ``rdata_out`` are timed from the rising clock edge, so a read
returns its word one clock after the address. The wrapper ties both register
file clocks to ``clk`` and drives ``wmask_in`` with the lane mask of the fold
(every data bit without a fold).

The simulation models in rtl/common/asap7 (file list
rtl/common/asap7/svk_asap7_macros.f) make three assumptions that the liberty
files do not settle. Enables and mask bits are active high. The read port of
a single-port macro keeps its value through write and idle clocks. A register
file read in the clock of a write to the same word returns the old word, as
the behavioural view does for BYPASS = 0. These files are read only by
simulation and are not part of rtl/svk_demod.f.

5. Bypass
~~~~~~~~~

The read-during-write bypass of ``svk_ram_1r1w`` sits outside both views. When
BYPASS = 1 and a read and a write of the same address meet in one clock, the
wrapper registers the write data and selects it at the read port, so the
macro's own answer for that read is never used.

6. Arrays near the flop limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis puts a flop array at about 0.8 um^2 a bit (the 1,024-bit Viterbi
release banks took 822 um^2), while a register-file macro with its halo takes
210 to 465 um^2. Every array of 1,024 to 8,192 bits in the default build is
listed below with its placement. Macro footprints follow the rule of section
2 and flop areas use 0.8 um^2 a bit. Constant tables (sine, CIC gain and
ratio tables) are not listed because they synthesize to logic.

.. list-table:: Arrays of 1,024 to 8,192 bits, default build
   :header-rows: 1

   * - Array
     - Words x bits
     - Bits
     - Placement
     - Flops (um^2)
     - Macros (um^2)
   * - FFT delay line, third stage
     - 128 x 36
     - 4,608
     - 1 ``fakeregfile_128x64``, over the limit
     - 3,686
     - 465
   * - RS final syndromes
     - 32 x 128
     - 4,096
     - 3 ``fakeregfile_32x46``, FORCE_MACROS
     - 3,277
     - 629
   * - Carrier back context
     - 16 x 234
     - 3,744
     - 6 ``fakeregfile_32x46``, context store
     - 2,995
     - 1,258
   * - Timing step queues
     - 16 x 8 x 28
     - 3,584
     - flops
     - 2,867
     - none
   * - FFT delay line, fourth stage
     - 64 x 36
     - 2,304
     - 1 ``fakeregfile_64x64``, FORCE_MACROS
     - 1,843
     - 396
   * - RS running syndromes
     - 16 x 128
     - 2,048
     - 3 ``fakeregfile_32x46``, FORCE_MACROS
     - 1,638
     - 629
   * - Timing sample window
     - 16 x 96
     - 1,536
     - 1 ``fakeregfile_64x64`` and 1 ``fakeregfile_32x46``, context store
     - 1,229
     - 605
   * - Carrier front context
     - 16 x 89
     - 1,424
     - 2 ``fakeregfile_32x46``, context store
     - 1,139
     - 419
   * - FFT delay line, fifth stage
     - 32 x 36
     - 1,152
     - 1 ``fakeregfile_32x46``, FORCE_MACROS
     - 922
     - 210
   * - Timing Gardner history
     - 16 x 64
     - 1,024
     - 1 ``fakeregfile_64x64``, context store
     - 819
     - 396
   * - Viterbi release banks
     - 256 x 4
     - 1,024
     - 1 ``fakeregfile_32x46`` (fold 8), FORCE_MACROS
     - 819
     - 210

The RS decoder places both syndrome arrays on macros from 2,048 bits up, so
builds of eight carriers or more use them. The context stores apply the rule
of section 7, which puts all four stores of the default build on macros and
keeps them in flops in the 2-carrier build. The FFT delay lines of 32 and 64
words set FORCE_MACROS.

A macro adds a read delay of 218 ps at the slow corner, so the paths around
the new macros were checked in the unit synthesis runs of the default build
at the slow corner. The table gives the worst slack of the paths that start
at and end on each group of macros.

.. list-table:: Slack of the paths at the new macros, unit synthesis
   :header-rows: 1

   * - Macros
     - From the macro (ps)
     - Into the macro (ps)
     - Worst path from the macro
   * - Carrier front context
     - 663
     - 893
     - Mid phase and sine table of C1
   * - Carrier back context
     - 1,322
     - 971
     - Lock metric of C3
   * - Timing sample window
     - 2,625
     - 593
     - Write-back of the window at T1
   * - Timing Gardner history
     - 1,951
     - 1,065
     - Gardner detector input
   * - FFT delay line, fourth stage
     - 1,899
     - 1,402
     - Butterfly and write-back of the line
   * - FFT delay line, fifth stage
     - 1,812
     - 1,812
     - Butterfly and write-back of the line

Two groups of arrays stay in flops. The timing step queues are read in the
issue clock, where the controller recursion selects the head entry of the
sample's carrier with no clock to spare, and the two loop paths can fill
entries of two carriers in the clock of an issue. A 1R1W macro has one write
port and would add a clock to the recursion, so the queues remain flops. The
FFT delay lines of 16 words and less (576 bits and less) are shift registers
with no address decode or read multiplexer, at about 0.45 um^2 a bit from the
library areas of a flop and its enable multiplexer. The 16-word line would
save about 50 um^2 on a half-empty ``fakeregfile_32x46``, which does not pay
for another placement obstruction and the macro read delay in the butterfly
path, and the shorter lines are smaller than any macro.

7. Context store
~~~~~~~~~~~~~~~~

``svk_context_store`` holds one word per carrier for a pipeline that reads a
carrier's word at one stage and writes it back at a later one. It is used
four times: the front and back contexts of carrier recovery and the sample
window and Gardner history of timing recovery. The word is a plain vector of
WIDTH bits, so a unit can add fields to its context type without touching
the store. The parameters are listed below.

.. list-table:: Context store parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - NUM_CARRIERS
     - 16
     - Words, one per carrier
   * - WIDTH
     - 32
     - Bits per word (``$bits`` of the unit's context type)
   * - INITIAL
     - 0
     - Word returned for a carrier not written since its restart or reset
   * - READ_LATENCY
     - 1
     - Clocks from ``read_enable`` to ``read_data``

The ports are given in the next table.

.. list-table:: Context store ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and active-low asynchronous reset
   * - ``regs_restart``
     - in
     - NUM_CARRIERS
     - Restart of each carrier, returns its word to INITIAL
   * - ``read_enable``, ``read_carrier``
     - in
     - 1, log2 NUM_CARRIERS
     - Read request and its carrier
   * - ``read_data``
     - out
     - WIDTH
     - The carrier's word, READ_LATENCY clocks after the request
   * - ``write_enable``, ``write_carrier``, ``write_data``
     - in
     - 1, log2 NUM_CARRIERS, WIDTH
     - Write-back of a carrier's word

The words are kept in one ``svk_ram_1r1w`` with BYPASS = 1, addressed by the
carrier number, so every word has exactly one owner. A written flop per
carrier is set by a write and cleared by a restart, and a restart in the
clock of a write wins. A read whose carrier is not written returns INITIAL,
so the RAM needs no clearing. A read returns the word as it stands at the end
of the clock before ``read_data`` is valid. A write or restart of the same
carrier in any clock from the request to that clock is therefore seen by the
read. For READ_LATENCY = 1 the RAM bypass does this for the write, and each
further read stage compares its carrier with the write and the restarts of
its clock. Every unit uses READ_LATENCY = 1 today, so the read timing is that
of the wrapper.

The store sets FORCE_MACROS when the footprint of the best single-type tiling
of section 2 is below the flop estimate of 0.8 um^2 a bit. In the default
build this places all four stores on macros. The number of macros is set by
the word width, not by the carrier count, so in the 2-carrier build the flops
are smaller and the stores stay in flops.

8. FIFO
~~~~~~~

``svk_fifo`` is a flop FIFO with a combinational output from its storage. It
must stay within 4,096 bits, since it has no macro view. ``flush`` empties it
at the end of the clock and discards a push in the same clock. A pop accepted
in a flush clock delivers the head item as usual.

9. Verification
~~~~~~~~~~~~~~~

The bound checker of ``svk_fifo`` asserts the level bounds, the ready and
valid flags against the level, no accepted push when full and no pop when
empty, the level update, the flush and a stable head while the consumer
stalls. The RAM checkers assert the address range. The bound checker of
``svk_context_store`` keeps a shadow word per carrier, written only by that
carrier's writes and set to INITIAL by its restart, and asserts that every
read returns exactly the shadow word of its own carrier, whatever the other
carriers do. The same property is proved on the store at two carriers (8-bit
words, INITIAL = 0x5a) with READ_LATENCY = 1 and 2. The proof follows one
freely chosen carrier while the other reads, writes and restarts freely, and
also asserts the stored word and every read stage of that carrier, so that
k-induction closes at depth 4 and the proof is unbounded. The table lists
the tests.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Content
   * - ``common_fifo``
     - Depths 1, 2, 5 and 8 under random push, pop and flush with a queue
       scoreboard, resets in mid-traffic, random initial state
   * - ``common_ram``
     - Thirteen shapes of both wrappers, ten of them over 4,096 bits and one
       below it with FORCE_MACROS, with folded, split and multi-row mappings
       and non-power-of-two depths. Random traffic with
       same-address read and write, read data checked every clock against a
       model in each view, the read traces of the two views compared and the
       chosen tiling checked against the rule above
   * - ``common_context_store``
     - Four shapes of the context store (16 x 89 and 16 x 209 on macros in
       the macro view, 5 x 12 with READ_LATENCY = 2, 2 x 8 with
       READ_LATENCY = 3) in both views. Random reads, writes that hit the
       carrier being read in a third of the clocks, restarts and a reset in
       mid-traffic, every read checked against a per-carrier model, and the
       run fails unless forwarded reads, reads of an initial word and
       restarts all occur
