"""Stimulus and expected results for the svk_carrier testbench."""

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "timing"))
import carrier_model as cm  # noqa: E402
import timing_model as tm  # noqa: E402

RESET_AT = 0.85
BASE = {"agc_reference": 9830, "agc_shift": 8, "lock_threshold": 5000,
        "lock_window_log2": 6, "mer_window_log2": 8, "lock_timeout": 0}
# carriers whose lock sequence is checked; their streams run after the unit reset
TIMER_CARRIER = 12
DECODING_CARRIER = 14
LOSS_CARRIER = 7
TURN_CARRIER = 3
EIGHT_CARRIER = 1
SWEEP_CARRIER = 4
LATE_CARRIERS = (TIMER_CARRIER, DECODING_CARRIER, LOSS_CARRIER)
# decoding flags: bit 0 resolver lock, bit 1 framer lock
DECODING = 3


def interp_items(rng, modulation, count, esn0, phase_deg, freq, jumps=()):
    """(mid, on_time) pairs at perfect timing; jumps are (symbol, phase deg, freq) steps."""
    if modulation == cm.PSK8:
        # same power as the QPSK carriers, rails of 0.3 at 45 degrees
        points = rng.integers(0, 8, count + 20)
        angle = (2 * points + 1) * np.pi / 8
        i, q = 0.3 * np.sqrt(2) * np.cos(angle), 0.3 * np.sqrt(2) * np.sin(angle)
        shape = tm.QPSK
    else:
        _, _, i, q = tm.symbols(rng, count + 20, modulation, 0.3)
        shape = modulation
    signal = tm.matched_output(rng, i, q, 2.0, 0.35, shape, offset=0.0, esn0_db=esn0)
    t = np.arange(len(signal)) / 2.0
    theta = np.deg2rad(phase_deg) + 2 * np.pi * freq * t
    for symbol, step_deg, step_freq in jumps:
        after = t >= symbol - 0.5
        theta = theta + after * (np.deg2rad(step_deg) + 2 * np.pi * step_freq * (t - symbol))
    samples = tm.quantize(signal * np.exp(1j * theta))
    return [(samples[2 * k - 1], samples[2 * k]) for k in range(1, count + 1)]


def preload_word(freq):
    return int(round(freq * 2 ** 32)) & 0xFFFFFFFF


def place(target):
    """On-time input whose derotated point at phase 0 and unit gain is the target, if one exists."""
    t_i, t_q = target
    _, sine = cm.cos_sin(0)
    guess_i = int(round(t_i - t_q * sine / 16384))
    guess_q = int(round(t_q + t_i * sine / 16384))
    best = None
    for i in range(guess_i - 3, guess_i + 4):
        for q in range(guess_q - 3, guess_q + 4):
            point = (max(-32768, min(32767, i)), max(-32768, min(32767, q)))
            d_i, d_q = cm.derotate(point, 0)
            distance = abs(d_i - t_i) + abs(d_q - t_q)
            if best is None or distance < best[0]:
                best = (distance, point)
    return best[1]


def sweep_targets(rng):
    """Decision points for the open-loop 8PSK carrier, full-scale ones last."""
    targets = []
    for radius in (150, 2500, 9830, 20000, 31000):
        for degrees in np.arange(0.0, 360.0, 3.75):
            targets.append((radius, degrees))
    # next to the 67.5 degree points and their images, where a linear soft
    # value of c0 or c1 would be 3 dB low
    for centre in (22.5, 67.5, 112.5, 157.5, 202.5, 247.5, 292.5, 337.5):
        for offset in (-1.0, -0.25, 0.0, 0.25, 1.0):
            for radius in (9830, 25000):
                targets.append((radius, centre + offset))
    points = [(int(round(r * np.cos(np.deg2rad(a)))), int(round(r * np.sin(np.deg2rad(a))))) for r, a in targets]
    # sector boundaries, zeros and ties
    for size in (1, 100, 5000, 23000):
        points += [(size, size), (-size, size), (size, -size), (-size, -size),
                   (0, size), (size, 0), (0, -size), (-size, 0)]
    points += [(0, 0), (1, 0), (0, -1), (-1, -1)]
    points += [(int(v[0]), int(v[1])) for v in rng.integers(-30000, 30000, (400, 2))]
    items = [((0, 0), place(point)) for point in points]
    full = [(32767, 32767), (-32768, -32768), (32767, -32768), (-32768, 32767), (-32768, 0), (0, -32768),
            (32767, 0), (0, 32767), (-32768, -20000), (20000, -32768)]
    return items + [((0, 0), point) for point in full]


def check_max_log(decisions, raws):
    """Triples of the model against a max-log demapper that searches the eight points."""
    k = np.arange(8)
    points = np.exp(1j * (2 * k + 1) * np.pi / 8)
    labels = k ^ (k >> 1)
    worst = 0.0
    linear_misses = 0
    for (d_i, d_q), raw in zip(decisions, raws):
        for triple, rotation in ((raw[0:3], 1.0), (raw[3:6], np.exp(-1j * np.pi / 4))):
            y = complex(d_i, d_q) * rotation
            correlation = np.real(y * np.conj(points))
            tolerance = 2 + 2e-4 * (abs(d_i) + abs(d_q))
            for bit in range(3):
                ones = ((labels >> (2 - bit)) & 1) == 1
                expected = correlation[~ones].max() - correlation[ones].max()
                worst = max(worst, abs(triple[bit] - expected) - tolerance)
                if bit < 2:
                    rail = y.imag if bit == 0 else y.real
                    linear = 2 * np.sin(np.pi / 8) * rail
                    linear_misses += abs(linear - expected) > tolerance
    if worst > 0:
        raise SystemExit(f"TEST FAILED 8PSK triples differ from the max-log demapper by {worst:.1f} "
                         "beyond the weight rounding")
    if linear_misses == 0:
        raise SystemExit("TEST FAILED the sweep has no point where a linear c0 or c1 value is wrong")
    return linear_misses


def lock_metric_means(rng):
    """Double-precision 8PSK lock metric with AWGN, ideal phase and radius 1."""
    count = 200000
    cosine, sine = np.cos(np.pi / 8), np.sin(np.pi / 8)

    def metric(y):
        major = np.abs(y.real) >= np.abs(y.imag)
        p = (np.where(y.real >= 0, 1, -1) * np.where(major, cosine, sine) +
             1j * np.where(y.imag >= 0, 1, -1) * np.where(major, sine, cosine))
        z = y * np.conj(p)
        return np.mean(z.real - 5 * np.abs(z.imag))

    points = np.exp(1j * (2 * rng.integers(0, 8, count) + 1) * np.pi / 8)
    results = []
    for esn0 in (10, 11, 12, 14, 16):
        sigma = np.sqrt(0.5 / 10 ** (esn0 / 10))
        noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        y = points + noise
        turning = y * np.exp(1j * rng.uniform(0, 2 * np.pi, count))
        results.append((esn0, metric(y), metric(turning)))
    return results


