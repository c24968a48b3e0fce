# ============================================================================
# gen_decode.py : Viterbi functional test stimulus and expected bits
# ============================================================================

import argparse
import sys

import numpy as np

import viterbi_model as vm


def carrier_items(rng, rate, n_steps, ebn0_db, soft_width, changes, jump):
    """Code bits of one carrier: (value, position, change), the input bits."""
    order = vm.ORDERS[rate]
    period_steps = max(k for _, k in order) + 1
    n_steps -= n_steps % period_steps
    bits = rng.integers(0, 2, n_steps)
    code, positions = vm.puncture(vm.encode(bits), rate)
    code_rate = period_steps / len(order)
    sigma = np.sqrt(1.0 / (2.0 * code_rate * 10 ** (ebn0_db / 10.0)))
    received = 1.0 - 2.0 * code + sigma * rng.standard_normal(len(code))
    step = 2.0 / (1 << (soft_width - 1))
    values = vm.quantize(received, step, soft_width)
    change = np.zeros(len(code), dtype=np.int64)
    for _ in range(changes):
        change[rng.integers(0, len(code))] = 1
    items = [(int(values[i]), int(positions[i]), int(change[i])) for i in range(len(code))]
    if jump:
        # A resolver phase change: three code bits lost in mid-stream just after
        # a marked X1, which the decoder discards while keeping its mark
        cut = len(items) // 2 + 1
        while items[cut - 1][1] != 0:
            cut += 1
        value, position, _ = items[cut - 1]
        items[cut - 1] = (value, position, 1)
        items = items[:cut] + items[cut + 3:]
    return items, bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--carriers", type=int, default=16)
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--steps", type=int, default=2400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", default=None, help="one rate for every carrier, clean channel")
    parser.add_argument("--lead-steps", type=int, default=0,
                        help="steps of carrier 0, which then takes every other code bit")
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    rates = list(vm.ORDERS)
    active = min(args.carriers, 8) if args.rate is None else args.carriers
    restart_carrier = 2 % active if args.rate is None else -1

    # per carrier: list of generations, each a list of items
    plan = []
    expected = []
    for c in range(active):
        rate = rates[c % len(rates)] if args.rate is None else args.rate
        noisy = c >= 5 and args.rate is None
        ebn0 = 3.0 if noisy else 12.0
        generations = []
        outputs = []
        n_gen = 2 if c == restart_carrier else 1
        for g in range(n_gen):
            steps = args.steps // 2 if (c == restart_carrier and g == 0) else args.steps
            if c == 0 and args.lead_steps:
                steps = args.lead_steps
            items, bits = carrier_items(rng, rate, steps, ebn0, args.soft_width,
                                        changes=3 if c in (1, 6) else 0, jump=(c == 7 and args.rate is None))
            decoded = vm.decode_bitexact(vm.assemble_steps(items, rate), args.soft_width)
            if not noisy and (c != 7 or args.rate is not None):
                got = np.array([b for b, _ in decoded], dtype=np.int64)
                if len(got) != vm.released_count(len(bits)) or np.any(got != bits[:len(got)]):
                    print("TEST FAILED model does not decode carrier %d without errors" % c)
                    sys.exit(1)
            generations.append(items)
            outputs.append(decoded)
        plan.append((rate, generations))
        expected.append(outputs)

    with open(args.expected, "w") as f:
        for c in range(active):
            for g, decoded in enumerate(expected[c]):
                for b, t in decoded:
                    f.write("%d %d %d %d\n" % (c, g, b, t))

    # interleave carriers at random; the restart lands when generation 0 is used up
    cursor = [[0, 0] for _ in range(active)]
    with open(args.stimulus, "w") as f:
        for c in range(active):
            f.write("0 %d %d 0 0\n" % (c, vm.RATE_CODES[plan[c][0]]))
        live = list(range(active))
        turn = 0
        while live:
            if args.lead_steps:
                # carrier 0 on even turns, the others in turn on odd ones
                others = [k for k in live if k != 0]
                if 0 in live and (turn % 2 == 0 or not others):
                    c = 0
                else:
                    c = others[(turn // 2) % len(others)]
                turn += 1
            else:
                c = live[rng.integers(0, len(live))]
            g, i = cursor[c]
            generations = plan[c][1]
            if i == len(generations[g]):
                if g + 1 < len(generations):
                    f.write("2 %d 0 0 0\n" % c)
                    cursor[c] = [g + 1, 0]
                else:
                    live.remove(c)
                continue
            value, position, change = generations[g][i]
            f.write("1 %d %d %d %d\n" % (c, position, value, change))
            cursor[c][1] = i + 1
    total = sum(len(o) for out in expected for o in out)
    print("generated %d carriers, %d expected bits" % (active, total))


if __name__ == "__main__":
    main()
