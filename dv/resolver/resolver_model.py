# ============================================================================
# resolver_model.py : Resolver test transmitter, channel and maps
# ============================================================================

import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "viterbi"))
import viterbi_model as vm  # noqa: E402

RATES = ["1/2", "2/3", "3/4", "5/6", "7/8"]
LENGTH = {r: len(vm.ORDERS[r]) for r in RATES}
QPSK_PHASES = {"1/2": 1, "2/3": 3, "3/4": 2, "5/6": 3, "7/8": 4}
MOD_CODES = {"BPSK": 0, "QPSK": 1, "OQPSK": 2, "8PSK": 3}


def invert(v):
    """Negation of a soft level: v stands for v + 1/2."""
    return -v - 1


# maps of (I, Q) to the two code bits of a symbol
MAPS = [
    lambda i, q: (i, q),
    lambda i, q: (q, invert(i)),
    lambda i, q: (q, i),
    lambda i, q: (i, invert(q)),
]

# received constellation transforms
def rotate(i, q):
    return invert(q), i


def swap(i, q):
    return q, i


def transform(name):
    steps = {"I": [], "R": [rotate], "R2": [rotate] * 2, "R3": [rotate] * 3,
             "S": [swap], "RS": [swap, rotate], "R2S": [swap] + [rotate] * 2, "R3S": [swap] + [rotate] * 3}[name]

    def apply(i, q):
        for f in steps:
            i, q = f(i, q)
        return i, q
    return apply


def expected_map(name, bpsk):
    """The map that undoes the transform up to a sign. BPSK has map 0 alone
    and only the transforms that a BPSK Costas loop leaves, 0 and 180 degrees."""
    g = transform(name)
    probe = (3, -6)
    if bpsk:
        assert MAPS[0](*g(probe[0], 0))[0] in (probe[0], invert(probe[0])), name
        return 0
    found = []
    for m, f in enumerate(MAPS):
        out = f(*g(*probe))
        if out == probe or out == (invert(probe[0]), invert(probe[1])):
            found.append(m)
    assert len(found) == 1, (name, found)
    return found[0]


def code_stream(rng, rate, n_bits, sigma, step, soft_width):
    """Serial soft code bits of a fresh transmission, positions from bit 0."""
    steps_per_period = max(k for _, k in vm.ORDERS[rate]) + 1
    periods = n_bits // LENGTH[rate] + 2
    bits = rng.integers(0, 2, periods * steps_per_period)
    code, positions = vm.puncture(vm.encode(bits), rate)
    received = 1.0 - 2.0 * code + sigma * rng.standard_normal(len(code))
    return vm.quantize(received, step, soft_width), positions, code


# ----------------------------------------------------------------------------
# 8PSK, from the resolver chapter: symmetry s = 8 j + m reads T0 (slots 0 to 2)
# for even m and T45 (slots 3 to 5) for odd m, and takes (u0, u1, u2) as in
# the symmetry table, one row per floor(m / 2): (triple index, negated)
# ----------------------------------------------------------------------------
PSK8_ROWS = [
    [[(0, 0), (1, 0), (2, 0)], [(0, 1), (1, 0), (2, 0)]],
    [[(1, 1), (0, 0), (2, 1)], [(1, 0), (0, 0), (2, 1)]],
    [[(0, 1), (1, 1), (2, 0)], [(0, 0), (1, 1), (2, 0)]],
    [[(1, 0), (0, 1), (2, 1)], [(1, 1), (0, 1), (2, 1)]],
]
# map changes that tie, per rate and phase, as the resolver chapter lists them
PSK8_TIES = {
    "1/2": [[], []],
    "2/3": [[4], [12], [8]],
    "3/4": [[], [], [], []],
    "5/6": [[12], [8], [4], [12], [8], [4]],
    "7/8": [[4, 8, 12]] * 8,
}
PSK8_A = 2.0 * np.sin(np.pi / 8)
PSK8_B = np.cos(np.pi / 8) - np.sin(np.pi / 8)


def psk8_symmetry(s, values):
    """(u0, u1, u2) of symmetry s from the six soft values of a symbol."""
    j, m = s >> 3, s & 7
    base = 3 if m & 1 else 0
    out = []
    for index, negated in PSK8_ROWS[m >> 1][j]:
        v = values[base + index]
        out.append(invert(v) if negated else v)
    return tuple(out)


