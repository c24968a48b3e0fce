# ============================================================================
# svk_receiver.py : double-precision receiver with the block's plan
# ============================================================================

import math

import numpy as np
from scipy import signal

import svk_filters as flt
import svk_framing as fr

ACQ_POINTS = 1024
ACQ_POWER = {"BPSK": 2, "QPSK": 4, "OQPSK": 4, "8PSK": 8}
# an 8PSK peak this close to the fold takes its sign from the fourth-power correlation
ACQ_FOLD_BINS = 2

# 8PSK decision point, Costas constants and max-log soft values
PSK8_COS = math.cos(math.pi / 8)
PSK8_SIN = math.sin(math.pi / 8)
SOFT_A = 2 * PSK8_SIN
SOFT_B = PSK8_COS - PSK8_SIN
PSK8_LOCK_SLOPE = 5.0

# OQPSK quarter-turn score limit and timing hold level, in units of the AGC reference
TURN_LIMIT = 16
TURN_HOLD = 4


# ----------------------------------------------------------------------------
# Tuner and filter chain
# ----------------------------------------------------------------------------
def tune(stream, nco_word):
    n = np.arange(stream.size, dtype=np.float64)
    phase = 2 * np.pi * ((n * nco_word) % 2 ** 32) / 2 ** 32
    return stream * np.exp(-1j * phase)


def cic(x, ratio, stages=flt.CIC_STAGES):
    h = np.ones(ratio)
    for _ in range(stages - 1):
        h = np.convolve(h, np.ones(ratio))
    return signal.upfirdn(h / ratio ** stages, x, up=1, down=ratio)


def filter_chain(stream, settings):
    x = tune(stream, settings.nco_word)
    x = cic(x, settings.ratio)
    for h in settings.quantized["halfbands"]:
        x = signal.upfirdn(h, x, up=1, down=2)
    x = signal.lfilter(settings.quantized["compensator"], 1.0, x)
    return signal.lfilter(settings.quantized["matched"], 1.0, x)


# ----------------------------------------------------------------------------
# Acquisition
# ----------------------------------------------------------------------------
def acquire(on_time, modulation, frames, settle=0, mids=None):
    """Peak bin of the accumulated spectrum of the nonlinearity of K frames of
    on-time symbols, starting after the settle items. Returns the phase
    increment per symbol in cycles, the bin and the spectrum in FFT order.

    8PSK takes the eighth power, and near the fold the sign of the correlation
    of the fourth powers of each mid interpolant (mids[j + 1], half a symbol
    later) and its on-time symbol chooses the alias."""
    power = ACQ_POWER[modulation]
    spectrum = np.zeros(ACQ_POINTS)
    correlation = 0.0
    for frame in range(frames):
        first = settle + frame * ACQ_POINTS
        block = on_time[first:first + ACQ_POINTS] ** power
        spectrum += np.abs(np.fft.fft(block)) ** 2
        if modulation == "8PSK":
            later = mids[first + 1:first + ACQ_POINTS + 1] ** 4
            correlation += np.sum((later * np.conj(on_time[first:first + ACQ_POINTS] ** 4)).imag)
    k = int(np.argmax(spectrum))
    k = k - ACQ_POINTS if k >= ACQ_POINTS // 2 else k
    if modulation == "8PSK":
        edge = ACQ_POINTS // 2 - ACQ_FOLD_BINS
        if k >= edge and correlation < 0:
            k -= ACQ_POINTS
        elif k <= -edge and correlation > 0:
            k += ACQ_POINTS
    return k / (ACQ_POINTS * power), k, spectrum


# ----------------------------------------------------------------------------
# Timing and carrier recovery
# ----------------------------------------------------------------------------
def farrow(x, base, mu):
    """Cubic Lagrange interpolant between x[base] and x[base + 1] at fraction mu."""
    xm1, x0, x1, x2 = x[base - 1], x[base], x[base + 1], x[base + 2]
    c3 = (x2 - xm1) / 6 + (x0 - x1) / 2
    c2 = (x1 + xm1) / 2 - x0
    c1 = x1 - x0 - c2 - c3
    return ((c3 * mu + c2) * mu + c1) * mu + x0


