# ============================================================================
# svk_burst_rx.py : burst detector, estimators and burst decoder
# ============================================================================

import dataclasses
import math

import numpy as np
from scipy import signal

import svk_burst_tx as btx
import svk_framing as fr
import svk_inverse as inv
import svk_receiver as rx

WINDOW = btx.UNIQUE_WORD
PRODUCTS = WINDOW - 1
LAGS = (1, 8, 32)
BLOCKS = 4
BLOCK_LENGTH = 4
FIRST_TAIL = 15
CONFIRM_FIRST = 16

# burst carrier loop noise bandwidth B_L T recommended per modulation
BURST_BANDWIDTH = {"BPSK": 0.01, "QPSK": 0.013, "8PSK": 0.01}

RESET_THRESHOLD = 0x1400
RESET_CONFIRM = 8
THRESHOLD_FRACTION = 256.0

# fixed interpolant grid reach per statistics pass
CHUNK = 1 << 14
HISTORY = 2 * WINDOW + 2

SIGNS = btx.SIGNS.astype(float)
REFERENCE = SIGNS[1:WINDOW] * SIGNS[:WINDOW - 1]


def wrap(cycles):
    return (cycles + 0.5) % 1.0 - 0.5


def angle(vector):
    return np.angle(vector) / (2 * np.pi)


def loop_gains(bandwidth, damping=1 / math.sqrt(2)):
    """Proportional and integral gains per symbol for a loop noise bandwidth B_L T."""
    theta = bandwidth / (damping + 1 / (4 * damping))
    denominator = 1 + 2 * damping * theta + theta ** 2
    return 4 * damping * theta / denominator, 4 * theta ** 2 / denominator


# ----------------------------------------------------------------------------
# Detector statistics
# ----------------------------------------------------------------------------
def statistics(x, armed, low, high):
    """Lag-1 correlation C and product power S of the window of each
    interpolant in low to high - 1, with every value before the armed index
    held at zero as a cleared window holds it."""
    first = max(armed, low - HISTORY)
    values = np.zeros(high - first + HISTORY, dtype=complex)
    values[HISTORY:] = x[first:high]
    correlation = np.zeros(values.size, dtype=complex)
    power = np.zeros(values.size)
    for parity in (0, 1):
        # parity of the absolute index keeps each phase in its own window
        offset = (first - HISTORY + parity) % 2
        phase = values[offset::2]
        products = phase[1:] * np.conj(phase[:-1])
        c = signal.lfilter(REFERENCE[::-1], 1.0, products)
        s = signal.lfilter(np.ones(PRODUCTS), 1.0, np.abs(products) ** 2)
        correlation[offset + 2::2][:c.size] = c
        power[offset + 2::2][:s.size] = s
    keep = slice(low - first + HISTORY, high - first + HISTORY)
    return correlation[keep], power[keep]


def pair(correlation, power, previous_correlation, previous_power):
    pair_correlation = correlation + np.concatenate([[previous_correlation], correlation[:-1]])
    pair_power = power + np.concatenate([[previous_power], power[:-1]])
    return np.abs(pair_correlation) ** 2, pair_power


def first_detection(x, armed, threshold):
    """First interpolant at or after the armed one that is detected, with
    C, P and Sp around it, or None when the record ends first."""
    limit = threshold / THRESHOLD_FRACTION
    low = armed
    previous_correlation = 0j
    previous_power = 0.0
    previous_pair = 0.0
    while low + 1 < x.size:
        high = min(low + CHUNK, x.size)
        correlation, power = statistics(x, armed, low, high)
        pair_power, pair_sum = pair(correlation, power, previous_correlation, previous_power)
        before = np.concatenate([[previous_pair], pair_power[:-1]])
        after = np.concatenate([pair_power[1:], [np.nan]])
        # the look-ahead of the last interpolant of a pass waits for the next pass
        with np.errstate(invalid="ignore"):
            hit = (pair_power >= limit * pair_sum) & (pair_power > before) & (pair_power >= after)
        found = np.nonzero(hit)[0]
        if found.size:
            return low + int(found[0])
        if high == x.size:
            return None
        previous_correlation = correlation[-2]
        previous_power = power[-2]
        previous_pair = pair_power[-2]
        low = high - 1
    return None


