# ============================================================================
# viterbi_model.py : Viterbi test reference models
# ============================================================================

import numpy as np

GENERATOR_X = 0o171
GENERATOR_Y = 0o133
STATES = 64
BLOCK_STEPS = 128
TRACEBACK_STEPS = 96
RING_STEPS = 256

# serial puncturing order per rate: (is_x, step within period)
ORDERS = {
    "1/2": [(1, 0), (0, 0)],
    "2/3": [(1, 0), (0, 0), (0, 1)],
    "3/4": [(1, 0), (0, 0), (0, 1), (1, 2)],
    "5/6": [(1, 0), (0, 0), (0, 1), (1, 2), (0, 3), (1, 4)],
    "7/8": [(1, 0), (0, 0), (0, 1), (0, 2), (0, 3), (1, 4), (0, 5), (1, 6)],
}
RATE_CODES = {"1/2": 0, "2/3": 1, "3/4": 2, "5/6": 3, "7/8": 4}


def parity(x):
    return bin(x).count("1") & 1


def branch_labels():
    """(x, y) on the branch into state s from predecessor bit b."""
    labels = np.zeros((STATES, 2), dtype=np.int64)
    for s in range(STATES):
        for b in range(2):
            window = (s << 1) | b
            labels[s, b] = 2 * parity(window & GENERATOR_X) + parity(window & GENERATOR_Y)
    return labels


LABELS = branch_labels()
PRED0 = (2 * np.arange(STATES)) % STATES
PRED1 = PRED0 + 1


def encode(bits):
    """Pairs (x, y) per input bit, state zero at start."""
    state = 0
    out = np.zeros((len(bits), 2), dtype=np.int64)
    for k, b in enumerate(bits):
        window = (int(b) << 6) | state
        out[k, 0] = parity(window & GENERATOR_X)
        out[k, 1] = parity(window & GENERATOR_Y)
        state = window >> 1
    return out


def puncture(pairs, rate):
    """Serial code bits and their positions. Whole periods only."""
    order = ORDERS[rate]
    steps = max(k for _, k in order) + 1
    periods = len(pairs) // steps
    bits = []
    positions = []
    for p in range(periods):
        for position, (is_x, k) in enumerate(order):
            bits.append(pairs[p * steps + k, 0 if is_x else 1])
            positions.append(position)
    return np.array(bits, dtype=np.int64), np.array(positions, dtype=np.int64)


def quantize(received, step, soft_width):
    """Uniform quantizer: level v stands for (v + 1/2) step."""
    low = -(1 << (soft_width - 1))
    high = (1 << (soft_width - 1)) - 1
    return np.clip(np.floor(received / step), low, high).astype(np.int64)


def assemble_steps(items, rate):
    """Items (value, position, change) to trellis steps, with the decoder's
    rules: position 0 is held, position 1 pairs with a held X1, every other
    position forms a step alone, positions past the period are dropped. A
    held X1 that is discarded passes its resolution change to the next item."""
    length = len(ORDERS[rate])
    steps = []
    held = None
    for value, position, change in items:
        if position >= length:
            continue
        if held is not None:
            change |= held[1]
        if position == 0:
            held = (value, change)
            continue
        if position == 1:
            if held is not None:
                steps.append((1, held[0], 1, value, change))
            else:
                steps.append((0, 0, 1, value, change))
        else:
            is_x = ORDERS[rate][position][0]
            if is_x:
                steps.append((1, value, 0, 0, change))
            else:
                steps.append((0, 0, 1, value, change))
        held = None
    return steps


def metric_width(soft_width):
    return 10 if soft_width > 4 else 9


def _less(a, b, width):
    return ((a - b) & ((1 << width) - 1)) >> (width - 1) & 1


