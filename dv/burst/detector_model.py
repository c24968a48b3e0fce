#!/usr/bin/env python3
# ============================================================================
# detector_model.py : fixed-point burst detector model and its stimulus
# ============================================================================

import argparse
import math
import pathlib

import numpy as np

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
class Detector:
    def __init__(self, carrier, threshold):
        self.carrier = carrier
        self.threshold = threshold
        self.epoch = 1
        self.armed = True
        self.clear()

    def clear(self):
        self.values = [[(0, 0)] * WINDOW for _ in range(2)]
        self.products = [[(0, 0)] * PRODUCTS for _ in range(2)]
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
        the look-ahead, or None."""
        if not self.armed:
            return None
        phase = on_time
        x = (i >> 4, q >> 4)
        previous = self.values[phase][-1]
        newest = (sat13((x[0] * previous[0] + x[1] * previous[1]) >> 10),
                  sat13((x[1] * previous[0] - x[0] * previous[1]) >> 10))
        leaving = self.products[phase][0]
        self.products[phase] = self.products[phase][1:] + [newest]
        self.power[phase] += newest[0] ** 2 + newest[1] ** 2 - leaving[0] ** 2 - leaving[1] ** 2
        assert self.power[phase] == sum(z[0] ** 2 + z[1] ** 2 for z in self.products[phase])
        assert self.power[phase] < 1 << 31
        old_values = self.values[phase]
        self.values[phase] = old_values[1:] + [x]

        correlation = (sum(d * z[0] for d, z in zip(REFERENCE, self.products[phase])),
                       sum(d * z[1] for d, z in zip(REFERENCE, self.products[phase])))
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
            "passed": 256 * peak >= self.threshold * pair_power,
            "risen": peak > (last["peak"] if last else 0),
            "count": count,
            "on_time": on_time,
        }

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


def carrier_signal(rng, segments, timing):
    """Matched-filter interpolants at half-symbol spacing for a list of
    (idle symbols, burst symbols, Es/N0 dB, frequency offset) segments. The
    noise is continuous, Es/N0 sets the level of each burst against it."""
    points = np.exp(1j * (np.pi / 4 + np.pi / 2 * np.arange(4)))
    total = sum(idle + burst for idle, burst, _, _ in segments) + 2 * SPAN
    symbols = np.zeros(total, dtype=complex)
    position = 0
    rotation = np.ones(total * OVERSAMPLE, dtype=complex)
    for idle, burst, esn0_db, offset in segments:
        start = position + idle
        position = start + burst
        if burst == 0:
            continue
        amplitude = math.sqrt(10 ** (esn0_db / 10))
        preamble = np.array(SIGNS, dtype=float) * np.exp(1j * np.pi / 4)
        data = rng.choice(points, size=burst - len(preamble))
        symbols[start:start + burst] = amplitude * np.concatenate([preamble, data])
        phase0 = rng.uniform(0, 2 * np.pi)
        n = np.arange((start - SPAN) * OVERSAMPLE, (start + burst + SPAN) * OVERSAMPLE)
        rotation[n] = np.exp(1j * (2 * np.pi * offset * n / OVERSAMPLE + phase0))

    taps = rrc(ROLLOFF, OVERSAMPLE)
    upsampled = np.zeros(total * OVERSAMPLE, dtype=complex)
    upsampled[::OVERSAMPLE] = symbols
    shaped = np.convolve(upsampled, taps)[:total * OVERSAMPLE] * rotation
    sigma = math.sqrt(0.5)
    shaped += sigma * (rng.standard_normal(shaped.size) + 1j * rng.standard_normal(shaped.size))
    filtered = np.convolve(shaped, taps)[:shaped.size]
    delay = 2 * SPAN * OVERSAMPLE
    index = np.arange(delay + timing, filtered.size, OVERSAMPLE // 2)
    samples = filtered[index] * NOISE_RAIL / sigma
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

# Mean clocks between the items of a carrier. Carriers 0, 1 and 3 run at one
# spacing on one burst plan, so their unique words end within a few clocks.
# The nominal pass stays below 0.48 items a clock, the dense one near 1.
SPACING = {
    "nominal": {0: 11, 1: 11, 3: 11, 6: 14, 9: 20, 15: 14},
    "dense": {0: 4, 1: 4, 3: 4, 6: 5, 9: 6, 15: 5},
}
JITTER = {0: 0, 1: 0, 3: 0, 6: 1, 9: 2, 15: 1}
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


def schedule(rng, streams, spacing):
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
            jitter = JITTER[carrier]
            due[carrier] += spacing[carrier] + int(rng.integers(-jitter, jitter + 1))
        clock += 1
    return items


def build(seed, rounds, pass_name):
    rng = np.random.default_rng(seed)
    plan = burst_plan(rng, rounds)
    streams = {}
    for carrier in CARRIER_PLAN:
        own_plan = plan if carrier in (0, 1, 3) else burst_plan(rng, rounds)
        timing = int(rng.integers(0, OVERSAMPLE))
        streams[carrier] = carrier_signal(rng, segments_for(rng, own_plan), timing)
    items = schedule(rng, streams, SPACING[pass_name])
    used = {clock for clock, _, _ in items}

    detectors = {c: Detector(c, CARRIER_PLAN[c][0]) for c in CARRIER_PLAN}
    counts = {c: 0 for c in CARRIER_PLAN}
    on_time = {c: 0 for c in CARRIER_PLAN}
    previous_clock = {c: -10 for c in CARRIER_PLAN}
    rearm_at = {}
    restart_done = {c: False for c in CARRIER_PLAN}
    last_detection = {c: -10 ** 9 for c in CARRIER_PLAN}
    events = []
    detections = []

    for clock, carrier, index in items:
        detector = detectors[carrier]
        value = streams[carrier][index]

        # Rearm after the burst, in the clock of an item or before it. An item
        # in the clock of the rearm belongs to the cleared windows.
        if carrier in rearm_at and clock >= rearm_at[carrier]:
            rearm_clock = rearm_at.pop(carrier)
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
        if detection:
            detections.append(detection)
            last_detection[carrier] = clock
            rearm_at[carrier] = clock + REARM_DELAY
        counts[carrier] = (counts[carrier] + 1) % COUNT_MODULO
        on_time[carrier] ^= 1
        previous_clock[carrier] = clock

    events.sort(key=lambda event: event[0])
    return events, detections


def check_spacing(events):
    last = {}
    previous_clock = -1
    for clock, kind, carrier, *_ in events:
        if kind in (0, 3):
            assert clock > previous_clock, "two items in one clock"
            assert clock - last.get(carrier, -10) >= 3, "items of a carrier closer than 3 clocks"
            last[carrier] = clock
            previous_clock = clock


def write(directory, events, detections):
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / "config.txt", "w") as handle:
        for carrier, (threshold, rate) in CARRIER_PLAN.items():
            handle.write(f"{carrier} {threshold} {rate >> 24} {rate & 0xFFFFFF}\n")
    with open(directory / "stimulus.txt", "w") as handle:
        for event in events:
            handle.write(" ".join(str(value) for value in event) + "\n")
    with open(directory / "expected.txt", "w") as handle:
        for d in detections:
            triple = " ".join(f"{c[0]} {c[1]}" for c in d["triple"])
            handle.write(f"{d['carrier']} {d['epoch']} {d['on_time']} {d['count']} "
                         f"{d['newest_slot']} {triple} {d['peak']} {d['pair_power']}\n")
    with open(directory / "windows.txt", "w") as handle:
        for d in detections:
            handle.write(" ".join(f"{x[0]} {x[1]}" for x in d["window"]) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("directory", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rounds", type=int, default=6)
    parser.add_argument("--load", choices=sorted(SPACING), default="nominal")
    args = parser.parse_args()
    events, detections = build(args.seed, args.rounds, args.load)
    check_spacing(events)
    write(args.directory, events, detections)
    per_carrier = {c: sum(1 for d in detections if d["carrier"] == c) for c in CARRIER_PLAN}
    items = sum(1 for e in events if e[1] == 0)
    print(f"model: {items} items, {len(detections)} detections {per_carrier}, "
          f"last clock {events[-1][0]}")


if __name__ == "__main__":
    main()
