Register file microarchitecture
-------------------------------

svk_regs is built from the modules listed in the table below. The top module
only connects them and drives the unit outputs. Constants of the map sit in
svk_regs_pkg.

The top module also forms a settled copy of every shadow set, in which a
RESOLVER of 0 is replaced by the setting of the set's code rate. The setting
comes from five constants of svk_regs_pkg, one per rate, selected by CODE_RATE
and taken only when WINDOW_LOG2, MARGIN and THRESHOLD are all zero. The START
checks and the active-set load read the settled copy, while the read
multiplexer reads the shadow itself, so RESOLVER reads back as written. The
substitution is a 20-bit zero test and a five-way constant multiplexer ahead
of the flops that already follow each use, so it adds no clock. The active
sets reset to the settled reset set, which holds the rate 1/2 setting.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - svk_regs_apb
     - Address decode, refusal checks, transfer control, commit fields and
       the coefficient window output
   * - svk_regs_shadow
     - Shadow sets with their register packing
   * - svk_regs_rule_check
     - Rate-rule pipeline
   * - svk_regs_ratio_table
     - Constant table T(R)
   * - svk_regs_mode_check
     - Start checks by modulation and rate: 8PSK acquisition frames, map
       timeout, lock timer and OQPSK in burst mode
   * - svk_regs_burst_length
     - Burst payload length NS and fill count of the started carrier
   * - svk_regs_sequencer
     - Active sets, enable, epoch, STARTING, RESTART_BUSY, the restart and
       acquisition-request flops and the norm-check arbiter
   * - svk_regs_events
     - Event sources, event status and enables, counters and the interrupt
   * - svk_regs_status
     - Read multiplexer, acquisition result, burst detection records and MER
       snapshot

1. APB path
~~~~~~~~~~~

The transfer is decoded combinationally from the APB inputs in the first
clock of the access phase. The decode, the read multiplexer and the refusal
checks are registered in that clock, and PREADY is driven from a flop in the
next one, which gives the single wait state. The write itself is held in flops
(target, carrier, word, data) and applied at the completing edge. Because the
refusal is decided one clock before the write lands, every refusal condition
must be stable for that clock. It is, because only APB moves a carrier from
stopped to STARTING, and APB is busy with the transfer.

The three states of the transfer control are listed below.

.. list-table:: APB states
   :header-rows: 1

   * - State
     - Meaning
   * - APB_IDLE
     - Waits for the first access clock, decodes and registers the response
   * - APB_CHECK
     - A START is in the rule check, PREADY low until the check is done
   * - APB_RESPOND
     - PREADY high, the write is applied at the end of this clock

2. Rule check
~~~~~~~~~~~~~

The check walks the carriers, one per clock, through a five-stage pipeline:
operand select (shadow of the started carrier, active set of the others,
masked by enable or STARTING), table lookup, lane and matched-filter sums
with two partial products of W x 1/D, the product sum, and the symbol-rate
sum. The 24 x 23 product is split at bit 12 of 1/D so that each stage holds a
24 x 12 multiply or one wide add. The verdict is taken from the accumulators
in the clock after the last carrier leaves the pipeline, which gives
NUM_CARRIERS + 6 wait states in all.

The checks by modulation and rate run beside the rate rules in
svk_regs_mode_check, and their verdict joins the rate-rule verdict. The
operands of the started carrier are registered in the first access clock, with
MAP_TIMEOUT below 2 already reduced to one flag. The next clock decodes the
modulation and rate into the flips G - 1, the tie flag (G above 1) and the
timed flag (8PSK, or a tie), and forms the timer side CARRIER_TIMEOUT x 24 b R
(one 16 x 7 multiply by a constant of the modulation and rate), the resolver
term 24 R x (2^(w+1) + L), the framer periods (G - 1) x MAP_TIMEOUT + H + 1
and the map timeout verdict. The clock after that moves the timer side up by
8 bits for the factor 256, multiplies the periods by 24 x 1,632 = 39,168 with
four shifted terms and adds the resolver term. Both sides are the register
rule scaled by 24, so the comparison is exact in 34 bits. The verdict is
registered in the fourth clock, well before the rate rules finish, even for
one carrier.

