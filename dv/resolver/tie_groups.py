# ============================================================================
# tie_groups.py : 8PSK tie groups from the punctured code
# ============================================================================

import argparse
import random
import re
import sys

# code and puncturing as the framing chapter gives them
GENERATOR_X = 0o171
GENERATOR_Y = 0o133
CONSTRAINT = 7
ORDERS = {
    "1/2": ["X1", "Y1"],
    "2/3": ["X1", "Y1", "Y2"],
    "3/4": ["X1", "Y1", "Y2", "X3"],
    "5/6": ["X1", "Y1", "Y2", "X3", "Y4", "X5"],
    "7/8": ["X1", "Y1", "Y2", "Y3", "Y4", "X5", "Y6", "X7"],
}
RATES = list(ORDERS)
RATE_NAMES = {"1/2": "1_2", "2/3": "2_3", "3/4": "3_4", "5/6": "5_6", "7/8": "7_8"}
CHECK_END = 1
CHECK_SPAN = 50

# per-symbol inversion (c0, c1, c2) and the map field change that gives it
PATTERNS = [((1, 1, 0), 4), ((1, 0, 0), 8), ((0, 1, 0), 12)]


def lcm(a, b):
    x, y = a, b
    while y:
        x, y = y, x % y
    return a * b // x


def parity(x):
    return bin(x).count("1") & 1


def periodic_code_basis(rate, period):
    """Columns of the map from a periodic input to its periodic punctured
    output, one serial period of 'period' code bits starting at X1."""
    order = ORDERS[rate]
    length = len(order)
    steps = max(int(name[1:]) for name in order)
    periods = period // length
    inputs = periods * steps
    columns = []
    for k in range(inputs):
        # circular encoding of a unit impulse at input step k
        out = []
        for p in range(periods):
            for name in order:
                step = p * steps + int(name[1:]) - 1
                window = 0
                for d in range(CONSTRAINT):
                    if (step - d) % inputs == k:
                        window |= 1 << (CONSTRAINT - 1 - d)
                generator = GENERATOR_X if name[0] == "X" else GENERATOR_Y
                out.append(parity(window & generator))
        columns.append(out)
    return columns


def in_span(columns, target):
    """GF(2) membership test by elimination."""
    rows = []
    for c in columns:
        v = int("".join(str(b) for b in c), 2)
        for r in rows:
            v = min(v, v ^ r)
        if v:
            rows.append(v)
            rows.sort(reverse=True)
    v = int("".join(str(b) for b in target), 2)
    for r in sorted(rows, reverse=True):
        v = min(v, v ^ r)
    return v == 0


def ties_from_encoder(rate, phase):
    """Map field changes whose inversion pattern is a periodic codeword at
    this phase. Code bit n has symbol slot n mod 3 and position (n + phase)
    mod L, so serial position s carries slot (s - phase) mod 3."""
    length = len(ORDERS[rate])
    # long enough that a pattern of period 3 repeats whole, and the circular
    # input covers the encoder memory
    period = lcm(3, length)
    while period // length * (max(int(n[1:]) for n in ORDERS[rate])) < 2 * CONSTRAINT:
        period *= 2
    columns = periodic_code_basis(rate, period)
    found = set()
    for pattern, change in PATTERNS:
        target = [pattern[(s - phase) % 3] for s in range(period)]
        if in_span(columns, target):
            found.add(change)
    return found


def ties_from_checks(rate, phase, taps):
    """The same from the check taps: the pattern must give a zero syndrome at
    every check position of the phase, for every alignment that occurs."""
    length = len(ORDERS[rate])
    found = set()
    for pattern, change in PATTERNS:
        ok = True
        for n in range(CHECK_SPAN, CHECK_SPAN + 3 * length):
            if (n + phase) % length != CHECK_END:
                continue
            if sum(pattern[(n - t) % 3] for t in taps) & 1:
                ok = False
        if ok:
            found.add(change)
    return found


def read_taps(package_path):
    text = open(package_path).read()
    taps = {}
    for rate in RATES:
        m = re.search(r"CHECK_%s\s*=\s*50'h([0-9a-fA-F_]+)" % RATE_NAMES[rate], text)
        mask = int(m.group(1).replace("_", ""), 16)
        taps[rate] = [i for i in range(CHECK_SPAN) if (mask >> i) & 1]
    return taps


def read_rtl_table(package_path):
    """Tie masks of the resolver package, bit 0 for a map change of 4,
    bit 1 for 8, bit 2 for 12, one digit per phase 7 down to 0."""
    text = open(package_path).read()
    table = {}
    for rate in RATES:
        m = re.search(r"TIES_%s\s*=\s*24'o([0-7_]+)" % RATE_NAMES[rate], text)
        if not m:
            return None
        digits = m.group(1).replace("_", "")
        value = int(digits, 8)
        table[rate] = {}
        for phase in range(8):
            mask = (value >> (3 * phase)) & 7
            table[rate][phase] = {change for bit, (_, change) in enumerate(PATTERNS) if (mask >> bit) & 1}
    return table