def _best_state(metric, width):
    candidates = [(int(metric[s]), s) for s in range(STATES)]
    for _ in range(3):
        reduced = []
        for g in range(len(candidates) // 4):
            quad = candidates[4 * g:4 * g + 4]
            low = quad[0]
            if _less(quad[1][0], low[0], width):
                low = quad[1]
            high = quad[2]
            if _less(quad[3][0], high[0], width):
                high = quad[3]
            if _less(high[0], low[0], width):
                low = high
            reduced.append(low)
        candidates = reduced
    return candidates[0][1]


def decode_bitexact(steps, soft_width, start=_best_state):
    """Bit-exact model of the decoder for one carrier and one epoch.
    Returns the released (bit, change) pairs in step order. start picks the
    traceback state from the path metrics and the metric width."""
    width = metric_width(soft_width)
    mask = (1 << width) - 1
    offset = 1 << (soft_width - 1)
    full = (1 << soft_width) - 1
    metric = np.zeros(STATES, dtype=np.int64)
    blocks = len(steps) // BLOCK_STEPS
    decisions = np.zeros((blocks * BLOCK_STEPS, STATES), dtype=np.int64)
    changes = np.zeros(blocks * BLOCK_STEPS, dtype=np.int64)
    released_bits = []
    written = 0
    released = False
    for block in range(blocks):
        for j in range(BLOCK_STEPS):
            k = block * BLOCK_STEPS + j
            x_present, x_value, y_present, y_value, change = steps[k]
            xm = x_value + offset
            ym = y_value + offset
            cost_x = (full - xm, xm) if x_present else (0, 0)
            cost_y = (full - ym, ym) if y_present else (0, 0)
            branch = np.array([cost_x[lab >> 1] + cost_y[lab & 1] for lab in range(4)], dtype=np.int64)
            c0 = (metric[PRED0] + branch[LABELS[:, 0]]) & mask
            c1 = (metric[PRED1] + branch[LABELS[:, 1]]) & mask
            d = (((c1 - c0) & mask) >> (width - 1)) & 1
            metric = np.where(d == 1, c1, c0)
            decisions[k] = d
            changes[k] = change
        written = min(written + BLOCK_STEPS, RING_STEPS)
        if written >= BLOCK_STEPS + TRACEBACK_STEPS:
            length = RING_STEPS if not released else BLOCK_STEPS + TRACEBACK_STEPS
            release = length - TRACEBACK_STEPS
            released = True
            state = start(metric, width)
            end = (block + 1) * BLOCK_STEPS - 1
            out = []
            for j in range(length):
                k = end - j
                if j >= length - release:
                    out.append((state >> 5, int(changes[k])))
                state = ((state << 1) & (STATES - 1)) | int(decisions[k, state])
            released_bits.extend(reversed(out))
    return released_bits


def known_offset(soft_width):
    return 1 << (soft_width + 1)


def decode_burst_bitexact(steps, soft_width, start=_best_state):
    """Bit-exact model of one burst: known state 0 at step 0, blocks of 128
    with the continuous release rule, and a last block of any length traced
    from state 0 at the last step through every step not yet released.
    Returns the (bit, change) pairs of every step in step order."""
    width = metric_width(soft_width)
    mask = (1 << width) - 1
    offset = 1 << (soft_width - 1)
    full = (1 << soft_width) - 1
    metric = np.full(STATES, known_offset(soft_width), dtype=np.int64)
    metric[0] = 0
    total = len(steps)
    decisions = np.zeros((total, STATES), dtype=np.int64)
    changes = np.zeros(total, dtype=np.int64)
    released_bits = []
    written = 0
    released = False
    first = 0
    for k in range(total):
        x_present, x_value, y_present, y_value, change = steps[k]
        xm = x_value + offset
        ym = y_value + offset
        cost_x = (full - xm, xm) if x_present else (0, 0)
        cost_y = (full - ym, ym) if y_present else (0, 0)
        branch = np.array([cost_x[lab >> 1] + cost_y[lab & 1] for lab in range(4)], dtype=np.int64)
        c0 = (metric[PRED0] + branch[LABELS[:, 0]]) & mask
        c1 = (metric[PRED1] + branch[LABELS[:, 1]]) & mask
        d = (((c1 - c0) & mask) >> (width - 1)) & 1
        metric = np.where(d == 1, c1, c0)
        decisions[k] = d
        changes[k] = change
        if k == total - 1:
            state = 0
            out = []
            for j in range(k, first - 1, -1):
                out.append((state >> 5, int(changes[j])))
                state = ((state << 1) & (STATES - 1)) | int(decisions[j, state])
            released_bits.extend(reversed(out))
        elif (k + 1) % BLOCK_STEPS == 0:
            written = min(written + BLOCK_STEPS, RING_STEPS)
            if written >= BLOCK_STEPS + TRACEBACK_STEPS:
                length = RING_STEPS if not released else BLOCK_STEPS + TRACEBACK_STEPS
                release = length - TRACEBACK_STEPS
                released = True
                state = start(metric, width)
                out = []
                for j in range(length):
                    step = k - j
                    if j >= length - release:
                        out.append((state >> 5, int(changes[step])))
                    state = ((state << 1) & (STATES - 1)) | int(decisions[step, state])
                released_bits.extend(reversed(out))
                first = k + 1 - TRACEBACK_STEPS
    return released_bits


def released_count(n_steps):
    blocks = n_steps // BLOCK_STEPS
    if blocks < 2:
        return 0
    return RING_STEPS - TRACEBACK_STEPS + (blocks - 2) * BLOCK_STEPS


def decode_float(x_llr, y_llr):
    """Maximum-likelihood sequence decoder with floating-point correlation
    metrics and traceback over the whole sequence. Positive values favour
    bit 0. Returns the decoded bits."""
    n = len(x_llr)
    metric = np.zeros(STATES)
    decisions = np.zeros((n, STATES), dtype=np.uint8)
    sign = 1.0 - 2.0 * np.array([[lab >> 1, lab & 1] for lab in range(4)], dtype=np.float64)
    for k in range(n):
        branch = sign[:, 0] * x_llr[k] + sign[:, 1] * y_llr[k]
        c0 = metric[PRED0] + branch[LABELS[:, 0]]
        c1 = metric[PRED1] + branch[LABELS[:, 1]]
        d = c1 > c0
        decisions[k] = d
        metric = np.where(d, c1, c0)
    state = int(np.argmax(metric))
    bits = np.zeros(n, dtype=np.int64)
    for k in range(n - 1, -1, -1):
        bits[k] = state >> 5
        state = ((state << 1) & (STATES - 1)) | int(decisions[k, state])
    return bits
