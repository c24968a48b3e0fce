# ============================================================================
# acq_model.py : acquisition reference model and transmitter
# ============================================================================
"""Bit-exact model of the acquisition arithmetic, and a symbol-level transmitter."""

import numpy as np

POINTS = 1024
FOLD_MARGIN = 510
ACC_MASK = (1 << 36) - 1
SHIFT_LIMIT = 63
EIGHTH_SHIFT_LOW = -4
EIGHTH_SHIFT_HIGH = 15
EIGHTH_SHIFT_BASE = 39


# ----------------------------------------------------------------------------
# Fixed-point helpers
# ----------------------------------------------------------------------------
def round_shift(value, shift):
    """Round half up, then arithmetic shift right."""
    return (value + (1 << (shift - 1))) >> shift


def bit_reverse(value, bits=10):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def sine_table():
    """Quarter-wave sine, 257 entries, scale 2^15, clamped to 32767."""
    j = np.arange(257)
    table = np.floor(32768.0 * np.sin(2.0 * np.pi * j / 1024.0) + 0.5).astype(np.int64)
    return np.minimum(table, 32767)


SINE = sine_table()


def twiddle(angle):
    """cos and sin of 2 pi angle / 1024 from the quarter-wave table."""
    angle = np.asarray(angle, dtype=np.int64)
    quadrant = angle >> 8
    index = angle & 255
    low = SINE[index]
    high = SINE[256 - index]
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [high, -low, -high], low)
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [low, high, -low], -high)
    return cosine, sine


# ----------------------------------------------------------------------------
# Nonlinearity with per-frame block exponent
# ----------------------------------------------------------------------------
def block_shift(rails):
    """Left shift that brings the mean ones' complement rail magnitude to bit 12."""
    total = 0
    for rail in rails:
        rail = np.asarray(rail, dtype=np.int64)
        total += int(np.sum(np.where(rail < 0, ~rail, rail) & 0x7FFF))
    mean = total >> 12
    return max(0, 13 - mean.bit_length())


def normalize(rail, shift):
    value = np.asarray(rail, dtype=np.int64) << shift
    return np.clip(value, -32767, 32767)


def nonlinear(re, im, power4):
    y_re = round_shift(re * re - im * im, 14)
    y_im = round_shift(re * im, 13)
    if not power4:
        return round_shift(y_re, 1), round_shift(y_im, 1)
    z_re = round_shift(y_re * y_re - y_im * y_im, 18)
    z_im = round_shift(y_re * y_im, 17)
    return z_re, z_im


