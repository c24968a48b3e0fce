# ============================================================================
# svk_inverse.py : independent framing inverse and transmitter self-check
# ============================================================================

import sys

import numpy as np

import svk_framing as fr
import svk_receiver as rx
import svk_symmetry as sym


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


# ----------------------------------------------------------------------------
# 8PSK self-check
# ----------------------------------------------------------------------------
def psk8_map_check():
    """Gray map, the half planes of c0 and c1, and the demap of every point."""
    errors = []
    labels = fr.PSK8_LABELS
    for k in range(8):
        if bin(labels[k] ^ labels[(k + 1) % 8]).count("1") != 1:
            errors.append(f"points {k} and {(k + 1) % 8} differ in more than one bit")
        point = fr.PSK8_POINTS[k]
        c0, c1, c2 = (labels[k] >> 2) & 1, (labels[k] >> 1) & 1, labels[k] & 1
        if c0 != (point.imag < 0) or c1 != (point.real < 0) or c2 != (abs(point.imag) > abs(point.real)):
            errors.append(f"point {k} label {labels[k]:03b} in the wrong half plane")
        soft = rx.psk8_triple(point.real, point.imag)
        if tuple(int(value < 0) for value in soft) != (c0, c1, c2):
            errors.append(f"point {k}: soft triple signs {soft} against label {labels[k]:03b}")
    rng = np.random.default_rng(31)
    bits = rng.integers(0, 2, 3000, dtype=np.uint8)
    symbols = fr.map_symbols(bits, "8PSK")
    demapped = [int(value < 0) for symbol in symbols for value in rx.psk8_triple(symbol.real, symbol.imag)]
    if not np.array_equal(np.array(demapped, dtype=np.uint8), bits):
        errors.append("hard demap of the transmitter's symbols differs from its code bits")
    return errors


def psk8_decode_check(rate, symmetries, seed, esn0_db=None, packet_count=16):
    """Packets through the 8PSK map, a symmetry and the max-log soft values,
    recovered under the symmetry that undoes it."""
    rng = np.random.default_rng(seed)
    packets = fr.make_packets(packet_count, rng)
    tx = fr.Transmission(packets, rate, "8PSK")
    errors = []
    for symmetry in symmetries:
        received = sym.apply_symmetry(tx.symbols, symmetry)
        if esn0_db is not None:
            sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
            received = received + sigma * (rng.normal(size=received.size)
                                           + 1j * rng.normal(size=received.size))
        soft = [rx.psk8_soft(point.real, point.imag) for point in received]
        # the last symbol may hold a part of the final codeword
        recovered, ok = recover_packets(sym.undo_stream(soft, symmetry), rate, packet_count - 1)
        usable = recovered.shape[0]
        if not ok.all() or (recovered != packets[:usable]).any():
            errors.append(f"symmetry {symmetry}: {(~ok).sum()} uncorrectable, "
                          f"{(recovered != packets[:usable]).any(axis=1).sum()} packets differ")
    return errors


def reencode_mismatches(hard, rate):
    """Hard code bits against the re-encoding of their own Viterbi decode."""
    soft = 1.0 - 2.0 * hard
    x, y, _, _ = fr.depuncture(soft, rate)
    info = viterbi_decode(x, y)
    again = fr.puncture(*fr.conv_encode(info), rate)
    length = min(again.size, hard.size)
    # the first and last bits are settled by the start state and the open end
    return int(np.sum(again[100:length - 100] != hard[100:length - 100]))


def psk8_tie_check(rate, seed):
    """Tie groups of the linear-algebra search against decoding: under every
    hypothesis the hard bits are a codeword exactly for the group members."""
    errors = []
    rng = np.random.default_rng(seed)
    period = len(fr.PUNCTURE_ORDERS[rate])
    for phase in range(period):
        sent = int(rng.integers(0, sym.SYMMETRIES))
        info = rng.integers(0, 2, 700, dtype=np.uint8)
        code = fr.puncture(*fr.conv_encode(info), rate)
        # dropping code bits puts the first symbol at the phase
        shift = phase
        symbols = sym.apply_symmetry(fr.map_symbols(code[shift:], "8PSK"), sent)
        soft = [rx.psk8_soft(point.real, point.imag) for point in symbols]
        group = sym.tie_group(rate, phase, sent)
        for hypothesis in range(sym.SYMMETRIES):
            hard = (sym.undo_stream(soft, hypothesis) < 0).astype(np.uint8)
            # the dropped bits put depuncturing back on X1
            mismatches = reencode_mismatches(np.concatenate([code[:shift], hard]), rate)
            if (mismatches == 0) != (hypothesis in group):
                errors.append(f"phase {phase} sent {sent} hypothesis {hypothesis}: "
                              f"{mismatches} re-encoding mismatches, group {group}")
        if sent not in group:
            errors.append(f"phase {phase}: sent symmetry {sent} outside its group {group}")
    return errors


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

    # 8PSK map, soft values, every symmetry and the tie groups
    for error in psk8_map_check():
        print(f"framing 8PSK map: {error}")
        failed = True
    psk8_cases = [
        ("1/2", range(16), 41, None),
        ("2/3", (3, 14), 42, None),
        ("3/4", (6, 9), 43, None),
        ("5/6", (11, 4), 44, None),
        ("7/8", (7, 10), 45, None),
        ("1/2", (5,), 46, 9.0),
        ("3/4", (13,), 47, 12.0),
    ]
    for rate, symmetries, seed, esn0_db in psk8_cases:
        errors = psk8_decode_check(rate, symmetries, seed, esn0_db)
        noise = "no noise" if esn0_db is None else f"Es/N0 {esn0_db:g} dB"
        status = "ok" if not errors else "; ".join(errors)
        print(f"framing 8PSK  rate {rate} symmetries {' '.join(str(s) for s in symmetries)}, "
              f"{noise}: {status}")
        failed |= bool(errors)
    for index, rate in enumerate(fr.PUNCTURE_ORDERS):
        errors = psk8_tie_check(rate, 60 + index)
        groups = {phase: sym.tie_group(rate, phase) for phase in range(len(fr.PUNCTURE_ORDERS[rate]))}
        text = ", ".join(f"phase {phase} {' '.join(str(h) for h in group)}" for phase, group in groups.items())
        print(f"framing 8PSK  rate {rate} ties of symmetry 0: {text}: "
              f"{'ok' if not errors else '; '.join(errors)}")
        failed |= bool(errors)

    if failed:
        print("TEST FAILED framing self-check")
        sys.exit(1)
    print("TEST PASSED framing self-check")


if __name__ == "__main__":
    main()
