# ============================================================================
# check_resolver.py : Resolver test log against the plan
# ============================================================================

import argparse
import json
import sys
from collections import defaultdict

import resolver_model as rm

TAIL_BITS = 800
# code bits compared on each side of a map change
SIDE_BITS = 64
# code bits that a restart at the end of a case can drop from the symbol
# FIFO (32 symbols of up to three code bits), the register and the pipeline
SYMBOL_FIFO_DEPTH = 32
DROPPED_AT_END = 8 + 3 * SYMBOL_FIFO_DEPTH
# cases whose flip request reaches the unit at a time that the stimulus does
# not fix, so the reference does not model them
UNMODELLED = ("flip", "flipstep")


def expected_bits(case, m, phase):
    length = rm.LENGTH[case["rate"]]
    out = []
    for symbol in case["symbols"]:
        if case["mod"] == "8PSK":
            out.extend(rm.psk8_symmetry(m, symbol))
            continue
        a, b = rm.MAPS[m](*symbol)
        out.extend([a] if case["mod"] == "BPSK" else [a, b])
    return [(v, (n + phase) % length) for n, v in enumerate(out)]


def matches(got, reference, start):
    """got[0:] equals reference[start:] in value and position."""
    if start < 0 or start + len(got) > len(reference):
        return False
    return all(g[:2] == r for g, r in zip(got, reference[start:start + len(got)]))


def check_change(case, got, lock_m, phase):
    """Resolution changes against the rule: one mark on the first code bit
    sent after a map change, none for the first lock or for a kept map.
    Returns a fault or None."""
    marks = [j for j, (_, _, t) in enumerate(got) if t]
    flipped = case["kind"] == "flip" and case["rate"] == "5/6" and case["mod"] != "BPSK"
    if case["kind"] != "slip" and not flipped:
        return None if not marks else "%d resolution changes, want none" % len(marks)
    if len(marks) != 1:
        return "%d resolution changes, want one" % len(marks)
    before = case["map_before"] if case["kind"] == "slip" else 3 - lock_m
    old = expected_bits(case, before, phase)
    new = expected_bits(case, lock_m, phase)
    window = 1 << case["window_log2"]
    length = rm.LENGTH[case["rate"]]
    # The first bit sent follows the decision that locked, at bit (k + 1) 2^w + L - 1
    first = [n for n in range(window + length, len(old), window)
             if matches(got[:SIDE_BITS], old, n)]
    if not first:
        return "first code bits sent match no lock decision under map %d" % before
    j = marks[0]
    n = first[0] + j
    if j < SIDE_BITS or not matches(got[j - SIDE_BITS:j], old, n - SIDE_BITS):
        return "code bits before the mark are not those of map %d" % before
    if case["kind"] == "slip":
        # after a slip the mark is on the first bit after a window decision
        after = [m for m in range(window + length, len(new), window)
                 if matches(got[j:j + SIDE_BITS], new, m)]
        if not after:
            return "mark not on the first code bit after a window decision to map %d" % lock_m
    elif not matches(got[j:j + SIDE_BITS], new, n):
        return "code bits from the mark on are not those of map %d" % lock_m
    return None


def check_flip8(case, got, lock_m, phase):
    """8PSK flips: one mark per flip applied, the code bits before the first
    mark on the lowest member of the group, and after the last on the final
    member."""
    marks = [j for j, (_, _, t) in enumerate(got) if t]
    if len(marks) != case["applied_flips"]:
        return "%d resolution changes, want %d" % (len(marks), case["applied_flips"])
    old = expected_bits(case, case["map_before"], phase)
    new = expected_bits(case, lock_m, phase)
    window = 1 << case["window_log2"]
    length = rm.LENGTH[case["rate"]]
    first = [n for n in range(window + length, len(old), window) if matches(got[:SIDE_BITS], old, n)]
    if not first:
        return "first code bits sent match no lock decision under map %d" % case["map_before"]
    end = marks[0] if marks else len(got)
    if not matches(got[:end], old, first[0]):
        return "code bits before the first flip are not those of map %d" % case["map_before"]
    start = marks[-1] if marks else 0
    if not matches(got[start:], new, first[0] + start):
        return "code bits after the last flip are not those of map %d" % lock_m
    return None