A burst carrier passes the frames and lock timer checks, and a burst OQPSK
carrier fails a flag of its own, both decided in the second clock.

The payload length runs in svk_regs_burst_length from the same first access
clock. Both quotients of NS take the reciprocal V(n) from a five-entry
constant table and split the multiply at bit 11 of V(n), so that each stage
holds a 16 x 11 multiply or one wide add with short adds behind it. The
stages are:

.. list-table:: Payload length stages
   :header-rows: 1

   * - Stage
     - Work
   * - Operands
     - PACKETS, CODE_RATE and MODULATION of the started carrier
   * - 1
     - 1632 N + 6 + P - 1 as four shifted terms, P, L, m, V(P) and V(m)
   * - 2
     - Two partial products of the first dividend and V(P)
   * - 3
     - Periods from bits 20 and up of their sum, B = L x periods as one or two
       shifted terms, and B + m - 1
   * - 4
     - Two partial products of B + m - 1 and V(m)
   * - 5
     - NS from bits 20 and up of their sum, and NS x m - B

The result is registered in the sixth clock and held until the next START,
with a valid flag that the bound checker requires at the committing edge. The
START with one carrier completes in the eighth clock, so one clock is spare.
The rule check passes an own flag down its pipeline and keeps the product W x
1/D of the started carrier as burst_rate. The sequencer loads NS, the fill
count and burst_rate into the active set at R1 of a START, and a STOP loads
the zeros that the shadow holds for them.

The table sizes are given below.

.. list-table:: Rule check widths
   :header-rows: 1

   * - Quantity
     - Bits
     - Fraction bits
   * - T(R)
     - 20
     - 20
   * - Lane sum
     - 24
     - 20
   * - 1/D
     - 23
     - 23
   * - Matched-filter sum
     - 28
     - 23
   * - W x 1/D
     - 47
     - 46
   * - Rate sum
     - 52
     - 46 (compared as W/(2D) at 47)

3. Carrier state
~~~~~~~~~~~~~~~~

Each carrier has enable, epoch, STARTING, a norm-pending flag, a norm-passed
flag and RESTART_BUSY with a two-bit hold counter. A restart fires from a
committed START or STOP (R1) or from norm-passed with RESTART_BUSY low (R2).
The restart flop, the state and the active set are all written at the same
edge, so the units see them together. The acquisition request is the R2
marker delayed by one more flop and masked by burst_mode of the active set.

The norm arbiter keeps one outstanding request with a 16-bit timer and picks
the lowest pending carrier when it is free. An answer is matched against the
outstanding carrier number only.

The MER snapshot is one 32-bit word and a held flag per carrier in
svk_regs_status. Both are written in the first access clock of a MER_ERROR
read, from the same input word that the read multiplexer sees, and the flag
is cleared by the first access clock of a MER_SIGNAL read of that carrier.

4. Storage
~~~~~~~~~~

All state is in flops. The largest arrays are the shadow and active sets
(NUM_CARRIERS x 488 bits each, of which the 65 bits formed at START are
constant zero in the shadow), the fifteen counter arrays of NUM_CARRIERS x
32 bits, each a separate array of 512 bits in the default build, the
NUM_CARRIERS x 66 bits of burst detection record and the NUM_CARRIERS x 32
bits of MER snapshot. Counters
update from a 33-bit sum of the old value (or 0 on a clear) and the increment,
and saturate on its carry. A register write loads the fields of
its word in the addressed shadow set under their own enables, so no set is
read back to be merged with the write data.

5. Verification
~~~~~~~~~~~~~~~