# ----------------------------------------------------------------------------
# Estimators
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Estimate:
    detected: int
    centre: int
    on_time: bool
    metric: float
    delta: float
    peak_root: float
    frequency: float
    phase: float
    amplitude: float
    noise_power: float

    def gain(self, reference, modulation):
        """AGC gain that brings the points to the radius the AGC settles at."""
        radius = reference * (math.sqrt(2) if modulation == "QPSK" else 1.0)
        return radius / self.amplitude

    def soft_noise(self, reference, modulation):
        """Mean absolute error per rail after that gain."""
        return self.gain(reference, modulation) * math.sqrt(self.noise_power / math.pi)

    def words(self, reference, modulation):
        """Status words and preloads in the chapter's formats, rounded from
        the double-precision estimates. The count of interpolant c is its
        index less one, because the first interpolant after a restart is the
        mid interpolant at index 1."""
        delta = int(round(self.delta * 2 ** 16))
        frequency = int(round(self.frequency * 2 ** 32)) % 2 ** 32
        count = (self.centre - 1) % 256
        return {
            "BURST_METRIC": min(int(self.metric * THRESHOLD_FRACTION), 0xFFFF),
            "BURST_FREQUENCY": frequency,
            "BURST_TIMING": (delta % 2 ** 17) | (int(self.on_time) << 24),
            "tau0": ((count + 2) * 2 ** 16 - 2 * delta) % 2 ** 24,
            "P63": int(round(self.phase * 2 ** 32)) % 2 ** 32,
            "G": min(max(int(self.gain(reference, modulation) * 2 ** 20), 0), 2 ** 24 - 1),
            "N_pre": min(int(self.soft_noise(reference, modulation) * 2 ** 15), 0xFFFF),
        }


def window_of(x, armed, end, lag_count=WINDOW):
    """Values of the window of interpolant end, oldest first, zero before arming."""
    index = end - 2 * np.arange(lag_count - 1, -1, -1)
    return np.where(index >= armed, x[np.clip(index, 0, None)], 0)


def correlation_at(x, armed, end):
    window = window_of(x, armed, end)
    return np.sum(REFERENCE * window[1:] * np.conj(window[:-1]))


def estimate(x, armed, detected, modulation, first_mid):
    c_later = correlation_at(x, armed, detected)
    c_earlier = correlation_at(x, armed, detected - 1)
    centre = detected if abs(c_later) ** 2 >= abs(c_earlier) ** 2 else detected - 1
    c_centre = c_later if centre == detected else c_earlier
    c_below = correlation_at(x, armed, centre - 1)
    c_above = correlation_at(x, armed, centre + 1)
    window = window_of(x, armed, centre)

    # statistic of the detected interpolant
    pair_correlation = c_later + c_earlier
    power = sum(np.sum(np.abs(w[1:] * np.conj(w[:-1])) ** 2)
                for w in (window_of(x, armed, detected), window_of(x, armed, detected - 1)))
    metric = abs(pair_correlation) ** 2 / power if power > 0 else 0.0

    # timing from the parabola through the square roots
    below, peak, above = (math.sqrt(abs(v)) for v in (c_below, c_centre, c_above))
    curvature = 2 * peak - below - above
    slope = above - below
    if curvature <= 0:
        delta, peak_root = 0.0, peak
    else:
        delta = min(max(-slope / (4 * curvature), -0.25), 0.25)
        peak_root = peak + slope ** 2 / (8 * curvature)

    # frequency by unwrapping lags 1, 8 and 32
    lagged = {}
    for lag in LAGS:
        reference = SIGNS[lag:WINDOW] * SIGNS[:WINDOW - lag]
        lagged[lag] = np.sum(reference * window[lag:] * np.conj(window[:-lag]))
    first = angle(lagged[1])
    u8 = 8 * first + wrap(angle(lagged[8]) - 8 * first)
    u32 = 4 * u8 + wrap(angle(lagged[32]) - 4 * u8)
    frequency = u32 / 32

    # phase from four blocks turned to symbol 63 and summed
    combined = 0j
    for m in range(BLOCKS):
        last = WINDOW - 1 - BLOCK_LENGTH * m
        block = np.sum(SIGNS[last - 3:last + 1] * window[last - 3:last + 1])
        combined += block * np.exp(2j * np.pi * (1.5 + BLOCK_LENGTH * m) * frequency)
    phase = (angle(combined) - btx.PREAMBLE_ANGLE[modulation] - delta * frequency) % 1.0

    # amplitude from the peak, noise from the window energy
    amplitude = peak_root / math.sqrt(PRODUCTS)
    energy = np.sum(np.abs(window) ** 2)
    noise_power = max(0.0, energy - WINDOW * abs(c_centre) / PRODUCTS) / WINDOW

    return Estimate(detected, centre, (centre - first_mid) % 2 == 1, metric, delta, peak_root,
                    frequency, phase, amplitude, noise_power)


# ----------------------------------------------------------------------------
# Symbols after a detection
# ----------------------------------------------------------------------------
def sample_at(stream, position):
    """Matched-filter output at fractional sample positions, cubic Lagrange."""
    base = np.floor(position).astype(np.int64)
    mu = position - base
    out = np.zeros(np.shape(position), dtype=complex)
    weights = (-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
               -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6)
    for tap, weight in zip(range(-1, 3), weights):
        index = np.clip(base + tap, 0, stream.size - 1)
        out += weight * stream[index]
    return out