def check_dropout(case, got, lock_m, phase):
    """A turn while carrier lock is low: one run of the old map from the first
    lock, marks on every bit from the first one without carrier lock until
    resolver lock returns, and the new map from the last mark on."""
    marks = [j for j, (_, _, t) in enumerate(got) if t]
    if not marks:
        return "no resolution change"
    old = expected_bits(case, case["map_before"], phase)
    new = expected_bits(case, lock_m, phase)
    window = 1 << case["window_log2"]
    length = rm.LENGTH[case["rate"]]
    first = [n for n in range(window + length, len(old), window) if matches(got[:SIDE_BITS], old, n)]
    if not first or not matches(got[:marks[0]], old, first[0]):
        return "code bits before the first mark are not one run of map %d" % case["map_before"]
    if first[0] + marks[0] != 2 * case["unlocked_symbols"]:
        return "first mark not on the first code bit without carrier lock"
    if marks != list(range(marks[0], marks[-1] + 1)):
        return "marks not on one run of code bits"
    if first[0] + marks[-1] < 2 * case["relock_symbols"] or not matches(got[marks[-1]:], new, first[0] + marks[-1]):
        return "code bits from the last mark on are not one run of map %d after the turn" % lock_m
    return None


def run_reference(case):
    """The resolver reference run over the case's symbols and carrier lock."""
    model = rm.Resolver(case["mod"], case["rate"], case["window_log2"], case["threshold"], case["margin"],
                        case["timeout"], case["lock_timeout"])
    changes = dict((k, v) for k, v in case["lock_changes"])
    turns = set(case.get("turns", []))
    lock = 0
    for k, symbol in enumerate(case["symbols"]):
        lock = changes.get(k, lock)
        if case["mod"] == "8PSK":
            model.symbol(0, 0, lock, k in turns, values=symbol)
        else:
            model.symbol(symbol[0], symbol[1], lock, k in turns)
    return model


def compare(case, model, state, ev, got):
    """Unit against the reference: state, events and every code bit sent."""
    slips = sum(1 for kind, _ in model.events if kind == "SLIP")
    timeouts = sum(1 for kind, _ in model.events if kind == "TIMEOUT")
    if tuple(state[:3]) != model.status():
        return "state %s, reference %s" % (tuple(state[:3]), model.status())
    if state[3] != int(model.locked):
        return "hypothesis lock %d, reference %d" % (state[3], int(model.locked))
    if ev["SLIP"] != slips or ev["TIMEOUT"] != timeouts:
        return "%d slips and %d timeouts, reference %d and %d" % (ev["SLIP"], ev["TIMEOUT"], slips, timeouts)
    want = model.emitted
    if len(got) > len(want) or len(got) < len(want) - DROPPED_AT_END:
        return "%d code bits sent, reference %d" % (len(got), len(want))
    for n, (a, b) in enumerate(zip(got, want)):
        if tuple(a) != tuple(b):
            return "code bit %d of those sent is %s, reference %s" % (n, tuple(a), tuple(b))
    return None


def check_step(case, model):
    """The rules for a 90 degree step after resolver lock: one slip, no code bit
    dropped, the map that undoes the turn."""
    slips = [n for kind, n in model.events if kind == "SLIP"]
    window = 1 << case["window_log2"]
    length = rm.LENGTH[case["rate"]]
    total = 2 * len(case["symbols"])
    if len(slips) != 1:
        return "reference counts %d slips" % len(slips)
    if slips[0] < 2 * case["switch_symbol"]:
        return "reference slip at code bit %d before the step" % slips[0]
    if slips[0] > 2 * case["switch_symbol"] + 2 * window + length:
        return "reference slip at code bit %d, more than two windows after the step" % slips[0]
    if len(model.emitted) != total - window - length:
        return "reference sends %d code bits, want every bit after the first decision" % len(model.emitted)
    if model.status() != (1, case["map"], case["phase"]):
        return "reference ends in %s" % (model.status(),)
    return None


