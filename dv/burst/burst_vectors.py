# ============================================================================
# burst_vectors.py : svk_burst stimulus, expected items and true offsets
# ============================================================================

import argparse
import dataclasses
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import svk_burst_fixed as bf  # noqa: E402
import svk_burst_rx as brx  # noqa: E402
import svk_burst_tx as btx  # noqa: E402

CLOCK = 1e9 / 3.0
SPS = btx.SAMPLES_PER_SYMBOL
STEP = SPS // 2
NUM_CARRIERS = 16
CARRIER_SPACING = 3
AGGREGATE = 0.48
JITTER = 2
PAYLOAD = 40
HANDOFF_WAIT = 80
STALE = 3
RESET = 4
RESET_QUIET = 10
MODULATION_ORDER = ("QPSK", "BPSK", "8PSK")
RESTART_GAP = 8
DRAIN = 400


# ----------------------------------------------------------------------------
# Carriers
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Carrier:
    number: int
    modulation: str
    esn0: float
    rail: float
    symbol_rate: float
    agc_reference: int = bf.RESET_AGC_REFERENCE
    threshold: int = bf.RESET_THRESHOLD
    label: str = ""
    records: list = dataclasses.field(default_factory=list)
    rails: np.ndarray = None
    offset: float = 0.0

    @property
    def spacing(self):
        """Clocks between interpolants."""
        return CLOCK / (2 * self.symbol_rate)

    @property
    def rate_word(self):
        return int(self.symbol_rate / CLOCK * 2 ** 47)

    def setup(self):
        return bf.CarrierSetup(self.modulation, self.threshold, self.agc_reference)

    def nominal(self, index):
        return self.offset + index * self.spacing


