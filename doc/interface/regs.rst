Registers
---------

svk_regs is the APB4 slave of the block. It holds, for every carrier, a
shadow parameter set that software writes at any time and an active set that
the units read. The active set is loaded from the shadow only when the carrier
restarts. The unit also runs the start sequence (rate rules, coefficient norm
check), counts the events that the units report, and raises the interrupt.
Every register is 32 bits wide and every address in this chapter is a byte
address on ``apb_paddr``.

1. APB interface
~~~~~~~~~~~~~~~~

The slave follows APB4 on ``clk``. A transfer starts with the setup phase
(``apb_psel`` high, ``apb_penable`` low) and completes at the rising edge at
which ``apb_psel``, ``apb_penable`` and ``apb_pready`` are all high. The
first cycle of the access phase is always a wait state. The number of wait
states is fixed per access type, as the table below gives.

.. list-table:: Wait states
   :header-rows: 1

   * - Access
     - Wait states
   * - Any read, any write other than a START command
     - 1
   * - Write of CONTROL with COMMAND = START (accepted or refused, whatever
       ``apb_pstrb``)
     - NUM_CARRIERS + 6

A write takes effect at the edge that completes the transfer. Read data and
the error decision are taken from the register state in the first cycle of the
access phase. The following rules apply to every transfer.

* ``apb_pprot`` is ignored.
* ``apb_paddr[1:0]`` are ignored.
* A write whose ``apb_pstrb`` is not 4'b1111 is refused with PSLVERR and
  changes nothing. Reads ignore ``apb_pstrb``.
* Bits that the register tables do not list are reserved. They read as 0 and
  are ignored on write.
* A refused access completes with ``apb_pslverr`` high, has no effect, and
  returns ``apb_prdata`` = 0 on a read.
* ``apb_prdata`` is 0 whenever ``apb_pready`` is low or the transfer is a
  write.

A transfer is refused with PSLVERR in the cases below. Nothing else is
refused.

