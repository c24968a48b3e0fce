# =============================================================================
# tuner_model.py : fixed-point reference model of svk_tuner
# =============================================================================
"""Bit-exact model of the tuner as specified in doc/interface/tuner.rst.

The CIC is evaluated as one FIR filter per decimated output, not as
integrators and combs, so the model shares no structure with the RTL."""

import math

import numpy as np

PHASE_BITS = 32
TABLE_INDEX_BITS = 6
TABLE_SCALE_BITS = 21
RADIAN_CONSTANT = 51472
NCO_LIMIT = (1 << 17) - 1
SAMPLE_MIN = -(1 << 17)
SAMPLE_MAX = (1 << 17) - 1
MIN_RATIO = 2
MAX_RATIO = 64
GAIN_OUTPUT_SHIFT = 22
LATENCY = 23


def round_half_up_ratio(numerator, denominator):
    return (2 * numerator + denominator) // (2 * denominator)


def sine_table():
    size = 1 << TABLE_INDEX_BITS
    angle = (np.arange(size) + 0.5) * (math.pi / (2 * size))
    scale = float(1 << TABLE_SCALE_BITS)
    sine = np.floor(np.sin(angle) * scale + 0.5).astype(np.int64)
    cosine = np.floor(np.cos(angle) * scale + 0.5).astype(np.int64)
    return sine, cosine


def gain_entry(ratio):
    """Shift s and mantissa G with 1 / R^5 ~ G / 2^(22 + s)."""
    power = ratio ** 5
    growth = 0
    while (1 << growth) < power:
        growth += 1
    shift = growth - 5
    mantissa = round_half_up_ratio(1 << (GAIN_OUTPUT_SHIFT + shift), power)
    return shift, mantissa


def gain_error(ratio):
    shift, mantissa = gain_entry(ratio)
    return mantissa * ratio ** 5 / 2.0 ** (GAIN_OUTPUT_SHIFT + shift) - 1.0


SINE, COSINE = sine_table()


