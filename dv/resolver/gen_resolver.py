# ============================================================================
# gen_resolver.py : Resolver test stimulus and plan
# ============================================================================

import argparse
import json
import os
import re
from collections import defaultdict, deque

import numpy as np

import resolver_model as rm

WINDOW_LOG2 = 9
# rate 1/2 also runs on short windows, which scale the limits down
SHORT_WINDOW_LOG2 = 6
# about 40 percent of the weight of a wrong hypothesis, per 256 code bits
THRESHOLD = {"1/2": 24, "2/3": 16, "3/4": 12, "5/6": 8, "7/8": 6}
MARGIN = 4
SIGMA = 0.25
CASE_BITS = 5 * (1 << WINDOW_LOG2)
TIMEOUT_SYMBOLS = 300
# symbol FIFO of the flow control chapter, section 10
SYMBOL_FIFO_DEPTH = 32
NO_TIMEOUT = 60000
HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "sw", "svk_regs.h")
# noise at the operating point (QPSK at Es/N0 12 dB) and past it
OPERATING_SIGMAS = {"QPSK": [0.25, 0.3], "BPSK": [0.25]}
OPERATING_WINDOWS = 10
# resolver timeout of the rate settings, long enough for two windows of 2^10 BPSK bits
RATE_TIMEOUT = 0x1000
# carrier lock timer of every case but one, the reset value
CARRIER_LOCK_TIMEOUT = 32
# 90 degree steps at every symbol of one window, at the settings of the
# header: rate, transform and turn
STEP_PLAN = [("1/2", "I", "R"), ("2/3", "RS", "R3"), ("3/4", "S", "R3"), ("5/6", "I", "R"), ("7/8", "R", "R")]
# the step falls in the window after the one that locks, and the case runs on
# for two windows after the step's own
STEP_WINDOW = 1
STEP_CASE_WINDOWS = 4
# windows of code before the signal is lost, and as many of noise after
LOSS_CODE_WINDOWS = 4
# length of the quarter-turn cases, in windows
TURN_WINDOWS = 10
# 8PSK: noise deviation per rail of a unit point, and the cases in windows
PSK8_SIGMA = 0.1
# the rate settings of the header hold the right symmetry below the threshold here
PSK8_OPERATING_SIGMA = 0.15
PSK8_CASE_WINDOWS = 6
PSK8_STEP_WINDOWS = 8
PSK8_FLIP_WINDOWS = 9
# steps in multiples of 45 degrees after resolver lock: rate, symmetry, step.
# At the rates with ties the symmetry is the lowest of its group, which the
# first lock takes. A -90 degree step at 7/8 lands on the 180 degree partner.
PSK8_STEPS = [("1/2", 0, 1), ("1/2", 3, 7), ("1/2", 9, 2), ("1/2", 5, 6), ("1/2", 12, 4), ("1/2", 2, 3),
              ("3/4", 1, 1), ("3/4", 14, 4), ("3/4", 6, 6), ("3/4", 11, 2),
              ("2/3", 0, 1), ("2/3", 1, 2), ("5/6", 2, 1), ("5/6", 0, 4),
              ("7/8", 0, 1), ("7/8", 1, 2), ("7/8", 2, 7), ("7/8", 3, 6)]
# transmitted symmetry, phase and flips: groups of two and four walked
# through, a phase 7 hypothesis on a T45 symmetry reached by flips, and flips
# dropped where nothing ties
PSK8_FLIPS = [("2/3", 0, 4, 1), ("2/3", 1, 13, 1), ("2/3", 2, 11, 1), ("5/6", 0, 14, 1), ("5/6", 4, 9, 1),
              ("7/8", 3, 4, 1), ("7/8", 5, 9, 2), ("7/8", 2, 10, 3), ("7/8", 7, 15, 2), ("7/8", 6, 0, 4),
              ("1/2", 1, 6, 1), ("3/4", 3, 13, 2)]
# flips onto a conjugated member, then a step: rate, phase, symmetry, flips, step
PSK8_FLIP_STEPS = [("7/8", 4, 8, 3, 2), ("5/6", 1, 9, 1, 1), ("2/3", 1, 12, 1, 7)]


def rate_settings(path=HEADER):
    """Window, threshold and margin of each rate from the RESOLVER values of the header."""
    text = open(path).read()
    settings = {}
    for rate in rm.RATES:
        m = re.search(r"#define\s+SVK_RESOLVER_RATE_%s_VALUE\s+(0x[0-9A-Fa-f]+)u" % rate.replace("/", "_"), text)
        value = int(m.group(1), 16)
        settings[rate] = {"window_log2": value & 0xF, "margin": (value >> 8) & 0xFF,
                          "threshold": (value >> 16) & 0xFF}
    return settings


def compose(names):
    fs = [rm.transform(n) for n in names]

    def apply(i, q):
        for f in fs:
            i, q = f(i, q)
        return i, q
    return apply