.. list-table:: Refused transfers
   :header-rows: 1

   * - Case
     - Applies to
   * - Unmapped address (a gap in a block, a carrier number of NUM_CARRIERS or
       more, a coefficient bank above 4, an index past the bank's slots)
     - read and write
   * - Write to a register or field of access RO
     - write
   * - Write with ``apb_pstrb`` other than 4'b1111
     - write
   * - Illegal field value (section 5)
     - write of CONTROL and of the shadow registers
   * - Coefficient write to a carrier that is enabled or STARTING
     - write
   * - START of a carrier that is STARTING or RESTART_BUSY
     - write of CONTROL
   * - STOP of an enabled carrier that is RESTART_BUSY, any STOP of a STARTING
       carrier
     - write of CONTROL
   * - START that breaks a rate rule (section 7)
     - write of CONTROL
   * - START that fails a check of the shadow set (section 5)
     - write of CONTROL

While ``rst_n`` is low, ``apb_pready`` and ``apb_pslverr`` are low and
``apb_prdata`` is 0. A transfer whose access phase has begun when reset is
asserted is abandoned with no effect. The first access phase that is seen in
the first clock after reset release is served normally, so a master that
holds ``apb_psel`` and ``apb_penable`` high across the release gets its
transfer completed after the stated wait states.

2. Address map
~~~~~~~~~~~~~~

The 64 KiB address space holds three kinds of block, as the table below
shows.

.. list-table:: Address map
   :header-rows: 1

   * - Range
     - Block
   * - 0x0000 to 0x001F
     - Global registers
   * - 0x1000 + c x 0x100, for carrier c from 0 to NUM_CARRIERS - 1
     - Carrier registers of carrier c
   * - 0x8000 + c x 0x800 + bank x 0x100 + index x 4
     - Coefficient window of carrier c
   * - Everything else
     - Unmapped

3. Global registers
~~~~~~~~~~~~~~~~~~~

The global registers hold identification, build parameters and summaries. In
the summaries bit c belongs to carrier c, and bits of carriers that the build
does not have read as 0. A reset value given as a parameter name is the value
of that build parameter.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - VALUE
     - 31:0
     - RO
     - 0x53564B44
     - Block identification, ASCII "SVKD"
   * - 0x0004
     - VERSION
     - MINOR
     - 15:0
     - RO
     - 0x0002
     - Minor version
   * - 0x0004
     - VERSION
     - MAJOR
     - 31:16
     - RO
     - 0x0001
     - Major version
   * - 0x0008
     - BUILD
     - NUM_CARRIERS
     - 4:0
     - RO
     - NUM_CARRIERS
     - Number of carriers, 1 to 16
   * - 0x0008
     - BUILD
     - INPUT_WIDTH
     - 12:8
     - RO
     - INPUT_WIDTH
     - ADC sample width, 12 to 16
   * - 0x0008
     - BUILD
     - SOFT_WIDTH
     - 19:16
     - RO
     - SOFT_WIDTH
     - Soft-decision width, 3 to 5
   * - 0x000C
     - IRQ_STATUS
     - CARRIERS
     - 15:0
     - RO
     - 0x0000
     - Bit c is set when carrier c has an event that is both pending and
       enabled
   * - 0x0010
     - EVENT_PENDING
     - CARRIERS
     - 15:0
     - RO
     - 0x0000
     - Bit c is set when carrier c has any pending event
   * - 0x0014
     - ENABLE_STATUS
     - CARRIERS
     - 15:0
     - RO
     - 0x0000
     - Copy of STATUS.ENABLE of every carrier
   * - 0x0018
     - BUSY_STATUS
     - CARRIERS
     - 15:0
     - RO
     - 0x0000
     - Copy of STATUS.RESTART_BUSY of every carrier

4. Carrier registers
~~~~~~~~~~~~~~~~~~~~

Every carrier has the block below at 0x1000 + c x 0x100. The offsets are
relative to the block. Offsets that the table does not list are unmapped.
Access types are RO (read only, writes refused), RW, WO (write only, reads 0)
and W1C (write 1 to clear). A reset value of "live" means that the field
shows an input of the unit as it is (section 9) and has no reset value of its
own.

.. list-table:: Carrier registers
   :header-rows: 1

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - CONTROL
     - COMMAND
     - 1:0
     - WO
     - 0x0
     - 0 NONE, 1 START, 2 STOP, 3 illegal (section 6)
   * - 0x004
     - STATUS
     - ENABLE
     - 0
     - RO
     - 0x0
     - The carrier runs (regs_state.enable)
   * - 0x004
     - STATUS
     - STARTING
     - 1
     - RO
     - 0x0
     - A START was accepted and the carrier is not yet enabled
   * - 0x004
     - STATUS
     - RESTART_BUSY
     - 2
     - RO
     - 0x0
     - The units still hold items of an earlier epoch
   * - 0x004
     - STATUS
     - NORM_ERROR
     - 3
     - RO
     - 0x0
     - The last start failed the coefficient norm check
   * - 0x004
     - STATUS
     - NORM_TIMEOUT
     - 4
     - RO
     - 0x0
     - The last norm check got no answer within 65,536 clocks
   * - 0x004
     - STATUS
     - ACQ_DONE
     - 5
     - RO
     - 0x0
     - An acquisition result was stored since the last restart
   * - 0x004
     - STATUS
     - ACQ_BUSY
     - 6
     - RO
     - live
     - The acquisition engine serves this carrier
   * - 0x004
     - STATUS
     - CARRIER_LOCK
     - 8
     - RO
     - live
     - Carrier recovery lock
   * - 0x004
     - STATUS
     - RESOLVER_LOCK
     - 9
     - RO
     - live
     - Resolver lock
   * - 0x004
     - STATUS
     - FRAMER_LOCK
     - 10
     - RO
     - live
     - Frame sync lock. Held while the carrier sends no bits. A sync loss
       needs misses in received bits.
   * - 0x004
     - STATUS
     - HYPOTHESIS_LOCK
     - 11
     - RO
     - live
     - Resolver hypothesis lock
   * - 0x004
     - STATUS
     - HYPOTHESIS
     - 22:16
     - RO
     - live
     - Selected resolver hypothesis (section 9)
   * - 0x004
     - STATUS
     - EPOCH
     - 25:24
     - RO
     - 0x0
     - Current epoch (regs_state.epoch)
   * - 0x008
     - ACQ_BIN
     - BIN
     - 31:0
     - RO
     - 0x00000000
     - Last acquisition bin k, two's complement, sign-extended from 11 bits
   * - 0x00C
     - ACQ_FREQUENCY
     - WORD
     - 31:0
     - RO
     - 0x00000000
     - Last acquisition preload, phase increment per symbol
   * - 0x010
     - MER_ERROR
     - VALUE
     - 31:0
     - RO
     - live
     - MER error-power accumulator. A read also takes the MER_SIGNAL
       snapshot (section 9)
   * - 0x014
     - MER_SIGNAL
     - VALUE
     - 31:0
     - RO
     - live
     - MER signal-power accumulator, or the snapshot taken by the last
       MER_ERROR read (section 9)
   * - 0x018
     - NOISE
     - VALUE
     - 15:0
     - RO
     - live
     - Noise estimate
   * - 0x02C
     - BURST_METRIC
     - VALUE
     - 15:0
     - RO
     - 0x0000
     - Statistic of the last burst detection, U8.8 (burst mode chapter,
       section 3.9)
   * - 0x030
     - BURST_FREQUENCY
     - WORD
     - 31:0
     - RO
     - 0x00000000
     - Frequency estimate F of the last burst detection
   * - 0x034
     - BURST_TIMING
     - OFFSET
     - 16:0
     - RO
     - 0x00000
     - Timing offset delta of the last burst detection, two's complement,
       2^-16 symbol
   * - 0x034
     - BURST_TIMING
     - ON_TIME
     - 24
     - RO
     - 0x0
     - The centre interpolant of the last burst detection was an on-time
       one
   * - 0x038
     - BURST_STATE
     - STATE
     - 1:0
     - RO
     - live
     - Burst state of timing recovery, 0 waiting, 1 tail, 2 payload
   * - 0x020
     - EVENT_STATUS
     - EVENTS
     - 15:0
     - W1C
     - 0x0000
     - Pending events, bit assignment in section 8
   * - 0x024
     - EVENT_ENABLE
     - EVENTS
     - 15:0
     - RW
     - 0x0000
     - Interrupt enable per event
   * - 0x028
     - COUNTER_CLEAR
     - COUNTERS
     - 14:0
     - WO
     - 0x0000
     - Writing 1 to bit i clears counter i (section 8)
   * - 0x040
     - OVERRUN_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 0, engine input FIFO overruns
   * - 0x044
     - LOCK_LOSS_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 1, carrier lock losses
   * - 0x048
     - CYCLE_SLIP_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 2, cycle slips counted by the resolver (section 8)
   * - 0x04C
     - RESOLVER_TIMEOUT_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 3, resolver timeouts
   * - 0x050
     - POLARITY_SLIP_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 4, polarity slips, one per 180 degree step in framer lock
   * - 0x054
     - SYNC_LOSS_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 5, frame sync losses
   * - 0x058
     - CORRECTED_BYTE_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 6, bytes corrected by the RS decoder
   * - 0x05C
     - UNCORRECTABLE_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 7, uncorrectable packets
   * - 0x060
     - DELIVERED_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 8, packets delivered on AXI4-Stream
   * - 0x064
     - DROPPED_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 9, packets dropped by the output stage
   * - 0x068
     - HUNT_OVERFLOW_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 10, sync candidates dropped by a full hunt queue
   * - 0x06C
     - ACQ_DONE_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 11, acquisition results stored for the carrier
   * - 0x070
     - BURST_CONFIRMED_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 12, confirmed bursts
   * - 0x074
     - BURST_ABANDONED_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 13, abandoned bursts
   * - 0x078
     - SYNC_ERROR_COUNT
     - VALUE
     - 31:0
     - RO
     - 0x00000000
     - Counter 14, sync bytes inside a burst that matched neither the
       expected value nor its complement
   * - 0x080
     - NCO_WORD
     - WORD
     - 31:0
     - RW
     - 0x00000000
     - nco_word
   * - 0x084
     - DECIMATION
     - CIC_RATIO
     - 6:0
     - RW
     - 0x04
     - cic_ratio R, legal 2 to 64
   * - 0x084
     - DECIMATION
     - HALFBAND_COUNT
     - 9:8
     - RW
     - 0x0
     - halfband_count h, 0 to 3
   * - 0x088
     - OUTPUT_GAIN
     - GAIN
     - 17:0
     - RW
     - 0x10000
     - output_gain, mantissa M of the engine output gain
   * - 0x088
     - OUTPUT_GAIN
     - EXPONENT
     - 20:18
     - RW
     - 0x0
     - output_exponent, exponent E of the engine output gain
   * - 0x08C
     - TIMING_STEP
     - STEP
     - 23:0
     - RW
     - 0x800000
     - timing_step W, U1.23, legal 0x400000 to 0x800000
   * - 0x090
     - TIMING_STEP_RECIP
     - RECIP
     - 17:0
     - RW
     - 0x10000
     - timing_step_recip, legal 0x10000 to 0x20000
   * - 0x094
     - TIMING_GAIN
     - KP
     - 15:0
     - RW
     - 0x0000
     - timing_kp
   * - 0x094
     - TIMING_GAIN
     - KI
     - 31:16
     - RW
     - 0x0000
     - timing_ki
   * - 0x098
     - MODE
     - MODULATION
     - 1:0
     - RW
     - 0x1
     - modulation, 0 BPSK, 1 QPSK, 2 OQPSK, 3 8PSK
   * - 0x098
     - MODE
     - CODE_RATE
     - 6:4
     - RW
     - 0x0
     - code_rate, 0 to 4 for 1/2, 2/3, 3/4, 5/6, 7/8, above 4 illegal
   * - 0x098
     - MODE
     - DROP_UNCORRECTABLE
     - 8
     - RW
     - 0x0
     - drop_uncorrectable
   * - 0x09C
     - CARRIER_GAIN
     - KP
     - 15:0
     - RW
     - 0x0000
     - carrier_kp
   * - 0x09C
     - CARRIER_GAIN
     - KI
     - 31:16
     - RW
     - 0x0000
     - carrier_ki
   * - 0x0A0
     - AGC
     - REFERENCE
     - 15:0
     - RW
     - 0x4000
     - agc_reference, legal 1 to 0x7FFF
   * - 0x0A0
     - AGC
     - SHIFT
     - 20:16
     - RW
     - 0x08
     - agc_shift
   * - 0x0A4
     - LOCK
     - THRESHOLD
     - 15:0
     - RW
     - 0x1000
     - lock_threshold
   * - 0x0A4
     - LOCK
     - LOCK_WINDOW_LOG2
     - 19:16
     - RW
     - 0x8
     - lock_window_log2
   * - 0x0A4
     - LOCK
     - MER_WINDOW_LOG2
     - 23:20
     - RW
     - 0xA
     - mer_window_log2
   * - 0x0A8
     - ACQUISITION
     - FRAMES
     - 4:0
     - RW
     - 0x04
     - acq_frames K, legal 1 to 16
   * - 0x0A8
     - ACQUISITION
     - SETTLE
     - 31:16
     - RW
     - 0x0400
     - acq_settle
   * - 0x0AC
     - RESOLVER
     - WINDOW_LOG2
     - 3:0
     - RW
     - 0x0
     - resolver_window_log2
   * - 0x0AC
     - RESOLVER
     - MARGIN
     - 15:8
     - RW
     - 0x00
     - resolver_margin
   * - 0x0AC
     - RESOLVER
     - THRESHOLD
     - 23:16
     - RW
     - 0x00
     - resolver_threshold
   * - 0x0B0
     - RESOLVER_TIMEOUT
     - TIMEOUT
     - 15:0
     - RW
     - 0x1000
     - resolver_timeout
   * - 0x0B4
     - FRAMER
     - HITS
     - 3:0
     - RW
     - 0x3
     - framer_hits
   * - 0x0B4
     - FRAMER
     - MISSES
     - 7:4
     - RW
     - 0x3
     - framer_misses
   * - 0x0B4
     - FRAMER
     - MAP_TIMEOUT
     - 31:16
     - RW
     - 0x0004
     - framer_map_timeout
   * - 0x0B8
     - CARRIER_TIMEOUT
     - TIMEOUT
     - 15:0
     - RW
     - 0x0040
     - carrier_lock_timeout
   * - 0x0BC
     - BURST
     - ENABLE
     - 0
     - RW
     - 0x0
     - burst_mode, the carrier runs in burst mode
   * - 0x0BC
     - BURST
     - PACKETS
     - 12:8
     - RW
     - 0x01
     - burst_packets N, legal 1 to 16
   * - 0x0BC
     - BURST
     - CONFIRM
     - 20:16
     - RW
     - 0x08
     - burst_confirm, legal 0 to 16
   * - 0x0C0
     - BURST_DETECT
     - THRESHOLD
     - 15:0
     - RW
     - 0x1400
     - burst_threshold, U8.8
   * - 0x0C4
     - BURST_GEAR
     - GEAR
     - 15:0
     - RW
     - 0x0200
     - burst_gear, payload symbols with the burst gains
   * - 0x0C8
     - BURST_TIMING_GAIN
     - KP
     - 15:0
     - RW
     - 0x0000
     - burst_timing_kp
   * - 0x0C8
     - BURST_TIMING_GAIN
     - KI
     - 31:16
     - RW
     - 0x0000
     - burst_timing_ki
   * - 0x0CC
     - BURST_CARRIER_GAIN
     - KP
     - 15:0
     - RW
     - 0x0000
     - burst_carrier_kp
   * - 0x0CC
     - BURST_CARRIER_GAIN
     - KI
     - 31:16
     - RW
     - 0x0000
     - burst_carrier_ki

5. Shadow parameter set
~~~~~~~~~~~~~~~~~~~~~~~

The registers from NCO_WORD to BURST_CARRIER_GAIN are the shadow copy of
svk_carrier_config_t, except for the three fields that a START forms (see
below). A field named in the description column is the struct field of the
same name. Its meaning, format and scaling are defined in the chapter of the
unit that reads it, and the burst registers from BURST to BURST_CARRIER_GAIN
in the burst mode chapter (section 8). This chapter defines only their
position, reset value and the ranges that svk_regs enforces. The reset values
leave every carrier stopped with a legal set (R = 4, h = 0, W = 1.0, QPSK,
rate 1/2, continuous mode).

A write of a shadow register or of CONTROL is refused with PSLVERR, and
changes no field of the register, when any field would take an illegal value.
The illegal values are:

* CIC_RATIO outside 2 to 64
* TIMING_STEP outside 0x400000 to 0x800000 (2 to 4 samples per symbol)
* RECIP of TIMING_STEP_RECIP outside 0x10000 to 0x20000
* REFERENCE of AGC outside 1 to 0x7FFF
* CODE_RATE above 4
* FRAMES outside 1 to 16
* PACKETS of BURST outside 1 to 16
* CONFIRM of BURST above 16
* COMMAND = 3

Because such a write is refused, a shadow set can never hold an illegal value,
and a START therefore never finds one. Every other combination of values is
legal for svk_regs on write. A few combinations are refused by the START
instead, so the order in which software writes the registers does not matter.
The START checks of the shadow set are listed in the table below, and a START
is refused when any of them fails.

.. list-table:: Start checks of the shadow set
   :header-rows: 1

   * - Check
     - START refused when
   * - Decimation (rule 3 of section 7)
     - CIC_RATIO = 2 and HALFBAND_COUNT = 0
   * - Resolver threshold
     - THRESHOLD of RESOLVER times the puncturing period L of CODE_RATE is 128
       or more
   * - 8PSK acquisition frames
     - ENABLE of BURST = 0, MODULATION = 3 and FRAMES of ACQUISITION below 4
   * - Map timeout
     - MODULATION and CODE_RATE have ties (G above 1) and MAP_TIMEOUT of FRAMER
       is below 3
   * - Framer hits
     - MODULATION and CODE_RATE have ties (G above 1) and HITS of FRAMER is
       below 2
   * - Lock timer
     - ENABLE of BURST = 0, MODULATION and CODE_RATE are checked, TIMEOUT of
       CARRIER_TIMEOUT is not 0, and 256 x TIMEOUT x b x R is below the flip
       bound F
   * - OQPSK in burst mode
     - ENABLE of BURST = 1 and MODULATION = 2

The rate rules of section 7 are checked in the same START and add the
carriers that already run.

A burst carrier (ENABLE of BURST = 1) runs neither the FFT acquisition nor the
carrier lock timer, so the 8PSK acquisition frames check and the lock timer
check pass for it at every modulation and rate. The other checks and the rate
rules apply to it unchanged. OQPSK is not allowed in burst mode (burst mode
chapter, section 8.2).

A START also forms the three fields of the active set in the table below from
the shadow set, and R1 loads them with the other fields (section 6). They are
formed whatever ENABLE of BURST holds. A STOP loads them as 0, which is also
their reset value. Here N is PACKETS of BURST, P and L are the steps and code
bits of a puncturing period of CODE_RATE, and m is 1 for BPSK, 2 for QPSK and
OQPSK and 3 for 8PSK.

.. list-table:: Fields formed at START
   :header-rows: 1

   * - Field
     - Value
   * - burst_symbols
     - NS = ceil(L x ceil((1632 N + 6) / P) / m), the payload length of the
       burst mode chapter (section 1.5)
   * - burst_fill
     - NS x m - B with B = L x ceil((1632 N + 6) / P), the fill bits of the
       last payload symbol (burst mode chapter, section 7.1)
   * - burst_rate
     - W x T(R) x 2^(3 - h), the carrier's own term of rate rule 4 (section 7),
       which is its Rs / Fs at 47 fractional bits

Both quotients of NS are formed with the reciprocal table V(n) of the burst
mode chapter (section 1.5), so no divider is needed, and the result is exact
for every N from 1 to 16. The computation runs within the wait states of the
START write.

RESOLVER belongs with CODE_RATE. A RESOLVER value of 0 (WINDOW_LOG2, MARGIN
and THRESHOLD all 0) is reserved. It selects the setting that the table of
settings per rate in the resolver chapter (section 4, Window weights) gives
for the CODE_RATE of the same set, and it is the reset value. The unit makes
the substitution wherever it uses RESOLVER: in the start checks of this
section and when a restart loads the active set from the shadow (section 6).
The units therefore always receive the setting of the rate, and a carrier left
at 0 follows a change of CODE_RATE at its next START. A read of RESOLVER
returns the value written, which is 0 after reset. Any other value is used as
written, so software that tunes the resolver writes RESOLVER whenever it
writes CODE_RATE, before the START. Note that 0 taken as a setting would mean
a window of 2^3 code bits in which only a hypothesis with no syndrome ones is
valid, which no rate uses.

The weight of a wrong hypothesis falls from about 64 per 256 code bits at rate
1/2 to 16 at rate 7/8, so the rate 1/2 threshold of 32 left in place at rate
7/8 lets noise alone lock the resolver on a wrong map. A START is therefore
refused when THRESHOLD of RESOLVER times the puncturing period L of CODE_RATE
(2, 3, 4, 6 and 8 for 1/2 to 7/8) is 128 or more, that is when the threshold
is not below the weight 128 / L of a wrong hypothesis. Every setting of the
table passes the check at its own rate, so a RESOLVER of 0 always passes it.
The rate 1/2 setting written explicitly is refused at rates 3/4, 5/6 and 7/8.

An 8PSK carrier (MODULATION = 3) is configured through the same fields as the
other modulations, and every rule of this chapter applies to it. Its
acquisition takes the sign of the frequency fold from the correlation of
fourth powers, which needs at least four frames (acquisition chapter). A START
is therefore refused when MODULATION is 3 and FRAMES of ACQUISITION is below 4.
The reset value of FRAMES is 4 and passes.

A carrier that decodes below LOCK.THRESHOLD is held only by decoding, so its
resolver and framer must both lock within one period of the carrier lock
timer, 256 x TIMEOUT symbols (carrier recovery chapter, section 7). Where the
hypotheses of the modulation tie at the code rate, the framer may first have
to move the resolver through a tie group of G members by map flips, one after
every MAP_TIMEOUT x 1,632 decoded bits out of confirmed lock. The groups are
those of the resolver chapter (section 8): 8PSK has groups of 2 at rates 2/3
and 5/6 and of 4 at rate 7/8, QPSK and OQPSK have pairs at rate 5/6, and
BPSK has none, because the resolver drops every flip of a BPSK carrier. Every
other modulation and rate has G = 1. The resolver chapter (section 8.2) bounds the
time to framer lock, flips included, by F decoded bits::

  F = R x (2 x 2^w + L) + ((G - 1) x MAP_TIMEOUT + H + 1) x 1632

The bound holds provided that no false sync candidate holds a flip back
(framer chapter, section 9). Here R
is the code rate, w is WINDOW_LOG2 of RESOLVER, L is the puncturing period,
MAP_TIMEOUT is that of FRAMER and H is HITS of FRAMER, with 0 taken as 1. A
symbol carries b x R decoded bits, with b = 1 for BPSK, 2 for QPSK and OQPSK
and 3 for 8PSK. The lock timer is checked for 8PSK at every rate and for every
other modulation at every rate with G above 1, that is QPSK and OQPSK at rate
5/6. A START of a checked carrier is refused when TIMEOUT of CARRIER_TIMEOUT
is not 0 and 256 x TIMEOUT x b x R is below F. A TIMEOUT of 0 turns the timer
off and passes. The comparison is exact.

A candidate needs two sync bytes under one map before it can hold a flip
off, and the decoded bits of the old map keep reaching the framer for up to
1,520 bits after a flip. The framer chapter (section 8) shows that the flip
period must then be at least three sync periods, and a MAP_TIMEOUT of 0 turns
the flips off. A START at a modulation and rate with G above 1 is therefore
refused when MAP_TIMEOUT of FRAMER is below 3, whatever TIMEOUT is. Elsewhere
the flips are dropped by the resolver and MAP_TIMEOUT is not checked.

At a HITS of 0 or 1 a random match in the payload locks the framer at once,
so the framer is nearly always in a false lock when the first true sync byte
arrives, and the true candidate then locks one period later than F allows
(framer chapter, section 9). A START at a
modulation and rate with G above 1 is therefore refused when HITS of FRAMER
is below 2, whatever TIMEOUT is. Elsewhere HITS is not checked. Where these
values are accepted, the framer's false locks count as decoding and keep the
lock timer from running out (carrier recovery chapter, sections 6 and 7).

The table below gives L and G per rate and the smallest TIMEOUT that satisfies
the bound with the rate's RESOLVER setting, MAP_TIMEOUT = 4 and H = 3 (the
reset values of FRAMER). The entries marked "not checked" are not enforced by
the START. They give the timer that the bound asks of a link below the lock
threshold, which the carrier recovery chapter (section 7) leaves to software.

