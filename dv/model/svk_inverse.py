# ============================================================================
# svk_inverse.py : independent framing inverse and transmitter self-check
# ============================================================================

import sys

import numpy as np

import svk_framing as fr


# ----------------------------------------------------------------------------
# Viterbi decoder
# ----------------------------------------------------------------------------
def _trellis():
    """Next state and branch outputs; state holds the last six inputs, newest in bit 5."""
    states = np.arange(64)
    outputs = np.zeros((64, 2, 2), dtype=np.int8)
    next_state = np.zeros((64, 2), dtype=np.int64)
    for state in states:
        for bit in (0, 1):
            register = (bit << 6) | state
            outputs[state, bit, 0] = bin(register & fr.GENERATOR_X).count("1") & 1
            outputs[state, bit, 1] = bin(register & fr.GENERATOR_Y).count("1") & 1
            next_state[state, bit] = register >> 1
    return next_state, outputs


def viterbi_decode(x_soft, y_soft):
    """Soft correlation metrics, +1 means bit 0, 0 is an erasure. Full traceback."""
    next_state, outputs = _trellis()
    levels = 1.0 - 2.0 * outputs
    steps = x_soft.size
    # predecessor table: each state has two predecessors
    pred = np.zeros((64, 2), dtype=np.int64)
    pred_bit = np.zeros(64, dtype=np.int64)
    fill = np.zeros(64, dtype=np.int64)
    for state in range(64):
        for bit in (0, 1):
            target = next_state[state, bit]
            pred[target, fill[target]] = state
            pred_bit[target] = bit
            fill[target] += 1
    metric = np.full(64, -1e18)
    metric[0] = 0.0
    decisions = np.zeros((steps, 64), dtype=np.uint8)
    for step in range(steps):
        branch = levels[:, :, 0] * x_soft[step] + levels[:, :, 1] * y_soft[step]
        candidate = np.stack([
            metric[pred[:, 0]] + branch[pred[:, 0], pred_bit],
            metric[pred[:, 1]] + branch[pred[:, 1], pred_bit],
        ])
        choice = np.argmax(candidate, axis=0)
        decisions[step] = choice
        metric = candidate[choice, np.arange(64)]
        metric -= metric.max()
    bits = np.zeros(steps, dtype=np.uint8)
    state = int(np.argmax(metric))
    for step in range(steps - 1, -1, -1):
        bits[step] = pred_bit[state]
        state = pred[state, decisions[step, state]]
    return bits


# ----------------------------------------------------------------------------
# Byte-level inverse
# ----------------------------------------------------------------------------
def descramble(stream):
    """Bit-serial descrambler written separately from the transmitter's."""
    out = stream.copy()
    register = 0
    for position in range(stream.size):
        group_offset = position % (fr.CODEWORD_BYTES * fr.GROUP_PACKETS)
        if group_offset == 0:
            # r1 is bit 0, r15 is bit 14
            register = sum(bit << index for index, bit in enumerate(fr.SCRAMBLER_LOAD))
            continue
        mask = 0
        for _ in range(8):
            bit = ((register >> 13) ^ (register >> 14)) & 1
            register = ((register << 1) | bit) & 0x7FFF
            mask = (mask << 1) | bit
        if position % fr.CODEWORD_BYTES:
            out[position] ^= mask
    return out


def deinterleave_fifo(stream):
    """Branch FIFOs, branch j of depth 17 (11 - j), zero filled."""
    branches = fr.INTERLEAVER_BRANCHES
    fifos = [[0] * (fr.INTERLEAVER_CELL * (branches - 1 - j)) for j in range(branches)]
    out = np.zeros_like(stream)
    for position, value in enumerate(stream):
        fifo = fifos[position % branches]
        if fifo:
            fifo.append(int(value))
            out[position] = fifo.pop(0)
        else:
            out[position] = value
    return out


def recover_packets(code_bits_soft, rate, codeword_count):
    """Soft serial code bits (+ for bit 0) to packets and RS flags."""
    x, y, _, _ = fr.depuncture(code_bits_soft, rate)
    info = viterbi_decode(x, y)
    stream = fr.bits_to_bytes(info[:codeword_count * fr.CODEWORD_BYTES * 8])
    clear = descramble(stream)
    words = deinterleave_fifo(clear)
    lag = fr.INTERLEAVER_TOTAL_DELAY // fr.CODEWORD_BYTES
    usable = codeword_count - lag
    aligned = words[lag * fr.CODEWORD_BYTES:].reshape(usable, fr.CODEWORD_BYTES)
    packets, ok = fr.rs_decode(aligned)
    packets[:, 0] = np.where(packets[:, 0] == fr.SYNC_BYTE_INVERTED, fr.SYNC_BYTE, packets[:, 0])
    return packets, ok


# ----------------------------------------------------------------------------
# Self-check
# ----------------------------------------------------------------------------
def self_check(modulation, rate, packet_count, seed, bit_errors=0, identical=False):
    rng = np.random.default_rng(seed)
    packets = fr.make_packets(packet_count, rng, identical)
    tx = fr.Transmission(packets, rate, modulation)
    soft = 1.0 - 2.0 * tx.code_bits.astype(float)
    if bit_errors:
        # spread single errors far apart so that the Viterbi decoder corrects them
        positions = np.linspace(500, soft.size - 500, bit_errors).astype(int)
        soft[positions] = -soft[positions]
    recovered, ok = recover_packets(soft, rate, packet_count)
    usable = recovered.shape[0]
    errors = []
    if not ok.all():
        errors.append(f"{(~ok).sum()} uncorrectable packets")
    mismatch = np.nonzero((recovered != packets[:usable]).any(axis=1))[0]
    if mismatch.size:
        errors.append(f"{mismatch.size} packets differ, first {mismatch[0]}")
    return usable, errors


def main():
    cases = [
        ("QPSK", "1/2", 24, 1, 0),
        ("QPSK", "2/3", 24, 2, 20),
        ("BPSK", "3/4", 24, 3, 10),
        ("OQPSK", "5/6", 24, 4, 0),
        ("QPSK", "7/8", 24, 5, 0),
    ]
    failed = False
    for modulation, rate, count, seed, bit_errors in cases:
        usable, errors = self_check(modulation, rate, count, seed, bit_errors)
        status = "ok" if not errors else "; ".join(errors)
        print(f"framing {modulation:5s} rate {rate} packets {usable:3d} channel errors {bit_errors:3d}: {status}")
        failed |= bool(errors)

    # the RS decoder must also catch a wrong parity convention
    rng = np.random.default_rng(9)
    marked = fr.mark_groups(fr.make_packets(8, rng))
    words = fr.rs_encode(marked)
    words[3, [5, 60, 100]] ^= 0x5A
    decoded, ok = fr.rs_decode(words)
    if not ok[3] or not (decoded[3] == marked[3]).all():
        print("framing RS: three byte errors not corrected")
        failed = True

    # the scrambler must change every non-sync byte position statistics
    probe = fr.scramble(np.zeros(fr.CODEWORD_BYTES * fr.GROUP_PACKETS, dtype=np.uint8))
    if probe[1] != 0x03 or probe[0] != 0:
        print(f"framing scrambler: first bytes {probe[0]:02x} {probe[1]:02x}, expected 00 03")
        failed = True

    if failed:
        print("TEST FAILED framing self-check")
        sys.exit(1)
    print("TEST PASSED framing self-check")


if __name__ == "__main__":
    main()