class Loops:
    """Loop parameters in natural units, from the register fields of a carrier."""

    def __init__(self, fields, step_word, recip_word):
        self.step = step_word / 2 ** 23
        self.recip = recip_word / 2 ** 16
        self.timing_kp = fields[("TIMING_GAIN", "KP")] / 2 ** 16
        self.timing_ki = fields[("TIMING_GAIN", "KI")] / 2 ** 20
        self.carrier_kp = fields[("CARRIER_GAIN", "KP")] / 2 ** 16
        self.carrier_ki = fields[("CARRIER_GAIN", "KI")] / 2 ** 22
        self.reference = fields[("AGC", "REFERENCE")] / 2 ** 15
        self.agc_step = 2.0 ** -fields[("AGC", "SHIFT")]
        self.lock_threshold = fields[("LOCK", "THRESHOLD")] / 2 ** 15
        self.lock_window = 2 ** fields[("LOCK", "LOCK_WINDOW_LOG2")]
        self.mer_window = 2 ** fields[("LOCK", "MER_WINDOW_LOG2")]
        self.acq_frames = fields[("ACQUISITION", "FRAMES")]
        self.acq_settle = fields[("ACQUISITION", "SETTLE")]
        self.lock_timeout = fields[("CARRIER_TIMEOUT", "TIMEOUT")] * 256


TIMING_LOOP_DELAY = 7

# The block's MER sums add floor(x / 2^16) of the squared decision terms, with
# the decision point in 2^15 units of the model's full scale. Above about 30 dB
# the floor alone raises the block's MER by more than the test tolerance, so
# the model sums its windows with the same arithmetic.
MER_TERM_SCALE = 2.0 ** 30 / 2 ** 16


def sgn(value):
    return 1.0 if value >= 0 else -1.0


def psk8_point(i, q):
    """Index k of the nearest 8PSK point, the one at (2k + 1) pi/8."""
    octant = 0 if abs(i) >= abs(q) else 1
    if i >= 0 and q >= 0:
        return octant
    if i < 0 <= q:
        return 3 - octant
    if i < 0 and q < 0:
        return 4 + octant
    return 7 - octant


def psk8_triple(i, q):
    """Max-log soft values (s0, s1, s2) of c0, c1 and c2, positive for a 0."""
    s0 = SOFT_A * q + SOFT_B * sgn(q) * max(0.0, abs(q) - abs(i))
    s1 = SOFT_A * i + SOFT_B * sgn(i) * max(0.0, abs(i) - abs(q))
    s2 = SOFT_B * (abs(i) - abs(q))
    return s0, s1, s2


def psk8_soft(i, q):
    """T0 from the point and T45 from the point turned by -45 degrees."""
    turned = complex(i, q) * complex(math.cos(math.pi / 4), -math.sin(math.pi / 4))
    return psk8_triple(i, q) + psk8_triple(turned.real, turned.imag)


