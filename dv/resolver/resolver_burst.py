# ============================================================================
# resolver_burst.py : burst stimulus, reference and check for the resolver
# ============================================================================

import argparse
import json
import os
import sys
from collections import defaultdict

import numpy as np

import gen_resolver as gr
import resolver_model as rm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
import svk_burst_tx as btx  # noqa: E402
import svk_framing as fr  # noqa: E402

SOFT_WIDTH = 4
QPSK_SIGMA = 0.25
PSK8_SIGMA = 0.15
BITS = {"BPSK": 1, "QPSK": 2, "8PSK": 3}
# code bits that a restart can drop from the symbol FIFO (32 symbols), the
# register and the pipeline before they are sent
DROPPED_AT_RESTART = 8 + 3 * 32
# clocks without stimulus that drain a full symbol FIFO at the ready rate of the test
DRAIN_CLOCKS = 400
QUARTER = 1
START = 2
END = 4


# ----------------------------------------------------------------------------
# Symbols of one burst
# ----------------------------------------------------------------------------
def payload(rng, packets, rate, mod):
    """Code bits of a burst of random packets, and its fill count."""
    data = fr.make_packets(packets, rng)
    bits = btx.burst_code_bits(btx.burst_codewords(data), rate)
    fill = -bits.size % BITS[mod]
    if btx.payload_length(packets, rate, mod) * BITS[mod] != bits.size + fill:
        raise SystemExit(f"payload length of {mod} {rate} {packets} packets disagrees with the code bits")
    return [int(b) for b in bits] + [0] * fill, fill


def soft_symbols(rng, bits, mod, rotations):
    """Soft symbols of a burst. rotations: (first symbol, quarter turns or
    8PSK steps of 45 degrees) from that symbol on."""
    count = len(bits) // BITS[mod]

    def rotation(k):
        turn = 0
        for first, value in rotations:
            if k >= first:
                turn = value
        return turn

    if mod == "8PSK":
        out = []
        for k in range(count):
            out += rm.psk8_receive(bits[3 * k:3 * k + 3], 0, rotation(k), PSK8_SIGMA, rng)
        return [tuple(v) for v in gr.psk8_quantized(out, SOFT_WIDTH)]
    step = 2.0 / (1 << (SOFT_WIDTH - 1))
    levels = 1.0 - 2.0 * np.array(bits, dtype=float)
    values = rm.vm.quantize(levels + QPSK_SIGMA * rng.standard_normal(levels.size), step, SOFT_WIDTH)
    out = []
    for k in range(count):
        if mod == "BPSK":
            i, q = int(values[k]), 0
            if rotation(k) % 2:
                i = rm.invert(i)
        else:
            i, q = int(values[2 * k]), int(values[2 * k + 1])
            for _ in range(rotation(k) % 4):
                i, q = rm.rotate(i, q)
        out.append((i, q, 0, 0, 0, 0))
    return out


def noise_symbols(rng, count, mod):
    values = rng.integers(-(1 << (SOFT_WIDTH - 1)), 1 << (SOFT_WIDTH - 1), (count, 6))
    if mod != "8PSK":
        values[:, 2:] = 0
    if mod == "BPSK":
        values[:, 1] = 0
    return [tuple(int(v) for v in row) for row in values]


def line(carrier, values, flags):
    v = values
    return "1 %d %d %d %d %d %d %d %d" % (carrier, v[0], v[1], flags, v[2], v[3], v[4], v[5])


