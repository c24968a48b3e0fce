"""Stimulus and expected results of the svk_timing burst-mode testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import timing_model as tm  # noqa: E402

UNIT = 1 << 16            # one interpolant interval in units of a and tau0
MAX_RUNS = 8              # runs per carrier that the testbench keeps

# Continuous carriers: carrier, modulation, samples per symbol, rate ratio, kp, ki, symbols
CONTINUOUS = [
    (0, tm.QPSK, 2.0, 1.0, 3000, 60, 1700),
    (13, tm.BPSK, 3.0, 0.9998, 2000, 40, 1000),
]

# Burst carriers: carrier, modulation, samples per symbol, rate ratio, kp, ki,
# NS, gear, burst kp, burst ki, symbols, script
BURST = [
    (2, tm.QPSK, 2.0, 1.0003, 2000, 40, 70, 20, 6000, 200, 1650, [
        ("burst", "time", 0, "end"),
        ("burst", "edge_low", 1, ("abandon", 6, 0)),
        ("burst", "tail", 2, "end"),
        ("stale",),
        ("burst", "time", 0, ("restart", tm.TAIL, 4)),
        ("burst", "payload", 0, "end"),
        ("burst", "time", 0, ("abandon", 40, 1)),
        ("burst", "edge_high", 0, "end"),
        ("restart_waiting",),
        ("burst", "earliest", 2, "end"),
    ]),
    (6, tm.BPSK, 3.3, 0.9997, 2000, 40, 50, 10, 5000, 150, 1300, [
        ("burst", "time", 2, "end"),
        ("burst", "time", 1, ("abandon", 0, 0)),
        ("handoff_restart",),
        ("burst", "late_payload", 0, "end"),
        ("burst", "time", 0, ("restart", tm.PAYLOAD, 10)),
        ("burst", "tail", 0, ("abandon", 20, 0)),
        ("abandon_restart",),
        ("burst", "time", 2, "end"),
    ]),
    (9, tm.QPSK, 2.5, 1.0004, 3000, 60, 90, 30, 7000, 300, 1700, [
        ("burst", "edge_high", 2, "end"),
        ("stale",),
        ("burst", "time", 1, ("abandon", 35, 1)),
        ("burst", "payload", 2, "end"),
        ("burst", "time", 0, ("restart", tm.TAIL, 2)),
        ("abandon_waiting",),
        ("burst", "time", 0, "end"),
        ("burst", "edge_low", 0, "end"),
    ]),
    (14, tm.QPSK, 4.0, 1.0002, 2000, 40, 40, 0, 4000, 100, 1000, [
        ("burst", "time", 0, "end"),
        ("burst", "late_payload", 2, ("abandon", 3, 0)),
        ("abandon_waiting",),
        ("burst", "time", 0, "end"),
        ("burst", "tail", 1, "end"),
    ]),
]

# The random case draws its own scripts for the same carriers
RANDOM_BURSTS = 14
RANDOM_SYMBOLS = 4200

# The stalled case gives every scripted hand-off and abandon while the
# carrier's next sample waits at the input, which samples of a filler carrier
# fill with the output held
STALLED = 3
FILLER = (11, tm.QPSK, 2.0, 1.0, 3000, 60)
FILLER_SAMPLES = 64


def random_script(rng):
    """Script of bursts with random lateness, hand-off mode and ending."""
    script = []
    for _ in range(RANDOM_BURSTS):
        lateness = str(rng.choice(["time", "time", "time", "edge_low", "edge_high", "earliest",
                                   "tail", "payload", "late_payload"]))
        mode = int(rng.integers(0, 3))
        draw = rng.random()
        if draw < 0.45:
            end = "end"
        elif draw < 0.8:
            end = ("abandon", int(rng.integers(0, 60)), int(rng.integers(0, 2)))
        elif lateness in ("time", "earliest", "edge_low"):
            state = tm.TAIL if rng.random() < 0.5 else tm.PAYLOAD
            end = ("restart", state, int(rng.integers(0, 12)))
        else:
            end = ("restart", tm.PAYLOAD, int(rng.integers(0, 12)))
        script.append(("burst", lateness, mode, end))
        extra = rng.random()
        if extra < 0.1:
            script.append(("stale",))
        elif extra < 0.15:
            script.append(("abandon_waiting",))
        elif extra < 0.2:
            script.append(("handoff_restart",))
        elif extra < 0.25:
            script.append(("abandon_restart",))
        elif extra < 0.3:
            script.append(("restart_waiting",))
    return script


# Waiting samples before each hand-off; the rearm pulse needs a few clocks
# before the next hand-off, and the model tells the lateness from the count
WAIT_SAMPLES = (40, 120)


def pick_a(rng, lateness):
    """Value of a (2^-16 interpolant) for a lateness class."""
    if lateness == "time":
        return int(rng.integers(2 * UNIT, 28 * UNIT))
    if lateness == "earliest":
        return UNIT // 2
    if lateness == "edge_low":
        return 30 * UNIT
    if lateness == "edge_high":
        return 30 * UNIT + 1
    if lateness == "tail":
        return int(rng.integers(34 * UNIT, 62 * UNIT))
    if lateness == "payload":
        return int(rng.integers(64 * UNIT, 100 * UNIT))
    if lateness == "late_payload":
        return (1 << 23) - 1
    raise ValueError(lateness)


def random_preload(rng):
    return (int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32)),
            int(rng.integers(0, 1 << 24)), int(rng.integers(0, 1 << 16)))


def shaped_samples(rng, modulation, sps, ratio, symbols):
    _, _, i, q = tm.symbols(rng, symbols, modulation, 0.3)
    signal = tm.matched_output(rng, i, q, sps * ratio, 0.35, modulation,
                               offset=float(rng.uniform(0, 1)), esn0_db=25)
    return tm.quantize(signal)


class CarrierScript:
    """Runs one carrier's model over its samples and writes its units of stimulus."""

    def __init__(self, rng, carrier, modulation, sps, kp, ki, burst):
        self.rng = rng
        self.carrier = carrier
        self.step, self.recip = tm.step_words(sps)
        self.kp, self.ki = kp, ki
        self.modulation = modulation
        self.burst = burst
        self.units = []
        self.run = 0
        self.items = []
        self.tokens = []
        self.states = []
        self.model = None
        self.new_model()

    def new_model(self):
        self.model = tm.TimingCarrier(self.step, self.recip, self.kp, self.ki, self.modulation,
                                      self.burst)

    def collect(self):
        self.tokens += [(self.run,) + token for token in self.model.tokens]
        self.states += [(self.run, state) for state in self.model.states]
        self.model.tokens, self.model.states = [], []

    def push(self, sample):
        for (mid, on_time), position in zip(self.model.push(sample), self.model.positions):
            self.items.append((self.run,) + mid + on_time + position)

    def sample_unit(self, sample, lead=None):
        line = ("S", self.carrier, sample)
        self.units.append([lead, line] if lead is not None else [line])
        self.push(sample)

    def restart(self):
        self.units.append([("R", self.carrier)])
        self.collect()
        self.run += 1
        assert self.run < MAX_RUNS, "more runs than the testbench keeps"
        self.new_model()

    def handoff(self, a, mode, preload, stale=False):
        """Hand-off line; a is the value the step will see at the next sample."""
        tau0 = ((((self.model.interpolants + 1) % 256) * UNIT) - a) % (1 << 24)
        line = ("H", self.carrier, mode, int(stale), tau0) + preload
        if not stale:
            self.model.take_handoff(tau0, preload)
        return line

    def abandon(self, mode):
        line = ("A", self.carrier, mode)
        self.model.take_abandon()
        return line

    def finish(self):
        self.collect()