def check_turn(case, model):
    """Quarter turns against the plan: a slip at the first code bit of every
    turn in resolver lock and at no other bit, every code bit sent from the
    first decision on, marks exactly on the bits the plan lists, and the map
    that undoes the constellation."""
    window = 1 << case["window_log2"]
    length = rm.LENGTH[case["rate"]]
    slips = [n for kind, n in model.events if kind == "SLIP"]
    if slips != case["turn_slip_bits"]:
        return "reference slips at code bits %s, want %s" % (slips, case["turn_slip_bits"])
    first = window + length
    if len(model.emitted) != 2 * len(case["symbols"]) - first:
        return "reference sends %d code bits, want every bit after the first decision" % len(model.emitted)
    marked = [first + j for j, (_, _, t) in enumerate(model.emitted) if t]
    want = [n for n in case["marked_bits"] if n >= first]
    if marked != want:
        extra = sorted(set(marked) - set(want))[:4]
        missing = sorted(set(want) - set(marked))[:4]
        return "reference marks differ from the plan, extra %s, missing %s" % (extra, missing)
    if model.status() != (1, case["map"], case["phase"]) or not model.locked:
        return "reference ends in %s" % (model.status(),)
    return None


def check_loss(case, model):
    """The signal lost after lock: sending goes on through the hold-over window
    and stops at the decision on the second window of noise, with no slip."""
    window = 1 << case["window_log2"]
    length = rm.LENGTH[case["rate"]]
    if any(kind == "SLIP" for kind, _ in model.events):
        return "reference counts a slip"
    if model.status()[0] or model.locked:
        return "reference still locked"
    # first bit sent after the decision on window 0, last one at the decision
    # on the second window of noise
    last = (gen_windows(case) + 2) * window + length - 1
    if len(model.emitted) != last - (window + length - 1):
        return "reference sends %d code bits, want %d" % (len(model.emitted), last - window - length + 1)
    return None


