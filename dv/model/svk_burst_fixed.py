# ============================================================================
# svk_burst_fixed.py : bit-exact model of the burst detector and estimators
# ============================================================================

import dataclasses
import math

import numpy as np
from scipy import signal

import svk_burst_tx as btx

MODULATION_CODE = {"BPSK": 0, "QPSK": 1, "8PSK": 3}

WINDOW = 64
PRODUCTS = WINDOW - 1
PREAMBLE = 96
VALUE_SHIFT = 4
PRODUCT_SHIFT = 10
PRODUCT_BITS = 13
ANGLE_BITS = 20
ARCTAN_STEPS = 18
ARCTAN_LIMIT = 1 << 20
TABLE_BITS = 10
SEED_BITS = 6

RESET_THRESHOLD = 0x1400
RESET_AGC_REFERENCE = 0x4000

# A BPSK interpolant passes at 128 P >= THRESHOLD Sp, the same integer test
# as 256 P >= 2 THRESHOLD Sp, so BPSK carries a threshold scale of 2
THRESHOLD_SCALE = {"BPSK": 2, "QPSK": 1, "8PSK": 1}

ALPHA = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1)
GAMMA = {"BPSK": 20860, "QPSK": 29501, "8PSK": 20860}
PSI = {"BPSK": 11769, "QPSK": 16644, "8PSK": 11769}
LAMBDA = 41398913
THETA0 = {"BPSK": 0, "QPSK": 1 << 17, "8PSK": 1 << 16}
BLOCK_DISTANCE = (3, 11, 19, 27)

DELTA_LIMIT = 16384
ROOT_LIMIT = 65535
GAIN_LIMIT = (1 << 24) - 1
NOISE_LIMIT = 65535
METRIC_LIMIT = 65535


# ----------------------------------------------------------------------------
# Preamble
# ----------------------------------------------------------------------------
def preamble_signs():
    bits = [0, 1, 1, 1, 1, 1]
    while len(bits) < PREAMBLE - 1:
        bits.append(bits[-1] ^ bits[-6])
    signs = [1]
    for bit in bits:
        signs.append(signs[-1] * (1 - 2 * bit))
    return np.array(signs, dtype=np.int64)


SIGNS = preamble_signs()
LAG_SIGNS = {lag: SIGNS[lag:WINDOW] * SIGNS[:WINDOW - lag] for lag in (1, 8, 32)}


# ----------------------------------------------------------------------------
# Arithmetic
# ----------------------------------------------------------------------------
def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def shift(value, amount):
    """value x 2^amount, a floor division when amount is negative."""
    return value << amount if amount >= 0 else value >> -amount


def wrap(value):
    return ((value + (1 << 19)) % (1 << 20)) - (1 << 19)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def seed(index):
    return int(math.floor(65536 / (1 + (index + 0.5) / 64) + 0.5))


def newton(mantissa):
    x0 = seed((mantissa >> 9) & ((1 << SEED_BITS) - 1))
    e = ((1 << 32) - mantissa * x0) >> 15
    return (x0 * e) >> 16


def reciprocal(value):
    """(z, x1) with 1 / value close to x1 2^z / 2^31, value 0 to 65,535. Zero
    takes the reciprocal of 1."""
    if not 0 <= value <= 0xFFFF:
        raise ValueError(f"reciprocal of {value} out of range")
    value = max(value, 1)
    zeros = 16 - value.bit_length()
    return zeros, newton(value << zeros)


def reciprocal_wide(value):
    """(z, x1) with 1 / value close to x1 2^z / 2^47, value of up to 32 bits.
    Zero takes the reciprocal of 1."""
    if not 0 <= value < 1 << 32:
        raise ValueError(f"reciprocal of {value} out of range")
    value = max(value, 1)
    zeros = 32 - value.bit_length()
    return zeros, newton((value << zeros) >> 16)


def sine_entry(index):
    angle = 2 * math.pi * (index + 0.5) / (1 << TABLE_BITS)
    return int(math.floor(16384 * math.cos(angle) + 0.5)), int(math.floor(16384 * math.sin(angle) + 0.5))


SINE_TABLE = [sine_entry(index) for index in range(1 << TABLE_BITS)]


