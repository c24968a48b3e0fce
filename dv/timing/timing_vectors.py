"""Stimulus and expected interpolants for the svk_timing testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import timing_model as tm  # noqa: E402

# carrier, modulation, samples per symbol, rate ratio, roll-off, kp, ki, Es/N0, symbols, restart at, enabled
CASES = {
    "mixed": [
        (0, tm.QPSK, 2.0, 1.0, 0.35, 3000, 60, 25, 900, None, True),
        (3, tm.QPSK, 2.5, 1.0004, 0.20, 4000, 80, 30, 900, None, True),
        (7, tm.BPSK, 3.3, 0.9997, 0.35, 2000, 40, 25, 700, 900, True),
        (11, tm.QPSK, 3.0, 1.0, 0.35, 2000, 40, 25, 200, None, False),
        (12, tm.QPSK, 2.0, 0.995, 0.35, 3000, 300, 30, 800, None, True),
        (15, tm.QPSK, 4.0, 1.0002, 0.35, 2000, 40, None, 500, None, True),
    ],
    "rate": [
        (5, tm.QPSK, 2.78, 1.0003, 0.35, 2000, 40, 25, 1500, None, True),
    ],
}

# Fraction of the interleaved stream after which the whole unit is reset
RESET_AT = {"mixed": 0.7, "rate": None}


def carrier_run(rng, spec):
    carrier, modulation, sps, ratio, beta, kp, ki, esn0, count = spec[:9]
    _, _, i, q = tm.symbols(rng, count, modulation, 0.3)
    signal = tm.matched_output(rng, i, q, sps * ratio, beta, modulation,
                               offset=float(rng.uniform(0, 1)), esn0_db=esn0)
    samples = tm.quantize(signal)
    step, recip = tm.step_words(sps)
    return samples, (carrier, modulation, step, recip, kp, ki)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(20261220)
    os.makedirs(args.out, exist_ok=True)

    streams = []
    configs = {}
    for spec in CASES[args.case]:
        samples, config = carrier_run(rng, spec)
        configs[config[0]] = config + (spec[10],)
        events = [("S",) + sample for sample in samples]
        if spec[9] is not None:
            events.insert(spec[9], ("R",))
        streams.append((config[0], events))

    # Interleave carriers at random, keeping each carrier's own order
    order = []
    cursor = [0] * len(streams)
    weights = np.array([len(events) for _, events in streams], dtype=float)
    while any(cursor[k] < len(streams[k][1]) for k in range(len(streams))):
        live = [k for k in range(len(streams)) if cursor[k] < len(streams[k][1])]
        w = weights[live] / weights[live].sum()
        k = live[int(rng.choice(len(live), p=w))]
        carrier, events = streams[k]
        order.append((carrier,) + events[cursor[k]])
        cursor[k] += 1
    if RESET_AT[args.case] is not None:
        order.insert(int(len(order) * RESET_AT[args.case]), (0, "X"))

    # Each restart or reset starts a fresh run of the model
    expected = []
    runs = {carrier: 0 for carrier in configs}
    models = {}
    strobes = [0, 0]
    for entry in order:
        carrier, kind = entry[0], entry[1]
        if kind == "X":
            for other in configs:
                runs[other] += 1
                models.pop(other, None)
            continue
        if kind == "R":
            runs[carrier] += 1
            models.pop(carrier, None)
            continue
        config = configs[carrier]
        if not config[6]:
            continue
        if carrier not in models:
            models[carrier] = tm.TimingCarrier(config[2], config[3], config[4], config[5], config[1])
        model = models[carrier]
        strobes[model.eta - model.schedule.get(model.count, model.step) < -tm.ONE] += 1
        for mid, on_time in model.push((entry[2], entry[3])):
            expected.append((carrier, runs[carrier]) + mid + on_time)

    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        for carrier, modulation, step, recip, kp, ki, enabled in configs.values():
            handle.write(f"{carrier} {modulation} {step} {recip} {kp} {ki} {int(enabled)}\n")
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for entry in order:
            if entry[1] == "R":
                handle.write(f"1 {entry[0]} 0 0\n")
            elif entry[1] == "X":
                handle.write("2 0 0 0\n")
            else:
                handle.write(f"0 {entry[0]} {entry[2]} {entry[3]}\n")
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for row in sorted(expected, key=lambda row: (row[0], row[1])):
            handle.write(" ".join(str(v) for v in row) + "\n")
    print(f"timing vectors: {len(order)} stimulus lines, {len(expected)} expected items, "
          f"{strobes[1]} samples with two interpolants")


if __name__ == "__main__":
    main()
