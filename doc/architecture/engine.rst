Filter engine microarchitecture
-------------------------------

The engine is built from per-carrier input FIFOs, two prefilter lanes, one
matched-filter lane with the output gain, a norm sequencer and an idle counter.
Every structure holds the contexts of all carriers. Carrier c uses prefilter
lane c mod 2 at local index c / 2. A job reads its window and coefficients from
1R1W RAM and runs through a fixed-latency pipeline that never stalls, because
back-pressure is handled with credits at issue. The lanes contain 14, 14 and
66 multipliers, and the output gain 2 more.

1. Modules
~~~~~~~~~~

The table lists the modules of rtl/engine.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Content
   * - svk_filter_engine
     - Top level, field slicing, coefficient write registers and decode, lane wiring
   * - svk_engine_input
     - Pair holding register, input FIFO, overrun pulse (one per carrier)
   * - svk_engine_prefilter_lane
     - Job scheduler, stage buffers, credits, matched-filter queue
   * - svk_engine_prefilter_datapath
     - Window and coefficient RAMs, read-modify-write, 14 multipliers, trees
   * - svk_engine_matched_lane
     - Lane arbiter, output credits, output queue, stale drop
   * - svk_engine_matched_datapath
     - Window and coefficient RAMs, 66 multipliers, trees, 2 gain multipliers
   * - svk_engine_multiplier
     - One signed product, instanced for every tap and gain multiplier
   * - svk_engine_adder_tree
     - Pipelined adder tree, one level per clock
   * - svk_engine_norm
     - Pending bits and the measurement sequencer
   * - svk_engine_idle
     - Per-carrier counts of held and stale items

Every multiplier is a separate svk_engine_multiplier instance between two
pipeline registers, and every adder tree is a separate svk_engine_adder_tree.
Hierarchical synthesis keeps these modules apart, so ABC maps one multiplier
or tree at a time. ABC does not finish in reasonable time on the matched-filter
datapath mapped as one netlist. The multiplier recodes the coefficient into
nine radix-4 Booth digits. Their partial products and a row of negation
carries pass through five levels of 3:2 compressors into one 37-bit adder.

2. Prefilter lane
~~~~~~~~~~~~~~~~~

Each carrier of a lane has an input FIFO of HB1 pairs (or single samples when
h = 0) and three stage buffers of eight samples, which hold the inputs of HB2,
HB3 and the compensator. A stage k job of carrier c is eligible when its inputs
are present (a FIFO entry, two buffered samples for a halfband, one for the
compensator) and its destination has room for the result. The destination is
the next enabled stage's buffer, or the lane's matched-filter queue for the
compensator. Room is counted as the stored samples plus the results of that
stage still in the pipeline, so a result never finds its buffer full.

Each carrier offers its latest eligible stage, which drains its chain first. A
round-robin pointer chooses among the carriers of the lane. A norm job from the
sequencer takes a slot that no carrier claims, or the next slot once the
sequencer flags it urgent. The datapath pipeline is given below.

.. list-table:: Prefilter pipeline
   :header-rows: 1

   * - Clock
     - Work
   * - 0
     - Schedule, pop inputs
   * - 1
     - Issue register, read window and coefficient RAMs
   * - 2
     - Zero an invalid window, shift in one or two samples, write back, pre-add
   * - 3
     - 14 multiplies of 19 x 18 bits, centre term as a shift
   * - 4 to 6
     - Adder tree, 8 terms to 1, 37 bits
   * - 7
     - Round and saturate, push to a stage buffer or the matched-filter queue

The window RAM holds one 900-bit word (25 samples of I and Q) per carrier and
stage. A halfband job appends two samples to the 25 stored ones and computes
on all 27. A compensator job appends one and computes on the newest 13. Both
write back the newest 25. The compensator word therefore uses only its upper
12 samples.

3. Matched-filter lane
~~~~~~~~~~~~~~~~~~~~~~

Compensator results wait in a 16-entry queue per prefilter lane. The arbiter
takes one head per clock and alternates between the lanes. A head whose
carrier is disabled or restarted is popped and dropped without using a slot of
the pipeline. A live head is issued only if the output queue has room for it,
counting the jobs in flight. A norm job takes a clock in which neither queue
has a head to pop, or the next clock once it is urgent.

