Verification
------------

The block is verified against a reference model written from the interface
specification alone. The model generates the stimulus and the expected packets
of every top-level test, and the testbench replays the stimulus into
``svk_demod_top``, programs it over APB4 from the register header, and checks
every packet, register read and bus handshake. Unit tests, which are described
in the chapter of each unit, use the same conventions.

1. Reference model
~~~~~~~~~~~~~~~~~~

The model is written in Python with NumPy, SciPy and reedsolo. Its parts are
listed in the table below.

.. list-table:: Model parts
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/model/svk_framing.py``
     - Transmitter of the framing chapter: packet groups with 0xB8, RS(204,188)
       through reedsolo, 12 x 17 convolutional interleaver, eight-packet
       scrambler, K = 7 encoder, puncturing 1/2 to 7/8 and mapping, with
       the 8PSK Gray map of three serial code bits per symbol
   * - ``dv/model/svk_inverse.py``
     - Independent inverse (hard-decision Viterbi decoder with full traceback,
       bit-serial descrambler, FIFO deinterleaver, reedsolo decoder) and the
       transmitter self-check
   * - ``dv/model/svk_channel.py``
     - Root-raised-cosine shaping at every sample time from a table of the
       pulse at 4,096 points per symbol with linear interpolation (within
       1e-7 of the pulse), OQPSK stagger, symbol-rate and timing offset, carrier
       frequency and phase offset, Wiener phase noise, AWGN and quantization
       to INPUT_WIDTH bits at Fs = 333.33 MHz
   * - ``dv/model/svk_filters.py``
     - SciPy design of the halfbands, the CIC droop compensator and the
       matched filter of each scenario
   * - ``dv/model/svk_settings.py``
     - Register values and coefficient words of a carrier, the start, stop
       and lock sequences
   * - ``dv/model/svk_receiver.py``
     - Double-precision receiver with the plan of the block: NCO, five-stage
       CIC, halfbands, compensator and matched filter with the programmed
       (quantized) coefficients and output gain, the timing controller,
       Farrow interpolator and Gardner PI loop, acquisition on the on-time
       interpolants (eighth power and the fold sign for 8PSK), and carrier
       recovery with AGC, Costas loop, lock detector, OQPSK quarter turn, MER
       windows and, for 8PSK, the max-log soft triples T0 and T45
   * - ``dv/model/svk_symmetry.py``
     - The sixteen 8PSK symmetries, their permutation and negation of a soft
       triple, and the tie groups per rate and puncturing phase, found from
       the encoder alone
   * - ``dv/model/svk_burst_tx.py``
     - Burst transmitter of the burst mode chapter: the preamble from its
       differential m-sequence, a payload of 1 to 16 packets through the
       framing transmitter's RS code, scrambler and encoder without the
       interleaver, with termination, completion steps and fill bits, and
       bursts of several terminals on one carrier, each with its own
       frequency, level, timing, symbol-rate offset and phase, with idle
       noise between bursts
   * - ``dv/model/svk_burst_rx.py``
     - Matched filter, burst detector and estimators of the burst mode
       chapter in double precision, tail confirmation, a payload carrier
       loop, and the burst decoder (Viterbi decoder from and to state 0,
       descrambler from bit 0, reedsolo)
   * - ``dv/model/svk_burst_check.py``
     - Burst model self-check and the long detection measurement
   * - ``dv/model/svk_top_gen.py``, ``svk_top_verdict.py``
     - Scenario reader, stimulus and program writer, and the test verdict

Every carrier is placed at the frequency of its programmed NCO word plus the
scenario's offset. The noise is one complex white floor over the whole band,
whose density is set by the Es/N0 of the first carrier, and every other carrier
is scaled to its own Es/N0 against that floor. The summed stream is scaled to
a stated RMS fraction of full scale before rounding, and the model reports the
fraction of clipped samples.

The receiver model follows the loop equations of the timing and carrier
recovery chapters in double precision: the controller and its reciprocal, the
Farrow interpolant between the middle samples of a four-sample window, the
first interpolant after a start being a mid interpolant, the timing step
change taking effect seven samples after the on-time sample, the one-symbol
carrier and AGC delays, the preload after the settle items and K frames plus
the 2,087-clock result latency, the OQPSK pairing after derotation and its
error returned to timing with the loop closed only while locked, the lock
detector, the quarter turn of a locked OQPSK carrier with its score, the
carrier lock timer with the acquisition that it requests, and the MER windows. It does not round the derotation phase, the
interpolator or any stage output, which is the point of the comparison. The
MER sums alone are taken in register units with the floor of each decision's
term, as the carrier chapter defines them, because above about 30 dB that
floor raises the block's MER by more than the test tolerance.

For 8PSK the model follows the carrier chapter in double precision. It
decides the nearest of the eight points p (unit amplitude), forms the Costas
error e = Im(y conj(p)), runs the AGC on the projection a = Re(y conj(p)), so
a locked point lies at radius A with A the AGC reference, and measures the
MER against A p. The lock metric is a - 5 |e|, and the 8PSK scenarios program
a lock threshold of A / 4. The soft triples T0 and T45 are the max-log values
of the chapter without the rounding of its weights. Acquisition takes the
eighth power with bins of Rs/8,192, and within two bins of the fold the sign
of the correlation of the fourth powers of each on-time symbol and the mid
interpolant after it chooses the alias, with the rule of the fourth power,
and the preload follows the 8PSK result latency of 2,090 clocks.
Every scenario programs the reset CARRIER_TIMEOUT of 64 unless it sets its
own. Where the START checks the lock timer (8PSK, and QPSK and OQPSK at rate
5/6) it programs the smallest CARRIER_TIMEOUT that covers the flip bound F of
the registers chapter instead, where that is larger.

The loop gains of every scenario are set for a stated loop noise bandwidth, B_L
T = 0.005 for timing and 0.01 for the carrier loop, at a damping of 0.707. The
carrier detector gain is 2 A per radian for QPSK and OQPSK and A for BPSK and
8PSK, with A the AGC reference. The Gardner gain is taken from the S-curve slope of a
raised-cosine pulse of the scenario's roll-off, at the signal level that the
level plan gives (after the AGC for OQPSK). The level plan raises the
compensator to its coefficient or norm limit, scales the matched filter to an
RMS of 2^14 per rail within the norm limit and sets the output gain for an RMS
of 2^12 per rail at the engine output, or as close as the gain field allows.
The testbench programs and the model uses the same register values.

The transmitter self-check (``make test-model_framing``) runs each rate and
modulation through the independent inverse, with and without channel bit
errors, and requires every packet after the 11-codeword deinterleaver delay to
be recovered. It also checks that three byte errors in a codeword are
corrected and that the first scrambler byte after a load is 0x03.

For 8PSK the self-check confirms the Gray map (neighbours differ in one bit,
c0 set in the lower and c1 in the left half plane, c2 set where |Q| > |I|)
and the hard demap of the transmitter's symbols. It then sends packets at
every rate through a symmetry (all sixteen at rate 1/2, two at each other
rate), forms the max-log triples, undoes the symmetry by permutation and
negation alone and decodes every packet, also at Es/N0 9 dB (rate 1/2) and
12 dB (rate 3/4). Last, it checks the tie groups: for each rate and phase it
sends a short stream under a drawn symmetry, and the hard bits under a
hypothesis must re-encode without error exactly when the hypothesis is in the
group that the encoder search gives. The groups of symmetry 0 are shown in
the table below. Symmetry c x 8 + t stands for the sent symbols conjugated
when c is 1 and then turned by t x 45 degrees, and phase p puts code bit n of
the carrier at position (n + p) mod L of the puncturing order.

.. list-table:: 8PSK tie groups of symmetry 0
   :header-rows: 1

   * - Rate
     - Phases
     - Group
   * - 1/2, 3/4
     - all
     - 0 alone
   * - 2/3
     - 0, 1, 2
     - {0, 4}, {0, 12}, {0, 8}
   * - 5/6
     - 0 and 3, 1 and 4, 2 and 5
     - {0, 12}, {0, 8}, {0, 4}
   * - 7/8
     - all
     - {0, 4, 8, 12}

Symmetry 4 is the 180 degree turn, 8 the conjugate and 12 the conjugate
turned by 180 degrees. An 8PSK carrier starts on c0 of a symbol, so at rate
2/3 its phase is always 0 and at rate 5/6 it is 0 or 3. A 180 degree step
therefore stays within the group at rates 2/3 and 7/8, and no other step of
a multiple of 45 degrees does.

Before any simulation the model receives its own stimulus. It reports the
symbol error rate against the transmitted symbols, over every rotation, the
I/Q swap and the chain delay, the acquisition bin and the MER, so a faulty
stimulus is seen before the block is blamed. The symbol error rate is taken
over up to 8,192 decisions after lock that no phase step, silence, fade or
switch-off touches. A carrier started at a planned cycle is received from the
sample at which the block enables it.

The burst receiver of the model runs on matched-filter samples with the
timing, detector, estimator and carrier plan of the burst mode chapter in
double precision. In the waiting state the timing loop is open, so the
interpolants lie on one grid of the nominal step W_n, the first one after a
restart being a mid interpolant with count 0. The detector and the estimators
of sections 2 and 3 of that chapter run on that grid, and the step of section
5.3 is applied at the sample after the look-ahead interpolant, which tags the
same symbols as any later step that lands in time. From the step on the
Gardner loop is closed with the burst gains, which change to the carrier's
own gains at payload symbol BURST.GEAR, and carrier recovery takes the
preloads on tail symbol t1. The tail is data-aided, tail symbols 16 to 31 are
counted against the known points, and the burst is abandoned above
BURST.CONFIRM or when t1 is not 15. The payload is decision-directed with the
same gear change, and its soft values go to a Viterbi decoder started and
ended in state 0, the descrambler and the Reed-Solomon decoder. The carrier
returns to waiting at the sample after the on-time interpolant of the last
payload symbol or of tail symbol 31 of an abandoned burst. The AGC gain, the
preloaded gain included, is limited to the 16 of its U4.20 format.

The self-check runs at four samples per symbol through a root-raised-cosine
matched filter of 12 symbols either side, with loop gains derived as the
top-level settings derive them for a point of unit level: burst carrier gains
of B_L T = 0.013 for QPSK and 0.01 for BPSK and 8PSK, own carrier gains of
0.005, burst timing gains of 0.01 and own timing gains of 0.005. The
detection statistics (estimators, alternating levels and noise alone) skip
the payload loops to save time. There the timing is held at the step through
the tail, and after the payload the detector is armed again on the open-loop
grid of the detection. The detections are then independent of the signal
level, and a terminal's timing offset against the grid holds for every burst
it sends.

The burst self-check (``make test-model_burst``) runs in about 50 s on one
core. Its checks are listed in the table below. Every expected value is taken
from the burst mode chapter or from an independent computation in the
self-check.

.. list-table:: Burst model self-check
   :header-rows: 1

   * - Check
     - Expected
   * - Preamble generator
     - A 6-bit register of 1 + x + x^6 visits the 63 non-zero states, and its
       first 63 bits are the chapter's b(0) to b(62)
   * - Sent preamble, BPSK, QPSK and 8PSK
     - Every symbol is +p0 or -p0 with the chapter's signs, p0 and -p0 map
       the all-zero label and the chapter's antipode label, d(1) to d(63)
       equal the register's sequence, and the tail repeats it
   * - Window correlation
     - 63 on the unique word, -1 at each of the 32 positions after it,
       aperiodic sidelobes towards earlier symbols at most 6
   * - Payload length
     - NS of the formula, of the reciprocal table and of the chapter's
       examples equals the symbols sent, for every modulation, every rate
       and N from 1 to 16, and the largest NS is 52,236
   * - Noiseless timing fit
     - Timing error at most 0.016 symbol at 16 offsets across the symbol,
       roll-off 0.2, 0.35 and 0.5
   * - Noiseless bursts
     - Three terminals at zero guard (offsets +Rs/16, -Rs/16 and 0.01 Rs,
       levels 0 dB, -10.5 dB and +6 dB) detected with no tail mismatch and
       decoded without error through the loops, tail symbol 0 placed by the
       rounded tau0 within 0.016 symbol of its centre and the first on-time
       interpolant after the step within 0.016 symbol of the centre of tail
       symbol 15, one packet at every rate and modulation, three packets at
       5/6 (QPSK) and 7/8 (8PSK), and one 16-packet burst of each modulation
   * - Estimators, QPSK Es/N0 4 dB
     - 4,000 bursts with offsets within plus and minus Rs/16 and 1,000 at each
       of +Rs/16 and -Rs/16, timing uniform over the symbol, symbol-rate
       offsets within 50 ppm and a quarter of the guards zero: frequency RMS
       at most 0.1 % of Rs and timing RMS at most 0.05 symbol, misses at
       most 1 in 1,000, no false detection, mean amplitude within 10 % and
       mean noise 0.9 to 1.3 times N0
   * - Alternating levels
     - 400 bursts at zero guard alternating between Es/N0 20 dB and 4 dB,
       at most one miss and no false detection
   * - Noise alone
     - At most 2 false detections over 1,000,000 symbols at the reset
       threshold, and the same detections at a threshold of 10.0 when the
       noise is 60 dB weaker or stronger. That comparison runs with CONFIRM
       16, so that re-arming does not depend on the preloaded gain, which
       saturates at -60 dB

The long measurement (``make test-model_burst_detection_long``, outside
``make test``) counts the misses of 10,000 QPSK bursts at Es/N0 4 dB with the
timing uniform over the symbol and of 10,000 at a quarter symbol, against at
most 10 each, and the false detections over 2,000,000 noise symbols, against
at most 2, all at the reset threshold. It also reports the estimator figures
at a quarter symbol and for 8PSK at 12 dB, which are not targets.

The hand-off measurement (``make test-model_burst_handoff_long``, outside
``make test``) sends 1,000 bursts of 16 packets of each target case (QPSK
rate 1/2 at Es/N0 4 dB, 8PSK rate 2/3 at 12 dB) and BPSK rate 1/2 at 4 dB,
with frequency offsets within plus and minus Rs/16, timing over the symbol,
symbol-rate offsets within 20 ppm and guards of 0 to 40 symbols. A burst
slips when any window of 512 payload decisions matches the sent symbols
better after a turn by a symmetry of the constellation, and the target is
no slipped and no missed burst.

2. Scenario files
~~~~~~~~~~~~~~~~~

Each top-level test is described by ``dv/tests/cases/<test>.txt``. Global keys
give the seed, the number of ADC samples, the build (NUM_CARRIERS, INPUT_WIDTH
and SOFT_WIDTH) and the RMS level. One ``[carrier N]`` section per signal
gives its modulation, code rate, symbol rate, R, h, roll-off, Es/N0, NCO
frequency, carrier frequency offset, symbol-rate offset in ppm, carrier phase,
timing offset in symbols, phase-noise linewidth, the ADC sample at which the
signal appears (0 unless given) and whether the payload repeats one packet.
A section can also override the acquisition frames and
settle items, the MER window, the resolver timeout and the framer's map
timeout (``map_timeout``), program a code rate other than the transmitted
one, and disturb the channel on purpose with the keys below.