class CarrierLoop:
    """Carrier recovery of one carrier, per item, in the order of the specification."""

    def __init__(self, loops, modulation):
        self.loops = loops
        self.modulation = modulation
        self.phase = 0.0
        self.frequency = 0.0
        self.gain = 1.0
        self.held = True
        self.locked = False
        self.lock_sum = 0.0
        self.lock_count = 0
        self.previous_on = 0j
        self.previous_mid = 0j
        self.items = 0
        self.mer_error = 0.0
        self.mer_signal = 0.0
        self.mer_count = 0
        self.windows = []
        self.decisions = []
        self.lock_item = None
        self.timer = None
        self.request = False
        self.lock_losses = 0
        self.score = 0.0
        self.turns = []
        self.soft = []

    def preload(self, cycles):
        self.frequency = cycles
        self.score = 0.0
        self.held = False
        self.locked = False
        self.lock_sum = 0.0
        self.lock_count = 0
        self.timer = 0

    def item(self, mid, on_time):
        """Processes one item; returns the OQPSK timing error."""
        loops = self.loops
        mid = mid * self.gain
        on_time = on_time * self.gain
        on_rotated = on_time * np.exp(-2j * np.pi * self.phase)
        mid_rotated = mid * np.exp(-2j * np.pi * (self.phase - self.frequency / 2))
        timing_error = (mid_rotated.real * (self.previous_on.real - on_rotated.real)
                        + self.previous_on.imag * (self.previous_mid.imag - mid_rotated.imag))
        first = self.items == 0
        if self.modulation == "OQPSK":
            d_i, d_q = self.previous_on.real, mid_rotated.imag
        else:
            d_i, d_q = on_rotated.real, on_rotated.imag
        if self.modulation == "OQPSK" and not first:
            # quarter-turn score against the decision point turned by a quarter cycle
            turned_i, turned_q = self.previous_on.imag, mid_rotated.real
            metric = 2 * min(abs(d_i), abs(d_q)) - max(abs(d_i), abs(d_q))
            turned = 2 * min(abs(turned_i), abs(turned_q)) - max(abs(turned_i), abs(turned_q))
            score = min(max(self.score + turned - metric, 0.0), TURN_LIMIT * loops.reference)
        else:
            score = 0.0
        self.previous_on, self.previous_mid = on_rotated, mid_rotated
        self.items += 1
        if self.modulation == "OQPSK" and first:
            return timing_error
        if self.locked and score > TURN_HOLD * loops.reference:
            timing_error = 0.0

        point = None
        if self.modulation == "8PSK":
            point = fr.PSK8_POINTS[psk8_point(d_i, d_q)]
            error = d_q * point.real - d_i * point.imag
        elif self.modulation == "BPSK":
            error = d_q * sgn(d_i)
        else:
            error = d_q * sgn(d_i) - d_i * sgn(d_q)
        if self.held:
            self.phase += self.frequency
        else:
            self.frequency += loops.carrier_ki * error
            self.phase += self.frequency + loops.carrier_kp * error
        if self.locked and score >= TURN_LIMIT * loops.reference:
            self.phase += 0.25
            self.turns.append(self.items)
            score = 0.0
        self.score = score

        if self.modulation == "8PSK":
            # projection on the decided point, so the point settles at radius A
            magnitude = d_i * point.real + d_q * point.imag
        elif self.modulation == "BPSK":
            magnitude = abs(d_i)
        else:
            magnitude = (abs(d_i) + abs(d_q)) / 2
        self.gain = min(max(self.gain + loops.agc_step * (loops.reference - magnitude), 0.0), 16.0)

        if not self.held:
            if self.modulation == "8PSK":
                self.lock_sum += magnitude - PSK8_LOCK_SLOPE * abs(error)
            elif self.modulation == "BPSK":
                self.lock_sum += abs(d_i) - abs(d_q)
            else:
                self.lock_sum += 2 * min(abs(d_i), abs(d_q)) - max(abs(d_i), abs(d_q))
            self.lock_count += 1
            if self.lock_count == loops.lock_window:
                mean = self.lock_sum / loops.lock_window
                if not self.locked and mean >= loops.lock_threshold:
                    self.locked = True
                    if self.lock_item is None:
                        self.lock_item = self.items
                elif self.locked and mean < loops.lock_threshold / 2:
                    self.locked = False
                    self.lock_losses += 1
                    self.held = True
                self.lock_sum = 0.0
                self.lock_count = 0

        # lock timer from the preload: no lock in time holds the loop and asks
        # for acquisition again
        if self.timer is not None:
            self.timer += 1
            if self.locked:
                self.timer = None
            elif loops.lock_timeout and self.timer == loops.lock_timeout:
                self.timer = None
                self.held = True
                self.request = True

        if self.modulation == "8PSK":
            ideal_i = loops.reference * point.real
            ideal_q = loops.reference * point.imag
        else:
            ideal_q = 0.0 if self.modulation == "BPSK" else loops.reference * sgn(d_q)
            ideal_i = loops.reference * sgn(d_i)
        self.mer_error += math.floor(((d_i - ideal_i) ** 2 + (d_q - ideal_q) ** 2)
                                     * MER_TERM_SCALE)
        self.mer_signal += math.floor((ideal_i ** 2 + ideal_q ** 2) * MER_TERM_SCALE)
        self.mer_count += 1
        if self.mer_count == loops.mer_window:
            self.windows.append((self.items, self.mer_error, self.mer_signal))
            self.mer_error = self.mer_signal = 0.0
            self.mer_count = 0
        if self.modulation == "8PSK":
            self.decisions.append(point)
            self.soft.append(psk8_soft(d_i, d_q))
        else:
            self.decisions.append(complex(sgn(d_i), 0.0 if self.modulation == "BPSK" else sgn(d_q)))
        return timing_error


