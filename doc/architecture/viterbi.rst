Viterbi decoder
---------------

The decoder has four parts: step assembly with the per-carrier input buffers,
a block scheduler, the trellis array with its path-metric context, and the
traceback with the release banks. One block of 128 steps of one carrier runs
in the array while the traceback of the previous block reads the decision
ring.

1. Memories
~~~~~~~~~~~

All storage above 4,096 bits goes through svk_ram_1r1w. The table gives the
default-build sizes (16 carriers, S = 4).

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Organization
     - Bits
     - Use
   * - Input buffer
     - NUM_CARRIERS x 1,024 steps x (2S + 3)
     - 180,224
     - steps {resolution change, X present, X, Y present, Y}, carrier-major
   * - Path metrics
     - NUM_CARRIERS x (64 x W)
     - 9,216
     - read at block issue, written after the last step
   * - Decision ring
     - NUM_CARRIERS x 128 x 130
     - 266,240
     - two steps a word, each 64 decisions and the step's resolution
       change, the even step in the low half
   * - Release banks
     - 2 x 128 x 4
     - 1,024
     - decoded bit and resolution change of two steps, written newest first,
       on one folded register-file macro

Per-carrier pointers, levels, ring base, written-step count (saturating at
256), release flag and path-metric valid flag sit in flops.

2. Pipeline
~~~~~~~~~~~

Code bits enter through svk_input_buffer, a two-entry buffer whose
``resolver_viterbi_ready`` is high exactly when its second entry is empty, so
the ready comes from a flop. Step assembly works on the buffer head, whose
stall still depends on the carrier's buffer level. An unheld stream passes
with one clock of extra latency and no gap.

Step assembly registers one step per clock into the input buffer. A block
issue reads the carrier's path-metric word and starts 128 consecutive buffer
reads. The array pipeline is:

.. list-table:: Array pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - read
     - input buffer read, step j of the block
   * - s1
     - costs and the four branch metrics, registered. For the first step the
       path-metric word (or zero when its valid flag is clear) is loaded into
       the metric register, so the RAM output never feeds the array
   * - s2
     - 64 add-compare-select cells (two W-bit adds, one W-bit subtract, a mux)
   * - s3
     - decision word written to the ring
   * - tree
     - best state in three registered stages of two compare levels each

A cell's path is a register, one add, one subtract and a select, about two
9-bit carry chains, which fits the 3.0 ns clock with room. The array is busy
for 135 clocks per block, from issue to the best state.

Blocks start on an even ring slot, so the decision word of each even step is
held in a register for one clock and written with the odd step that follows
it as one 130-bit ring word. The traceback accepts a job when it is idle and a
release bank is free and reads one ring word, two steps, per clock. The
pipeline is:

.. list-table:: Traceback pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - read
     - ring word of steps 2m + 1 and 2m, newest first
   * - word
     - the ring word is registered, so the macro read and its row
       multiplexer end at a flop
   * - trace
     - the odd step's decision is selected by the state (64 to 1). The two
       even-step candidates for either value of it are selected in parallel
       (32 to 1 each), and the odd decision picks one of them, so the state
       moves two steps with one extra 2-to-1 select. The decoded bits of both
       steps are written to the release bank as one word

A later traceback reads 112 words and takes 115 clocks from accept to its last
bank write, and the first of a carrier reads 128 words in 131 clocks. The
drain reads the banks in step order, each word twice, into a two-entry output
queue, counting reads in flight against the queue space. Synthesized alone at
16 carriers, the unit meets the 1,500 ps budget with 752.6 ps of slack at the
slow corner. Its worst path runs from regs_state to the write enable of the
path-metric macros.

3. Hazards
~~~~~~~~~~

The table lists the hazards of the shared structures and how each is
avoided.

.. list-table:: Hazards
   :header-rows: 1

   * - Hazard
     - Handling
   * - A block of carrier c overwrites ring slots that c's own traceback has
       not read yet
     - the scheduler skips the carrier whose job waits or whose traceback
       runs, up to the traceback's last clock
   * - A block reads its path metrics before the previous block of the same
       carrier has written them
     - the next issue waits until the best-state tree is done, four clocks
       after the write
   * - A buffer write overtakes a block's reads after the level drops at issue
     - writes trail the reads by at least one clock, one step per clock each
   * - Traceback reads ring entries that were never written (random RAM
       contents)
     - a traceback is started only once 224 steps exist, and the first one
       reads exactly the 256 written steps
   * - An old-epoch block or traceback revalidates context
     - write-back and job creation require the block's epoch to be current,
       and the release drain drops banks whose epoch is stale
   * - Four restarts within one block wrap the 2-bit epoch, so the block's
       end looks current
     - a cancel flop on the block in the array, on the waiting job, on the
       running traceback and on each release bank is set by a restart of its
       carrier. Write-back, job creation and the drain also require it clear
   * - More than one traceback job waiting
     - the scheduler picks only when no job waits or the traceback accepts
       the waiting one in that clock, and never in the best-state clock of a
       block that can leave a job
   * - A restart of c between the pick and the issue of c's block
     - the array sets the block's cancel flop at issue, and the restart
       clears c's level and read pointer ahead of the block's step