.. list-table:: Channel and transmitter disturbances
   :header-rows: 1

   * - Key
     - Effect
   * - ``jumps``
     - Carrier phase steps, as sample and degrees pairs
   * - ``skip_symbols``
     - Transmitted symbols left out of the waveform, so the decoded stream
       loses code bits
   * - ``off_at``
     - The carrier is switched off from this sample on
   * - ``corrupt``
     - Byte errors put into codewords before interleaving, as packet and
       byte-count pairs. reedsolo decides whether each codeword stays
       correctable, and the uncorrectable ones must arrive with TUSER set
   * - ``iq_swap``
     - I and Q of the carrier's baseband exchanged before it is placed at its
       frequency (BPSK and QPSK only)
   * - ``fades``, ``fade_db``
     - The carrier attenuated by ``fade_db`` (20 dB unless given) over each
       span, as first sample and length pairs
   * - ``silences``
     - The carrier switched off (zero amplitude) over each span, as first
       sample and length pairs
   * - ``uncoded``
     - Random constellation points sent in place of the coded symbols over
       each span, as first sample and length pairs, so carrier recovery stays
       locked while no resolver hypothesis is valid
   * - ``slip_steps``, ``slip_first``, ``slip_spacing``
     - Phase steps of 90, -90 and 180 degrees placed in the resolver window
       (section 4), the first near ``slip_first`` and the others
       ``slip_spacing`` samples apart
   * - ``lock_jumps``
     - Carrier phase steps as pairs of symbols after the model's carrier lock
       and degrees
   * - ``false_lock``
     - Pairs of sync-like payload bytes one period apart over the span in
       which an 8PSK first lock can reach the planned symmetry, placed with
       the flip search model (section 4)

Carriers are placed at the powers that their Es/N0 gives over one wideband
noise floor, set by the first carrier, and the sum is scaled to the RMS
level. Where every section instead gives ``amplitude``, the RMS level of the
carrier at the ADC as a fraction of full scale, the stream is quantized
without scaling, the noise floor gives the first carrier its Es/N0 and the
Es/N0 of every other carrier follows from its level. Carriers with equal
symbol rates, symbol-rate offsets and timing offsets, started while the ADC
is held, share their symbol instants at the block.

A section can also program a lock threshold (``lock_threshold``) and a
carrier lock timeout (``carrier_timeout``) other than the model's. Where the
threshold is out of reach, the model's own receiver still locks at its usual
threshold, so that it checks the stimulus.

A carrier with ``burst = 1`` sends bursts instead of a continuous stream,
with the keys below. Lists are cycled over the bursts. Each burst carries its
own random packets and is shaped on its own at its own level, carrier phase
and frequency offset, on top of the carrier's frequency offset, symbol-rate
offset and phase noise. Es/N0 of a burst is set against the carrier's noise
floor, and the carrier's matched filter and output gain are levelled on its
bursts alone. A burst carrier must be started by ``start_at``.

.. list-table:: Burst carrier keys
   :header-rows: 1

   * - Key
     - Effect
   * - ``burst_packets``, ``burst_count``
     - N of every burst (BURST.PACKETS) and the number of bursts
   * - ``burst_lead``, ``burst_first_sample``
     - Symbols from the carrier's enable, or from ``burst_first_sample``
       where given, to symbol 0 of the first burst
   * - ``burst_guard``
     - Symbols between the last payload symbol of a burst and the next
       unique word, 0 for the next symbol
   * - ``burst_esn0_db``, ``burst_offset_hz``, ``burst_timing``
     - Es/N0, frequency offset and symbol fraction of each burst's start
   * - ``burst_wrong_tail``
     - Bursts sent as a unique word, the inverted tail and no payload
   * - ``burst_grid_first``
     - The bursts are moved, after a first model run, so that the first
       detection finds its on-time interpolant this fraction of a symbol
       after the centre of unique-word symbol 63 (0.5 puts the centre on a
       mid interpolant)
   * - ``burst_confirm``, ``burst_threshold``, ``burst_gear``
     - BURST.CONFIRM, BURST_DETECT and BURST_GEAR, reset values unless given
   * - ``burst_bandwidth``, ``burst_timing_bandwidth``
     - B_L T of the burst carrier gains (0.013 for QPSK and 0.01 for BPSK
       and 8PSK unless given) and of the burst timing gains (0.01)
   * - ``output_boost``
     - Output level above the usual 2^12 RMS per rail, for bursts far below
       the carrier's loudest

Burst carriers have five sequence steps of their own. ``burst_packets``
waits for every packet that the model decodes, ``burst_counters`` checks the
confirmed, abandoned and sync error counters against the model's and the
cycle and polarity slip counters against zero, ``burst_restart C B F``
restarts carrier C at fraction F of the payload of its burst B,
``burst_losses`` allows the packets of a burst cut by a restart to be missing,
and ``switch C S CYCLE`` stops carrier C, gives it the shadow set and
coefficients of scenario carrier S and a START from a planned cycle, and only
then lets the scoreboard expect the packets of S. The STOP is needed because
coefficients cannot be written while the carrier runs. Before any simulation the model's burst receiver must decode every burst
that its span covers bit-exact and abandon every wrong tail, or the test
fails. The packets that it decodes, in order, are the expected packets.

The ``[sequence]`` section lists the steps of the test, which the model turns
into the operations that the testbench executes. A ``start_at`` step writes
the START at a planned cycle, and the model's receiver of that carrier starts
at the sample at which the block enables it. A ``rate_rules`` step sums the
four rate rules of the register chapter (section 7) over the configured
carriers and stops the model unless the START accepts the whole set. A
global ``runs`` key names
several runs of one stimulus, and a step prefixed with a run name and a colon
belongs to that run alone. The model writes the
stimulus, the expected packets and the program into the test's build folder,
and nothing large is committed.

3. Testbench
~~~~~~~~~~~~

The testbench (``dv/top``) is plain SystemVerilog for Verilator. It drives
every input on the falling clock edge and samples on the rising edge. It
contains the following parts.

* ADC model. One sample per clock from the stimulus file, with optional
  random gaps on ``adc_valid``.
* APB4 driver. Transfers with random ``apb_pprot`` and random write data on
  reads, checks of PSLVERR and of the number of wait states (1, or
  NUM_CARRIERS + 6 for a START), and register reads against expected values
  under a mask. Addresses come from ``sw/svk_regs.h`` through the model.
* AXI4-Stream sink. Random ``axis_tready`` with long stalls at a programmed
  rate, and ``axis_carrier_ready`` set per carrier by the program.
* Scoreboard per carrier. The first packet after a start or reset is located
  in the model's packet list, and every later packet must be the next one,
  bit-exact, with TUSER low. The framer delivers no codeword from the first
  11 periods of its deinterleaver, so no packet with TUSER high is accepted in
  these high Es/N0 tests, except the packets that the transmitter made
  uncorrectable, which must arrive in their place with TUSER high. In an
  identical-payload test every packet must equal the one payload. Where a
  test disturbs a carrier on purpose, the scoreboard of that carrier accepts
  lost packets and TUSER packets, and every good packet must still be a
  transmitted packet later than the one before it.
* Counter checks. At the end of a test DELIVERED_COUNT must lie between the
  scoreboard's counts before and after its read, DROPPED_COUNT and
  OVERRUN_COUNT must be 0, the three lock bits of STATUS must be set, and
  LOCK_LOSS_COUNT must be 0 where the model loses no lock. A test that
  compares lock losses requires LOCK_LOSS_COUNT to equal the lock losses of
  the model's receiver over the whole stimulus.
  CORRECTED_BYTE_COUNT must equal the byte errors that the transmitter put
  into the packets received, and UNCORRECTABLE_COUNT the TUSER packets
  received, each plus what the up to three packets still held in the block
  may add. Between a mark after a carrier's first packet and the end of the
  test, its overrun, lock-loss, slip, timeout, sync-loss, drop and RS counters
  must not move, the RS counters only where the model sees no symbol error
  at an Es/N0 of 18 dB or more and the transmitter adds none.
* Packet record. Every packet received is written to ``results.txt`` with
  its carrier, cycle, TUSER, the transmitted index that the scoreboard gave it
  and a checksum of its bytes, so the verdict can place flagged packets and
  compare runs.
* Event counts. A step polls EVENT_STATUS of a carrier over a span of cycles
  and clears each event it sees, so it counts every event that is more than
  one poll (about 70 cycles) after the one before. A trace step polls every
  20 cycles or so and records the cycle of each event it sees.
* MER windows. Each window closed during a step is recorded with its carrier
  and the cycle of the read that saw it close.
* Interrupt checks. For each event the testbench waits until the bit is
  pending, and then checks ``irq``, IRQ_STATUS and EVENT_PENDING with the
  event masked, enabled, masked again, after a W1C write of zeros, enabled
  again, and after a W1C write of its own bit.
* Bound checkers ``svk_top_apb_checker`` and ``svk_top_axis_checker``.
* Acquisition request monitor. ``svk_top_acq_monitor`` is bound to
  ``svk_acq`` and keeps the engine's preload parity of every carrier from
  ``carrier_acq_preloaded`` and ``regs_restart``, as the acquisition chapter
  defines it. Every request of carrier recovery or the resolver whose parity
  differs is written to ``acq_requests.txt`` with its cycle and the clocks
  since the carrier's last preload.
* Handshake monitors. ``svk_top_hold_monitor`` is bound to ``svk_timing``,
  ``svk_carrier`` and ``svk_resolver`` on ``engine_timing``,
  ``timing_carrier``, ``carrier_resolver`` and ``resolver_viterbi``. It
  counts the items and the clocks with valid high and ready low, and writes
  them with the longest hold and the first and last held cycle to
  ``hold_<handshake>.txt``. A ``hold_check`` step fails on any held clock or
  on a handshake without items, and a ``hold_report`` step prints the
  figures alone.
* A cycle watchdog, set by the program of every test.

The properties of the bound checkers are listed in the table below.

.. list-table:: Top-level properties
   :header-rows: 1

   * - Checker
     - Property
   * - APB
     - PREADY, PSLVERR low and PRDATA zero while ``rst_n`` is low
   * - APB
     - No X on PSEL, PENABLE, on PREADY and PSLVERR in an access phase, or on
       PRDATA at the end of a read
   * - APB
     - Setup followed by access, request stable during wait states, first
       access cycle a wait state, PSLVERR only with PREADY, PRDATA zero
       outside a completing read
   * - AXI4-Stream
     - TVALID low while ``rst_n`` is low, no X on TVALID, TREADY or the
       carrier-ready bits, no X on the payload while TVALID
   * - AXI4-Stream
     - Payload stable while TVALID and not TREADY, TVALID held inside a packet
   * - AXI4-Stream
     - TLAST exactly on byte 188, byte 0 equal to 0x47, TID and TUSER constant
       within a packet, TID below NUM_CARRIERS
   * - AXI4-Stream
     - A packet of carrier c starts only if ``axis_carrier_ready[c]`` was high
       at the previous clock edge

The testbench takes NUM_CARRIERS, INPUT_WIDTH and SOFT_WIDTH as parameters.
Each build configuration has one Verilator build, shared by its tests, and a
scenario names the build that it was written for, which the testbench
checks. Every simulation runs with ``+verilator+rand+reset+2``, so flops and RAMs start
from random values, and with assertions on. The bound checkers
(``rtl/svk_checkers.f``) are part of the build. The top-level builds are
made with Verilator ``-O3``, which inlines every module. On the same
stimulus their results equal those of the default level, and the
simulations of ``top_mer``, ``top_integer_sps`` and ``top_8psk_fold`` took
8 to 17 % less processor time, for about 12 % more build time.

4. Top-level tests
~~~~~~~~~~~~~~~~~~

