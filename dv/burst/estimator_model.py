#!/usr/bin/env python3
# ============================================================================
# estimator_model.py : fixed-point burst estimator and its test vectors
# ============================================================================
"""Fixed-point model of the burst estimators of the burst mode chapter
(section 3), and the vectors of the burst_estimator unit test."""

import argparse
import math
import pathlib
import random
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "burst"))
import burst_study  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
CARRIERS = 16
VALUES = 64
THRESHOLD = 0x1400
LATENCY = 57
STIMULUS_WORDS = 16 + VALUES
EXPECTED_WORDS = 8

GAMMA = {"BPSK": 20860, "8PSK": 20860, "QPSK": 29501}
PSI = {"BPSK": 11769, "8PSK": 11769, "QPSK": 16644}
LAMBDA = 41398913
THETA0 = {"BPSK": 0, "QPSK": 1 << 17, "8PSK": 1 << 16}
MODULATION_CODE = {"BPSK": 0, "QPSK": 1, "8PSK": 3}
BLOCK_DISTANCE = (3, 11, 19, 27)
ALPHA = [round(2 ** 20 * math.atan(2.0 ** -j) / (2 * math.pi)) for j in range(18)]
SEED = [round(2 ** 16 / (1 + (j + 0.5) / 64)) for j in range(64)]
QUARTER = [round(16384 * math.sin(math.pi / 2 * (a + 0.5) / 256)) for a in range(256)]


def preamble_signs():
    bits = [0, 1, 1, 1, 1, 1]
    while len(bits) < 95:
        bits.append(bits[-1] ^ bits[-6])
    signs = [1]
    for bit in bits:
        signs.append(signs[-1] * (1 - 2 * bit))
    return signs


SIGNS = preamble_signs()

# ----------------------------------------------------------------------------
# Arithmetic of the chapter
# ----------------------------------------------------------------------------


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def scaled(value, exponent):
    return value << exponent if exponent >= 0 else value >> -exponent


def wrap(value):
    return ((value + (1 << 19)) % (1 << 20)) - (1 << 19)


def conjugate_product(newer, older):
    real = (newer[0] * older[0] + newer[1] * older[1]) >> 10
    imag = (newer[1] * older[0] - newer[0] * older[1]) >> 10
    return sat(real, 13), sat(imag, 13)


def vector_shift(vectors):
    """Largest g with every rail of every vector in 21 bits after the shift;
    0 for an all-zero group."""
    rails = [c for v in vectors for c in v]
    if not any(rails):
        return 0
    shift = 0
    while all(-(1 << 20) <= (c << (shift + 1)) < (1 << 20) for c in rails):
        shift += 1
    return shift


def arctangent(vector, shift):
    x, y = vector[0] << shift, vector[1] << shift
    if x == 0 and y == 0:
        return 0, 0
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << 19
    for j in range(18):
        if y >= 0:
            x, y, angle = x + (y >> j), y - (x >> j), angle + ALPHA[j]
        else:
            x, y, angle = x - (y >> j), y + (x >> j), angle - ALPHA[j]
    return signed(angle, 20), x


def newton(mantissa):
    """x1 from a 16-bit mantissa with bit 15 set; 0 for a zero mantissa."""
    if mantissa == 0:
        return 0
    seed = SEED[(mantissa >> 9) & 63]
    correction = ((1 << 32) - mantissa * seed) >> 15
    return (seed * correction) >> 16


def reciprocal16(value):
    zeros = 16 - value.bit_length()
    return zeros, newton(value << zeros)


def reciprocal32(value):
    zeros = 32 - value.bit_length()
    return zeros, newton(((value << zeros) >> 16) & 0xFFFF)


def cos_sin(index):
    quadrant, offset = index >> 8, index & 255
    s, c = QUARTER[offset], QUARTER[255 - offset]
    return [(c, s), (-s, c), (-c, -s), (s, -c)][quadrant]


# ----------------------------------------------------------------------------
# Estimator
# ----------------------------------------------------------------------------