.. list-table:: Lock timer per code rate
   :header-rows: 1

   * - Rate
     - L
     - G, QPSK and OQPSK
     - G, 8PSK
     - Smallest TIMEOUT, BPSK
     - Smallest TIMEOUT, QPSK and OQPSK
     - Smallest TIMEOUT, 8PSK
   * - 1/2
     - 2
     - 1
     - 1
     - 54, not checked
     - 27, not checked
     - 18
   * - 2/3
     - 3
     - 1
     - 2
     - 43, not checked
     - 22, not checked
     - 27
   * - 3/4
     - 4
     - 1
     - 1
     - 43, not checked
     - 22, not checked
     - 15
   * - 5/6
     - 6
     - 2
     - 2
     - 39, not checked
     - 35
     - 24
   * - 7/8
     - 8
     - 1
     - 4
     - 38, not checked
     - 19, not checked
     - 42

The reset value of TIMEOUT is 64, which covers every entry of the table. The
reset RESOLVER of 0 selects the setting of the rate, the one that the table
assumes, and the reset MAP_TIMEOUT of 4 passes the map timeout check. A
carrier programmed with only MODE (modulation and code rate) and NCO_WORD
therefore passes the resolver threshold, map timeout and lock timer checks,
and its START is accepted at every modulation and rate, subject to the rate
rules of section 7. The reset DECIMATION and TIMING_STEP give Rs = Fs / 8
(41.7 Msym/s), so rule 4 accepts such a carrier alone and refuses a second
one. An accepted carrier is enabled only if its norm check passes. The
coefficient banks hold undefined values after reset (filter engine chapter,
section 11), so every bank must be written before the first START. The loop gains reset to 0, so a
carrier that is to follow a real signal also needs TIMING_GAIN and
CARRIER_GAIN.

