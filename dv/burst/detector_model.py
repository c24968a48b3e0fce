#!/usr/bin/env python3
# ============================================================================
# detector_model.py : fixed-point burst detector model and its stimulus
# ============================================================================

import argparse
import math
import operator
import pathlib
import random

import numpy as np
import scipy.signal

WINDOW = 64
PRODUCTS = WINDOW - 1
TAIL = 32
SLOTS = 64
COUNT_MODULO = 256
EPOCHS = 4
CARRIERS = 16

# ----------------------------------------------------------------------------
# Preamble
# ----------------------------------------------------------------------------
def differential_bits():
    bits = [0, 1, 1, 1, 1, 1]
    while len(bits) < WINDOW + TAIL - 1:
        bits.append(bits[-1] ^ bits[-6])
    return bits


def preamble_signs():
    signs = [1]
    for bit in differential_bits():
        signs.append(signs[-1] * (1 - 2 * bit))
    return signs


SIGNS = preamble_signs()
REFERENCE = [SIGNS[k] * SIGNS[k - 1] for k in range(1, WINDOW)]


def sat13(value):
    return max(-4096, min(4095, value))


# ----------------------------------------------------------------------------
# Detector of one carrier
# ----------------------------------------------------------------------------
BPSK = "BPSK"


class Detector:
    def __init__(self, carrier, threshold, modulation="QPSK"):
        self.carrier = carrier
        self.threshold = threshold
        self.modulation = modulation
        self.epoch = 1
        self.armed = True
        self.statistic = None
        self.clear()

    def passes(self, peak, pair_power):
        """A BPSK carrier compares with twice THRESHOLD."""
        scale = 128 if self.modulation == BPSK else 256
        return scale * peak >= self.threshold * pair_power

    def clear(self):
        self.values = [[(0, 0)] * WINDOW for _ in range(2)]
        self.real = [[0] * PRODUCTS for _ in range(2)]
        self.imag = [[0] * PRODUCTS for _ in range(2)]
        self.power = [0, 0]
        self.writes = [0, 0]
        self.entries = []

    def rearm(self):
        self.clear()
        self.armed = True

    def restart(self):
        self.clear()
        self.armed = True
        self.epoch = (self.epoch + 1) % EPOCHS

    def item(self, on_time, count, i, q):
        """Correlates one interpolant. Returns the detection made with it as
        the look-ahead, or None. The statistic of the item is kept in
        self.statistic, None when the carrier is not armed."""
        self.statistic = None
        if not self.armed:
            return None
        phase = on_time
        x = (i >> 4, q >> 4)
        previous = self.values[phase][-1]
        newest = (sat13((x[0] * previous[0] + x[1] * previous[1]) >> 10),
                  sat13((x[1] * previous[0] - x[0] * previous[1]) >> 10))
        real = self.real[phase][1:] + [newest[0]]
        imag = self.imag[phase][1:] + [newest[1]]
        leaving = (self.real[phase][0], self.imag[phase][0])
        self.real[phase] = real
        self.imag[phase] = imag
        self.power[phase] += newest[0] ** 2 + newest[1] ** 2 - leaving[0] ** 2 - leaving[1] ** 2
        assert self.power[phase] == sum(map(operator.mul, real, real)) + sum(map(operator.mul, imag, imag))
        assert self.power[phase] < 1 << 31
        old_values = self.values[phase]
        self.values[phase] = old_values[1:] + [x]

        correlation = (sum(map(operator.mul, REFERENCE, real)), sum(map(operator.mul, REFERENCE, imag)))
        last = self.entries[-1] if self.entries else None
        last_correlation = last["correlation"] if last else (0, 0)
        pair = (correlation[0] + last_correlation[0], correlation[1] + last_correlation[1])
        peak = pair[0] ** 2 + pair[1] ** 2
        pair_power = self.power[phase] + (last["power"] if last else 0)
        entry = {
            "correlation": correlation,
            "power": self.power[phase],
            "peak": peak,
            "pair_power": pair_power,
            "passed": self.passes(peak, pair_power),
            "risen": peak > (last["peak"] if last else 0),
            "count": count,
            "on_time": on_time,
        }

        self.statistic = entry
        detection = None
        if last and last["passed"] and last["risen"] and last["peak"] >= peak:
            detection = self.record(entry, old_values)
            self.armed = False
        else:
            self.writes[phase] += 1
        self.entries = (self.entries + [entry])[-4:]
        return detection

    def record(self, look_ahead, look_ahead_window):
        detected = self.entries[-1]
        earlier = self.entries[-2] if len(self.entries) >= 2 else None
        earliest = self.entries[-3] if len(self.entries) >= 3 else None
        zero = (0, 0)

        def magnitude(value):
            return value[0] ** 2 + value[1] ** 2

        earlier_correlation = earlier["correlation"] if earlier else zero
        if magnitude(detected["correlation"]) >= magnitude(earlier_correlation):
            on_time = detected["on_time"]
            count = detected["count"]
            triple = (earlier_correlation, detected["correlation"], look_ahead["correlation"])
            window = self.values[on_time]
        else:
            on_time = 1 - detected["on_time"]
            count = (detected["count"] - 1) % COUNT_MODULO
            triple = (earliest["correlation"] if earliest else zero, earlier_correlation,
                      detected["correlation"])
            window = look_ahead_window
        return {
            "carrier": self.carrier,
            "epoch": self.epoch,
            "on_time": on_time,
            "count": count,
            "newest_slot": (self.writes[on_time] - 1) % SLOTS,
            "triple": triple,
            "peak": detected["peak"],
            "pair_power": detected["pair_power"],
            "window": window,
        }