# ----------------------------------------------------------------------------
# Plan
# ----------------------------------------------------------------------------
def plan():
    """Per carrier, generations of (mod, rate, bursts), each burst a dict of
    packets, lead noise symbols, rotations and a cut (restart after that many
    payload symbols). Continuous generations carry 'continuous'."""
    rates = list(rm.RATES)
    carriers = defaultdict(list)
    for rate in rates:
        carriers[0].append(("QPSK", rate, [{"packets": 1, "lead": 40}, {"packets": 1, "lead": 0}]))
        carriers[1].append(("BPSK", rate, [{"packets": 1, "lead": 7}]))
        carriers[2].append(("8PSK", rate, [{"packets": 1, "lead": 0}]))
    # fill counts: 8PSK 1 and 2, QPSK 1
    carriers[3].append(("8PSK", "3/4", [{"packets": 3, "lead": 3}, {"packets": 3, "lead": 0}]))
    carriers[3].append(("8PSK", "7/8", [{"packets": 3, "lead": 0}]))
    carriers[4].append(("QPSK", "2/3", [{"packets": 3, "lead": 11}, {"packets": 1, "lead": 0}]))
    # rotated bursts: a step inside the burst, and a burst rotated from its start
    carriers[5].append(("QPSK", "1/2", [{"packets": 3, "lead": 0, "rotations": [(2000, 1)]}]))
    carriers[5].append(("QPSK", "5/6", [{"packets": 3, "lead": 0, "rotations": [(1500, 3)]}]))
    carriers[6].append(("8PSK", "1/2", [{"packets": 3, "lead": 0, "rotations": [(1200, 1)]}]))
    carriers[6].append(("8PSK", "3/4", [{"packets": 3, "lead": 0, "rotations": [(900, 7)]}]))
    carriers[7].append(("QPSK", "3/4", [{"packets": 1, "lead": 5, "rotations": [(0, 1)]},
                                        {"packets": 1, "lead": 0}]))
    carriers[7].append(("BPSK", "2/3", [{"packets": 1, "lead": 0, "rotations": [(800, 1)]}]))
    # a lost symbol moves the code to phase 1, which a burst never weighs,
    # and leaves no valid hypothesis for the rest of the burst
    carriers[7].append(("BPSK", "1/2", [{"packets": 3, "lead": 0, "drop": 3000}]))
    # sixteen packets
    carriers[8].append(("QPSK", "7/8", [{"packets": 16, "lead": 20}]))
    carriers[9].append(("BPSK", "5/6", [{"packets": 16, "lead": 0}]))
    carriers[10].append(("8PSK", "2/3", [{"packets": 16, "lead": 0}]))
    # restarts in the middle of a burst
    carriers[11].append(("QPSK", "1/2", [{"packets": 3, "lead": 0, "cut": 1700}]))
    carriers[11].append(("QPSK", "1/2", [{"packets": 1, "lead": 9}]))
    carriers[11].append(("8PSK", "5/6", [{"packets": 3, "lead": 0, "cut": 333}]))
    carriers[11].append(("8PSK", "5/6", [{"packets": 1, "lead": 0}]))
    # continuous carriers beside the bursts
    for carrier, mod, rate in ((12, "QPSK", "1/2"), (13, "BPSK", "3/4"), (14, "QPSK", "7/8"),
                               (15, "8PSK", "2/3")):
        carriers[carrier].append((mod, rate, {"continuous": True}))
    return carriers


def generate(args):
    rng = np.random.default_rng(args.seed)
    settings = gr.rate_settings()
    streams = []
    expected = []
    for carrier, generations in sorted(plan().items()):
        lines = []
        for generation, (mod, rate, bursts) in enumerate(generations):
            # the symbols of a generation that ends whole leave the symbol
            # FIFO before the next restart
            if expected and expected[-1]["carrier"] == carrier and not expected[-1]["cut"]:
                lines.append("6 0 %d 0 0 0 0 0 0" % DRAIN_CLOCKS)
            s = settings[rate]
            window, threshold, margin = s["window_log2"], s["threshold"], s["margin"]
            case = {"carrier": carrier, "generation": generation, "mod": mod, "rate": rate}
            if isinstance(bursts, dict):
                symbols = continuous_symbols(rng, mod, rate)
                reference = rm.Resolver(mod, rate, window, threshold, margin, gr.RATE_TIMEOUT,
                                        gr.CARRIER_LOCK_TIMEOUT)
                lines.append("5 %d 0 0 0 0 0 0 0" % carrier)
                lines.append("2 %d %d %d %d %d %d %d %d" % (carrier, rm.MOD_CODES[mod], rm.RATES.index(rate),
                                                             window, threshold, margin, gr.RATE_TIMEOUT,
                                                             gr.CARRIER_LOCK_TIMEOUT))
                for values in symbols:
                    reference.symbol(values[0], values[1], True, values=values if mod == "8PSK" else None)
                    lines.append(line(carrier, values, 0))
                case.update(kind="continuous", emitted=[list(e) for e in reference.emitted],
                            slips=sum(1 for k, _ in reference.events if k == "SLIP"),
                            timeouts=sum(1 for k, _ in reference.events if k == "TIMEOUT"),
                            state=list(reference.status()), cut=False)
                expected.append(case)
                continue
            fills = []
            generation_lines = []
            reference = None
            cut = False
            for burst in bursts:
                bits, fill = payload(rng, burst["packets"], rate, mod)
                fills.append(fill)
                if reference is None:
                    reference = rm.BurstResolver(mod, rate, window, threshold, margin, fill)
                elif fill != reference.fill:
                    raise SystemExit("one generation needs one fill count")
                for values in noise_symbols(rng, burst["lead"], mod):
                    reference.burst_symbol(values)
                    generation_lines.append(line(carrier, values, 0))
                symbols = soft_symbols(rng, bits, mod, burst.get("rotations", []))
                if "drop" in burst:
                    del symbols[burst["drop"]]
                if "cut" in burst:
                    symbols = symbols[:burst["cut"]]
                    cut = True
                for k, values in enumerate(symbols):
                    start = k == 0
                    end = k == len(symbols) - 1 and not cut
                    reference.burst_symbol(values, start, end)
                    generation_lines.append(line(carrier, values, (START if start else 0) | (END if end else 0)))
            lines.append("5 %d 1 %d 0 0 0 0 0" % (carrier, fills[0]))
            # A timeout of one symbol with the lock timer off fires on the
            # first unlocked symbol, so any timeout of a burst carrier shows
            lines.append("2 %d %d %d %d %d %d %d %d" % (carrier, rm.MOD_CODES[mod], rm.RATES.index(rate),
                                                         window, threshold, margin, 1, 0))
            lines += generation_lines
            case.update(kind="burst", fill=fills[0], bursts=reference.bursts,
                        emitted=[list(e) for e in reference.emitted],
                        slips=sum(1 for k, _ in reference.events if k == "SLIP"),
                        timeouts=0, state=[0, reference.hypothesis[0], 0], cut=cut)
            expected.append(case)
        streams.append(lines)

    # interleave the carriers at random, keeping each carrier's order
    out = []
    cursors = [0] * len(streams)
    while any(cursors[c] < len(streams[c]) for c in range(len(streams))):
        c = int(rng.choice([c for c in range(len(streams)) if cursors[c] < len(streams[c])]))
        out.append(streams[c][cursors[c]])
        cursors[c] += 1
    with open(args.stimulus, "w") as handle:
        handle.write("\n".join(out) + "\n")
    with open(args.plan, "w") as handle:
        json.dump(expected, handle)
    print("generated %d generations, %d bursts" % (len(expected),
                                                    sum(c.get("bursts", 0) for c in expected)))