# ----------------------------------------------------------------------------
# Arctangent
# ----------------------------------------------------------------------------
def group_shift(vectors, even=False):
    """Largest left shift that keeps every rail in -2^20 to 2^20 - 1."""
    rails = [rail for vector in vectors for rail in vector if rail != 0]
    if not rails:
        return 0
    amount = 0
    while all(-ARCTAN_LIMIT <= rail << (amount + 1) <= ARCTAN_LIMIT - 1 for rail in rails):
        amount += 1
    if even:
        amount &= ~1
    return amount


def cordic(x, y):
    """Vectoring arctangent of a shifted vector: (angle, magnitude)."""
    if x == 0 and y == 0:
        return 0, 0
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << 19
    for j in range(ARCTAN_STEPS):
        if y >= 0:
            x, y, angle = x + (y >> j), y - (x >> j), angle + ALPHA[j]
        else:
            x, y, angle = x - (y >> j), y + (x >> j), angle - ALPHA[j]
    return signed(angle, ANGLE_BITS), x


def vector_angle(vector):
    amount = group_shift([vector])
    return cordic(vector[0] << amount, vector[1] << amount)


def isqrt(value):
    return math.isqrt(value) if value > 0 else 0


# ----------------------------------------------------------------------------
# Detector
# ----------------------------------------------------------------------------
# Each phase of a carrier is correlated over whole arrays. An armed stretch
# is scanned in chunks, each started HISTORY items back so that both windows
# and the pair values are complete at the chunk's first item.
HISTORY = 2 * WINDOW + 8
CHUNK = 1 << 14
REFERENCE_TAPS = LAG_SIGNS[1][::-1].copy()


def phase_statistics(values_i, values_q):
    """Lag-1 correlation and power of the window after each value of one phase,
    from a cleared window."""
    previous_i = np.concatenate([[0], values_i[:-1]])
    previous_q = np.concatenate([[0], values_q[:-1]])
    real = np.clip((values_i * previous_i + values_q * previous_q) >> PRODUCT_SHIFT, -4096, 4095)
    imag = np.clip((values_q * previous_i - values_i * previous_q) >> PRODUCT_SHIFT, -4096, 4095)
    count = values_i.size
    corr_i = np.convolve(real, REFERENCE_TAPS)[:count]
    corr_q = np.convolve(imag, REFERENCE_TAPS)[:count]
    total = np.concatenate([[0], np.cumsum(real * real + imag * imag)])
    low = np.maximum(np.arange(1, count + 1) - PRODUCTS, 0)
    power = total[1:] - total[low]
    return corr_i, corr_q, power


@dataclasses.dataclass
class Statistics:
    """Per-interpolant values of an armed stretch, from its first item."""

    corr_i: np.ndarray
    corr_q: np.ndarray
    power: np.ndarray
    pair_power: np.ndarray
    peak_power: np.ndarray
    passed: np.ndarray


def pass_threshold(threshold, modulation):
    """T of the test 256 P(i) >= T Sp(i) for a programmed THRESHOLD."""
    return threshold * THRESHOLD_SCALE[modulation]


def statistics(items, threshold):
    """items: int64 array of rows (on_time, count, i, q), all after one arming.
    threshold is T of pass_threshold."""
    values_i = items[:, 2] >> VALUE_SHIFT
    values_q = items[:, 3] >> VALUE_SHIFT
    count = items.shape[0]
    corr_i = np.zeros(count, dtype=np.int64)
    corr_q = np.zeros(count, dtype=np.int64)
    power = np.zeros(count, dtype=np.int64)
    for phase in (0, 1):
        index = np.nonzero(items[:, 0] == phase)[0]
        if index.size:
            corr_i[index], corr_q[index], power[index] = phase_statistics(values_i[index], values_q[index])
    pair_i = corr_i + np.concatenate([[0], corr_i[:-1]])
    pair_q = corr_q + np.concatenate([[0], corr_q[:-1]])
    peak_power = pair_i * pair_i + pair_q * pair_q
    pair_power = power + np.concatenate([[0], power[:-1]])
    passed = 256 * peak_power >= threshold * pair_power
    return Statistics(corr_i, corr_q, power, pair_power, peak_power, passed)