def fourth_moment(re, im):
    """Sum of floor(|s|^2 / 2^15)^2 over the on-time symbols, before the block shift."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    level = (re * re + im * im) >> 15
    return int(np.sum(level * level))


def eighth_shift(moment, shift):
    """Shift of the fourth powers that brings their mean magnitude to bit 12."""
    value = EIGHTH_SHIFT_BASE - 4 * shift - moment.bit_length()
    return min(max(value, EIGHTH_SHIFT_LOW), EIGHTH_SHIFT_HIGH)


def eighth(z_re, z_im, shift8):
    """Eighth power as the square of the shifted and saturated fourth power."""
    def scale(rail):
        rail = np.asarray(rail, dtype=np.int64)
        value = rail << shift8 if shift8 >= 0 else round_shift(rail, -shift8)
        return np.clip(value, -32767, 32767)
    w_re, w_im = scale(z_re), scale(z_im)
    return round_shift(w_re * w_re - w_im * w_im, 15), round_shift(w_re * w_im, 14)


# ----------------------------------------------------------------------------
# Radix-2^2 decimation-in-frequency FFT, scaled by 1/2 per butterfly
# ----------------------------------------------------------------------------
def butterfly(a_re, a_im, b_re, b_im):
    return ((a_re + b_re + 1) >> 1, (a_im + b_im + 1) >> 1,
            (a_re - b_re + 1) >> 1, (a_im - b_im + 1) >> 1)


def fft(x_re, x_im):
    """Returns the outputs in stream order; position p holds bin bit_reverse(p)."""
    re = np.array(x_re, dtype=np.int64)
    im = np.array(x_im, dtype=np.int64)
    for stage in range(5):
        size = POINTS >> (2 * stage)
        half = size // 2
        quarter = size // 4
        re = re.reshape(-1, size)
        im = im.reshape(-1, size)
        s_re, s_im, d_re, d_im = butterfly(re[:, :half], im[:, :half], re[:, half:], im[:, half:])
        re = np.concatenate([s_re, d_re], axis=1)
        im = np.concatenate([s_im, d_im], axis=1)
        out_re = np.empty_like(re)
        out_im = np.empty_like(im)
        for k1 in range(2):
            base = k1 * half
            a_re = re[:, base:base + quarter]
            a_im = im[:, base:base + quarter]
            b_re = re[:, base + quarter:base + half]
            b_im = im[:, base + quarter:base + half]
            if k1:
                b_re, b_im = b_im, -b_re
            s_re, s_im, d_re, d_im = butterfly(a_re, a_im, b_re, b_im)
            out_re[:, base:base + quarter] = s_re
            out_im[:, base:base + quarter] = s_im
            out_re[:, base + quarter:base + half] = d_re
            out_im[:, base + quarter:base + half] = d_im
        re, im = out_re, out_im
        if stage < 4:
            position = np.arange(size)
            n3 = position % quarter
            m = (position // half) + 2 * ((position // quarter) & 1)
            angle = (n3 * m) << (2 * stage)
            cosine, sine = twiddle(angle)
            t_re = round_shift(re * cosine + im * sine, 15)
            t_im = round_shift(im * cosine - re * sine, 15)
            re, im = t_re, t_im
        re = re.reshape(-1)
        im = im.reshape(-1)
    return re, im


# ----------------------------------------------------------------------------
# Acquisition job
# ----------------------------------------------------------------------------
def form_symbols(items):
    """items: int array (n, 4) of mid_i, mid_q, on_i, on_q.

    Symbol n pairs the on-time interpolant of item n with the mid interpolant of
    item n + 1, half a symbol later. OQPSK uses the same unstaggered interpolants.
    """
    prev = items[:-1]
    cur = items[1:]
    return (prev[:, 2], prev[:, 3]), (cur[:, 0], cur[:, 1])


def job(items, modulation, frames, settle):
    """items: the carrier's items from the start of the job. Returns a result dictionary."""
    power4 = modulation != "bpsk"
    power8 = modulation == "8psk"
    used = np.asarray(items[settle:settle + frames * POINTS + 1], dtype=np.int64)
    if len(used) < frames * POINTS + 1:
        raise ValueError("not enough items for the job")
    s, m = form_symbols(used)
    accumulator = np.zeros(POINTS, dtype=np.int64)
    correlation = 0
    exponent = 0
    correlation_exponent = 0

    def align(frame_exponent, job_exponent):
        if frame_exponent >= job_exponent:
            return min(frame_exponent - job_exponent, SHIFT_LIMIT), 0, job_exponent
        return 0, min(job_exponent - frame_exponent, SHIFT_LIMIT), frame_exponent

    for frame in range(frames):
        window = slice(frame * POINTS, (frame + 1) * POINTS)
        rails = [s[0][window], s[1][window], m[0][window], m[1][window]]
        shift = block_shift(rails)
        s_re, s_im, m_re, m_im = (normalize(rail, shift) for rail in rails)
        zs_re, zs_im = nonlinear(s_re, s_im, power4)
        zm_re, zm_im = nonlinear(m_re, m_im, power4)
        frame_correlation = int(np.sum(zm_im * zs_re - zm_re * zs_im))
        correlation_frame_exponent = (8 if power4 else 4) * shift
        if power8:
            shift8 = eighth_shift(fourth_moment(rails[0], rails[1]), shift)
            zs_re, zs_im = eighth(zs_re, zs_im, shift8)
            frame_exponent = 16 * shift + 4 * (shift8 - EIGHTH_SHIFT_LOW)
        else:
            frame_exponent = correlation_frame_exponent
        x_re, x_im = fft(zs_re, zs_im)
        power = (x_re * x_re + x_im * x_im) >> 2
        if frame == 0:
            exponent = frame_exponent
            correlation_exponent = correlation_frame_exponent
            accumulator = power.copy()
            correlation = frame_correlation
        else:
            shift_new, shift_old, exponent = align(frame_exponent, exponent)
            accumulator = (accumulator >> shift_old) + (power >> shift_new)
            shift_new, shift_old, correlation_exponent = align(correlation_frame_exponent,
                                                               correlation_exponent)
            correlation = (correlation >> shift_old) + (frame_correlation >> shift_new)
    assert np.all(accumulator <= ACC_MASK)
    position = 0
    best = -1
    for p in range(POINTS):
        if accumulator[p] > best:
            best = int(accumulator[p])
            position = p
    unsigned_bin = bit_reverse(position)
    peak = unsigned_bin - POINTS if unsigned_bin >= POINTS // 2 else unsigned_bin
    corrected = peak
    if abs(peak) >= FOLD_MARGIN:
        if correlation > 0 and peak < 0:
            corrected = peak + POINTS
        elif correlation < 0 and peak > 0:
            corrected = peak - POINTS
    frequency = (corrected << (19 if power8 else 20 if power4 else 21)) & 0xFFFFFFFF
    return {"peak": peak, "bin": corrected, "frequency": frequency, "correlation": correlation,
            "accumulator": accumulator}