# ----------------------------------------------------------------------------
# Interpolants
# ----------------------------------------------------------------------------
OVERSAMPLE = 16
SPAN = 12
ROLLOFF = 0.35
NOISE_RAIL = 800.0


def rrc(rolloff, points):
    u = np.arange(-SPAN * points, SPAN * points + 1) / points
    a = rolloff
    with np.errstate(divide="ignore", invalid="ignore"):
        taps = ((np.sin(np.pi * u * (1 - a)) + 4 * a * u * np.cos(np.pi * u * (1 + a)))
                / (np.pi * u * (1 - (4 * a * u) ** 2)))
    taps = np.where(np.abs(u) < 1e-9, 1 - a + 4 * a / np.pi, taps)
    edge = np.abs(np.abs(u) - 1 / (4 * a)) < 1e-9
    edge_value = (a / np.sqrt(2)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
    taps = np.where(edge, edge_value, taps)
    return taps / np.sqrt(np.sum(taps ** 2))


def convolve(signal, taps, fast):
    if fast:
        return scipy.signal.fftconvolve(signal, taps)
    return np.convolve(signal, taps)


def carrier_signal(rng, segments, timing, modulation="QPSK", fast=False, noise_rail=NOISE_RAIL):
    """Matched-filter interpolants at half-symbol spacing for a list of
    (idle symbols, burst symbols, Es/N0 dB, frequency offset) segments. The
    noise is continuous, Es/N0 sets the level of each burst against it. A
    segment with a fifth element False holds data without a preamble."""
    if modulation == BPSK:
        points, angle = np.array([1.0 + 0j, -1.0 + 0j]), 0.0
    else:
        points, angle = np.exp(1j * (np.pi / 4 + np.pi / 2 * np.arange(4))), np.pi / 4
    total = sum(segment[0] + segment[1] for segment in segments) + 2 * SPAN
    symbols = np.zeros(total, dtype=complex)
    position = 0
    rotation = np.ones(total * OVERSAMPLE, dtype=complex)
    for idle, burst, esn0_db, offset, *flag in segments:
        start = position + idle
        position = start + burst
        if burst == 0:
            continue
        amplitude = math.sqrt(10 ** (esn0_db / 10))
        preamble = np.array(SIGNS, dtype=float) * np.exp(1j * angle)
        if flag and not flag[0]:
            preamble = preamble[:0]
        data = rng.choice(points, size=burst - len(preamble))
        symbols[start:start + burst] = amplitude * np.concatenate([preamble, data])
        phase0 = rng.uniform(0, 2 * np.pi)
        n = np.arange((start - SPAN) * OVERSAMPLE, (start + burst + SPAN) * OVERSAMPLE)
        rotation[n] = np.exp(1j * (2 * np.pi * offset * n / OVERSAMPLE + phase0))

    taps = rrc(ROLLOFF, OVERSAMPLE)
    upsampled = np.zeros(total * OVERSAMPLE, dtype=complex)
    upsampled[::OVERSAMPLE] = symbols
    shaped = convolve(upsampled, taps, fast)[:total * OVERSAMPLE] * rotation
    sigma = math.sqrt(0.5)
    shaped += sigma * (rng.standard_normal(shaped.size) + 1j * rng.standard_normal(shaped.size))
    filtered = convolve(shaped, taps, fast)[:shaped.size]
    delay = 2 * SPAN * OVERSAMPLE
    index = np.arange(delay + timing, filtered.size, OVERSAMPLE // 2)
    samples = filtered[index] * noise_rail / sigma
    rails = np.clip(np.round(np.stack([samples.real, samples.imag], axis=1)), -32768, 32767)
    return rails.astype(np.int64)


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
# carrier: threshold (U8.8), burst_rate. Carriers 1 and 3 share a rate, so
# their detections leave the queue in order of arrival.
CARRIER_PLAN = {
    0: (0x1400, 0x2000_0000_0000),
    1: (0x1400, 0x1800_0000_0000),
    3: (0x1400, 0x1800_0000_0000),
    6: (0x0800, 0x1000_0000_0000),
    9: (0x0300, 0x0C00_0000_0000),
    15: (0x1400, 0x1000_0000_0000),
}

# BPSK carriers on long runs of data, each followed by real bursts. The even
# carriers run at Es/N0 20 dB, the odd ones near noise-free.
DATA_CARRIERS = 8
DATA_PLAN = {carrier: (0x1400, (0x1000 + 0x100 * carrier) << 32) for carrier in range(DATA_CARRIERS)}
DATA_GUARD = 60
DATA_BOUND = 2
DATA_BOUND_SYMBOLS = 2_000_000

# Mean clocks between the items of a carrier. Carriers 0, 1 and 3 run at one
# spacing on one burst plan, so their unique words end within a few clocks.
# The nominal pass stays below 0.48 items a clock, the dense one near 1.
SPACING = {
    "nominal": {0: 11, 1: 11, 3: 11, 6: 14, 9: 20, 15: 14},
    "dense": {0: 4, 1: 4, 3: 4, 6: 5, 9: 6, 15: 5},
    "data": {carrier: 8 + carrier % 3 for carrier in range(DATA_CARRIERS)},
}
JITTER = {0: 0, 1: 0, 3: 0, 6: 1, 9: 2, 15: 1}
DATA_JITTER = {carrier: 1 for carrier in range(DATA_CARRIERS)}
LOADS = ["close", "data", "dense", "nominal"]
REARM_DELAY = 400
QUIET_BEFORE_RESTART = 200


def burst_plan(rng, rounds):
    return [(int(rng.integers(80, 300)), int(rng.integers(100, 160))) for _ in range(rounds)]


def segments_for(rng, plan):
    segments = []
    for idle, burst in plan:
        esn0 = 20.0 if rng.random() < 0.5 else 4.0
        offset = float(rng.uniform(-1 / 16, 1 / 16))
        segments.append((idle, burst, esn0, offset))
    segments.append((60, 0, 0.0, 0.0))
    return segments


def schedule(rng, streams, spacing, jitters=JITTER):
    """Clock of every item, one item a clock, a carrier's items at least 3
    clocks apart, each carrier on its own nominal grid."""
    due = {carrier: int(rng.integers(0, 4)) for carrier in streams}
    last = {carrier: -10 for carrier in streams}
    position = {carrier: 0 for carrier in streams}
    items = []
    clock = 0
    while any(position[c] < len(streams[c]) for c in streams):
        ready = [c for c in streams if position[c] < len(streams[c]) and due[c] <= clock
                 and clock - last[c] >= 3]
        if ready:
            carrier = min(ready, key=lambda c: (due[c], rng.random()))
            items.append((clock, carrier, position[carrier]))
            position[carrier] += 1
            last[carrier] = clock
            jitter = jitters[carrier]
            due[carrier] += spacing[carrier] + int(rng.integers(-jitter, jitter + 1))
        clock += 1
    return items


def schedule_close(rng, streams):
    """Clock of every item in short runs: one carrier in consecutive clocks,
    two carriers alternating, so each is 2 clocks apart, or a mix of both,
    with idle clocks between some runs. The carrier with the most items left
    is the likeliest pick."""
    position = {carrier: 0 for carrier in streams}
    items = []
    clock = 0
    chooser = random.Random(int(rng.integers(1 << 31)))

    def left(carrier):
        return len(streams[carrier]) - position[carrier]

    def pick(exclude=None):
        choices = [c for c in streams if left(c) > 0 and c != exclude]
        if not choices:
            return None
        return chooser.choices(choices, weights=[left(c) for c in choices])[0]

    while any(left(c) > 0 for c in streams):
        first = pick()
        second = pick(first)
        kind = chooser.random()
        if kind < 0.3 or second is None:
            pattern = [first] * chooser.randint(2, 6)
        elif kind < 0.6:
            pattern = [first, second] * chooser.randint(2, 4)
        elif kind < 0.85:
            pattern = [first, first, second] * chooser.randint(1, 3)
        else:
            pattern = []
            clock += chooser.randint(1, 11)
        for carrier in pattern:
            if left(carrier) > 0:
                items.append((clock, carrier, position[carrier]))
                position[carrier] += 1
                clock += 1
    return items


def build(seed, rounds, load, keep_statistics=True):
    rng = np.random.default_rng(seed)
    streams = {}
    real_bursts = {}
    if load == "data":
        plan = DATA_PLAN
        modulation = {carrier: BPSK for carrier in plan}
        for carrier in plan:
            esn0, rail = (20.0, NOISE_RAIL) if carrier % 2 == 0 else (40.0, NOISE_RAIL / 10)
            offset = float(rng.uniform(-1 / 16, 1 / 16))
            segments = [(0, rounds, esn0, offset, False)]
            first = rounds + DATA_GUARD
            real_bursts[carrier] = []
            for burst in range(3):
                idle = DATA_GUARD if burst == 0 else int(rng.integers(200, 301))
                start = (sum(segment[0] + segment[1] for segment in segments) + idle)
                real_bursts[carrier].append(start)
                segments.append((idle, int(rng.integers(100, 160)), esn0,
                                 float(rng.uniform(-1 / 16, 1 / 16))))
            assert real_bursts[carrier][0] == first
            segments.append((60, 0, 0.0, 0.0))
            timing = int(rng.integers(0, OVERSAMPLE))
            streams[carrier] = carrier_signal(rng, segments, timing, BPSK, fast=True,
                                              noise_rail=rail)
        items = schedule(rng, streams, SPACING[load], DATA_JITTER)
    else:
        plan = CARRIER_PLAN
        modulation = {carrier: "QPSK" for carrier in plan}
        shared = burst_plan(rng, rounds)
        for carrier in plan:
            own_plan = shared if carrier in (0, 1, 3) else burst_plan(rng, rounds)
            timing = int(rng.integers(0, OVERSAMPLE))
            streams[carrier] = carrier_signal(rng, segments_for(rng, own_plan), timing)
        if load == "close":
            items = schedule_close(rng, streams)
        else:
            items = schedule(rng, streams, SPACING[load])
    used = {clock for clock, _, _ in items}

    detectors = {c: Detector(c, plan[c][0], modulation[c]) for c in plan}
    counts = {c: 0 for c in plan}
    on_time = {c: 0 for c in plan}
    previous_clock = {c: -10 for c in plan}
    rearm_at = {}
    restart_done = {c: load == "data" for c in plan}
    last_detection = {c: -10 ** 9 for c in plan}
    events = []
    detections = []
    statistics = []

    for clock, carrier, index in items:
        detector = detectors[carrier]
        value = streams[carrier][index]

        # Rearm after the burst, in the clock of an item or before it. An item
        # in the clock of the rearm belongs to the cleared windows. On the data
        # load the testbench rearms REARM_DELAY clocks after each detection of
        # the block, so the stimulus holds no rearm.
        if carrier in rearm_at and clock >= rearm_at[carrier]:
            rearm_clock = rearm_at.pop(carrier)
            if load != "data":
                if rng.random() < 0.5:
                    rearm_clock = clock
                events.append((rearm_clock, 1, carrier, 0, 0, 0, 0))
            detector.rearm()

        # One restart per carrier in the middle of a window, one clock after an
        # item, and an item of the old epoch afterwards that must be dropped
        gap = clock - previous_clock[carrier]
        if (not restart_done[carrier] and detector.armed and index > len(streams[carrier]) // 3
                and clock - last_detection[carrier] > QUIET_BEFORE_RESTART and gap >= 7
                and rng.random() < 0.05):
            restart_done[carrier] = True
            restart_clock = previous_clock[carrier] + 1
            events.append((restart_clock, 2, carrier, 0, 0, 0, 0))
            detector.restart()
            counts[carrier] = 0
            on_time[carrier] = 0
            for stale_clock in range(restart_clock + 2, clock - 2):
                if stale_clock not in used:
                    used.add(stale_clock)
                    events.append((stale_clock, 3, carrier, 1, 0, int(value[1]), int(value[0])))
                    break

        events.append((clock, 0, carrier, on_time[carrier], counts[carrier], int(value[0]),
                       int(value[1])))
        detection = detector.item(on_time[carrier], counts[carrier], int(value[0]), int(value[1]))
        if detector.statistic and keep_statistics:
            statistics.append((clock, carrier, detector.statistic))
        if detection:
            detection["index"] = index
            detections.append(detection)
            last_detection[carrier] = clock
            rearm_at[carrier] = clock + REARM_DELAY
        counts[carrier] = (counts[carrier] + 1) % COUNT_MODULO
        on_time[carrier] ^= 1
        previous_clock[carrier] = clock

    events.sort(key=lambda event: event[0])

    # An item is dropped before B7 by a clear of its carrier in the 7 clocks
    # after it enters
    clears = {c: [] for c in plan}
    for clock, kind, carrier, *_ in events:
        if kind in (1, 2):
            clears[carrier].append(clock)
    statistics = [(clock, carrier, entry) for clock, carrier, entry in statistics
                  if not any(clock < clear <= clock + 7 for clear in clears[carrier])]
    return dict(plan=plan, modulation=modulation, events=events, detections=detections,
                statistics=statistics, real_bursts=real_bursts)


def check_spacing(events, close):
    last = {}
    previous_clock = -1
    for clock, kind, carrier, *_ in events:
        if kind in (0, 3):
            assert clock > previous_clock, "two items in one clock"
            assert close or clock - last.get(carrier, -10) >= 3, \
                "items of a carrier closer than 3 clocks"
            last[carrier] = clock
            previous_clock = clock


def data_verdict(model, symbols):
    """Detections on the data runs against the bound, and the real bursts that
    the model finds. A detection is real when its look-ahead falls within 80
    symbols of a burst start."""
    false = 0
    found = set()
    for d in model["detections"]:
        symbol = d["index"] // 2
        hits = [start for start in model["real_bursts"][d["carrier"]]
                if start + WINDOW - 2 <= symbol <= start + 80]
        if hits:
            found.add((d["carrier"], hits[0]))
        else:
            false += 1
    bursts = sum(len(starts) for starts in model["real_bursts"].values())
    bound = DATA_BOUND * symbols // DATA_BOUND_SYMBOLS
    return false, len(found), bursts, bound


def write(directory, model, bound=None):
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / "config.txt", "w") as handle:
        for carrier, (threshold, rate) in model["plan"].items():
            modulation = 0 if model["modulation"][carrier] == BPSK else 1
            handle.write(f"{carrier} {threshold} {rate >> 24} {rate & 0xFFFFFF} {modulation}\n")
    with open(directory / "stimulus.txt", "w") as handle:
        for event in model["events"]:
            handle.write(" ".join(str(value) for value in event) + "\n")
    with open(directory / "expected.txt", "w") as handle:
        for d in model["detections"]:
            triple = " ".join(f"{c[0]} {c[1]}" for c in d["triple"])
            handle.write(f"{d['carrier']} {d['epoch']} {d['on_time']} {d['count']} "
                         f"{d['newest_slot']} {triple} {d['peak']} {d['pair_power']}\n")
    with open(directory / "windows.txt", "w") as handle:
        for d in model["detections"]:
            handle.write(" ".join(f"{x[0]} {x[1]}" for x in d["window"]) + "\n")
    with open(directory / "statistics.txt", "w") as handle:
        for _, carrier, entry in model["statistics"]:
            handle.write(f"{carrier} {entry['on_time']} {entry['count']} {entry['correlation'][0]} "
                         f"{entry['correlation'][1]} {entry['peak']} {entry['pair_power']}\n")
    with open(directory / "bound.txt", "w") as handle:
        handle.write(f"{len(model['detections']) if bound is None else bound}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("directory", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rounds", type=int, default=6,
                        help="bursts a carrier, or data symbols a carrier for the data load")
    parser.add_argument("--load", choices=LOADS, default="nominal")
    args = parser.parse_args()
    model = build(args.seed, args.rounds, args.load, keep_statistics=args.load != "data")
    check_spacing(model["events"], args.load == "close")
    detections = model["detections"]
    per_carrier = {c: sum(1 for d in detections if d["carrier"] == c) for c in model["plan"]}
    items = sum(1 for e in model["events"] if e[1] == 0)
    close = 0
    last = {}
    for clock, kind, carrier, *_ in model["events"]:
        if kind == 0:
            close += clock - last.get(carrier, -10) <= 2
            last[carrier] = clock
    print(f"model: {items} items, {close} within 2 clocks of the carrier's last, "
          f"{len(model['statistics'])} statistics, {len(detections)} detections {per_carrier}, "
          f"last clock {model['events'][-1][0]}")
    bound = None
    if args.load == "data":
        symbols = args.rounds * len(model["plan"])
        false, found, bursts, limit = data_verdict(model, symbols)
        bound = found + limit
        print(f"model: {symbols} BPSK data symbols, {false} detections on data "
              f"(bound {limit}), {found} of {bursts} real bursts detected")
        if found < bursts:
            print("TEST FAILED model misses a real burst")
            raise SystemExit(1)
    write(args.directory, model, bound)


if __name__ == "__main__":
    main()