6. Start, restart and stop
~~~~~~~~~~~~~~~~~~~~~~~~~~

A carrier is in one of three states, read from STATUS: stopped
(ENABLE = 0, STARTING = 0), STARTING (ENABLE = 0, STARTING = 1) and enabled
(ENABLE = 1). Software controls it through CONTROL.COMMAND, whose outcome is
given by the table below. START on an enabled carrier is a restart.

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Carrier state
     - Outcome
   * - NONE
     - any
     - No effect, OKAY
   * - START
     - stopped or enabled, not RESTART_BUSY
     - Rate rules of section 7 and the start checks of section 5. On a
       pass: restart R1, then STARTING. On a failure: PSLVERR, no effect
   * - START
     - STARTING or RESTART_BUSY
     - PSLVERR, no effect
   * - STOP
     - enabled, not RESTART_BUSY
     - Restart R1, the carrier is stopped
   * - STOP
     - enabled and RESTART_BUSY, or STARTING
     - PSLVERR, no effect
   * - STOP
     - stopped
     - No effect, OKAY

A restart of carrier c is one clock in which ``regs_restart[c]`` is high. In
that same clock ``regs_state[c]`` shows the new enable and the epoch
incremented by one (modulo 4), and ``regs_config[c]`` shows the new active
set. ``regs_state`` and ``regs_config`` never change in any other clock.
There are two kinds of restart.

