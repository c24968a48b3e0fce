# ============================================================================
# svk_filters.py : halfband, droop compensator and matched filter design
# ============================================================================

import numpy as np
from scipy import signal

import svk_channel as ch

HALFBAND_TAPS = 27
COMPENSATOR_TAPS = 13
MATCHED_TAPS_MAX = 65
CIC_STAGES = 5

HALFBAND_SLOTS = 7
COMPENSATOR_SLOTS = 7
MATCHED_SLOTS = 33
BANK_COMPENSATOR = 3
BANK_MATCHED = 4

# coefficients are 18-bit two's complement with 17 fraction bits
COEF_WIDTH = 18
COEF_FRACTION = 17

# compensator taps are scaled into [-1, 1) and the output gain restores the level
COMPENSATOR_SCALE = 0.5


def halfband(passband=0.125, taps=HALFBAND_TAPS):
    """Equiripple halfband, passband edge as a fraction of its input rate.

    A type II prototype G of (taps + 1) / 2 taps gives H(z) = (z^-c + G(z^2)) / 2,
    so every even tap off the centre is exactly zero and the centre is 1/2.
    """
    prototype = signal.remez((taps + 1) // 2, [0, 2 * passband], [1], fs=1.0)
    h = np.zeros(taps)
    h[0::2] = prototype / 2
    h[taps // 2] = 0.5
    return h


def cic_response(frequency, ratio, stages=CIC_STAGES):
    """Normalized CIC gain at frequency in units of the CIC input rate."""
    f = np.asarray(frequency, dtype=float)
    numerator = np.sin(np.pi * f * ratio)
    denominator = ratio * np.sin(np.pi * f)
    out = np.ones_like(f)
    nonzero = np.abs(denominator) > 1e-15
    out[nonzero] = numerator[nonzero] / denominator[nonzero]
    return out ** stages


def halfband_response(h, frequency):
    w = 2 * np.pi * np.asarray(frequency)
    n = np.arange(h.size) - h.size // 2
    return np.real(np.exp(-1j * np.outer(w, n)) @ h)


def compensator(ratio, halfbands, passband, halfband_filters=(), taps=COMPENSATOR_TAPS):
    """Least-squares symmetric FIR inverting the CIC and halfband droop.

    passband is the signal edge in units of the compensator rate Fs / D.
    """
    decimation = ratio * 2 ** halfbands
    grid = np.linspace(0, passband, 256)
    droop = np.abs(cic_response(grid / decimation, ratio))
    for stage, h in enumerate(halfband_filters[:halfbands]):
        droop *= np.abs(halfband_response(h, grid * 2 ** stage / 2 ** halfbands))
    target = 1.0 / droop
    centre = taps // 2
    basis = np.cos(2 * np.pi * np.outer(grid, np.arange(centre + 1)))
    basis[:, 1:] *= 2
    # keep the response near unity just outside the band as well, to avoid a peak
    stop = np.linspace(passband, 0.5, 128)
    stop_basis = np.cos(2 * np.pi * np.outer(stop, np.arange(centre + 1)))
    stop_basis[:, 1:] *= 2
    matrix = np.vstack([basis, 0.05 * stop_basis])
    wanted = np.concatenate([target, 0.05 * np.minimum(1.0 / np.abs(cic_response(stop / decimation, ratio)), 1.0)])
    half, *_ = np.linalg.lstsq(matrix, wanted, rcond=None)
    return COMPENSATOR_SCALE * np.concatenate([half[:0:-1], half])


def matched(samples_per_symbol, rolloff, taps=MATCHED_TAPS_MAX):
    """Root-raised-cosine taps at the matched-filter rate, unit DC gain."""
    n = np.arange(taps) - taps // 2
    h = ch.rrc_pulse(n / samples_per_symbol, rolloff) * np.kaiser(taps, 4.0)
    return h / h.sum()