.. list-table:: Matched-filter pipeline
   :header-rows: 1

   * - Clock
     - Work
   * - 0
     - Arbitrate
   * - 1
     - Issue register, read window and coefficient RAMs
   * - 2
     - Zero an invalid window, shift in one sample, write back, pre-add
   * - 3
     - 66 multiplies of 19 x 18 bits
   * - 4 to 9
     - Adder tree, 33 terms to 1, 37 bits
   * - 10
     - Round and saturate to 18 bits, norm compare
   * - 11
     - Output gain mantissa, 2 multiplies of 18 x 18 bits
   * - 12
     - Left shift by the exponent (0 to 7), round and saturate to 16 bits,
       push to the output queue

The output queue has 16 entries. Its head is offered to svk_timing. A head that
has gone stale before it is offered is popped and dropped. Once offered it is
held until accepted, to keep the stream rule. The stale check of the head uses
a registered copy of ``regs_state``, because a check on the input itself would
be a path from a unit input to a unit output. A head can therefore be offered
first in its carrier's restart clock, and svk_timing discards it by its epoch.

4. Memories
~~~~~~~~~~~

Every memory is an svk_ram_1r1w instance. The sizes in the table are for the
default build of 16 carriers.

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Instances
     - Words x bits
     - Bypass
   * - Prefilter windows
     - 5 per lane, one per column group of 5 samples
     - 32 x 180
     - yes
   * - Prefilter coefficients
     - 7 per lane, one per slot
     - 32 x 18
     - no
   * - Matched-filter windows
     - 8, one per column group of 8 samples
     - 16 x 288
     - yes
   * - Matched-filter coefficients
     - 33, one per slot
     - 16 x 18
     - no

Each datapath registers the scheduler's or arbiter's decision in an issue
register before it reaches a RAM. The register keeps one copy of the read
enable and read address per window column group and per group of coefficient
slots (8 slots in the matched filter, 4 in a prefilter lane). The copies carry
the keep attribute, because synthesis would otherwise merge them back into one
flop that drives every bypass flop of the window. Every column group is wide
enough to be mapped to macros. The coefficient write port is registered in the
same way, with one copy for each of the three lanes, and is decoded after the
register. A coefficient therefore lands in its RAM one clock after the write.

Coefficients sit in one RAM per slot because the wrapper has no write mask and
svk_regs writes one coefficient at a time. The input FIFOs (8 x 74 bits), the
matched-filter and output queues (16 x 42 and 16 x 38 bits) and the stage
buffers (8 carriers x 3 x 8 x 36 bits per lane, 6,912 bits) are flop arrays.
Each stage buffer is read at two entries in one clock, so it cannot sit behind
a RAM wrapper.

5. Window hazards
~~~~~~~~~~~~~~~~~

A job reads its window in clock 1 and writes it back in clock 2. A job of the
same carrier and stage that reads in clock 2 sees the word while it is
written, and the wrapper's bypass returns the new word. Each word has a valid
flop that a restart clears and a write-back sets. The valid bit is sampled at
the RAM read, together with a forward of the write-back in progress, so a job
that follows the first write of a word sees it as valid. A word read as invalid
gives an all-zero window.

A write-back sets the valid flop only when the job's epoch matches the
carrier's current epoch and the carrier is enabled, so a job issued before a
restart cannot revalidate the new context. The prefilter lanes also gate the
RAM write with this check. The matched filter writes the word of every carrier
job, so that ``regs_state`` does not reach the write enables of its eight
window RAMs. A stale job writes its word in or after the restart clock, which
clears the valid flop, and ahead of every job issued after the restart. The
stale word is therefore read as zeros until the first new job writes it.
Stage buffers and input FIFOs are cleared in the restart clock, and no job of
the restarting carrier issues in that clock.

6. Credits and capacity
~~~~~~~~~~~~~~~~~~~~~~~

The table lists each credit loop and the latency that its depth covers.

