# ============================================================================
# svk_flip_search.py : framer lock and map flip timing through a tie group
# ============================================================================

import math

import numpy as np

import svk_framing as fr

PERIOD = fr.CODEWORD_BYTES * 8
HUNT_CAPACITY = 33
SYNC_VALUES = (0x47, 0xB8)
CONFIRM_SCORES = 2

# latency D from a flip pulse to the first bit under the new map, at most
# (framer chapter, section 8)
FLIP_LATENCY_MAX = 1520

# last bit of a transmitted sync byte within its period
SYNC_PHASE = 7


def sync_matches(bits):
    """Whether the window that ends at each bit, from bit 7 on, is 0x47 or
    0xB8."""
    window = np.zeros(bits.size - 7, dtype=np.int32)
    for offset in range(8):
        window = (window << 1) | bits[offset:bits.size - 7 + offset]
    return ((window == SYNC_VALUES[0]) | (window == SYNC_VALUES[1])).tolist()


class FlipSearch:
    """Sync search, lock confirmation and map flip request of the framer
    chapter (sections 3, 3.1 and 8), reduced to the timing of lock, on a
    stream decoded through the members of a tie group in flip order.

    A sync position scores when its window is 0x47 or 0xB8, whatever the
    polarity and group phase, because the window is read through one flag
    and the expected value and its complement are those two values.
    patterns[m] is the decoded error of member m, zero on the right one, and
    the window of each member is taken from its own stream, which differs
    from the received one only in the seven bits after a turn. Bit latency + 1
    after a pulse is the first under the next member. With beside off the
    search stops at lock and drops its candidates, as in the earlier framer
    chapter."""

    def __init__(self, bits, patterns, first, hits, misses, map_timeout, latency, limit,
                 member=0, beside=True):
        self.hits = max(hits, 1)
        self.misses = max(misses, 1)
        self.timeout = map_timeout * PERIOD
        self.latency = latency
        self.beside = beside
        self.first = first
        self.last = min(limit, bits.size)
        self.member = member
        self.matches = [sync_matches(bits[first - 7:self.last] ^ pattern[first - 7:self.last])
                        for pattern in patterns]
        self.right = [not pattern[first:self.last].any() for pattern in patterns]
        self.queue = []
        self.standby = None
        self.locked = self.confirmed = self.pending = self.proven = False
        self.lock_phase = self.next_sync = self.miss_count = self.in_row = 0
        self.origin = None
        self.count = 0
        self.age = -1
        self.turn = -1
        self.lock_bits = []
        self.takeover_bits = []
        self.handover_bits = []
        self.loss_bits = []
        self.flip_bits = []
        self.members = [(first, member)]
        self.confirmed_bit = None

    def hold_lock(self, phase):
        """Starts in a confirmed lock at a sync phase, as before a phase step"""
        self.locked = self.confirmed = self.proven = True
        self.lock_phase = phase % PERIOD
        self.next_sync = self.first + (phase - self.first) % PERIOD
        self.in_row = CONFIRM_SCORES
        return self

    def lock(self, position):
        if not self.beside:
            self.queue = []
        self.locked = True
        self.proven = False
        self.lock_phase = position % PERIOD
        self.next_sync = position + PERIOD
        self.miss_count = self.in_row = 0
        self.origin = position

    def offer(self, position):
        """A candidate at framer_hits: lock in HUNT, takeover of an unproven
        flywheel, else the standby if there is none, else held in the queue
        at its next sync position. A standby is (sync position, scores in a
        row, lock bit). In LOCK a candidate comes here only from a score at
        its own sync position."""
        if not self.locked:
            self.lock(position)
            self.lock_bits.append(position)
        elif not self.proven:
            displaced = (self.next_sync, 0, self.origin)
            # a fresh displaced flywheel replaces a standby that has not scored
            if self.miss_count == 0 and (self.standby is None or self.standby[1] == 0):
                self.standby = displaced
            self.lock(position)
            self.takeover_bits.append(position)
        elif self.standby is None:
            self.standby = (position + PERIOD, 0, None)
        elif len(self.queue) < HUNT_CAPACITY:
            self.queue.append((position + PERIOD, self.hits))

    def hand_over(self, position):
        due, scores, origin = self.standby
        self.standby = None
        self.lock_phase = due % PERIOD
        self.next_sync = due
        self.miss_count = 0
        self.in_row = scores
        self.proven = scores > 0
        self.origin = position if origin is None else origin
        self.handover_bits.append(position)
        if scores >= CONFIRM_SCORES:
            self.confirm(position)

    def confirm(self, position):
        self.confirmed = True
        self.confirmed_bit = position
        self.queue = []
        self.standby = None

    def search(self, position, match):
        if self.queue and self.queue[0][0] == position:
            _, score = self.queue.pop(0)
            if match:
                score = min(score + 1, self.hits)
                if score == self.hits:
                    self.offer(position)
                else:
                    self.queue.append((position + PERIOD, score))
                return True
        elif match:
            # beside a lock a candidate reaches framer_hits only at a score
            if self.hits == 1 and not self.locked:
                self.offer(position)
            elif len(self.queue) < HUNT_CAPACITY:
                self.queue.append((position + PERIOD, 1))
        return False

    def flywheel(self, position, match):
        self.next_sync += PERIOD
        if match:
            self.miss_count = 0
            self.proven = True
            self.in_row += 1
            if self.in_row >= CONFIRM_SCORES and not self.confirmed:
                self.confirm(position)
            return True
        self.in_row = 0
        losing = self.miss_count + 1 >= self.misses
        if self.standby is not None and not self.confirmed and (not self.proven or losing):
            self.hand_over(position)
        elif losing:
            if self.confirmed:
                self.queue = []
            self.locked = self.confirmed = False
            self.loss_bits.append(position)
        else:
            self.miss_count += 1
        return False

    def check_standby(self, position, match):
        due, scores, origin = self.standby
        if match:
            self.standby = (position + PERIOD, min(scores + 1, CONFIRM_SCORES), origin)
        else:
            self.standby = None
        return match

    def on_true_lock(self):
        return self.right[self.member] and self.lock_phase == SYNC_PHASE

    def run(self, until_confirmed=True):
        """Runs to the confirmed lock on the true sync bytes of the right
        member and returns the bit at which that lock was gained, by a lock,
        a takeover or a handover, and the confirmation bit, or None by the
        limit."""
        for index in range(self.last - self.first):
            position = self.first + index
            if position == self.turn:
                self.member = (self.member + 1) % len(self.matches)
                self.members.append((position, self.member))
                self.turn = -1
            match = self.matches[self.member][index]
            scored = False

            # flywheel, standby and search
            if self.locked and position == self.next_sync:
                scored = self.flywheel(position, match)
                if self.confirmed and self.confirmed_bit == position and self.on_true_lock() \
                        and until_confirmed:
                    return self.origin, position
            elif self.standby is not None and self.standby[0] == position:
                scored = self.check_standby(position, match)
            elif not self.locked or (self.beside and not self.confirmed):
                scored = self.search(position, match)

            # flip request
            if self.locked and self.confirmed:
                self.count, self.age, self.pending = 0, -1, False
                continue
            held = scored or (0 <= self.age and self.age + 1 < PERIOD)
            if scored:
                self.age = 0
            elif self.age >= 0:
                self.age += 1
            if not self.pending:
                self.count += 1
                if self.timeout and self.count == self.timeout:
                    self.pending, self.count = True, 0
            if self.pending and not held:
                self.pending = False
                self.flip_bits.append(position)
                if self.turn < 0:
                    self.turn = position + 1 + self.latency
        return None


