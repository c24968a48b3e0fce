# =============================================================================
# engine_model.py : fixed-point reference model of the filter engine
# =============================================================================
"""Bit-exact model of svk_filter_engine written from doc/interface/engine.rst.

A carrier's output depends only on its own accepted input samples, its
coefficient banks, its halfband count and its output gain.
"""

SAMPLE_WIDTH = 18
MF_WIDTH = 16
COEF_FRACTION = 17
GAIN_SHIFT = 18
PREFILTER_SLOTS = 7
MATCHED_SLOTS = 33

HALFBAND_LIMIT = 1 << 18
COMPENSATOR_LIMIT = 1 << 19
MATCHED_LIMIT = 1 << 19


# clipped results per output width, for coverage
SATURATIONS = {SAMPLE_WIDTH: 0, MF_WIDTH: 0}


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    if value > top or value < -top - 1:
        SATURATIONS[width] += 1
    return max(-top - 1, min(top, value))


def round_stage(acc):
    """Stage output: round half up at bit 17, saturate to 18 bits."""
    return saturate((acc + (1 << (COEF_FRACTION - 1))) >> COEF_FRACTION, SAMPLE_WIDTH)


def round_gain(product):
    """Output gain: product of the sample, the mantissa and 2^exponent,
    rounded half up at bit 18 and saturated to 16 bits."""
    return saturate((product + (1 << (GAIN_SHIFT - 1))) >> GAIN_SHIFT, MF_WIDTH)


def halfband(window, coef):
    """window: 27 samples, oldest first; coef: 7 slots, outer tap first."""
    acc = window[13] << (COEF_FRACTION - 1)
    for slot in range(PREFILTER_SLOTS):
        acc += coef[slot] * (window[2 * slot] + window[26 - 2 * slot])
    return round_stage(acc)


def compensator(window, coef):
    """window: 13 samples, oldest first; slot 6 is the centre tap."""
    acc = coef[6] * window[6]
    for slot in range(6):
        acc += coef[slot] * (window[slot] + window[12 - slot])
    return round_stage(acc)


def matched(window, coef):
    """window: 65 samples, oldest first; slot 32 is the centre tap."""
    acc = coef[32] * window[32]
    for slot in range(32):
        acc += coef[slot] * (window[slot] + window[64 - slot])
    return round_stage(acc)


class Rail:
    """One rail (I or Q) of one carrier, from a zero state."""

    def __init__(self, halfbands, coefs, gain):
        self.halfbands = halfbands
        self.coefs = coefs
        self.gain = gain
        self.hb_window = [[0] * 25 for _ in range(3)]
        self.hb_pending = [None] * 3
        self.comp_window = [0] * 12
        self.mf_window = [0] * 64

    def push(self, sample):
        """Returns the output sample produced by this input, or None."""
        value = sample
        for stage in range(self.halfbands):
            if self.hb_pending[stage] is None:
                self.hb_pending[stage] = value
                return None
            window = self.hb_window[stage] + [self.hb_pending[stage], value]
            self.hb_pending[stage] = None
            self.hb_window[stage] = window[2:]
            value = halfband(window, self.coefs['hb'][stage])
        window = self.comp_window + [value]
        self.comp_window = window[1:]
        value = compensator(window, self.coefs['comp'])
        window = self.mf_window + [value]
        self.mf_window = window[1:]
        value = matched(window, self.coefs['mf'])
        return round_gain(value * self.gain)


def run_carrier(samples, halfbands, coefs, gain):
    """samples: list of (i, q). Returns the list of (i, q) outputs."""
    rail_i = Rail(halfbands, coefs, gain)
    rail_q = Rail(halfbands, coefs, gain)
    outputs = []
    for sample_i, sample_q in samples:
        out_i = rail_i.push(sample_i)
        out_q = rail_q.push(sample_q)
        if out_i is not None:
            outputs.append((out_i, out_q))
    return outputs


def norm_error(halfbands, coefs):
    """Norm check of the banks the engine measures for this halfband count."""
    error = False
    for stage in range(halfbands):
        norm = 2 * sum(abs(c) for c in coefs['hb'][stage]) + (1 << (COEF_FRACTION - 1))
        error |= norm >= HALFBAND_LIMIT
    comp = coefs['comp']
    norm = 2 * sum(abs(c) for c in comp[:6]) + abs(comp[6])
    error |= norm >= COMPENSATOR_LIMIT
    mf = coefs['mf']
    norm = 2 * sum(abs(c) for c in mf[:32]) + abs(mf[32])
    error |= norm >= MATCHED_LIMIT
    return error