def demodulate(samples, loops, modulation, preload_delay_items=0, job_item=0):
    """Timing recovery, acquisition and carrier recovery over matched-filter
    samples in units of full scale, following the loop equations and delays of
    the specification in double precision."""
    padded = np.concatenate([np.zeros(3, dtype=complex), samples])
    carrier = CarrierLoop(loops, modulation)
    eta = 0.0
    w = loops.step
    integrator = 0.0
    pending = []
    next_is_mid = True
    last_mid = 0j
    previous_on = 0j
    on_time = []
    mids = []
    # the 8PSK fold sign needs the mid interpolant of the item after the last symbol
    acq_extra = 1 if modulation == "8PSK" else 0
    # the first job takes items from job_item on, where it waits behind other carriers
    acq_start = job_item + loops.acq_settle
    acq_end = acq_start + loops.acq_frames * ACQ_POINTS
    preload_item = None
    result = {"bin": None, "cycles": None, "acquisitions": 0, "spectrum": None}
    for m in range(samples.size):
        while pending and pending[0][0] <= m:
            w = pending.pop(0)[1]
        d = eta - w
        count = 0 if d >= 0 else (1 if d >= -1 else 2)
        mus = [min(eta * loops.recip, 1.0 - 2 ** -16)]
        if count == 2:
            mus.append(min((eta + 1) * loops.recip, 1.0 - 2 ** -16))
        eta = d + count
        for mu in mus[:count]:
            # window x(m-3) .. x(m) is padded[m] .. padded[m + 3]
            value = farrow(padded, m + 1, mu)
            if next_is_mid:
                last_mid = value
                next_is_mid = False
                continue
            next_is_mid = True
            index = len(on_time)
            on_time.append(value)
            mids.append(last_mid)
            if index + 1 == acq_end + acq_extra:
                result["cycles"], result["bin"], result["spectrum"] = acquire(
                    np.array(on_time), modulation, loops.acq_frames, acq_start, np.array(mids))
                result["acquisitions"] += 1
                preload_item = index + 1 - acq_extra + preload_delay_items
            if preload_item is not None and index == preload_item:
                carrier.preload(result["cycles"])
            oqpsk_error = carrier.item(last_mid, value)
            if carrier.request:
                # the engine discards the settle items again before its frames
                carrier.request = False
                acq_start = index + 1 + loops.acq_settle
                acq_end = acq_start + loops.acq_frames * ACQ_POINTS
            if modulation == "OQPSK":
                error, closed = oqpsk_error, carrier.locked
            else:
                error = (last_mid.real * (previous_on.real - value.real)
                         + last_mid.imag * (previous_on.imag - value.imag))
                closed = True
            previous_on = value
            if closed:
                integrator += loops.timing_ki * error
                target = loops.step - loops.timing_kp * error - integrator
            else:
                integrator = 0.0
                target = loops.step
            pending.append((m + TIMING_LOOP_DELAY, min(max(target, 2 ** -23), 2.0)))
    return np.array(on_time), carrier, result