def bins_per_offset(modulation):
    """Bins per unit of normalized offset (delta f / Rs)."""
    return {"bpsk": 2048.0, "8psk": 8192.0}.get(modulation, 4096.0)


# ----------------------------------------------------------------------------
# Transmitter: on-time and mid interpolants after the matched filter
# ----------------------------------------------------------------------------
def rrc(rolloff, sps, span):
    t = (np.arange(-span * sps, span * sps + 1)) / sps
    h = np.zeros_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            h[i] = 1.0 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(x) - 1 / (4 * rolloff)) < 1e-9:
            h[i] = (rolloff / np.sqrt(2)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                             + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            h[i] = (np.sin(np.pi * x * (1 - rolloff)) + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) \
                / (np.pi * x * (1 - (4 * rolloff * x) ** 2))
    return h / np.sqrt(np.sum(h * h))


def transmit(modulation, count, offset, ebn0_db, seed, amplitude=7000.0, rolloff=0.35, sps=8, span=8):
    """Returns int array (count, 4): mid_i, mid_q, on_i, on_q per item.

    offset is delta f / Rs. The mid interpolant lies half a symbol before the on-time one.
    """
    rng = np.random.default_rng(seed)
    total = count + 4 * span
    bits_per_symbol = {"bpsk": 1, "8psk": 3}.get(modulation, 2)
    if modulation == "bpsk":
        symbols = (1 - 2 * rng.integers(0, 2, total)).astype(complex)
    elif modulation == "8psk":
        symbols = np.exp(1j * (2 * rng.integers(0, 8, total) + 1) * np.pi / 8)
    else:
        symbols = ((1 - 2 * rng.integers(0, 2, total)) + 1j * (1 - 2 * rng.integers(0, 2, total))) / np.sqrt(2)
    h = rrc(rolloff, sps, span)
    up_i = np.zeros(total * sps)
    up_q = np.zeros(total * sps)
    up_i[::sps] = symbols.real
    if modulation == "oqpsk":
        up_q[sps // 2::sps] = symbols.imag
    else:
        up_q[::sps] = symbols.imag
    tx = np.convolve(up_i, h) + 1j * np.convolve(up_q, h)
    n = np.arange(len(tx))
    tx = tx * np.exp(1j * (2 * np.pi * offset * n / sps + rng.uniform(0, 2 * np.pi)))
    esn0 = 10 ** ((ebn0_db + 10 * np.log10(bits_per_symbol)) / 10)
    noise_power = 1.0 / esn0
    tx = tx + np.sqrt(noise_power / 2) * (rng.standard_normal(len(tx)) + 1j * rng.standard_normal(len(tx)))
    rx = np.convolve(tx, h)
    centre = 2 * span * sps
    first = 2 * span
    on = centre + (first + np.arange(count)) * sps
    mid = on - sps // 2
    items = np.stack([rx[mid].real, rx[mid].imag, rx[on].real, rx[on].imag], axis=1) * amplitude
    return np.clip(np.round(items), -32768, 32767).astype(np.int64)


def tone(count, offset, amplitude=32000.0):
    """Unmodulated carrier at offset delta f / Rs, full scale: the largest spectrum line."""
    n = np.arange(count)
    on = amplitude * np.exp(2j * np.pi * offset * n)
    mid = amplitude * np.exp(2j * np.pi * offset * (n - 0.5))
    items = np.stack([mid.real, mid.imag, on.real, on.imag], axis=1)
    return np.clip(np.round(items), -32768, 32767).astype(np.int64)
