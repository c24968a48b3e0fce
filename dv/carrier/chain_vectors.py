"""Stimulus, expected results and MER target for the timing and carrier chain test."""

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "timing"))
import carrier_model as cm  # noqa: E402
import chain_model as chain  # noqa: E402
import timing_model as tm  # noqa: E402

MER_CARRIER = 1
OQPSK_CARRIER = 4
EIGHT_CARRIER = 6
MER_SKIP_WINDOWS = 4
MER_TOLERANCE_DB = 0.3


def carrier_config(modulation, kp, ki, mer_log2):
    return {"modulation": modulation, "kp": kp, "ki": ki, "agc_reference": 9830, "agc_shift": 8,
            "lock_threshold": 5000, "lock_window_log2": 6, "mer_window_log2": mer_log2}


def make_case(rng, modulation, count, sps, ratio, beta, esn0, phase, freq, tkp, tki, ckp, cki, mer_log2, preload):
    if modulation == cm.PSK8:
        # same power as QPSK, rails of 0.3 at 45 degrees
        points = rng.integers(0, 8, count)
        angle = (2 * points + 1) * np.pi / 8
        bits_i, bits_q = points, None
        i, q = 0.3 * np.sqrt(2) * np.cos(angle), 0.3 * np.sqrt(2) * np.sin(angle)
        shape = tm.QPSK
    else:
        bits_i, bits_q, i, q = tm.symbols(rng, count, modulation, 0.3)
        shape = modulation
    signal = tm.matched_output(rng, i, q, sps * ratio, beta, shape, offset=0.3,
                               phase_deg=phase, freq_cycles=freq, esn0_db=esn0)
    step, recip = tm.step_words(sps)
    tcfg = {"step": step, "recip": recip, "kp": tkp, "ki": tki}
    ccfg = carrier_config(modulation, ckp, cki, mer_log2)
    word = int(round(preload * 2 ** 32)) & 0xFFFFFFFF
    return {"bits": (bits_i, bits_q), "signal": signal, "samples": tm.quantize(signal),
            "tcfg": tcfg, "ccfg": ccfg, "preload": word}