def run_burst_carrier(rng, spec):
    carrier, modulation, sps, ratio, kp, ki, ns, gear, bkp, bki, symbols, script = spec
    samples = iter(shaped_samples(rng, modulation, sps, ratio, symbols))
    settings = tm.BurstSettings(ns, gear, bkp, bki)
    run = CarrierScript(rng, carrier, modulation, sps, kp, ki, settings)
    model = lambda: run.model  # noqa: E731

    def advance(count):
        for _ in range(count):
            run.sample_unit(next(samples))

    def advance_until(condition, limit=100000):
        for _ in range(limit):
            if condition():
                return
            run.sample_unit(next(samples))
        raise RuntimeError("script condition never met")

    def emitted():
        return len(run.items)

    def send_handoff(lateness, mode):
        # Mode 1 drives the hand-off beside the carrier's next sample, which is
        # then accepted in the hand-off clock and does not take the step. In
        # the stalled mode that sample waits at the input and takes it.
        a = pick_a(rng, lateness)
        preload = random_preload(rng)
        if mode == 1:
            sample = next(samples)
            run.push(sample)
            line = run.handoff(a, mode, preload)
            run.units.append([line, ("S", carrier, sample)])
        elif mode == STALLED:
            line = run.handoff(a, mode, preload)
            sample = next(samples)
            run.push(sample)
            run.units.append([line, ("S", carrier, sample)])
        else:
            run.units.append([run.handoff(a, mode, preload)])

    def send_abandon(mode):
        if mode == 1:
            sample = next(samples)
            run.push(sample)
            line = run.abandon(mode)
            run.units.append([line, ("S", carrier, sample)])
        elif mode == STALLED:
            line = run.abandon(mode)
            sample = next(samples)
            run.push(sample)
            run.units.append([line, ("S", carrier, sample)])
        else:
            run.units.append([run.abandon(mode)])

    advance(int(rng.integers(*WAIT_SAMPLES)))
    for step in script:
        kind = step[0]
        if kind == "burst":
            _, lateness, mode, end = step
            advance_until(lambda: model().state == tm.WAITING and model().abandon_pending is False)
            advance(int(rng.integers(*WAIT_SAMPLES)))
            send_handoff(lateness, mode)
            advance(1 if mode != 1 else 1)
            if end == "end":
                advance_until(lambda: model().state == tm.WAITING)
            elif end[0] == "abandon":
                _, items_after, abandon_mode = end
                start = emitted()
                advance_until(lambda: emitted() - start >= items_after)
                send_abandon(abandon_mode)
                advance(2)
            elif end[0] == "restart":
                _, state, extra = end
                advance_until(lambda: model().state == state)
                advance(3 + extra)
                run.restart()
        elif kind == "stale":
            run.units.append([run.handoff(pick_a(rng, "time"), 0, random_preload(rng), stale=True)])
        elif kind == "abandon_waiting":
            # An abandon that finds its carrier waiting changes nothing
            advance_until(lambda: model().state == tm.WAITING)
            advance(int(rng.integers(*WAIT_SAMPLES)))
            send_abandon(0)
            advance(5)
        elif kind == "restart_waiting":
            advance_until(lambda: model().state == tm.WAITING)
            advance(5)
            run.restart()
        elif kind == "handoff_restart":
            advance_until(lambda: model().state == tm.WAITING)
            advance(int(rng.integers(*WAIT_SAMPLES)))
            run.units.append([run.handoff(pick_a(rng, "time"), 0, random_preload(rng))])
            run.restart()
        elif kind == "abandon_restart":
            advance_until(lambda: model().state == tm.WAITING)
            advance(int(rng.integers(*WAIT_SAMPLES)))
            send_handoff("time", 0)
            advance(5)
            run.units.append([run.abandon(0)])
            run.restart()
        else:
            raise ValueError(kind)
    advance_until(lambda: model().state == tm.WAITING)
    for sample in samples:
        run.sample_unit(sample)
    run.finish()
    return run