def scenario(rng):
    """Per carrier: config and a list of runs, each a list of events."""
    plans = []

    # QPSK pull-in from an offset preload, then a 100 degree step (cycle slip).
    # Lock comes before the lock timer (512 symbols) expires.
    cfg = dict(BASE, modulation=cm.QPSK, kp=500, ki=250, lock_timeout=2)
    items = interp_items(rng, cm.QPSK, 2400, 15, 30, 0.002, jumps=[(1400, 100, 0.0)])
    plans.append((0, cfg, [[("P", preload_word(0.0025))] + [("S", it) for it in items]]))

    # BPSK lock, then a frequency step the loop cannot follow; preload again after the loss
    cfg = dict(BASE, modulation=cm.BPSK, kp=1000, ki=500)
    items = interp_items(rng, cm.BPSK, 2200, 12, -60, -0.001, jumps=[(1100, 0, 0.07)])
    plans.append((2, cfg, [[("P", preload_word(-0.001))] + [("S", it) for it in items]], 0.069))

    # OQPSK at 45 degrees with a frequency offset
    cfg = dict(BASE, modulation=cm.OQPSK, kp=500, ki=250)
    items = interp_items(rng, cm.OQPSK, 2000, 15, 45, 0.0015)
    plans.append((5, cfg, [[("P", preload_word(0.0012))] + [("S", it) for it in items]]))

    # OQPSK locked through a 90 degree step, which the loop meets with one
    # quarter turn, and a 180 degree step, which it meets with none
    cfg = dict(BASE, modulation=cm.OQPSK, kp=500, ki=250)
    items = interp_items(rng, cm.OQPSK, 2600, 15, -30, 0.0008, jumps=[(1200, 90, 0.0), (1900, 180, 0.0)])
    plans.append((TURN_CARRIER, cfg, [[("P", preload_word(0.0008))] + [("S", it) for it in items]]))

    # QPSK restarted in mid-stream
    cfg = dict(BASE, modulation=cm.QPSK, kp=500, ki=250, mer_window_log2=6)
    first = interp_items(rng, cm.QPSK, 700, 12, -20, -0.0008)
    second = interp_items(rng, cm.QPSK, 900, 12, 70, 0.0009)
    plans.append((9, cfg, [[("P", preload_word(-0.0008))] + [("S", it) for it in first],
                           [("P", preload_word(0.0009))] + [("S", it) for it in second]]))

    # QPSK preloaded 0.03 cycles per symbol off: the lock timer (256 symbols)
    # requests acquisition, and the next preload is right
    cfg = dict(BASE, modulation=cm.QPSK, kp=500, ki=250, lock_timeout=1)
    items = interp_items(rng, cm.QPSK, 1200, 15, 10, 0.001)
    plans.append((TIMER_CARRIER, cfg, [[("P", preload_word(0.031))] + [("S", it) for it in items]], 0.001))

    # QPSK whose lock threshold is above the reference. The timer is held at
    # zero while resolver and framer are locked, runs on resolver lock alone,
    # and requests acquisition after 256 such decisions.
    cfg = dict(BASE, modulation=cm.QPSK, kp=500, ki=250, lock_threshold=20000, lock_timeout=1)
    items = [("S", it) for it in interp_items(rng, cm.QPSK, 2400, 15, -40, 0.0007)]
    events = ([("P", preload_word(0.0007))] + items[:150] + [("D", DECODING)] + items[150:1150] +
              [("D", 1)] + items[1150:1850] + [("D", DECODING)] + items[1850:])
    plans.append((DECODING_CARRIER, cfg, [events], 0.0007))

    # QPSK locked and decoding when a frequency step breaks its lock: the loop
    # runs on in pull-in with no request, until decoding stops for the timer period
    cfg = dict(BASE, modulation=cm.QPSK, kp=500, ki=250, lock_timeout=2)
    items = [("S", it) for it in interp_items(rng, cm.QPSK, 2800, 15, 20, 0.0006, jumps=[(1200, 0, 0.05)])]
    events = ([("P", preload_word(0.0006))] + items[:500] + [("D", DECODING)] + items[500:1700] +
              [("D", 2)] + items[1700:])
    plans.append((LOSS_CARRIER, cfg, [events], 0.0506))

    # 8PSK pull-in, then a 30 degree step that slips to the next point and a
    # 100 degree step. The loop gains are twice those of QPSK.
    cfg = dict(BASE, modulation=cm.PSK8, kp=1000, ki=500)
    items = interp_items(rng, cm.PSK8, 2600, 18, 15, 0.0012, jumps=[(1200, 30, 0.0), (1900, 100, 0.0)])
    plans.append((EIGHT_CARRIER, cfg, [[("P", preload_word(0.0011))] + [("S", it) for it in items]]))

    # 8PSK with the loop gains at zero and the largest reference: the phase
    # stays zero and the gain only moves on the full-scale points at the end.
    # While it decodes, lock windows of four decisions make the lock state
    # follow the metric of nearly every decision.
    cfg = dict(BASE, modulation=cm.PSK8, kp=0, ki=0, agc_reference=32767, agc_shift=31, mer_window_log2=6,
               lock_window_log2=2, lock_threshold=12000)
    items = [("S", it) for it in sweep_targets(rng)]
    plans.append((SWEEP_CARRIER, cfg, [[("P", preload_word(0.0)), ("D", DECODING)] + items]))
    return plans


def run_model(cfg, events, soft_width, relock_freq=None):
    """Runs one carrier run; inserts a preload after a lock loss when relock_freq is given."""
    context = cm.CarrierContext(cfg, soft_width)
    out = {"events": [], "soft": [], "terr": [], "mer": [], "rises": 0, "losses": 0}
    pending_relock = None
    for event in events:
        if event[0] == "P":
            context.preload(event[1])
            out["events"].append(event)
            continue
        if event[0] == "D":
            context.decoding = event[1] == DECODING
            out["events"].append(event)
            continue
        if pending_relock is not None:
            pending_relock -= 1
            if pending_relock == 0:
                context.preload(preload_word(relock_freq))
                out["events"].append(("P", preload_word(relock_freq)))
                pending_relock = None
        result = context.step(*event[1])
        out["events"].append(event)
        if result["soft"] is not None:
            out["soft"].append(result["soft"])
        if result["timing_error"] is not None:
            out["terr"].append(result["timing_error"])
        if result["mer"] is not None:
            out["mer"].append(result["mer"])
        out["rises"] += result["lock_rise"]
        out["losses"] += result["lock_lost"]
        if result["request"] and relock_freq is not None:
            pending_relock = 40
    out["locked"] = context.locked
    return out


def new_entry():
    return {"rises": 0, "losses": 0, "requests": 0, "preloads": 0, "timing_rises": 0, "soft": 0, "mer": 0}