def symbols(rng, mod, rate, offset, n_bits, transforms, switch_symbol=None, soft_width=4, sigma=SIGMA,
            segment=None):
    """Received symbols: code bits from 'offset' on, paired, then transformed.
    transforms[0] applies before switch_symbol, transforms[1] after it. With
    'segment', transform k applies to symbols k x segment on, the last one to
    the rest. BPSK symbols carry soft_q = 0, as carrier recovery sends them."""
    step = 2.0 / (1 << (soft_width - 1))
    values, _, _ = rm.code_stream(rng, rate, n_bits + offset + 16, sigma, step, soft_width)
    stream = values[offset:offset + n_bits]
    out = []
    if mod == "BPSK":
        pairs = [(int(stream[k]), 0) for k in range(len(stream))]
    else:
        pairs = [(int(stream[2 * k]), int(stream[2 * k + 1])) for k in range(len(stream) // 2)]
    for k, (i, q) in enumerate(pairs):
        if segment is not None:
            g = transforms[min(k // segment, len(transforms) - 1)]
        else:
            g = transforms[1] if (switch_symbol is not None and k >= switch_symbol) else transforms[0]
        i, q = g(i, q)
        out.append((i, 0) if mod == "BPSK" else (i, q))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--carriers", type=int, default=16)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--window-log2", type=int, default=WINDOW_LOG2)
    parser.add_argument("--steps", action="store_true", help="the 90 degree step plan alone")
    parser.add_argument("--psk8", action="store_true", help="the 8PSK plan alone")
    parser.add_argument("--paced", action="store_true", help="the flow-control plan alone, paced by clock")
    parser.add_argument("--queue", help="queue model results of the paced plan")
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--plan", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    # the rate-setting cases draw from their own generator, so the other cases
    # keep their stimulus
    rate_rng = np.random.default_rng(args.seed + 1000)
    cases = []
    settings = rate_settings()
    if args.paced:
        write_paced(args, rng)
        return
    if args.psk8:
        psk8_self_check(args.soft_width)
        cases = plan_psk8(rng, settings)
    elif args.steps:
        for rate, name, turn in STEP_PLAN:
            phases = [2 * j for j in range(rm.QPSK_PHASES[rate])]
            for symbol in range(1 << (settings[rate]["window_log2"] - 1)):
                cases.append({"kind": "step", "mod": "QPSK", "rate": rate, "transform": [name], "turn": turn,
                              "offset": phases[int(rng.integers(0, len(phases)))], "step_symbol": symbol,
                              **settings[rate]})
    else:
        cases = plan(args, rng, rate_rng, settings)
    write(args, rng, rate_rng, cases)


def plan(args, rng, rate_rng, settings):
    """The hypothesis, slip, flip, timeout and carrier lock cases."""
    cases = []

    # every rate, map and phase
    for mod in ["QPSK", "OQPSK", "BPSK"]:
        for rate in rm.RATES:
            length = rm.LENGTH[rate]
            offsets = [2 * j for j in range(rm.QPSK_PHASES[rate])] if mod == "QPSK" else list(range(length))
            names = ["I", "RS", "R2S", "R3"] if mod != "BPSK" else ["I", "R2"]
            for offset in offsets:
                for name in names:
                    # a random member of the transform's 180 degree class
                    if mod != "BPSK" and rng.integers(0, 2):
                        name = {"I": "R2", "RS": "R3S", "R2S": "S", "R3": "R"}[name]
                    cases.append({"kind": "sweep", "mod": mod, "rate": rate, "offset": offset,
                                  "transform": [name]})

    # 90 degree slips in both directions, both from map 0 at 1/2 and from map 2 at 3/4
    for rate, name, turn in [("1/2", "I", "R"), ("3/4", "S", "R3"), ("7/8", "R", "R"), ("2/3", "RS", "R3"),
                             ("1/2", "I", "R3"), ("3/4", "S", "R")]:
        cases.append({"kind": "slip", "mod": "QPSK", "rate": rate, "offset": 0,
                      "transform": [name], "turn": turn})

    # BPSK inverted by 180 degrees while locked stays on map 0 without a slip
    for rate in rm.RATES:
        cases.append({"kind": "invert", "mod": "BPSK", "rate": rate,
                      "offset": int(rng.integers(0, rm.LENGTH[rate])),
                      "transform": [["I", "R2"][int(rng.integers(0, 2))]], "turn": "R2"})

    # 5/6 pairs resolved by the framer's flip, and flips ignored at 3/4 and for BPSK
    flip_cases = [("QPSK", "5/6", 2, "S"), ("OQPSK", "5/6", 3, None), ("QPSK", "3/4", 2, "S"),
                  ("BPSK", "5/6", 3, "I"), ("BPSK", "5/6", 4, "R2")]
    for mod, rate, offset, name in flip_cases:
        if name is None:
            name = [n for n in ["I", "R", "S", "R3S", "RS"] if rm.expected_map(n, False) == 3][0]
        cases.append({"kind": "flip", "mod": mod, "rate": rate, "offset": offset, "transform": [name]})

    # no code at all: timeouts and acquisition requests
    cases.append({"kind": "timeout", "mod": "QPSK", "rate": "1/2", "offset": 0, "transform": ["I"]})

    # every rate at the settings of the header, at and past the operating point
    for rate in rm.RATES:
        for mod, sigmas in OPERATING_SIGMAS.items():
            for sigma in sigmas:
                name = "I" if mod == "BPSK" else ["I", "RS", "R2S", "R3"][int(rate_rng.integers(0, 4))]
                offsets = ([2 * j for j in range(rm.QPSK_PHASES[rate])] if mod == "QPSK"
                           else list(range(rm.LENGTH[rate])))
                cases.append({"kind": "operating", "mod": mod, "rate": rate, "sigma": sigma,
                              "offset": offsets[int(rate_rng.integers(0, len(offsets)))],
                              "transform": [name], **settings[rate]})

    # carrier pull-in: the constellation turns by 90 degrees four times while
    # carrier recovery is out of lock, then stays; no slip event and no timeout
    for rate, name in [("1/2", "R"), ("3/4", "S"), ("7/8", "I")]:
        cases.append({"kind": "pullin", "mod": "QPSK", "rate": rate, "offset": 0, "transform": [name],
                      **settings[rate]})

    # carrier lock lost for two windows while the constellation turns by 90
    # degrees: the resolver takes the new map without a slip event
    for rate, name in [("1/2", "I"), ("3/4", "RS")]:
        cases.append({"kind": "dropout", "mod": "QPSK", "rate": rate, "offset": 0, "transform": [name],
                      "turn": "R", **settings[rate]})

    # no code and no carrier lock with the carrier lock timer disabled: the
    # resolver timeout alone retries the preload
    cases.append({"kind": "timeout_open", "mod": "QPSK", "rate": "1/2", "offset": 0, "transform": ["I"]})

    # the signal lost after lock: one hold-over window, then unlock
    for rate in ["1/2", "3/4"]:
        cases.append({"kind": "loss", "mod": "QPSK", "rate": rate, "offset": 0, "transform": ["RS"],
                      **settings[rate]})

    # at 5/6 a step after a flip onto the swapped map of a pair keeps the swap
    for name in ["S", "R3S"]:
        cases.append({"kind": "flipstep", "mod": "QPSK", "rate": "5/6", "offset": 2, "transform": [name],
                      "turn": "R", "window_log2": 7, "threshold": THRESHOLD["5/6"], "margin": MARGIN})

    # quarter turns flagged by carrier recovery in and out of resolver lock,
    # and one on the decision bit of a QPSK switch
    for mod, rate, name in [("QPSK", "1/2", "RS"), ("OQPSK", "3/4", "R3"), ("OQPSK", "1/2", "I")]:
        cases.append({"kind": "turn", "mod": mod, "rate": rate, "offset": 1 if mod == "OQPSK" else 0,
                      "transform": [name]})
    cases.append({"kind": "turnstep", "mod": "QPSK", "rate": "2/3", "offset": 0, "transform": ["RS"],
                  "turn": "R3"})
    return cases


def psk8_self_check(soft_width):
    """The symmetry table of the chapter undoes the transmitter's conjugation
    and rotation: noise-free symbols of every label decide to their own bits."""
    rng = np.random.default_rng(1)
    bits = list(rng.integers(0, 2, 3 * 64))
    for s in range(16):
        syms = psk8_quantized(rm.psk8_receive(bits, s >> 3, s & 7, 0.0, rng), soft_width)
        hard = [int(v < 0) for sym in syms for v in rm.psk8_symmetry(s, sym)]
        assert hard == [int(b) for b in bits], "symmetry %d does not undo its channel" % s


def psk8_quantized(floats, soft_width):
    step = 1.0 / (1 << (soft_width - 1))
    return [[int(v) for v in rm.vm.quantize(np.array(f), step, soft_width)] for f in floats]


def psk8_symbols(rng, rate, offset, n_bits, symmetries, switch_symbol, soft_width, sigma=PSK8_SIGMA):
    """8PSK symbols of the code bits from 'offset' on, under symmetries[0]
    before switch_symbol and symmetries[1] from it on."""
    _, _, code = rm.code_stream(rng, rate, n_bits + offset + 16, 0.0, 1.0, soft_width)
    stream = [int(b) for b in code[offset:offset + n_bits]]
    out = []
    for k in range(len(stream) // 3):
        s = symmetries[1] if (switch_symbol is not None and k >= switch_symbol) else symmetries[0]
        out += rm.psk8_receive(stream[3 * k:3 * k + 3], s >> 3, s & 7, sigma, rng)
    return psk8_quantized(out, soft_width)


def plan_psk8(rng, settings):
    """Every symmetry at every rate and phase, the rate settings, steps and flips."""
    cases = []
    for rate in rm.RATES:
        offset = int(rng.integers(0, rm.LENGTH[rate]))
        s = int(rng.integers(0, 16))
        cases.append({"kind": "operating", "mod": "8PSK", "rate": rate, "offset": offset, "sigma": PSK8_OPERATING_SIGMA,
                      "transform": ["S%d" % s], "symmetry": s, **settings[rate]})
    for rate in rm.RATES:
        for offset in range(rm.LENGTH[rate]):
            for s in range(16):
                cases.append({"kind": "sweep", "mod": "8PSK", "rate": rate, "offset": offset,
                              "transform": ["S%d" % s], "symmetry": s})
    for rate, s, step in PSK8_STEPS:
        offset = int(rng.integers(0, rm.LENGTH[rate]))
        s = min(rm.psk8_group(rate, offset, s))
        cases.append({"kind": "slip", "mod": "8PSK", "rate": rate, "offset": offset,
                      "transform": ["S%d" % s, "step%d" % step], "symmetry": s, "step": step})
    # a 180 degree step inside a group of four changes no syndrome
    for offset in (0, 5):
        cases.append({"kind": "hidden", "mod": "8PSK", "rate": "7/8", "offset": offset,
                      "transform": ["S1", "step4"], "symmetry": 1, "step": 4})
    for rate, offset, s, flips, step in PSK8_FLIP_STEPS:
        cases.append({"kind": "flipstep", "mod": "8PSK", "rate": rate, "offset": offset,
                      "transform": ["S%d" % s, "step%d" % step], "symmetry": s, "flips": flips, "step": step,
                      "window_log2": WINDOW_LOG2, "threshold": THRESHOLD[rate], "margin": MARGIN})
    for rate, offset, s, flips in PSK8_FLIPS:
        cases.append({"kind": "flip", "mod": "8PSK", "rate": rate, "offset": offset,
                      "transform": ["S%d" % s], "symmetry": s, "flips": flips})
    return cases


def paced_case(rng, c, generation, mod, window_log2, soft_width):
    """One sweep-like case of the paced plan with its symbols."""
    rate = rm.RATES[int(rng.integers(0, len(rm.RATES)))]
    length = rm.LENGTH[rate]
    offsets = [2 * j for j in range(rm.QPSK_PHASES[rate])] if mod == "QPSK" else list(range(length))
    offset = offsets[int(rng.integers(0, len(offsets)))]
    case = {"kind": "paced", "mod": mod, "rate": rate, "offset": offset, "carrier": c, "generation": generation,
            "window_log2": window_log2, "threshold": THRESHOLD[rate], "margin": MARGIN,
            "timeout": NO_TIMEOUT, "lock_timeout": CARRIER_LOCK_TIMEOUT, "lock_changes": [[0, 1]]}
    if mod == "8PSK":
        symmetry = int(rng.integers(0, 16))
        case.update({"transform": ["S%d" % symmetry], "symmetry": symmetry, "map": symmetry, "truth": symmetry})
        case["symbols"] = psk8_symbols(rng, rate, offset, CASE_BITS, [symmetry], None, soft_width)
    else:
        names = ["I", "R2"] if mod == "BPSK" else ["I", "R", "R2", "R3", "S", "RS", "R2S", "R3S"]
        name = names[int(rng.integers(0, len(names)))]
        case.update({"transform": [name], "map": rm.expected_map(name, mod == "BPSK")})
        case["symbols"] = symbols(rng, mod, rate, offset, CASE_BITS, [compose([name])], None, soft_width)
    case["phase"] = offset % length
    return case


def paced_queue(timeline):
    """Clock-by-clock model of the symbol FIFO and register of the flow
    control chapter: a symbol holds the register one clock per code bit, a
    stale one a single clock, and the next one enters in the clock after the
    last bit leaves. Returns the peak FIFO level."""
    restarts = defaultdict(list)
    for t, (kind, c, _) in enumerate(timeline):
        if kind == "restart":
            restarts[c].append(t)
    fifo = deque()
    remaining = 0
    register = None
    peak = 0
    for t, (kind, c, index) in enumerate(timeline + [("idle", 0, 0)] * (4 * SYMBOL_FIFO_DEPTH)):
        if register is not None:
            # a restart turns the held symbol stale, and it leaves in that clock
            carrier, pushed = register
            if any(pushed <= r <= t for r in restarts[carrier]):
                remaining = min(remaining, 1)
        leave = remaining <= 1
        if remaining > 0:
            remaining -= 1
        if remaining == 0:
            register = None
        if leave and fifo:
            carrier, pushed, k = fifo.popleft()
            stale = any(pushed <= r <= t + 1 for r in restarts[carrier])
            remaining = 1 if stale else k
            register = (carrier, pushed)
        if kind == "symbol":
            fifo.append((c, t, index))
        peak = max(peak, len(fifo))
    return peak


def write_paced(args, rng):
    """Symbols offered at fixed clocks with resolver_viterbi always ready: BPSK
    in every clock, QPSK in every second, 8PSK in every third, 8PSK beside
    three BPSK symbols, and 8PSK groups of two symbols a carrier at 0.24
    symbols a clock. The groups end with one carrier's last twelve symbols
    back to back and its restart."""
    phases = [("BPSK", 0), ("QPSK", 1), ("8PSK", 2), ("mixed", 0), ("groups", 0)]
    cases = []
    timeline = []
    lines = []

    def emit(kind, c, line, index=0):
        lines.append(line)
        timeline.append((kind, c, index))

    def gap(n):
        if n:
            lines.append("6 0 %d 0 0 0 0 0 0" % n)
            timeline.extend([("idle", 0, 0)] * n)

    def symbol(case, k):
        values = list(case["symbols"][k]) + [0] * (6 - len(case["symbols"][k]))
        bits = 1 if case["mod"] == "BPSK" else 3 if case["mod"] == "8PSK" else 2
        emit("symbol", case["carrier"], "1 %d %d %d 0 %d %d %d %d" % (case["carrier"], values[0], values[1],
                                                                     *values[2:]), bits)

    for generation, (name, spacing) in enumerate(phases):
        mods = []
        for c in range(args.carriers):
            if name == "mixed":
                mods.append("8PSK" if c % 2 == 0 or args.carriers == 1 else "BPSK")
            elif name == "groups":
                mods.append("8PSK")
            else:
                mods.append(name)
        phase_cases = [paced_case(rng, c, generation, mods[c], args.window_log2, args.soft_width)
                       for c in range(args.carriers)]
        for case in phase_cases:
            c = case["carrier"]
            emit("restart", c, "2 %d %d %d %d %d %d %d %d" % (c, rm.MOD_CODES[case["mod"]], rm.RATES.index(case["rate"]),
                                                            case["window_log2"], case["threshold"], case["margin"],
                                                            case["timeout"], case["lock_timeout"]))
        cursor = [0] * args.carriers
        left = lambda c: len(phase_cases[c]["symbols"]) - cursor[c]

        def take(c, n):
            for _ in range(min(n, left(c))):
                symbol(phase_cases[c], cursor[c])
                cursor[c] += 1

        if name in ("BPSK", "QPSK", "8PSK"):
            while any(left(c) for c in range(args.carriers)):
                live = [c for c in range(args.carriers) if left(c)]
                take(live[int(rng.integers(0, len(live)))], 1)
                gap(spacing)
        elif name == "mixed":
            psk8 = [c for c in range(args.carriers) if mods[c] == "8PSK"]
            bpsk = [c for c in range(args.carriers) if mods[c] == "BPSK"]
            while any(left(c) for c in range(args.carriers)):
                live8 = [c for c in psk8 if left(c)]
                if live8:
                    take(live8[int(rng.integers(0, len(live8)))], 1)
                for _ in range(3):
                    live1 = [c for c in bpsk if left(c)]
                    if live1:
                        take(live1[int(rng.integers(0, len(live1)))], 1)
                # two more clocks of the register per 8PSK symbol
                gap(2 if live8 else 0)
        else:
            final = 12
            period = int(np.ceil(2 * args.carriers / 0.24))
            while any(left(c) for c in range(args.carriers)):
                start = len(timeline)
                order = list(rng.permutation(args.carriers))
                for c in order:
                    if c == 0 and left(0) <= final + 2:
                        continue
                    take(int(c), 2)
                if not any(left(c) for c in range(1, args.carriers)):
                    take(0, left(0))
                    emit("restart", 0, "2 0 %d %d %d %d %d %d %d" % (
                        rm.MOD_CODES["8PSK"], rm.RATES.index(phase_cases[0]["rate"]), phase_cases[0]["window_log2"],
                        phase_cases[0]["threshold"], phase_cases[0]["margin"], phase_cases[0]["timeout"],
                        phase_cases[0]["lock_timeout"]))
                    break
                gap(max(period - (len(timeline) - start), 0))
        cases += phase_cases

    peak = paced_queue(timeline)
    with open(args.stimulus, "w") as f:
        f.write("\n".join(lines) + "\n")
    with open(args.plan, "w") as f:
        json.dump(cases, f)
    symbols_offered = sum(1 for kind, _, _ in timeline if kind == "symbol")
    with open(args.queue, "w") as f:
        json.dump({"peak": peak, "clocks": len(timeline), "symbols": symbols_offered,
                   "fifo_depth": SYMBOL_FIFO_DEPTH}, f)
    print("generated %d paced cases on %d carriers, %d symbols in %d clocks, model FIFO peak %d"
          % (len(cases), args.carriers, symbols_offered, len(timeline), peak))


def turn_plan(case, window_bits):
    """Carrier lock, flagged symbols, and the slips and marks that the resolver
    chapter gives for them. A turn counts at its symbol's first code bit when
    it comes in resolver lock, and marks the next code bit sent. Code bits sent
    outside resolver lock are all marked."""
    length = rm.LENGTH[case["rate"]]
    per_window = window_bits // 2
    decision = [(k + 1) * window_bits + length - 1 for k in range(TURN_WINDOWS)]
    if case["kind"] == "turnstep":
        # steady from the start, resolver lock at the decision on window 0,
        # the step at window 4 and its switch at the decision on window 4
        lock_changes = [[0, 1]]
        turns = [decision[4] // 2]
        outside = [(0, decision[0])]
    else:
        # carrier lock from window 1, lost during window 5
        lock_changes = [[0, 0], [per_window, 1], [5 * per_window, 0], [6 * per_window, 1]]
        turns = [per_window // 2, per_window + per_window // 2, 2 * per_window + per_window // 2 + 1,
                 decision[3] // 2, 5 * per_window + 10, 6 * per_window + 3, 7 * per_window + per_window // 3,
                 9 * per_window - 1]
        # resolver lock at the steady decisions on windows 1 and 6
        outside = [(0, decision[1]), (5 * window_bits, decision[6])]
    inside = [2 * t for t in turns if not any(a <= 2 * t <= b for a, b in outside)]
    marked = set(n for a, b in outside for n in range(a, b + 1)) | set(n + 1 for n in inside)
    case["lock_changes"] = lock_changes
    case["turns"] = turns
    case["turn_slip_bits"] = inside
    case["marked_bits"] = sorted(marked)


def write(args, rng, rate_rng, cases):
    """Symbols of every case, one carrier after another, interleaved at random."""

    # the quarter-turn cases draw from their own generator, so the other cases
    # keep their stimulus
    turn_rng = np.random.default_rng(args.seed + 2000)

    # carriers run their cases one after the other, restarted between cases
    per_carrier = [[] for _ in range(args.carriers)]
    for k, case in enumerate(cases):
        per_carrier[k % args.carriers].append(case)

    streams = []
    for c in range(args.carriers):
        lines = []
        for g, case in enumerate(per_carrier[c]):
            mod, rate = case["mod"], case["rate"]
            bpsk = mod == "BPSK"
            case["carrier"] = c
            case["generation"] = g
            timeout = TIMEOUT_SYMBOLS if case["kind"] in ("timeout", "timeout_open") else NO_TIMEOUT
            lock_timer = 0 if case["kind"] == "timeout_open" else CARRIER_LOCK_TIMEOUT
            short = rate == "1/2" and case["kind"] == "sweep" and mod != "8PSK"
            window = SHORT_WINDOW_LOG2 if short else args.window_log2
            threshold, margin = THRESHOLD[rate], MARGIN
            if case["kind"] in ("operating", "pullin", "dropout", "step", "flipstep", "loss"):
                window, threshold, margin = case["window_log2"], case["threshold"], case["margin"]
                timeout = RATE_TIMEOUT
            if case["kind"] == "pullin":
                # two windows of symbols: would expire twice while carrier recovery is out of lock
                timeout = 2 * ((1 << window) // 2)
            case["window_log2"] = window
            case["threshold"], case["margin"] = threshold, margin
            case["timeout"], case["lock_timeout"] = timeout, lock_timer
            lines.append("2 %d %d %d %d %d %d %d %d" % (c, rm.MOD_CODES[mod], rm.RATES.index(rate),
                                                         window, threshold, margin, timeout, lock_timer))
            bits_per_symbol = 1 if bpsk else 3 if mod == "8PSK" else 2
            g0 = None if mod == "8PSK" else compose(case["transform"])
            flip_symbols = []
            if mod == "8PSK":
                s0 = case["symmetry"]
                window_symbols = (1 << window) // 3
                if case["kind"] in ("slip", "hidden"):
                    s1 = (s0 & 8) | ((s0 + case["step"]) & 7)
                    switch = 3 * window_symbols + window_symbols // 3
                    syms = psk8_symbols(rng, rate, case["offset"], PSK8_STEP_WINDOWS << window, [s0, s1], switch,
                                        args.soft_width)
                    case["switch_symbol"] = switch
                    case["map_before"] = s0
                    case["truth"] = s1
                    if case["kind"] == "slip":
                        phase = case["offset"] % rm.LENGTH[rate]
                        case["map"] = rm.psk8_switch(rate, (min(rm.psk8_group(rate, phase, s1)), phase), s0)
                    else:
                        case["map"] = s0
                elif case["kind"] in ("flip", "flipstep"):
                    # the first lock takes the lowest member, and each flip moves one on
                    phase = case["offset"] % rm.LENGTH[rate]
                    if case["kind"] == "flipstep":
                        s1 = (s0 & 8) | ((s0 + case["step"]) & 7)
                        switch = (3 + case["flips"]) * window_symbols + window_symbols // 3
                        n_bits = (PSK8_FLIP_WINDOWS + 2) << window
                        syms = psk8_symbols(rng, rate, case["offset"], n_bits, [s0, s1], switch, args.soft_width)
                        case["switch_symbol"] = switch
                    else:
                        syms = psk8_symbols(rng, rate, case["offset"], PSK8_FLIP_WINDOWS << window, [s0], None,
                                            args.soft_width)
                    held = min(rm.psk8_group(rate, phase, s0))
                    applied = 0
                    for k in range(case["flips"]):
                        flip_symbols.append((2 + k) * window_symbols + window_symbols // 2)
                        if rm.PSK8_TIES[rate][phase]:
                            held = rm.psk8_flip(rate, phase, held)
                            applied += 1
                    case["map_before"] = min(rm.psk8_group(rate, phase, s0))
                    case["map"] = held
                    case["applied_flips"] = applied
                    case["truth"] = s0
                    if case["kind"] == "flipstep":
                        # the switch keeps the conjugation of the member that the flips reached
                        case["map"] = rm.psk8_switch(rate, (min(rm.psk8_group(rate, phase, s1)), phase), held)
                        case["truth"] = s1
                else:
                    syms = psk8_symbols(rng, rate, case["offset"], PSK8_CASE_WINDOWS << window, [s0], None,
                                        args.soft_width, case.get("sigma", PSK8_SIGMA))
                    case["map"] = s0
                    case["truth"] = s0
            elif case["kind"] == "slip":
                n_bits = 2 * CASE_BITS
                switch = (n_bits // 2 + 200) // bits_per_symbol
                g1 = compose(case["transform"] + [case["turn"]])
                syms = symbols(rng, mod, rate, case["offset"], n_bits, [g0, g1], switch, args.soft_width)
                case["switch_symbol"] = switch
                case["map_before"] = rm.expected_map(case["transform"][0], bpsk)
                # the map after the slip undoes both transforms
                probe = (3, -6)
                out = g1(*probe)
                after = [m for m, f in enumerate(rm.MAPS)
                         if f(*out) in (probe, (rm.invert(probe[0]), rm.invert(probe[1])))]
                case["map"] = after[0]
            elif case["kind"] == "invert":
                n_bits = 2 * CASE_BITS
                switch = n_bits // 2 + 200
                g1 = compose(case["transform"] + [case["turn"]])
                syms = symbols(rng, mod, rate, case["offset"], n_bits, [g0, g1], switch, args.soft_width)
                case["switch_symbol"] = switch
                case["map"] = rm.expected_map(case["transform"][0], bpsk)
            elif case["kind"] in ("step", "flipstep"):
                symbols_per_window = (1 << window) // bits_per_symbol
                n_bits = STEP_CASE_WINDOWS << window
                if case["kind"] == "step":
                    switch = STEP_WINDOW * symbols_per_window + case["step_symbol"]
                else:
                    # flip at window 2, step at window 4, and a tail long enough to check
                    switch = 4 * symbols_per_window + symbols_per_window // 3
                    n_bits = 14 << window
                g1 = compose(case["transform"] + [case["turn"]])
                syms = symbols(rng, mod, rate, case["offset"], n_bits, [g0, g1], switch, args.soft_width)
                case["switch_symbol"] = switch
                case["map_before"] = rm.expected_map(case["transform"][0], bpsk)
                probe = (3, -6)
                out = g1(*probe)
                case["map"] = [m for m, f in enumerate(rm.MAPS)
                               if f(*out) in (probe, (rm.invert(probe[0]), rm.invert(probe[1])))][0]
            elif case["kind"] in ("turn", "turnstep"):
                n_bits = TURN_WINDOWS << window
                turn_plan(case, 1 << window)
                if case["kind"] == "turnstep":
                    # 90 degree step at the first symbol of window 4
                    switch = 4 * ((1 << window) // 2)
                    g1 = compose(case["transform"] + [case["turn"]])
                else:
                    # inverted after the turn of window 7, as a turn can leave it
                    switch = case["turns"][6] + 1
                    g1 = compose(case["transform"] + ["R2"])
                syms = symbols(turn_rng, mod, rate, case["offset"], n_bits, [g0, g1], switch, args.soft_width)
                case["switch_symbol"] = switch
                case["map_before"] = rm.expected_map(case["transform"][0], bpsk)
                probe = (3, -6)
                out = g1(*probe)
                case["map"] = [m for m, f in enumerate(rm.MAPS)
                               if f(*out) in (probe, (rm.invert(probe[0]), rm.invert(probe[1])))][0]
            elif case["kind"] == "loss":
                # code for four windows, then random bits for four
                n_bits = LOSS_CODE_WINDOWS << window
                syms = symbols(rate_rng, mod, rate, case["offset"], n_bits, [g0], None, args.soft_width)
                values = rm.vm.quantize(1.0 - 2.0 * rate_rng.integers(0, 2, n_bits) +
                                        SIGMA * rate_rng.standard_normal(n_bits),
                                        2.0 / (1 << (args.soft_width - 1)), args.soft_width)
                syms += [(int(values[2 * k]), int(values[2 * k + 1])) for k in range(n_bits // 2)]
                case["map"] = rm.expected_map(case["transform"][0], bpsk)
            elif case["kind"] == "operating":
                n_bits = OPERATING_WINDOWS << window
                syms = symbols(rate_rng, mod, rate, case["offset"], n_bits, [g0], None, args.soft_width,
                               case["sigma"])
                case["map"] = rm.expected_map(case["transform"][0], bpsk)
            elif case["kind"] == "pullin":
                # four turned segments of one window each while unlocked, then the last
                segment = (1 << window) // 2
                turns = [compose([case["transform"][0]] + ["R"] * k) for k in (1, 2, 3, 1)]
                n_bits = 10 << window
                syms = symbols(rate_rng, mod, rate, case["offset"], n_bits, turns + [g0], None, args.soft_width,
                               segment=segment)
                case["unlocked_symbols"] = 4 * segment
                case["map"] = rm.expected_map(case["transform"][0], bpsk)
            elif case["kind"] == "dropout":
                segment = (1 << window) // 2
                g1 = compose(case["transform"] + [case["turn"]])
                syms = symbols(rate_rng, mod, rate, case["offset"], 12 << window, [g0] * 5 + [g1], None,
                               args.soft_width, segment=segment)
                case["unlocked_symbols"] = 5 * segment
                case["relock_symbols"] = 7 * segment
                case["map_before"] = rm.expected_map(case["transform"][0], bpsk)
                probe = (3, -6)
                out = g1(*probe)
                case["map"] = [m for m, f in enumerate(rm.MAPS)
                               if f(*out) in (probe, (rm.invert(probe[0]), rm.invert(probe[1])))][0]
            elif case["kind"] in ("timeout", "timeout_open"):
                n_bits = 4000
                values = rm.vm.quantize(1.0 - 2.0 * rng.integers(0, 2, n_bits) +
                                        SIGMA * rng.standard_normal(n_bits),
                                        2.0 / (1 << (args.soft_width - 1)), args.soft_width)
                syms = [(int(values[2 * k]), int(values[2 * k + 1])) for k in range(n_bits // 2)]
                case["map"] = None
            else:
                n_bits = CASE_BITS if case["kind"] == "sweep" else 2 * CASE_BITS
                syms = symbols(rng, mod, rate, case["offset"], n_bits, [g0], None, args.soft_width)
                case["map"] = rm.expected_map(case["transform"][0], bpsk)
            case["phase"] = case["offset"] % rm.LENGTH[rate]
            case["symbols"] = syms
            # carrier lock carried by each symbol, from symbol k on
            if case["kind"] not in ("turn", "turnstep"):
                case["lock_changes"] = [[0, 0 if case["kind"] in ("pullin", "timeout_open") else 1]]
            if case["kind"] == "pullin":
                case["lock_changes"].append([case["unlocked_symbols"], 1])
            if case["kind"] == "dropout":
                case["lock_changes"] += [[case["unlocked_symbols"], 0], [case["relock_symbols"], 1]]
            changes = dict((k, v) for k, v in case["lock_changes"])
            turns = set(case.get("turns", []))
            flip_symbol = {"flip": len(syms) // 2, "flipstep": 2 * ((1 << window) // bits_per_symbol)}
            if mod == "8PSK":
                flips = set(flip_symbols)
            else:
                flips = {flip_symbol[case["kind"]]} if case["kind"] in flip_symbol else set()
            for k, sym in enumerate(syms):
                values = list(sym) + [0] * (6 - len(sym))
                if k in flips:
                    lines.append("3 %d 0 0 0 0 0 0 0" % c)
                if k in changes:
                    lines.append("4 %d %d 0 0 0 0 0 0" % (c, changes[k]))
                lines.append("1 %d %d %d %d %d %d %d %d" % (c, values[0], values[1], int(k in turns), *values[2:]))
        streams.append(lines)

    # interleave the carriers at random
    with open(args.stimulus, "w") as f:
        cursor = [0] * args.carriers
        live = [c for c in range(args.carriers) if streams[c]]
        while live:
            c = live[rng.integers(0, len(live))]
            f.write(streams[c][cursor[c]] + "\n")
            cursor[c] += 1
            if cursor[c] == len(streams[c]):
                live.remove(c)
    with open(args.plan, "w") as f:
        json.dump(cases, f)
    print("generated %d cases on %d carriers" % (len(cases), args.carriers))


if __name__ == "__main__":
    main()