4. Scheduling
~~~~~~~~~~~~~

A carrier requests a block when it is enabled, not restarting, holds at least
128 steps and is not in traceback. A round-robin arbiter picks among the
requests, starting after the carrier of the last pick. The pick is registered
and the block issues in the next clock, which keeps the restart and state
inputs away from the buffer levels and the array registers. The carrier's level
and read pointer step in the issue clock.

To keep the block periods of 135 and 136 clocks, the pick is made one clock
before the array can take the block. A pick is allowed in these clocks:

* any clock in which the array is idle, no block issues and no job waits
* the best-state clock of a block that cannot leave a traceback job (the
  carrier's first block, or a cancelled block)
* the clock in which the traceback accepts the waiting job, with the job's
  carrier excluded

A carrier in traceback requests again in the last clock of its traceback. The
test for a job leaves out the restart and state inputs, so a block that ends
without a job for another reason issues its successor a clock late.

A block that leaves a job issues its successor in the clock after the
traceback accepts the job, which gives 136 clocks when the job is accepted
as soon as it is made. The traceback engine itself is always idle by then.
The job before was accepted at the latest in the clock before the block
issued, and it runs for at most 131 clocks, fewer than the 135 clocks from
issue to best state. A job therefore waits only for its release bank, which
still holds the bits of the job two before it. From the accept of the
previous job on, the drain reads that bank at one bit per clock, except in
clocks in which viterbi_framer_valid is high and viterbi_framer_ready is low.
The period of a block whose job waits is thus at most the larger of 136 and
R + H clocks, where R is the number of bits released by the job two before
(160 for a carrier's first traceback, 128 otherwise) and H is the number of
clocks with viterbi_framer_valid high and viterbi_framer_ready low from the
accept of the previous job up to the accept of the block's own job. The
period reaches the bound when the drain turns to that bank in the accept
clock of the previous job and every clock counted in H finds the output queue
full. With viterbi_framer_ready held high, only the bank of a first traceback
holds a job, for a period of at most 160 clocks.

5. Burst mode
~~~~~~~~~~~~~

A burst carrier uses the same array, ring and banks. Its blocks are counted
from the burst's first step, so a burst starts on an even ring slot and its
last block starts exactly at a read position of the input buffer. The burst
marks of the code bits are read only when the carrier's burst_mode is set, so
a continuous carrier decodes as before.

5.1 Boundaries in the input buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Step assembly carries burst_start to the step formed from the marked code bit,
through a held X1 like the resolution change, and burst_last to the step that
the last code bit forms. The buffer words are unchanged. The boundaries are
kept in the flops below. Every burst has at least 1,638 steps, more than the
1,024 of a buffer, so a carrier holds at most one start and one end at a time.

.. list-table:: Burst flops per carrier
   :header-rows: 1

   * - Flop
     - Bits
     - Content
   * - burst index
     - 7
     - Step index within the burst, modulo 128, of the next step
   * - start pending, start address
     - 1 + 10
     - Buffer address of the burst's first step, until its block issues
   * - end pending, flush address, last index
     - 1 + 10 + 7
     - Buffer address of the first step of the burst's last block and the
       index of the last step within it, until the last block issues
   * - burst context
     - 1
     - The carrier's context belongs to a burst, cleared by a restart

A carrier requests a block when it holds 128 steps or when its flush
address equals its read pointer. The issue compares the read pointer with
both addresses. At the start address the block loads the known state (state 0
at zero, every other state at Delta0 = 2^(S + 1)) in place of the context
word, and the ring base, written-step count and released flag of the carrier
are cleared in the issue clock. The carrier's previous block is done by then,
and its traceback job already holds the values it took from them. At the flush
address the block is the flush block, whose length is the last index plus one
(1 to 128). Read pointer and level move by the block length. The next
burst's steps stay behind the last step in the buffer until the flush block
has issued.

5.2 Flush block and traceback
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The array runs a flush block like any other, with its own length, and
writes its path metrics back. A flush block always leaves a traceback job.
The job fields are formed when the block is done, as the table gives, with
n the length of the flush block.

.. list-table:: Traceback jobs
   :header-rows: 1

   * - Job
     - Start state
     - Bits released
     - Ring words read and released
   * - First of a burst or carrier
     - best state
     - 160
     - 128, of which the oldest 80
   * - Later
     - best state
     - 128
     - 112, of which the oldest 64
   * - Flush, no traceback before it
     - 0
     - written steps + n (at most 256)
     - every word, (bits + 1) / 2
   * - Flush after a traceback
     - 0
     - 96 + n (at most 224)
     - every word, (bits + 1) / 2

The ring keeps the 96 steps that the last traceback held back, so the flush
traceback reads only written steps. The lone last step of an odd flush block
is written to the ring in the clock it leaves the array, with zero decisions
in the odd half of its word. Its job starts on the even half in state 0, and
the zero decision of the padded half keeps the state at 0 for the last step,
so the trace path has no extra select. The padded half's bit is written to
the bank but never drained. A release bank holds 256 bits, so every flush
fits one bank.

Each bank has two more flags. The first job of a burst sets the bank's start
flag, and the drain marks the bank's first bit with burst_start. A flush job
sets the last flag, and the drain marks the bank's last bit with burst_last.

5.3 Timing
^^^^^^^^^^

A flush block of n steps takes n + 7 clocks from issue to best state, and
its traceback takes (bits + 1) / 2 + 3 clocks from accept to the last bank
write. The heaviest case of the burst mode chapter (one-packet 8PSK bursts at
rate 7/8) has flush blocks of 102 steps (109 clocks) and flush tracebacks of
198 bits (102 clocks). A flush block can be shorter than the traceback of the
job before it, so its job can also wait for the traceback engine. The period
of a block whose job waits is then at most the larger of n + 8, R + H and the
length of the previous traceback (at most 131 clocks), with R and H as in
section 4. The next burst's first block waits for the flush traceback, like
any block of a carrier in traceback.

A restart clears the start and end flags with the rest of the carrier's
input state, so a pending flush is dropped. A flush block or job that is
already running is cancelled like any other block or job.

6. Verification
~~~~~~~~~~~~~~~

The unit tests compare the decoded bits with the bit-exact model of the
decoder, or count errors against the encoder input. The table lists them.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Content
   * - ``viterbi_decode``
     - Eight active carriers of a 16-carrier build at every rate, with a
       restart, resolution changes, random input gaps and a long output
       stall. Every block period is checked, that of a block whose job
       waits against the bound of section 4. A 16-carrier capacity run at
       rate 7/8 with one code bit per clock, which must decode at least 0.79
       steps per clock. A buffer-bound run at rate 7/8 with one carrier at
       0.315 steps per clock and fifteen at 0.021, whose peak input-buffer
       level must stay within the bound of the specification with ready
       never low. Every rate at low Eb/N0. All bit-exact against the model
   * - ``viterbi_epoch_wrap``
     - Four restarts of one carrier inside one of its blocks while a second
       carrier runs, and in a second run one restart in the issue clock of
       the carrier's block. The run after the restarts must match the
       model's decode from zero metrics
   * - ``viterbi_decode_corner``
     - One carrier with 5-bit soft decisions, bit-exact against the model
   * - ``viterbi_flush``
     - Bursts from the burst transmitter's encoder and puncturer, terminated
       and completed, on a 16-carrier build at every rate and soft width with
       1, 16 and 3 packets, noise, continuous carriers beside and a restart
       with a flush pending. Last blocks of every length from 1 to 128 at
       every rate (even lengths at rate 2/3), clean and at low Eb/N0 against
       the model's burst decoder. Three-packet bursts back to back at rates
       5/6 and 7/8, also on a one-carrier build. One-packet bursts at rate
       7/8 on sixteen carriers against the rate of the burst mode chapter,
       and with one carrier at 0.315 steps per clock against the buffer
       bound. Bits, resolution changes and both burst flags are compared,
       and every flush block period and traceback length is checked
   * - ``viterbi_ber_target``
     - Rate 1/2 with 4-bit soft decisions at seven points from 2.5 to 4.0 dB
       Eb/N0, 200,000 bits each. The Eb/N0 at BER 1e-4, interpolated in
       log BER between the points that bracket it, must be within 0.2 dB of
       that of a floating-point decoder with full traceback on the same noise
   * - ``viterbi_ber_8psk_target``
     - Rate 2/3 8PSK with 4-bit soft decisions at seven points from 4.75 to
       6.25 dB Eb/N0, 200,000 bits each, with the same 0.2 dB limit against
       a floating-point decoder fed the unquantized max-log soft values. It
       measured a loss of 0.018 dB (0.045 dB by a line fit through the
       points)
   * - ``viterbi_ber_long_target``
     - The same comparison on 2,000,000 bits at 3.0, 3.5 and 4.0 dB, outside
       ``make test``

The BER tests quantize each point as carrier recovery does for a locked QPSK
carrier. The AGC holds the mean of (abs(d_I) + abs(d_Q)) / 2 at the reference
0x4000, the noise estimate of every 4,096-symbol window sets the step
D = max(floor(N / 2), 1) and its reciprocal for the next window, and the soft
value is formed by the reciprocal and shift of the carrier specification. The
first window takes its step from a lead-in window of the same noise. The step
comes to 0.23 to 0.26 of the signal amplitude between 2.5 and 4.0 dB.

The 8PSK target maps three code bits of the punctured stream to one symbol
with the Gray map of the 8PSK specification, so each symbol carries X1, Y1
and Y2 of one rate-2/3 period. The AGC rule is the same. The noise is the
mean distance of d_I and d_Q from the decided point, whose radius puts
(abs(I) + abs(Q)) / 2 at the reference, and sets the step as above. The
three max-log soft values of carrier recovery are formed from the decision
and scaled by the reciprocal of the step. The step comes to 0.087 to 0.098 of
the amplitude. The floating-point decoder takes the same max-log values
before quantization, with the punctured X2 erased.
