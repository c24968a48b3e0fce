# ============================================================================
# burst_verdict.py : svk_burst testbench record against the model
# ============================================================================

import argparse
import json
import math
import os
import sys

import numpy as np

# Latency budget of the burst detector, clocks: svk_burst stages from the
# look-ahead interpolant (correlator, queue, centre window, arctangent,
# timing, gain and noise, hand-off), and the same with the look-ahead stage
# from interpolant i
STAGE_BUDGET = 8 + 8 + 8 + 21 + 16 + 10 + 2
LOOKAHEAD_BUDGET = 10
QUEUE_STAGE = 8
QUEUE_SLOT = 4

# A restart may hold idle low while the stale detection drains, and no longer
IDLE_WINDOW = 200

# Targets
MISS_RATE = 1e-3
FALSE_LIMIT = 2
FALSE_SYMBOLS = 2_000_000
RMS_AGREEMENT = 0.10
FREQUENCY_LIMIT = 1e-3
TIMING_LIMIT = 0.05
TARGET_ESN0 = 4.0

GRID = 256


class Verdict:
    def __init__(self):
        self.failed = []

    def expect(self, condition, text):
        print(f"  {'ok  ' if condition else 'FAIL'} {text}", flush=True)
        if not condition:
            self.failed.append(text)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def rms(values):
    return float(np.sqrt(np.mean(np.square(values)))) if len(values) else math.inf


# ----------------------------------------------------------------------------
# Testbench record
# ----------------------------------------------------------------------------
def read_record(path):
    handoffs, statuses, idle = [], [], []
    done = None
    with open(path) as record:
        for line in record:
            fields = line.split()
            if not fields:
                continue
            kind, values = fields[0], [int(v, 16) if k >= 2 and fields[0] == "I" else int(v)
                                       for k, v in enumerate(fields[1:], 1)]
            if kind == "H":
                handoffs.append(values)
            elif kind == "S":
                values[4] = signed(values[4], 17)
                statuses.append(values)
            elif kind == "I":
                idle.append(values)
            elif kind == "D":
                done = values[0]
            else:
                raise ValueError(f"unparsed line in the testbench record: {line.strip()}")
    return handoffs, statuses, idle, done


# ----------------------------------------------------------------------------
# Items against the model
# ----------------------------------------------------------------------------
def compare_items(verdict, expected, handoffs, statuses, carriers):
    """Matches every hand-off and status of a carrier with the model's
    detections in order. A detection followed by a restart of its carrier
    may hand over before the restart, and never at or after it."""
    matched = []
    mismatches = []
    for carrier in carriers:
        want = [e for e in expected if e["carrier"] == carrier]
        got = [h for h in handoffs if h[1] == carrier]
        seen = [s for s in statuses if s[1] == carrier]
        position = 0
        status_position = 0
        for entry in want:
            item = got[position] if position < len(got) else None
            status = seen[status_position] if status_position < len(seen) else None
            fields = entry["handoff"]
            restart = entry["restart_clock"]
            if item is not None and item[1:] == fields and (restart is None or item[0] < restart):
                matched.append((entry, item))
                position += 1
            elif restart is not None:
                if item is not None and item[2] == entry["epoch"] and item[0] >= restart:
                    mismatches.append(f"carrier {carrier}: hand-off of epoch {entry['epoch']} at clock {item[0]}, "
                                      f"after the restart at clock {restart}")
                    position += 1
            else:
                mismatches.append(f"carrier {carrier}: detection at clock {entry['detected_clock']} expected "
                                  f"hand-off {fields}, seen {item}")
                if item is not None:
                    position += 1
            if status is not None and status[1:] == entry["status"]:
                status_position += 1
            elif restart is None:
                mismatches.append(f"carrier {carrier}: detection at clock {entry['detected_clock']} expected status "
                                  f"{entry['status']}, seen {status}")
                if status is not None:
                    status_position += 1
        for item in got[position:]:
            mismatches.append(f"carrier {carrier}: unexpected hand-off {item}")
        for status in seen[status_position:]:
            mismatches.append(f"carrier {carrier}: unexpected status {status}")
    for line in mismatches[:12]:
        print(f"    {line}")
    dropped = sum(1 for e in expected if e["restart_clock"] is not None)
    verdict.expect(not mismatches, f"{len(matched)} hand-offs and their status words bit-exact against the model "
                   f"({len(expected)} detections, {dropped} followed by a restart), {len(mismatches)} mismatches")
    return matched


