# ============================================================================
# svk_burst_rx.py : burst detector, estimators and burst decoder
# ============================================================================

import collections
import dataclasses
import math

import numpy as np
from scipy import signal

import svk_burst_fixed as bfx
import svk_burst_tx as btx
import svk_framing as fr
import svk_inverse as inv
import svk_receiver as rx
import svk_settings as settings

WINDOW = btx.UNIQUE_WORD
PRODUCTS = WINDOW - 1
LAGS = (1, 8, 32)
BLOCKS = 4
BLOCK_LENGTH = 4
FIRST_TAIL = 15
CONFIRM_FIRST = 16

# burst carrier loop noise bandwidth B_L T recommended per modulation
BURST_BANDWIDTH = {"BPSK": 0.01, "QPSK": 0.013, "8PSK": 0.01}
BURST_TIMING_BANDWIDTH = 0.01

RESET_THRESHOLD = 0x1400
RESET_CONFIRM = 8
THRESHOLD_FRACTION = 256.0

# fixed interpolant grid reach per statistics pass
CHUNK = 1 << 14
WAITING_SPAN = 1 << 13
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
    C, P and Sp around it, or None when the record ends first. threshold is
    T of the test 256 P >= T Sp (svk_burst_fixed.pass_threshold)."""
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
    count: int = 0

    def gain(self, reference, modulation):
        """AGC gain that brings the points to the radius the AGC settles at."""
        radius = reference * (math.sqrt(2) if modulation == "QPSK" else 1.0)
        return radius / self.amplitude

    def soft_noise(self, reference, modulation):
        """Mean absolute error per rail after that gain."""
        return self.gain(reference, modulation) * math.sqrt(self.noise_power / math.pi)

    def words(self, reference, modulation):
        """Status words and preloads in the chapter's formats, rounded from
        the double-precision estimates."""
        delta = int(round(self.delta * 2 ** 16))
        frequency = int(round(self.frequency * 2 ** 32)) % 2 ** 32
        count = self.count % 256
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
# Loop settings
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class BurstLoops:
    """Loop fields of a burst carrier in the units of svk_receiver.Loops:
    W_n and its reciprocal, gains as (kp, ki) per symbol, AGC reference and
    step, and the burst fields of the register chapter."""

    step: float
    recip: float
    reference: float
    agc_step: float
    timing: tuple
    burst_timing: tuple
    carrier: tuple
    burst_carrier: tuple
    gear: int = 0x200
    confirm: int = RESET_CONFIRM
    threshold: int = RESET_THRESHOLD


def nominal_loops(modulation, sps, amplitude, rolloff=0.35, burst_bandwidth=None, own_bandwidth=0.005,
                  timing_bandwidth=0.005, burst_timing_bandwidth=BURST_TIMING_BANDWIDTH, reference=0.5,
                  agc_shift=8):
    """Gains of a carrier whose points reach timing recovery at the given
    radius, derived as the top-level settings derive them."""
    if burst_bandwidth is None:
        burst_bandwidth = BURST_BANDWIDTH[modulation]
    step = 2.0 / sps
    detector = settings.gardner_slope(rolloff) * amplitude ** 2
    timing = tuple(k * step / detector for k in loop_gains(timing_bandwidth))
    burst_timing = tuple(k * step / detector for k in loop_gains(burst_timing_bandwidth))
    slope = 2 * math.pi * reference * (2 if modulation == "QPSK" else 1)
    carrier = tuple(k / slope for k in loop_gains(own_bandwidth))
    burst_carrier = tuple(k / slope for k in loop_gains(burst_bandwidth))
    return BurstLoops(step, 1.0 / step, reference, 2.0 ** -agc_shift, timing, burst_timing, carrier,
                      burst_carrier)


# ----------------------------------------------------------------------------
# Decisions and soft values
# ----------------------------------------------------------------------------
def hard_index(d_i, d_q, modulation):
    """Decision as a label index: the sign pattern for BPSK and QPSK, the
    point number for 8PSK."""
    if modulation == "BPSK":
        return int(d_i < 0)
    if modulation == "QPSK":
        return int(d_i < 0) | int(d_q < 0) << 1
    return rx.psk8_point(d_i, d_q)


def known_index(sign, modulation):
    """Decision that the preamble point s p0 gives."""
    if modulation == "8PSK":
        return 0 if sign > 0 else 4
    return 0 if sign > 0 else (1 if modulation == "BPSK" else 3)


def soft_values(points, modulation):
    """Code-bit soft values, positive for bit 0."""
    points = np.asarray(points)
    if modulation == "BPSK":
        return points.real
    if modulation == "QPSK":
        return np.stack([points.real, points.imag], axis=1).reshape(-1)
    return np.array([rx.psk8_triple(p.real, p.imag) for p in points], dtype=float).reshape(-1)


# ----------------------------------------------------------------------------
# Timing and carrier recovery of one burst
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Detection:
    """One detection and what the loops made of it. Times are in samples of
    the matched-filter stream, counts are interpolant counts from the
    restart, not reduced modulo 256."""

    estimate: Estimate
    centre_time: float
    uw63: float
    first_tail: int
    first_time: float
    mismatches: int
    confirmed: bool
    abandoned: bool
    complete: bool
    rearm: int
    points: np.ndarray = None
    packets: np.ndarray = None
    ok: np.ndarray = None
    bits: np.ndarray = None


class BurstCarrierLoop:
    """Carrier recovery of one burst from its first item, in the order of the
    carrier recovery chapter, with the preloads, the data-aided tail and the
    gear change of the burst chapter."""

    def __init__(self, loops, modulation, estimate, first_tail):
        self.loops = loops
        self.modulation = modulation
        self.frequency = estimate.frequency
        self.phase = estimate.phase + (first_tail + 1) * estimate.frequency
        self.gain = min(estimate.gain(loops.reference, modulation), 16.0)
        self.mismatches = 0
        self.abandoned = first_tail != FIRST_TAIL
        self.confirmed = False

    def item(self, on_time, position):
        """One symbol item at a burst position (tail t below 32, payload
        n + 32 above). Returns the derotated point of a payload symbol."""
        loops = self.loops
        y = on_time * self.gain * complex(math.cos(2 * math.pi * self.phase), -math.sin(2 * math.pi * self.phase))
        d_i, d_q = y.real, y.imag

        if position < btx.TAIL:
            sign = float(SIGNS[WINDOW + position])
            point = sign * btx.PREAMBLE_POINT[self.modulation]
            if self.modulation == "BPSK":
                error = sign * d_q
            elif self.modulation == "QPSK":
                error = sign * (d_q - d_i)
            else:
                error = d_q * point.real - d_i * point.imag
            if position >= CONFIRM_FIRST and hard_index(d_i, d_q, self.modulation) != known_index(sign, self.modulation):
                self.mismatches += 1
            gains = loops.burst_carrier
        else:
            if self.modulation == "8PSK":
                point = fr.PSK8_POINTS[rx.psk8_point(d_i, d_q)]
                error = d_q * point.real - d_i * point.imag
            elif self.modulation == "BPSK":
                error = d_q * rx.sgn(d_i)
            else:
                error = d_q * rx.sgn(d_i) - d_i * rx.sgn(d_q)
            gains = loops.burst_carrier if position - btx.TAIL < loops.gear else loops.carrier

        kp, ki = gains
        self.frequency += ki * error
        self.phase += self.frequency + kp * error

        if self.modulation == "8PSK":
            magnitude = d_i * point.real + d_q * point.imag
        elif self.modulation == "BPSK":
            magnitude = abs(d_i)
        else:
            magnitude = (abs(d_i) + abs(d_q)) / 2
        self.gain = min(max(self.gain + loops.agc_step * (loops.reference - magnitude), 0.0), 16.0)

        if position == btx.TAIL - 1:
            self.abandoned = self.mismatches > loops.confirm
            self.confirmed = not self.abandoned
        return y


class BurstDemodulator:
    """Timing recovery in its three burst states, the detector, the
    estimators and carrier recovery over the matched-filter samples of one
    burst carrier from its restart.

    With track off the payload is not demodulated. The timing is then held
    at the step through the tail and the carrier is re-armed on the stepped
    grid after the payload, which keeps detection statistics independent of
    the signal level and fast to gather."""

    def __init__(self, loops, modulation, rate, packets, track=True, keep_bits=False):
        self.loops = loops
        self.modulation = modulation
        self.rate = rate
        self.packets = packets
        self.track = track
        self.keep_bits = keep_bits
        self.payload = btx.payload_length(packets, rate, modulation)

    # ------------------------------------------------------------------------
    # Waiting state
    # ------------------------------------------------------------------------
    def waiting_grid(self, padded, first, eta, limit):
        """Open-loop interpolants from sample first with the controller at
        eta, at most limit of them: the sample of each, its fraction and its
        value."""
        step = self.loops.step
        last = padded.size - 4
        count = min(int(math.floor((last - first) * step + eta)) + 1, limit)
        if count <= 0:
            return np.zeros(0, dtype=np.int64), np.zeros(0), np.zeros(0, dtype=complex)
        levels = eta + np.arange(count)
        samples = first + np.floor(levels / step).astype(np.int64)
        keep = samples <= last
        levels, samples = levels[keep], samples[keep]
        mu = np.minimum((levels - step * (samples - first)) * self.loops.recip, 1.0 - 2 ** -16)
        x = padded
        xm1, x0, x1, x2 = x[samples], x[samples + 1], x[samples + 2], x[samples + 3]
        c3 = (x2 - xm1) / 6 + (x0 - x1) / 2
        c2 = (x1 + xm1) / 2 - x0
        c1 = x1 - x0 - c2 - c3
        return samples, mu, ((c3 * mu + c2) * mu + c1) * mu + x0

    # ------------------------------------------------------------------------
    # Tail and payload
    # ------------------------------------------------------------------------
    def burst(self, padded, sample, eta, count, first_tail, estimate, shift):
        """Per-sample loop from the step to the return to waiting, where
        shift is the step in intervals plus the interpolants of the open-loop
        grid from the start of the waiting span to the step. Returns the
        carrier loop, the payload points, the time of the first tagged
        on-time interpolant, and the sample, controller and count at which
        waiting resumes."""
        loops = self.loops
        step = loops.step
        hold = not self.track
        timing = (0.0, 0.0) if hold else loops.burst_timing
        carrier = BurstCarrierLoop(loops, self.modulation, estimate, first_tail)
        width = loops.step
        integrator = 0.0
        pending = collections.deque()
        mid_next = True
        last_mid = 0j
        previous_on = 0j
        position = first_tail
        points = []
        first_time = None
        end = btx.TAIL + (self.payload if self.track else 0)
        last = padded.size - 4

        while sample <= last:
            while pending and pending[0][0] <= sample:
                width = pending.popleft()[1]
            difference = eta - width
            emitted = 0 if difference >= 0 else (1 if difference >= -1 else 2)
            fractions = [min(eta * loops.recip, 1.0 - 2 ** -16), min((eta + 1) * loops.recip, 1.0 - 2 ** -16)]
            eta = difference + emitted
            finished = False
            for mu in fractions[:emitted]:
                value = rx.farrow(padded, sample + 1, mu)
                count += 1
                if mid_next:
                    last_mid = value
                    mid_next = False
                    continue
                mid_next = True
                if first_time is None:
                    first_time = sample - 2 + mu

                point = carrier.item(value, position)
                if position >= btx.TAIL:
                    points.append(point)

                error = (last_mid.real * (previous_on.real - value.real)
                         + last_mid.imag * (previous_on.imag - value.imag))
                previous_on = value
                if not hold and position - btx.TAIL >= loops.gear:
                    timing = loops.timing
                kp, ki = timing
                integrator += ki * error
                target = step - kp * error - integrator
                pending.append((sample + rx.TIMING_LOOP_DELAY, min(max(target, 2 ** -23), 2.0)))

                position += 1
                if carrier.abandoned or position == end:
                    finished = True
                    break
            sample += 1
            if finished:
                break
        else:
            return carrier, np.array(points), first_time, None, eta, count

        if not self.track:
            # The grid carries on over the payload, one item a symbol, and is
            # put back on the open-loop grid of the detection, so that a
            # terminal's timing offset against the grid holds for every burst.
            eta += 2 * self.payload * carrier.confirmed + (-shift) % 2
        return carrier, np.array(points), first_time, sample, eta, count

    # ------------------------------------------------------------------------
    # Whole record
    # ------------------------------------------------------------------------
    def run(self, samples):
        """Detections over a record of matched-filter samples, in units of
        full scale, from the carrier's restart at sample 0."""
        loops = self.loops
        sps = 2.0 / loops.step
        padded = np.concatenate([np.zeros(3, dtype=complex), np.asarray(samples, dtype=complex)])
        detections = []
        sample, eta, count = 0, 0.0, 0
        span = WAITING_SPAN
        while True:
            # the first interpolant of every waiting span is a mid one
            grid, mu, x = self.waiting_grid(padded, sample, eta, span)
            threshold = bfx.pass_threshold(loops.threshold, self.modulation)
            detected = first_detection(x, 0, threshold) if x.size > 2 else None
            if detected is None or detected + 1 >= x.size:
                if x.size < span:
                    break
                span *= 4
                continue
            span = WAITING_SPAN
            times = grid - 2 + mu
            found = estimate(x, 0, detected, self.modulation, 0)
            found.on_time = found.centre % 2 == 1
            found.count = count + found.centre
            found.detected = count + detected

            # step at the sample after the look-ahead interpolant
            ahead = detected + 1
            eta_after = eta + ahead - loops.step * (grid[ahead] - sample) - loops.step + 1
            next_count = count + ahead + 1
            tau0 = found.count + 2 - 2 * found.delta
            late = next_count + 1 - tau0
            first_tail = max(FIRST_TAIL, int(math.ceil(late / 2)))
            carrier, points, first_time, resume, resume_eta, resume_count = self.burst(
                padded, grid[ahead] + 1, eta_after + 2 * first_tail - late, next_count, first_tail, found,
                2 * first_tail - late + ahead + 1)

            centre_time = times[found.centre]
            complete = resume is not None
            detection = Detection(found, centre_time, centre_time - found.delta * sps, first_tail,
                                  first_time, carrier.mismatches, carrier.confirmed, carrier.abandoned,
                                  complete, resume if complete else padded.size - 3)
            if self.track and carrier.confirmed and complete:
                detection.points = points
                detection.packets, detection.ok, bits = decode_burst(
                    soft_values(points, self.modulation), self.packets, self.rate, self.modulation, True)
                if self.keep_bits:
                    detection.bits = bits
            detections.append(detection)
            if not complete:
                break
            sample, eta, count = resume, resume_eta, resume_count
        return detections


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