def model_walk(order, configs, soft_width):
    """Runs the model over an interleaved stream; a restart or the reset starts a new run of a carrier."""
    runs = {carrier: 0 for carrier in configs}
    models = {carrier: cm.CarrierContext(configs[carrier], soft_width) for carrier in configs}
    tally = {}
    lines = {name: [] for name in ("soft", "terr", "mer", "raw", "error", "gain")}
    decisions = {}
    for carrier, event in order:
        if event[0] in ("R", "X"):
            for other in (configs if event[0] == "X" else [carrier]):
                runs[other] += 1
                models[other] = cm.CarrierContext(configs[other], soft_width)
            continue
        if event[0] == "P":
            models[carrier].preload(event[1])
            continue
        if event[0] == "D":
            before = models[carrier].timing_lock
            models[carrier].decoding = event[1] == DECODING
            entry = tally.setdefault((carrier, runs[carrier]), new_entry())
            entry["timing_rises"] += int(models[carrier].timing_lock and not before)
            continue
        before = models[carrier].timing_lock
        result = models[carrier].step(*event[1])
        run = runs[carrier]
        entry = tally.setdefault((carrier, run), new_entry())
        entry["turns"] = entry.get("turns", 0) + int(result["quarter_turn"])
        if result["soft"] is not None:
            lines["soft"].append(f"{carrier} {run} {' '.join(str(v) for v in result['soft'])} "
                                 f"{int(result['quarter_turn'])}")
            entry["soft"] += 1
            lines["raw"].append(f"{carrier} {run} {' '.join(str(v) for v in result['raw'])} {result['metric']}")
            lines["error"].append(f"{carrier} {run} {result['error']} {result['amplitude']}")
            lines["gain"].append(f"{carrier} {run} {result['gain']}")
            decisions.setdefault((carrier, run), []).append(result)
        if result["timing_error"] is not None:
            lines["terr"].append(f"{carrier} {run} {result['timing_error']}")
        if result["mer"] is not None:
            lines["mer"].append(f"{carrier} {run} {result['mer'][0]} {result['mer'][1]} {result['mer'][2]}")
            entry["mer"] += 1
        entry["rises"] += result["lock_rise"]
        entry["losses"] += result["lock_lost"]
        entry["requests"] += result["request"]
        entry["preloads"] += result["preloaded"]
        entry["timing_rises"] += int(models[carrier].timing_lock and not before)
        entry["locked"] = int(result["locked"])
    return tally, lines, decisions


def write_files(out, config_lines, order, lines, status_lines):
    key = lambda line: tuple(int(v) for v in line.split()[:2])  # noqa: E731
    with open(os.path.join(out, "config.txt"), "w") as handle:
        handle.write("\n".join(config_lines) + "\n")
    with open(os.path.join(out, "stimulus.txt"), "w") as handle:
        for carrier, event in order:
            if event[0] == "R":
                handle.write(f"1 {carrier} 0 0 0 0\n")
            elif event[0] == "X":
                handle.write("3 0 0 0 0 0\n")
            elif event[0] == "P":
                handle.write(f"2 {carrier} {event[1]} {int(len(event) > 2 and event[2])} 0 0\n")
            elif event[0] == "D":
                handle.write(f"4 {carrier} {event[1]} 0 0 0\n")
            elif event[0] == "W":
                handle.write(f"7 {event[1]} 0 0 0 0\n")
            else:
                (mi, mq), (oi, oq) = event[1]
                handle.write(f"0 {carrier} {mi} {mq} {oi} {oq}\n")
    for name, content in dict(lines, status=status_lines).items():
        content = sorted(content, key=key)
        with open(os.path.join(out, f"{name}.txt"), "w") as handle:
            handle.write("\n".join(content) + ("\n" if content else ""))



# ----------------------------------------------------------------------------
# Burst carriers
# ----------------------------------------------------------------------------
BURST_BASE = {"agc_reference": 16384, "agc_shift": 8, "lock_threshold": 4096, "lock_window_log2": 6,
              "mer_window_log2": 6, "lock_timeout": 0}
# burst gains for B_L T 0.013 (QPSK) and 0.01 (BPSK, 8PSK), own gains for 0.005
BURST_GAINS = {cm.QPSK: (355, 394, 137, 58), cm.BPSK: (549, 468, 211, 69), cm.PSK8: (549, 468, 211, 69)}
PREAMBLE_POINT = {cm.BPSK: 1.0 + 0j, cm.QPSK: (1 + 1j) / np.sqrt(2), cm.PSK8: np.exp(1j * np.pi / 8)}
CONFIRMED, ABANDONED = 1, 2


def burst_config(modulation, confirm=8, gear=512):
    burst_kp, burst_ki, kp, ki = BURST_GAINS[modulation]
    return dict(BURST_BASE, modulation=modulation, kp=kp, ki=ki, burst_kp=burst_kp, burst_ki=burst_ki,
                burst_confirm=confirm, burst_gear=gear)


def payload_points(rng, modulation, count):
    """Unit-radius constellation points and their labels as sent."""
    if modulation == cm.BPSK:
        labels = rng.integers(0, 2, count)
        return 1.0 - 2.0 * labels + 0j, labels
    if modulation == cm.QPSK:
        labels = rng.integers(0, 4, count)
        return ((1 - 2 * (labels >> 1)) + 1j * (1 - 2 * (labels & 1))) / np.sqrt(2), labels
    labels = rng.integers(0, 8, count)
    return np.exp(1j * (2 * labels + 1) * np.pi / 8), labels


def symbol_items(rng, points, radius, esn0, phase, freq, start):
    """(mid, on_time) pairs of points at symbol-level AWGN, k counted from start."""
    count = len(points)
    k = start + np.arange(count)
    sigma = radius / np.sqrt(2 * 10 ** (esn0 / 10))
    rotation = np.exp(1j * (phase + 2 * np.pi * freq * k))
    on_time = radius * points * rotation
    previous = np.concatenate(([on_time[0]], on_time[:-1]))
    mid = 0.5 * (on_time + previous)
    on_time = on_time + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    mid = mid + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    pairs = zip(tm.quantize(mid / 32768.0), tm.quantize(on_time / 32768.0))
    return [(m, o) for m, o in pairs]


