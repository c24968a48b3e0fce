# ============================================================================
# check_equations.py : Resolver check equations against the encoder
# ============================================================================

import argparse
import sys

import numpy as np

import resolver_model as rm

CHECK_END = 1
MIN_WRONG_FRACTION = 0.3


def syndromes(hard, mask, length, phase):
    """Syndrome bits of one hypothesis over a serial hard-bit stream."""
    taps = [i for i in range(50) if (mask >> i) & 1]
    out = []
    for n in range(49, len(hard)):
        if (n + phase) % length == CHECK_END:
            out.append(sum(hard[n - t] for t in taps) & 1)
    return np.array(out)


def mapped_hard(values, m, bpsk):
    """Hard bits of the serial stream under map m, symbols from consecutive pairs."""
    out = []
    if bpsk:
        for v in values:
            out.append(int(v < 0))
        return out
    for k in range(len(values) // 2):
        a, b = rm.MAPS[m](values[2 * k], values[2 * k + 1])
        out.extend([int(a < 0), int(b < 0)])
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--package", required=True)
    args = parser.parse_args()
    masks = rm.read_checks(args.package)
    rng = np.random.default_rng(3)
    failures = 0
    for rate in rm.RATES:
        length = rm.LENGTH[rate]
        values, _, _ = rm.code_stream(rng, rate, 6000, 0.0, 0.25, 4)
        for offset in range(length):
            # QPSK symbols taken from bit 'offset' onwards, identity channel
            stream = values[offset:offset + 4800]
            weights = {}
            for m in range(4):
                hard = mapped_hard(stream, m, False)
                for phase in range(length):
                    s = syndromes(hard, masks[rate], length, phase)
                    weights[(m, phase)] = s.mean()
            right = (0, offset % length)
            if weights[right] != 0.0:
                print("rate %s offset %d: right hypothesis weight %.3f" % (rate, offset, weights[right]))
                failures += 1
            pair = (3, offset % length)
            for hyp, w in weights.items():
                if hyp == right:
                    continue
                tie_expected = (rate == "5/6" and hyp == pair)
                if tie_expected and w != 0.0:
                    print("rate 5/6 offset %d: map 3 does not tie with map 0" % offset)
                    failures += 1
                if not tie_expected and w < MIN_WRONG_FRACTION:
                    print("rate %s offset %d: hypothesis %s weight %.3f too low" % (rate, offset, hyp, w))
                    failures += 1
        # the 5/6 pair comes from a codeword on every other bit
        if rate == "5/6":
            pattern = rm.vm.puncture(rm.vm.encode(np.array([1, 1, 0, 1, 0] * 4)), "5/6")[0]
            if list(pattern[6:12]) != [0, 1, 0, 1, 0, 1]:
                print("5/6 pattern %s" % list(pattern[6:12]))
                failures += 1
        lowest = min(w for h, w in weights.items()
                     if h != right and not (rate == "5/6" and h == pair))
        print("rate %s: lowest weight of a wrong hypothesis %.3f" % (rate, lowest))
    if failures:
        print("TEST FAILED %d check-equation faults" % failures)
        sys.exit(1)
    print("TEST PASSED check equations match the encoder at every rate and phase")


if __name__ == "__main__":
    main()
