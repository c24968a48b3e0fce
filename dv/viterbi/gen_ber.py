# ============================================================================
# gen_ber.py : Rate-1/2 BER stimulus and floating-point reference
# ============================================================================

import argparse
import json

import numpy as np

import viterbi_model as vm

MEASURED_BITS = 200000


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--points", default="3.0,3.5,4.0,4.5")
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--bits", type=int, default=MEASURED_BITS)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    parser.add_argument("--reference", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    points = [float(p) for p in args.points.split(",")]

    # whole blocks past the measured bits so that every measured bit is released
    measured = args.bits
    n_steps = (measured // vm.BLOCK_STEPS + 3) * vm.BLOCK_STEPS
    # 4-bit quantizer with a step of a quarter of the signal amplitude
    step = 2.0 / (1 << (args.soft_width - 1))
    reference = {"points": points, "bits": measured, "step": step, "float_errors": []}
    streams = []
    with open(args.expected, "w") as expected:
        for c, ebn0 in enumerate(points):
            bits = rng.integers(0, 2, n_steps)
            pairs = vm.encode(bits)
            sigma = np.sqrt(1.0 / (2.0 * 0.5 * 10 ** (ebn0 / 10.0)))
            received = 1.0 - 2.0 * pairs + sigma * rng.standard_normal(pairs.shape)
            decoded = vm.decode_float(received[:, 0], received[:, 1])
            errors = int(np.sum(decoded[:measured] != bits[:measured]))
            reference["float_errors"].append(errors)
            values = vm.quantize(received, step, args.soft_width)
            streams.append(values)
            for b in bits[:measured]:
                expected.write("%d 0 %d 0\n" % (c, b))
            print("Eb/N0 %.2f dB: float decoder %d errors in %d bits" % (ebn0, errors, measured))
    with open(args.stimulus, "w") as f:
        for c in range(len(points)):
            f.write("0 %d 0 0 0\n" % c)
        for k in range(n_steps):
            for c in range(len(points)):
                f.write("1 %d 0 %d 0\n1 %d 1 %d 0\n" % (c, streams[c][k, 0], c, streams[c][k, 1]))
    with open(args.reference, "w") as f:
        json.dump(reference, f)


if __name__ == "__main__":
    main()