def estimate(detection, slots, modulation, reference, reached=None):
    """Hand-off and status of one detection. slots holds the X word in
    physical order; detection['newest'] is the slot of x_c(63). The paths the
    detection takes are added to reached."""
    reached = set() if reached is None else reached
    window = [slots[(detection["newest"] + 1 + k) % VALUES] for k in range(VALUES)]

    lags = {}
    for lag in (8, 32):
        total = [0, 0]
        for k in range(lag, VALUES):
            w = conjugate_product(window[k], window[k - lag])
            s = SIGNS[k] * SIGNS[k - lag]
            total[0] += s * w[0]
            total[1] += s * w[1]
        lags[lag] = tuple(total)
    blocks = []
    for m in range(4):
        ks = range(60 - 4 * m, 64 - 4 * m)
        blocks.append((sum(SIGNS[k] * window[k][0] for k in ks), sum(SIGNS[k] * window[k][1] for k in ks)))
    energy = sum(v[0] ** 2 + v[1] ** 2 for v in window)

    group = [detection["prior"], detection["centre"], detection["after"]]
    shift = vector_shift(group) & ~1
    (_, m_prior), (theta1, m_centre), (_, m_after) = [arctangent(v, shift) for v in group]
    reached.add(f"group shift {shift}")
    if not any(c for v in group for c in v):
        reached.add("all-zero group")
    if any(v[0] < 0 for v in group + [lags[8], lags[32]]):
        reached.add("vector in the left half plane")
    theta8, _ = arctangent(lags[8], vector_shift([lags[8]]))
    theta32, _ = arctangent(lags[32], vector_shift([lags[32]]))
    u8 = 8 * theta1 + wrap(theta8 - 8 * theta1)
    u32 = 4 * u8 + wrap(theta32 - 4 * u8)
    frequency = (u32 << 7) % (1 << 32)

    roots = [math.isqrt(256 * m) for m in (m_prior, m_centre, m_after)]
    curvature = 2 * roots[1] - roots[0] - roots[2]
    difference = roots[2] - roots[0]
    if curvature <= 0:
        delta, peak = 0, roots[1]
        reached.add("D <= 0")
    else:
        zeros, inverse = reciprocal16(curvature)
        raw = -scaled(difference * inverse, zeros - 17)
        delta = max(-16384, min(16384, raw))
        peak = min(roots[1] + scaled(difference ** 2 * inverse, zeros - 34), 65535)
        reached.add("delta clamped high" if raw > 16384 else "delta clamped low" if raw < -16384
                    else "delta inside")
        if peak == 65535:
            reached.add("r_pk clamped")
    tau0 = ((detection["count"] + 2) * (1 << 16) - 2 * delta) % (1 << 24)

    total = [0, 0]
    for m, h in enumerate(BLOCK_DISTANCE):
        index = (scaled(h * u32, -6) % (1 << 20)) >> 10
        c, s = cos_sin(index)
        re, im = blocks[m]
        total[0] += (re * c - im * s + (1 << 13)) >> 14
        total[1] += (im * c + re * s + (1 << 13)) >> 14
    theta_v, _ = arctangent(tuple(total), vector_shift([tuple(total)]))
    if total == [0, 0]:
        reached.add("V zero")
    theta63 = (theta_v - THETA0[modulation] - scaled(delta * u32, -21)) % (1 << 20)

    # r_pk = 0 only for an all-zero group; its reciprocal is taken of 1
    zeros, inverse = reciprocal16(max(peak, 1))
    gain = max(0, min((1 << 24) - 1, scaled(reference * GAMMA[modulation] * inverse,
                                            zeros + shift // 2 - 27)))
    noise64 = max(0, energy - scaled(m_centre * LAMBDA, -(shift + 16)))
    noise = min(scaled(reference * math.isqrt(noise64) * PSI[modulation] * inverse,
                       zeros + shift // 2 - 46), 65535)
    reached.add("G clamped" if gain == (1 << 24) - 1 else "G zero" if gain == 0 else "G inside")
    reached.add("N64 zero" if noise64 == 0 else "N64 above zero")
    reached.add("N_pre clamped" if noise == 65535 else "N_pre inside")

    zeros, inverse = reciprocal32(detection["pair_power"])
    metric = min(scaled(detection["power"] * inverse, zeros - 39), 65535)
    reached.add("metric clamped" if metric == 65535 else "Sp zero" if detection["pair_power"] == 0
                else "metric inside")
    reached.add(f"modulation {modulation}")
    return dict(tau0=tau0, frequency=frequency, phase=theta63 << 12, gain=gain, noise=noise,
                metric=metric, delta=delta, on_time=detection["on_time"])


# ----------------------------------------------------------------------------
# Detector of section 2, for windows of real bursts
# ----------------------------------------------------------------------------


class Window:
    def __init__(self, pointer):
        self.slots = [(0, 0)] * VALUES
        self.pointer = pointer
        self.products = [(0, 0)] * (VALUES - 1)
        self.power = 0

    def push(self, value):
        newest = self.slots[self.pointer]
        new = conjugate_product(value, newest)
        out = self.products[0]
        self.products = self.products[1:] + [new]
        self.power += new[0] ** 2 + new[1] ** 2 - out[0] ** 2 - out[1] ** 2
        self.pointer = (self.pointer + 1) % VALUES
        self.slots = list(self.slots)
        self.slots[self.pointer] = value
        reference = [SIGNS[k] * SIGNS[k - 1] for k in range(1, VALUES)]
        return (sum(d * z[0] for d, z in zip(reference, self.products)),
                sum(d * z[1] for d, z in zip(reference, self.products)))


def detect(samples, first_count, first_on_time, pointers):
    """First detection of a cleared carrier over 16-bit interpolants. Returns
    the detection record, the X word of the centre and the centre index."""
    windows = {0: Window(pointers[0]), 1: Window(pointers[1])}
    history = []
    for i, (ri, rq) in enumerate(samples):
        on_time = (first_on_time + i) % 2
        window = windows[on_time]
        c = window.push((ri >> 4, rq >> 4))
        previous = history[-1] if history else dict(c=(0, 0), s=0, p=0)
        pair = (c[0] + previous["c"][0], c[1] + previous["c"][1])
        entry = dict(c=c, s=window.power, p=pair[0] ** 2 + pair[1] ** 2, sp=window.power + previous["s"],
                     on_time=on_time, count=(first_count + i) % 256, newest=window.pointer,
                     slots=list(window.slots))
        history.append(entry)
        if i < 1:
            continue
        j = i - 1
        candidate = history[j]
        earlier = history[j - 1]["p"] if j >= 1 else 0
        if (256 * candidate["p"] >= THRESHOLD * candidate["sp"] and candidate["p"] > earlier
                and candidate["p"] >= entry["p"]):
            magnitude = lambda v: v[0] ** 2 + v[1] ** 2
            centre = j if j == 0 or magnitude(history[j]["c"]) >= magnitude(history[j - 1]["c"]) else j - 1
            if centre == 0:
                continue
            record = dict(on_time=history[centre]["on_time"], count=history[centre]["count"],
                          newest=history[centre]["newest"], prior=history[centre - 1]["c"],
                          centre=history[centre]["c"], after=history[centre + 1]["c"],
                          power=candidate["p"], pair_power=candidate["sp"])
            return record, history[centre]["slots"], centre
    return None


# ----------------------------------------------------------------------------
# Vector sets
# ----------------------------------------------------------------------------

CONFIG = [("QPSK", 0x4000), ("BPSK", 0x4000), ("8PSK", 0x4000), ("QPSK", 0x1234),
          ("BPSK", 0x2a00), ("8PSK", 0x6000), ("QPSK", 0x7fff), ("QPSK", 0x0001),
          ("BPSK", 0xffff), ("8PSK", 0x0800), ("QPSK", 0x4000), ("BPSK", 0x0000),
          ("8PSK", 0x4000), ("QPSK", 0x2000), ("BPSK", 0x4000), ("8PSK", 0xc000)]


def carriers_of(modulation):
    return [c for c, (m, _) in enumerate(CONFIG) if m == modulation]


def real_bursts(rng, py_rng, cases, bursts, study_check):
    """Detections of real bursts, with the study's fixed-point render run on
    the same interpolants."""
    vectors, agreement = [], {}
    for modulation, esn0, level in cases:
        offsets = rng.uniform(-1 / 16, 1 / 16, size=bursts)
        offsets[0], offsets[-1] = 1 / 16, -1 / 16
        timing = rng.integers(0, 16, size=bursts) / 16
        x, _, _, _ = burst_study.burst_interpolants(rng, bursts, esn0, modulation, 0.35, offsets, timing)
        scale = level * 2 ** 15
        key = f"{modulation} {esn0:g} dB, level {level}"
        agreement[key] = [0, 0, 0, []]
        for b in range(bursts):
            samples = np.round(x[b] * scale)
            samples = [(int(max(-32768, min(32767, v.real))), int(max(-32768, min(32767, v.imag))))
                       for v in samples]
            first_count = py_rng.randrange(256)
            found = detect(samples, first_count, py_rng.randrange(2),
                           (py_rng.randrange(64), py_rng.randrange(64)))
            if found is None:
                agreement[key][2] += 1
                continue
            record, slots, centre = found
            carrier = py_rng.choice(carriers_of(modulation))
            mine = estimate(record, slots, modulation, CONFIG[carrier][1])
            agreement[key][3].append(signed(mine["frequency"], 32) / 2 ** 32 - offsets[b])
            vectors.append(dict(record, carrier=carrier, slots=slots, source=key))
            if study_check:
                complex_samples = np.array([complex(r, q) for r, q in samples])
                study = burst_study.fixed_estimate(complex_samples, list(range(len(samples))), modulation,
                                                   CONFIG[carrier][1], THRESHOLD)
                same = (study is not None and study["centre"] == centre
                        and all(study[k] == mine[k] for k in ("delta", "frequency", "phase", "gain", "noise")))
                agreement[key][0 if same else 1] += 1
    return vectors, agreement


def random_vector(py_rng, amplitude, correlation):
    slots = [(py_rng.randint(-amplitude, amplitude - 1), py_rng.randint(-amplitude, amplitude - 1))
             for _ in range(VALUES)]
    rail = lambda: py_rng.randint(-correlation, correlation - 1)
    power = py_rng.randrange(1 << 39)
    return dict(on_time=py_rng.randrange(2), count=py_rng.randrange(256), newest=py_rng.randrange(64),
                prior=(rail(), rail()), centre=(rail(), rail()), after=(rail(), rail()),
                power=power, pair_power=py_rng.randrange(1 << 32), carrier=py_rng.randrange(CARRIERS),
                slots=slots, source="random")


def edge_vectors(py_rng):
    top = (1 << 18) - 1
    low = -(1 << 18)
    zero = [(0, 0)] * VALUES
    full_negative = [(-2048, -2048)] * VALUES
    full_positive = [(2047, 2047)] * VALUES
    uw = [(2047 * SIGNS[k], 0) for k in range(VALUES)]
    uw_q = [(0, -2047 * SIGNS[k]) for k in range(VALUES)]
    tiny = [(SIGNS[k], SIGNS[k]) for k in range(VALUES)]
    cases = [
        ("zero", zero, (0, 0), (0, 0), (0, 0), 0, 0),
        ("zero group, power", uw, (0, 0), (0, 0), (0, 0), 5, 1),
        ("D below zero", uw, (200000, 0), (1000, 0), (150000, 0), 1 << 38, 1 << 31),
        ("D zero", uw, (4096, 0), (4096, 0), (4096, 0), 1 << 30, 1 << 20),
        ("delta clamp high", uw, (100000, 3), (100010, 0), (900, 0), 1 << 30, 1 << 20),
        ("delta clamp low", uw, (900, 0), (100010, 0), (100000, 0), 1 << 30, 1 << 20),
        ("peak clamp", uw, (0, 1), (94100, 0), (top, top), 1 << 30, 1 << 20),
        ("gain clamp", tiny, (0, 1), (1, 0), (0, -1), 100, 3),
        ("noise zero", zero, (low, low), (low, low), (low, low), (1 << 39) - 1, 1),
        ("full negative window", full_negative, (low, 0), (low, low), (0, low), 1 << 38, 1 << 31),
        ("full positive window", full_positive, (top, top), (top, top), (top, top), 0, (1 << 32) - 1),
        ("axis I positive", uw, (50000, 0), (70000, 0), (50000, 0), 1 << 35, 1 << 28),
        ("axis I negative", uw, (-50000, 0), (-70000, 0), (-50000, 0), 1 << 35, 1 << 28),
        ("axis Q positive", uw_q, (0, 50000), (0, 70000), (0, 40000), 1 << 35, 1 << 28),
        ("axis Q negative", uw_q, (0, -50000), (0, -70000), (0, -60000), 1 << 35, 1 << 28),
        ("minus one", uw, (-1, 0), (-1, -1), (0, -1), 1, 1),
        ("plus one", uw, (1, 0), (1, 1), (0, 1), 1, 1),
        ("metric clamp", uw, (3, 0), (4, 0), (3, 0), (1 << 39) - 1, 1),
    ]
    vectors = []
    for name, slots, prior, centre, after, power, pair_power in cases:
        for carrier in (py_rng.randrange(CARRIERS), py_rng.randrange(CARRIERS)):
            vectors.append(dict(on_time=py_rng.randrange(2), count=py_rng.choice((0, 254, 255, 17)),
                                newest=py_rng.randrange(64), prior=prior, centre=centre, after=after,
                                power=power, pair_power=pair_power, carrier=carrier, slots=slots,
                                source=name))
    return vectors


# ----------------------------------------------------------------------------
# Schedule and files
# ----------------------------------------------------------------------------


def schedule(py_rng, vectors):
    """Issue gaps, restarts and the resulting drops."""
    time = 0
    for number, vector in enumerate(vectors):
        if vector.get("train"):
            gap = 4
        elif number % 5 == 0:
            gap = py_rng.choice((4, 5, 6, 7, 9, 13, 25, 26, 60, 80))
        else:
            gap = 4
        time += gap
        vector["gap"], vector["time"] = gap, time
        vector["restart"] = 0
    # restarts on spaced detections so that no epoch wraps during a flight;
    # offsets 56 and 57 sit on either side of the epoch check
    offsets = (1, 2, 17, 40, 55, 56, 57, 90)
    for turn, number in enumerate(range(7, len(vectors), 23)):
        if not vectors[number].get("train"):
            vectors[number]["restart"] = offsets[turn % len(offsets)]
    bumps = [(v["carrier"], v["time"] + v["restart"]) for v in vectors if v["restart"]]
    for vector in vectors:
        vector["kept"] = not any(c == vector["carrier"] and vector["time"] < b <= vector["time"] + LATENCY - 1
                                 for c, b in bumps)


REQUIRED = (["D <= 0", "delta clamped high", "delta clamped low", "delta inside", "r_pk clamped",
             "all-zero group", "vector in the left half plane", "V zero", "G clamped", "G zero",
             "G inside", "N64 zero", "N64 above zero", "N_pre clamped", "N_pre inside",
             "metric clamped", "Sp zero", "metric inside", "modulation BPSK", "modulation QPSK",
             "modulation 8PSK"] + [f"group shift {g}" for g in range(0, 21, 2)])


def write(folder, vectors, reached):
    folder.mkdir(parents=True, exist_ok=True)
    mask = lambda value, bits: value & ((1 << bits) - 1)
    with open(folder / "stimulus.hex", "w") as stimulus, open(folder / "expected.hex", "w") as expected:
        for v in vectors:
            assert all(-2048 <= c < 2048 for value in v["slots"] for c in value)
            assert all(-(1 << 18) <= c < (1 << 18) for key in ("prior", "centre", "after") for c in v[key])
            words = [v["gap"], v["carrier"], v["on_time"], v["count"], v["newest"],
                     mask(v["prior"][0], 19), mask(v["prior"][1], 19), mask(v["centre"][0], 19),
                     mask(v["centre"][1], 19), mask(v["after"][0], 19), mask(v["after"][1], 19),
                     v["power"], v["pair_power"], v["restart"], int(v["kept"]), 0]
            words += [(mask(i, 12) << 12) | mask(q, 12) for i, q in v["slots"]]
            stimulus.write("\n".join(f"{w:016x}" for w in words) + "\n")
            modulation, reference = CONFIG[v["carrier"]]
            e = estimate(v, v["slots"], modulation, reference, reached)
            out = [e["tau0"], e["frequency"], e["phase"], e["gain"], e["noise"], e["metric"],
                   mask(e["delta"], 17), e["on_time"]]
            expected.write("\n".join(f"{w:016x}" for w in out) + "\n")
    with open(folder / "sources.txt", "w") as sources:
        for number, v in enumerate(vectors):
            sources.write(f"{number} carrier {v['carrier']} {v['source']}\n")
    with open(folder / "count.hex", "w") as count:
        count.write(f"{len(vectors):016x}\n")
    with open(folder / "config.hex", "w") as config:
        for modulation, reference in CONFIG:
            config.write(f"{MODULATION_CODE[modulation]:016x}\n{reference:016x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--bursts", type=int, default=8, help="bursts per real case")
    parser.add_argument("--random", type=int, default=120, help="random vectors")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    # sine table and seeds as the chapter defines them
    assert all(cos_sin(k) == (round(16384 * math.cos(2 * math.pi * (k + 0.5) / 1024)),
                              round(16384 * math.sin(2 * math.pi * (k + 0.5) / 1024))) for k in range(1024))
    assert ALPHA[:3] == [131072, 77376, 40884] and ALPHA[17] == 1

    rng = np.random.default_rng(args.seed)
    py_rng = random.Random(args.seed)
    cases = [("QPSK", 4.0, 0.3), ("QPSK", 4.0, 0.075), ("QPSK", 4.0, 0.025), ("QPSK", 20.0, 0.3),
             ("QPSK", 20.0, 0.9), ("BPSK", 4.0, 0.3), ("8PSK", 12.0, 0.075), ("8PSK", 12.0, 0.5)]
    real, agreement = real_bursts(rng, py_rng, cases, args.bursts, study_check=True)
    vectors = real + edge_vectors(py_rng)
    for number in range(args.random):
        amplitude = py_rng.choice((4, 64, 700, 2048))
        correlation = py_rng.choice((2, 16, 100, 3000, 20000, 1 << 18))
        vectors.append(random_vector(py_rng, amplitude, correlation))
    py_rng.shuffle(vectors)
    # a train of random detections of one carrier at the initiation interval,
    # which fills the pipeline with fifteen of them
    train = [v for v in vectors if v["source"] == "random"][:20]
    for vector in train:
        vectors.remove(vector)
        vector.update(carrier=5, train=True)
    vectors += train
    schedule(py_rng, vectors)
    reached = set()
    write(args.folder, vectors, reached)

    for key, (same, different, missed, errors) in agreement.items():
        spread = 100 * math.sqrt(sum(e * e for e in errors) / max(len(errors), 1))
        print(f"{key}: {same + different} detected, {missed} not detected, "
              f"{same} equal to the study's fixed-point render, {different} different, "
              f"frequency error RMS {spread:.3f}% of Rs")
    kept = sum(v["kept"] for v in vectors)
    print(f"{len(vectors)} detections ({len(real)} from real bursts), {kept} handed off, "
          f"{len(vectors) - kept} dropped as stale")
    missing = [name for name in REQUIRED if name not in reached]
    print(f"{len(REQUIRED) - len(missing)} of {len(REQUIRED)} estimator paths reached")
    if missing:
        print("paths not reached: " + ", ".join(missing))
        sys.exit(1)


if __name__ == "__main__":
    main()