def psk8_group(rate, phase, s):
    members = {s}
    for change in PSK8_TIES[rate][phase]:
        members |= {x ^ change for x in members}
    return sorted(members)


def psk8_flip(rate, phase, s):
    """Next member of the tie group: the other one of a pair, and in a group
    of four XOR 4 when bits 3 and 2 are equal and XOR 8 otherwise."""
    ties = PSK8_TIES[rate][phase]
    if len(ties) == 3:
        return s ^ (4 if ((s >> 3) & 1) == ((s >> 2) & 1) else 8)
    return s ^ ties[0]


def psk8_switch(rate, best, current):
    """Tie member taken by a switch of a locked carrier: the current j where
    the group has it, and of a 180 degree pair the rotation -1 to +2 steps of
    45 degrees from the current one."""
    group = psk8_group(rate, best[1], best[0])
    pool = [s for s in group if (s >> 3) == (current >> 3)] or [s for s in group if (s >> 3) == (best[0] >> 3)]
    if len(pool) == 2:
        return [s for s in pool if ((s & 7) - (current & 7)) % 8 in (7, 0, 1, 2)][0]
    return pool[0]


def psk8_point(label):
    """Unit point of a label c0 c1 c2: point k carries k XOR (k >> 1)."""
    k = [x for x in range(8) if x ^ (x >> 1) == label][0]
    return np.exp(1j * (2 * k + 1) * np.pi / 8)


def psk8_triple(y):
    """Max-log (s0, s1, s2) of the chapter, positive for a 0."""
    i, q = y.real, y.imag
    s0 = PSK8_A * q + PSK8_B * np.sign(q) * np.maximum(0.0, abs(q) - abs(i))
    s1 = PSK8_A * i + PSK8_B * np.sign(i) * np.maximum(0.0, abs(i) - abs(q))
    s2 = PSK8_B * (abs(i) - abs(q))
    return s0, s1, s2