def check_idle(verdict, idle, restarts, carriers, done):
    """Idle of a carrier is high except shortly after its own restart."""
    problems = []
    level = {c: None for c in carriers}
    since = {c: None for c in carriers}
    restart_clocks = {c: sorted(r["clock"] for r in restarts if r["carrier"] == c) for c in carriers}
    lows = []

    def allowed(carrier, low, high):
        return any(r <= low and high <= r + IDLE_WINDOW for r in restart_clocks[carrier])

    for clock, vector in idle:
        for c in carriers:
            bit = (vector >> c) & 1
            if level[c] is None:
                level[c] = bit
                since[c] = clock
                continue
            if bit != level[c]:
                if level[c] == 0:
                    lows.append((c, since[c], clock))
                level[c] = bit
                since[c] = clock
    for c in carriers:
        if level[c] == 0:
            lows.append((c, since[c], done))
        if level[c] is None:
            problems.append(f"carrier {c}: no idle level recorded")
    for carrier, low, high in lows:
        if not allowed(carrier, low, high):
            problems.append(f"carrier {carrier}: idle low from clock {low} to {high}")
    for line in problems[:8]:
        print(f"    {line}")
    verdict.expect(not problems, f"idle high except within {IDLE_WINDOW} clocks of the carrier's own restart, "
                   f"and high at the end ({len(lows)} low spells, {len(problems)} problems)")
    return lows


# ----------------------------------------------------------------------------
# Figures against the true offsets
# ----------------------------------------------------------------------------
def match_bursts(bursts, positions):
    """Pairs (index of position, burst) whose tail symbol 0 lies within half a
    symbol, one interpolant, of each other; returns pairs and unmatched positions."""
    by_carrier = {}
    for burst in bursts:
        by_carrier.setdefault(burst["carrier"], []).append(burst)
    pairs, false = [], []
    used = set()
    for index, (carrier, tail0) in enumerate(positions):
        candidates = by_carrier.get(carrier, [])
        if not candidates:
            false.append(index)
            continue
        centres = np.array([b["tail0"] for b in candidates])
        nearest = int(np.argmin(np.abs(centres - tail0)))
        key = (carrier, nearest)
        if abs(centres[nearest] - tail0) < 1.0 and key not in used:
            used.add(key)
            pairs.append((index, candidates[nearest]))
        else:
            false.append(index)
    return pairs, false


def rtl_position(entry, item):
    """Tail symbol 0 on the grid from the hand-off's tau0."""
    offset = item[3] / 65536 - entry["centre_count"]
    return entry["centre_index"] + ((offset + GRID / 2) % GRID - GRID / 2)


def errors(pairs, positions, frequencies):
    timing = np.array([(positions[i][1] - b["tail0"]) / 2 for i, b in pairs])
    frequency = np.array([frequencies[i] - b["frequency"] for i, b in pairs])
    return timing, frequency


def figures(verdict, summary, matched, check_rms):
    bursts = summary["bursts"]
    positions = [(e["carrier"], rtl_position(e, item)) for e, item in matched]
    frequencies = [signed(item[4], 32) / 2 ** 32 for _, item in matched]
    pairs, false = match_bursts(bursts, positions)
    double_positions = [(d["carrier"], d["tail0"]) for d in summary["doubles"]]
    double_pairs, _ = match_bursts(bursts, double_positions)
    labels = {}
    for carrier in summary["carriers"]:
        labels.setdefault(carrier["label"], []).append(carrier["number"])
    for label, numbers in labels.items():
        mine = [(i, b) for i, b in pairs if b["carrier"] in numbers]
        theirs = [(i, b) for i, b in double_pairs if b["carrier"] in numbers]
        sent = sum(1 for b in bursts if b["carrier"] in numbers)
        timing, frequency = errors(mine, positions, frequencies)
        d_timing, d_frequency = errors(theirs, double_positions, [d["frequency"] for d in summary["doubles"]])
        line = (f"{label}: {sent} bursts, {len(mine)} detected by the block, frequency RMS {100 * rms(frequency):.4f}% "
                f"of Rs, timing RMS {rms(timing):.4f} symbol; double-precision model {len(theirs)} detected, "
                f"{100 * rms(d_frequency):.4f}% of Rs, {rms(d_timing):.4f} symbol")
        print(f"    {line}", flush=True)
        esn0 = next(c["esn0"] for c in summary["carriers"] if c["number"] in numbers)
        if check_rms and esn0 == TARGET_ESN0:
            verdict.expect(abs(rms(frequency) / rms(d_frequency) - 1) <= RMS_AGREEMENT
                           and abs(rms(timing) / rms(d_timing) - 1) <= RMS_AGREEMENT,
                           f"{label}: block RMS within 10% of the model's (frequency "
                           f"{rms(frequency) / rms(d_frequency):.3f}, timing {rms(timing) / rms(d_timing):.3f} times)")
            verdict.expect(rms(d_frequency) <= FREQUENCY_LIMIT and rms(d_timing) <= TIMING_LIMIT,
                           f"{label}: model RMS {100 * rms(d_frequency):.4f}% of Rs (0.1%) and {rms(d_timing):.4f} "
                           f"symbol (0.05)")
    return pairs, false, positions