The top-level tests are listed below. Each runs with ``make test-<name>
JOBS=2`` and builds in ``build/<name>``. A test passes only when the
simulation ends with no error, every required packet has arrived, and every
figure is within its limit.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``model_framing``
     - Model only, all rates, BPSK, QPSK and OQPSK mapping
     - Transmitter against the independent inverse
   * - ``model_burst``
     - Model only, burst format of every modulation, rate and packet count,
       bursts at Es/N0 4 dB and noise alone
     - Burst transmitter, detector and estimators against the burst mode
       chapter (section 1)
   * - ``top_burst_basic``
     - Two QPSK rate 1/2 burst carriers at 20 Msym/s and Es/N0 10 dB, four
       one-packet bursts on one and two three-packet bursts on the other,
       guards of 7 to 60 symbols, 400,000 samples
     - Every packet bit-exact and in order, burst counters as the model's, no
       slip, drop or overrun
   * - ``top_burst_rates``
     - Five burst carriers at 14 and 16 Msym/s: QPSK 1/2 with 3 packets,
       8PSK 2/3 with 1, BPSK 3/4 with 1, QPSK 5/6 with 16 and 8PSK 7/8 with
       3, Es/N0 7 to 16 dB, burst offsets to plus and minus Rs/16,
       symbol-rate offsets to 50 ppm, 1 kHz phase noise on two carriers,
       560,000 samples
     - As ``top_burst_basic``
   * - ``top_burst_back_to_back``
     - Three-packet bursts at zero guard, QPSK 5/6 (4 bursts) and 8PSK 7/8
       (6 bursts) at 20 Msym/s, whose flush blocks hold 41 and 43 steps,
       520,000 samples
     - As ``top_burst_basic``
   * - ``top_burst_levels``
     - Ten one-packet QPSK rate 1/2 bursts alternating between Es/N0 20 dB
       and 4 dB, guards of 0 to 25 symbols, 640,000 samples
     - As ``top_burst_basic``
   * - ``top_burst_40m``
     - Two QPSK rate 1/2 burst carriers at 40 Msym/s whose unique words end
       in the same symbol, five bursts each, 300,000 samples
     - As ``top_burst_basic``
   * - ``top_burst_offsets``
     - Four burst carriers whose first bursts are placed with the symbol
       centre on a mid interpolant (two QPSK), a quarter symbol off (BPSK)
       and on an on-time interpolant (8PSK), bursts at +Rs/16 and -Rs/16,
       420,000 samples
     - As ``top_burst_basic``
   * - ``top_burst_wrong_tail``
     - Unique words followed by the inverted tail and no payload, two on a
       QPSK carrier and one on an 8PSK carrier, among real bursts, 330,000
       samples
     - Wrong tails abandoned (BURST_ABANDONED_COUNT 2 and 1), the real
       bursts bit-exact
   * - ``top_burst_restart``
     - A START in the middle of the payload of the second of four
       three-packet QPSK bursts, beside a BPSK burst carrier, 520,000 samples
     - The bursts after the restart bit-exact, at most the three packets of
       the cut burst missing, burst counters as the model's
   * - ``top_burst_first``
     - First unique words 3 symbols and 0 symbols after the enable, 160,000
       samples
     - As ``top_burst_basic``
   * - ``top_burst_switch``
     - Carrier 0 from continuous QPSK to burst QPSK and carrier 1 from burst
       BPSK to continuous QPSK by a STOP and a START each, carrier 2
       continuous throughout, 1,000,000 samples
     - Packets of each mode bit-exact, burst counters as the model's, no drop
       or overrun on any carrier
   * - ``top_burst_sixteen``
     - Sixteen carriers at 5 Msym/s, eight burst carriers (8PSK 7/8, QPSK 3/4
       and BPSK 5/6, five bursts each at zero guard) whose first unique words
       end within 3 symbols, eight continuous carriers, 1,600,000 samples
     - Burst packets bit-exact, carrier, resolver and framer lock of every
       continuous carrier, no drop or overrun
   * - ``top_burst_handoff``
     - Two QPSK rate 1/2 bursts at Es/N0 4 dB and four 8PSK rate 2/3 bursts
       at 12 dB, 16 packets each, 40 Msym/s, offsets to plus and minus
       Rs/16, 500,000 samples
     - As ``top_burst_basic``, so no cycle slip
   * - ``top_burst_handoff_long``
     - The hand-off target, 1,000 bursts of each case of ``top_burst_handoff``,
       about 219,000,000 samples, outside ``make test``
     - As ``top_burst_handoff``
   * - ``top_burst_bpsk_data``, ``top_burst_bpsk_data_1_12_3``,
       ``top_burst_bpsk_data_2_16_5``
     - One BPSK rate 3/4 burst carrier at 40 Msym/s with the reset THRESHOLD
       and CONFIRM, started while ``adc_valid`` is low, on 3,000 symbols of a
       coded rate 3/4 BPSK payload of another terminal at Es/N0 20 dB, then
       a burst 60 symbols after the data and more after 200 to 300 symbols
       of noise, on the 16-, 1- and 2-carrier builds
     - Every real burst bit-exact and in order, burst counters as the
       model's
   * - ``top_burst_spacing``
     - QPSK rate 7/8 burst carriers 12 (38.7 Msym/s), 0 and 2 (19.3 Msym/s)
       started while ``adc_valid`` is low, so that their first items reach
       svk_burst one and two clocks apart, idle noise at Es/N0 22 dB
     - Bursts bit-exact, burst counters as the model's, BURST_METRIC of the
       first burst of each carrier within 0.5 % of the fixed-point detector
       on the model's interpolants, every checker assertion quiet
   * - ``top_burst_spacing_sixteen``
     - Sixteen burst carriers of 1.25 to 20 Msym/s, 76.25 Msym/s in all,
       started while ``adc_valid`` is low
     - As ``top_burst_spacing``
   * - ``top_framer_low_hits``, ``top_framer_low_hits_1_12_3``,
       ``top_framer_low_hits_2_16_5``
     - QPSK rate 5/6 at 40 Msym/s with I and Q swapped, Es/N0 20 dB, a START
       with FRAMER.HITS 1 (or 0) and then one with HITS 2, MISSES 1 and
       MAP_TIMEOUT 4, on the 16-, 1- and 2-carrier builds
     - The first START refused with PSLVERR, then 2 and 8 bit-exact packets
       by the flip bound F with one period per flip plus the delivery bounds
       of the framer chapter (section 9). Before the run the flip search
       model (``svk_flip_search.py``, the rules of the framer chapter,
       sections 3, 3.1 and 8) must lock within that bound over start phases
       and flip latencies on each carrier's own stream
   * - ``top_8psk_map_timeout_1_12_3``, ``top_8psk_map_timeout_2_16_5``
     - 8PSK rate 7/8 at 38.7 Msym/s, Es/N0 24 dB, HITS 3, MISSES 3, a START
       with MAP_TIMEOUT 2 and then one with 3, followed by -90 degree steps
     - The first START refused with PSLVERR, then for the first step the
       switch and three flips (4 cycle slips) and one sync loss, FRAMER_LOCK
       back within the flip bound, packets bit-exact
   * - ``top_8psk_false_lock_1_12_3``
     - 8PSK rate 7/8 at 38.7 Msym/s, Es/N0 24 dB, symmetry 5, first lock at
       HITS 2, MISSES 1 and MAP_TIMEOUT 3, with a pair of sync-like payload
       bytes one period apart starting in every period over which the flip
       can reach the right member
     - One flip after carrier lock (CYCLE_SLIP_COUNT), 2 and 6 bit-exact
       packets by F with one period per flip plus the delivery bounds of the
       framer chapter (section 9), and the flip search model locking after
       the one flip within that bound over start phases and flip latencies
   * - ``top_qpsk_basic``
     - One QPSK carrier, rate 1/2, 20 Msym/s, R = 3, h = 1, roll-off 0.35,
       Es/N0 25 dB, 20 kHz and 20 ppm offset, 1,450,000 samples
     - Register identification and refused accesses, start, acquisition bin
       within one bin of the model, 8 consecutive bit-exact packets after lock
       by cycle 1,420,000 with sink back-pressure, no cycle slip counted from
       the start to the last packet, no drop and no overrun
   * - ``top_reset``
     - As above on another NCO frequency, 2 % gaps on ``adc_valid``,
       2,450,000 samples
     - Two packets, reset while a packet is on the stream, first APB access in
       the first cycle after release, restart, acquisition, four packets, no
       cycle slip counted after either start
   * - ``top_mer``
     - QPSK, roll-off 0.35, 8 Msym/s, R = 8, h = 1, Es/N0 12 dB, 30 kHz and
       10 ppm offset, 1,700,000 samples
     - MER over five consecutive windows of 4,096 symbols (20,480 symbols)
       that start after carrier lock, read from MER_ERROR and MER_SIGNAL,
       within 0.3 dB of the model's MER over the windows of the same index
       counted from the carrier's enable at a planned cycle
   * - ``top_identical``
     - Identical payload, rate 3/4, roll-off 0.25
     - 12 packets equal to the payload, which the framer yields only at the
       true sync position
   * - ``top_oqpsk_45``
     - OQPSK at 45 degrees, 40 kHz and 15 ppm offset
     - Acquisition bin and 8 bit-exact packets
   * - ``top_reprogram``
     - Carriers 0 and 1 running, carrier 1 stopped and restarted on a BPSK
       signal at another frequency and rate
     - Carrier 1 decodes the new signal, carrier 0 delivers 20 consecutive
       packets throughout, and neither carrier counts a cycle or polarity
       slip in either run of carrier 1, because no phase step is sent
   * - ``top_carrier_timeout``
     - One QPSK carrier, rate 1/2, 20 Msym/s, silent until ADC sample 100,000,
       after its first acquisition has ended, 1,750,000 samples
     - The first preload misses, the carrier lock timer (reset value) asks for
       acquisition again, the acquisition bin read after the packets is within
       one bin of the model's second acquisition, 6 bit-exact packets, no
       cycle slip, no drop
   * - ``top_sixteen``
     - Sixteen carriers, 79.5 Msym/s in all: BPSK, QPSK and OQPSK, every
       code rate on at least three carriers, R from 2 to 48 and h from 0 to
       3, both prefilter lanes loaded (0.97 and 0.85 of a lane), NCOs from
       -145 to +131 MHz, each carrier with its own offsets, phase and Es/N0
       (19 to 25 dB, about equal carrier powers), Wiener phase noise of
       300 Hz on carrier 4 and 1,000 Hz on carrier 10, one acquisition frame
       each, 5,000,000 samples at 0.38 of full scale. Carriers 4 and 10
       start first, each while no acquisition runs
     - Every acquisition bin within one bin of the model, except on the two
       carriers with phase noise, whose bin must hold at least 0.6 of the
       model's peak power. Three bit-exact packets per carrier in order,
       steady counters from the first packet to the end, and the counters of
       every carrier against the scoreboard
   * - ``top_rate_extremes``
     - 40 Msym/s QPSK at D = 3 (R = 3, h = 0), 0.25 Msym/s QPSK rate 7/8 at
       D = 512 (R = 64, h = 3, Es/N0 40 dB, about the power of the fast
       carrier) and a 12 Msym/s carrier, 3,700,000 samples
     - Acquisition bins, 8 bit-exact packets on the two fast carriers,
       carrier and resolver lock of the slow carrier (its decoded code bits
       satisfy the inner code), counters against the scoreboard
   * - ``top_rate_extremes_long``
     - As ``top_rate_extremes`` over 40,000,000 samples in a build with
       NUM_CARRIERS = 3, outside ``make test``. The 0.25 Msym/s carrier is
       started at cycle 200,000, after the other two have acquired
     - Acquisition bins of the three carriers. The slow carrier's MER over
       five windows of 2,048 symbols within 0.3 dB of the model's MER over
       the windows of the same index from the carrier's enable, because the
       carrier still settles for about 10,000 symbols after lock. Two
       bit-exact packets of the slow carrier with steady counters between
       them, 8 bit-exact packets on each fast carrier, and the counters of
       every carrier against the scoreboard
   * - ``top_irq``
     - Carrier 0 with a -90 and a 180 degree phase jump, a lost symbol and
       then no signal, carrier 1 programmed with the wrong code rate,
       carrier 2 with four packets given 3, 9, 6 and 12 byte errors, carrier
       3 started with a matched filter over the norm limit
     - Every event source except OVERRUN raised and checked at ``irq``,
       IRQ_STATUS and EVENT_PENDING, the -90 degree slip counted once, the
       uncorrectable packets delivered with TUSER, the exact corrected-byte
       and uncorrectable counts
   * - ``top_slip``
     - One QPSK carrier, rate 3/4, 20 Msym/s, Es/N0 22 dB, with phase steps
       of 180, +90 and -90 degrees at samples 600,000, 800,000 and 1,000,000
       while packets flow
     - Exactly 2 cycle slips and 1 polarity slip counted from the first
       packets to the end, no lock loss and no sync loss, every packet
       without TUSER bit-exact and in order, no packet index missing and at
       most 14 packets flagged per step, 12 bit-exact packets in all
   * - ``top_slip_random``
     - Three QPSK carriers at 20 Msym/s, rates 1/2, 3/4 and 7/8, Es/N0
       20 dB, with 5, 7 and 8 phase steps of 90, -90 and 180 degrees at
       drawn positions of the resolver window, each carrier's first two on
       the first and last symbol of a window, from the time the carriers
       deliver packets, 3,000,000 samples
     - Every 90 degree step counted once in CYCLE_SLIP_COUNT and every 180
       degree step once in POLARITY_SLIP_COUNT. The two counts are read
       1,000 cycles ahead of every step after a carrier's first, and each
       read must hold exactly the steps before it, by kind, so a step counted
       twice and another missed fails. No lock or sync loss, every
       packet without TUSER bit-exact and in order, and for each step no
       index lost and at most the packets flagged that the resolver chapter
       allows (14 or 15) among the packets that the step can reach. The test
       prints the window positions that it covered
   * - ``top_slip_random_oqpsk``
     - As ``top_slip_random`` on three OQPSK carriers, with 4, 6 and 8 steps
       starting later, because OQPSK pulls in more slowly, lock timer of 32
       units
     - As ``top_slip_random``, every 90 degree step counted once as a cycle
       slip through the quarter turn of the carrier loop, with the counts
       read ahead of every step in the same way. LOCK_LOSS_COUNT is read
       against 0 and against the lock losses of the model's receiver, which
       makes the quarter turns too
   * - ``top_determinism``
     - Sixteen carriers on one stimulus of 4,000,000 samples, 77.4 Msym/s in
       aggregate. Carrier 4 is QPSK at rate 7/8 and 25 Msym/s, with no phase
       noise and phase steps of 90, -90 and 180 degrees 542, 2,590 and 4,599
       symbols after the model's carrier lock. Fourteen busy carriers share
       3.47222 Msym/s and a CIC ratio of 48, and carrier 10 keeps the 1,000 Hz
       phase noise of ``top_sixteen``. Two runs of the same build, carrier 4
       alone and beside the fifteen others. Carrier 4 starts at cycle 16,000
       in both runs and is acquired before any busy carrier starts. The busy
       carriers start from cycle 34,028, the fourteen of one rate 96 clocks
       (one symbol) apart, so their symbols reach carrier recovery in bursts
       while carrier 4 locks. Carrier 4's acquisition settle of 101 items
       places its carrier lock on the second symbol of resolver window 3 in
       the block, so that window is not steady, and its first step comes 33
       symbols into window 4, ahead of resolver lock
     - Each run against the model (acquisition bin, bit-exact packets, no
       index lost), exactly one cycle slip on carrier 4 (the -90 degree
       step, the first step coming before resolver lock), and in the busy
       run every carrier's acquisition bin and at least one bit-exact
       packet per carrier. Between the runs the same packets of carrier 4
       up to the end of the shorter run (at least its first 12) in the same
       order with the same TUSER and bytes, the same counters and status
       read after its twelfth packet, and the same count of every event but
       DELIVERED, counted from cycle 37,000 to 637,000. In the busy run a
       burst holds carrier 4's last symbol without lock in the queue until
       after the lock has risen, so a resolver that read the live carrier
       lock would take window 3 as steady, enter resolver lock one window
       early and count the first step
   * - ``top_acq_single``
     - One QPSK carrier, rate 1/2, 20 Msym/s, carrier lock timer off,
       resolver timeout 600 symbols, switched off at sample 400,000 after
       it decodes, 1,000,000 samples
     - ACQ_DONE traced in spans of 2,000 cycles over 560,000 cycles. No
       job within one job length of the previous result, and from the second
       result on one result every three timeouts (30,000 cycles) as the
       request rules give, with the tolerance of one span and 200 cycles.
       Where the register header has ACQ_DONE_COUNT, it must move by the
       results traced
   * - ``top_acq_stale``
     - Uncoded QPSK at 40 Msym/s (carrier 0), carrier lock timer on and
       resolver timeout of one symbol, beside coded 8PSK at 40 Msym/s
       (carrier 1, rate 3/4, lock timer and resolver timeout off) that loads
       the resolver, 1,040,000 samples
     - At least two requests of an earlier preload recorded by the request
       monitor. ACQ_DONE traced in spans of 1,000 cycles over 800,000
       cycles, and from the second result on one result per job and lock
       window (14,903 cycles), with the tolerance of one span and 200
       cycles. ACQ_DONE_COUNT must move by the results traced
   * - ``top_lock_fsm``
     - Two QPSK carriers at 20 Msym/s. Carrier 0 (rate 1/2) has a lock
       threshold of 32,767, above the AGC reference, and a lock timeout of
       64 units. Carrier 1 (rate 3/4) is switched off for 150,000 samples
       from sample 500,000, 1,450,000 samples
     - Carrier 0 reaches framer lock (resolver lock needs carrier lock and
       never rises), and STATUS then and at the end shows HYPOTHESIS_LOCK set
       with CARRIER_LOCK and RESOLVER_LOCK clear. No ACQ_DONE, cycle-slip or
       resolver-timeout event follows over 600,000 cycles, 12 bit-exact
       packets arrive in order, and no lock loss, sync loss, cycle slip or
       resolver timeout is counted. Carrier 1 delivers 6 good packets sent
       after its signal returns
   * - ``top_restarts``
     - Two QPSK carriers at 20 Msym/s, rate 3/4 and 2/3
     - Carrier 1's sink unready for 250,000 clocks while carrier 0 delivers
       every packet and carrier 1 drops, then four STARTs of carrier 1 in a
       row with its packets still queued. Carrier 1's packets afterwards are
       in sequence from the new run's first one, 3 of them bit-exact, so no
       packet of an earlier run follows the restarts. Carrier 0 delivers 45
       packets in sequence with steady counters, no drop and counters
       against the scoreboard
   * - ``top_iq_swap``
     - One QPSK carrier, rate 5/6, 20 Msym/s, with I and Q exchanged in the
       channel and a map timeout of 6 sync periods
     - 12 bit-exact packets by cycle 1,270,000, no cycle or polarity slip
       counted, no drop
   * - ``top_fades``
     - One QPSK carrier, rate 3/4, 20 Msym/s, Es/N0 22 dB, with three fades
       of 1,500 samples, 20 dB deep, and then three 180 degree phase steps,
       each about 24 bits after a transmitted sync byte
     - Every packet without TUSER bit-exact and in order, no packet index
       missing, at most 14 packets flagged per disturbance, 3 polarity
       slips, no lock or sync loss. With the stream drained,
       UNCORRECTABLE_COUNT equals the packets received with TUSER, at least
       24 of them, DELIVERED_COUNT equals the packets received, and at least
       20 bytes corrected and at most 8 per packet without TUSER
   * - ``top_sixteen_reprogram``
     - As ``top_sixteen`` over 7,500,000 samples, with the same phase noise
       and planned starts and a seventeenth signal (QPSK rate 7/8 at
       150 MHz), outside ``make test``. Once every carrier has delivered,
       carrier 15 is stopped, moved to the seventeenth signal and started
     - Acquisition bins as in ``top_sixteen``, and the bin of the
       seventeenth signal within one bin of the model. Carrier 15 delivers
       2 bit-exact packets of the new signal with no drop or overrun, and
       the other fifteen deliver 4 packets in sequence with steady counters
       and counters against the scoreboard
   * - ``top_corner_1_12_3``
     - Build with NUM_CARRIERS = 1, INPUT_WIDTH = 12, SOFT_WIDTH = 3, one
       QPSK rate 3/4 carrier at 30 Msym/s
     - BUILD register, unmapped carrier block, 6 bit-exact packets, steady
       counters and counters against the scoreboard
   * - ``top_corner_2_16_5``
     - Build with 2 carriers, 16-bit input and 5-bit soft decisions, QPSK
       rate 1/2 and OQPSK rate 2/3
     - As above, 4 packets per carrier
   * - ``top_corner_5_12_5``
     - Build with 5 carriers, 12-bit input and 5-bit soft decisions, carriers
       1, 2 and 4 running (OQPSK, BPSK and QPSK at rate 3/4)
     - As above, 4 packets per carrier, TID 4 delivered
   * - ``top_rolloff_020``
     - One QPSK carrier, rate 1/2, 8 Msym/s, roll-off 0.20, Es/N0 12 dB,
       2,400,000 samples
     - MER over five windows within 0.3 dB of the model with the same loop
       gains, over the windows of the same index from the planned enable,
       then 4 more bit-exact packets, all received after the last MER
       window, no cycle slip, no drop
   * - ``top_oqpsk_turns``
     - Two OQPSK carriers at rate 1/2, 20 Msym/s, Es/N0 20 dB, 1,800,000
       samples. Carrier 0 sends uncoded symbols up to sample 100,000, so it
       locks with no valid resolver hypothesis, and meets a 90 degree step
       2,500 symbols after the model's carrier lock. Carrier 1 sends 24,000
       samples of uncoded symbols once it delivers, which unlocks its
       resolver with carrier lock held, and meets a -90 degree step inside
       them. Three later steps of carrier 0 and one of carrier 1, of 90 and
       -90 degrees, come in resolver lock
     - STATUS just ahead of the two early steps shows carrier lock without
       hypothesis or resolver lock. These steps give no CYCLE_SLIP event in
       a trace of 8,000 cycles, and the model turns for them. Each later
       step gives exactly one CYCLE_SLIP event, whose cycle bounds the turned
       symbol from above (it cannot leave carrier recovery before the enable
       plus its index in symbols), and that bound, with three symbols of
       margin for the model's symbol count, must lie within 64 symbols of
       the step. Three and one cycle slips and no polarity slip, no lock
       loss or resolver timeout, no sync loss on carrier 0 and at most one
       on carrier 1, and 12 bit-exact packets per carrier, 12 and 6 of them
       sent after the uncoded spans. The marks of the early turns (resolver
       chapter, section 7) cannot be seen from the top, because the framer
       has not locked yet on carrier 0 and hunts again on carrier 1, whose
       code bits stop while its resolver is unlocked
   * - ``top_oqpsk_low_esn0``
     - One OQPSK carrier at rate 1/2, 20 Msym/s, with the reset lock
       threshold of A / 4, at Es/N0 7.5 dB, 3,600,000 samples and no phase
       step. 7.5 dB is the
       lowest Es/N0, in steps of 0.5 dB, at which the model's receiver locks
       and its hard-decision decoder recovers every packet: at 7 dB the model
       loses lock and recovers none
     - Every event counted over 3,360,000 cycles (201,600 symbols) from
       cycle 150,000, with the carrier locked before then. No CYCLE_SLIP,
       LOCK_LOSS, POLARITY_SLIP, SYNC_LOSS or RESOLVER_TIMEOUT event, no
       cycle or polarity slip counted and LOCK_LOSS_COUNT 0, the three locks
       set at the end and 100 bit-exact packets
   * - ``top_integer_sps``
     - QPSK rate 2/3 at exactly 2 samples per symbol (D = 5, W = 1.0) and
       QPSK rate 7/8 at exactly 4 (D = 8, W = 0.5), no symbol-rate offset,
       1,500,000 samples
     - Acquisition bins, 12 and 4 bit-exact packets, steady counters and the
       counters against the scoreboard
   * - ``top_fold``
     - Two QPSK carriers at 12 Msym/s with offsets of +0.99 and -0.99 times
       Rs/8, on both sides of the fourth-power fold, 1,700,000 samples
     - Acquisition bins 507 and -507 as the model gives, 3 bit-exact packets
       per carrier, no cycle slip
   * - ``top_oqpsk_phases``
     - Six OQPSK carriers at 10 Msym/s, rates 1/2, 2/3, 3/4, 5/6, 7/8 and
       2/3 at carrier phases 0, 45, 90, 135, 180 and 270 degrees, each with
       its own frequency and symbol-rate offset, lock timer of 32 units (35
       at rate 5/6), 1,800,000 samples
     - Acquisition bins, 2 bit-exact packets per carrier, no cycle slip,
       counters against the scoreboard
   * - ``top_8psk_mer``
     - 8PSK rate 2/3, roll-off 0.35, 8 Msym/s, R = 8, h = 1, Es/N0 16 dB,
       30 kHz and 10 ppm offset, started at cycle 20,000, 1,800,000 samples
     - 8PSK accepted in MODE. MER over five consecutive windows of 4,096
       symbols (20,480 symbols) after carrier lock, read from MER_ERROR and
       MER_SIGNAL, within 0.3 dB of the model's MER over the windows of the
       same index from the carrier's enable. Each MER check takes the
       windows of its own carrier only
   * - ``top_8psk_rates``
     - Five 8PSK carriers at 12 Msym/s, one per code rate, each with its
       own frequency and symbol-rate offset and Es/N0 (20 to 24 dB),
       200 Hz of phase noise on the rate 2/3 and 5/6 carriers, 1,250,000
       samples
     - Acquisition bins of the three carriers without phase noise, 3 or 4
       bit-exact packets per carrier, no cycle or polarity slip, counters
       against the scoreboard
   * - ``top_8psk_fold``
     - Three 8PSK carriers at 12 Msym/s with offsets of +749.4, -749.4 and
       +751.2 kHz (true bins 511.6, -511.6 and 512.8, Rs/16 = 750 kHz),
       Es/N0 20 dB, 1,100,000 samples
     - Acquisition bins within one bin of the model's 512, -512 and 513,
       which need the fold sign on the first and third carriers, 2 or 3
       bit-exact packets per carrier, no cycle slip
   * - ``top_8psk_steps``
     - Four 8PSK carriers at 16 Msym/s, rates 1/2, 3/4, 2/3 and 7/8, Es/N0
       20 dB, four phase steps each of 45, 90, 180 and -45 degrees in a
       drawn order at drawn positions of the resolver window, from the time
       the carriers deliver packets (from cycle 1,000,000), map timeout of 3
       at rates 2/3 and 7/8, 3,250,000 samples
     - Cycle and polarity slips read 1,000 cycles ahead of every step after
       the first and at the end. Every step at rates 1/2 and 3/4, and every
       step but the 180 degree one at rates 2/3 and 7/8, is one cycle slip
       with no sync loss, no index lost and at most the packets flagged that
       the resolver chapter allows (13 at rate 1/2, 14 at 3/4, the same
       formula without the 204 bytes of old polarity at 2/3 and 7/8). The
       180 degree step stays within the tie group and counts one to G - 1
       flips (1 at rate 2/3, 1 to 3 at rate 7/8, depending on the symmetry
       held), may cost one sync loss, and may lose or flag the packets of
       the framer's recovery (misses, one map timeout per flip, hits and two
       sync periods, spread over 13 more codewords by the interleaver). No
       polarity slip, no lock loss, 6 bit-exact packets per carrier at the
       end
   * - ``top_8psk_minus90``
     - Two 8PSK carriers at 32 Msym/s, rates 2/3 and 7/8, whose tie groups
       hold the 180 degree partner, Es/N0 20 dB, map timeout 3, two steps of
       -90 degrees each at the first and the last symbol of a resolver
       window, from cycle 290,000 and 240,000 samples apart, 800,000 samples
     - Resolver and framer lock at a mark at cycle 200,000. From the mark,
       each step counts the switch, which lands 180 degrees from the right
       member, and the flips that follow as cycle slips, exactly 2 at rate
       2/3 and 2 to 4 at rate 7/8, read 1,000 cycles ahead of the second
       step and at the end. Each step costs exactly one sync loss and loses
       and flags no more packets than the 180 degree step of
       ``top_8psk_steps`` may. FRAMER_LOCK is read low four sync periods
       after each step, after the misses and before any flip can act, and
       high again by the flip bound F of the resolver chapter (section 8.2)
       after that, plus one period per flip of the group for a false
       candidate that holds it back. No polarity slip, no lock loss, and
       LOCK_LOSS_COUNT equal to the model's
   * - ``top_8psk_tie_start``
     - Eight 8PSK carriers at 10 Msym/s with no frequency offset, locking
       at symmetries 0, 4, 8 and 12 at rate 7/8, 0 and 12 at rate 5/6 and 0
       and 4 at rate 2/3, every member of one tie group per rate, through
       carrier phases of 10, 190, 280 and 100 degrees (the last two with I
       and Q exchanged). The ADC stream is held until every carrier has
       started, so that every NCO starts at sample 0. Map timeout 3,
       2,100,000 samples
     - The model must lock each carrier at its planned symmetry. The first
       lock takes the lowest member of the tie group and the flips move
       through the group in the order of the resolver chapter, so each
       carrier counts exactly the flips from that member to its own
       symmetry (0 and 1 at rates 2/3 and 5/6, 0, 1, 3 and 2 at rate 7/8) as
       cycle slips. Every carrier delivers 4 bit-exact packets, with steady
       counters from the second packet on, and after carrier and resolver
       lock the counters against the scoreboard. With no offset a carrier decodes
       with its loop held before its turn at the acquisition engine, so the
       late carriers take their preload inside the steady window
   * - ``top_8psk_reprogram``
     - QPSK carriers 0 and 1 at 20 Msym/s, carrier 1 stopped and restarted
       on an 8PSK rate 3/4 signal at another frequency, 1,600,000 samples
     - Carrier 1 decodes the 8PSK signal, carrier 0 delivers 20 consecutive
       packets throughout, no cycle or polarity slip on either carrier
   * - ``top_8psk_sixteen``
     - Sixteen carriers at rate 7/8, 80 Msym/s in all: BPSK at 6 Msym/s on
       carriers 0 and 1, QPSK and OQPSK at 2.8 Msym/s on carriers 2 to 11
       and 8PSK at 10 Msym/s on carriers 12 to 15, 4,600,000 samples. The
       acquisition engine serves the carriers in turn, and the slow carriers
       come first because they take longest to fill the deinterleaver
     - 2 bit-exact packets per carrier, counters against the scoreboard
       (no drop, no overrun) and no OVERRUN event on any carrier
   * - ``top_8psk_load``
     - QPSK at 38.67 Msym/s (R = 4, h = 0, NCO at -0.3 Fs, 0.12 of full
       scale) beside fifteen 8PSK carriers of 2.58 Msym/s (R = 52, h = 0,
       NCOs from -0.15 Fs to +0.45 Fs, 0.035 of full scale) with one timing
       offset and no symbol-rate offset, rate 7/8, roll-off 0.35, Es/N0 25
       dB on carrier 0, 77.37 Msym/s in all, every carrier started while the
       ADC is held, 720,000 samples
     - The set within the rate rules and every START accepted. Carrier 0
       delivers 8 bit-exact packets by the delivery bound from the model's
       lock, with its counters against the scoreboard. OVERRUN_COUNT,
       DROPPED_COUNT and the OVERRUN event are zero on every carrier, and
       ``irq`` stays low with OVERRUN enabled. ``carrier_resolver_ready`` and
       ``resolver_viterbi_ready`` are never low while valid is high, and the
       holds of ``engine_timing`` and ``timing_carrier`` are reported. The
       acquisition state is read at cycle 680,000 against the model's
       schedule of the acquisition engine (one job at a time in round-robin
       order, S + 1,024 K + 1 items of the carrier and the result latency,
       with item times known within 2,000 cycles and every read at least
       20,000 cycles from the start or end of a job). Carriers 0 and 1,
       whose jobs end in time, show ACQ_DONE, the model's bin within one
       (2 and 29, away from the reset value), carrier lock, ACQ_DONE_COUNT 1
       and LOCK_LOSS_COUNT as the model's, whose receiver of carrier 1 takes
       its frames from the scheduled item. Carrier 2, in service, shows
       ACQ_BUSY, and carriers 3 to 15, still pending, do not. On carriers 2
       to 15 ACQ_DONE, the ACQ_DONE event, CARRIER_LOCK and RESOLVER_LOCK
       are low, and ACQ_DONE_COUNT and LOCK_LOSS_COUNT are zero
   * - ``top_8psk_load_random``
     - As ``top_8psk_load`` with 8PSK on carrier 0 (four acquisition frames)
       and the fifteen slow carriers at drawn timing offsets and symbol-rate
       offsets within 20 ppm
     - As ``top_8psk_load``, with the acquisition state read at cycle
       700,000 (bins 4 and -38 on carriers 0 and 1)
   * - ``top_burst_8psk_load``
     - The carriers of ``top_8psk_load`` in burst mode, 8PSK rate 7/8 on
       every one. Carrier 0 sends eight bursts of 2 packets, guards of 40 to
       300 symbols, all within the payloads of one 2-packet burst on each
       slow carrier, whose bursts share their start and timing, 200,000
       samples
     - Every burst delivered bit-exact and in order with the burst counters
       as the model's, and the checks of ``top_8psk_load`` on overruns, drops,
       ``irq`` and the handshakes
   * - ``top_corner_1_12_3_8psk``
     - Build of ``top_corner_1_12_3`` with one 8PSK rate 2/3 carrier at
       30 Msym/s
     - 8PSK accepted in MODE, acquisition bin, 6 bit-exact packets, steady
       counters and counters against the scoreboard
   * - ``top_corner_2_16_5_8psk``
     - Build of ``top_corner_2_16_5`` with 8PSK at rate 7/8 (20 Msym/s) and
       rate 5/6 (16 Msym/s)
     - As above, 6 packets per carrier