def nco(phase):
    """sin and cos of 2 pi phase / 2^32 as 18-bit integers."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFFFFFF
    quadrant = phase >> 30
    index = (phase >> 24) & 0x3F
    offset = ((phase & 0xFFFFFF) >> 8) - (1 << 15)
    delta = (offset * RADIAN_CONSTANT + (1 << 16)) >> 17
    sine = SINE[index]
    cosine = COSINE[index]

    first_sine = (delta * (cosine >> 5) + (1 << 14)) >> 15
    first_cosine = (delta * (sine >> 5) + (1 << 14)) >> 15
    half_square = ((delta >> 3) * (delta >> 3)) >> 13
    second_sine = (half_square * (sine >> 11)) >> 11
    second_cosine = (half_square * (cosine >> 11)) >> 11

    fine_sine = sine + first_sine - second_sine
    fine_cosine = cosine - first_cosine - second_cosine
    sine_out = np.clip((fine_sine + 8) >> 4, -NCO_LIMIT, NCO_LIMIT)
    cosine_out = np.clip((fine_cosine + 8) >> 4, -NCO_LIMIT, NCO_LIMIT)

    result_sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                            [sine_out, cosine_out, -sine_out], -cosine_out)
    result_cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                              [cosine_out, -sine_out, -cosine_out], sine_out)
    return result_sine, result_cosine


def mix(sample_i, sample_q, phase, input_width):
    align = 16 - input_width
    x_i = np.asarray(sample_i, dtype=np.int64) << align
    x_q = np.asarray(sample_q, dtype=np.int64) << align
    sine, cosine = nco(phase)
    mixed_i = (x_i * cosine + x_q * sine + (1 << 15)) >> 16
    mixed_q = (x_q * cosine - x_i * sine + (1 << 15)) >> 16
    return mixed_i, mixed_q


def cic_taps(ratio):
    taps = np.ones(1, dtype=np.int64)
    boxcar = np.ones(ratio, dtype=np.int64)
    for _ in range(5):
        taps = np.convolve(taps, boxcar)
    return taps


def decimate(mixed, ratio):
    """Output m is the CIC sum ending at input sample m R + R - 1."""
    count = len(mixed) // ratio
    if count == 0:
        return np.zeros(0, dtype=np.int64)
    taps = cic_taps(ratio)
    full = np.convolve(mixed, taps)
    sums = full[ratio - 1:count * ratio:ratio]
    shift, mantissa = gain_entry(ratio)
    scaled = ((sums >> shift) * mantissa + (1 << (GAIN_OUTPUT_SHIFT - 1))) >> GAIN_OUTPUT_SHIFT
    return np.clip(scaled, SAMPLE_MIN, SAMPLE_MAX)


def channel(sample_i, sample_q, nco_word, ratio, input_width):
    """Outputs of one run whose accepted samples are given in order."""
    count = len(sample_i)
    phase = (np.arange(count, dtype=np.int64) * (nco_word & 0xFFFFFFFF)) & 0xFFFFFFFF
    mixed_i, mixed_q = mix(sample_i, sample_q, phase, input_width)
    return decimate(mixed_i, ratio), decimate(mixed_q, ratio)


def run(valid, sample_i, sample_q, events, num_carriers, input_width, cycles):
    """Expected outputs as a list of (cycle, carrier, i, q), sorted.

    valid, sample_i, sample_q are per-cycle arrays. events is a list of
    (cycle, carrier, enable, restart, nco_word, ratio) applied in that cycle.
    Carrier -1 asserts reset for `enable` cycles. The clock after reset is
    released is a stop for every carrier as well.
    """
    valid = np.asarray(valid, dtype=bool)
    sample_i = np.asarray(sample_i, dtype=np.int64)
    sample_q = np.asarray(sample_q, dtype=np.int64)
    expected = []
    in_reset = np.zeros(cycles, dtype=bool)
    in_reset[0] = True
    for cycle, event_carrier, length, _, _, _ in events:
        if event_carrier < 0:
            in_reset[cycle:cycle + length + 1] = True
    for carrier in range(num_carriers):
        enable = np.zeros(cycles, dtype=bool)
        restart = np.zeros(cycles, dtype=bool)
        config = []
        state = (False, 0, MIN_RATIO)
        last = 0
        for cycle, event_carrier, event_enable, event_restart, word, ratio in sorted(
                (e for e in events if e[1] == carrier), key=lambda e: e[0]):
            enable[last:cycle] = state[0]
            config.append((last, state))
            state = (bool(event_enable), word, ratio) if event_restart else (
                bool(event_enable), state[1], state[2])
            restart[cycle] = bool(event_restart)
            last = cycle
        enable[last:] = state[0]
        config.append((last, state))

        # runs end at the first cycle with a restart or the carrier disabled
        stop = restart | ~enable | in_reset
        accept = valid & ~stop
        stop_cycles = np.flatnonzero(stop)
        start = 0
        while start < cycles:
            later = stop_cycles[stop_cycles >= start]
            end = int(later[0]) if len(later) else cycles
            if end > start:
                word, ratio = active_config(config, start)
                taken = np.flatnonzero(accept[start:end]) + start
                out_i, out_q = channel(sample_i[taken], sample_q[taken], word, ratio, input_width)
                for m in range(len(out_i)):
                    cycle = int(taken[m * ratio + ratio - 1]) + LATENCY
                    # the output leaving in a restart or disabled clock is
                    # still presented, and the engine input drops it
                    ends_here = cycle == end and not in_reset[min(end, cycles - 1)]
                    if (cycle < end or ends_here) and cycle < cycles:
                        expected.append((cycle, carrier, int(out_i[m]), int(out_q[m])))
            start = end + 1
    expected.sort()
    return expected


def active_config(config, cycle):
    word, ratio = 0, MIN_RATIO
    for start, state in config:
        if start <= cycle:
            word, ratio = state[1], state[2]
    return word, ratio
