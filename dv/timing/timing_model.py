"""Bit-exact model of svk_timing and a shaped-symbol source for its tests."""

import numpy as np

LOOP_DELAY = 7          # samples from an on-time strobe to its step change
ONE = 1 << 23           # 1.0 in U1.23
STEP_MAX = (1 << 24) - 1
SIXTH = 43691           # round(2^18 / 6)
BPSK, QPSK, OQPSK = 0, 1, 2

# Burst mode
WAITING, TAIL, PAYLOAD = 0, 1, 2            # burst state, also the position kind
ETA_LIMIT = 1 << 28                         # eta is U5.23 once a step has landed
TAIL_SYMBOLS = 32
FIRST_TAIL = 15
NO_POSITION = (0, 0, 0, 0, (0, 0, 0, 0))    # kind, index, first, last, preload


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def farrow(window, mu):
    """Cubic Lagrange interpolant between window[1] and window[2]."""
    xm1, x0, x1, x2 = window
    a3 = (x2 - xm1) + 3 * (x0 - x1)
    b2 = 3 * (x1 + xm1 - 2 * x0)
    a1 = 6 * x1 - 3 * x0 - 2 * xm1 - x2
    t1 = b2 + ((mu * a3) >> 16)
    t2 = a1 + ((mu * t1) >> 16)
    u = (mu * t2) >> 16
    return sat(x0 + ((u * SIXTH + (1 << 17)) >> 18), 16)


def gardner(prev_on, mid, on_time):
    total = mid[0] * (prev_on[0] - on_time[0]) + mid[1] * (prev_on[1] - on_time[1])
    return sat(total >> 15, 16)


class TimingLoop:
    """Loop filter shared with the OQPSK feedback path."""

    def __init__(self, step, kp, ki):
        self.step, self.kp, self.ki = step, kp, ki
        self.integrator = 0

    def update(self, error, closed=True, gains=None):
        kp, ki = gains if gains is not None else (self.kp, self.ki)
        if closed:
            self.integrator = sat(self.integrator + ki * error, 32)
            offset = ((kp * error) >> 8) + (self.integrator >> 12)
        else:
            offset = self.integrator >> 12
        return max(1, min(STEP_MAX, self.step - offset))


def burst_step(count, tau0):
    """Timing step for a hand-off whose next open-loop interpolant has this count.

    Returns (a, t1, delta), with a and delta in 2^-16 interpolant."""
    a = ((((count + 1) % 256) << 16) - tau0) % (1 << 24)
    if a >= 1 << 23:
        a -= 1 << 24
    t1 = max(FIRST_TAIL, -((-a) >> 17))
    return a, t1, t1 * (1 << 17) - a


class BurstSettings:
    """Burst fields of the active set that timing recovery reads."""

    def __init__(self, symbols, gear, kp, ki):
        self.symbols, self.gear, self.kp, self.ki = symbols, gear, kp, ki