Every packet deadline covers the longest time that the specification allows
from a start to the required packets: acquisition with the settle items and
four frames, the framer search (lock two codeword periods after the first
error-free sync byte at three hits, and the first codeword at most 34,264
bits after that byte, as section 9 of the framer chapter of the interface
specification states), and the packets themselves. At rate 1/2 and 20 Msym/s one
codeword period is 27,200 clocks.

Where the channel is disturbed on purpose (``top_slip`` and ``top_fades``),
the scoreboard accepts a packet with TUSER in place of the next packet of the
sequence and a good packet further on, and records both. A packet index is
lost when it is covered by neither, and a flagged packet that takes no index
before the next good packet counts as inserted, which fails the test.

The resolver and framer chapters state no bound on packets lost or flagged
after a slip, so the bound is derived from them. The framer stays in LOCK,
because a disturbance shorter than one sync period costs at most one sync
byte and sync is lost only after three misses in a row. Delivery therefore
continues with no gap, so no index may be lost. The bytes in error after a
step are those decoded before the resolver re-resolves (at most two windows,
2,048 code bits or 192 bytes at rate 3/4) and those delivered with the old
polarity up to the next sync position (at most 204 bytes), and the two spans
start together. A run of at most 216 consecutive bytes, traceback included,
reaches at most 12 + ceil(216 / 204) = 14 codewords after deinterleaving, so
at most 14 packets are flagged per step or fade.