def first_peak(stats, low):
    """First detected interpolant at or after low, or None."""
    peak = stats.peak_power
    before = np.concatenate([[0], peak[:-1]])
    hit = stats.passed[:-1] & (peak[:-1] > before[:-1]) & (peak[:-1] >= peak[1:])
    hit[:low] = False
    found = np.nonzero(hit)[0]
    return int(found[0]) if found.size else None


def scan(items, threshold):
    """First detection of an armed stretch: (i, statistics window start), or None.
    The look-ahead item i + 1 must lie in the stretch. threshold is T of
    pass_threshold."""
    total = items.shape[0]
    low = 0
    while low + 1 < total:
        start = max(0, low - HISTORY)
        high = min(total, low + CHUNK)
        stats = statistics(items[start:high], threshold)
        found = first_peak(stats, low - start)
        if found is not None:
            return start + found
        if high == total:
            return None
        low = high - 1
    return None


# ----------------------------------------------------------------------------
# Estimators
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Estimate:
    centre: int
    on_time: int
    count: int
    shift: int
    theta: tuple
    u8: int
    u32: int
    frequency: int
    delta: int
    peak_root: int
    tau0: int
    theta63: int
    phase: int
    gain: int
    noise64: int
    noise_root: int
    noise: int
    metric: int
    energy: int
    roots: tuple


def lag_correlation(window, lag):
    """C_L of the centre window, rails as integers."""
    signs = LAG_SIGNS[lag]
    real = imag = 0
    for k in range(lag, WINDOW):
        xi, xq = window[k]
        yi, yq = window[k - lag]
        w_i = saturate((xi * yi + xq * yq) >> PRODUCT_SHIFT, PRODUCT_BITS)
        w_q = saturate((xq * yi - xi * yq) >> PRODUCT_SHIFT, PRODUCT_BITS)
        real += signs[k - lag] * w_i
        imag += signs[k - lag] * w_q
    return int(real), int(imag)


def block_sum(window, block):
    last = WINDOW - 1 - 4 * block
    real = sum(int(SIGNS[k]) * window[k][0] for k in range(last - 3, last + 1))
    imag = sum(int(SIGNS[k]) * window[k][1] for k in range(last - 3, last + 1))
    return real, imag


def estimate(window, before, middle, after, centre, count, on_time, peak_power, pair_power, modulation,
             agc_reference):
    """Estimates of one detection at centre interpolant c. window holds x_c(0)
    to x_c(63) as (i, q) pairs, before, middle and after are C(c - 1), C(c)
    and C(c + 1)."""
    # correlations and sums of the centre window
    corr8 = lag_correlation(window, 8)
    corr32 = lag_correlation(window, 32)
    blocks = [block_sum(window, m) for m in range(4)]
    energy = sum(xi * xi + xq * xq for xi, xq in window)

    # arctangents, the three lag-1 correlations as one group
    group = group_shift([before, middle, after], even=True)
    lag1 = [cordic(v[0] << group, v[1] << group) for v in (before, middle, after)]
    theta1 = lag1[1][0]
    theta8, _ = vector_angle(corr8)
    theta32, _ = vector_angle(corr32)

    # frequency
    u8 = 8 * theta1 + wrap(theta8 - 8 * theta1)
    u32 = 4 * u8 + wrap(theta32 - 4 * u8)
    frequency = (u32 << 7) % (1 << 32)

    # timing
    roots = tuple(isqrt(256 * magnitude) for _, magnitude in lag1)
    root_before, root_centre, root_after = roots
    curvature = 2 * root_centre - root_before - root_after
    slope = root_after - root_before
    if curvature <= 0:
        delta, peak_root = 0, root_centre
    else:
        zeros, x1 = reciprocal(curvature)
        delta = max(-DELTA_LIMIT, min(DELTA_LIMIT, -((slope * x1) >> (17 - zeros))))
        peak_root = min(root_centre + ((slope * slope * x1) >> (34 - zeros)), ROOT_LIMIT)
    tau0 = ((count + 2) * (1 << 16) - 2 * delta) % (1 << 24)

    # phase of unique-word symbol 63
    sum_i = sum_q = 0
    for block, distance in zip(blocks, BLOCK_DISTANCE):
        turn = ((distance * u32) >> 6) % (1 << 20)
        cos_k, sin_k = SINE_TABLE[turn >> 10]
        sum_i += (block[0] * cos_k - block[1] * sin_k + (1 << 13)) >> 14
        sum_q += (block[1] * cos_k + block[0] * sin_k + (1 << 13)) >> 14
    theta_v, _ = vector_angle((sum_i, sum_q))
    theta63 = (theta_v - THETA0[modulation] - ((delta * u32) >> 21)) % (1 << 20)
    phase = theta63 << 12

    # gain and noise
    zeros, x1 = reciprocal(peak_root)
    exponent = zeros + group // 2
    gain = max(0, min(shift(agc_reference * GAMMA[modulation] * x1, exponent - 27), GAIN_LIMIT))
    magnitude = lag1[1][1]
    noise64 = max(0, energy - ((magnitude * LAMBDA) >> (group + 16)))
    noise_root = isqrt(noise64)
    noise = min(shift(agc_reference * noise_root * PSI[modulation] * x1, exponent - 46), NOISE_LIMIT)

    # statistic of the detected interpolant
    zeros, x1 = reciprocal_wide(pair_power)
    metric = min((peak_power * x1) >> (39 - zeros), METRIC_LIMIT)

    return Estimate(centre, on_time, count, group, (theta1, theta8, theta32, theta_v), u8, u32, frequency,
                    delta, peak_root, tau0, theta63, phase, gain, noise64, noise_root, noise, metric, energy,
                    roots)