class TimingCarrier:
    """One carrier's timing context, fed one matched-filter sample at a time."""

    def __init__(self, step, recip, kp, ki, modulation, burst=None):
        self.loop = TimingLoop(step, kp, ki)
        self.recip = recip
        self.modulation = modulation
        self.eta = 0
        self.step = step
        self.window = [(0, 0)] * 3
        self.on_time_next = False
        self.pending_mid = (0, 0)
        self.prev_on = (0, 0)
        self.count = 0
        self.schedule = {}      # sample index -> step taking effect there
        self.reserved = []      # sample indices awaiting an external error
        # Burst mode
        self.burst = burst
        self.state = WAITING
        self.interpolants = 0   # count n of the next interpolant, mod 256
        self.symbol = 0         # tail or payload index of the next item
        self.handoff = None     # (tau0, preload) until the next sample
        self.abandon_pending = False
        self.finish = False
        self.first_pending = False
        self.preload = (0, 0, 0, 0)
        self.tokens = []        # to svk_burst: ("I", on_time, count, i, q) and ("R",) for rearm
        self.states = []        # burst state after every change
        self.positions = []     # positions of the items of the last push
        self.steps = []         # (a, t1, delta) of every step

    def mu(self, eta):
        return min((eta * self.recip) >> 23, 0xFFFF)

    # ------------------------------------------------------------------------
    # Burst events, each applied at the next sample of the carrier
    # ------------------------------------------------------------------------
    def take_handoff(self, tau0, preload):
        """Hand-off item of the current epoch. Returns False when it is dropped."""
        if self.burst is None or self.state != WAITING or self.handoff is not None:
            return False
        self.handoff = (tau0, preload)
        return True

    def take_abandon(self):
        if self.burst is not None:
            self.abandon_pending = True

    def set_state(self, state):
        if state != self.state:
            self.states.append(state)
        self.state = state

    def open_loop(self):
        self.loop.integrator = 0
        self.schedule.clear()
        self.step = self.loop.step

    def burst_events(self):
        leave = self.finish
        if self.abandon_pending:
            self.abandon_pending = False
            leave = leave or self.state != WAITING
        if leave:
            self.finish = False
            self.first_pending = False
            self.set_state(WAITING)
            self.open_loop()
            self.tokens.append(("R",))
        if self.handoff is not None:
            tau0, self.preload = self.handoff
            self.handoff = None
            a, t1, delta = burst_step(self.interpolants, tau0)
            self.steps.append((a, t1, delta))
            self.eta += 128 * delta
            assert self.eta < ETA_LIMIT, "hand-off outside the U5.23 range of eta"
            self.open_loop()
            self.prev_on = (0, 0)
            self.pending_mid = (0, 0)
            self.on_time_next = False
            self.first_pending = True
            if t1 < TAIL_SYMBOLS:
                self.symbol = t1
                self.set_state(TAIL)
            else:
                self.symbol = t1 - TAIL_SYMBOLS
                self.set_state(PAYLOAD)

    def next_position(self):
        """Position of the item being emitted, and the gains of its error."""
        if self.burst is None:
            return NO_POSITION, None
        if self.state == WAITING:
            return NO_POSITION, None
        kind, index = self.state, self.symbol
        first = int(self.first_pending)
        self.first_pending = False
        last = int(kind == PAYLOAD and index == self.burst.symbols - 1)
        burst_gains = kind == TAIL or index < self.burst.gear
        gains = (self.burst.kp, self.burst.ki) if burst_gains else (self.loop.kp, self.loop.ki)
        if last:
            self.finish = True
        if kind == TAIL and index == TAIL_SYMBOLS - 1:
            self.symbol = 0
            self.set_state(PAYLOAD)
        else:
            self.symbol = (index + 1) % (1 << 16)
        preload = self.preload if first else (0, 0, 0, 0)
        return (kind, index, first, last, preload), gains

    def push(self, sample):
        """Returns the list of (mid, on_time) items completed by this sample."""
        m = self.count
        self.count += 1
        if self.burst is not None:
            self.burst_events()
        if m in self.schedule:
            self.step = self.schedule.pop(m)
        window = self.window + [sample]
        self.window = window[1:]
        diff = self.eta - self.step
        strobes = []
        if diff < 0:
            strobes.append(self.mu(self.eta))
            diff += ONE
            if diff < 0:
                strobes.append(self.mu(self.eta + ONE))
                diff += ONE
        self.eta = diff
        items = []
        self.positions = []
        for mu in strobes:
            value = (farrow([w[0] for w in window], mu), farrow([w[1] for w in window], mu))
            waiting = self.burst is not None and self.state == WAITING
            if waiting:
                self.tokens.append(("I", int(self.on_time_next), self.interpolants) + value)
            self.interpolants = (self.interpolants + 1) % 256
            if not self.on_time_next:
                self.pending_mid = value
            else:
                items.append((self.pending_mid, value))
                position, gains = self.next_position()
                self.positions.append(position)
                if self.modulation == OQPSK:
                    self.reserved.append(m + LOOP_DELAY)
                elif not waiting:
                    error = gardner(self.prev_on, self.pending_mid, value)
                    self.schedule[m + LOOP_DELAY] = self.loop.update(error, gains=gains)
                self.prev_on = value
            self.on_time_next = not self.on_time_next
        return items

    def external_error(self, error, locked):
        """Error returned by carrier recovery for the oldest outstanding item."""
        target = self.reserved.pop(0)
        self.schedule[target] = self.loop.update(error, locked)
        return target