* R1 happens for an accepted START or STOP. ``regs_config[c]`` is loaded
  from the shadow as it stood before the completing edge, with a RESOLVER of
  0 replaced by the setting of the rate and the fields formed by a START
  (section 5), and the enable is 0. ``regs_restart[c]`` is high in the clock
  that follows the completion of the CONTROL write.
* R2 enables the carrier at the end of the start sequence. The enable becomes
  1 and ``regs_config[c]`` keeps the set that R1 loaded.

A START therefore gives two restarts and two epoch increments, and a running
carrier that is restarted is first stopped and purged by R1. The start
sequence runs as follows.

1. The CONTROL write completes after the rule check. NORM_ERROR and
   NORM_TIMEOUT are cleared, STARTING is set and R1 happens in the next
   clock.
2. The norm check of c is requested. ``regs_engine_norm_valid`` pulses for
   one clock Q with ``regs_engine_norm_carrier`` = c, no earlier than the clock
   after R1. At most one check is outstanding, from its clock Q to the clock of
   its answer or to clock Q + 65,535. The next request follows no earlier than
   two clocks after that. Requests of several STARTING carriers are served one
   after the other, lowest carrier number first.
3. The engine answers with ``engine_regs_norm_valid`` high for one clock and
   ``engine_regs_norm_carrier`` = c, in any clock from Q to Q + 65,535. An
   answer for any other carrier than the outstanding one, or outside that
   window, is ignored.