def detection_estimate(items, detected, threshold, modulation, agc_reference):
    """Estimate of a detection at item detected of an armed stretch."""
    start = max(0, detected - HISTORY)
    stats = statistics(items[start:detected + 2], pass_threshold(threshold, modulation))
    local = detected - start
    corr = list(zip(stats.corr_i.tolist(), stats.corr_q.tolist()))
    later, earlier = corr[local], corr[local - 1] if local >= 1 else (0, 0)
    if later[0] ** 2 + later[1] ** 2 >= earlier[0] ** 2 + earlier[1] ** 2:
        centre = detected
    else:
        centre = detected - 1
    index = centre - start
    before = corr[index - 1] if index >= 1 and centre >= 1 else (0, 0)
    after = corr[index + 1]

    # window of the centre phase, zero before the arming
    phase = items[centre, 0]
    history = [row for row in range(centre, max(-1, centre - 4 * WINDOW), -1) if items[row, 0] == phase][:WINDOW]
    window = [(0, 0)] * (WINDOW - len(history))
    window += [(int(items[row, 2]) >> VALUE_SHIFT, int(items[row, 3]) >> VALUE_SHIFT) for row in history[::-1]]

    return estimate(window, before, corr[index], after, centre, int(items[centre, 1]), int(items[centre, 0]),
                    int(stats.peak_power[local]), int(stats.pair_power[local]), modulation, agc_reference)


# ----------------------------------------------------------------------------
# Stream of one unit
# ----------------------------------------------------------------------------
ITEM, REARM, RESTART = 0, 1, 2


@dataclasses.dataclass
class CarrierSetup:
    modulation: str = "QPSK"
    threshold: int = RESET_THRESHOLD
    agc_reference: int = RESET_AGC_REFERENCE


@dataclasses.dataclass
class Detection:
    """One detection: the event rows of interpolants i and i + 1, the epoch,
    the estimate, and the row of a restart of the carrier that followed it
    before its next arming, if any."""

    carrier: int
    epoch: int
    detected_row: int
    lookahead_row: int
    estimate: Estimate
    restart_row: int = -1

    def handoff(self):
        e = self.estimate
        return (self.carrier, self.epoch, e.tau0, e.frequency, e.phase, e.gain, e.noise)

    def status(self):
        e = self.estimate
        return (self.carrier, e.metric, e.frequency, e.delta, e.on_time)