def hard_decision(points, modulation):
    if modulation == "BPSK":
        return np.where(points.real >= 0, 1.0, -1.0) + 0j
    if modulation == "QPSK":
        return (np.where(points.real >= 0, 1.0, -1.0) + 1j * np.where(points.imag >= 0, 1.0, -1.0)) / math.sqrt(2)
    index = np.floor(np.angle(points) / (np.pi / 4)) % 8
    return np.exp(1j * (2 * index + 1) * np.pi / 8)


def soft_values(points, modulation):
    """Code-bit soft values, positive for bit 0."""
    if modulation == "BPSK":
        return points.real
    if modulation == "QPSK":
        return np.stack([points.real, points.imag], axis=1).reshape(-1)
    return np.array([rx.psk8_triple(p.real, p.imag) for p in points], dtype=float).reshape(-1)


class BurstTrack:
    """Tail and payload of one detected burst, sampled at the estimated centres.

    The model has no timing loop after the step: symbols are taken at the
    estimated centres at the nominal rate, so a symbol-rate offset shows as
    drift over a long payload. The carrier loop is a decision-directed
    second-order loop on the tail's known points and then on decisions, with
    the burst gains up to payload symbol gear and the own gains after it."""

    def __init__(self, stream, sps, estimate, modulation, burst_bandwidth=None, own_bandwidth=0.005,
                 gear=0x200):
        self.stream = stream
        self.sps = sps
        self.estimate = estimate
        self.modulation = modulation
        if burst_bandwidth is None:
            burst_bandwidth = BURST_BANDWIDTH[modulation]
        self.burst_gains = loop_gains(burst_bandwidth)
        self.own_gains = loop_gains(own_bandwidth)
        self.gear = gear

    def uw63(self, centre_sample):
        return centre_sample - self.estimate.delta * self.sps

    def points(self, centre_sample, first, count):
        """Samples of the symbols first to first + count - 1 after unique-word
        symbol 63 (tail symbol t is t + 1), normalized by the amplitude."""
        times = self.uw63(centre_sample) + self.sps * np.arange(first, first + count)
        return sample_at(self.stream, times) / self.estimate.amplitude

    def mismatches(self, centre_sample):
        """Hard decisions of tail symbols 16 to 31 against the known points,
        derotated by the estimates alone."""
        tail = np.arange(CONFIRM_FIRST, btx.TAIL)
        known = SIGNS[WINDOW + tail] * btx.PREAMBLE_POINT[self.modulation]
        rotation = np.exp(-2j * np.pi * (self.estimate.phase + self.estimate.frequency * (tail + 1)))
        points = self.points(centre_sample, CONFIRM_FIRST + 1, tail.size) * rotation
        decided = hard_decision(points, self.modulation)
        return int(np.sum(np.abs(decided - known) > 1e-6))

    def payload(self, centre_sample, count):
        """Derotated payload points from tail symbol 15 on through the loop."""
        phase = 2 * np.pi * (self.estimate.phase + self.estimate.frequency * (FIRST_TAIL + 1))
        frequency = 2 * np.pi * self.estimate.frequency
        points = self.points(centre_sample, FIRST_TAIL + 1, btx.TAIL - FIRST_TAIL + count)
        out = np.zeros(count, dtype=complex)
        for index, point in enumerate(points):
            y = point * np.exp(-1j * phase)
            position = index - (btx.TAIL - FIRST_TAIL)
            if position < 0:
                reference = SIGNS[WINDOW + FIRST_TAIL + index] * btx.PREAMBLE_POINT[self.modulation]
            else:
                out[position] = y
                reference = hard_decision(np.array([y]), self.modulation)[0]
            kp, ki = self.burst_gains if position < self.gear else self.own_gains
            error = (y * np.conj(reference)).imag
            frequency += ki * error
            phase += frequency + kp * error
        return out


# ----------------------------------------------------------------------------
# Burst decoder
# ----------------------------------------------------------------------------
def viterbi_terminated(x_soft, y_soft):
    """Viterbi decoder started in state 0 and traced back from state 0."""
    next_state, outputs = inv._trellis()
    levels = 1.0 - 2.0 * outputs
    predecessors = [[] for _ in range(64)]
    for state in range(64):
        for bit in (0, 1):
            predecessors[next_state[state, bit]].append((state, bit))
    source = np.array([[p[0] for p in predecessors[s]] for s in range(64)])
    bit_in = np.array([predecessors[s][0][1] for s in range(64)])
    metric = np.full(64, -1e18)
    metric[0] = 0.0
    decisions = np.zeros((x_soft.size, 64), dtype=np.uint8)
    for step in range(x_soft.size):
        branch = levels[:, :, 0] * x_soft[step] + levels[:, :, 1] * y_soft[step]
        candidate = metric[source] + branch[source, bit_in[:, None]]
        choice = np.argmax(candidate, axis=1)
        decisions[step] = choice
        metric = candidate[np.arange(64), choice]
        metric -= metric.max()
    bits = np.zeros(x_soft.size, dtype=np.uint8)
    state = 0
    for step in range(x_soft.size - 1, -1, -1):
        bits[step] = bit_in[state]
        state = source[state, decisions[step, state]]
    return bits