4. If ``engine_regs_norm_error`` is high, STARTING is cleared, NORM_ERROR and
   the NORM_ERROR event are set and the carrier stays stopped with no further
   restart. If no answer arrives by the end of clock Q + 65,535, the outcome
   is the same and NORM_TIMEOUT is also set.
5. On a pass, let f be the first clock after the answer clock in which
   RESTART_BUSY of c reads 0. R2 happens in clock f + 1, and STARTING reads 0
   from that clock.
6. ``regs_acq_request[c]`` pulses for one clock, in the clock after R2. A
   burst carrier (ENABLE of BURST = 1 in the active set) gets no request.

While a carrier is STARTING, every START and STOP of it is refused and its
coefficient window refuses writes. Its shadow registers can be written. Such
writes do not reach ``regs_config`` until the next R1.

7. Rate rules
~~~~~~~~~~~~~

The START of carrier c is checked against the set S that contains c with its
shadow values and every other carrier that is enabled or STARTING with its
active values. With R the CIC ratio, h the halfband count, D = R x 2^h and W
the timing step, the rules are:

.. list-table:: Rate rules
   :header-rows: 1

   * - Rule
     - Condition for acceptance
   * - 1, prefilter lanes
     - For each lane (even carriers lane 0, odd carriers lane 1), the sum of
       T(R) over the carriers of S on that lane is at most 2^20
   * - 2, matched filter
     - The sum over S of T(R) x 2^(3 - h) is at most 2^23
   * - 3, decimation
     - D of carrier c is at least 3 (R = 2 with h = 0 is refused)
   * - 4, aggregate symbol rate
     - The sum over S of W x T(R) x 2^(3 - h) is at most
       L = floor(2^47 x 80 / 333.33) = 0x1EB8660D8844

T(R) is the constant table ceil(2^20 / R) for R from 2 to 64, an unsigned
20-bit value. Rule 2 is the sum of 1/D at 23 fractional bits, which is T(R)
shifted by h with no rounding. Rule 4 is the sum of W/(2D) = Rs/Fs at 47
fractional bits, compared with 80 Msym/s at Fs = 333.33 MHz. All sums are
exact integers.

Because T(R) is rounded up, every computed sum is at least the exact sum, so
no set whose exact load exceeds a limit is accepted. A set whose exact load
equals the limit of rule 1 or 2 is accepted when every R in it is a power of
two, because T(R) is then exact (for example lane 0 with c0 R = 2 h = 1, c2
R = 4 h = 1 and c4 R = 4 h = 2 is accepted). A set that reaches exactly 1 with
other ratios (three carriers with R = 3 on one lane) is refused, and so may be
a set whose exact sum lies less than 2^-20 per carrier below the limit.

The limit L of rule 4 is taken at Fs = 333.33 MHz. At the nominal clock of
1000/3 MHz this leaves 2.4 x 10^-6 of Rs/Fs (about 0.8 ksym/s) above 80
Msym/s, which covers the rounding of W and of T(R). Two carriers of 40 Msym/s
with W rounded to nearest therefore start, and a third is refused.

With TIMING_STEP at least 0x400000 (4 samples per symbol at most), a set
that breaks rule 2 always breaks rule 4 too, so rule 2 never decides a START
on its own. It is checked as stated all the same.

The check runs over the carriers in sequence and is part of the wait states
of the START write, so it is bounded at NUM_CARRIERS + 6 wait states. The
set S is taken as it stands in the first clock of the access phase. Only APB
can add a carrier to S, so S cannot grow during the check. A carrier that
leaves S during the check (a failed norm check) is still counted.

8. Events, counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every event input is a one-clock pulse per carrier. An event of carrier c sets
its bit in EVENT_STATUS of c and, where the table gives an increment, adds it
to a counter of c. Events 0 to 9 feed counters 0 to 9, event 12 feeds
counter 10, event 11 feeds counter 11, event 14 feeds counter 12, event 13
feeds counter 13 and event 15 feeds counter 14. Events 13 to 15 are those of
burst mode, whose meaning the burst mode chapter gives (section 8). The table
below gives the sources.