Phase steps must come after a carrier delivers packets. A step before that,
while the framer confirms its group phase and fills its deinterleaver, delays
the first packet by up to about 19 codeword periods, and steps at the
spacing of these tests would then keep a rate 1/2 carrier from delivering at
all.

The per-step bound of ``top_slip_random`` is the one of the resolver chapter
of the interface specification (section 6), 14 packets flagged at rate 1/2
and after every 180 degree step, 15 after a 90 degree step at rates 3/4 to
7/8, and none lost. It is counted over the transmitted packets that a step
can reach. A step at interleaved byte p spoils a run of bytes that starts up
to 13 bytes of traceback before p and is as long as the chapter's B, and a
byte at interleaved position q came from codeword (q - 204 (q mod 12)) / 204.
The step therefore reaches packets from (p - 13) / 204 - 11 to the codeword
of the run's last byte plus one. The chapter bounds an OQPSK step of 90
degrees only by its count, because it also moves the symbol timing by half a
symbol and the framer hunts again. For such a step the test checks the count
and at most one sync loss, takes every packet up to the next step as the
step's own, and reports the packets that it flagged and lost. The steps of a carrier are about 15 codewords
apart, so these ranges do not overlap, and a packet flagged or lost outside every range
fails the test. Packets ahead of the first one delivered are not counted,
because the framer delivers none of them.

The position of a step is the resolver code bit of the first symbol after
it, counted from the carrier's enable, taken modulo the window of 2^w code
bits (resolver chapter of the interface specification, section 4). The model
places each step through the chain delay of its own receiver, started at the
planned enable, and the verdict corrects the positions by the enable cycle
that the testbench records. The model's symbol count matches the block's to
within about two symbols, so the top-level test covers positions 0 and
2^w - 2 (the last symbol of a window, code bits 2^w - 2 and 2^w - 1) to
within about four code bits, and the drawn positions between. The resolver's
unit test covers every exact position. The steps are far more than the two
windows apart that the resolver needs to re-resolve.

Under phase noise the fourth-power line spans several bins of nearly equal
power, and the block and the model may pick different ones. For a carrier
with phase noise the acquisition check therefore takes the model's
accumulated spectrum at the bin that the block reports, which must hold at
least 0.6 of the model's peak power. The fraction comes from the arithmetic
of the acquisition chapter of the interface specification (section 5). The
block shift keeps the mean rail magnitude of a frame at 2^12 or more, so the
fourth-power line has an amplitude of at least 16 LSB at the transform
output. The ten halving butterfly stages and the four rotations leave a
rounding error of about 0.4 LSB RMS on each rail of an output, about 0.5 LSB
on the complex value. A bin that holds a quarter of the line power has an
amplitude of 8 LSB or more, so its power is known to within 2 x 2 x 0.5 / 8
= 25 % at two standard deviations, and the bin that the block reads can hold
as little as (1 - 0.25) / (1 + 0.25) = 0.6 of the peak. Every carrier
without phase noise keeps the one-bin check. The model's frames must begin
where the block's do, so the carriers with phase noise start at planned
cycles while no other acquisition runs. The time from the START write to the
enable depends on the norm check of the filter engine, which the registers
chapter of the interface specification (section 6) bounds but does not fix,
so the model takes the 24 clocks that the testbench has recorded. The
verdict therefore fails a carrier with phase noise that starts at no planned
cycle, or whose enable as the testbench records it lies more than half a
symbol from the planned one.

In ``top_acq_single`` the job length is the settle items, the 1,024 items of
the frame, two items of request and start latency and the 2,087-clock result
latency (1,407 symbols), and the timeouts that fall 207 symbols before and 393
symbols after the end of a job keep the expected period independent of the
block's internal latencies. A request inside the short time between a result
and the applied preload cannot be placed from the top, so that case is left
to the unit test of the acquisition engine.

In ``top_acq_stale`` every code bit of carrier 0 that carries carrier lock
raises a resolver timeout. A preload ends carrier lock, so from the item that
takes it no symbol raises a timeout until the lock window that the preload
opens gives lock again, 256 decisions later. The symbols just before the
preload still carry carrier lock and the parity of the preload before. Where
such a symbol waits behind a symbol of carrier 1 in the output queue of
carrier recovery, its timeout reaches the engine after
``carrier_acq_preloaded``, and the engine must ignore it. The expected period
is the job length as in ``top_acq_single`` (1,532 symbols, with 256 settle
items and one frame) plus one lock window, 1,788 symbols or 14,903 cycles.
It does not depend on whether a given preload catches a queued symbol. An
engine that took such a request would start the next job at the preload and
give its result about 2,100 cycles early. How many preloads catch a symbol
depends on the queueing of the two carriers, so the test also requires the
monitor to have recorded at least two such requests.

Every case that measures a target of the requirements, or one of their
special cases, runs in ``make test``. These are ``top_mer``, ``top_8psk_mer``,
``top_rolloff_020``, ``top_sixteen``, ``top_fold``, ``top_8psk_fold``,
``top_integer_sps`` and ``top_reprogram``, beside the shorter cases.
Sixteen cases run in ``make test-extended`` instead, side by side and with
the known-failure list, so that CI stays within its time on two cores. Seven
of them are the longest cases that measure no target (``top_rate_extremes``,
``top_slip_random``, ``top_slip_random_oqpsk``, ``top_determinism``,
``top_oqpsk_low_esn0``, ``top_8psk_steps`` and ``top_8psk_sixteen``). The
other nine (``top_oqpsk_turns``, ``top_lock_fsm``, ``top_fades``,
``top_oqpsk_phases``, ``top_acq_single``, ``top_restarts``, ``top_iq_swap``,
``top_8psk_tie_start`` and ``top_irq``) add little coverage to the rest of
``make test``. On the RTL before the last design changes, the coverage files
of a two-core CI run merged without the first seven of them and five of the
target cases gave 99.06 % of lines against 99.14 % with them (one line), with
branch coverage and all 28 cover points unchanged. Every line, branch and
cover point that ``top_8psk_tie_start`` and ``top_irq`` reach is also reached
by the rest of ``make test``.
The unit tests ``resolver_steps`` and ``resolver_8psk_corner`` run in
``make test-extended`` too, because every line, branch and cover point they
reach is reached by the other resolver and top-level tests of ``make test``.
``top_rate_extremes_long`` runs alone by name. ``top_sixteen_reprogram``, the
requirements' case of one carrier reprogrammed while fifteen run, runs in
``make test`` as a listed known failure. Every other top-level test runs in
``make test``, with one testbench build per build configuration. A release
runs ``make test``, ``make test-extended``, ``top_rate_extremes_long`` and
``viterbi_ber_long_target``.
The figures measured so far are given in section 7.

5. Cover points
~~~~~~~~~~~~~~~

The cover points of the top-level tests are the following. The bound checkers
hold them as cover properties, and the testbench records the others in
``results.txt`` of each test.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Where
     - Test
   * - APB read and write, each with OKAY and with PSLVERR
     - ``svk_top_apb_checker``
     - ``top_qpsk_basic``, ``top_reset``
   * - START with NUM_CARRIERS + 6 wait states
     - APB driver
     - every top-level test
   * - Resolver request with the parity of an earlier preload, after the
       preload
     - ``svk_top_acq_monitor`` (``acq_requests.txt``)
     - ``top_acq_stale``
   * - APB access whose setup phase is the first cycle after ``rst_n`` rises
     - APB driver (``first_access_waits``)
     - every top-level test, and after the mid-traffic reset
   * - TREADY low inside a packet, back-to-back packets
     - ``svk_top_axis_checker``
     - ``top_qpsk_basic``, ``top_reset``
   * - Reset while a packet is on the stream
     - program step ``reset_in_packet``
     - ``top_reset``
   * - Gaps on ``adc_valid``
     - ADC model
     - ``top_reset``
   * - Carrier-ready low with packets dropped whole
     - DROPPED_COUNT above zero
     - ``top_reprogram``
   * - Restart of one carrier while another delivers
     - scoreboard of the untouched carrier
     - ``top_reprogram``
   * - OQPSK at 45 degrees, BPSK, rates 1/2, 2/3 and 3/4, h = 0 and h = 1
     - scenario files
     - long tests
   * - Sixteen carriers at once, every rate on BPSK or QPSK and on OQPSK,
       h = 0 to 3, roll-off 0.20, phase noise
     - scenario file
     - ``top_sixteen``
   * - TUSER high on a delivered packet, RS corrections
     - ``svk_top_axis_checker``, transmitter byte errors
     - ``top_irq``
   * - Every event source but OVERRUN and HUNT_OVERFLOW, masked, enabled
       and cleared, with ``irq``
     - program step ``irq_event``
     - ``top_irq``
   * - Phase steps of 90, -90 and 180 degrees at the first, the last and
       drawn symbols of a resolver window, QPSK and OQPSK at rates 1/2, 3/4
       and 7/8
     - scenario keys ``slip_steps``, printed positions
     - ``top_slip_random``, ``top_slip_random_oqpsk``
   * - OQPSK quarter turns before the first resolver lock, after a lost
       resolver lock and in resolver lock
     - scenario keys ``uncoded`` and ``lock_jumps``, event traces
     - ``top_oqpsk_turns``
   * - One carrier alone and beside fifteen busy carriers
     - two runs of one stimulus
     - ``top_determinism``
   * - Signal switched off and on, a lock threshold out of reach, the carrier
       lock timer off
     - scenario keys ``silences``, ``lock_threshold``, ``carrier_timeout``
     - ``top_lock_fsm``, ``top_acq_single``
   * - NUM_CARRIERS of 1, 2, 5 and 16, INPUT_WIDTH of 12, 14 and 16,
       SOFT_WIDTH of 3, 4 and 5
     - build configurations
     - ``top_corner_*`` and the default build
   * - 8PSK at every code rate, and at SOFT_WIDTH 3, 4 and 5
     - scenario files
     - ``top_8psk_rates``, ``top_corner_1_12_3_8psk``,
       ``top_corner_2_16_5_8psk``
   * - 8PSK first lock from every member of the tie groups at rates 2/3,
       5/6 and 7/8, with the flips counted
     - scenario key ``symmetry``, ADC held through the starts
     - ``top_8psk_tie_start``
   * - 8PSK phase steps of 45, 90, 180 and -45 degrees at rates 1/2, 3/4,
       2/3 and 7/8
     - scenario keys ``slip_steps`` and ``slip_kinds``
     - ``top_8psk_steps``
   * - 8PSK phase steps of -90 degrees at rates 2/3 and 7/8, recovered by
       flips after a switch onto the 180 degree partner
     - scenario keys ``slip_steps`` and ``slip_kinds``
     - ``top_8psk_minus90``
   * - 8PSK offsets on both sides of the eighth-power fold
     - scenario file
     - ``top_8psk_fold``
   * - A carrier moved from QPSK to 8PSK while another runs, and 8PSK beside
       BPSK, QPSK and OQPSK at 80 Msym/s
     - scenario files
     - ``top_8psk_reprogram``, ``top_8psk_sixteen``

6. Not covered yet
~~~~~~~~~~~~~~~~~~

The items below are not covered by a top-level test yet.

* The packet error rate target of burst mode, which needs at least 1,000
  one-packet bursts a point on both sides of the knee. The model's receiver
  has its loops, but no test measures the rate yet.
* The hand-off target at the top level, whose case ``top_burst_handoff_long``
  needs a stimulus of about 219,000,000 samples per run, and which has not
  been run. ``top_burst_handoff`` runs six bursts of it.
* A burst step that lands after tail symbol 15, which the block abandons.
  The model applies the step at once, so it never lands late, and no
  top-level case makes the estimator queue that long.
* The model's timing RMS at a fixed offset of a quarter symbol, 0.053
  symbol at QPSK 4 dB, which is above 0.05. The self-check holds the timing
  target over offsets uniform across the symbol.
* One carrier reprogrammed while fifteen run is covered by
  ``top_sixteen_reprogram`` in ``make test``. Its reprogrammed carrier
  passes, but the test fails on the lock losses of carrier 10 (section 7), so
  it runs as a listed known failure.
* A restart during acquisition followed by another carrier acquiring.
* An acquisition request inside the time between a result and its applied
  preload, which ``top_acq_single`` cannot time from the top (section 4).
* An exact prediction of the RS corrections that a channel disturbance
  causes. ``top_fades`` checks the RS counters against the packets received
  and against lower bounds from the disturbances, because the model has no
  bit-exact Viterbi decoder of the block's soft decisions. A fade long
  enough to make codewords uncorrectable (12,000 samples at 20 dB, about
  130 bytes in error) costs carrier lock and framer sync in the block, so
  ``top_fades`` makes its uncorrectable codewords with phase steps.
* The OVERRUN event, which no legal set of carriers can raise because the
  start rules keep every engine FIFO within its rate, and the HUNT_OVERFLOW
  event, which no scenario provokes.
* The slow carrier's packets and MER, which only ``top_rate_extremes_long``
  checks, outside ``make test``.
* The mark that a quarter turn while the resolver is unlocked leaves on the
  first code bit sent after the next lock (resolver chapter, section 7).
  ``top_oqpsk_turns`` places such turns but cannot see the mark, because the
  framer has not locked yet before the first resolver lock and hunts again
  after a lost one. The resolver unit test covers a turn before hypothesis
  lock, and no test covers one after a lost lock.
* An 8PSK input-buffer stall of the Viterbi decoder. ``top_8psk_sixteen``
  shows the absence of a stall through bit-exact packets and the OVERRUN
  counters and events alone, and the load tests (``top_8psk_load`` and its
  variants) see ``resolver_viterbi_ready`` through the handshake monitor.
* The exact flip count of an 8PSK step at rate 7/8 at the top level. It
  depends on the symmetry held, which the model does not predict for the
  block when the carrier starts at a planned cycle with a frequency offset.
  In a trial of ``top_8psk_minus90`` the model locked both carriers at
  symmetry 3, while the block's slip counts and final HYPOTHESIS fit
  symmetries 4 and 1. The block was enabled one clock after the model's
  planned enable, which turns the constellation by one NCO step (86.4 and
  64.8 degrees there), and the block's acquisition engine took the rate 7/8
  carrier only after the rate 2/3 one, about 40,000 clocks later than the
  model, while its constellation turned with the loop held.
  ``top_8psk_steps`` and ``top_8psk_minus90`` therefore accept 1 to 3 flips
  per step at rate 7/8, and the resolver unit test checks the flip order.
* The cycle slips that an 8PSK carrier at a rate with ties counts before
  carrier lock. The resolver locks on the turning constellation of a
  carrier that waits for its acquisition, the framer hunts, and every flip
  it requests is counted (resolver chapter, section 8.2). In a run of the
  two carriers of ``top_8psk_minus90`` without steps, with STATUS and the
  events read every 3,000 clocks, the rate 7/8 carrier counted 3 such flips
  before its carrier
  lock and 2 more on its way from symmetry 13 to 1 after it, 5 in all,
  where a first lock on the settled constellation would need none. No test
  bounds this count, and the tests with planned steps read the slips from a
  mark after lock.

7. Results
~~~~~~~~~~

The table gives the results of the top-level tests. The rows of the tests in
``make test`` come from one clean-clone ``.ci/run`` of this release on eight
cores, beside the extended tests and synthesis and layout runs, so the
simulation rates depend on the load of the moment. The rows of the eight
target cases that returned to ``make test`` (marked two-core run) come from a
clean-clone ``.ci/run`` on two otherwise idle cores (``taskset -c 0,1``) with
the top-level builds at ``-O3``. The rows of the extended and long tests name
the design they ran on where it is not this release.