The unit tests replay operation lists that a Python model, written from the
register chapter, also executes clock by clock. The model reads the register
layout from the tables of the chapter and predicts every APB completion
(clock, read data, PSLVERR, wait states), restart (clock, enable, epoch and
the whole active set), norm request, acquisition request, coefficient write
and interrupt edge. The testbench logs the same events from the design, and
the two logs must match line for line. The bound checker runs in every test.

The tests are listed below, with the scenarios each one runs.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - NUM_CARRIERS
     - Scenarios
   * - regs_header
     - (none)
     - Header against the register tables, event and bank tables, wait
       states, start check limits, rule 4 limit, resolver settings per rate
       and svk_carrier_config_t
   * - regs_unit
     - 16
     - map, rules, table, equal, busy, events, reset, random, pairing, frames,
       timer, map_timeout, framer_hits, defaults
   * - regs_small
     - 3
     - map, busy, events, reset, random, pairing, frames, timer, map_timeout,
       framer_hits, defaults, burst_start, burst_length, burst_status,
       burst_events
   * - regs_single
     - 1
     - map, busy, events, reset, random, frames, timer, map_timeout,
       framer_hits, defaults, burst_start, burst_length, burst_status,
       burst_events
   * - regs_burst
     - 16
     - burst_map, burst_start, burst_length, burst_status, burst_events,
       burst_idle

The scenarios cover the following.

* map: reset value of every register of every carrier at the header's
  address, read-back of every RW field, refused writes to RO registers,
  unmapped addresses, partial strobes, every illegal field value, MODULATION
  = 3 accepted, coefficient window edges.
* rules: the lane at exactly Fs accepted and then overloaded by a restart of
  c2 (refused, c2 keeps running), D = 2, the matched filter at exactly 1, two
  and three carriers of 40 Msym/s, three R = 3 carriers, norm pass and fail,
  commands and coefficient writes during STARTING, R2 held by RESTART_BUSY,
  requests of two carriers in order, an answer in the request clock, an
  answer in the last clock Q + 65,535 (taken) and the timeout seen in clock
  Q + 65,536.
* table: for every R from 2 to 64, the largest accepted W and W + 1 at the
  rule 4 limit, which checks every entry of T(R).
* equal: a set whose rule 4 sum equals the limit exactly (accepted) and one
  W step above it (refused).
* busy: RESTART_BUSY held by a busy unit, idle ignored in the two clocks
  after the restart, commands refused while busy, epoch wrap.
* events: every counter and event, corrected counts, saturation (counters
  preset through the hierarchy), clear and W1C in the clock of an event,
  interrupt enables, live status including 8PSK hypotheses with maps 8 to
  15 at phase 7, and the MER snapshot across a change of
  the accumulators between the two reads, a second MER_ERROR read, reads of
  other registers and carriers in between, a released snapshot, and a
  snapshot released by R1 of a STOP, R1 of a START and R2.
* reset: an access in the first clock after reset release, a write and a
  START cut by reset at several clocks, reset of a running carrier, and a
  MER snapshot released by reset.
* pairing: at every code rate, the largest RESOLVER threshold below the
  wrong-hypothesis weight 128 / L (accepted) and the next one (refused), the
  header's setting of the rate, the rate 1/2 setting, a value with only the
  window set and one with only a refused threshold set (both used as
  written), and the reset value 0.
* frames: every modulation with FRAMES of 1, 3, 4, 5 and 16 (8PSK refused
  below 4), a running QPSK carrier restarted as 8PSK with one frame
  (refused, keeps running) and with four, another carrier beside it, and
  8PSK at every code rate.
* timer: for every modulation and rate at the rate's RESOLVER setting, the
  smallest CARRIER_TIMEOUT of the lock timer table (accepted) and one less
  (refused) where the timer is checked, TIMEOUT 1 (accepted) where it is not,
  the reset value and 0; the same pair for 8PSK with HITS of 0 and 1 at
  rate 3/4 and 15 at rate 7/8,
  windows of 0 and 15, MAP_TIMEOUT of 0 where G is 1, 9 and 0xFFFF (out of
  reach at rates 2/3 and 7/8), and for QPSK and OQPSK at rate 5/6 with windows
  of 0 and 15; RESOLVER 0 at every checked modulation and rate with the
  table's smallest TIMEOUT (accepted) and one less (refused); BPSK at rate 5/6
  and BPSK, QPSK and OQPSK at rate 7/8 not checked; a running 8PSK carrier at rate 7/8 and a running OQPSK carrier at
  rate 5/6 whose restart fails the check.