def gen_windows(case):
    """Windows of code before the noise of a loss case."""
    return (len(case["symbols"]) * 2 >> case["window_log2"]) // 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()
    with open(args.plan) as f:
        cases = json.load(f)
    state = {}
    emitted = defaultdict(list)
    events = defaultdict(lambda: defaultdict(int))
    tb_errors = None
    with open(args.log) as f:
        for line in f:
            w = line.split()
            if not w:
                continue
            if w[0] == "STATE":
                state[(int(w[1]), int(w[2]))] = tuple(int(x) for x in w[3:7])
            elif w[0] == "EMIT":
                emitted[(int(w[1]), int(w[2]))].append(tuple(int(x) for x in w[3:6]))
            elif w[0] in ("SLIP", "TIMEOUT", "FLIP"):
                events[(int(w[1]), int(w[2]))][w[0]] += 1
            elif w[0] == "END":
                tb_errors = int(w[1])
    failures = []
    if tb_errors is None:
        failures.append("log incomplete")
    elif tb_errors:
        failures.append("%d testbench errors" % tb_errors)
    counts = defaultdict(int)
    slips = []
    for case in cases:
        key = (case["carrier"], case["generation"])
        name = "%s %s %s offset %d %s (carrier %d generation %d)" % (
            case["kind"], case["mod"], case["rate"], case["offset"], "+".join(case["transform"]), *key)
        if key not in state:
            failures.append(name + ": no final state")
            continue
        lock, m, phase, hypothesis_lock = state[key]
        ev = events[key]
        got = emitted[key]
        if case["kind"] not in UNMODELLED:
            model = run_reference(case)
            fault = compare(case, model, state[key], ev, got)
            if case["kind"] == "step":
                fault = check_step(case, model) or fault
            if case["kind"] == "loss":
                fault = check_loss(case, model) or fault
            if case["kind"] in ("turn", "turnstep"):
                fault = check_turn(case, model) or fault
            if fault:
                failures.append(name + ": " + fault)
                continue
            counts["modelled"] += 1
            if case["kind"] in ("step", "loss", "turn", "turnstep"):
                counts[case["kind"]] += 1
                continue
        if case["kind"] in ("timeout", "timeout_open"):
            want = (len(case["symbols"])) // 300
            if lock or hypothesis_lock or got or ev["TIMEOUT"] != want:
                failures.append(name + ": lock %d, hypothesis lock %d, %d bits, %d timeouts, want %d"
                                % (lock, hypothesis_lock, len(got), ev["TIMEOUT"], want))
            counts["timeout"] += 1
            continue
        allowed = [case["map"]]
        psk8 = case["mod"] == "8PSK"
        if case["kind"] in ("sweep", "operating", "pullin", "paced") and case["rate"] == "5/6" and case["mod"] in ("QPSK", "OQPSK"):
            allowed.append(3 - case["map"])
        if psk8 and case["kind"] in ("sweep", "operating", "paced"):
            allowed = rm.psk8_group(case["rate"], case["phase"], case["map"])
        if not lock or not hypothesis_lock or m not in allowed or phase != case["phase"]:
            failures.append(name + ": state lock %d hypothesis lock %d map %d phase %d, want map %s phase %d"
                            % (lock, hypothesis_lock, m, phase, allowed, case["phase"]))
            continue
        want_slips = 1 if case["kind"] in ("slip", "flipstep") else 0
        if psk8 and case["kind"] == "flip":
            want_slips = case["applied_flips"]
        if psk8 and case["kind"] == "flipstep":
            want_slips = case["applied_flips"] + 1
            if case["map"] != case["truth"]:
                failures.append(name + ": plan expects map %d after the step, transmitted %d"
                                % (case["map"], case["truth"]))
        if ev["SLIP"] != want_slips or ev["TIMEOUT"]:
            failures.append(name + ": %d slips, %d timeouts" % (ev["SLIP"], ev["TIMEOUT"]))
        if case["kind"] == "dropout":
            fault = check_dropout(case, got, m, phase)
        elif psk8 and case["kind"] == "flip":
            fault = check_flip8(case, got, m, phase)
        elif case["kind"] in ("pullin", "flipstep"):
            # re-resolutions in pull-in mark the stream, and so do the flip and
            # the step; the tail check covers the end
            fault = None
        else:
            fault = check_change(case, got, m, phase)
        if fault:
            failures.append(name + ": " + fault)
        elif case["kind"] == "slip":
            slips.append("%d to %d" % (case["map_before"], m))
        reference = expected_bits(case, m, phase)
        if len(got) < TAIL_BITS:
            failures.append(name + ": only %d code bits" % len(got))
            continue
        # the restart that ends a case drops the code bits still in the pipeline
        tail = [(v, p) for v, p, _ in got[-TAIL_BITS:]]
        best = TAIL_BITS
        for dropped in range(DROPPED_AT_END + 1):
            window = reference[len(reference) - dropped - TAIL_BITS:len(reference) - dropped]
            best = min(best, sum(1 for a, b in zip(tail, window) if a != b))
        if best:
            failures.append(name + ": %d of the last %d code bits differ" % (best, TAIL_BITS))
        counts[case["kind"]] += 1
    for f in failures[:20]:
        print(f)
    summary = ", ".join("%d %s" % (n, k) for k, n in sorted(counts.items()))
    if failures:
        print("TEST FAILED %d faults (%s passed)" % (len(failures), summary))
        sys.exit(1)
    print("TEST PASSED %s cases, marked slips from map %s" % (summary, ", ".join(sorted(slips))))


if __name__ == "__main__":
    main()