# symmetry table of the resolver chapter, one row per floor(m / 2), for j = 0
# and j = 1: (triple index, negated) for u0, u1, u2
SYMMETRY_ROWS = [
    [[(0, 0), (1, 0), (2, 0)], [(0, 1), (1, 0), (2, 0)]],
    [[(1, 1), (0, 0), (2, 1)], [(1, 0), (0, 0), (2, 1)]],
    [[(0, 1), (1, 1), (2, 0)], [(0, 0), (1, 1), (2, 0)]],
    [[(1, 0), (0, 1), (2, 1)], [(1, 1), (0, 1), (2, 1)]],
]


def label_bits(k):
    label = k ^ (k >> 1)
    return [(label >> 2) & 1, (label >> 1) & 1, label & 1]


def serial_code(rate, steps, rng):
    """Punctured serial code bits of random data, encoder state zero at start."""
    order = ORDERS[rate]
    per_period = max(int(name[1:]) for name in order)
    data = [rng.randrange(2) for _ in range(steps)]
    pairs = []
    state = 0
    for bit in data:
        window = (bit << (CONSTRAINT - 1)) | state
        pairs.append((parity(window & GENERATOR_X), parity(window & GENERATOR_Y)))
        state = window >> 1
    out = []
    for start in range(0, steps - per_period + 1, per_period):
        for name in order:
            out.append(pairs[start + int(name[1:]) - 1][0 if name[0] == "X" else 1])
    return out


def ties_by_simulation(rate, taps, rng):
    """Hypotheses with equal syndromes on a random stream, from the symbol
    geometry: T0 decides to the label of the received point, and T45 to that
    of the point 45 degrees below it. Returns, per hypothesis (s, p), the set
    of hypotheses that gave the same syndromes."""
    length = len(ORDERS[rate])
    code = serial_code(rate, 4200, rng)
    code = code[:len(code) // 3 * 3]
    labels = [4 * code[3 * k] + 2 * code[3 * k + 1] + code[3 * k + 2] for k in range(len(code) // 3)]
    points = [[k for k in range(8) if k ^ (k >> 1) == label][0] for label in labels]
    sequences = {}
    for s in range(16):
        j, m = s >> 3, s & 7
        hard = []
        for k in points:
            triple = label_bits(k) if m % 2 == 0 else label_bits((k - 1) % 8)
            hard += [triple[index] ^ negated for index, negated in SYMMETRY_ROWS[m >> 1][j]]
        for phase in range(length):
            sequences[(s, phase)] = tuple(sum(hard[n - t] for t in taps) & 1
                                          for n in range(CHECK_SPAN, len(hard))
                                          if (n + phase) % length == CHECK_END)
    same = {}
    for h, seq in sequences.items():
        same[h] = {g for g, other in sequences.items() if other == seq}
    return same


def group(found):
    members = {0}
    for change in found:
        members |= {m ^ change for m in members}
    return members


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--package", required=True)
    args = parser.parse_args()
    taps = read_taps(args.package)
    rtl = read_rtl_table(args.package)
    failures = 0
    if rtl is None:
        print("tie table missing from %s" % args.package)
        failures += 1
    for rate in RATES:
        length = len(ORDERS[rate])
        line = []
        for phase in range(length):
            encoder = ties_from_encoder(rate, phase)
            checks = ties_from_checks(rate, phase, taps[rate])
            if encoder != checks:
                print("rate %s phase %d: encoder ties %s, check taps %s" % (rate, phase, sorted(encoder), sorted(checks)))
                failures += 1
            if encoder and len(group(encoder)) != len(encoder) + 1:
                print("rate %s phase %d: ties %s are not a group" % (rate, phase, sorted(encoder)))
                failures += 1
            if rtl is not None and rtl[rate][phase] != encoder:
                print("rate %s phase %d: package ties %s, computed %s" % (rate, phase, sorted(rtl[rate][phase]), sorted(encoder)))
                failures += 1
            line.append("p%d:%s" % (phase, "+".join(str(c) for c in sorted(encoder)) or "-"))
        if rtl is not None:
            for phase in range(length, 8):
                if rtl[rate][phase]:
                    print("rate %s phase %d: package ties on an unused phase" % (rate, phase))
                    failures += 1
        print("rate %s ties (map xor) %s" % (rate, " ".join(line)))
        same = ties_by_simulation(rate, taps[rate], random.Random(7))
        for (s, phase), members in sorted(same.items()):
            want = {(x, phase) for x in group(ties_from_encoder(rate, phase)) for x in [s ^ x]}
            if members != want:
                print("rate %s symmetry %d phase %d: equal syndromes with %s, table gives %s"
                      % (rate, s, phase, sorted(members), sorted(want)))
                failures += 1
    if failures:
        print("TEST FAILED %d tie table faults" % failures)
        sys.exit(1)
    print("TEST PASSED tie groups of the package match the encoder and the check taps,"
          " and a random stream ties exactly those hypotheses")


if __name__ == "__main__":
    main()
