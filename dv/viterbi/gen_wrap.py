# ============================================================================
# gen_wrap.py : restarts inside one block, stimulus and expected bits
# ============================================================================

import argparse

import numpy as np

import viterbi_model as vm
from gen_decode import carrier_items


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--restarts", type=int, default=4)
    parser.add_argument("--issue-restart", action="store_true",
                        help="one restart in the issue clock of a block instead")
    parser.add_argument("--first-steps", type=int, default=384)
    parser.add_argument("--steps", type=int, default=2400)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Carrier 0 is restarted, carrier 1 runs throughout. The first run of
    # carrier 0 fills whole blocks, so its last block leaves the buffer empty.
    rate = "3/4"
    other_rate = "1/2"
    ebn0 = 4.0
    first, _ = carrier_items(rng, rate, args.first_steps, ebn0, args.soft_width, 0, False)
    fresh, _ = carrier_items(rng, rate, args.steps, ebn0, args.soft_width, 2, False)
    other, _ = carrier_items(rng, other_rate, 2 * args.steps, ebn0, args.soft_width, 0, False)
    assert len(vm.assemble_steps(first, rate)) % vm.BLOCK_STEPS == 0

    # Every run decodes from zero metrics, so the run after the restarts is
    # expected to decode exactly as a fresh start
    restarts = 1 if args.issue_restart else args.restarts
    with open(args.expected, "w") as f:
        for c, g, items, r in ((0, 0, first, rate), (0, restarts, fresh, rate), (1, 0, other, other_rate)):
            for b, t in vm.decode_bitexact(vm.assemble_steps(items, r), args.soft_width):
                f.write("%d %d %d %d\n" % (c, g, b, t))

    # Carrier 1 is interleaved at random with both runs of carrier 0
    half = len(other) // 2
    with open(args.stimulus, "w") as f:
        f.write("0 0 %d 0 0\n" % vm.RATE_CODES[rate])
        f.write("0 1 %d 0 0\n" % vm.RATE_CODES[other_rate])
        for own, shared in ((first, other[:half]), (fresh, other[half:])):
            order = np.zeros(len(own) + len(shared), dtype=np.int64)
            order[rng.choice(len(order), len(shared), replace=False)] = 1
            own_index = 0
            shared_index = 0
            for pick in order:
                if pick:
                    value, position, change = shared[shared_index]
                    shared_index += 1
                    f.write("1 1 %d %d %d\n" % (position, value, change))
                else:
                    value, position, change = own[own_index]
                    own_index += 1
                    f.write("1 0 %d %d %d\n" % (position, value, change))
                    # The wait follows the last step at once, so the level
                    # cannot reach the last block before the wait starts
                    if own is first and own_index == len(own) and args.issue_restart:
                        f.write("4 0 0 0 0\n")
            if own is first and not args.issue_restart:
                f.write("3 0 0 0 0\n")
                for _ in range(args.restarts):
                    f.write("2 0 0 0 0\n")
    if args.issue_restart:
        print("generated a restart in the issue clock of a block")
    else:
        print("generated %d restarts inside one block" % args.restarts)


if __name__ == "__main__":
    main()
