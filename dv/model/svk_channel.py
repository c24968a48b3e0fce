# ============================================================================
# svk_channel.py : pulse shaping, channel impairments and ADC quantization
# ============================================================================

import functools

import numpy as np

FS = 1e9 / 3.0
PULSE_SPAN = 12
CHUNK = 1 << 17

# pulse table points per symbol period; linear interpolation between them is
# within 1e-7 of the pulse, far below one LSB of any carrier at 12 bits
TABLE_POINTS = 4096


def rrc_pulse(u, rolloff):
    """Root-raised-cosine pulse at u symbol periods, unit energy per symbol."""
    x = np.asarray(u, dtype=float)
    a = rolloff
    centre = np.abs(x) < 1e-9
    edge = np.abs(np.abs(x) - 1.0 / (4.0 * a)) < 1e-9
    with np.errstate(divide="ignore", invalid="ignore"):
        out = ((np.sin(np.pi * x * (1 - a)) + 4 * a * x * np.cos(np.pi * x * (1 + a)))
               / (np.pi * x * (1 - (4 * a * x) ** 2)))
    out = np.where(centre, 1 - a + 4 * a / np.pi, out)
    edge_value = (a / np.sqrt(2)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
    return np.where(edge, edge_value, out)


@functools.lru_cache(maxsize=None)
def pulse_table(rolloff):
    """Pulse at TABLE_POINTS points per symbol from -(span + 1) to span + 1,
    and the difference to the next point."""
    points = np.arange(2 * (PULSE_SPAN + 1) * TABLE_POINTS + 2) / TABLE_POINTS - PULSE_SPAN - 1
    values = rrc_pulse(points, rolloff)
    return values[:-1], np.diff(values)


def shape(levels, sample_count, symbol_rate, rolloff, timing_offset, delay_symbols=0.0):
    """Waveform sum_k levels[k] p(t Rs - k - offset) at t = n / Fs, real or
    complex as the levels are."""
    values, slopes = pulse_table(rolloff)
    out = np.zeros(sample_count, dtype=levels.dtype)
    step = symbol_rate / FS
    for first in range(0, sample_count, CHUNK):
        n = np.arange(first, min(first + CHUNK, sample_count))
        u = n * step - timing_offset - delay_symbols
        base = np.floor(u)
        position = (u - base) * TABLE_POINTS
        index = np.floor(position)
        weight = position - index
        index = index.astype(np.int64)
        base = base.astype(np.int64)
        for tap in range(-PULSE_SPAN, PULSE_SPAN + 1):
            k = base + tap
            valid = (k >= 0) & (k < levels.size)
            level = np.where(valid, levels[np.clip(k, 0, levels.size - 1)], 0)
            # pulse at fraction - tap, a whole number of periods into the table
            point = index + (PULSE_SPAN + 1 - tap) * TABLE_POINTS
            out[first:first + n.size] += level * (values[point] + weight * slopes[point])
    return out


def baseband(symbols, modulation, sample_count, symbol_rate, rolloff, timing_offset):
    """Complex baseband of one carrier with unit average power."""
    if modulation == "BPSK":
        i = shape(symbols.real, sample_count, symbol_rate, rolloff, timing_offset)
        return i + 0j
    if modulation == "8PSK":
        return shape(symbols, sample_count, symbol_rate, rolloff, timing_offset)
    scale = 1 / np.sqrt(2)
    if modulation == "QPSK":
        return shape(symbols * scale, sample_count, symbol_rate, rolloff, timing_offset)
    i = shape(symbols.real * scale, sample_count, symbol_rate, rolloff, timing_offset)
    q = shape(symbols.imag * scale, sample_count, symbol_rate, rolloff, timing_offset, 0.5)
    return i + 1j * q


def phase_noise(sample_count, linewidth_hz, rng):
    """Wiener phase noise of the given linewidth, zero at the first sample."""
    if linewidth_hz <= 0:
        return np.zeros(sample_count)
    steps = rng.normal(0.0, np.sqrt(2 * np.pi * linewidth_hz / FS), sample_count)
    steps[0] = 0.0
    return np.cumsum(steps)


def place(signal, frequency_hz, phase_rad, extra_phase):
    n = np.arange(signal.size)
    return signal * np.exp(1j * (2 * np.pi * frequency_hz / FS * n + phase_rad + extra_phase))


def awgn(sample_count, density, rng):
    """Complex white noise of one-sided density N0 over the full band Fs."""
    sigma = np.sqrt(density * FS / 2)
    return rng.normal(0, sigma, sample_count) + 1j * rng.normal(0, sigma, sample_count)


def quantize(stream, width, rms_fraction, fixed=False):
    """Scales the stream to rms_fraction of full scale and rounds to width bits.
    A fixed stream is already in units of full scale and keeps its level."""
    full = 2 ** (width - 1) - 1
    rms = np.sqrt(np.mean(np.abs(stream) ** 2))
    scale = full if fixed else rms_fraction * full / rms
    i = np.clip(np.round(stream.real * scale), -full, full).astype(np.int64)
    q = np.clip(np.round(stream.imag * scale), -full, full).astype(np.int64)
    clipped = np.mean((np.abs(stream.real * scale) > full) | (np.abs(stream.imag * scale) > full))
    return i, q, scale, clipped