def make_bursts(carrier, count, rng, guards=(0, 70), zero_guard=0.25, timing=None, frequency=1 / 16,
                rate_offset=5e-5, levels=(1.0, 1.0)):
    """Bursts of one carrier and its grid interpolants."""
    if timing is None:
        timings = rng.uniform(0, 1, count)
    else:
        timings = np.asarray(timing)[rng.integers(0, len(timing), count)]
    impairments = [(rng.uniform(-frequency, frequency), rng.uniform(*levels), t, rng.uniform(-rate_offset, rate_offset))
                   for t in timings]
    gaps = np.where(rng.uniform(size=count) < zero_guard, 0, rng.integers(max(guards[0], 1), guards[1] + 1, count))
    carrier.records = bf.burst_records(carrier.modulation, impairments, gaps, PAYLOAD, rng, lead=guards[1] // 2 + 8)
    _, carrier.rails = bf.interpolants(carrier.records, carrier.esn0, rng, carrier.modulation, carrier.rail)


def make_noise(carrier, symbols, rng):
    carrier.records = []
    _, carrier.rails = bf.interpolants([], carrier.esn0, rng, carrier.modulation, carrier.rail, symbols=symbols)


# ----------------------------------------------------------------------------
# Per-carrier plan
# ----------------------------------------------------------------------------
# A plan is the list of (nominal clock, kind, epoch, grid index, count base)
# of one carrier. Interpolants stop HANDOFF_WAIT clocks after the look-ahead
# interpolant, as timing recovery stops them at the step, and the carrier is
# rearmed at the end of the burst by the model's own estimate.
def plan_carrier(carrier, restarts=None, early=None, cut=None, noise_gap=50):
    """restarts maps a detection number to the clocks after its look-ahead
    interpolant at which the carrier is restarted, early to the clocks before
    it, inside the unique word, and cut to the clocks after interpolant i, so
    that the restart falls between i and its look-ahead. Each restart is
    followed by one item of the old epoch."""
    restarts = restarts or {}
    early = dict(early or {})
    cut = dict(cut or {})
    setup = carrier.setup()
    last = carrier.rails.shape[0]
    plan = []
    epoch = 0
    base = 1
    armed = 1
    detections = 0

    def restart(when, stop, marker):
        nonlocal epoch, base
        plan.append((when, bf.RESTART, (epoch + 1) % 4, marker, -1))
        plan.append((when + 1, STALE, epoch, stop, base))
        epoch = (epoch + 1) % 4
        start = int(math.ceil((when - carrier.offset) / carrier.spacing)) + 2
        start = max(start, stop + 2)
        start += 1 - start % 2
        base = start
        return start

    while armed + 1 < last:
        items = bf.grid_items(carrier.rails, armed, last)
        items[:, 1] = (np.arange(armed, last) - base) % 256
        detected = bf.scan(items, bf.pass_threshold(setup.threshold, setup.modulation))
        if detected is None:
            plan += [(carrier.nominal(j), bf.ITEM, epoch, j, base) for j in range(armed, last)]
            break
        found = bf.detection_estimate(items, detected, setup.threshold, setup.modulation, setup.agc_reference)
        lookahead = armed + detected + 1

        # restart inside the unique word, before the detection
        if detections in early:
            when = carrier.nominal(lookahead) - early.pop(detections)
            stop = armed
            while carrier.nominal(stop + 1) <= when - RESTART_GAP:
                stop += 1
            plan += [(carrier.nominal(j), bf.ITEM, epoch, j, base) for j in range(armed, stop + 1)]
            armed = restart(when, stop, -2)
            continue

        # restart while interpolant i is in the correlator
        if detections in cut:
            detected_index = armed + detected
            plan += [(carrier.nominal(j), bf.ITEM, epoch, j, base) for j in range(armed, detected_index + 1)]
            armed = restart(carrier.nominal(detected_index) + cut.pop(detections), detected_index, -2)
            continue

        wait = min(HANDOFF_WAIT, restarts[detections] - RESTART_GAP) if detections in restarts else HANDOFF_WAIT
        stop = lookahead
        while stop + 1 < last and carrier.nominal(stop + 1) <= carrier.nominal(lookahead) + wait:
            stop += 1
        plan += [(carrier.nominal(j), bf.ITEM, epoch, j, base) for j in range(armed, stop + 1)]
        centre = armed + found.centre
        if detections in restarts:
            armed = restart(carrier.nominal(lookahead) + restarts[detections], stop, -1)
        else:
            if carrier.records:
                armed = bf.rearm_index(found, centre, btx.TAIL + PAYLOAD, SPS)
            else:
                armed = lookahead + 2 * noise_gap
            armed = max(armed, stop + 2)
            armed += 1 - armed % 2
            plan.append((carrier.nominal(armed - 1), bf.REARM, epoch, -1, -1))
        detections += 1
    return plan


# ----------------------------------------------------------------------------
# Interleaving
# ----------------------------------------------------------------------------
def schedule(carriers, plans, rng):
    """Clock of every event: at most one item a clock, a carrier's items at
    least CARRIER_SPACING clocks apart, with up to JITTER clocks of delay."""
    # A delayed item never passes the restart or rearm behind it.
    rows = []
    for carrier, plan in zip(carriers, plans):
        time = -math.inf
        for nominal, kind, epoch, index, base in plan:
            delay = rng.uniform(0, JITTER) if kind == bf.ITEM else 0.0
            time = max(nominal + delay, time + 1e-6)
            rows.append((time, carrier.number, kind, epoch, index, base))
    rows.sort(key=lambda row: (row[0], row[1]))
    taken = set()
    last_item = {}
    last_event = {}
    events = []
    for time, number, kind, epoch, index, base in rows:
        clock = int(math.ceil(time)) + 20
        clock = max(clock, last_event.get(number, -10) + 1)
        if kind in (bf.ITEM, STALE):
            clock = max(clock, last_item.get(number, -10) + CARRIER_SPACING)
            while clock in taken:
                clock += 1
            taken.add(clock)
            last_item[number] = clock
        last_event[number] = clock
        events.append((clock, kind, number, epoch, index, base))
    events.sort(key=lambda row: (row[0], row[1] in (bf.ITEM, STALE)))
    clocks = np.array(sorted(taken))
    if clocks.size and clocks.size > AGGREGATE * (clocks[-1] + 1):
        sys.exit(f"{clocks.size} interpolants in {clocks[-1] + 1} clocks, above {AGGREGATE} a clock")
    return events


def event_rows(carriers, events):
    """Model rows (kind, carrier, epoch, on_time, count, i, q) of the events.
    The testbench tags an item with the carrier's epoch at that clock and a
    stale item with the one before, so the plan's epochs must agree."""
    by_number = {c.number: c for c in carriers}
    current = {c.number: 0 for c in carriers}
    rows = []
    for clock, kind, number, epoch, index, base in events:
        if kind in (bf.RESTART, RESET):
            current[number] = epoch
        driven = (current[number] - (kind == STALE)) % 4
        if kind in (bf.ITEM, STALE) and epoch != driven:
            sys.exit(f"carrier {number} clock {clock}: item of epoch {epoch} driven with epoch {driven}")
        if kind in (bf.ITEM, STALE):
            i, q = by_number[number].rails[index]
            rows.append((bf.ITEM, number, epoch, int(index % 2 == 0), (index - base) % 256, int(i), int(q)))
        else:
            rows.append((bf.RESTART if kind == RESET else kind, number, epoch, 0, 0, 0, 0))
    return rows


# ----------------------------------------------------------------------------
# True offsets and double-precision estimates
# ----------------------------------------------------------------------------
def truth(carrier, plan):
    """Each burst with its true offsets, and the double-precision receiver's
    detection from each arming of the plan."""
    bursts = [dict(carrier=carrier.number, burst=n, tail0=r.centre(btx.UNIQUE_WORD) / STEP,
                   frequency=r.frequency_per_symbol, phase=r.phase_at(btx.UNIQUE_WORD - 1),
                   timing=(r.start / SPS) % 1.0)
              for n, r in enumerate(carrier.records)]
    doubles = []
    if not carrier.records:
        return bursts, doubles
    arms = [p[3] for p in plan if p[1] == bf.ITEM][:1]
    arms += [plan[k + 1][3] for k, p in enumerate(plan[:-1]) if p[1] != bf.ITEM and plan[k + 1][1] == bf.ITEM]
    values = carrier.rails[:, 0] / bf.FULL_SCALE + 1j * carrier.rails[:, 1] / bf.FULL_SCALE
    for armed in arms:
        detected = brx.first_detection(values, armed, bf.pass_threshold(carrier.threshold, carrier.modulation))
        if detected is None or detected + 1 >= values.size:
            continue
        est = brx.estimate(values, armed, detected, carrier.modulation, armed)
        doubles.append(dict(carrier=carrier.number, tail0=(est.centre * STEP - est.delta * SPS + SPS) / STEP,
                            frequency=est.frequency, phase=est.phase))
    return bursts, doubles


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def scenario_estimators(rng, scale):
    # number, modulation, Es/N0, rail, Msym/s, agc_reference, bursts
    table = [
        (0, "QPSK", 4.0, 0.30, 10.0, 0x4000, 140),
        (1, "QPSK", 4.0, 0.15, 10.0, 0x3000, 140),
        (2, "QPSK", 4.0, 0.10, 10.0, 0x5000, 140),
        (3, "BPSK", 4.0, 0.20, 10.0, 0x4000, 160),
        (4, "BPSK", 4.0, 0.12, 10.0, 0x2800, 160),
        (5, "8PSK", 12.0, 0.20, 10.0, 0x4000, 110),
        (6, "8PSK", 12.0, 0.10, 10.0, 0x6000, 110),
        (7, "QPSK", 20.0, 0.25, 10.0, 0x4000, 150),
    ]
    carriers = []
    for number, modulation, esn0, rail, rate, reference, count in table:
        carrier = Carrier(number, modulation, esn0, rail, rate * 1e6, reference,
                          label=f"{modulation} {esn0:g} dB")
        carrier.offset = rng.uniform(0, carrier.spacing)
        levels = (0.5, 1.5) if esn0 >= 20 else (1.0, 1.0)
        make_bursts(carrier, max(4, int(count * scale)), rng, guards=(0, 40), levels=levels)
        carriers.append(carrier)
    return carriers, [plan_carrier(c) for c in carriers]


def scenario_sweep(rng, bursts):
    carriers = []
    per_carrier = -(-bursts // NUM_CARRIERS)
    steps = np.arange(16) / 16
    for number in range(NUM_CARRIERS):
        count = min(per_carrier, bursts - number * per_carrier)
        carrier = Carrier(number, "QPSK", 4.0, 0.1 + 0.2 * number / (NUM_CARRIERS - 1), 5e6, label="QPSK 4 dB")
        carrier.offset = rng.uniform(0, carrier.spacing)
        make_bursts(carrier, count, rng, guards=(0, 70), timing=steps)
        carriers.append(carrier)
    return carriers, [plan_carrier(c) for c in carriers]


def scenario_false(rng, symbols):
    carriers = []
    for number in range(NUM_CARRIERS):
        carrier = Carrier(number, "QPSK", 4.0, 0.05 + 0.25 * number / (NUM_CARRIERS - 1), 5e6, label="noise")
        carrier.offset = rng.uniform(0, carrier.spacing)
        make_noise(carrier, symbols // NUM_CARRIERS, rng)
        carriers.append(carrier)
    return carriers, [plan_carrier(c) for c in carriers]


def fast_pair(rng, pairs):
    """Two 40 Msym/s carriers whose unique words end within a few symbols of
    each other."""
    carriers = [Carrier(number, "QPSK", 12.0, 0.2, 40e6, label="QPSK 12 dB, 40 Msym/s") for number in (0, 1)]
    carriers[0].offset = 0.0
    carriers[1].offset = rng.uniform(0, carriers[1].spacing)
    timings = rng.uniform(0, 1, pairs)
    frequencies = rng.uniform(-1 / 16, 1 / 16, (2, pairs))
    apart = rng.choice([0.0, 0.0, 0.5, 1.0, 2.0, 3.0], pairs)
    records = [[], []]
    start = 40.0
    for n in range(pairs):
        for side in (0, 1):
            begin = (start + (apart[n] if side else 0.0) + (timings[n] if side else 1 - timings[n])) * SPS
            frame = bf.burst_frame("QPSK", PAYLOAD, rng)
            records[side].append(btx.BurstRecord(n, frame, begin, SPS, frequencies[side, n], 1.0, rng.uniform(),
                                                 0.0, SPS))
        start += btx.PREAMBLE + PAYLOAD + 30 + rng.integers(0, 20)
    for carrier, recs in zip(carriers, records):
        carrier.records = recs
        _, carrier.rails = bf.interpolants(recs, carrier.esn0, rng, "QPSK", carrier.rail)
    return carriers


def scenario_latency(rng, pairs):
    """The fast pair with restarts of carrier 1 in mid-estimate and of carrier
    0 inside a unique word or between a detected interpolant and its
    look-ahead."""
    carriers = fast_pair(rng, pairs)
    restarts = {3: 20, 6: 45, 9: 10}
    plans = [plan_carrier(carriers[0], early={4: 300, 8: 120}, cut={2: 1, 6: 2, 10: 3, 12: 6}),
             plan_carrier(carriers[1], restarts)]
    return carriers, plans


def scenario_reset(rng, pairs):
    """The fast pair, reset as a whole by apply_resets."""
    carriers = fast_pair(rng, pairs)
    return carriers, [plan_carrier(c) for c in carriers]


def apply_resets(carriers, events, detections, picks):
    """Resets of the whole unit, each the given clocks after the look-ahead
    interpolant of a detection of carrier 0. Items within RESET_QUIET clocks
    of a reset are removed, every carrier starts a new epoch at it, and its
    items keep their counts."""
    lookahead = [events[d.lookahead_row][0] for d in detections if d.carrier == 0]
    clocks = sorted(lookahead[number] + delay for number, delay in picks if number < len(lookahead))
    out = []
    shift = {c.number: 0 for c in carriers}
    pending = list(clocks)
    for event in events:
        clock, kind, number, epoch, index, base = event
        while pending and pending[0] <= clock:
            at = pending.pop(0)
            for carrier in carriers:
                shift[carrier.number] += 1
                out.append((at, RESET, carrier.number, shift[carrier.number] % 4, -1, -1))
        if kind == bf.ITEM and any(-RESET_QUIET <= clock - at <= RESET_QUIET for at in clocks):
            continue
        out.append((clock, kind, number, (epoch + shift[number]) % 4, index, base))
    return out, clocks


def scenario_corners(rng, scale):
    """Thresholds, levels and references away from their reset values: rails
    from 0.02 to 0.9 of full scale, so that products saturate and the gain
    and N_pre clamp, and thresholds from 0 to 0xFFFF."""
    # number, modulation, Es/N0, rail, Msym/s, agc_reference, threshold, bursts
    table = [
        (0, "QPSK", 4.0, 0.9, 5.0, 0x4000, 0x1400, 60),
        (1, "QPSK", 30.0, 0.7, 5.0, 0x7FFF, 0x1400, 60),
        (2, "QPSK", 4.0, 0.02, 5.0, 0x4000, 0x1400, 60),
        (3, "8PSK", 30.0, 0.02, 5.0, 0x7FFF, 0x1400, 60),
        (4, "BPSK", 0.0, 0.3, 5.0, 0x0400, 0x0800, 60),
        (5, "QPSK", 2.0, 0.2, 5.0, 0x4000, 0x0A00, 60),
        (6, "8PSK", 8.0, 0.4, 5.0, 0x2000, 0x2800, 60),
        (7, "QPSK", 40.0, 0.5, 5.0, 0x4000, 0xFFFF, 60),
        (8, "BPSK", 20.0, 0.6, 5.0, 0x1000, 0x0001, 60),
        (9, "QPSK", 4.0, 0.15, 5.0, 0x4000, 0x0000, 60),
        (10, "8PSK", 12.0, 0.15, 5.0, 0x4000, 0x1000, 60),
        (11, "QPSK", 10.0, 0.3, 5.0, 0xFFFF, 0x1800, 60),
        (12, "BPSK", 4.0, 0.05, 5.0, 0x4000, 0x1400, 60),
        (13, "QPSK", -3.0, 0.3, 5.0, 0xFFFF, 0x0400, 60),
        (14, "8PSK", 20.0, 0.8, 5.0, 0x4000, 0x1400, 60),
        (15, "QPSK", 6.0, 0.1, 5.0, 0x0001, 0x1400, 60),
    ]
    carriers = []
    for number, modulation, esn0, rail, rate, reference, threshold, count in table:
        carrier = Carrier(number, modulation, esn0, rail, rate * 1e6, reference, threshold,
                          label=f"{modulation} {esn0:g} dB, rail {rail}, threshold {threshold / 256:g}")
        carrier.offset = rng.uniform(0, carrier.spacing)
        make_bursts(carrier, max(4, int(count * scale)), rng, guards=(0, 60), levels=(0.7, 1.3))
        carriers.append(carrier)
    return carriers, [plan_carrier(c) for c in carriers]


def scenario_queue(rng, rounds):
    """One 40 Msym/s carrier and fifteen of 2.67 Msym/s whose unique words end
    together, the fast one's 72 to 84 clocks later, so that its detection
    finds the queue full of slower ones."""
    rates = [40.0] + [40.0 / 15] * 15
    carriers = [Carrier(number, "QPSK", 20.0, 0.2, rate * 1e6, label=f"QPSK 20 dB, {rate:.3g} Msym/s")
                for number, rate in enumerate(rates)]
    period = 25000
    first = 3000
    for carrier in carriers:
        # the unique word ends on an on-time interpolant at the nominal clock of the round
        fast = carrier.symbol_rate >= 40e6
        carrier.offset = 0.0 if fast else carrier.number
        carrier.records = []
        for round_number in range(rounds):
            late = rng.uniform(72, 84) if fast else 0.0
            target = first + round_number * period + late
            index = 2 * int(round(target / carrier.spacing / 2))
            start = (index / 2 - (btx.UNIQUE_WORD - 1)) * SPS
            frame = bf.burst_frame("QPSK", PAYLOAD, rng)
            carrier.records.append(btx.BurstRecord(round_number, frame, start, SPS, rng.uniform(-1 / 16, 1 / 16), 1.0,
                                                   rng.uniform(), 0.0, SPS))
        _, carrier.rails = bf.interpolants(carrier.records, carrier.esn0, rng, "QPSK", carrier.rail)
    return carriers, [plan_carrier(c) for c in carriers]


def exact_threshold(rng, length=200):
    """A stream of one constant value per phase whose first detection meets
    the threshold with equality, and that threshold."""
    while True:
        pair = rng.integers(-32768, 32768, size=(2, 2))
        rails = np.tile(pair, (length // 2, 1))
        items = np.column_stack([np.arange(length) % 2 == 1, np.arange(length) % 256, rails]).astype(np.int64)
        stats = bf.statistics(items, 0)
        for i in range(1, length - 1):
            peak, power = int(stats.peak_power[i]), int(stats.pair_power[i])
            if not (peak > stats.peak_power[i - 1] and peak >= stats.peak_power[i + 1]):
                continue
            if power and 256 * peak % power == 0 and 0 < 256 * peak // power < 0xFFFF:
                return pair, 256 * peak // power


def scenario_edge(rng, repeats):
    """Constant streams whose statistic meets the threshold exactly, with the
    threshold one below, equal and one above."""
    carriers = []
    for pattern in range(3):
        pair, threshold = exact_threshold(rng)
        for step in (-1, 0, 1):
            number = len(carriers)
            carrier = Carrier(number, MODULATION_ORDER[pattern], 30.0, 0.1, 5e6, threshold=threshold + step,
                              label=f"constant pattern {pattern}, threshold {step:+d}")
            carrier.offset = number
            carrier.rails = np.tile(pair, (repeats * 100, 1))
            carriers.append(carrier)
    return carriers, [plan_carrier(c, noise_gap=40) for c in carriers]


SCENARIOS = ("estimators", "sweep", "false", "latency", "corners", "queue", "edge", "reset")

# detection of carrier 0 and clocks after its look-ahead interpolant of each reset
RESET_PICKS = ((3, 25), (7, 50), (11, 400), (15, 12))


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def write(directory, name, carriers, events, detections, bursts, doubles, extra):
    with open(os.path.join(directory, "config.txt"), "w") as out:
        for c in carriers:
            out.write(f"{c.number} {bf.MODULATION_CODE[c.modulation]} {c.threshold} {c.agc_reference} "
                      f"{c.rate_word:012x}\n")
    with open(os.path.join(directory, "stimulus.txt"), "w") as out:
        rows = event_rows(carriers, events)
        for (clock, kind, number, *_), row in zip(events, rows):
            out.write(f"{clock} {kind} {number} {row[3]} {row[4]} {row[5]} {row[6]}\n")
    expected = []
    for d in detections:
        e = d.estimate
        expected.append(dict(
            carrier=d.carrier, epoch=d.epoch,
            detected_clock=events[d.detected_row][0], lookahead_clock=events[d.lookahead_row][0],
            restart_clock=events[d.restart_row][0] if d.restart_row >= 0 else None,
            centre_index=int(events[e.centre][4]), centre_count=int(e.count),
            handoff=[int(v) for v in d.handoff()], status=[int(v) for v in d.status()],
            u32=int(e.u32), shift=int(e.shift), peak_root=int(e.peak_root), noise64=int(e.noise64)))
    restarts = [dict(carrier=number, clock=clock) for clock, kind, number, *_ in events
                if kind in (bf.RESTART, RESET)]
    summary = dict(
        scenario=name, clocks=events[-1][0] + DRAIN, carriers=[
            dict(number=c.number, modulation=c.modulation, esn0=c.esn0, rail=c.rail, symbol_rate=c.symbol_rate,
                 agc_reference=c.agc_reference, label=c.label, bursts=len(c.records),
                 symbols=c.rails.shape[0] / 2) for c in carriers],
        items=sum(1 for e in events if e[1] == bf.ITEM), restarts=restarts, expected=expected, bursts=bursts,
        doubles=doubles, **extra)
    with open(os.path.join(directory, "expected.json"), "w") as out:
        json.dump(summary, out)


def main():
    parser = argparse.ArgumentParser(description="svk_burst vectors")
    parser.add_argument("scenario", choices=SCENARIOS)
    parser.add_argument("directory")
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--symbols", type=int, default=2_000_000)
    parser.add_argument("--scale", type=float, default=1.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.directory, exist_ok=True)

    extra = {}
    if args.scenario == "estimators":
        carriers, plans = scenario_estimators(rng, args.scale)
    elif args.scenario == "sweep":
        carriers, plans = scenario_sweep(rng, args.bursts)
    elif args.scenario == "false":
        carriers, plans = scenario_false(rng, args.symbols)
        extra["noise_symbols"] = sum(c.rails.shape[0] // 2 for c in carriers)
    elif args.scenario == "corners":
        carriers, plans = scenario_corners(rng, args.scale)
    elif args.scenario == "reset":
        carriers, plans = scenario_reset(rng, args.bursts)
    elif args.scenario == "edge":
        carriers, plans = scenario_edge(rng, args.bursts)
    elif args.scenario == "queue":
        carriers, plans = scenario_queue(rng, args.bursts)
    else:
        carriers, plans = scenario_latency(rng, args.bursts)
    events = schedule(carriers, plans, rng)

    # the stream model on the interleaved events is the reference
    setups = {c.number: c.setup() for c in carriers}
    detections = bf.run_stream(event_rows(carriers, events), setups)
    planned = sum(1 for plan in plans for p in plan if p[1] in (bf.REARM, bf.RESTART) and p[3] == -1)
    if args.scenario == "reset":
        events, extra["resets"] = apply_resets(carriers, events, detections, RESET_PICKS)
        detections = bf.run_stream(event_rows(carriers, events), setups)
    elif planned != len(detections):
        sys.exit(f"the plans rearm or restart {planned} times for {len(detections)} detections of the stream model")
    bursts, doubles = [], []
    for carrier, plan in zip(carriers, plans):
        b, d = truth(carrier, plan)
        bursts += b
        doubles += d
    write(args.directory, args.scenario, carriers, events, detections, bursts, doubles, extra)
    items = sum(1 for e in events if e[1] == bf.ITEM)
    print(f"{args.scenario}: {len(carriers)} carriers, {len(bursts)} bursts, {items:,} interpolants over "
          f"{events[-1][0]:,} clocks ({items / events[-1][0]:.3f} a clock), {len(detections)} model detections, "
          f"{planned} rearms and restarts")


if __name__ == "__main__":
    main()