def sweep(verdict, summary, matched):
    pairs, false, positions = figures(verdict, summary, matched, False)
    bursts = summary["bursts"]
    found = {(b["carrier"], b["burst"]) for _, b in pairs}
    missed = [b for b in bursts if (b["carrier"], b["burst"]) not in found]
    limit = int(MISS_RATE * len(bursts))
    groups = {}
    for burst in bursts:
        step = round(burst["timing"] * 16) % 16
        key = {0: "zero", 4: "quarter", 8: "half"}.get(step, "other")
        entry = groups.setdefault(key, [0, 0])
        entry[0] += 1
        entry[1] += (burst["carrier"], burst["burst"]) not in found
    text = ", ".join(f"{key} {miss} of {count}" for key, (count, miss) in sorted(groups.items()))
    print(f"    missed by timing offset: {text}; detections on no burst {len(false)}")
    verdict.expect(len(missed) <= limit, f"{len(missed)} of {len(bursts)} bursts missed (at most {limit}, "
                   f"1 in 1,000), {len(false)} detections on no burst")


def neighbours(verdict, expected):
    clocks = {c: [e["lookahead_clock"] for e in expected if e["carrier"] == c] for c in (0, 1)}
    apart = [min(abs(a - b) for b in clocks[1]) for a in clocks[0]] if clocks[0] and clocks[1] else []
    close = sum(1 for gap in apart if gap <= 8)
    verdict.expect(close >= 5, f"{close} detections of carrier 0 within 8 clocks of one of carrier 1, "
                   f"{sum(1 for gap in apart if gap <= 100)} within 100 clocks (12 symbols)")


def latency(verdict, matched):
    lookahead = [item[0] - e["lookahead_clock"] for e, item in matched]
    detected = [item[0] - e["detected_clock"] for e, item in matched]
    if not matched:
        verdict.expect(False, "no hand-off to measure")
        return
    verdict.expect(max(lookahead) <= STAGE_BUDGET and max(detected) <= STAGE_BUDGET + LOOKAHEAD_BUDGET,
                   f"{len(matched)} hand-offs: {min(lookahead)} to {max(lookahead)} clocks after the look-ahead "
                   f"interpolant (budget {STAGE_BUDGET}), {min(detected)} to {max(detected)} clocks after interpolant "
                   f"i (budget {STAGE_BUDGET + LOOKAHEAD_BUDGET})")