.. list-table:: Top-level results
   :header-rows: 1

   * - Target
     - Result
     - Simulated cycles
     - Time
   * - ``make test-top_qpsk_basic``
     - pass
     - 737,603
     - 161 s simulation (4,574 cycles/s)
   * - ``make test-top_reset``
     - pass
     - 1,308,901
     - 260 s simulation (5,043 cycles/s)
   * - ``make test-model_framing``
     - pass
     - model only
     - no simulation
   * - ``make test-model_burst``
     - pass, with the loops. QPSK at 4 dB over 4,000 bursts within plus and
       minus Rs/16: frequency RMS 0.065 % of Rs, timing RMS 0.044 symbol,
       phase RMS 7.8 degrees, no miss. At +Rs/16 and -Rs/16 (1,000 bursts
       each): 0.065 % and 0.064 %, 0.046 and 0.043 symbol, one miss at
       -Rs/16. Mean noise estimate 1.13 N0. Every noiseless burst decoded
       through the loops. No false detection over 1,000,000 noise symbols
     - model only
     - 43 s
   * - ``make test-model_burst_handoff_long``
     - fail, run once per modulation on one core each. QPSK rate 1/2 at 4 dB:
       31 of 1,000 bursts slipped and 37 not decoded bit-exact. 8PSK rate 2/3
       at 12 dB: 1 of 1,000 slipped and not decoded. No burst missed. BPSK
       was not run
     - model only
     - 1,539 s and 1,438 s
   * - ``make test-model_burst_detection_long``
     - pass. QPSK at 4 dB, 10,000 bursts: 6 missed with the timing over the
       symbol, none at a quarter symbol, no false detection among them.
       No false detection over 2,000,000 noise symbols. Reported beside
       them: at a quarter symbol 0.071 % of Rs and 0.053 symbol RMS, and
       8PSK at 12 dB 0.024 % of Rs and 0.018 symbol RMS
     - model only
     - about 120 s
   * - ``make test-top_mer``
     - pass, 11.92 dB against the model's 11.89 dB (+0.02 dB) over windows
       3 to 7 from the planned enable, each window within 0.03 dB of the
       model's
     - 1,210,220
     - 133 s simulation (9,099 cycles/s, two-core run)
   * - ``make test-top_oqpsk_45``
     - pass
     - 737,535
     - 169 s simulation (4,375 cycles/s)
   * - ``make test-top_identical``
     - pass
     - 564,749
     - 112 s simulation (5,034 cycles/s)
   * - ``make test-top_carrier_timeout``
     - pass
     - 901,755
     - 174 s simulation (5,179 cycles/s)
   * - ``make test-top_reprogram``
     - pass
     - 1,673,750
     - 185 s simulation (9,028 cycles/s, two-core run)
   * - ``make test-top_slip``
     - pass
     - 1,252,542
     - 281 s simulation (4,465 cycles/s)
   * - ``make test-top_restarts``
     - pass
     - 1,163,761
     - 263 s simulation (4,421 cycles/s)
   * - ``make test-top_iq_swap``
     - pass
     - 639,776
     - 146 s simulation (4,389 cycles/s)
   * - ``make test-top_fades``
     - pass
     - 1,432,550
     - 282 s simulation (5,075 cycles/s)
   * - ``make test-top_irq``
     - pass
     - 1,454,586
     - 305 s simulation (4,769 cycles/s)
   * - ``make test-top_lock_fsm``
     - pass
     - 1,400,124
     - 281 s simulation (4,980 cycles/s)
   * - ``make test-top_acq_single``
     - pass
     - 962,944
     - 207 s simulation (4,659 cycles/s)
   * - ``make test-top_acq_stale``
     - pass, 53 results traced 15,079 or 14,074 cycles apart (the spans
       round each result time up to the next poll) against the period of
       14,903 cycles, and ACQ_DONE_COUNT moved by 53. The monitor recorded
       14 resolver requests of an earlier preload over 54 preloads, 1 and 2
       clocks after the preload. The stimulus was doubled from 520,000
       samples, which caught only 1 such request once the soft items of
       carrier recovery left two clocks later. From a run by name
     - 856,166
     - 107 s simulation (7,986 cycles/s)
   * - ``make test-top_corner_1_12_3``
     - pass
     - 304,950
     - 22 s simulation (14,147 cycles/s)
   * - ``make test-top_corner_2_16_5``
     - pass
     - 794,755
     - 190 s simulation (4,181 cycles/s)
   * - ``make test-top_corner_5_12_5``
     - pass
     - 753,562
     - 188 s simulation (4,005 cycles/s)
   * - ``make test-top_integer_sps``
     - pass
     - 690,184
     - 74 s simulation (9,339 cycles/s, two-core run)
   * - ``make test-top_fold``
     - pass
     - 1,004,360
     - 102 s simulation (9,818 cycles/s, two-core run)
   * - ``make test-top_oqpsk_phases``
     - pass, and again with the quarter turn in the model's receiver
     - 1,190,129
     - 211 s simulation (5,647 cycles/s)
   * - ``make test-top_slip_random``
     - pass, 20 steps counted exactly (13 cycle and 7 polarity slips), and
       each of the 17 reads ahead of a step after a carrier's first held
       exactly the steps before it, by kind. No lock or sync loss, at most
       12 packets flagged per step and none lost. Window positions covered:
       0, 14, 40, 116 and 254 of 256 code bits at rate 1/2, and 0, 158, 258,
       284, 828, 890, 1022 and 0, 116, 164, 508, 710, 728, 940, 1022 of 1,024
       at rates 3/4 and 7/8. The reads were checked against a copy of this
       run's results in which carrier 1's first step was counted twice and
       its second missed, which fails them with ``carrier 1: 2 cycle slips,
       1 expected`` while the final counts alone pass
     - 2,950,228
     - 1,244 s simulation (2,372 cycles/s on a loaded machine)
   * - ``make test-top_slip_random_oqpsk``
     - pass, 18 steps on three OQPSK carriers (11 of 90 degrees, 7 of 180),
       the slip counts read ahead of every step equal to the steps before
       it by kind (2, 4 and 5 cycle slips, 2, 2 and 3 polarity slips), no
       lock loss and no sync loss, no packet lost, at most 12 packets
       flagged per step against 14 or 15. The model's receiver turns once
       for every 90 degree step, 15 to 24 symbols after it, and loses no
       lock, and LOCK_LOSS_COUNT reads 0 on every carrier. With the timing
       hold of the one-sided score also in pull-in, carrier 0 sat at the
       point a quarter cycle off for about 8,100 symbols of its start, slipped
       a code bit on leaving it and lost framer sync once, which the hold on
       a locked carrier only removes
     - 2,950,240
     - 528 s simulation (5,593 cycles/s)
   * - ``make test-top_determinism``
     - pass. Both runs match the model. Every acquisition bin of the busy
       run equals the model's, carrier 10 (phase noise) with 1.000 of the
       model's peak and its enable one clock after the planned cycle, and
       every busy carrier delivers bit-exact packets (1 to 18 each). Carrier
       4 counts exactly one cycle slip in each run, and the runs agree on its
       24 packets, 13 registers and 27 events. Hand runs with a monitor on
       the stream from carrier recovery to the resolver, outside the suite,
       place carrier 4's lock on item 1,537 of both runs, the second symbol
       of window 3. Item 1,536 reaches the resolver 11 clocks before the lock
       rises in the alone run and 8 clocks after it in the busy run. The
       planted fault of a live carrier lock at the resolver is killed. Its
       alone run counts one cycle slip and its busy run two, so the busy run
       fails the model's count and the runs differ in CYCLE_SLIP_COUNT and
       in the CYCLE_SLIP events
     - 637,102 and 3,232,376
     - 134 s and 538 s simulation (4,761 and 6,012 cycles/s)
   * - ``make test-top_sixteen``
     - pass. Every acquisition bin equals the model's, and carriers 4 and
       10 (phase noise) read the model's peak bin (1.000 of its power) with
       enables one clock after the planned cycles. Every carrier delivers
       bit-exact packets in order with steady counters and no overrun.
       Carrier 10 counts 2 lock losses over the run
     - 3,574,395
     - 457 s simulation (7,830 cycles/s, two-core run)
   * - ``make test-top_sixteen_reprogram``
     - fail. Every acquisition bin equals the model's, carriers 4 and 10
       (phase noise) at 1.0 of the model's peak with their enables recorded
       one clock after the planned ones (cycles 12,049 and 82,049), and
       carrier 15 reads bin 20 of the seventeenth signal as the model.
       After the move, carrier 15 delivers transmitted packets 48 and 49 of
       the new signal bit-exact with no drop or overrun, and carriers 0 to
       9 and 11 to 14 deliver 4 packets each in order with steady counters.
       Carrier 10 (1,000 Hz phase noise) delivers packets 8 to 34 bit-exact
       up to cycle 3,965,324, and then 12 packets with TUSER before packet
       47. The failures read "carrier 10: TUSER set on packet 35 after
       lock", and LOCK_LOSS_COUNT moves from 1 to 3, UNCORRECTABLE_COUNT
       from 0 to 12 and CORRECTED_BYTE_COUNT from 0 to 3 between the steady
       marks. The run on this release before its last engine change, which
       is bit-exact, gave the same packets and failures
     - 5,137,217
     - 886 s simulation (5,797 cycles/s on two cores). Three earlier
       designs gave the same result in 852 to 898 s
   * - ``make test-top_rate_extremes``
     - pass, bins 3, -6 and 41 equal the model's, 238 and 83 bit-exact
       packets after lock on the 40 and 12 Msym/s carriers (packets 8 to 245
       and 8 to 90)
     - 3,507,505
     - 779 s simulation (4,502 cycles/s, beside other runs)
   * - ``make test-top_rate_extremes_long``
     - pass at NUM_CARRIERS = 3. Bins 3, -6 and 41 equal the model's. The
       0.25 Msym/s carrier's MER is 29.95 dB against 29.95 dB in the model
       (+0.00 dB, limit 0.3 dB) over windows 3 to 7 from its enable, each
       within 0.08 dB of the model. It delivers transmitted packets 8 and 9
       bit-exact with steady counters. The fast carriers deliver 1,910 and
       752 bit-exact packets, and the counters of every carrier agree with
       the scoreboard. On the design before this release's lock,
       quarter-turn and engine changes the same test gave the same figures
       in 2,160 s. Its first run, which took the model's first five windows
       after its own lock, failed with ``TEST FAILED carrier 1: MER 29.91
       dB against model 22.01 dB``
     - 26,245,414
     - 2,198 s simulation (11,943 cycles/s on one core beside the CI run)
   * - ``make test-top_oqpsk_turns``
     - pass. The four steps in resolver lock each gave one CYCLE_SLIP event,
       whose cycle bounds the turn at 25.9, 28.2 and 32.8 symbols after the
       step on carrier 0 and 21.4 on carrier 1 (limit 64), where the model
       turns after 18, 21, 25 and 14 symbols. The step before the first
       resolver lock (carrier 0) and the one after the lost resolver lock
       (carrier 1) came with carrier lock and without hypothesis or
       resolver lock, gave no CYCLE_SLIP event, and the model turned 20 and
       31 symbols after them. 3 and 1 cycle slips and no polarity slip
       counted, no lock loss or resolver timeout, one sync loss on
       carrier 1, and 32 and 8 bit-exact packets
     - 1,416,014
     - 239 s simulation (5,922 cycles/s)
   * - ``make test-top_oqpsk_low_esn0``
     - pass. No quarter turn, no CYCLE_SLIP, LOCK_LOSS, POLARITY_SLIP,
       SYNC_LOSS or RESOLVER_TIMEOUT event and no slip counted over
       201,600 symbols, bin 3 as the model, and 100 bit-exact packets. The
       model's receiver makes no turn on this case either, where the
       earlier score average with the lock threshold as its turn level
       turned four times (items 88,117, 88,129, 183,841 and 183,857)
     - 3,510,097
     - 1,411 s simulation (2,488 cycles/s, beside other runs)
   * - ``make test-top_rolloff_020``
     - pass, MER 11.87 dB against the model's 11.86 dB (+0.01 dB) over
       windows 3 to 7 from the planned enable, each window within 0.05 dB of
       the model's, bin 13 in both, and 4 bit-exact packets received after
       the last MER window at cycle 1,208,177
     - 1,570,552
     - 163 s simulation (9,635 cycles/s, two-core run)

The burst tests were run on the integration branch with every burst change
merged, before the burst correlator's threshold was moved a stage ahead of
its multiply, on a machine shared with layout runs. The first runs, without
the burst change of the acquisition engine, stopped in eight tests where an
acquisition preload reached a burst carrier inside a burst, and in
``top_burst_sixteen`` at a checker assertion that read carrier 0's mode for
every carrier. Both faults were fixed, and ``dv/tests/burst_cases.md`` and
``dv/tests/burst_chain_cases.md`` hold the cases.

.. list-table:: Burst results
   :header-rows: 1

   * - Test
     - Result
     - Cycles
     - Run time
   * - ``top_burst_basic``
     - pass, 4 and 6 packets bit-exact, burst counters as the model's
     - 203,492
     - 33 s simulation
   * - ``top_burst_rates``
     - pass, 9, 6, 4, 16 and 12 packets bit-exact over every rate and modulation
     - 349,211
     - 61 s simulation
   * - ``top_burst_back_to_back``
     - pass, 12 and 18 packets bit-exact at rates 5/6 and 7/8, zero guard
     - 217,301
     - 38 s simulation
   * - ``top_burst_levels``
     - pass, the ten bursts bit-exact, BURST_CONFIRMED_COUNT 10
     - 305,384
     - 57 s simulation
   * - ``top_burst_40m``
     - pass, 5 and 5 packets bit-exact at 40 Msym/s
     - 91,862
     - 16 s simulation
   * - ``top_burst_offsets``
     - pass, 4, 4, 3 and 5 packets bit-exact
     - 228,093
     - 39 s simulation
   * - ``top_burst_wrong_tail``
     - pass, BURST_ABANDONED_COUNT 2 and 1 and BURST_CONFIRMED_COUNT 2 and 2 as the model's, the real bursts bit-exact
     - 58,690
     - 12 s simulation
   * - ``top_burst_restart``
     - pass, 9 and 5 packets bit-exact around the restart
     - 326,728
     - 53 s simulation
   * - ``top_burst_first``
     - pass, 3 and 2 packets bit-exact, BURST_CONFIRMED_COUNT 3 and 2 as the model's
     - 128,065
     - 21 s simulation
   * - ``top_burst_handoff``
     - pass, 32 QPSK and 64 8PSK packets of 16-packet bursts bit-exact
     - 454,764
     - 81 s simulation
   * - ``top_burst_switch``
     - pass, carrier 1 gives its 5 burst packets before the switch and 3 continuous packets after it, carrier 0 its 3 continuous and then 5 burst packets, carrier 2 34 packets, all bit-exact, burst counters as the model's, no drop or overrun
     - 838,111
     - 154 s simulation (5,448 cycles/s)
   * - ``top_burst_sixteen``
     - pass, the eight burst carriers 5 packets each bit-exact by cycle 730,694 with BURST_CONFIRMED_COUNT 5 as the model's, the eight continuous carriers in carrier, resolver and framer lock after their acquisitions in turn, no drop or overrun
     - 1,444,523
     - 235 s simulation (6,151 cycles/s)
   * - ``top_burst_handoff_long``
     - not run, its stimulus of about 219,000,000 samples was not generated
     -
     -

The 8PSK tests were first run on the 8PSK design as merged, with the
figures below. Where a row names an earlier combination of the 8PSK unit
changes, the test has not yet been run on the merged design.