def psk8_receive(code_bits, j, m, sigma, rng):
    """Symbols of three code bits each, conjugated when j is 1 and then
    rotated by m x 45 degrees, with complex noise of deviation sigma per rail.
    Returns float (T0, T45) six-tuples."""
    out = []
    for k in range(len(code_bits) // 3):
        c0, c1, c2 = code_bits[3 * k:3 * k + 3]
        x = psk8_point(4 * c0 + 2 * c1 + c2)
        if j:
            x = np.conj(x)
        r = x * np.exp(1j * m * np.pi / 4) + sigma * (rng.standard_normal() + 1j * rng.standard_normal())
        out.append(psk8_triple(r) + psk8_triple(r * np.exp(-1j * np.pi / 4)))
    return out


def read_checks(package_path):
    """Check masks as typed in the resolver package."""
    text = open(package_path).read()
    masks = {}
    for rate, name in zip(RATES, ["1_2", "2_3", "3_4", "5_6", "7_8"]):
        m = re.search(r"CHECK_%s\s*=\s*50'h([0-9a-fA-F_]+)" % name, text)
        masks[rate] = int(m.group(1).replace("_", ""), 16)
    return masks



# ----------------------------------------------------------------------------
# Resolver reference for one carrier, from the resolver chapter of the
# interface specification. Flip requests are not modelled.
# ----------------------------------------------------------------------------
CHECK_END = 1
CHECK_SPAN = 50
MIN_WINDOW_LOG2 = 3
# check taps as the resolver chapter lists them
TAPS = {
    "1/2": [0, 1, 2, 4, 5, 6, 7, 11, 12, 13],
    "2/3": [0, 1, 2, 5, 7, 8, 10, 12, 16, 17, 18, 19],
    "3/4": [0, 1, 2, 3, 4, 7, 9, 12, 13, 15, 16, 18, 20, 21, 22, 23, 24, 25],
    "5/6": [0, 1, 2, 3, 4, 5, 6, 14, 15, 16, 17, 18, 19, 20, 23, 26, 27, 28, 30, 32, 34, 35, 36, 37],
    "7/8": [0, 1, 2, 3, 4, 5, 6, 13, 15, 16, 18, 20, 21, 22, 23, 24, 28, 29, 30, 31, 35, 37, 39, 40,
            41, 42, 43, 45, 46, 47, 48, 49],
}


class Resolver:
    def __init__(self, mod, rate, window_log2, threshold, margin, timeout, lock_timeout):
        self.mod = mod
        self.rate = rate
        self.length = LENGTH[rate]
        self.check = sum(1 << t for t in TAPS[rate])
        self.window_log2 = max(window_log2, MIN_WINDOW_LOG2)
        self.threshold = threshold
        self.margin = margin
        self.timeout = timeout
        self.lock_timeout = lock_timeout
        self.maps = [0] if mod == "BPSK" else list(range(16)) if mod == "8PSK" else [0, 1, 2, 3]
        even_only = mod == "QPSK" and self.length % 2 == 0
        self.phases = [p for p in range(self.length) if not (even_only and p % 2)]
        self.history = {m: 0 for m in self.maps}
        self.span_mask = (1 << CHECK_SPAN) - 1
        self.n = 0
        self.filling = {}
        self.closed = {}
        self.locked = False
        self.ever_locked = False
        self.confirmed = False
        self.holdover = False
        self.hypothesis = (0, 0)
        self.change_pending = False
        self.steady_open = False
        self.steady_closed = False
        self.timeout_count = 0
        self.emitted = []
        self.events = []

    def valid(self, count):
        return count * 256 <= self.threshold << self.window_log2

    def leads(self, current, best):
        return current > best and (current - best) * 256 > self.margin << self.window_log2

    def mapped(self, m, values):
        if self.mod == "8PSK":
            return psk8_symmetry(m, values)
        return (values[0],) if self.mod == "BPSK" else MAPS[m](values[0], values[1])

    def symbol(self, i, q, carrier_lock, quarter_turn=False, values=None):
        """values, the six soft values of an 8PSK symbol, replace (i, q)."""
        if values is None:
            values = (i, q)
        bits = {"BPSK": 1, "8PSK": 3}.get(self.mod, 2)
        for second in range(bits):
            self.code_bit(values, second, carrier_lock, quarter_turn and second == 0)

    def code_bit(self, values, second, carrier_lock, turn=False):
        n = self.n
        window_bits = 1 << self.window_log2
        window_position = n % window_bits

        # syndromes of every hypothesis that completes a check at this bit
        if window_position == 0:
            self.closed = self.filling
            self.filling = {}
        # bit t of a history is the hard bit t code bits back
        for m in self.maps:
            hard = int(self.mapped(m, values)[second] < 0)
            self.history[m] = ((self.history[m] << 1) | hard) & self.span_mask
        if n >= CHECK_SPAN - 1:
            for p in self.phases:
                if (n + p) % self.length == CHECK_END:
                    for m in self.maps:
                        syndrome = bin(self.history[m] & self.check).count("1") & 1
                        self.filling[(m, p)] = self.filling.get((m, p), 0) + syndrome

        # sent under the state held before this bit's own decision, marked
        # after a change of map and outside resolver lock
        before = self.hypothesis
        locked_before = self.locked
        steady = self.steady_closed and carrier_lock
        confirmed = self.confirmed and carrier_lock
        if locked_before:
            value = self.mapped(before[0], values)[second]
            mark = self.change_pending or not confirmed
            self.emitted.append((value, (n + before[1]) % self.length, int(mark)))
        if window_position == 0:
            self.steady_closed = self.steady_open
            self.steady_open = carrier_lock
        else:
            self.steady_open = self.steady_open and carrier_lock

        take = hold = lose = valid_after = False
        if n >= window_bits and window_position == self.length - 1:
            weights = self.closed
            best_count, best_number = min((weights.get((m, p), 0), m * 8 + p)
                                          for m in self.maps for p in self.phases)
            best = (best_number // 8, best_number % 8)
            current = weights.get(before, 0)
            if not self.locked:
                take = valid_after = self.valid(best_count)
            elif self.valid(current):
                take = self.leads(current, best_count)
                valid_after = True
            elif self.valid(best_count):
                take = valid_after = True
            else:
                hold = not self.holdover
                lose = self.holdover
            self.holdover = hold
            if take:
                if self.locked and self.rate == "5/6" and self.mod in ("QPSK", "OQPSK") and \
                        (best[0] >> 1) != (before[0] >> 1):
                    best = (3 - best[0], best[1])
                if self.locked and self.mod == "8PSK":
                    best = (psk8_switch(self.rate, best, before[0]), best[1])
                self.hypothesis = best
        # a switch and a quarter turn on the same code bit count once
        if confirmed and (turn or (take and self.locked)):
            self.events.append(("SLIP", n))
        self.locked = (self.locked or take) and not lose
        self.confirmed = confirmed and self.locked
        if valid_after and steady:
            self.confirmed = True

        if self.ever_locked and (turn or self.hypothesis[0] != before[0]):
            self.change_pending = True
        elif locked_before:
            self.change_pending = False
        self.ever_locked = self.ever_locked or self.locked

        # timeout, counted per symbol
        if self.locked or not (carrier_lock or self.lock_timeout == 0):
            self.timeout_count = 0
        elif second == 0:
            self.timeout_count += 1
            if self.timeout and self.timeout_count == self.timeout:
                self.events.append(("TIMEOUT", n))
                self.timeout_count = 0
        self.n += 1

    def status(self):
        return int(self.confirmed), self.hypothesis[0], self.hypothesis[1]


# ----------------------------------------------------------------------------
# Burst carrier, from section 7.1 of the burst mode chapter: a burst starts
# at map 0 and phase 0 in both locks, weighs the phase-0 hypotheses only,
# switches as in resolver lock with every switch a slip, drops the fill bits
# of its last symbol and then waits for the next burst.
# ----------------------------------------------------------------------------
class BurstResolver(Resolver):
    def __init__(self, mod, rate, window_log2, threshold, margin, fill):
        super().__init__(mod, rate, window_log2, threshold, margin, 0, 0)
        self.phases = [0]
        self.fill = fill
        self.inside = False
        self.bursts = 0

    def open(self):
        self.inside = True
        self.bursts += 1
        self.n = 0
        self.filling = {}
        self.closed = {}
        self.locked = True
        self.confirmed = True
        self.hypothesis = (0, 0)
        self.change_pending = False
        self.first = True

    def burst_symbol(self, values, start=False, end=False):
        """values: (i, q) or the six soft values of an 8PSK symbol."""
        if start:
            self.open()
        if not self.inside:
            return
        bits = {"BPSK": 1, "8PSK": 3}.get(self.mod, 2)
        count = bits - self.fill if end else bits
        for second in range(count):
            self.burst_bit(values, second, end and second == count - 1)
        if end:
            self.inside = False

    def burst_bit(self, values, second, last):
        n = self.n
        window_bits = 1 << self.window_log2
        window_position = n % window_bits
        if window_position == 0:
            self.closed = self.filling
            self.filling = {}
        for m in self.maps:
            hard = int(self.mapped(m, values)[second] < 0)
            self.history[m] = ((self.history[m] << 1) | hard) & self.span_mask
        if n >= CHECK_SPAN - 1 and n % self.length == CHECK_END:
            for m in self.maps:
                syndrome = bin(self.history[m] & self.check).count("1") & 1
                self.filling[(m, 0)] = self.filling.get((m, 0), 0) + syndrome

        before = self.hypothesis
        value = self.mapped(before[0], values)[second]
        self.emitted.append((value, n % self.length, int(self.change_pending), int(self.first), int(last)))
        self.first = False

        if n >= window_bits and window_position == self.length - 1:
            weights = self.closed
            best_count, best_map = min((weights.get((m, 0), 0), m) for m in self.maps)
            current = weights.get(before, 0)
            if self.valid(current):
                take = self.leads(current, best_count)
            else:
                take = self.valid(best_count)
            if take:
                best = best_map
                if self.rate == "5/6" and self.mod == "QPSK" and (best >> 1) != (before[0] >> 1):
                    best = 3 - best
                if self.mod == "8PSK":
                    best = psk8_switch(self.rate, (best, 0), before[0])
                self.hypothesis = (best, 0)
                self.events.append(("SLIP", n))
        self.change_pending = self.hypothesis[0] != before[0]
        if last:
            self.locked = False
            self.confirmed = False
        self.n += 1