# ----------------------------------------------------------------------------
# Shaped-symbol source
# ----------------------------------------------------------------------------
def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * beta * t)
    den = 1.0 - (2.0 * beta * t) ** 2
    near = np.abs(den) < 1e-9
    out = np.where(near, np.pi / 4 * np.sinc(1.0 / (2 * beta)), out / np.where(near, 1.0, den))
    return out


def rrc_taps(times, beta):
    """Root-raised-cosine impulse response at times in symbols."""
    t = np.asarray(times, dtype=float)
    out = np.empty_like(t)
    for k, x in enumerate(t):
        if abs(x) < 1e-12:
            out[k] = 1.0 - beta + 4 * beta / np.pi
        elif abs(abs(x) - 1 / (4 * beta)) < 1e-9:
            out[k] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                          + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            out[k] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / (
                np.pi * x * (1 - (4 * beta * x) ** 2))
    return out


def symbols(rng, count, modulation, amplitude):
    i_bits = rng.integers(0, 2, count)
    q_bits = rng.integers(0, 2, count)
    i = amplitude * (1 - 2 * i_bits)
    q = np.zeros(count) if modulation == BPSK else amplitude * (1 - 2 * q_bits)
    return i_bits, q_bits, i, q


def matched_output(rng, i_sym, q_sym, sps, beta, modulation, *, offset=0.0, phase_deg=0.0,
                   freq_cycles=0.0, esn0_db=None, span=12):
    """Matched-filter output sampled every 1/sps symbols.

    sps may be fractional. offset is the first sample time in symbols. freq_cycles is
    the carrier offset in cycles per symbol. The signal part uses the raised-cosine
    pulse in closed form; noise is white noise through an RRC sampled at sps."""
    count = len(i_sym)
    total = int((count - span) * sps)
    t = offset + np.arange(total) / sps
    centre = np.round(t).astype(int)
    sig_i = np.zeros(total)
    sig_q = np.zeros(total)
    q_delay = 0.5 if modulation == OQPSK else 0.0
    for k in range(-span, span + 1):
        idx = np.clip(centre + k, 0, count - 1)
        sig_i += i_sym[idx] * raised_cosine(t - (centre + k), beta)
        idx_q = np.clip(centre + k, 0, count - 1)
        sig_q += q_sym[idx_q] * raised_cosine(t - (centre + k) - q_delay, beta)
    signal = sig_i + 1j * sig_q
    if esn0_db is not None:
        es = np.mean(i_sym ** 2 + q_sym ** 2)
        sigma2 = es / 10 ** (esn0_db / 10)
        taps = rrc_taps(np.arange(-8 * sps, 8 * sps + 1e-9, 1.0) / sps, beta) if float(sps).is_integer() \
            else rrc_taps((np.arange(-int(8 * sps), int(8 * sps) + 1)) / sps, beta)
        white = rng.standard_normal(total + len(taps)) + 1j * rng.standard_normal(total + len(taps))
        noise = np.convolve(white, taps, mode="valid")[:total]
        noise *= np.sqrt(sigma2 / np.mean(np.abs(noise) ** 2))
        signal = signal + noise
    signal = signal * np.exp(1j * (np.deg2rad(phase_deg) + 2 * np.pi * freq_cycles * t))
    return signal


def quantize(signal):
    i = np.clip(np.round(signal.real * 32768), -32768, 32767).astype(int)
    q = np.clip(np.round(signal.imag * 32768), -32768, 32767).astype(int)
    return list(zip(i.tolist(), q.tolist()))


def step_words(sps):
    step = int(round(2.0 / sps * ONE))
    recip = int(round(sps / 2.0 * 65536))
    return step, recip