.. list-table:: 8PSK results
   :header-rows: 1

   * - Target
     - Result
     - Simulated cycles
     - Time
   * - ``make test-model_framing``
     - pass, with the 8PSK map, every symmetry at rate 1/2, two at every
       other rate, noise at 9 and 12 dB, and the tie groups of every rate
       and phase
     - model only
     - about 80 s
   * - ``make test-top_8psk_mer``
     - pass, MER 15.93 dB against the model's 15.92 dB (+0.01 dB, limit
       0.3 dB) over windows 3 to 7 from the enable, each window within
       0.04 dB of the model, bin 31 as the model
     - 1,218,220
     - 129 s simulation (9,429 cycles/s, two-core run)
   * - ``make test-top_8psk_rates``
     - pass, bins 14, 6 and 27 as the model, bit-exact packets on every
       rate (12, 14, 12, 9 and 4 packets), no slip, no RS correction
     - 952,869
     - 136 s simulation (6,998 cycles/s)
   * - ``make test-top_8psk_fold``
     - pass, bins 512, -512 and 513 as the model (the first and third
       through the fold sign), 16, 2 and 8 bit-exact packets, no slip
     - 881,546
     - 94 s simulation (9,418 cycles/s, two-core run)
   * - ``make test-top_8psk_reprogram``
     - pass, bins 2 and -2 and then 10 for the 8PSK signal as the model,
       carrier 1 delivers transmitted packets 64 to 75 of the 8PSK signal
       bit-exact, carrier 0 delivers packets 8 to 27 throughout, no slip
     - 1,064,383
     - 165 s simulation (6,452 cycles/s)
   * - ``make test-top_corner_1_12_3_8psk``
     - pass, bin 4 as the model, packets 16 to 21 bit-exact with steady
       counters, 3-bit soft values
     - 301,423
     - 26 s simulation (11,684 cycles/s)
   * - ``make test-top_corner_2_16_5_8psk``
     - pass, bins -7 and 14 as the model, 16 and 6 bit-exact packets with
       steady counters, 5-bit soft values
     - 451,875
     - 36 s simulation (12,586 cycles/s)
   * - ``make test-top_8psk_tie_start``
     - pass, every carrier at its planned symmetry counts exactly the flips
       of the resolver chapter's order (0, 1, 3 and 2 at rate 7/8, 0 and 1
       at rates 5/6 and 2/3) and delivers bit-exact packets (22 to 36 per
       carrier) with steady counters, no RS correction
     - 1,147,337
     - 193 s simulation (5,935 cycles/s)
   * - ``make test-top_8psk_steps``
     - pass. At rates 1/2 and 3/4 every step is one cycle slip with no sync
       loss, no packet lost and at most 12 flagged (limits 13 and 14). At
       rates 2/3 and 7/8 the 45, 90 and -45 degree steps are one slip each
       with at most 12 packets flagged and none lost, and the 180 degree
       step counts 1 flip at rate 2/3 and 3 at rate 7/8 (the symmetry held
       needed all three), one sync loss, and 24 packets lost with 2 and 3
       flagged. At rate 2/3 that is exactly the bound of 24 derived in
       section 4, so the bound has no margin there. No polarity slip and
       no lock loss anywhere, and every read ahead of a step held exactly
       the steps before it
     - 3,200,304
     - 432 s simulation (7,411 cycles/s)
   * - ``make test-top_8psk_minus90``
     - pass. Every step counts 2 cycle slips, the switch and one flip, at
       rate 2/3 against exactly 2 and at rate 7/8 against 2 to 4, and the
       read ahead of the second step holds the first step alone. Each step
       costs one sync loss, and FRAMER_LOCK is low after each step and high
       again by its bound (12.4 sync periods after the step at rate 2/3 and
       21.1 at rate 7/8). In two runs that polled FRAMER_LOCK after the
       first step, the framer was back in lock 8.9 and 9.0 periods after
       it. At rate 2/3 the steps lose 22 and 18 packets (limit 24) and at
       rate 7/8 19 and 22 (limit 30), with 3 flagged each. No polarity
       slip, no lock loss, and the model loses no lock either. Before the
       mark the rate 7/8 carrier counted 5 cycle slips and the rate 2/3
       carrier 1
     - 770,160
     - 103 s simulation (7,511 cycles/s). Four runs on the shared machine
       took 84 to 143 s of simulation, and the whole target 97 and 160 s in
       the two that were timed
   * - ``make test-top_8psk_sixteen``
     - pass, every carrier delivers bit-exact packets in order (the four
       8PSK carriers 41 to 65 each, the slow ones 2 to 12) with no
       overrun, no OVERRUN event and no drop. An earlier version of the
       case with 3,900,000 samples, whose noise draw differs, failed on
       carrier 8 alone (OQPSK, 307 degrees, +7.6 kHz), which had delivered
       no packet by cycle 3,880,000 while the other OQPSK carriers
       delivered from cycle 3,125,000. In this run carrier 8 delivers from
       cycle 3,125,000 too. The cause of the earlier failure is not known
     - 3,239,329
     - 483 s simulation (6,708 cycles/s)

In ``top_sixteen`` the fourth power widens a Wiener phase-noise line by a
factor of 16, so the two carriers with phase noise have a line of several
bins. With the model's frames aligned to the block's, both bins matched the
model's exactly in the last run. At 1,000 Hz the carrier loop of carrier 10
(B_L T = 0.01, 38 kHz) leaves a phase error of about 0.2 rad RMS, and both
the model and the block lose lock.
Carrier 9 (OQPSK rate 5/6) stayed on the wrong map of its rate 5/6 pair
while the map timeout was 4,096 periods. With the reset value of 4 periods
the map flip comes within the hunt.

``top_sixteen_reprogram`` gives carrier 10 the phase noise of ``top_sixteen``
and the same planned start. The model's receiver of carrier 10 loses lock at
item 29,273 after its start (about cycle 2,650,000) in both tests, and it then
holds its loop, because the model asks for no acquisition after a loss of
lock. The steady counters of carrier 10 are therefore not backed by the model
in either test, and they pass only where the block holds lock over the whole
window. In ``top_sixteen_reprogram`` the block delivers bit-exact packets well
past that point, and its packets arrive with TUSER from cycle 4,051,465 on.

8. Formal proofs
~~~~~~~~~~~~~~~~

The proofs run in SymbiYosys on small wrappers in ``dv/formal`` that
instantiate the real units, with NUM_CARRIERS = 2 where a unit has carriers,
and read their internal state by hierarchical reference. Each wrapper drives
every input freely except for the environment rules given below. Free inputs
are ports of the wrapper, and a free choice that holds for the whole run (a
watched carrier or state) is a register that keeps its initial value, because
the ``read_slang`` front end of Yosys ignores the ``anyseq`` and ``anyconst``
attributes. ``make formal`` runs the proofs side by side, prints one verdict
line per proof and fails if any proof does not pass, including a time-out or
an undecided induction. A single proof runs with ``make formal-<name>``.

Separation of the carriers is proved in one of two ways. A two-copy proof
runs two instances of the unit on the same clock. The shared copy serves both
carriers, and the lone copy receives only the watched carrier's work, in the
same clocks as the shared copy and with the other carrier's settings free.
The proof asserts that the watched carrier's state and results are equal in
both copies, whatever the other carrier does. Both copies power up with the
same RAM contents for the watched carrier, and the other carrier's words are
free in each. A shadow proof keeps the watched carrier's state in the
wrapper, computed from that carrier's own inputs only, and compares the unit
against it.

Every property is also written as a concurrent SVA property in a bound
checker, which every unit and top-level test that binds the checkers runs in
Verilator. A two-copy property cannot be checked on one instance, so its
checker asserts instead that a carrier's state changes only through that
carrier's own work, or that a carrier reads back exactly what it last wrote.

The proofs are listed in the table below. An unbounded proof closes by
k-induction at the stated induction depth. The run time is the processor
time of ``make formal-<name>`` on one core, elaboration included.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Unit and sizes
     - Property
     - Depth
     - Run time
     - SVA property
   * - ``deinterleave``
     - ``svk_framer_deinterleave``, NUM_CARRIERS = 2, 12 branches of 17-byte
       cells
     - Every access of carrier c on branch j stays inside the cells of that
       branch and carrier, every cell pointer stays below its branch length,
       and a carrier's scrambler, branch, fill counter and pointers change
       only for its own bytes or its restart
     - unbounded, induction depth 4
     - 11 s
     - ``a_access_in_branch``, ``a_pointer_range``, ``a_context_isolation``
       in ``svk_framer_deinterleave_checker``
   * - ``deinterleave``
     - as above
     - A byte of either carrier taken on branch j comes back as the output of
       exactly the 17 (11 - j)-th later byte of that carrier on branch j, and
       a byte on branch 11 leaves at once
     - unbounded, induction depth 4
     - as above
     - ``a_branch_delay`` in ``svk_framer_deinterleave_checker``
   * - ``output``
     - ``svk_output``, NUM_CARRIERS = 2, two 188-byte slots per carrier
     - Every buffer write of carrier c lands in c's slots and every read in
       the slots of the carrier on the bus
     - unbounded, induction depth 6
     - 3 s
     - ``a_write_in_own_slots``, ``a_read_in_own_slots`` in
       ``svk_output_packet_checker``
   * - ``output``
     - as above
     - Among accepted packets nothing is lost or repeated. A new packet takes
       only a free slot, a continued packet stays in its slot, a send takes
       the oldest complete packet of its carrier, a slot is freed only by the
       TLAST beat of its own packet, and the slot, pointer and counter state
       of the unit agrees with that slot life
     - unbounded, induction depth 6
     - as above
     - ``a_send_accepted``, ``a_packet_in_order``, ``a_accepted_in_slots`` in
       ``svk_output_packet_checker``
   * - ``viterbi_compare``
     - ``svk_viterbi_acs``, NUM_CARRIERS = 2, SOFT_WIDTH = 4, W = 9
     - A block writes back only the path-metric context of the carrier it was
       issued for, and only while that carrier is enabled in the epoch of the
       issue
     - unbounded, induction depth 2
     - 17 s
     - ``a_context_owner`` in ``svk_viterbi_acs_checker``
   * - ``viterbi_compare``
     - as above
     - For every pair of predecessor metrics that differ by at most the
       stated spread of 180 plus Delta0 = 32, in every step and state, the
       decision equals the comparison of the unbounded candidates. A block
       may load any word the context RAM holds or the known state of a
       burst, so the first step already sees every pair
     - unbounded, induction depth 2
     - as above
     - ``a_modular_compare`` in ``svk_viterbi_acs_checker``
   * - ``viterbi_compare_s3``, ``viterbi_compare_s5``
     - as above, SOFT_WIDTH = 3 (W = 9) and 5 (W = 10)
     - Both properties of ``viterbi_compare``, for gaps of up to 84 + 16
       and 372 + 64
     - unbounded, induction depth 2
     - 5 s and 178 s
     - as above
   * - ``viterbi_spread``
     - as above
     - No two path metrics differ by more than 180
     - bounded, 12 clocks from reset, which include the first seven trellis
       steps of a block. Each further clock costs the solver more than a
       minute, so a whole block of 128 steps is out of reach
     - 93 s
     - ``a_metric_spread`` in ``svk_viterbi_acs_checker``
   * - ``viterbi_spread_known_s3``, ``_s4``, ``_s5``
     - ``svk_viterbi_acs`` as above, SOFT_WIDTH = 3, 4 and 5
     - From the known state of a burst (state 0 at zero, every other state
       at Delta0 = 2^(S + 1)), no two path metrics differ by more than the
       stated spread plus Delta0 (100, 212 and 436) over the first six steps,
       nor by more than the stated spread (84, 180 and 372) from the sixth
       step on. With one branch metric added (14, 30 and 62) the gap stays
       below 2^(W - 1) (114 and 242 of 256, 498 of 512), within the bound
       for which ``viterbi_compare`` proves the decisions exact
     - bounded, 12 clocks from reset, which include the load and the first
       seven steps of a burst. The abc bmc3 engine is used, because yices
       did not finish the S = 3 and S = 4 proofs within the 900 s time-out
     - 100 s, 66 s and 353 s
     - ``a_metric_spread`` in ``svk_viterbi_acs_checker``, with the bound
       of the first six steps after a known-state load
   * - ``viterbi_separation``
     - two copies of ``svk_viterbi_acs`` as above
     - The watched carrier's blocks read the same steps, write the same
       decisions, best state and saved metrics, and run on equal path
       metrics in both copies, while the shared copy interleaves the other
       carrier's blocks, restarts and context loads and stores, with block
       lengths and known-state loads free
     - unbounded, induction depth 3
     - 54 s
     - ``a_context_saved``, ``a_context_reload`` in
       ``svk_viterbi_acs_checker``
   * - ``rs_syndromes``
     - ``svk_rs_decoder``, NUM_CARRIERS = 2, with the whole decoding chain
     - The decoder takes exactly the watched carrier's bytes that the shadow
       takes. Its receive state, the running syndromes read and written for
       each byte and the final syndromes written and read for each buffer
       half equal the shadow's Horner sums over the carrier's own bytes
     - unbounded, induction depth 3
     - 31 s
     - ``a_running_own``, ``a_running_next``, ``a_final_own`` in
       ``svk_rs_syndrome_checker``
   * - ``framer_separation``
     - two copies of ``svk_framer_sync`` with ``svk_framer_hunt_queue``,
       NUM_CARRIERS = 2, 32 candidates per carrier
     - For the watched carrier's bits both copies take the same bits, emit
       the same bytes and events, and hold the same sync context, candidate
       heads, pointers, levels and candidate words
     - unbounded, induction depth 3
     - 57 s
     - ``a_context_own``, ``a_queue_own``, ``a_head_own``, ``a_entry_own`` in
       ``svk_framer_sync_checker``
   * - ``engine_prefilter``
     - ``svk_engine_adder_tree`` as in the prefilter lanes, 8 terms of 37 bits
     - No adder of the accumulator leaves its bound, so none wraps, for terms
       within the norm limit of 2^19
     - unbounded, induction depth 5
     - 28 s
     - ``a_accumulator_exact`` in ``svk_engine_adder_tree_checker``
   * - ``engine_matched``
     - ``svk_engine_adder_tree`` at 37 bits, shortened to 9 terms, which has
       pass-through adders like the 33-term matched-filter tree
     - as above
     - unbounded, induction depth 6
     - 34 s
     - ``a_accumulator_exact`` in ``svk_engine_adder_tree_checker``
   * - ``engine_datapath``
     - ``svk_engine_matched_datapath`` with its RAMs, pre-adders and Booth
       multipliers, NUM_CARRIERS = 2, 3 slots (5 taps)
     - The accumulator equals the exact sum of the products and every
       pre-adder is exact, for coefficient banks whose norm is below 2^19
     - unbounded, induction depth 6
     - 220 s
     - ``a_accumulator_exact``, ``a_norm_exact`` in
       ``svk_engine_matched_datapath_checker``
   * - ``engine_multiplier_*`` (eight tasks)
     - ``svk_engine_multiplier`` for pair and centre taps, one task per sign
       combination of its operands
     - The product stays within the bound that the datapath proof assumes
     - one-step check of a harness without state, so it holds in every
       clock
     - 35 to 90 s each
     - none, the harness is combinational
   * - ``context_store``, ``context_store_latency2``
     - ``svk_context_store``, NUM_CARRIERS = 2, 8-bit words, read latency 1
       and 2, flop view of the RAM wrapper
     - Every read of the watched carrier returns exactly its last written
       word, or the initial word after a reset or its own restart, whatever
       the other carrier does, also with a write forwarded while the read is
       in flight
     - unbounded, induction depth 4
     - 3 s each
     - ``a_read_owned`` in ``svk_common_checker_context_store``
   * - ``output`` (byte order)
     - ``svk_output`` as above
     - For a freely chosen index, the beat of that index in every packet
       sent carries the byte accepted at that index of the packet in its
       slot, also with two packets in the stream buffer back to back
     - unbounded, induction depth 6
     - with ``output``
     - ``a_byte_at_index`` in ``svk_output_checker``