def run_stream(events, setups):
    """Detections of an event list. Each event row is (kind, carrier, epoch,
    on_time, count, i, q) in arrival order: an interpolant item, a rearm pulse
    or a restart (whose epoch is the new one). Every carrier starts armed in
    epoch 0."""
    events = np.asarray(events, dtype=np.int64)
    detections = []
    for carrier in sorted(set(events[:, 1].tolist())):
        rows = np.nonzero(events[:, 1] == carrier)[0]
        setup = setups[carrier]
        epoch = 0
        stretch = []

        def close(stretch, epoch):
            if len(stretch) < 2:
                return None
            items = events[stretch][:, 3:7]
            detected = scan(items, pass_threshold(setup.threshold, setup.modulation))
            if detected is None:
                return None
            found = detection_estimate(items, detected, setup.threshold, setup.modulation, setup.agc_reference)
            found.centre = stretch[found.centre]
            return Detection(carrier, epoch, stretch[detected], stretch[detected + 1], found)

        for row in rows.tolist():
            kind = events[row, 0]
            if kind == ITEM:
                if events[row, 2] == epoch:
                    stretch.append(row)
                continue
            found = close(stretch, epoch)
            if found is not None:
                detections.append(found)
                if kind == RESTART:
                    found.restart_row = row
            if kind == RESTART:
                epoch = int(events[row, 2])
            stretch = []
        found = close(stretch, epoch)
        if found is not None:
            detections.append(found)
    detections.sort(key=lambda d: d.lookahead_row)
    return detections


# ----------------------------------------------------------------------------
# Waiting-state interpolants
# ----------------------------------------------------------------------------
# Interpolant j lies on matched-filter sample j sps / 2 of a fixed open-loop
# grid. Index 0 is never sent, so that the first item after a restart is the
# mid interpolant of count 0 as timing recovery sends it.
FULL_SCALE = 1 << 15


def burst_frame(modulation, payload, rng):
    """Preamble and payload symbols of one burst at unit radius. The payload
    is random constellation points, because the detector never sees past the
    tail of an armed burst."""
    points = btx.preamble_symbols(modulation)
    if modulation == "BPSK":
        data = rng.choice([-1.0, 1.0], payload) + 0j
    elif modulation == "QPSK":
        data = (rng.choice([-1.0, 1.0], payload) + 1j * rng.choice([-1.0, 1.0], payload)) / math.sqrt(2)
    else:
        data = np.exp(1j * np.pi / 8 * (2 * rng.integers(0, 8, payload) + 1))
    symbols = np.concatenate([points, data])
    return btx.BurstFrame(np.zeros((0, 188), dtype=np.uint8), "7/8", modulation, np.zeros(0, dtype=np.uint8), 0,
                          symbols)


def burst_records(modulation, impairments, guards, payload, rng, lead=8, sps=btx.SAMPLES_PER_SYMBOL):
    """Records of consecutive bursts; impairments hold (frequency, level,
    timing, rate offset) per burst and guards the symbols before each."""
    records = []
    clock = float(lead)
    for (frequency, level, timing, rate_offset), guard in zip(impairments, guards):
        start = (math.floor(clock + guard) + timing) * sps
        if records and start < records[-1].end + sps:
            start += sps
        frame = burst_frame(modulation, payload, rng)
        record = btx.BurstRecord(len(records), frame, start, sps / (1.0 + rate_offset), frequency, level,
                                 rng.uniform(), rate_offset, sps)
        records.append(record)
        clock = record.end / sps + 1.0
    return records