def main():
    parser = argparse.ArgumentParser(description="svk_burst verdict")
    parser.add_argument("directory")
    parser.add_argument("name")
    args = parser.parse_args()
    verdict = Verdict()
    with open(os.path.join(args.directory, "expected.json")) as source:
        summary = json.load(source)
    carriers = [c["number"] for c in summary["carriers"]]
    record = os.path.join(args.directory, "record.txt")
    if not os.path.exists(record):
        print(f"no testbench record {record}")
        print(f"TEST FAILED {args.name}")
        sys.exit(1)
    handoffs, statuses, idle, done = read_record(record)
    verdict.expect(done is not None and done >= summary["clocks"],
                   f"testbench ran {done} of {summary['clocks']:,} clocks, {summary['items']:,} interpolants")
    matched = compare_items(verdict, summary["expected"], handoffs, statuses, carriers)
    lows = check_idle(verdict, idle, summary["restarts"], carriers, done or 0)
    scenario = summary["scenario"]
    if scenario == "estimators":
        figures(verdict, summary, matched, True)
    elif scenario == "sweep":
        sweep(verdict, summary, matched)
    elif scenario == "false":
        symbols = summary["noise_symbols"]
        verdict.expect(len(handoffs) <= FALSE_LIMIT and symbols >= FALSE_SYMBOLS,
                       f"{len(handoffs)} detections over {symbols:,} noise symbols (at most {FALSE_LIMIT} over "
                       f"{FALSE_SYMBOLS:,}), model {len(summary['expected'])}")
    elif scenario == "corners":
        expected = summary["expected"]
        limits = (("G at 2^24 - 1", lambda e: e["handoff"][5] == (1 << 24) - 1),
                  ("G at 0", lambda e: e["handoff"][5] == 0),
                  ("N_pre at 65,535", lambda e: e["handoff"][6] == 65535),
                  ("N_pre at 0", lambda e: e["handoff"][6] == 0),
                  ("delta at a limit", lambda e: abs(e["status"][3]) == 16384),
                  ("metric at 65,535", lambda e: e["status"][1] == 65535),
                  ("D not positive", lambda e: e["status"][3] == 0))
        counts = ", ".join(f"{name} {sum(1 for e in expected if test(e))}" for name, test in limits)
        print(f"    model detections at a limit of their fields: {counts}")
        figures(verdict, summary, matched, False)
    elif scenario == "reset":
        resets = summary["resets"]
        cut = [e for e in summary["expected"] if e["restart_clock"] is not None]
        early = sum(1 for e, _ in matched if e["restart_clock"] is not None)
        print(f"    resets at clocks {resets}; {len(cut)} detections followed by a reset, {early} handed over "
              f"before it")
        verdict.expect(len(resets) > 0 and len(cut) > 0, f"{len(resets)} resets driven, {len(cut)} detections "
                       f"followed by one")
        latency(verdict, matched)
    elif scenario == "edge":
        for carrier in summary["carriers"]:
            count = sum(1 for e in summary["expected"] if e["carrier"] == carrier["number"])
            print(f"    {carrier['label']}: {count} detections")
        equal = [c["number"] for c in summary["carriers"] if c["label"].endswith("+0")]
        above = [c["number"] for c in summary["carriers"] if c["label"].endswith("+1")]
        counts = [sum(1 for e in summary["expected"] if e["carrier"] in group) for group in (equal, above)]
        verdict.expect(counts[0] > counts[1], f"the model detects more at the threshold met with equality than "
                       f"one above it ({counts[0]} and {counts[1]})")
    elif scenario == "queue":
        fast = {c["number"] for c in summary["carriers"] if c["symbol_rate"] >= 40e6}
        slow_clocks = [e["lookahead_clock"] for e in summary["expected"] if e["carrier"] not in fast]
        crowded = sum(1 for e in summary["expected"] if e["carrier"] in fast
                      and sum(1 for c in slow_clocks if 0 <= e["lookahead_clock"] - c <= 16) >= 4)
        verdict.expect(crowded >= 5, f"{crowded} detections of the 40 Msym/s carrier with four or more slower "
                       f"detections in the 16 clocks before its look-ahead")
        latency(verdict, [(e, item) for e, item in matched if e["carrier"] in fast])
        # A slower carrier waits 4 clocks for each carrier of its rate or above
        rates = {c["number"]: c["symbol_rate"] for c in summary["carriers"]}
        slow = [(item[0] - e["lookahead_clock"], STAGE_BUDGET - QUEUE_STAGE + QUEUE_SLOT
                 * sum(1 for rate in rates.values() if rate >= rates[e["carrier"]]))
                for e, item in matched if e["carrier"] not in fast]
        verdict.expect(all(seen <= limit for seen, limit in slow),
                       f"slower carriers: {min(s for s, _ in slow)} to {max(s for s, _ in slow)} clocks after "
                       f"the look-ahead interpolant (at most {max(limit for _, limit in slow)}, 4 clocks of queue "
                       f"for each carrier of the same or a higher rate)")
    elif scenario == "latency":
        neighbours(verdict, summary["expected"])
        latency(verdict, matched)
        restarted = [e for e in summary["expected"] if e["restart_clock"] is not None]
        early = sum(1 for e, _ in matched if e["restart_clock"] is not None)
        spells = [(c, low, high) for c, low, high in lows]
        print(f"    {len(restarted)} restarts after a detection, {early} handed over before their restart; idle "
              f"low spells {spells}")
        verdict.expect(len(restarted) > 0, f"{len(restarted)} restarts in mid-estimate driven")
    if verdict.failed:
        print(f"TEST FAILED {args.name}: {len(verdict.failed)} failed checks")
        sys.exit(1)
    print(f"TEST PASSED {args.name}")


if __name__ == "__main__":
    main()