* map_timeout: every modulation and rate with MAP_TIMEOUT of 0 to 4, each
  with the timer off, at the reset value and at the smallest TIMEOUT for
  MAP_TIMEOUT 3, so that 0, 1 and 2 are refused at the five ties by the map
  check alone and accepted elsewhere; a running QPSK carrier at rate 5/6 whose
  restart with MAP_TIMEOUT 1 is refused.
* framer_hits: every modulation and rate with HITS of 0 to 3, each with the
  timer off, at the reset value and at the smallest TIMEOUT for HITS 2, so
  that 0 and 1 are refused at the five ties by the hits check alone and
  accepted elsewhere; 8PSK at rate 7/8 with HITS 1 and MAP_TIMEOUT 2
  (refused), QPSK at rate 7/8 with HITS 1 (accepted), and a running OQPSK
  carrier at rate 5/6 whose restart with HITS 1 is refused.
* defaults: from reset, for every modulation and rate, a carrier with only
  MODE and NCO_WORD written (accepted, with the header's setting of the rate
  in the active set and RESOLVER reading 0), and a second carrier at the reset
  rates refused by rule 4.
* random: 700 operations over six carriers with random norm answers, idle
  reports, events and commands, on a fixed seed.
* burst_map: reset value of every burst register, read-back of the burst
  shadow registers with reserved bits set, refused writes to the record words
  and the burst counters, every PACKETS value with CONFIRM of 0, 1, 15, 16,
  17, 24 and 31 (refused outside 1 to 16 and above 16, nothing changed), and
  a partial strobe.
* burst_start: every modulation and rate in burst and continuous mode (OQPSK
  refused only in burst mode), with the acquisition request counted in the
  model log (one for a continuous carrier, none for a burst carrier); 8PSK
  with one acquisition frame and a lock timer of 1 and QPSK at rate 5/6 with
  a lock timer of 1 (accepted only in burst mode); MAP_TIMEOUT 1 and HITS 1
  still refused at a tie; a running continuous OQPSK carrier refused as a burst
  carrier, then switched to QPSK burst and back.
* burst_length: for BPSK, QPSK and 8PSK in burst mode and OQPSK in
  continuous mode, every rate and every N from 1 to 16, a START on a random
  carrier with random decimation and timing step beside a slow running
  carrier, and a STOP. The model forms NS and the fill count with exact
  integer ceilings from the code constants of the burst mode chapter and is
  checked against that chapter's example table, and burst_rate is the rule 4
  term of the model.
* burst_status: detection records of several carriers with extreme offsets,
  records of carriers past the build ignored, records kept across STOP, R1
  and R2 and stored in the clock of a START, every value of BURST_STATE, and
  records cleared by reset.
* burst_events: events 13 to 15 and counters 12 to 14 on two carriers, W1C
  and COUNTER_CLEAR of each with and without the event in the same clock,
  saturation, and the interrupt of each event alone.
* burst_idle: RESTART_BUSY of carrier 9, whose idle level the testbench drives
  on ``burst_regs_idle``, held until that input returns.

Line coverage of the unit's RTL over the regs_unit and regs_burst scenarios
(Verilator line coverage of ``make test-regs_unit`` and ``make
test-regs_burst``, merged and annotated with verilator_coverage) is complete
except for the default branch of the ratio table, which no legal ratio
reaches. This includes every line of svk_regs_mode_check and
svk_regs_burst_length. Rule 2 cannot
decide a START with legal timing steps, so a fault in its comparison is not
observable at the ports.
