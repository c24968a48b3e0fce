# ============================================================================
# gen_noisy.py : Viterbi low Eb/N0 stimulus and bit-exact expected bits
# ============================================================================

import argparse
import sys

import numpy as np

import gen_decode
import viterbi_model as vm

# rate, Eb/N0 in dB, steps
POINTS = [
    ("1/2", 0.0, 12000),
    ("1/2", 0.5, 12000),
    ("2/3", 0.5, 6000),
    ("3/4", 1.5, 6000),
    ("5/6", 2.5, 6000),
    ("7/8", 3.0, 6000),
]


def lowest_state(metric, width):
    """Lowest path metric, ties to the lower state, compared modulo 2^width."""
    half = 1 << (width - 1)
    relative = (metric - metric[0] + half) % (1 << width) - half
    return int(np.argmin(relative))


def worst_state(metric, width):
    half = 1 << (width - 1)
    relative = (metric - metric[0] + half) % (1 << width) - half
    return int(np.argmax(relative))


def checked_best(metric, width):
    state = vm._best_state(metric, width)
    if state != lowest_state(metric, width):
        print("TEST FAILED model best state %d, lowest metric at state %d"
              % (state, lowest_state(metric, width)))
        sys.exit(1)
    return state


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--seed", type=int, default=17)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Expected bits, and how many of them a traceback from the worst state changes
    streams = []
    with open(args.expected, "w") as f:
        for c, (rate, ebn0, steps) in enumerate(POINTS):
            items, bits = gen_decode.carrier_items(rng, rate, steps, ebn0, args.soft_width,
                                                   changes=0, jump=False)
            trellis = vm.assemble_steps(items, rate)
            decoded = vm.decode_bitexact(trellis, args.soft_width, start=checked_best)
            other = vm.decode_bitexact(trellis, args.soft_width, start=worst_state)
            got = np.array([b for b, _ in decoded], dtype=np.int64)
            moved = sum(int(a[0] != b[0]) for a, b in zip(decoded, other))
            errors = int(np.sum(got != bits[:len(got)]))
            print("carrier %d rate %s Eb/N0 %.1f dB: %d bits, %d channel errors left, "
                  "%d bits change with the start state" % (c, rate, ebn0, len(got), errors, moved))
            if moved == 0:
                print("TEST FAILED carrier %d decodes the same from any start state" % c)
                sys.exit(1)
            for b, t in decoded:
                f.write("%d 0 %d %d\n" % (c, b, t))
            streams.append((rate, items))

    # Carriers interleaved at random
    with open(args.stimulus, "w") as f:
        for c, (rate, _) in enumerate(streams):
            f.write("0 %d %d 0 0\n" % (c, vm.RATE_CODES[rate]))
        cursor = [0] * len(streams)
        live = list(range(len(streams)))
        while live:
            c = live[rng.integers(0, len(live))]
            if cursor[c] == len(streams[c][1]):
                live.remove(c)
                continue
            value, position, change = streams[c][1][cursor[c]]
            f.write("1 %d %d %d %d\n" % (c, position, value, change))
            cursor[c] += 1


if __name__ == "__main__":
    main()