The environment rules of the wrappers are the following.

* Reset is low in the first clock and free afterwards.
* ``deinterleave``: the byte queue, the output room, the carrier state and the
  restarts are free, and the tag's carrier number is below NUM_CARRIERS.
* ``output``: the decoder delivers whole 188-byte packets of enabled carriers
  in their current epochs, with any interleaving of carriers and any gaps, and
  abandons the packet in flight when its carrier restarts. Restarts are free,
  and a carrier's state and drop policy change only in the clock after its
  restart, which advances the epoch. TREADY and the carrier-ready bits are
  free.
* ``viterbi_compare`` and ``viterbi_spread``: a block is issued only to an
  idle array, and the soft values and carrier state are free. In
  ``viterbi_compare`` the saved-metrics and known-state flags and the block
  length are free, so a block of 1 to 128 steps can start from any word of
  the context RAM or from the known state. In ``viterbi_spread`` every block
  starts from zero metrics, and in the ``viterbi_spread_known`` proofs from
  the known state, with the saved-metrics flag held clear and blocks of 128
  steps.
* ``viterbi_separation``: as above, and a carrier's state changes only with
  its restart, which advances the epoch by one. The saved-metrics flag is
  kept as the scheduler keeps it, set by a block that ends in its carrier's
  current epoch and cleared by a restart.
* ``rs_syndromes``: bytes, carrier state and restarts are free, and the
  tag's carrier number is below NUM_CARRIERS.
* ``framer_separation``: bits, carrier state, parameters, restarts and the
  byte-queue ready are free, and the tag's carrier number is below
  NUM_CARRIERS.
* ``engine_datapath``: coefficients, samples and jobs are free, and each
  carrier's coefficient bank has a norm below 2^19, the limit that the norm
  measurement enforces before a start (filter engine, section 6).
* ``context_store``: reads, writes, restarts and write data are free.
* ``engine_prefilter`` and ``engine_matched``: each term has a norm share, a
  term's magnitude is at most its share times 2^17, and the shares add up to
  less than the limit in every adder of the tree. This is what a coefficient
  times a pre-added pair or a single sample gives within the norm limits of
  the interface specification (filter engine, section 6). The multipliers
  are not part of the proof.

Each proof was timed alone with ``make formal-<name>`` on a machine shared
with other jobs. The processor times of the table add up to about six
minutes, so ``make formal JOBS=2`` needs about three minutes on two free
cores. The wall times on the shared machine were two to five times the
processor times, and the last ``make formal JOBS=2`` there passed all nine
proofs in 19 minutes of wall time and 5.9 minutes of processor time.

Each proof was checked against a fault in the unit that it covers, on a copy.
A cell pointer that wraps one cell early fails ``deinterleave``. A packet slot
taken when both are in use, a send from the tail slot or a restart that
forgets the packet on the bus fails ``output``. An unsigned comparison of the
candidates, or a write-back that ignores the epoch, fails ``viterbi_compare``.
A known state with Delta0 raised to seven times its value (224 for S = 4)
fails ``viterbi_spread_known_s4`` in the clock after the load.
A block that keeps the previous block's metrics instead of starting from zero
fails ``viterbi_separation`` at the first step of a block, four clocks from
reset. A running-syndrome write addressed by the carrier at the input instead
of the carrier in stage A fails ``rs_syndromes`` three clocks from reset. A
restart that clears the sync context of the carrier in the input register
instead of its own fails ``framer_separation`` three clocks from reset. In
simulation, a send that leaves the head slot in place, and so repeats a
packet, fails ``a_packet_in_order`` in ``make test-output_stage``.

The following is not proved. The deinterleaver byte delay is proved
for the bytes written since the last restart of the carrier. The matched-filter datapath is proved at 5 taps and
the prefilter datapath only through its adder tree. The context-store proof
reads the flop view of the RAM wrapper, and the macro view is covered by
``common_context_store`` in simulation. The path-metric spread is proved only for the first 12 clocks of a block,
so beyond them and across the reload of a saved context it is checked by
``a_metric_spread`` in simulation alone. The RS proof takes the choice of
buffer half from the decoder, so it shows that a carrier's syndromes stay its
own but not that a half is reused only after its release.

9. Coverage
~~~~~~~~~~~

Coverage is collected in the test builds themselves. Every Verilator
testbench is built with ``--coverage-line`` and ``--coverage-user``, and every
simulation run writes its own data file into ``build/coverage/<test>``, so
``make test`` leaves the data and ``make coverage`` only merges and judges it.
Line and branch counters are placed in the design only. The testbenches and
the bound checkers are switched off by ``dv/coverage/coverage.vlt``, and their
cover properties and covergroups are still counted.

``make coverage`` merges the files with ``verilator_coverage`` after removing
the exclusions of ``dv/coverage/exclusions.txt``. Points are merged by source
position, so a line counts as covered when any test, instance or parameter
set executes it. The targets are given in the table below.

.. list-table:: Coverage targets
   :header-rows: 1

   * - Figure
     - Target
   * - Line coverage of ``rtl/`` less ``rtl/checkers`` and the exclusions
     - at least 90 %
   * - Branch coverage, same files
     - at least 90 %
   * - Cover properties of the bound checkers and the testbench checkers, and
       covergroup bins
     - each hit at least once, and each cover property built into at least
       one test

The target fails when a figure is below its target, when a cover point is not
hit, when a test that passed left no data file, when a listed test has no
result, or when a part of the report is missing. A cover point or a figure
that is listed in ``dv/known_failures.txt`` (as ``cover:<checker>.<name>`` or
``coverage:line``) is reported as a known issue instead. The report is written
to ``build/coverage/report.txt``, and the sources annotated with their counts
to ``build/coverage/annotated``.

The exclusions are listed in the table below.

.. list-table:: Coverage exclusions
   :header-rows: 1

   * - Exclusion
     - Reason
   * - Tests ``model_framing``, ``model_burst``, ``regs_header``,
       ``resolver_checks``
     - No simulation, so no data file is expected
   * - Functions ``element_offset`` (``svk_acq_fft``), ``level_terms``
       (``svk_engine_adder_tree``), ``start_powers`` and ``step_powers``
       (``svk_rs_chien``), ``syndrome_roots`` (``svk_rs_decoder``)
     - Called only in localparams at elaboration
   * - Every branch or case arm whose last line is a ``return`` statement
     - Verilator 5.052 places the counter of such an arm after the return, so
       it is never counted, although the arm runs (for example the seed table
       of ``svk_carrier_reciprocal``)

The last measurement is given in the table below. It merged the data of
every test of ``make test`` in the clean-clone ``.ci/run`` of this release.
The extended and long tests did not run in it.

.. list-table:: Coverage results
   :header-rows: 1

   * - Figure
     - Result
   * - Line coverage
     - 99.00 % (1,584 of 1,600 points)
   * - Branch coverage
     - 99.33 % (1,935 of 1,948 points)
   * - Cover points
     - 50 of 50 hit

10. Mutation runs
~~~~~~~~~~~~~~~~~

``make mutants`` applies every enabled row of ``dv/mutants/table.tsv`` to its
own copy of the tree and runs the row's test there. Only that test's
testbench is built, and the compiler cache of the test run supplies every
object that the mutant leaves unchanged. A row is killed only when its
testbench builds and the test then fails. A build error, a wall-clock time-out
or a missing line fails the row, and so does a row whose test failed
unmutated in the last test run. Survivors marked ``eqy`` are judged by their
equivalence proof in ``dv/mutants/eqy``, and at most two rows are waived with
a reason. A proof runs in the worker of its row right after the row's test,
so that it overlaps the other rows' tests, and the rows with a proof start
first.

A proof compares the mutated file with the original in the unit or submodule
that holds it, with eqy and its sby strategy (smtbmc with bitwuzla, depth 5).
No proof uses the sat strategy, because it passed a planted reset value fault
of svk_acq and a partition of svk_viterbi that sby fails. ``run.sh`` in
``dv/mutants/eqy`` writes one gate copy for each reading of the mutated file,
and a row is proved only when every reading passes. The slang front end,
which elaborates both the proofs and synthesis, follows the language for a
select outside its range, so the write is dropped and the read gives x.
Verilator 5.052 cuts a variable index to the address bits of the selected
range, so an index past the end of a vector of power-of-two size lands inside
it (shown for vectors of 2 and 16 bits, with the loop unrolled or not). A mutant of a loop
header therefore gets a second gate, the simulator reading, in which every
select by the loop variable inside the loop is taken modulo that power of
two. Only loop headers get it, so a mutant that moves an index past its range
anywhere else is proved in the language reading alone.

The proofs are checked in turn by deliberate test bugs, kept apart in
``dv/mutants/eqy_planted.tsv`` and run outside ``make mutants`` with
``dv/mutants/eqy/run.sh --planted``. Each row changes an output of the logic
that a proof compares and names that proof, which must fail on it. Rows P1
to P9 hold a reset value or a logic change for each of the seven proofs, and
P10 repeats the change of mutant row 64. Every one of them fails its proof.

A row names the cheapest test that was shown to kill it, so that the
mutation runs fit CI on two cores. The register rows are judged by
``regs_single``, the resolver rows by ``resolver_hypotheses_corner``, and
rows 2, 25, 33 and 34 by ``framer_reset``. Rows 9, 35 and 36 survive ``framer_reset`` and
``framer_bounds`` and stay with ``framer_sync``, and row 14 survives
``viterbi_epoch_wrap`` and ``viterbi_decode_corner`` and stays with
``viterbi_decode``. A row with an equivalence proof survives every test, so
it runs the cheapest test of its unit. Rows 63 and 64 are killed only by the
block-period checks of ``viterbi_decode``.

The twelve rows 50 to 61 were drawn by the script from the lines that this
release added to the acquisition engine, carrier recovery, resolver, Viterbi
decoder and register file, and committed before their first run. Rows 50,
51, 52 and 56 survived the acquisition tests of the other modulations, so
they were judged by ``acq_8psk_sweep``, and now by ``acq_8psk_target``,
which kills rows 50 to 52 too. Row 51 sets the reset value of the
first valid flag of the 8PSK moment pipeline, which no output shows, and is
killed by the checker property ``a_moment_follows_write``. Row 56 sets a bit
that the 17-bit level drops, and is proved equivalent by eqy. The sat
strategy passed a gate with the shift changed too, so that proof uses sby.

Rows 62 to 64 were drawn from the lines of the registered Viterbi block
scheduler, and rows 65 and 66 from the one-sided quarter-turn score of
carrier recovery, each set committed before its first run. Rows 65 and 66
are killed by ``carrier_loops``. Row 54, which keeps the score on items that
are not OQPSK decisions, survived ``carrier_loops`` once the score became a
one-sided sum, and is now killed there by the checker property
``a_turn_score_cleared``, which states the clear rule of the carrier
chapter. Row 62 survives ``viterbi_decode`` and ``viterbi_epoch_wrap``,
which now runs it, and is proved equivalent by eqy on svk_viterbi at two
carriers, with its submodules as black boxes, because it changes the index of
an empty scan, which no pick uses. The found flag of the scan and the pick
stay inside the partition of the round-robin pointer, because with the pick
cut as a free input sby finds a pick with no request. Row 64 adds a loop pass
that writes request_after[NUM_CARRIERS]. The language drops that write, so
the mutant is equivalent in the language reading and in the synthesized
netlist. Verilator writes request_after[0] with request[0] instead, so
carrier 0 always counts as after the round-robin pointer, and the
buffer-bound run of ``viterbi_decode`` never finds the lead carrier waiting
alone for its own traceback and fails its count of one-carrier periods. The
kill thus rests on the simulator's reading, and the proof fails in that
reading. Rows 24 and 49 are loop-bound mutants of the same kind and are
proved in both readings, because there the extra pass of the simulator
repeats the pass of carrier 0. Row 63 makes the scheduler
wait for the array to go idle after a block that cannot leave a traceback
job, so the next block issues one clock late. The decoded bits are
unchanged, and ``viterbi_decode`` kills it with its check of the block
period of 135 clocks.

Rows 67 to 82 were drawn by the script from the lines that burst mode added
or changed in timing and carrier recovery, the resolver, the Viterbi
decoder, the framer and the register file (two rows each) and from the new
burst unit (four rows), and committed before their first run. A row in a
changed unit is judged by that unit's burst test, which also runs continuous
carriers, and a row of the burst unit by ``burst_detector`` for the
correlator and by ``burst_estimators`` for the estimator. Three estimator
rows survived ``burst_detector``, which compares detection records and
windows only, and are killed by ``burst_estimators``, which compares every
hand-off item with the fixed-point model. Row 72 changes the QPSK phase rule
of a continuous carrier. It survived ``resolver_burst``, whose stimulus was
not examined for the reason, and is killed by ``resolver_hypotheses``. Row 78 sets the reset value of the register file's
own-rate strobe. Its only effect is to load the unreset product into the
carrier's own rate in the clock after reset, and every START loads that
rate again before the active set reads it, so it is waived. It is the
second waived row.

Row 57 left the table because its line, the AGC amplitude sum of carrier
recovery, was rewritten one bit wider. Rows 83 to 88 were then drawn by the
script from the lines changed by that sum, the framer's lock confirmation
and input hold, the framer hits check of the register file and the
forwarding of the burst correlator, and committed before their first run.
The burst rows are judged by ``burst_detector_close``, whose items of one
carrier come one and two clocks apart. Row 84, a fault of the framer's
input hold at a candidate's sync position, left the table when the hold
came to compare the head candidate with the search counter instead of the
period count, so its line is gone. ``framer_stall`` still runs the case
that killed it, a carrier that locks from its hunt at a group start while
the sink holds the byte queue full.

Deliberate test bugs are kept apart in ``dv/mutants/deliberate.tsv``, in the
same columns, and run outside ``make mutants`` with ``python3
scripts/mutants.py run --table dv/mutants/deliberate.tsv``, because their
tests are long. Row D1 restores the behaviour before the carrier lock
travelled with each symbol: the resolver reads the live lock of carrier
recovery where a code bit reaches it. It is judged by ``top_determinism``
and killed there. A burst of the busy carriers holds carrier 4's last symbol
without lock in the queue until the live lock has risen, so the busy run
counts a second cycle slip and differs from the alone run.

Row D2 removes the parity check of resolver requests from the acquisition
engine, which restores the behaviour before requests carried a preload
parity. ``top_acq_stale`` kills it. The checker assertion
``a_stale_request_ignored`` stops the simulation at the first request of an
earlier preload (cycle 126,325). With that stop let through
(``+verilator+error+limit``), the test fails on its own trace: the four
stale requests each start a job at the preload, and the results that follow
come 12,064 or 13,069 cycles after the one before, against the period of
14,903 cycles.

Row D3 lets the traceback accept a job only when its release bank was free in
the clock before as well, which delays the accept of a waiting job by one
clock and changes no decoded bit. ``viterbi_decode`` kills it with its check
of the periods of blocks whose job waits, against the bound of the Viterbi
architecture chapter. Its first run stops with periods one clock above their
bound (344 clocks against 343 at cycle 7,701). The same copy passed
``viterbi_decode`` before that check existed. In the four runs of the
unmutated test, 378 of the 382 held periods reach their bound exactly.