.. list-table:: Events and counters
   :header-rows: 1

   * - Bit
     - Event
     - Source
     - Counter increment
   * - 0
     - OVERRUN
     - ``engine_regs_overrun[c]``
     - 1
   * - 1
     - LOCK_LOSS
     - ``carrier_regs_lock_lost[c]``
     - 1
   * - 2
     - CYCLE_SLIP
     - ``resolver_regs_slip[c]``, a cycle slip as the resolver chapter
       defines it
     - 1
   * - 3
     - RESOLVER_TIMEOUT
     - ``resolver_regs_timeout[c]``
     - 1
   * - 4
     - POLARITY_SLIP
     - ``framer_regs_polarity_slip[c]``, an inversion seen at a sync position
       in LOCK with no re-resolution pending (framer chapter, section 4)
     - 1
   * - 5
     - SYNC_LOSS
     - ``framer_regs_sync_loss[c]``
     - 1
   * - 6
     - CORRECTED
     - ``rs_regs_corrected_valid`` with ``rs_regs_corrected.carrier`` = c and
       ``rs_regs_corrected.count`` not 0
     - ``rs_regs_corrected.count``
   * - 7
     - UNCORRECTABLE
     - ``rs_regs_uncorrectable[c]``
     - 1
   * - 8
     - DELIVERED
     - ``output_regs_delivered[c]``
     - 1
   * - 9
     - DROPPED
     - ``output_regs_dropped[c]``
     - 1
   * - 10
     - NORM_ERROR
     - Failed or timed-out norm check of c
     - none
   * - 11
     - ACQ_DONE
     - ``acq_regs_result_valid`` with ``acq_regs_result.carrier`` = c
     - 1
   * - 12
     - HUNT_OVERFLOW
     - ``framer_regs_hunt_overflow[c]``
     - 1
   * - 13
     - BURST_ABANDONED
     - ``carrier_regs_burst_abandoned[c]``
     - 1
   * - 14
     - BURST_CONFIRMED
     - ``carrier_regs_burst_confirmed[c]``
     - 1
   * - 15
     - SYNC_ERROR
     - ``framer_regs_sync_error[c]``
     - 1

Counters are 32 bits, saturate at 0xFFFFFFFF and are counted in every
carrier state. A restart does not clear them. A write of COUNTER_CLEAR with
bit i set clears counter i of that carrier at the completing edge.

``irq`` is high when any carrier has a bit set in both EVENT_STATUS and
EVENT_ENABLE. It is registered, so it follows a change of either register one
clock later.

The acquisition result is stored in ACQ_BIN and ACQ_FREQUENCY of carrier
``acq_regs_result.carrier`` at the end of the clock of
``acq_regs_result_valid``, and ACQ_DONE is set. A result or a corrected count
whose carrier number is NUM_CARRIERS or more is ignored. ACQ_DONE is cleared at every restart of the carrier, and the
stored words are kept.

The record of a burst detection is stored in the same way. BURST_METRIC,
BURST_FREQUENCY and BURST_TIMING of carrier ``burst_regs_status.carrier``
take the metric, frequency, offset and on_time fields of
``burst_regs_status`` at the end of the clock of ``burst_regs_status_valid``.
A record whose carrier number is NUM_CARRIERS or more is ignored. The words
are kept across restarts and are cleared only by reset.

9. Live status
~~~~~~~~~~~~~~

The fields marked live show the inputs of the unit in the first clock of the
access phase: ``carrier_regs_lock``, ``resolver_regs_lock``,
``resolver_regs_held``, ``resolver_regs_hypothesis``, ``framer_regs_lock``,
``carrier_regs_mer_error``, ``carrier_regs_mer_signal`` and
``carrier_regs_noise`` of the carrier, ACQ_BUSY = ``acq_regs_busy`` with
``acq_regs_carrier`` = c, and BURST_STATE = ``timing_regs_burst_state[c]``.

HYPOTHESIS shows the 7-bit hypothesis number of the resolver, map x 8 +
phase. Maps 0 to 3 are the QPSK and OQPSK maps, and an 8PSK carrier uses maps
0 to 15 (resolver chapter).

HYPOTHESIS_LOCK shows the hypothesis lock of the resolver, in which code bits
are sent on the hypothesis it holds (``resolver_regs_held``, driven by
``resolver_carrier_lock`` of the resolver). It does not wait for carrier lock,
and carrier recovery takes it with frame sync lock as decoding. RESOLVER_LOCK is
the stricter lock in which cycle slips are counted. It is entered only under
CARRIER_LOCK and is never set without HYPOTHESIS_LOCK. A carrier that decodes
below its LOCK.THRESHOLD therefore shows FRAMER_LOCK and HYPOTHESIS_LOCK set
with CARRIER_LOCK and RESOLVER_LOCK clear.

The two MER words are read in two transfers, and the accumulators can close a
window between them. To give software a matched pair, a read of MER_ERROR of
carrier c also stores ``carrier_regs_mer_signal[c]`` of the same clock as the
snapshot of c and marks it held. The next read of MER_SIGNAL of c returns the
held snapshot and releases it. A read of MER_SIGNAL of c with no snapshot
held returns the live input. Each carrier has its own snapshot, so reads of
other carriers in between do not disturb it, and a second MER_ERROR read of c
replaces the snapshot. Every restart of c (R1 or R2, section 6) releases the
snapshot of c, and a MER_ERROR read in the clock of the restart holds
nothing. Reset releases every snapshot. Software that reads MER_ERROR and then
MER_SIGNAL of one carrier with no restart in between therefore always gets a
pair from one clock, and a MER_SIGNAL read after a restart never returns a sum
of the previous run.

10. RESTART_BUSY and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