def confirmed_lock(bits, patterns, first, hits, misses, map_timeout, latency, limit, beside=True):
    """Bits at which a carrier that starts on member 0 of the group at decoded
    bit first enters and confirms its lock on the true sync bytes of the
    right member, or None by bit limit. The lock bit is that of the lock or
    takeover that the confirmed lock descends from."""
    if first < 7 or min(limit, bits.size) <= first:
        return None
    return FlipSearch(bits, patterns, first, hits, misses, map_timeout, latency, limit,
                      beside=beside).run()


def latest_lock(bits, patterns, first, hits, misses, map_timeout, limit, starts=32):
    """Latest lock and latest confirmed lock, in decoded bits from their own
    start, over starts that sweep two flip periods from first, so that every
    phase of the flip cycle against the payload is tried, and flip latencies
    of 0, D / 2 and D. None if any of them has no confirmed lock by limit."""
    spread = 2 * max(map_timeout, 1) * PERIOD
    latest = confirmed = 0
    for index in range(starts):
        start = first + index * spread // starts
        for latency in (0, FLIP_LATENCY_MAX // 2, FLIP_LATENCY_MAX):
            found = confirmed_lock(bits, patterns, start, hits, misses, map_timeout, latency,
                                   limit)
            if found is None:
                return None
            latest = max(latest, found[0] - start)
            confirmed = max(confirmed, found[1] - start)
    return latest, confirmed


def pair_pattern(size, rate):
    """Decoded error of the other map of a QPSK or OQPSK pair at rate 5/6:
    the input 1, 1, 0, 1, 0 repeated (resolver chapter, section 8.1)."""
    if rate != "5/6":
        raise ValueError(f"no QPSK pair at rate {rate}")
    return np.resize(np.array([1, 1, 0, 1, 0], dtype=np.uint8), size)


def member_pattern(size, rate, inversion):
    """Decoded error of an 8PSK member whose hard code bits differ from the
    right ones by inversion (c0, c1, c2) on every symbol: the periodic input
    whose punctured code is that inversion, from a stream that starts with
    symbol 0 at puncturing position 0. None if no input of up to four code
    periods gives it."""
    period = len(fr.PUNCTURE_ORDERS[rate])
    steps = fr.PUNCTURE_STEPS[rate]
    code_period = period * 3 // math.gcd(period, 3)
    for scale in range(1, 5):
        bits = code_period * scale
        info = bits // period * steps
        columns = []
        for position in range(info):
            unit = np.zeros(info, dtype=np.uint8)
            unit[position] = 1
            x, y = fr.conv_encode(np.tile(unit, fr.CONSTRAINT_LENGTH + 1))
            columns.append(fr.puncture(x[-info:], y[-info:], rate))
        target = np.array([inversion[bit % 3] for bit in range(bits)], dtype=np.uint8)
        system = np.concatenate([np.array(columns, dtype=np.uint8).T, target[:, None]], axis=1)

        # elimination over GF(2)
        row = 0
        pivots = []
        for column in range(info):
            rows = np.nonzero(system[row:, column])[0]
            if rows.size == 0:
                continue
            pivot = row + rows[0]
            system[[row, pivot]] = system[[pivot, row]]
            others = np.nonzero(system[:, column])[0]
            for other in others[others != row]:
                system[other] ^= system[row]
            pivots.append(column)
            row += 1
        if system[row:, -1].any():
            continue
        solution = np.zeros(info, dtype=np.uint8)
        for index, column in enumerate(pivots):
            solution[column] = system[index, -1]
        return np.resize(solution, size)
    return None
