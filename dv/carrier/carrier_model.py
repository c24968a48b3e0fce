"""Bit-exact model of svk_carrier."""

import math

BPSK, QPSK, OQPSK, PSK8 = 0, 1, 2, 3
PHASE_MASK = (1 << 32) - 1
GAIN_ONE = 1 << 20
GAIN_MAX = (1 << 24) - 1
# quarter-turn score limit and timing hold level as shifts of the AGC reference
TURN_LIMIT_SHIFT = 4
TURN_HOLD_SHIFT = 2
QUARTER_TURN = 1 << 30
TABLE_BITS = 10
SEED_BITS = 6
INITIAL_SCALE = (65536, 3)
ACQUIRE, PULL_IN, LOCKED = 0, 1, 2
# 8PSK weights, round(4096 x): cos(pi/8), sin(pi/8), 2 sin(pi/8), cos(pi/8) - sin(pi/8)
COS8, SIN8, CHORD8, DIFF8 = 3784, 1567, 3135, 2217
PHASE_ERROR_LIMIT = 17736
# burst positions, the tail symbol that carries the preloads and the last tail symbol
NONE, TAIL, PAYLOAD = 0, 1, 2
FIRST_TAIL, LAST_TAIL, COUNTED_TAIL = 15, 31, 16
UNIQUE_WORD = 64


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def signed32(value):
    value &= PHASE_MASK
    return value - (1 << 32) if value >> 31 else value


def preamble_signs():
    """s(k), k = 0 to 95, from the differential m-sequence with generator 1 + x + x^6."""
    bits = [0, 1, 1, 1, 1, 1]
    while len(bits) < 95:
        bits.append(bits[-1] ^ bits[-6])
    signs = [1]
    for bit in bits:
        signs.append(signs[-1] * (1 - 2 * bit))
    return signs


SIGNS = preamble_signs()


def sine_table():
    quarter = 1 << (TABLE_BITS - 2)
    return [int(math.floor(16384 * math.sin(math.pi / 2 * (k + 0.5) / quarter) + 0.5)) for k in range(quarter)]


SINE = sine_table()


def cos_sin(phase):
    """Table cosine and sine at the centre of the phase's 10-bit interval, scaled by 2^14."""
    index = (phase >> 22) & 1023
    quadrant, offset = index >> 8, index & 255
    s, c = SINE[offset], SINE[255 - offset]
    return [(c, s), (-s, c), (-c, -s), (s, -c)][quadrant]


def derotate(point, phase):
    c, s = cos_sin(phase)
    i, q = point
    return (sat((i * c + q * s + (1 << 13)) >> 14, 16), sat((q * c - i * s + (1 << 13)) >> 14, 16))


def seed(index):
    return int(math.floor(65536 / (1 + (index + 0.5) / 64) + 0.5))


def reciprocal(noise):
    """Soft scale (mantissa, shift) for step max(noise / 2, 1)."""
    step = max(noise >> 1, 1)
    shift = 16 - step.bit_length()
    mantissa = step << shift
    x0 = seed((mantissa >> 9) & 63)
    product = mantissa * x0
    correction = ((1 << 32) - product) >> 15
    return (x0 * correction) >> 16, shift


def soft(value, scale, width):
    mantissa, shift = scale
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, (value * mantissa) >> (31 - shift)))


def sign(value):
    return 1 if value >= 0 else -1


def decided_point(d_i, d_q):
    """Nearest 8PSK point in weight units; a tie goes to the point nearer the I axis."""
    if abs(d_i) >= abs(d_q):
        return sign(d_i) * COS8, sign(d_q) * SIN8
    return sign(d_i) * SIN8, sign(d_q) * COS8


def triple(x, z, alpha, beta):
    """Soft triple (s0, s1, s2) of an in-phase value x and a quadrature value z."""
    s0 = (alpha * z + beta * sign(z) * max(0, abs(z) - abs(x))) >> 12
    s1 = (alpha * x + beta * sign(x) * max(0, abs(x) - abs(z))) >> 12
    s2 = (beta * (abs(x) - abs(z))) >> 12
    return [s0, s1, s2]


def soft_inputs(modulation, d_i, d_q):
    """Six pre-scale values w of a decision, by slot."""
    if modulation == PSK8:
        return triple(d_i, d_q, CHORD8, DIFF8) + triple(d_i + d_q, d_q - d_i, DIFF8, SIN8)
    return [d_i, 0 if modulation == BPSK else d_q, 0, 0, 0, 0]