def continuous_symbols(rng, mod, rate):
    count = 6000
    if mod == "8PSK":
        return [tuple(v) for v in gr.psk8_symbols(rng, rate, 0, 3 * count, [0, 0], None, SOFT_WIDTH,
                                                  sigma=PSK8_SIGMA)]
    pairs = gr.symbols(rng, mod, rate, 0, count * BITS[mod], [rm.transform("I")] * 2,
                       soft_width=SOFT_WIDTH, sigma=QPSK_SIGMA)
    return [(i, q, 0, 0, 0, 0) for i, q in pairs]


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
def check(args):
    with open(args.plan) as handle:
        cases = json.load(handle)
    emitted = defaultdict(list)
    locks = defaultdict(list)
    slips = defaultdict(int)
    timeouts = defaultdict(int)
    state = {}
    tb_errors = None
    with open(args.log) as handle:
        for text in handle:
            w = text.split()
            if not w:
                continue
            if w[0] == "EMIT":
                key = (int(w[1]), int(w[2]))
                emitted[key].append([int(x) for x in w[3:8]])
                locks[key].append((int(w[8]), int(w[9])))
            elif w[0] == "SLIP":
                slips[(int(w[1]), int(w[2]))] += 1
            elif w[0] == "TIMEOUT":
                timeouts[(int(w[1]), int(w[2]))] += 1
            elif w[0] == "STATE":
                state[(int(w[1]), int(w[2]))] = [int(x) for x in w[3:6]]
            elif w[0] == "END":
                tb_errors = int(w[1])
    failures = []
    if tb_errors is None:
        failures.append("log incomplete")
    elif tb_errors:
        failures.append("%d testbench errors" % tb_errors)
    counts = defaultdict(int)
    slip_total = 0
    bits_total = 0
    for case in cases:
        key = (case["carrier"], case["generation"])
        name = "%s %s %s (carrier %d generation %d)" % (case["kind"], case["mod"], case["rate"], *key)
        want = case["emitted"]
        got = emitted.get(key, [])
        if case["kind"] == "continuous":
            got = [g[:3] for g in got]
            want = [w[:3] for w in want]
        if case["cut"]:
            if not (len(want) - DROPPED_AT_RESTART <= len(got) <= len(want)) or got != want[:len(got)]:
                failures.append(name + ": %d code bits sent before the restart, reference %d" % (len(got), len(want)))
        elif got != want:
            first = next((j for j, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
            failures.append(name + ": %d code bits sent, reference %d, first difference at %d" %
                            (len(got), len(want), first))
        if case["kind"] == "burst":
            # both locks high after every burst bit but the last, low after the last
            wrong = [j for j, (bit, lock) in enumerate(zip(got, locks[key]))
                     if lock != ((0, 0) if bit[4] else (1, 1))]
            if wrong:
                failures.append(name + ": locks wrong after %d code bits, the first %d" % (len(wrong), wrong[0]))
            if sum(b[3] for b in got) != case["bursts"] or (not case["cut"] and sum(b[4] for b in got) != case["bursts"]):
                failures.append(name + ": burst flags do not count %d bursts" % case["bursts"])
        if not case["cut"]:
            if slips[key] != case["slips"] or timeouts[key] != case["timeouts"]:
                failures.append(name + ": %d slips and %d timeouts, reference %d and %d" %
                                (slips[key], timeouts[key], case["slips"], case["timeouts"]))
            if state.get(key) != case["state"]:
                failures.append(name + ": final state %s, reference %s" % (state.get(key), case["state"]))
        counts[case["kind"]] += 1
        slip_total += slips[key]
        bits_total += len(got)
    if failures:
        for failure in failures:
            print("TEST FAILED " + failure)
        sys.exit(1)
    print("TEST PASSED %d burst and %d continuous generations, %d code bits sent, %d slips, all equal to the reference"
          % (counts["burst"], counts["continuous"], bits_total, slip_total))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("--seed", type=int, default=21)
    parser.add_argument("--stimulus")
    parser.add_argument("--plan")
    parser.add_argument("--log")
    args = parser.parse_args()
    if args.mode == "generate":
        generate(args)
    else:
        check(args)


if __name__ == "__main__":
    main()