def signed_word(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def burst_events(rng, cfg, esn0, symbols, guard=20, first_tail=cm.FIRST_TAIL, noise_tail=False, flips=(),
                 after=None, skipped=2, turns=(), gain_scale=1.0, offset=None):
    """Items of one burst as timing recovery tags them, with the preloads that svk_burst would give.

    Returns the events and the labels of the payload. flips are tail symbols
    sent as the antipode of the known point. after cuts the tagged items after
    that many symbols past tail 31, as when timing recovery returns to waiting.
    turns are pairs of a tail symbol and an angle in degrees by which it is
    turned, gain_scale scales the gain preload, and offset fixes the carrier
    phase and frequency, which are drawn at random otherwise."""
    modulation = cfg["modulation"]
    radius = 32768 * rng.uniform(0.2, 0.6)
    freq = rng.uniform(-1 / 16, 1 / 16)
    phase = rng.uniform(0, 2 * np.pi)
    if offset is not None:
        phase, freq = offset
    events = []
    sigma = radius / np.sqrt(2 * 10 ** (esn0 / 10))
    idle = sigma * (rng.standard_normal(guard) + 1j * rng.standard_normal(guard))
    events += [("S", ((0, 0), point), None) for point in tm.quantize(idle / 32768.0)]

    signs = np.array([cm.SIGNS[k] for k in range(cm.UNIQUE_WORD + 32)], dtype=float)
    for tail in flips:
        signs[cm.UNIQUE_WORD + tail] *= -1
    preamble = signs * PREAMBLE_POINT[modulation]
    for tail, degrees in turns:
        preamble[cm.UNIQUE_WORD + tail] *= np.exp(1j * np.deg2rad(degrees))
    points, labels = payload_points(rng, modulation, symbols)
    sent = np.concatenate((preamble, points))
    if noise_tail:
        sent[:cm.UNIQUE_WORD + 32] = 0
        sent[cm.UNIQUE_WORD + 32:] = 0
    items = symbol_items(rng, sent, radius, esn0, phase, freq, 0)

    # estimates of the detector, with errors of the size its design figures give
    quality = 10 ** (-esn0 / 20)
    target = cfg["agc_reference"] * (np.sqrt(2) if modulation == cm.QPSK else 1.0)
    gain = int(np.clip(round(target / radius * gain_scale * (1 + 0.02 * rng.standard_normal()) * 2 ** 20), 0,
                       2 ** 24 - 1))
    noise = int(min(65535, round(sigma * gain / 2 ** 20 * np.sqrt(2 / np.pi) * 1.13)))
    estimate_freq = freq + 0.0006 * quality * rng.standard_normal()
    estimate_phase = phase + 2 * np.pi * freq * 63 + np.deg2rad(12 * quality * rng.standard_normal())
    preload = (signed_word(int(round(estimate_freq * 2 ** 32))),
               signed_word(int(round(estimate_phase / (2 * np.pi) * 2 ** 32))), gain, noise)

    # Unique word and the tail ahead of the step leave untagged, and the step
    # skips a few interpolants
    untagged = cm.UNIQUE_WORD + first_tail - skipped
    events += [("S", item, None) for item in items[:untagged]]
    for offset, item in enumerate(items[cm.UNIQUE_WORD + first_tail:]):
        position_index = first_tail + offset
        if after is not None and position_index > cm.LAST_TAIL + after:
            events.append(("S", item, None))
            continue
        if position_index <= cm.LAST_TAIL:
            kind, index = cm.TAIL, position_index
        else:
            kind, index = cm.PAYLOAD, position_index - cm.LAST_TAIL - 1
        position = {"kind": kind, "index": index, "first": offset == 0, "last": index == symbols - 1 and
                    kind == cm.PAYLOAD, "frequency": preload[0], "phase": preload[1], "gain": preload[2],
                    "noise": preload[3]}
        events.append(("S", item, position))
    return events, labels


def burst_scenario(rng):
    """Per carrier: config, runs of events, expected burst outcomes per run and the Es/N0 of each payload."""
    plans = []

    # continuous QPSK and BPSK carriers beside the burst carriers
    cfg = dict(BASE, modulation=cm.QPSK, kp=500, ki=250)
    items = interp_items(rng, cm.QPSK, 1500, 15, 30, 0.002)
    plans.append((0, cfg, [[("P", preload_word(0.0021))] + [("S", it, None) for it in items]], [[]], []))
    cfg = dict(BASE, modulation=cm.BPSK, kp=1000, ki=500)
    items = interp_items(rng, cm.BPSK, 1200, 12, -60, -0.001)
    plans.append((4, cfg, [[("P", preload_word(-0.001))] + [("S", it, None) for it in items]], [[]], []))

    # QPSK at 4 dB, two bursts back to back at zero guard, gear switch inside
    # each. The first payload leaves 49 symbols in the MER window, so a tail
    # that entered the window would end it.
    cfg = burst_config(cm.QPSK, gear=200)
    first, first_labels = burst_events(rng, cfg, 4, 625)
    second, second_labels = burst_events(rng, cfg, 4, 500, guard=0)
    plans.append((1, cfg, [first + second], [[CONFIRMED, CONFIRMED]], [(4, first_labels), (4, second_labels)]))

    # QPSK at 20 dB then at 4 dB from another level, and GEAR above the payload
    cfg = burst_config(cm.QPSK)
    strong, strong_labels = burst_events(rng, cfg, 20, 435, guard=30)
    weak, weak_labels = burst_events(rng, cfg, 4, 450, guard=5)
    plans.append((3, cfg, [strong + weak], [[CONFIRMED, CONFIRMED]], [(20, strong_labels), (4, weak_labels)]))

    # BPSK at 4 dB and 8PSK at 12 dB
    cfg = burst_config(cm.BPSK, gear=300)
    events, labels = burst_events(rng, cfg, 4, 700)
    plans.append((5, cfg, [events], [[CONFIRMED]], [(4, labels)]))
    cfg = burst_config(cm.PSK8, gear=256)
    events, labels = burst_events(rng, cfg, 12, 600)
    plans.append((6, cfg, [events], [[CONFIRMED]], [(12, labels)]))

    # False detection on noise, abandoned at tail 31, then a real burst; the
    # tagged symbols after the abandon and the whole payload of the false one
    # are dropped
    cfg = burst_config(cm.QPSK)
    false_events, _ = burst_events(rng, cfg, 12, 300, noise_tail=True)
    real, real_labels = burst_events(rng, cfg, 12, 400, guard=10)
    plans.append((8, cfg, [false_events + real], [[ABANDONED, CONFIRMED]], [(12, real_labels)]))

    # First tagged symbol at tail 17: abandoned at once, the rest of the burst
    # dropped until the next first symbol
    cfg = burst_config(cm.QPSK)
    late, _ = burst_events(rng, cfg, 12, 300, first_tail=17, after=20)
    real, real_labels = burst_events(rng, cfg, 12, 350, guard=15)
    plans.append((10, cfg, [late + real], [[ABANDONED, CONFIRMED]], [(12, real_labels)]))

    # Mismatch counts at CONFIRM: three of CONFIRM 3 pass and four do not,
    # with QPSK points wrong on one rail only among them and a wrong tail 15,
    # which is not counted, before the three; 16 of CONFIRM 16
    # pass; none of CONFIRM 0 passes and one does not. The 8PSK point turned
    # by 45 degrees differs from the known point only in the larger rail. The
    # point turned by 112.5 degrees at a gain preload six times too large and
    # zero carrier offset clips to a corner of the rail range, where the tail
    # error exceeds 16 bits.
    cfg = burst_config(cm.QPSK, confirm=3)
    passing, passing_labels = burst_events(rng, cfg, 25, 300, flips=(15, 16, 23), turns=((31, 90.0),))
    failing, _ = burst_events(rng, cfg, 25, 300, flips=(17, 20), turns=((26, -90.0), (30, 90.0)), after=3)
    plans.append((11, cfg, [passing + failing], [[CONFIRMED, ABANDONED]], [(25, passing_labels)]))
    cfg = burst_config(cm.BPSK, confirm=16, gear=100)
    events, labels = burst_events(rng, cfg, 25, 300, flips=tuple(range(16, 32)))
    plans.append((12, cfg, [events], [[CONFIRMED]], [(25, labels)]))
    cfg = burst_config(cm.PSK8, confirm=0, gear=64)
    clean, clean_labels = burst_events(rng, cfg, 25, 300)
    sector, _ = burst_events(rng, cfg, 25, 300, turns=((19, 45.0),), after=2)
    wide, _ = burst_events(rng, cfg, 25, 300, turns=((24, 112.5),), gain_scale=6.0, offset=(0.0, 0.0), after=2)
    plans.append((13, cfg, [clean + sector + wide], [[CONFIRMED, ABANDONED, ABANDONED]], [(25, clean_labels)]))

    # Restart in the middle of a payload, then a new burst
    cfg = burst_config(cm.QPSK, gear=100)
    cut, _ = burst_events(rng, cfg, 12, 500)
    cut = cut[:20 + cm.UNIQUE_WORD + 32 + 200]
    fresh, fresh_labels = burst_events(rng, cfg, 12, 400, guard=8)
    plans.append((9, cfg, [cut, fresh], [[CONFIRMED], [CONFIRMED]], [(12, fresh_labels)]))
    return plans


def symbol_error_rate(modulation, esn0):
    """Symbol error rate of coherent detection with AWGN."""
    snr = 10 ** (esn0 / 10)
    tail = lambda x: 0.5 * math.erfc(x / math.sqrt(2))  # noqa: E731
    if modulation == cm.BPSK:
        return tail(math.sqrt(2 * snr))
    if modulation == cm.QPSK:
        return 2 * tail(math.sqrt(snr)) - tail(math.sqrt(snr)) ** 2
    return 2 * tail(math.sqrt(2 * snr) * math.sin(math.pi / 8))


def payload_errors(modulation, decisions, labels):
    """Symbol errors of the hard decisions against the labels sent."""
    errors = 0
    for (d_i, d_q), label in zip(decisions, labels):
        if modulation == cm.BPSK:
            got = int(d_i < 0)
        elif modulation == cm.QPSK:
            got = (int(d_i < 0) << 1) | int(d_q < 0)
        else:
            angle = np.arctan2(d_q, d_i) % (2 * np.pi)
            got = int(angle // (np.pi / 4)) % 8
        errors += got != label
    return errors


def burst_main(args):
    rng = np.random.default_rng(11)
    os.makedirs(args.out, exist_ok=True)
    configs, streams, outcomes, payloads = {}, [], {}, {}
    config_lines, burst_lines = [], []
    for carrier, cfg, runs, expected, sent in burst_scenario(rng):
        configs[carrier] = cfg
        outcomes[carrier] = expected
        payloads[carrier] = sent
        config_lines.append(f"{carrier} {cfg['modulation']} {cfg['kp']} {cfg['ki']} {cfg['agc_reference']} "
                            f"{cfg['agc_shift']} {cfg['lock_threshold']} {cfg['lock_window_log2']} "
                            f"{cfg['mer_window_log2']} {cfg['lock_timeout']}")
        if "burst_confirm" in cfg:
            burst_lines.append(f"{carrier} {cfg['burst_confirm']} {cfg['burst_gear']} {cfg['burst_kp']} "
                               f"{cfg['burst_ki']}")
        events = []
        for run, run_events in enumerate(runs):
            if run:
                events.append(("R",))
            events.extend(run_events)
        streams.append((carrier, events))

    # Random interleave of the carriers
    order = []
    cursor = [0] * len(streams)
    while any(cursor[k] < len(streams[k][1]) for k in range(len(streams))):
        live = [k for k in range(len(streams)) if cursor[k] < len(streams[k][1])]
        k = live[int(rng.integers(len(live)))]
        order.append((streams[k][0], streams[k][1][cursor[k]]))
        cursor[k] += 1

    runs = {carrier: 0 for carrier in configs}
    models = {carrier: cm.CarrierContext(configs[carrier], args.soft_width) for carrier in configs}
    lines = {name: [] for name in ("soft", "terr", "mer", "raw", "error", "flags", "events")}
    tally = {}
    decisions = {}
    for carrier, event in order:
        if event[0] == "R":
            runs[carrier] += 1
            models[carrier] = cm.CarrierContext(configs[carrier], args.soft_width)
            continue
        if event[0] == "P":
            models[carrier].preload(event[1])
            continue
        run = runs[carrier]
        entry = tally.setdefault((carrier, run), {"rises": 0, "losses": 0, "requests": 0, "preloads": 0,
                                                  "timing_rises": 0, "soft": 0, "mer": 0, "outcomes": [],
                                                  "locked": 0})
        before = models[carrier].timing_lock
        if "burst_confirm" in configs[carrier]:
            result = models[carrier].burst_step(*event[1], event[2] or {"kind": cm.NONE, "index": 0,
                                                                       "first": False, "last": False})
        else:
            result = models[carrier].step(*event[1])
        if result["soft"] is not None:
            lines["soft"].append(f"{carrier} {run} {' '.join(str(v) for v in result['soft'])} "
                                 f"{int(result['quarter_turn'])}")
            lines["raw"].append(f"{carrier} {run} {' '.join(str(v) for v in result['raw'])} {result['metric']}")
            burst = "burst_confirm" in configs[carrier]
            lines["flags"].append(f"{carrier} {run} {int(burst or result['locked'])} "
                                  f"{int(burst and result['start'])} {int(burst and result['end'])}")
            decisions.setdefault((carrier, run), []).append(result["decision"])
            entry["soft"] += 1
        if result.get("error") is not None:
            lines["error"].append(f"{carrier} {run} {result['error']} {result['amplitude']}")
        if result["timing_error"] is not None:
            lines["terr"].append(f"{carrier} {run} {result['timing_error']}")
        if result["mer"] is not None:
            lines["mer"].append(f"{carrier} {run} {' '.join(str(v) for v in result['mer'])}")
            entry["mer"] += 1
        for flag, code in (("confirmed", CONFIRMED), ("abandoned", ABANDONED)):
            if result.get(flag):
                lines["events"].append(f"{carrier} {run} {code}")
                entry["outcomes"].append(code)
        entry["rises"] += result["lock_rise"]
        entry["losses"] += result["lock_lost"]
        entry["requests"] += result["request"]
        entry["preloads"] += result["preloaded"]
        entry["timing_rises"] += int(models[carrier].timing_lock and not before)
        entry["locked"] = int(models[carrier].locked)

    # Outcomes the scenario was built for, and the payloads as sent
    failures = []
    for carrier, expected in outcomes.items():
        for run, wanted in enumerate(expected):
            got = tally.get((carrier, run), {}).get("outcomes", [])
            if got != wanted:
                failures.append(f"carrier {carrier} run {run} outcomes {got}, built for {wanted}")
        run = len(expected) - 1
        made = decisions.get((carrier, run), [])
        for esn0, labels in payloads[carrier]:
            errors = payload_errors(configs[carrier]["modulation"], made[:len(labels)], labels)
            bound = 2 * symbol_error_rate(configs[carrier]["modulation"], esn0) * len(labels) + 5
            print(f"carrier {carrier} run {run}: payload of {len(labels)} symbols at Es/N0 {esn0} dB, "
                  f"{errors} symbol errors (at most {bound:.0f} without a slip)")
            if errors > bound:
                failures.append(f"carrier {carrier} payload at {esn0} dB has {errors} symbol errors")
            made = made[len(labels):]
    largest = max(abs(int(line.split()[2])) for line in lines["error"])
    print(f"largest Costas error {largest}")
    if largest <= 32767:
        failures.append("no 8PSK tail error beyond 16 bits")
    if failures:
        raise SystemExit("TEST FAILED " + "; ".join(failures))

    status_lines = []
    for (carrier, run), entry in sorted(tally.items()):
        status_lines.append(f"{carrier} {run} {entry['rises']} {entry['losses']} {entry['locked']} "
                            f"{entry['requests']} {entry['preloads']} {entry['timing_rises']}")
        print(f"carrier {carrier} run {run}: {entry['soft']} soft, {entry['mer']} MER windows, "
              f"outcomes {entry['outcomes']}, {entry['rises']} lock rises, locked {bool(entry['locked'])}")
    key = lambda line: tuple(int(v) for v in line.split()[:2])  # noqa: E731
    for name in lines:
        lines[name].sort(key=key)

    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        handle.write("\n".join(config_lines) + "\n")
    with open(os.path.join(args.out, "burst_config.txt"), "w") as handle:
        handle.write("\n".join(burst_lines) + "\n")
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for carrier, event in order:
            if event[0] == "R":
                handle.write(f"1 {carrier} 0 0 0 0\n")
            elif event[0] == "P":
                handle.write(f"2 {carrier} {event[1]} {int(len(event) > 2 and event[2])} 0 0\n")
            else:
                position = event[2]
                if position is not None:
                    handle.write(f"5 {carrier} {position['kind']} {position['index']} {int(position['first'])} "
                                 f"{int(position['last'])}\n")
                    if position["first"]:
                        handle.write(f"6 {carrier} {position['frequency']} {position['phase']} "
                                     f"{position['gain']} {position['noise']}\n")
                (mi, mq), (oi, oq) = event[1]
                handle.write(f"0 {carrier} {mi} {mq} {oi} {oq}\n")
    lines["status"] = status_lines
    for name, content in lines.items():
        with open(os.path.join(args.out, f"{name}.txt"), "w") as handle:
            handle.write("\n".join(content) + ("\n" if content else ""))


# ----------------------------------------------------------------------------
# Full-scale decision points
# ----------------------------------------------------------------------------
CORNER_BASE = {"agc_reference": 0x4000, "agc_shift": 4, "kp": 0, "ki": 0, "lock_threshold": 65535,
               "lock_window_log2": 4, "mer_window_log2": 4, "lock_timeout": 0}
CORNERS = ((-32768, -32768), (32767, 32767), (-32768, 32767), (32767, -32768))
WARM_UP = 90


def corner_targets(rng):
    """Rails ahead of the AGC: small points that raise the gain, then each corner with two more after it.

    The testbench sees a MER window only when its results differ from the
    previous window, so no window may repeat the one before it."""
    targets = [tuple(int(v) for v in rng.integers(-300, 301, 2)) for _ in range(WARM_UP)]
    for block in range(48):
        targets.append(CORNERS[block % len(CORNERS)])
        targets += [tuple(int(v) for v in rng.integers(-4000, 4001, 2)) for _ in range(2)]
    return targets


def corner_items(modulation, targets):
    """Items whose decision points at phase 0 are the targets after the AGC.

    At phase 0 the derotation keeps a lone I on-time rail and a lone Q mid
    rail exactly, so the OQPSK point of item k takes the I rail of the on-time
    interpolant of item k - 1 and the Q rail of the mid interpolant of item k.
    The other modulations take the target as their on-time point."""
    if modulation != cm.OQPSK:
        return [((0, 0), target) for target in targets]
    items = [((0, 0), (targets[0][0], 0))]
    for k, (_, rail_q) in enumerate(targets):
        following = targets[k + 1][0] if k + 1 < len(targets) else 0
        items.append(((0, rail_q), (following, 0)))
    return items


def corners_main(args):
    rng = np.random.default_rng(5)
    os.makedirs(args.out, exist_ok=True)
    configs, streams, config_lines = {}, [], []
    for carrier, modulation in ((2, cm.OQPSK), (6, cm.QPSK), (11, cm.BPSK), (13, cm.PSK8)):
        cfg = dict(CORNER_BASE, modulation=modulation)
        configs[carrier] = cfg
        config_lines.append(f"{carrier} {cfg['modulation']} {cfg['kp']} {cfg['ki']} {cfg['agc_reference']} "
                            f"{cfg['agc_shift']} {cfg['lock_threshold']} {cfg['lock_window_log2']} "
                            f"{cfg['mer_window_log2']} {cfg['lock_timeout']}")
        items = corner_items(modulation, corner_targets(rng))
        streams.append((carrier, [("P", preload_word(0.0))] + [("S", item) for item in items]))

    order = []
    cursor = [0] * len(streams)
    while any(cursor[k] < len(streams[k][1]) for k in range(len(streams))):
        live = [k for k in range(len(streams)) if cursor[k] < len(streams[k][1])]
        k = live[int(rng.integers(len(live)))]
        order.append((streams[k][0], streams[k][1][cursor[k]]))
        cursor[k] += 1

    tally, lines, decisions = model_walk(order, configs, args.soft_width)
    status_lines = []
    failures = []
    for (carrier, run), entry in sorted(tally.items()):
        status_lines.append(f"{carrier} {run} {entry['rises']} {entry['losses']} {entry['locked']} "
                            f"{entry['requests']} {entry['preloads']} {entry['timing_rises']}")
        made = decisions[(carrier, run)]
        reached = sorted({result["decision"] for result in made if max(map(abs, result["decision"])) >= 32767})
        largest = max(result["amplitude"] for result in made)
        low = min(result["gain"] for result in made[WARM_UP:])
        print(f"carrier {carrier}: {entry['soft']} decisions, {entry['mer']} MER windows, largest amplitude "
              f"{largest}, least gain after the warm-up {low:#x}, {len(reached)} full-scale decision points")
        if configs[carrier]["modulation"] == cm.OQPSK and not set(CORNERS) <= set(reached):
            failures.append(f"OQPSK carrier {carrier} misses corners {sorted(set(CORNERS) - set(reached))}")
        if not reached:
            failures.append(f"carrier {carrier} reaches no full-scale decision point")
        if entry["mer"] < 10:
            failures.append(f"carrier {carrier} completes {entry['mer']} MER windows")
    if failures:
        raise SystemExit("TEST FAILED " + "; ".join(failures))
    write_files(args.out, config_lines, order, lines, status_lines)


# ----------------------------------------------------------------------------
# Preloads beside a held item
# ----------------------------------------------------------------------------
# Carrier, modulation, Es/N0, phase, frequency, preloads as (item index, frequency,
# held). A held preload arrives while the carrier's item of that index waits at
# the unit's full input, which items of the filler carrier fill.
HELD_PLANS = [
    (0, cm.QPSK, 15, 30, 0.002, [(0, 0.0025, False), (300, 0.0015, True), (700, 0.0028, True),
                                 (1100, 0.002, True)]),
    (1, cm.PSK8, 18, 15, 0.0012, [(0, 0.0011, False), (500, 0.0006, True), (1000, 0.0016, True)]),
    (2, cm.BPSK, 12, -60, -0.001, [(0, -0.0014, True), (600, -0.0005, True), (1200, -0.001, True)]),
    (5, cm.OQPSK, 15, 45, 0.0015, [(0, 0.0012, False), (400, 0.0019, True), (900, 0.001, True)]),
]
HELD_ITEMS = 1500
FILLER_CARRIER = 10
FILLER_ITEMS = 48
HELD_GAINS = {cm.QPSK: (500, 250), cm.OQPSK: (500, 250), cm.BPSK: (1000, 500), cm.PSK8: (1000, 500)}


def held_main(args):
    rng = np.random.default_rng(11)
    os.makedirs(args.out, exist_ok=True)
    configs, config_lines, streams = {}, [], []
    for carrier, modulation, esn0, phase, freq, preloads in HELD_PLANS:
        kp, ki = HELD_GAINS[modulation]
        configs[carrier] = dict(BASE, modulation=modulation, kp=kp, ki=ki)
        items = interp_items(rng, modulation, HELD_ITEMS, esn0, phase, freq)
        units = []
        marks = {index: (word, held) for index, word, held in
                 ((index, preload_word(value), held) for index, value, held in preloads)}
        for index, item in enumerate(items):
            if index in marks:
                word, held = marks[index]
                if held:
                    units.append([("P", word, 1), ("S", item)])
                    continue
                units.append([("P", word)])
            units.append([("S", item)])
        streams.append((carrier, units))

    held = sum(1 for _, units in streams for unit in units if unit[0][0] == "P" and len(unit[0]) > 2)
    configs[FILLER_CARRIER] = dict(BASE, modulation=cm.QPSK, kp=500, ki=250)
    filler = [("S", item) for item in interp_items(rng, cm.QPSK, (held + 1) * FILLER_ITEMS, 15, 5, 0.0007)]
    for carrier in sorted(configs):
        cfg = configs[carrier]
        config_lines.append(f"{carrier} {cfg['modulation']} {cfg['kp']} {cfg['ki']} {cfg['agc_reference']} "
                            f"{cfg['agc_shift']} {cfg['lock_threshold']} {cfg['lock_window_log2']} "
                            f"{cfg['mer_window_log2']} {cfg['lock_timeout']}")

    # A held preload and its item stay together, and filler items follow them
    order = [(FILLER_CARRIER, ("P", preload_word(0.0007)))]
    taken = 0
    cursor = [0] * len(streams)
    while any(cursor[k] < len(streams[k][1]) for k in range(len(streams))):
        live = [k for k in range(len(streams)) if cursor[k] < len(streams[k][1])]
        k = live[int(rng.integers(len(live)))]
        carrier, units = streams[k]
        unit = units[cursor[k]]
        order += [(carrier, event) for event in unit]
        if len(unit) > 1:
            order += [(FILLER_CARRIER, event) for event in filler[taken:taken + FILLER_ITEMS]]
            taken += FILLER_ITEMS
        cursor[k] += 1
    order += [(FILLER_CARRIER, event) for event in filler[taken:]]

    tally, lines, _ = model_walk(order, configs, args.soft_width)
    status_lines = []
    for (carrier, run), entry in sorted(tally.items()):
        status_lines.append(f"{carrier} {run} {entry['rises']} {entry['losses']} {entry['locked']} "
                            f"{entry['requests']} {entry['preloads']} {entry['timing_rises']}")
        print(f"carrier {carrier}: {entry['soft']} soft, {entry['mer']} MER windows, {entry['rises']} lock "
              f"rises, {entry['losses']} losses, {entry['preloads']} preloads, locked {bool(entry['locked'])}")
    print(f"{held} preloads beside a held item, {len(filler)} filler items")
    write_files(args.out, config_lines, order, lines, status_lines)


# ----------------------------------------------------------------------------
# Symbols of many carriers at once
# ----------------------------------------------------------------------------
# One fast carrier (38.7 Msym/s on samples four clocks apart) beside fifteen
# 8PSK carriers of 2.58 Msym/s on samples 52 clocks apart, the mix of the
# register chapter's rate rules at 77.3 Msym/s in all. The slow carriers share
# their symbol instants in the first half and are spread in the second.
CLOCK_MHZ = 1e3 / 3
FAST_RATE, FAST_SAMPLE = 38.7, 4
SLOW_RATE, SLOW_SAMPLE = 2.58, 52
SLOW_SYMBOLS = 360
LOAD_START = 200


def instants(rng, rate, sample, count, offset, drift=0.0):
    """Clocks of the sample that carries each symbol instant."""
    period = CLOCK_MHZ / rate * (1 + drift)
    times = offset + period * np.arange(count)
    return [int(np.ceil(t / sample) * sample) for t in times]


def load_main(args):
    rng = np.random.default_rng(13 if args.load == "8psk" else 17)
    os.makedirs(args.out, exist_ok=True)
    fast_modulation = cm.PSK8 if args.load == "8psk" else cm.QPSK
    configs, config_lines, nominal, streams = {}, [], [], {}
    span = SLOW_SYMBOLS * CLOCK_MHZ / SLOW_RATE
    fast_count = int(span / (CLOCK_MHZ / FAST_RATE))
    for carrier in range(16):
        modulation = fast_modulation if carrier == 0 else cm.PSK8
        kp, ki = HELD_GAINS[modulation]
        configs[carrier] = dict(BASE, modulation=modulation, kp=kp, ki=ki)
        count = fast_count if carrier == 0 else SLOW_SYMBOLS
        freq = rng.uniform(-0.002, 0.002)
        streams[carrier] = interp_items(rng, modulation, count, 18, rng.uniform(-180, 180), freq)
        streams[carrier] = (preload_word(freq + rng.uniform(-1e-4, 1e-4)), streams[carrier])
        if carrier == 0:
            clocks = instants(rng, FAST_RATE, FAST_SAMPLE, count, 1.0)
        else:
            # shared instants, then drawn ones a few ppm apart
            half = count // 2
            clocks = instants(rng, SLOW_RATE, SLOW_SAMPLE, half, 0.0)
            clocks += instants(rng, SLOW_RATE, SLOW_SAMPLE, count - half, clocks[-1] + rng.uniform(60, 200),
                               rng.uniform(-2e-5, 2e-5))
        nominal += [(clock, float(rng.random()), carrier, index) for index, clock in enumerate(clocks)]
        cfg = configs[carrier]
        config_lines.append(f"{carrier} {cfg['modulation']} {cfg['kp']} {cfg['ki']} {cfg['agc_reference']} "
                            f"{cfg['agc_shift']} {cfg['lock_threshold']} {cfg['lock_window_log2']} "
                            f"{cfg['mer_window_log2']} {cfg['lock_timeout']}")

    # Timing recovery hands over one symbol a clock, in the order of its
    # samples, so symbols of one instant leave one behind the other
    order = [(carrier, ("P", streams[carrier][0])) for carrier in range(16)]
    walk = list(order)
    offered = -1
    fast_clocks = []
    for clock, _, carrier, index in sorted(nominal):
        offered = max(clock + LOAD_START, offered + 1)
        item = ("S", streams[carrier][1][index])
        order += [(0, ("W", offered)), (carrier, item)]
        walk.append((carrier, item))
        if carrier == 0:
            fast_clocks.append(offered)
    gaps = np.diff(fast_clocks)
    eight = sum(1 for carrier in range(16) if configs[carrier]["modulation"] == cm.PSK8)
    print(f"{len(nominal)} symbols over {offered} clocks, {len(nominal) / offered:.3f} a clock; "
          f"{eight} 8PSK carriers; fast carrier gaps {gaps.min()} to {gaps.max()} clocks, "
          f"{int(np.sum(gaps < 7))} below seven")

    tally, lines, _ = model_walk(walk, configs, args.soft_width)
    status_lines = []
    for (carrier, run), entry in sorted(tally.items()):
        status_lines.append(f"{carrier} {run} {entry['rises']} {entry['losses']} {entry['locked']} "
                            f"{entry['requests']} {entry['preloads']} {entry['timing_rises']}")
    print(f"carrier 0: {tally[(0, 0)]['soft']} soft, {tally[(0, 0)]['mer']} MER windows; slow carriers "
          f"{min(tally[(c, 0)]['soft'] for c in range(1, 16))} soft each")
    write_files(args.out, config_lines, order, lines, status_lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--burst", action="store_true", help="burst carriers beside continuous ones")
    parser.add_argument("--corners", action="store_true", help="decision points at the corners of the rails")
    parser.add_argument("--held", action="store_true", help="preloads beside an item held at a full input")
    parser.add_argument("--load", choices=("8psk", "qpsk"), help="fifteen slow 8PSK carriers beside a fast one")
    args = parser.parse_args()
    if args.load:
        load_main(args)
        return
    if args.held:
        held_main(args)
        return
    if args.burst:
        burst_main(args)
        return
    if args.corners:
        corners_main(args)
        return
    rng = np.random.default_rng(7)
    os.makedirs(args.out, exist_ok=True)

    streams = []
    config_lines = []
    configs = {}
    first_preload = {}
    for plan in scenario(rng):
        carrier, cfg, runs = plan[0], plan[1], plan[2]
        relock = plan[3] if len(plan) > 3 else None
        configs[carrier] = cfg
        first_preload[carrier] = runs[0][0]
        config_lines.append(f"{carrier} {cfg['modulation']} {cfg['kp']} {cfg['ki']} {cfg['agc_reference']} "
                            f"{cfg['agc_shift']} {cfg['lock_threshold']} {cfg['lock_window_log2']} "
                            f"{cfg['mer_window_log2']} {cfg['lock_timeout']}")
        events = []
        for run, run_events in enumerate(runs):
            if run:
                events.append(("R",))
            events.extend(run_model(cfg, run_events, args.soft_width, relock)["events"])
        streams.append((carrier, events))

    def interleave(chosen):
        merged = []
        cursor = {k: 0 for k in chosen}
        while any(cursor[k] < len(streams[k][1]) for k in chosen):
            live = [k for k in chosen if cursor[k] < len(streams[k][1])]
            k = live[int(rng.integers(len(live)))]
            merged.append((streams[k][0], streams[k][1][cursor[k]]))
            cursor[k] += 1
        return merged

    # Reset of the whole unit late in the stream, then a preload for every
    # carrier. The late carriers run whole after the reset, so the run that
    # the testbench checks holds their whole lock sequence.
    timer_stream = [k for k in range(len(streams)) if streams[k][0] in LATE_CARRIERS]
    order = interleave([k for k in range(len(streams)) if k not in timer_stream])
    at = int(len(order) * RESET_AT)
    after = order[at:]
    order = order[:at] + [(0, ("X",))] + [(carrier, first_preload[carrier]) for carrier in configs]
    streams.append((None, after))
    order += [event if carrier is None else (carrier, event)
              for carrier, event in interleave([len(streams) - 1] + timer_stream)]
    streams.pop()

    tally, lines, decisions = model_walk(order, configs, args.soft_width)
    eight_decisions, eight_raws = [], []
    for (carrier, _), made in decisions.items():
        if configs[carrier]["modulation"] == cm.PSK8:
            eight_decisions += [result["decision"] for result in made]
            eight_raws += [result["raw"] for result in made]
    status_lines = []
    for (carrier, run), entry in sorted(tally.items()):
        status_lines.append(f"{carrier} {run} {entry['rises']} {entry['losses']} {entry['locked']} "
                            f"{entry['requests']} {entry['preloads']} {entry['timing_rises']}")
        print(f"carrier {carrier} run {run}: {entry['soft']} soft, {entry['mer']} MER windows, "
              f"{entry['rises']} lock rises, {entry['losses']} losses, {entry['requests']} requests, "
              f"{entry['preloads']} preloads, {entry['timing_rises']} timing lock rises, "
              f"locked {bool(entry['locked'])}")
    timer_run = tally.get((TIMER_CARRIER, 1))
    if not timer_run or timer_run["requests"] != 1 or timer_run["losses"] or not timer_run["locked"]:
        raise SystemExit("TEST FAILED the timer carrier's run does not time out once and then lock")
    decoding_run = tally.get((DECODING_CARRIER, 1))
    if not decoding_run or decoding_run["rises"] or decoding_run["requests"] != 2:
        raise SystemExit("TEST FAILED the decoding carrier's run does not request exactly while "
                         "resolver lock alone is set")
    loss_run = tally.get((LOSS_CARRIER, 1))
    if not loss_run or loss_run["losses"] != 1 or loss_run["requests"] != 1 or not loss_run["locked"]:
        raise SystemExit("TEST FAILED the lock loss carrier's run does not lose lock while decoding, "
                         "time out once and lock again")
    turns = {key: entry.get("turns", 0) for key, entry in tally.items() if entry.get("turns", 0)}
    if turns != {(TURN_CARRIER, 0): 1} or not tally[(TURN_CARRIER, 0)]["locked"]:
        raise SystemExit(f"TEST FAILED quarter turns {turns}: the OQPSK step carrier must turn once "
                         "and end locked, and no other carrier may turn")
    eight_run = tally.get((EIGHT_CARRIER, 0))
    if not eight_run or not eight_run["rises"] or not eight_run["locked"]:
        raise SystemExit("TEST FAILED the 8PSK pull-in carrier does not end locked")
    octants = {((d_i < 0) << 2) | ((d_q < 0) << 1) | (abs(d_q) > abs(d_i)) for d_i, d_q in eight_decisions}
    ties = sum(abs(d_i) == abs(d_q) for d_i, d_q in eight_decisions)
    zeros = sum(d_i == 0 or d_q == 0 for d_i, d_q in eight_decisions)
    if len(octants) != 8 or ties < 8 or zeros < 8:
        raise SystemExit(f"TEST FAILED the 8PSK sweep covers {len(octants)} sectors, {ties} ties and "
                         f"{zeros} points on an axis")
    misses = check_max_log(eight_decisions, eight_raws)
    print(f"8PSK triples of {len(eight_decisions)} decisions match the max-log demapper "
          f"({misses} values where a linear form would not); {ties} ties, {zeros} points on an axis")
    for esn0, locked, turning in lock_metric_means(np.random.default_rng(8)):
        print(f"8PSK lock metric, double precision: Es/N0 {esn0} dB mean {locked:.2f} A, "
              f"turning constellation {turning:+.3f} A")
    write_files(args.out, config_lines, order, lines, status_lines)


if __name__ == "__main__":
    main()