def rail_errors(decided, sent):
    """Fewest errors of one decided rail against either sent rail, either polarity, shift -1 to 2."""
    best = len(decided)
    for rail in sent:
        for shift in range(-1, 3):
            for polarity in (0, 1):
                lo = max(0, -shift)
                hi = min(len(decided), len(rail) - shift)
                if hi - lo < len(decided) // 2:
                    continue
                errors = int(np.sum(decided[lo:hi] != (rail[lo + shift:hi + shift] ^ polarity)))
                best = min(best, errors)
    return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--soft-width", type=int, default=4)
    args = parser.parse_args()
    rng = np.random.default_rng(12)
    os.makedirs(args.out, exist_ok=True)

    # QPSK, roll-off 0.35, 8 Msym/s at D = 12 (3.472 samples per symbol), Es/N0 12 dB, 20,000 symbols
    mer_case = make_case(rng, cm.QPSK, 20000, 333.333 / 8 / 12, 1.00005, 0.35, 12, 20, 0.0001,
                         2000, 40, 500, 250, 10, 0.0)
    # OQPSK at 45 degrees with frequency and symbol-rate offsets
    oqpsk_case = make_case(rng, cm.OQPSK, 4000, 2.9, 0.9999, 0.35, 20, 45, 0.001,
                           2000, 40, 500, 250, 8, 0.0009)
    # 8PSK, roll-off 0.35, 8 Msym/s, Es/N0 16 dB, 20,000 symbols, twice the QPSK loop gains
    eight_case = make_case(rng, cm.PSK8, 20000, 333.333 / 8 / 12, 1.00005, 0.35, 16, 20, 0.0001,
                           2000, 40, 1000, 500, 10, 0.0)
    cases = {MER_CARRIER: mer_case, OQPSK_CARRIER: oqpsk_case, EIGHT_CARRIER: eight_case}

    # The OQPSK carrier restarts in mid-stream, with errors for its old epoch in flight
    oqpsk_case["restart_at"] = int(len(oqpsk_case["samples"]) * 0.75)

    failures = []
    soft_lines, mer_lines = [], []
    for carrier, case in cases.items():
        cut = case.get("restart_at", len(case["samples"]))
        parts = [case["samples"][:cut]] + ([case["samples"][cut:]] if cut < len(case["samples"]) else [])
        for run, part in enumerate(parts):
            fixed = chain.run_fixed(part, case["tcfg"], case["ccfg"], case["preload"], args.soft_width)
            soft = [r["soft"] for r in fixed if r["soft"] is not None]
            soft_lines += [f"{carrier} {run} {' '.join(str(v) for v in value)}" for value in soft]
            mer_lines += [f"{carrier} {run} {e} {s} {n}"
                          for e, s, n in (r["mer"] for r in fixed if r["mer"] is not None)]
            lock_at = next((k for k, r in enumerate(fixed) if r["locked"]), None)
            print(f"carrier {carrier} run {run}: {len(soft)} symbols, lock at symbol {lock_at}")
            if run == 0:
                case["fixed"] = fixed
                case["soft"] = soft
                case["lock_at"] = lock_at
            elif lock_at is None:
                failures.append(f"carrier {carrier} did not lock after its restart")

    # OQPSK decisions after lock against the transmitted bits
    case = oqpsk_case
    if case["lock_at"] is None:
        failures.append("OQPSK model never locked")
    else:
        start = case["lock_at"] + 200
        decided_i = np.array([1 if s[0] < 0 else 0 for s in case["soft"][start:]])
        decided_q = np.array([1 if s[1] < 0 else 0 for s in case["soft"][start:]])
        sent = [np.asarray(b[start - 8:]) for b in case["bits"]]
        # Align: decided symbol k corresponds to sent index k + 8 + slip, searched over a small range
        errors = []
        for decided in (decided_i, decided_q):
            best = len(decided)
            for offset in range(0, 17):
                trial = [np.asarray(b[start - 8 + offset:start - 8 + offset + len(decided)]) for b in case["bits"]]
                trial = [t for t in trial if len(t) == len(decided)]
                best = min([best] + [rail_errors(decided, [t]) for t in trial])
            errors.append(best)
        print(f"OQPSK decisions after lock: {len(decided_i)} symbols, rail errors {errors}")
        if max(errors) != 0:
            failures.append(f"OQPSK decision errors {errors}")

    # 8PSK decided points after lock, from the signs of T0, against the sent
    # points under the best of the eight rotations and a small alignment search
    case = eight_case
    if case["lock_at"] is None:
        failures.append("8PSK model never locked")
    else:
        start = case["lock_at"] + 200
        labels = np.array([4 * (s[0] < 0) + 2 * (s[1] < 0) + (s[2] < 0) for s in case["soft"][start:]])
        decided = labels ^ (labels >> 1) ^ (labels >> 2)
        sent = np.asarray(case["bits"][0])
        best = len(decided)
        for offset in range(0, 17):
            trial = sent[start - 8 + offset:start - 8 + offset + len(decided)]
            if len(trial) != len(decided):
                continue
            for rotation in range(8):
                best = min(best, int(np.sum(decided != (trial + rotation) % 8)))
        print(f"8PSK decisions after lock: {len(decided)} symbols, {best} symbol errors")
        if best > len(decided) // 300:
            failures.append(f"8PSK symbol errors {best} of {len(decided)}")

    # MER: fixed point (RTL arithmetic) against double precision with the same gains
    target_lines = []
    for carrier in (MER_CARRIER, EIGHT_CARRIER):
        case = cases[carrier]
        window = 1 << case["ccfg"]["mer_window_log2"]
        windows = [r["mer"] for r in case["fixed"] if r["mer"] is not None][MER_SKIP_WINDOWS:]
        mer_fixed = 10 * math.log10(sum(w[1] for w in windows) / sum(w[0] for w in windows))
        floating = chain.run_float(case["signal"], case["tcfg"], case["ccfg"], case["preload"])
        powers = [r for r in floating if r["error_power"] is not None]
        span = powers[MER_SKIP_WINDOWS * window:(MER_SKIP_WINDOWS + len(windows)) * window]
        mer_float = 10 * math.log10(sum(r["signal_power"] for r in span) / sum(r["error_power"] for r in span))
        print(f"carrier {carrier} MER over {len(windows) * window} symbols: fixed point {mer_fixed:.3f} dB, "
              f"double precision {mer_float:.3f} dB, difference {mer_fixed - mer_float:+.3f} dB")
        target_lines.append(f"{carrier} {MER_SKIP_WINDOWS} {int(round(mer_float * 1000))} "
                            f"{int(round(MER_TOLERANCE_DB * 1000))}")

    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        for carrier, case in cases.items():
            t, c = case["tcfg"], case["ccfg"]
            handle.write(f"{carrier} {c['modulation']} {t['step']} {t['recip']} {t['kp']} {t['ki']} {c['kp']} "
                         f"{c['ki']} {c['agc_reference']} {c['agc_shift']} {c['lock_threshold']} "
                         f"{c['lock_window_log2']} {c['mer_window_log2']} {case['preload']}\n")
    order = []
    cursor = {carrier: 0 for carrier in cases}
    weights = {carrier: len(case["samples"]) for carrier, case in cases.items()}
    while any(cursor[c] < weights[c] for c in cases):
        live = [c for c in cases if cursor[c] < weights[c]]
        p = np.array([weights[c] for c in live], dtype=float)
        c = live[int(rng.choice(len(live), p=p / p.sum()))]
        if cursor[c] == cases[c].get("restart_at"):
            order.append((c, "R"))
            order.append((c, "P"))
        order.append((c, cases[c]["samples"][cursor[c]]))
        cursor[c] += 1
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for carrier, event in order:
            if event == "R":
                handle.write(f"1 {carrier} 0 0\n")
            elif event == "P":
                handle.write(f"2 {carrier} {cases[carrier]['preload']} 0\n")
            else:
                handle.write(f"0 {carrier} {event[0]} {event[1]}\n")
    key = lambda line: tuple(int(v) for v in line.split()[:2])  # noqa: E731
    with open(os.path.join(args.out, "soft.txt"), "w") as handle:
        handle.write("\n".join(sorted(soft_lines, key=key)) + "\n")
    with open(os.path.join(args.out, "mer.txt"), "w") as handle:
        handle.write("\n".join(sorted(mer_lines, key=key)) + "\n")
    with open(os.path.join(args.out, "mer_target.txt"), "w") as handle:
        handle.write("\n".join(target_lines) + "\n")
    if failures:
        print("TEST FAILED " + "; ".join(failures))
        sys.exit(1)


if __name__ == "__main__":
    main()
