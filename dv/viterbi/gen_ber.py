# ============================================================================
# gen_ber.py : Rate-1/2 BER stimulus and floating-point reference
# ============================================================================

import argparse
import json
import pathlib
import sys

import numpy as np

import viterbi_model as vm

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "carrier"))
import carrier_model as cm  # noqa: E402

MEASURED_BITS = 200000

# Carrier recovery register values of the top-level settings
AGC_REFERENCE = 0x4000
MER_WINDOW_LOG2 = 12


def carrier_soft(received, soft_width, lead_in):
    """Soft values as carrier recovery forms them for a locked QPSK carrier.
    The AGC holds the mean of (|d_I| + |d_Q|) / 2 at the reference, the noise
    estimate of each window sets the step for the next one, and the first
    window takes its step from a lead-in window of the same noise."""
    gain = AGC_REFERENCE / np.mean(np.abs(np.concatenate([lead_in, received])))
    top = (1 << 15) - 1

    def decision(values):
        return np.clip(np.round(values * gain), -top - 1, top).astype(np.int64)

    def noise(points):
        ideal = np.where(points >= 0, AGC_REFERENCE, -AGC_REFERENCE)
        total = int(np.sum(np.abs(points - ideal)))
        return min(0xFFFF, total >> (MER_WINDOW_LOG2 + 1))

    window = 1 << MER_WINDOW_LOG2
    points = decision(received)
    scale = cm.reciprocal(noise(decision(lead_in)))
    steps = []
    values = np.zeros(points.shape, dtype=np.int64)
    for start in range(0, len(points), window):
        block = points[start:start + window]
        values[start:start + len(block)] = [[cm.soft(d, scale, soft_width) for d in pair]
                                            for pair in block.tolist()]
        steps.append(max(noise(block) >> 1, 1) / gain)
        if len(block) == window:
            scale = cm.reciprocal(noise(block))
    return values, float(np.mean(steps))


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
    reference = {"points": points, "bits": measured, "steps": [], "float_errors": []}
    streams = []
    with open(args.expected, "w") as expected:
        for c, ebn0 in enumerate(points):
            bits = rng.integers(0, 2, n_steps)
            pairs = vm.encode(bits)
            sigma = np.sqrt(1.0 / (2.0 * 0.5 * 10 ** (ebn0 / 10.0)))
            received = 1.0 - 2.0 * pairs + sigma * rng.standard_normal(pairs.shape)
            lead_in = sigma * rng.standard_normal((1 << MER_WINDOW_LOG2, 2))
            lead_in += 1.0 - 2.0 * rng.integers(0, 2, lead_in.shape)
            decoded = vm.decode_float(received[:, 0], received[:, 1])
            errors = int(np.sum(decoded[:measured] != bits[:measured]))
            reference["float_errors"].append(errors)
            values, step = carrier_soft(received, args.soft_width, lead_in)
            reference["steps"].append(step)
            streams.append(values)
            for b in bits[:measured]:
                expected.write("%d 0 %d 0\n" % (c, b))
            print("Eb/N0 %.2f dB: float decoder %d errors in %d bits, mean step %.3f of the "
                  "amplitude" % (ebn0, errors, measured, step))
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
