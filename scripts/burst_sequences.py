#!/usr/bin/env python3
# ============================================================================
# burst_sequences.py : burst preamble sequences and payload lengths
# ============================================================================
"""Prints the unique word and tail of a burst, their differential bits, the
reciprocal table that the registers use for the payload length, the
constants of the burst estimators, and the payload length NS for every
packet count, code rate and modulation."""

import argparse
import math

SEED = (0, 1, 1, 1, 1, 1)
UNIQUE_WORD_LENGTH = 64
TAIL_LENGTH = 32
PACKET_BITS = 1632
TERMINATION_STEPS = 6

CORDIC_STEPS = 18
ANGLE_BITS = 20

# Puncturing period per code rate: steps P and code bits L
PERIOD_STEPS = {"1/2": 1, "2/3": 2, "3/4": 3, "5/6": 5, "7/8": 7}
PERIOD_BITS = {"1/2": 2, "2/3": 3, "3/4": 4, "5/6": 6, "7/8": 8}
BITS_PER_SYMBOL = {"BPSK": 1, "QPSK": 2, "8PSK": 3}


def differential_bits():
    """b(n) for n = 0 to 94, from b(n) = b(n-1) XOR b(n-6)."""
    bits = list(SEED)
    while len(bits) < UNIQUE_WORD_LENGTH + TAIL_LENGTH - 1:
        bits.append(bits[-1] ^ bits[-6])
    return bits


def signs():
    """s(k) for k = 0 to 95, s(0) = +1 and s(k) = s(k-1) (1 - 2 b(k-1))."""
    values = [1]
    for bit in differential_bits():
        values.append(values[-1] * (1 - 2 * bit))
    return values


def reciprocal(n):
    return -(-(1 << 20) // n)


def ceil_by_table(x, n):
    """ceil(x / n) as the registers form it, with the table word of n."""
    return ((x + n - 1) * reciprocal(n)) >> 20


def payload_symbols(packets, rate, modulation):
    steps = PACKET_BITS * packets + TERMINATION_STEPS
    periods = ceil_by_table(steps, PERIOD_STEPS[rate])
    code_bits = periods * PERIOD_BITS[rate]
    return ceil_by_table(code_bits, BITS_PER_SYMBOL[modulation])


def payload_symbols_exact(packets, rate, modulation):
    steps = PACKET_BITS * packets + TERMINATION_STEPS
    periods = -(-steps // PERIOD_STEPS[rate])
    return -(-(periods * PERIOD_BITS[rate]) // BITS_PER_SYMBOL[modulation])


def cordic_angles():
    return [round(2 ** ANGLE_BITS * math.atan(2.0 ** -j) / (2 * math.pi)) for j in range(CORDIC_STEPS)]


def cordic_gain():
    gain = 1.0
    for j in range(CORDIC_STEPS):
        gain *= math.sqrt(1 + 2.0 ** (-2 * j))
    return gain


def estimator_constants():
    """Scale constants of the amplitude and noise estimates."""
    root = math.sqrt(63 * cordic_gain() / 1024)
    return {
        "GAMMA_1": round(2 ** 16 * root),
        "GAMMA_2": round(2 ** 16 * math.sqrt(2) * root),
        "PSI_1": round(2 ** 16 * math.sqrt(1 / math.pi) * root),
        "PSI_2": round(2 ** 16 * math.sqrt(2 / math.pi) * root),
        "LAMBDA": round(2 ** 32 / (63 * cordic_gain())),
    }


def as_text(values):
    return "".join("+" if v > 0 else "-" for v in values)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()

    bits = differential_bits()
    sign = signs()
    period = next(p for p in range(1, 64) if bits[p:p + 31] == bits[:31])
    assert period == 63

    print("Differential bits b(0) to b(62):")
    print("".join(str(b) for b in bits[:63]))
    print("Unique word s(0) to s(63):")
    for start in range(0, UNIQUE_WORD_LENGTH, 32):
        print(f"  {start:2d}  {as_text(sign[start:start + 32])}")
    print("Tail s(64) to s(95), tail symbols 0 to 31:")
    print(f"  64  {as_text(sign[64:96])}")

    print("Reciprocal table ceil(2^20 / n):")
    for n in (1, 2, 3, 5, 7):
        print(f"  {n}  0x{reciprocal(n):06X}")

    print("Arctangent angles alpha(j), units of 2^-20 cycle:")
    print("  " + " ".join(str(a) for a in cordic_angles()))
    print(f"Arctangent gain K: {cordic_gain():.9f}")
    print("Estimator constants:")
    for name, value in estimator_constants().items():
        print(f"  {name:8s} {value}")

    print("Payload symbols NS:")
    print("  N   " + "  ".join(f"{m:>5s} {r:<3s}" for m in BITS_PER_SYMBOL for r in PERIOD_STEPS))
    for packets in range(1, 17):
        row = []
        for modulation in BITS_PER_SYMBOL:
            for rate in PERIOD_STEPS:
                ns = payload_symbols(packets, rate, modulation)
                assert ns == payload_symbols_exact(packets, rate, modulation)
                row.append(f"{ns:9d}")
        print(f"  {packets:2d}  " + "  ".join(row))


if __name__ == "__main__":
    main()
