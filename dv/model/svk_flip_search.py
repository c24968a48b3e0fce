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

# last bit of a transmitted sync byte within its period
SYNC_PHASE = 7


def sync_matches(bits):
    """Whether the window that ends at each bit, from bit 7 on, is 0x47 or
    0xB8."""
    window = np.zeros(bits.size - 7, dtype=np.int32)
    for offset in range(8):
        window = (window << 1) | bits[offset:bits.size - 7 + offset]
    return ((window == SYNC_VALUES[0]) | (window == SYNC_VALUES[1])).tolist()


def confirmed_lock(bits, wrong, first, hits, misses, map_timeout, latency, limit):
    """Bits at which a carrier that starts on the wrong member of a pair at
    decoded bit first enters and confirms its lock on the true sync bytes, or
    None by bit limit. The stream under the wrong member is bits XOR wrong,
    and bit latency + 1 after a pulse is the first under the other map.

    The sync search, lock confirmation and flip request are those of the
    framer chapter (sections 3 and 8), reduced to the timing of lock. A sync
    position scores when its window is 0x47 or 0xB8, whatever the polarity
    and group phase, because the expected value and its complement are those
    two values. The window of each map is taken from its own stream, which
    differs from the received one only in the seven bits after a turn."""
    hits = max(hits, 1)
    misses = max(misses, 1)
    last = min(limit, bits.size)
    if first < 7 or last <= first:
        return None
    right = sync_matches(bits[first - 7:last])
    other = sync_matches(bits[first - 7:last] ^ wrong[first - 7:last])
    timeout = map_timeout * PERIOD

    queue = []
    locked = confirmed = pending = False
    on_wrong = True
    lock_bit = lock_phase = next_sync = misses_seen = in_row = 0
    count = 0
    age = -1
    turn = -1
    for index in range(last - first):
        position = first + index
        if position == turn:
            on_wrong = not on_wrong
            turn = -1
        match = other[index] if on_wrong else right[index]
        scored = False

        # search and flywheel
        if not locked:
            if queue and queue[0][0] == position:
                _, score = queue.pop(0)
                if match:
                    scored = True
                    if score + 1 >= hits:
                        locked, queue = True, []
                    else:
                        queue.append((position + PERIOD, score + 1))
            elif match:
                if hits == 1:
                    locked, queue = True, []
                elif len(queue) < HUNT_CAPACITY:
                    queue.append((position + PERIOD, 1))
            if locked:
                lock_bit = position
                lock_phase = position % PERIOD
                next_sync = position + PERIOD
                misses_seen = in_row = 0
        elif position == next_sync:
            next_sync += PERIOD
            if match:
                scored = True
                misses_seen = 0
                in_row += 1
                if in_row >= 2:
                    if lock_phase == SYNC_PHASE and not on_wrong:
                        return lock_bit, position
                    confirmed = True
            else:
                in_row = 0
                misses_seen += 1
                if misses_seen >= misses:
                    locked = confirmed = False

        # flip request
        if confirmed:
            count, age, pending = 0, -1, False
            continue
        held = scored or (0 <= age and age + 1 < PERIOD)
        if scored:
            age = 0
        elif age >= 0:
            age += 1
        if not pending:
            count += 1
            if timeout and count == timeout:
                pending, count = True, 0
        if pending and not held:
            pending = False
            if turn < 0:
                turn = position + 1 + latency
    return None


def latest_lock(bits, wrong, first, hits, misses, map_timeout, limit, starts=32):
    """Latest lock and latest confirmed lock, in decoded bits from first, over
    starts that sweep two flip periods from first, so that every phase of the
    flip cycle against the payload is tried, and flip latencies of 0, D / 2
    and D. None if any of them has no confirmed lock by limit."""
    spread = 2 * max(map_timeout, 1) * PERIOD
    latest = confirmed = 0
    for index in range(starts):
        start = first + index * spread // starts
        for latency in (0, FLIP_LATENCY_MAX // 2, FLIP_LATENCY_MAX):
            found = confirmed_lock(bits, wrong, start, hits, misses, map_timeout, latency, limit)
            if found is None:
                return None
            latest = max(latest, found[0] - first)
            confirmed = max(confirmed, found[1] - first)
    return latest, confirmed


def pair_pattern(size, rate):
    """Decoded error of the other map of a QPSK or OQPSK pair at rate 5/6:
    the input 1, 1, 0, 1, 0 repeated (resolver chapter, section 8.1)."""
    if rate != "5/6":
        raise ValueError(f"no QPSK pair at rate {rate}")
    return np.resize(np.array([1, 1, 0, 1, 0], dtype=np.uint8), size)
