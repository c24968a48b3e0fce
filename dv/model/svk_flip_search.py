# ============================================================================
# svk_flip_search.py : framer lock and map flip timing on a tie pair
# ============================================================================

import numpy as np

import svk_framing as fr

PERIOD = fr.CODEWORD_BYTES * 8
HUNT_CAPACITY = 33
SYNC_VALUES = (0x47, 0xB8)

# latency D from a flip pulse to the first bit under the new map, at most
# (framer chapter, section 8)
FLIP_LATENCY_MAX = 1520


class FlipSearch:
    """Sync search, lock confirmation and map flip request of one carrier, as
    the framer chapter gives them (sections 3 and 8), reduced to the timing of
    lock. A sync position scores when its window is 0x47 or 0xB8 whatever the
    polarity and group phase, because the expected value and its complement
    are those two values. Polarity, group phase and delivery are left out."""

    def __init__(self, hits, misses, map_timeout):
        self.hits = max(hits, 1)
        self.misses = max(misses, 1)
        self.map_timeout = map_timeout
        self.window = 0
        self.queue = []
        self.locked = False
        self.next_sync = None
        self.miss_count = 0
        self.in_row = 0
        self.confirmed = False
        self.count = 0
        self.score_age = None
        self.pending = False
        self.flips = []
        self.locks = []
        self.confirms = []

    def step(self, position, value):
        self.window = ((self.window << 1) | int(value)) & 0xFF
        scored = self.hunt(position) if not self.locked else self.flywheel(position)
        return self.request(position, scored)

    # ------------------------------------------------------------------------
    # Search and flywheel
    # ------------------------------------------------------------------------
    def hunt(self, position):
        if self.queue and self.queue[0][0] == position:
            _, count = self.queue.pop(0)
            if self.window not in SYNC_VALUES:
                return False
            if count + 1 >= self.hits:
                self.lock(position)
            else:
                self.queue.append((position + PERIOD, count + 1))
            return True
        if self.window in SYNC_VALUES:
            if self.hits == 1:
                self.lock(position)
            elif len(self.queue) < HUNT_CAPACITY:
                self.queue.append((position + PERIOD, 1))
        return False

    def lock(self, position):
        self.locked = True
        self.queue = []
        self.next_sync = position + PERIOD
        self.miss_count = 0
        self.in_row = 0
        self.confirmed = False
        self.locks.append(position)

    def flywheel(self, position):
        if position != self.next_sync:
            return False
        self.next_sync = position + PERIOD
        if self.window in SYNC_VALUES:
            self.miss_count = 0
            self.in_row += 1
            if self.in_row >= 2 and not self.confirmed:
                self.confirmed = True
                self.confirms.append(position)
            return True
        self.in_row = 0
        self.miss_count += 1
        if self.miss_count >= self.misses:
            self.locked = False
        return False

    # ------------------------------------------------------------------------
    # Map flip request
    # ------------------------------------------------------------------------
    def request(self, position, scored):
        """True at the bit at which the flip request pulses."""
        if self.confirmed:
            self.count = 0
            self.score_age = None
            self.pending = False
            return False
        held = scored or (self.score_age is not None and self.score_age + 1 < PERIOD)
        if scored:
            self.score_age = 0
        elif self.score_age is not None:
            self.score_age += 1
        if not self.pending:
            self.count += 1
            if self.map_timeout and self.count == self.map_timeout * PERIOD:
                self.pending = True
                self.count = 0
        if self.pending and not held:
            self.pending = False
            self.flips.append(position)
            return True
        return False


def confirmed_lock(bits, wrong, first, hits, misses, map_timeout, latency, limit):
    """Bit at which a carrier that starts on the wrong member of a pair at
    decoded bit first confirms its lock on the true sync bytes, or None by
    bit limit. The stream under the wrong member is bits XOR wrong, and bit
    latency + 1 after a pulse is the first under the other map."""
    search = FlipSearch(hits, misses, map_timeout)
    last = min(limit, bits.size)
    right = bits[first:last].tolist()
    other = (bits[first:last] ^ wrong[first:last]).tolist()
    on_wrong = True
    turn = None
    for position in range(first, last):
        if turn is not None and position == turn:
            on_wrong = not on_wrong
            turn = None
        value = other[position - first] if on_wrong else right[position - first]
        if search.step(position, value) and turn is None:
            turn = position + 1 + latency
        if search.confirmed and not on_wrong and position % PERIOD == 7:
            return position
    return None


def latest_lock(bits, wrong, first, hits, misses, map_timeout, spread, limit, starts=16):
    """Latest confirmed lock over starts from first to first + spread and
    flip latencies of 0, D / 2 and D, in decoded bits from first. None if any
    of them has no lock by limit."""
    worst = 0
    for index in range(starts):
        start = first + index * spread // starts
        for latency in (0, FLIP_LATENCY_MAX // 2, FLIP_LATENCY_MAX):
            found = confirmed_lock(bits, wrong, start, hits, misses, map_timeout, latency, limit)
            if found is None:
                return None
            worst = max(worst, found - first)
    return worst


def pair_pattern(size, rate):
    """Decoded error of the other map of a QPSK or OQPSK pair at rate 5/6:
    the input 1, 1, 0, 1, 0 repeated (resolver chapter, section 8.1)."""
    if rate != "5/6":
        raise ValueError(f"no QPSK pair at rate {rate}")
    return np.resize(np.array([1, 1, 0, 1, 0], dtype=np.uint8), size)