class CarrierContext:
    def __init__(self, cfg, soft_width):
        self.cfg = cfg
        self.soft_width = soft_width
        self.phase = 0
        self.freq = 0
        self.gain = GAIN_ONE
        self.state = ACQUIRE
        self.decoding = False
        self.lock_sum = 0
        self.lock_count = 0
        self.err_acc = 0
        self.sig_acc = 0
        self.noise_acc = 0
        self.mer_count = 0
        self.have_prev = False
        self.prev_on = (0, 0)
        self.prev_mid_q = 0
        self.scale = INITIAL_SCALE
        self.pending = None
        self.timer_count = 0
        self.turn_score = 0
        self.running = False
        self.burst_lock = False
        self.mismatches = 0

    @property
    def locked(self):
        return self.state == LOCKED or self.burst_lock

    @property
    def timing_lock(self):
        """Closes the OQPSK timing loop: locked, or in pull-in while decoding."""
        return self.state == LOCKED or (self.state == PULL_IN and self.decoding)

    def preload(self, frequency):
        self.pending = frequency & PHASE_MASK

    def step(self, mid, on_time):
        """One item. Returns dict with soft, timing_error, events, mer."""
        cfg = self.cfg
        out = {"soft": None, "timing_error": None, "mer": None, "lock_rise": False, "lock_lost": False,
               "timer": False, "preloaded": False}
        if self.pending is not None:
            self.freq = self.pending
            self.state = PULL_IN
            self.lock_sum = 0
            self.lock_count = 0
            self.timer_count = 0
            self.turn_score = 0
            self.pending = None
            out["preloaded"] = True
        state = self.state
        held = state == ACQUIRE
        g16 = self.gain >> 8

        def agc(point):
            return (sat((point[0] * g16) >> 12, 16), sat((point[1] * g16) >> 12, 16))

        phase_mid = (self.phase - (signed32(self.freq) >> 1)) & PHASE_MASK
        on_d = derotate(agc(on_time), self.phase)
        mid_d = derotate(agc(mid), phase_mid)
        modulation = cfg["modulation"]
        if modulation == OQPSK:
            decide = self.have_prev
            d_i, d_q = self.prev_on[0], mid_d[1]
            total = mid_d[0] * (self.prev_on[0] - on_d[0]) + self.prev_on[1] * (self.prev_mid_q - mid_d[1])
            out["timing_error"] = sat(total >> 15, 16)
        else:
            decide = True
            d_i, d_q = on_d

        phase_next = (self.phase + self.freq) & PHASE_MASK
        out["quarter_turn"] = False
        if decide:
            if modulation == BPSK:
                error = sat(d_q * sign(d_i), 16)
                amplitude = abs(d_i)
                metric = abs(d_i) - abs(d_q)
            elif modulation == PSK8:
                p_i, p_q = decided_point(d_i, d_q)
                error = (d_q * p_i - d_i * p_q) >> 12
                assert abs(error) <= PHASE_ERROR_LIMIT
                amplitude = (d_i * p_i + d_q * p_q) >> 12
                metric = amplitude - 5 * abs(error)
            else:
                error = sat(d_q * sign(d_i) - d_i * sign(d_q), 16)
                amplitude = (abs(d_i) + abs(d_q)) >> 1
                metric = 2 * min(abs(d_i), abs(d_q)) - max(abs(d_i), abs(d_q))
            if not held:
                self.freq = (self.freq + ((cfg["ki"] * error) >> 5)) & PHASE_MASK
                phase_next = (self.phase + self.freq + ((cfg["kp"] * error) << 1)) & PHASE_MASK

            # quarter turn: the OQPSK decision point turned by 90 degrees scores better
            if modulation == OQPSK:
                t_i, t_q = abs(self.prev_on[1]), abs(mid_d[0])
                turned = 2 * min(t_i, t_q) - max(t_i, t_q)
                limit = cfg["agc_reference"] << TURN_LIMIT_SHIFT
                score = min(max(self.turn_score + turned - metric, 0), limit)
                if state == LOCKED and score > cfg["agc_reference"] << TURN_HOLD_SHIFT:
                    out["timing_error"] = 0
                if state == LOCKED and score == limit:
                    out["quarter_turn"] = True
                    phase_next = (phase_next + QUARTER_TURN) & PHASE_MASK
                    score = 0
                self.turn_score = score
            ref = cfg["agc_reference"]
            self.gain = max(0, min(GAIN_MAX, self.gain + (((ref - amplitude) << 5) >> cfg["agc_shift"])))
            out["gain"] = self.gain

            if modulation == PSK8:
                ideal_i = sign(p_i) * ((ref * abs(p_i)) >> 12)
                ideal_q = sign(p_q) * ((ref * abs(p_q)) >> 12)
            else:
                ideal_i = ref if d_i >= 0 else -ref
                ideal_q = 0 if modulation == BPSK else (ref if d_q >= 0 else -ref)
            err_i, err_q = d_i - ideal_i, d_q - ideal_q
            out["decision"] = (d_i, d_q)
            out["raw"] = soft_inputs(modulation, d_i, d_q)
            out["metric"] = metric
            out["error"] = error
            out["amplitude"] = amplitude
            out["soft"] = tuple(soft(w, self.scale, self.soft_width) for w in out["raw"])

            self.err_acc = min(PHASE_MASK, self.err_acc + ((err_i * err_i + err_q * err_q) >> 16))
            self.sig_acc = min(PHASE_MASK, self.sig_acc + ((ideal_i * ideal_i + ideal_q * ideal_q) >> 16))
            self.noise_acc = min(PHASE_MASK, self.noise_acc + abs(err_i) + abs(err_q))
            self.mer_count += 1
            if self.mer_count == 1 << cfg["mer_window_log2"]:
                noise = min(0xFFFF, self.noise_acc >> (cfg["mer_window_log2"] + 1))
                out["mer"] = (self.err_acc, self.sig_acc, noise)
                self.scale = reciprocal(noise)
                self.err_acc = self.sig_acc = self.noise_acc = self.mer_count = 0

            if not held:
                self.lock_sum += metric
                self.lock_count += 1
                if self.lock_count == 1 << cfg["lock_window_log2"]:
                    mean = self.lock_sum >> cfg["lock_window_log2"]
                    if state == LOCKED and mean < (cfg["lock_threshold"] >> 1):
                        self.state = PULL_IN if self.decoding else ACQUIRE
                        out["lock_lost"] = True
                    elif state == PULL_IN and mean >= cfg["lock_threshold"]:
                        self.state = LOCKED
                        out["lock_rise"] = True
                    self.lock_sum = 0
                    self.lock_count = 0

            # lock timer: 256 pull-in decisions without decoding per unit of lock_timeout
            timeout = cfg.get("lock_timeout", 0)
            if state == PULL_IN and not self.decoding and timeout:
                self.timer_count += 1
                if not out["lock_rise"] and self.timer_count == timeout << 8:
                    self.state = ACQUIRE
                    out["timer"] = True
            else:
                self.timer_count = 0
        self.phase = phase_next
        self.prev_on = on_d
        self.prev_mid_q = mid_d[1]
        self.have_prev = True
        out["locked"] = self.locked
        out["request"] = state != ACQUIRE and self.state == ACQUIRE
        return out

    def burst_step(self, mid, on_time, position):
        """One item of a burst carrier; position holds kind, index, first, last and the preloads."""
        cfg = self.cfg
        out = {"soft": None, "timing_error": None, "mer": None, "lock_rise": False, "lock_lost": False,
               "timer": False, "preloaded": False, "quarter_turn": False, "request": False,
               "confirmed": False, "abandoned": False, "start": False, "end": False, "error": None}
        kind, index = position["kind"], position["index"]
        if kind == NONE:
            out["locked"] = self.locked
            return out
        if position["first"]:
            if kind != TAIL or index != FIRST_TAIL:
                self.running = False
                self.burst_lock = False
                out["abandoned"] = True
                out["locked"] = self.locked
                return out
            self.freq = position["frequency"] & PHASE_MASK
            self.phase = (position["phase"] + 16 * self.freq) & PHASE_MASK
            self.gain = position["gain"]
            self.scale = reciprocal(position["noise"])
            self.mismatches = 0
            self.running = True
            self.burst_lock = False
        elif not self.running:
            out["locked"] = self.locked
            return out

        tail = kind == TAIL
        burst_gains = tail or index < cfg["burst_gear"]
        kp = cfg["burst_kp"] if burst_gains else cfg["kp"]
        ki = cfg["burst_ki"] if burst_gains else cfg["ki"]
        g16 = self.gain >> 8
        d_i, d_q = derotate((sat((on_time[0] * g16) >> 12, 16), sat((on_time[1] * g16) >> 12, 16)), self.phase)
        modulation = cfg["modulation"]
        ref = cfg["agc_reference"]

        if tail:
            s = SIGNS[UNIQUE_WORD + index]
            if modulation == BPSK:
                error = sat(s * d_q, 16)
                amplitude = abs(d_i)
            elif modulation == PSK8:
                known = (s * COS8, s * SIN8)
                error = (d_q * known[0] - d_i * known[1]) >> 12
                amplitude = (d_i * known[0] + d_q * known[1]) >> 12
            else:
                error = sat(s * (d_q - d_i), 16)
                amplitude = (abs(d_i) + abs(d_q)) >> 1
            if index >= COUNTED_TAIL:
                if modulation == PSK8:
                    decided = decided_point(d_i, d_q)
                    wrong = decided != known
                elif modulation == BPSK:
                    wrong = sign(d_i) != s
                else:
                    wrong = sign(d_i) != s or sign(d_q) != s
                self.mismatches += int(wrong)
        else:
            if modulation == BPSK:
                error = sat(d_q * sign(d_i), 16)
                amplitude = abs(d_i)
                metric = abs(d_i) - abs(d_q)
            elif modulation == PSK8:
                p_i, p_q = decided_point(d_i, d_q)
                error = (d_q * p_i - d_i * p_q) >> 12
                amplitude = (d_i * p_i + d_q * p_q) >> 12
                metric = amplitude - 5 * abs(error)
            else:
                error = sat(d_q * sign(d_i) - d_i * sign(d_q), 16)
                amplitude = (abs(d_i) + abs(d_q)) >> 1
                metric = 2 * min(abs(d_i), abs(d_q)) - max(abs(d_i), abs(d_q))
        out["error"] = error
        out["amplitude"] = amplitude

        self.freq = (self.freq + ((ki * error) >> 5)) & PHASE_MASK
        self.phase = (self.phase + self.freq + ((kp * error) << 1)) & PHASE_MASK
        self.gain = max(0, min(GAIN_MAX, self.gain + (((ref - amplitude) << 5) >> cfg["agc_shift"])))

        if tail:
            if index == LAST_TAIL:
                if self.mismatches > cfg["burst_confirm"]:
                    self.running = False
                    out["abandoned"] = True
                else:
                    out["lock_rise"] = not self.burst_lock
                    self.burst_lock = True
                    out["confirmed"] = True
            out["locked"] = self.locked
            return out

        if index == 0:
            self.err_acc = self.sig_acc = self.noise_acc = self.mer_count = 0
        if modulation == PSK8:
            ideal_i = sign(p_i) * ((ref * abs(p_i)) >> 12)
            ideal_q = sign(p_q) * ((ref * abs(p_q)) >> 12)
        else:
            ideal_i = ref if d_i >= 0 else -ref
            ideal_q = 0 if modulation == BPSK else (ref if d_q >= 0 else -ref)
        err_i, err_q = d_i - ideal_i, d_q - ideal_q
        out["decision"] = (d_i, d_q)
        out["raw"] = soft_inputs(modulation, d_i, d_q)
        out["metric"] = metric
        out["soft"] = tuple(soft(w, self.scale, self.soft_width) for w in out["raw"])
        out["start"] = index == 0
        out["end"] = position["last"]
        self.err_acc = min(PHASE_MASK, self.err_acc + ((err_i * err_i + err_q * err_q) >> 16))
        self.sig_acc = min(PHASE_MASK, self.sig_acc + ((ideal_i * ideal_i + ideal_q * ideal_q) >> 16))
        self.noise_acc = min(PHASE_MASK, self.noise_acc + abs(err_i) + abs(err_q))
        self.mer_count += 1
        if self.mer_count == 1 << cfg["mer_window_log2"]:
            noise = min(0xFFFF, self.noise_acc >> (cfg["mer_window_log2"] + 1))
            out["mer"] = (self.err_acc, self.sig_acc, noise)
            self.scale = reciprocal(noise)
            self.err_acc = self.sig_acc = self.noise_acc = self.mer_count = 0
        if position["last"]:
            self.running = False
            self.burst_lock = False
        out["locked"] = self.locked
        return out