RESTART_BUSY of c is set in the clock of every restart of c (R1 or R2). The
unit forms ``units_regs_idle[c]`` as the AND of the ten idle inputs of c
(section 13), each of which comes from a flop in its own unit. With
the restart in clock P, ``units_regs_idle[c]`` is ignored in clocks P and
P + 1. RESTART_BUSY is cleared after the first clock k of P + 2 or later in
which ``units_regs_idle[c]`` is high, so it reads 0 from clock k + 1. It is
therefore high for at least three clocks. While it is high, a START of c and
a STOP of an enabled c are refused, so the 2-bit epoch of c can never wrap
while a unit still holds an item of c that carries an older epoch.

11. Coefficient windows
~~~~~~~~~~~~~~~~~~~~~~~

Carrier c has a write window at 0x8000 + c x 0x800. The bank is address bits
10:8 and the index is bits 7:2. The slots per bank are given in the table
below, and any other bank or index is unmapped.

.. list-table:: Coefficient banks
   :header-rows: 1

   * - Bank
     - Name
     - Index
   * - 0
     - HB1
     - 0 to 6
   * - 1
     - HB2
     - 0 to 6
   * - 2
     - HB3
     - 0 to 6
   * - 3
     - Compensator
     - 0 to 6
   * - 4
     - Matched filter
     - 0 to 32

The written word carries an 18-bit two's complement coefficient in bits 17:0
and bits 31:18 are ignored. The meaning of each slot is defined in the filter
engine chapter. An accepted write drives ``regs_engine_coef_valid`` high for
one clock, the clock after the completing edge, with
``regs_engine_coef_address`` = {c, bank, index} and
``regs_engine_coef_data`` = bits 17:0. A write to the window of a carrier
that is enabled or STARTING is refused. Reads of a mapped window address
return 0 with OKAY, because the coefficient RAMs have no read port on APB.

12. Collisions
~~~~~~~~~~~~~~

The table below gives the outcome wherever two requests can meet on one
register or resource in one clock.

.. list-table:: Collisions
   :header-rows: 1

   * - Requests in one clock
     - Outcome
   * - APB write of a shadow register of c and R2 of c
     - The write updates the shadow. ``regs_config[c]`` does not change at
       R2, so the value reaches the active set at the next R1
   * - APB write of a shadow register of c and R1 of c
     - Cannot occur, because R1 follows the completion of a CONTROL write
       and APB completes one transfer at a time
   * - COUNTER_CLEAR of counter i and an event of counter i
     - The counter is cleared and then counts the event, so it reads the
       increment (1, or the corrected count)
   * - EVENT_STATUS write of 1 and the event of that bit
     - The bit stays set
   * - Two events on one counter
     - Cannot occur, because each counter has exactly one source
   * - Coefficient write to c and an engine read of c's coefficients
     - Cannot occur for a running carrier, because the write is refused while
       c is enabled or STARTING
   * - Norm answer for c and a command for c
     - The command is refused while c is STARTING
   * - Acquisition result for c in the clock before a restart clock of c
     - The words are stored, and ACQ_DONE reads 0 from the restart clock
   * - Burst detection record for c and a restart of c
     - The record is stored and kept
   * - Norm answer for c and its timeout clock Q + 65,535
     - The answer is taken
   * - Read of MER_ERROR of c and a change of ``carrier_regs_mer_signal[c]``
     - The snapshot holds the value of the first clock of the access phase,
       the same clock in which MER_ERROR is read

13. Ports
~~~~~~~~~

The unit's ports other than APB are listed below. Every output is driven from
a flop.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``regs_config[c]``
     - out
     - Active parameter set of carrier c, changes only in a restart clock
   * - ``regs_state[c]``
     - out
     - {enable, epoch} of carrier c, changes only in a restart clock
   * - ``regs_restart[c]``
     - out
     - One-clock restart of carrier c (R1 or R2, section 6)
   * - ``regs_acq_request[c]``
     - out
     - One-clock acquisition request, in the clock after R2 of a continuous
       carrier
   * - ``regs_engine_coef_valid``, ``_address``, ``_data``
     - out
     - One coefficient write (section 11)
   * - ``regs_engine_norm_valid``, ``_carrier``
     - out
     - Norm check request (section 6)
   * - ``engine_regs_norm_valid``, ``_carrier``, ``_error``
     - in
     - Norm check answer
   * - Event inputs
     - in
     - One-clock pulses per carrier (section 8)
   * - ``acq_regs_result_valid``, ``acq_regs_result``
     - in
     - Acquisition result, stored per ``acq_regs_result.carrier``
   * - ``burst_regs_status_valid``, ``burst_regs_status``
     - in
     - Burst detection record, stored per ``burst_regs_status.carrier``
       (section 8)
   * - Status inputs
     - in
     - Levels shown by the live fields, ``timing_regs_burst_state[c]``
       included (section 9)
   * - ``engine_regs_idle[c]``, ``timing_regs_idle[c]``,
       ``acq_regs_idle[c]``, ``carrier_regs_idle[c]``,
       ``resolver_regs_idle[c]``, ``viterbi_regs_idle[c]``,
       ``framer_regs_idle[c]``, ``rs_regs_idle[c]``, ``output_regs_idle[c]``,
       ``burst_regs_idle[c]``
     - in
     - The unit holds no item of c with an epoch other than the current one
   * - ``irq``
     - out
     - Level interrupt (section 8)

The parameters INPUT_WIDTH and SOFT_WIDTH of the unit only feed the BUILD
register. They default to 14 and 4 and must be passed down from the top level
for other builds.

14. Reset
~~~~~~~~~

``rst_n`` resets every register of the unit to the values in the tables of
sections 3 and 4, every carrier to stopped with epoch 0, RESTART_BUSY and
STARTING to 0, any outstanding norm check to none, every MER snapshot to
released, and ``irq`` to 0.
``regs_config`` resets to the shadow reset values, with the rate 1/2 setting
in place of the RESOLVER of 0 and the fields formed at START at 0. No output
pulses while ``rst_n`` is low or in the first clock after its release.