.. list-table:: Credit loops
   :header-rows: 1

   * - Queue
     - Depth
     - Counted against
     - Round trip
   * - Stage buffer
     - 8 samples
     - stored plus in-flight results of the feeding stage
     - 9 clocks at up to one result per clock
   * - Matched-filter queue
     - 16
     - stored plus compensator jobs in flight on the lane
     - about 9 clocks at up to one job per clock
   * - Output queue
     - 16
     - stored plus matched-filter jobs in flight
     - 13 clocks at one job per clock

A carrier that has left its slots to the other carriers of its lane must then
catch up at up to one job per clock. The stage buffers therefore cover the
whole round trip at that rate. With four samples, HB1 jobs of a carrier with
R = 2 stop while their results are in flight, the lane idles with work in the
input FIFO, and a lane loaded near its rate rule overflows.

In-flight counts are not cleared by a restart. Stale jobs keep their credit
until they retire, which takes at most 13 clocks.

7. Norm sequencer and idle counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer holds one pending bit per carrier and serves the lowest pending
carrier. It offers the h + 1 prefilter norm jobs in stage order and the
matched-filter norm job at the same time, and each lane accepts one when it has
a free slot. After 1,024 clocks the sequencer raises its urgent flag, and the
lanes then accept the remaining jobs in consecutive clocks. A lane running at
exactly one job per clock has no free slot in steady state, and a slot taken
from it is never returned, so the input FIFOs keep up to h + 1 more entries of
backlog after such a measurement. The wait makes this rare, because svk_regs
measures a carrier while it is stopped, and the stopped carrier's share of the
lane is then free. A norm job replaces each
pre-added pair by plus or minus 2 and each single centre sample by plus or
minus 1, taking the sign of the slot's coefficient, so the accumulator holds
the L1 norm. The halfband centre term gives 2^16. Each job compares its sum
with its stage limit, and the sequencer answers in the clock after the last of
the h + 2 results arrives. It counts that result and its limit flag in the same
clock, which takes back the clock added by the issue registers.

svk_engine_idle counts, per carrier, the items held between prefilter issue and
the point where they land in a stage buffer, are dropped or are accepted by
svk_timing. A restart copies the count into a stale count, which every later
departure with an old epoch decrements. ``engine_regs_idle[c]`` is high while
the stale count is zero. This relies on svk_regs not restarting a carrier again
before it reports idle.

8. Verification status
~~~~~~~~~~~~~~~~~~~~~~

Three unit tests (``make test-engine_filters``, ``test-engine_control`` and
``test-engine_small``) compare every output with a fixed-point model written
from the interface chapter, on filters designed with SciPy. The model itself is
checked against ``scipy.signal.lfilter`` and decimation to within two LSB at
every halfband count. The scenarios and the figures they reported are listed
below.

.. list-table:: Scenarios
   :header-rows: 1

   * - Scenario
     - Content
     - Reported figure
   * - halfband_sweep
     - h = 0 to 3 on one lane at one job per clock, 11 to 65 taps
     - input FIFO peak 2 of 8
   * - full_load, sixteen
     - both lanes at one job per clock, matched filter at up to 0.96
     - input FIFO peak 3 of 8
   * - stalls, cold_burst
     - random stalls of ``engine_timing_ready``, ready held low at start
     - back-to-back jobs on a word after its first write
   * - saturation
     - full-scale input and gains near 2
     - both saturation points clip
   * - gain_range
     - output gain exponents 1, 3, 5 and 7 on inputs down to 0.4 % of full
       scale, one negative mantissa
     - gain outputs clip on the noise bursts
   * - restart, restart_running, reset
     - restarts with and without a stop, reset in traffic
     - idle low for at most 12 clocks
   * - overflow
     - lane 0 at 1.5 jobs per clock
     - overruns on lane 0 only
   * - norm, norm_full, small_norm
     - pass, fail and limit-edge sets, full lanes
     - answer latency 13, and 1,034 when urgent
   * - small_lanes
     - three-carrier build
     - none

All runs start from random flop and RAM contents, with the bound checkers
active. In the matched-filter datapath, the checker compares the adder-tree
output of every carrier job whose coefficient norm is below the limit with the
exact sum of its window and coefficients. It also compares the result of every
norm job with the exact norm and its over-limit flag.

The proofs in the table below run with ``make formal``. A proof by k-induction
holds in every reachable state.

