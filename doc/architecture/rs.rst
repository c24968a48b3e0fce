RS decoder
----------

The decoder is built from an input stage with on-the-fly syndromes, a
completion queue and a three-stage decoding chain (Berlekamp-Massey, Chien
and Forney, packet read-out). Each chain stage holds one codeword, and the
stages work on three different codewords at once.

1. Input stage
~~~~~~~~~~~~~~

Bytes enter through svk_input_buffer, a two-entry buffer whose
``framer_rs_ready`` is high exactly when its second entry is empty, so the
ready comes from a flop. An unheld stream passes with one clock of extra
latency and no gap. The buffer allocation is decided in the clock in which
the buffer head is taken, from per-carrier flags (codeword in progress, buffer
half, byte index and two busy bits). The head stalls only for the first byte
of a codeword whose carrier has both halves busy. The byte is registered and,
in the next clock, written to the
codeword buffer and folded into the carrier's sixteen syndromes by a Horner
step (S_i times alpha^i plus the byte, constant multipliers). The running
syndromes, 128 bits per carrier, sit in a 1R1W array that is read in the
clock in which the byte is accepted and written back in the next one. A byte
of the same carrier accepted in that next clock reads through the wrapper's
bypass. At byte 203 the final syndromes are written to a syndrome store and
the codeword enters the queue.

2. Memories
~~~~~~~~~~~

The table lists the memories of the decoder.

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Organization
     - Use
   * - Codeword buffer
     - NUM_CARRIERS x 2 x 204 bytes, ``svk_ram_1r1w``
     - Written by the input stage, read by the packet read-out
   * - Running syndromes
     - NUM_CARRIERS words of 128 bits, ``svk_ram_1r1w`` with bypass
     - Read at byte acceptance, written back in the next clock
   * - Syndrome store
     - NUM_CARRIERS x 2 words of 128 bits, ``svk_ram_1r1w``
     - Written at codeword completion, read by Berlekamp-Massey
   * - Completion queue
     - 2 x NUM_CARRIERS entries of carrier, epoch and half, flops
     - Codeword order into the chain

Both syndrome arrays are placed on register-file macros from 2,048 bits up
(eight carriers or more), where three 32 x 46 macros take less than a third
of the area of the flops. The queue has one entry per buffer half, so it
never overflows. A restart
clears the valid bits of the carrier's entries in one clock, and the head
skips entries without a valid bit.

3. Decoding chain
~~~~~~~~~~~~~~~~~

Berlekamp-Massey is the inversionless form with a nine-term locator. Each of
the 16 iterations takes two clocks, one for the discrepancy (nine
multipliers and an XOR tree) and one for the update, so no clock holds two
multipliers in series. The error evaluator is then formed by the same dot
product over eight clocks. A job takes about 42 clocks.

The Chien stage evaluates the locator and the evaluator at one position per
clock, from byte 0 to byte 203, with the terms scaled by constant powers of
alpha. The odd part of the locator gives the derivative. Its inverse is
formed as a^254 with squarings and multiplications split over two clocks,
and the error value is the evaluator times that inverse. The roots fill a
sorted list of eight corrections. The uncorrectable decision is taken when
the last position leaves the pipeline, about 210 clocks per job, which bounds
the chain throughput.

The read-out reads the 188 packet bytes at one per clock and applies the
corrections with a pointer into the sorted list. It frees the buffer half
after its last read.

4. Restart
~~~~~~~~~~

Every stage compares the carrier of its job with ``regs_restart`` and drops
the job in the restart clock. A stage also refuses to start a job of a
carrier that restarts in that clock, because the queue purge and the hand-off
happen in the same clock. A byte of the old run still waiting in the input buffer
carries the old epoch, so it is taken from the buffer and dropped, and the
carrier is not reported idle while such a byte is held.