def interpolants(records, esn0_db, rng, modulation, rail, trailer=64, rolloff=0.35, sps=btx.SAMPLES_PER_SYMBOL,
                 symbols=None):
    """Grid interpolants of a carrier as complex values and as 16-bit rails.
    rail is the QPSK rail amplitude of a level-1 burst as a fraction of full
    scale. symbols sets the record length when there is no burst."""
    carrier = btx.BurstCarrier(modulation, "7/8", 1, rolloff=rolloff, sps=sps)
    if records:
        stream = carrier.samples(records, esn0_db, rng, trailer=trailer)
    else:
        stream = btx.noise(symbols * sps, esn0_db, sps, rng)
    taps = btx.matched_taps(rolloff, sps)
    values = signal.oaconvolve(stream, taps, mode="same")[::sps // 2]
    scale = rail * FULL_SCALE * math.sqrt(2) / math.sqrt(sps)
    rails = np.stack([np.round(values.real * scale), np.round(values.imag * scale)], axis=1)
    return values, np.clip(rails, -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)


def grid_items(rails, first, last):
    """Item rows (on_time, count, i, q) of grid interpolants first to last - 1."""
    index = np.arange(first, last)
    return np.column_stack([(index % 2 == 0).astype(np.int64), (index - 1) % 256, rails[first:last]])


def centre_position(estimate, centre_index, sps=btx.SAMPLES_PER_SYMBOL):
    """Estimated centre of unique-word symbol 63 in matched-filter samples."""
    return centre_index * sps // 2 - estimate.delta * sps / 65536


def rearm_index(estimate, centre_index, symbols, sps=btx.SAMPLES_PER_SYMBOL):
    """First mid interpolant after the symbol that lies symbols after
    unique-word symbol 63, by the estimate."""
    end = centre_position(estimate, centre_index, sps) + symbols * sps
    index = int(math.floor(end / (sps // 2))) + 1
    return index + 1 - index % 2


def detect_grid(rails, setup, payload, first=1, last=None, sps=btx.SAMPLES_PER_SYMBOL):
    """Detections of one carrier on the whole grid, rearmed after each burst's
    tail and payload: list of (armed index, detected index, estimate)."""
    last = rails.shape[0] if last is None else last
    found = []
    armed = first
    while armed + 1 < last:
        items = grid_items(rails, armed, last)
        detected = scan(items, pass_threshold(setup.threshold, setup.modulation))
        if detected is None:
            break
        result = detection_estimate(items, detected, setup.threshold, setup.modulation, setup.agc_reference)
        found.append((armed, armed + detected, result))
        centre = armed + result.centre
        armed = max(rearm_index(result, centre, 32 + payload, sps), armed + detected + 2)
        armed += 1 - armed % 2
    return found


# ----------------------------------------------------------------------------
# Self-check against the double-precision receiver
# ----------------------------------------------------------------------------
CHAPTER_SIGNS = ("++-+-+-++--++-+++-++-+--+--+++--"
                 "-+-++++--+-+---++----+-----+++++"
                 "+-+-+-++--++-+++-++-+--+--+++---")
CORDIC_GAIN = 1.646760258

# Fixed point against double precision: case, Es/N0, rail, bursts, largest
# misses, and the RMS limits of frequency (of Rs), symbol centre (symbol) and
# phase (degrees)
AGREEMENT_CASES = (
    ("QPSK", 4.0, 0.3, 200, 1, 2e-6, 8e-5, 0.06),
    ("QPSK", 4.0, 0.075, 200, 2, 5e-5, 8e-4, 0.6),
    ("8PSK", 12.0, 0.075, 200, 1, 3e-5, 7e-4, 0.16),
)
AGREEMENT_PAYLOAD = 40
GAIN_AGREEMENT = 1e-3


def check_constants(expect):
    signs = "".join("+" if s > 0 else "-" for s in SIGNS)
    expect("preamble_signs", signs == CHAPTER_SIGNS and np.array_equal(SIGNS, btx.SIGNS),
           "preamble signs as printed in the chapter and as sent by the transmitter")
    alpha = tuple(round(2 ** 20 * math.atan(2.0 ** -j) / (2 * math.pi)) for j in range(ARCTAN_STEPS))
    expect("arctangent_angles", alpha == ALPHA, "arctangent angles round(2^20 atan(2^-j) / 2 pi)")
    root = math.sqrt(63 * CORDIC_GAIN / 1024)
    derived = (round(2 ** 16 * root), round(2 ** 16 * math.sqrt(2) * root),
               round(2 ** 16 * math.sqrt(1 / math.pi) * root), round(2 ** 16 * math.sqrt(2 / math.pi) * root),
               round(2 ** 32 / (63 * CORDIC_GAIN)))
    expect("derived_constants", derived == (GAMMA["BPSK"], GAMMA["QPSK"], PSI["BPSK"], PSI["QPSK"], LAMBDA),
           f"Gamma, Psi and LAMBDA from their definitions {derived}")


def check_arctangent(expect, rng, count=200_000):
    worst_angle = 0.0
    worst_magnitude = 0.0
    for _ in range(count):
        size = rng.integers(1 << 19, 1 << 20)
        x, y = int(rng.integers(-size, size)), int(rng.integers(-size, size))
        if rng.uniform() < 0.5:
            x = int(size) if rng.uniform() < 0.5 else -int(size)
        else:
            y = int(size) if rng.uniform() < 0.5 else -int(size)
        angle, magnitude = cordic(x, y)
        exact = math.atan2(y, x) / (2 * math.pi) * 2 ** 20
        worst_angle = max(worst_angle, abs(wrap(round(angle - exact)) + (angle - exact - round(angle - exact))))
        worst_magnitude = max(worst_magnitude, abs(magnitude / (CORDIC_GAIN * math.hypot(x, y)) - 1))
    expect("arctangent_accuracy", worst_angle <= 6 and worst_magnitude <= 2e-5,
           f"arctangent over {count:,} vectors: angle within {worst_angle:.2f} units (6), magnitude "
           f"within {worst_magnitude:.1e} (2e-5)")


def check_reciprocal(expect):
    worst = max(abs(x1 * 2.0 ** z / 2 ** 31 * d - 1) for d in range(1, 65536) for z, x1 in [reciprocal(d)])
    wide = [int(v) for v in np.random.default_rng(5).integers(1, 1 << 32, 20000)]
    worst_wide = max(abs(x1 * 2.0 ** z / 2 ** 47 * d - 1) for d in wide for z, x1 in [reciprocal_wide(d)])
    expect("reciprocal", worst < 1e-4 and worst_wide < 1e-4 and reciprocal(0) == reciprocal(1)
           and reciprocal_wide(0) == reciprocal_wide(1),
           f"reciprocal within {worst:.1e} of 1 / D over 16 bits and {worst_wide:.1e} over 32 bits, "
           f"zero taken as 1")


def check_stream(expect, rng):
    """The stream model on one carrier's events, rearmed where the grid scan
    rearms, against the grid scan."""
    impairments = [(rng.uniform(-1 / 16, 1 / 16), 1.0, rng.uniform(), 0.0) for _ in range(40)]
    records = burst_records("QPSK", impairments, rng.integers(0, 60, 40), AGREEMENT_PAYLOAD, rng)
    _, rails = interpolants(records, 4.0, rng, "QPSK", 0.2)
    setup = CarrierSetup("QPSK")
    found = detect_grid(rails, setup, AGREEMENT_PAYLOAD)
    events = []
    index = []
    arms = [armed for armed, _, _ in found[1:]] + [rails.shape[0]]
    armed = 1
    for stop in arms:
        events += [(ITEM, 0, 0, int(j % 2 == 0), (j - 1) % 256, int(rails[j, 0]), int(rails[j, 1]))
                   for j in range(armed, stop)]
        events.append((REARM, 0, 0, 0, 0, 0, 0))
        index += list(range(armed, stop)) + [-1]
        armed = stop
    detections = run_stream(events, {0: setup})
    grid = [(detected, e.tau0, e.frequency, e.phase, e.gain, e.noise) for _, detected, e in found]
    stream = [(index[d.detected_row], *d.handoff()[2:]) for d in detections]
    expect("stream_grid", grid == stream and len(grid) == len(records),
           f"stream model and grid scan agree on {len(stream)} detections of {len(records)} bursts")


def rms(values):
    return float(np.sqrt(np.mean(np.square(values)))) if len(values) else math.inf


def agreement(modulation, esn0_db, rail, bursts, seed):
    """Fixed-point and double-precision estimates of the same detections."""
    import svk_burst_rx as brx

    rng = np.random.default_rng(seed)
    sps = btx.SAMPLES_PER_SYMBOL
    impairments = [(rng.uniform(-1 / 16, 1 / 16), 1.0, rng.integers(0, 16) / 16, rng.uniform(-5e-5, 5e-5))
                   for _ in range(bursts)]
    guards = rng.integers(20, 60, bursts)
    records = burst_records(modulation, impairments, guards, AGREEMENT_PAYLOAD, rng)
    values, rails = interpolants(records, esn0_db, rng, modulation, rail)
    setup = CarrierSetup(modulation)
    found = detect_grid(rails, setup, AGREEMENT_PAYLOAD)
    centres = np.array([r.centre(WINDOW - 1) for r in records])
    rows = []
    used = set()
    reference = RESET_AGC_REFERENCE / FULL_SCALE
    level = rail * FULL_SCALE * math.sqrt(2) / math.sqrt(sps)
    for armed, detected, fixed in found:
        centre = armed + fixed.centre
        position = centre_position(fixed, centre)
        nearest = int(np.argmin(np.abs(centres - position)))
        if abs(centres[nearest] - position) >= sps / 2 or nearest in used:
            continue
        used.add(nearest)
        double = brx.estimate(rails[:, 0] / FULL_SCALE + 1j * rails[:, 1] / FULL_SCALE, armed, detected, modulation,
                              armed)
        if double.centre != centre:
            rows.append(None)
            continue
        words = double.words(reference, modulation)
        rows.append((
            signed(fixed.frequency, 32) / 2 ** 32 - double.frequency,
            (position - (double.centre * sps // 2 - double.delta * sps)) / sps,
            (((fixed.theta63 / 2 ** 20 - double.phase) + 0.5) % 1.0 - 0.5) * 360,
            fixed.gain / words["G"] - 1 if words["G"] else math.inf,
            fixed.noise / words["N_pre"] - 1 if words["N_pre"] else math.inf,
            signed(fixed.frequency, 32) / 2 ** 32 - records[nearest].frequency_per_symbol,
            (position - centres[nearest]) / sps,
        ))
    return rows, len(records), level


def self_check():
    import sys
    import time

    failed = []

    def expect(check, condition, text):
        print(f"  {'ok  ' if condition else 'FAIL'} {check}: {text}", flush=True)
        if not condition:
            failed.append((check, text))

    start = time.time()
    print("constants", flush=True)
    check_constants(expect)
    check_arctangent(expect, np.random.default_rng(1))
    check_reciprocal(expect)
    check_stream(expect, np.random.default_rng(2))

    print("fixed point against double precision", flush=True)
    for number, (modulation, esn0, rail, bursts, misses, f_limit, t_limit, p_limit) in enumerate(AGREEMENT_CASES):
        rows, sent, _ = agreement(modulation, esn0, rail, bursts, 100 + number)
        same = [row for row in rows if row is not None]
        f_diff, t_diff, p_diff, g_diff, n_diff, f_true, t_true = (np.array(column) for column in zip(*same))
        name = f"{modulation} {esn0:g} dB, rail {rail}"
        check = f"{modulation.lower()}_{esn0:g}db_rail_{rail:g}"
        print(f"    {name}: {len(rows)} of {sent} detected, {len(rows) - len(same)} on another centre; "
              f"frequency {rms(f_diff):.1e} of Rs, centre {rms(t_diff):.1e} symbol, phase {rms(p_diff):.3f} "
              f"degrees; against the true offsets frequency RMS {100 * rms(f_true):.4f}% of Rs, timing RMS "
              f"{rms(t_true):.4f} symbol", flush=True)
        expect(f"{check}_detected", sent - len(same) <= misses,
               f"{name}: {len(same)} of {sent} detected on the double's centre (at least {sent - misses})")
        expect(f"{check}_rms", rms(f_diff) <= f_limit and rms(t_diff) <= t_limit and rms(p_diff) <= p_limit,
               f"{name}: RMS from double precision {rms(f_diff):.1e} of Rs ({f_limit:g}), {rms(t_diff):.1e} "
               f"symbol ({t_limit:g}), {rms(p_diff):.3f} degrees ({p_limit:g})")
        expect(f"{check}_gain", abs(np.median(g_diff)) <= GAIN_AGREEMENT,
               f"{name}: G over double precision {1 + np.median(g_diff):.4f} (median, within "
               f"{100 * GAIN_AGREEMENT:g}%)")
        expect(f"{check}_n_pre", abs(np.median(n_diff)) <= GAIN_AGREEMENT,
               f"{name}: N_pre over double precision {1 + np.median(n_diff):.4f} (median, within "
               f"{100 * GAIN_AGREEMENT:g}%)")

    print(f"{len(failed)} failed checks, {time.time() - start:.0f} s")
    if failed:
        for check, text in failed:
            print(f"CHECK FAILED {check} {text}")
        print("TEST FAILED model_burst_fixed")
        sys.exit(1)
    print("TEST PASSED model_burst_fixed")


if __name__ == "__main__":
    self_check()