.. list-table:: Formal proofs
   :header-rows: 1

   * - Proof
     - Design under proof
     - Assumptions
     - Method
   * - engine_prefilter, engine_matched
     - svk_engine_adder_tree with 8 and 9 terms
     - Every term within its share of the norm limit
     - k-induction
   * - engine_datapath
     - svk_engine_matched_datapath with 2 carriers and 3 slots (5 taps),
       including its RAMs, pre-adders and multipliers
     - Coefficient norm of every carrier job below 2^19, product bound of
       every multiplier
     - k-induction, depth 6
   * - engine_multiplier_pair_*, engine_multiplier_centre_*
     - svk_engine_multiplier, 19 x 18 bits
     - Multiplicand within 2^18 (pair) or 2^17 (centre), one task per sign
       combination of the operands
     - One step of a harness without state, which covers every operand pair

The datapath proof shows that the accumulator of every carrier job equals the
exact sum of its products, and that every pre-adder is exact. The product bound
it assumes, |product| <= |coefficient| x 2^18 for a pair and x 2^17 for a centre
sample, is what the multiplier proofs establish. A filter of 5 taps can exceed
the norm limit (5 x 2^17 > 2^19), so the assumption is needed. Without it a
bounded run finds an accumulator wrap 9 clocks after reset.

9. Synthesis
~~~~~~~~~~~~

The table below gives the synthesis results at the slow corner with the ABC
speed script. A unit synthesized alone sees its inputs arrive and its outputs
required at 1,500 ps, so the path of a combinational unit is its negative slack.

.. list-table:: Synthesis results
   :header-rows: 1

   * - Design
     - Cells
     - Area (um^2)
     - Worst path
   * - svk_engine_multiplier, 19 x 18 bits
     - 2,155
     - 246.6
     - Slack +1,710 ps between the pre-add and product registers
   * - svk_filter_engine, 2 carriers, RAMs in flops, before the changes below
     - 412,989
     - 53,963.8
     - Slack -202 ps, ``regs_state`` to ``engine_timing_valid``
   * - svk_filter_engine, 16 carriers, multipliers as black boxes, before the
       changes below
     - not kept
     - not kept
     - Slack -283 ps, ``regs_state`` to ``engine_timing_valid``
   * - svk_filter_engine, 16 carriers, multipliers as black boxes, 96
       fakeregfile_32x46 macros
     - 354,949
     - 57,680.1
     - Slack +118.8 ps, ``regs_state`` to a prefilter window-valid flop

Hierarchical synthesis keeps every multiplier instance as a module of its own,
and ABC maps the 96 of them one after the other with the speed script. This
takes 15 to 78 s of wall time per multiplier on a loaded machine and 58 of the
70 minutes of the 2-carrier run. The 16-carrier run of the whole engine takes
longer still, so the 16-carrier rows are synthesized with
``SYNTH_BLACKBOXES=svk_engine_multiplier`` and an empty
``SYNTH_MINIMUM_KEEP_SIZE``, and the parameter list of each black-box instance
is removed from the netlist before timing. Every multiplier sits between two
registers and does not change with the carrier count, so its paths are taken
from the 2-carrier run. The 2-carrier build keeps every RAM in flops, and its
prefilter lanes have one carrier each, so only the 16-carrier rows time the
macros and the schedulers of eight carriers.

Two groups of paths failed. The stale check of the output queue head drove
``engine_timing_valid`` from ``regs_state``, a path from a unit input to a unit
output that cannot meet the budget at any depth. It now uses the registered
copy of section 3. In the 16-carrier build the current-epoch check of the
matched filter's clock 2 drove the write enables of its window RAMs, one
unbuffered net of 67 loads that cost about 1.3 ns, and ended at the bypass
flops, the valid flops and the window-valid register with slacks down to
-99 ps. The write enable no longer depends on ``regs_state`` (section 5).
The prefilter lanes keep the check, and it is now the worst path of the
engine. The carrier multiplexer and epoch compare take about 260 ps after the
input arrives, and the unbuffered nets to the 32 window-valid flops of the lane
take most of the rest. The 96 multipliers add about 207,000 cells and
23,653 um^2 to the 16-carrier row. No pipeline latency changed.