def run_continuous_carrier(rng, spec, events=True):
    carrier, modulation, sps, ratio, kp, ki, symbols = spec
    samples = shaped_samples(rng, modulation, sps, ratio, symbols)
    run = CarrierScript(rng, carrier, modulation, sps, kp, ki, None)
    # Hand-off and abandon of a continuous carrier are ignored
    for index, sample in enumerate(samples):
        if events and index == 500:
            run.units.append([run.handoff(20 * UNIT, 0, random_preload(rng))])
        if events and index == 900:
            run.units.append([run.abandon(0)])
        run.sample_unit(sample)
    run.finish()
    return run


def stalled_script(script):
    """The script with every hand-off and abandon given beside a stalled sample."""
    stalled = []
    for step in script:
        if step[0] == "burst":
            _, lateness, _, end = step
            if end != "end" and end[0] == "abandon":
                end = ("abandon", end[1], STALLED)
            step = ("burst", lateness, STALLED, end)
        stalled.append(step)
    return stalled


def is_stalled(unit):
    return any(line[0] in ("H", "A") and line[2] == STALLED for line in unit)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=["scripted", "random", "stalled"])
    parser.add_argument("out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    if args.case == "scripted":
        rng = np.random.default_rng(20261222)
        bursts = BURST
        continuous = CONTINUOUS
    elif args.case == "random":
        rng = np.random.default_rng(20261223)
        bursts = [spec[:10] + (RANDOM_SYMBOLS, random_script(rng)) for spec in BURST]
        continuous = [spec[:6] + (RANDOM_SYMBOLS,) for spec in CONTINUOUS]
    else:
        rng = np.random.default_rng(20261224)
        bursts = [spec[:11] + (stalled_script(spec[11]),) for spec in BURST]
        continuous = CONTINUOUS
    runs = [run_continuous_carrier(rng, spec) for spec in continuous]
    runs += [run_burst_carrier(rng, spec) for spec in bursts]

    # Samples of the filler carrier follow every stalled event
    stalled = sum(is_stalled(unit) for run in runs for unit in run.units)
    filler = None
    if stalled:
        symbols = int((stalled + 1) * FILLER_SAMPLES / FILLER[2]) + 100
        filler = run_continuous_carrier(rng, FILLER + (symbols,), events=False)
        continuous = continuous + [FILLER]
    filler_cursor = 0

    # Interleave units at random, keeping each carrier's own order
    order = []
    cursor = [0] * len(runs)
    while any(cursor[k] < len(runs[k].units) for k in range(len(runs))):
        live = [k for k in range(len(runs)) if cursor[k] < len(runs[k].units)]
        weights = np.array([len(runs[k].units) - cursor[k] for k in live], dtype=float)
        k = live[int(rng.choice(len(live), p=weights / weights.sum()))]
        order += runs[k].units[cursor[k]]
        if is_stalled(runs[k].units[cursor[k]]):
            for unit in filler.units[filler_cursor:filler_cursor + FILLER_SAMPLES]:
                order += unit
            filler_cursor += FILLER_SAMPLES
            assert filler_cursor <= len(filler.units), "filler carrier too short"
        cursor[k] += 1
    if filler is not None:
        for unit in filler.units[filler_cursor:]:
            order += unit
        runs.append(filler)

    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        for spec in continuous:
            step, recip = tm.step_words(spec[2])
            handle.write(f"{spec[0]} {spec[1]} {step} {recip} {spec[4]} {spec[5]} 1 0 0 0 0 0\n")
        for spec in bursts:
            step, recip = tm.step_words(spec[2])
            handle.write(f"{spec[0]} {spec[1]} {step} {recip} {spec[4]} {spec[5]} 1 "
                         f"1 {spec[6]} {spec[7]} {spec[8]} {spec[9]}\n")
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for line in order:
            if line[0] == "S":
                handle.write(f"0 {line[1]} {line[2][0]} {line[2][1]}\n")
            elif line[0] == "R":
                handle.write(f"1 {line[1]} 0 0\n")
            elif line[0] == "H":
                _, carrier, mode, stale, tau0, frequency, phase, gain, noise = line
                handle.write(f"3 {carrier} {mode} {stale} {tau0} "
                             f"{frequency:x} {phase:x} {gain:x} {noise:x}\n")
            else:
                handle.write(f"4 {line[1]} {line[2]} 0\n")
    runs.sort(key=lambda run: run.carrier)
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for run in runs:
            for item in run.items:
                number, mid_i, mid_q, on_i, on_q, (kind, index, first, last, preload) = \
                    item[0], item[1], item[2], item[3], item[4], item[5:]
                handle.write(f"{run.carrier} {number} {mid_i} {mid_q} {on_i} {on_q} "
                             f"{kind} {index} {first} {last} "
                             f"{preload[0]:x} {preload[1]:x} {preload[2]:x} {preload[3]:x}\n")
    with open(os.path.join(args.out, "burst.txt"), "w") as handle:
        for run in runs:
            for token in run.tokens:
                if token[1] == "R":
                    handle.write(f"{run.carrier} {token[0]} 1 0 0 0 0\n")
                else:
                    handle.write(f"{run.carrier} {token[0]} 0 " + " ".join(str(v) for v in token[2:]) + "\n")
    with open(os.path.join(args.out, "states.txt"), "w") as handle:
        for run in runs:
            for number, state in run.states:
                handle.write(f"{run.carrier} {number} {state}\n")

    bursts = sum(1 for run in runs for token in run.tokens if token[1] == "R")
    first = sum(1 for run in runs for item in run.items if item[7] == 1)
    last = sum(1 for run in runs for item in run.items if item[8] == 1)
    print(f"timing burst vectors: {len(order)} stimulus lines, {stalled} stalled events, "
          f"{sum(len(run.items) for run in runs)} items, "
          f"{sum(len(run.tokens) for run in runs)} svk_burst tokens, {bursts} rearms, "
          f"{first} first and {last} last items, "
          f"{sum(len(run.states) for run in runs)} state changes")


if __name__ == "__main__":
    main()