def decode_burst(soft, packets, rate, modulation, bits=False):
    """Soft code bits of a payload (fill included) to packets and RS flags,
    and the decoded bits where asked."""
    periods = -(-(btx.PACKET_BITS * packets + btx.TERMINATION_STEPS) // btx.PERIOD_STEPS[rate])
    code_bits = periods * btx.PERIOD_BITS[rate]
    x, y, _, _ = fr.depuncture(np.asarray(soft[:code_bits], dtype=float), rate)
    info = viterbi_terminated(x, y)
    stream = fr.bits_to_bytes(info[:packets * btx.PACKET_BITS])
    words = inv.descramble(stream).reshape(packets, fr.CODEWORD_BYTES)
    decoded, ok = fr.rs_decode(words)
    decoded[:, 0] = np.where(decoded[:, 0] == fr.SYNC_BYTE_INVERTED, fr.SYNC_BYTE, decoded[:, 0])
    return (decoded, ok, info) if bits else (decoded, ok)


# ----------------------------------------------------------------------------
# Receiver of one burst carrier
# ----------------------------------------------------------------------------
class BurstReceiver:
    """Matched filter and burst demodulator at an even number of samples per
    symbol, with the loops set for a burst of unit level."""

    def __init__(self, modulation, rate, packets, rolloff=0.35, sps=btx.SAMPLES_PER_SYMBOL,
                 threshold=RESET_THRESHOLD, confirm=RESET_CONFIRM, track=True):
        self.modulation = modulation
        self.rate = rate
        self.packets = packets
        self.sps = sps
        self.taps = btx.matched_taps(rolloff, sps)
        # unit-energy taps put a unit-level point at radius sqrt(sps)
        self.loops = nominal_loops(modulation, sps, math.sqrt(sps), rolloff)
        self.loops.threshold = threshold
        self.loops.confirm = confirm
        self.demodulator = BurstDemodulator(self.loops, modulation, rate, packets, track)
        self.payload = self.demodulator.payload

    def matched(self, stream):
        return signal.oaconvolve(stream, self.taps, mode="same")

    def run(self, stream, filtered=None):
        output = self.matched(stream) if filtered is None else filtered
        self.output = output
        return self.demodulator.run(output)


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