def decode_burst(soft, packets, rate, modulation):
    """Soft code bits of a payload (fill included) to packets and RS flags."""
    periods = -(-(btx.PACKET_BITS * packets + btx.TERMINATION_STEPS) // btx.PERIOD_STEPS[rate])
    code_bits = periods * btx.PERIOD_BITS[rate]
    x, y, _, _ = fr.depuncture(np.asarray(soft[:code_bits], dtype=float), rate)
    info = viterbi_terminated(x, y)
    stream = fr.bits_to_bytes(info[:packets * btx.PACKET_BITS])
    words = inv.descramble(stream).reshape(packets, fr.CODEWORD_BYTES)
    decoded, ok = fr.rs_decode(words)
    decoded[:, 0] = np.where(decoded[:, 0] == fr.SYNC_BYTE_INVERTED, fr.SYNC_BYTE, decoded[:, 0])
    return decoded, ok


# ----------------------------------------------------------------------------
# Receiver of one burst carrier
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Detection:
    estimate: Estimate
    uw63: float
    mismatches: int
    confirmed: bool
    rearm: int


class BurstReceiver:
    """Matched filter, waiting-state interpolants, detector and estimators.

    The waiting grid is fixed on the matched-filter samples: interpolant j is
    sample j sps / 2, on-time for even j. After a burst the detector is armed
    again at the first mid interpolant after the estimated last payload symbol
    (or after tail symbol 31 of an abandoned burst), so the grid phase of the
    block, which restarts from its last on-time interpolant, is not followed."""

    def __init__(self, modulation, rate, packets, rolloff=0.35, sps=btx.SAMPLES_PER_SYMBOL,
                 threshold=RESET_THRESHOLD, confirm=RESET_CONFIRM):
        self.modulation = modulation
        self.rate = rate
        self.packets = packets
        self.sps = sps
        self.step = sps // 2
        self.taps = btx.matched_taps(rolloff, sps)
        self.threshold = threshold
        self.confirm = confirm
        self.payload = btx.payload_length(packets, rate, modulation)

    def matched(self, stream):
        return signal.oaconvolve(stream, self.taps, mode="same")

    def run(self, stream, filtered=None):
        """Detections over a whole record, in order."""
        output = self.matched(stream) if filtered is None else filtered
        x = output[::self.step]
        detections = []
        armed = 1
        while armed < x.size - 2:
            detected = first_detection(x, armed, self.threshold)
            if detected is None or detected + 1 >= x.size:
                break
            est = estimate(x, armed, detected, self.modulation, armed)
            track = BurstTrack(output, self.sps, est, self.modulation)
            centre_sample = est.centre * self.step
            uw63 = track.uw63(centre_sample)
            count = track.mismatches(centre_sample)
            confirmed = count <= self.confirm
            last = btx.TAIL + self.payload if confirmed else btx.TAIL
            end = uw63 + last * self.sps
            rearm = int(math.floor(end / self.step)) + 1
            rearm += 1 - rearm % 2
            detections.append(Detection(est, uw63, count, confirmed, rearm))
            armed = max(rearm, detected + 2)
        self.output = output
        return detections


def match(detections, records, sps):
    """Pairs each detection with the burst whose unique-word symbol 63 lies
    within half a symbol of its estimate. Returns (pairs, false detections,
    missed records)."""
    centres = np.array([r.centre(btx.UNIQUE_WORD - 1) for r in records])
    pairs = []
    false = []
    used = set()
    for detection in detections:
        if centres.size:
            nearest = int(np.argmin(np.abs(centres - detection.uw63)))
            if abs(centres[nearest] - detection.uw63) < 0.5 * sps and nearest not in used:
                pairs.append((detection, records[nearest]))
                used.add(nearest)
                continue
        false.append(detection)
    missed = [index for index in range(len(records)) if index not in used]
    return pairs, false, missed


def errors(pairs, sps):
    """Frequency error (cycles per symbol), timing error (symbols) and phase
    error (cycles) of each matched detection."""
    frequency = np.array([d.estimate.frequency - r.frequency_per_symbol for d, r in pairs])
    timing = np.array([(d.uw63 - r.centre(btx.UNIQUE_WORD - 1)) / sps for d, r in pairs])
    phase = np.array([wrap(d.estimate.phase - r.phase_at(btx.UNIQUE_WORD - 1)) for d, r in pairs])
    return frequency, timing, phase