# ----------------------------------------------------------------------------
# Whole receiver
# ----------------------------------------------------------------------------
def align(decided, transmitted, modulation, max_delay=64):
    """Symbol error rate of the decisions against the transmitted symbols over
    the four rotations, the I/Q swap and the chain delay. The decisions lag the
    transmitted symbols. Returns (error rate, delay)."""
    best = (1.0, None)
    if modulation == "8PSK":
        return align_8psk(decided, transmitted, max_delay)
    rotations = [1j ** r for r in range(4)]
    streams = [decided]
    if modulation == "OQPSK":
        # a lock at plus or minus 90 degrees pairs Q of one symbol with I of the next
        streams.append(decided.imag[:-1] + 1j * decided.real[1:])
    for delay in range(max_delay):
        for stream in streams:
            received = stream[delay:]
            length = min(received.size, transmitted.size)
            if length < 100:
                return best
            for rotation in rotations:
                candidate = received[:length] * rotation
                swapped = np.conj(candidate) * 1j
                for trial in ([candidate] if modulation == "BPSK" else [candidate, swapped]):
                    errors = np.mean(trial != transmitted[:length])
                    if errors < best[0]:
                        best = (errors, delay)
    return best


def psk8_index(points):
    return np.mod(np.floor(np.angle(points) / (np.pi / 4)).astype(np.int64), 8)


def align_8psk(decided, transmitted, max_delay=64):
    """align() for 8PSK over the eight rotations, with and without conjugation."""
    best = (1.0, None)
    received_all, sent = psk8_index(decided), psk8_index(transmitted)
    for delay in range(max_delay):
        received = received_all[delay:]
        length = min(received.size, sent.size)
        if length < 100:
            return best
        for turn in range(8):
            for trial in ((received[:length] - turn) % 8, (7 - received[:length] - turn) % 8):
                errors = np.mean(trial != sent[:length])
                if errors < best[0]:
                    best = (errors, delay)
    return best


def psk8_symmetry(decided, transmitted, delay):
    """Symmetry conj x 8 + turn that takes the sent symbols to the decisions
    at the given delay: decision = sent, conjugated if conj, turned by turn x
    45 degrees."""
    received, sent = psk8_index(decided)[delay:], psk8_index(transmitted)
    length = min(received.size, sent.size)
    scores = []
    for symmetry in range(16):
        turn, conjugate = symmetry % 8, symmetry // 8
        image = ((7 - sent[:length]) if conjugate else sent[:length]) + turn
        scores.append(np.mean(received[:length] == image % 8))
    return int(np.argmax(scores))


class ModelRun:
    """Double-precision receiver run over one carrier of a stimulus stream."""

    def __init__(self, stream, settings, job_item=0):
        self.settings = settings
        modulation = settings.config["modulation"]
        self.loops = Loops(settings.fields, settings.timing_step, settings.timing_step_recip)
        engine_input = stream * settings.tuner_gain
        matched = filter_chain(engine_input, settings)
        gain = settings.output_gain() / 2 ** 18
        samples = matched * gain / 2 ** 15
        self.on_time, self.carrier, acquisition = demodulate(
            samples, self.loops, modulation, settings.preload_delay_items(), job_item)
        self.bin = acquisition["bin"]
        self.spectrum = acquisition["spectrum"]
        self.frequency = acquisition["cycles"]
        self.acquisitions = acquisition["acquisitions"]
        self.decided = np.array(self.carrier.decisions)
        self.soft = np.array(self.carrier.soft)
        self.lock_item = self.carrier.lock_item
        self.lock_losses = self.carrier.lock_losses

    def mer_windows(self, count):
        """MER over the first count complete windows that start after lock."""
        if self.lock_item is None:
            return None
        size = self.loops.mer_window
        chosen = [w for w in self.carrier.windows if w[0] - size >= self.lock_item][:count]
        if len(chosen) < count:
            return None
        return 10 * np.log10(sum(w[2] for w in chosen) / sum(w[1] for w in chosen))
