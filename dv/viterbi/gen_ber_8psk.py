# ============================================================================
# gen_ber_8psk.py : Rate-2/3 8PSK BER stimulus and floating-point reference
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
RATE = "2/3"
BITS_PER_SYMBOL = 3

# Carrier recovery register values of the top-level settings
AGC_REFERENCE = 0x4000
MER_WINDOW_LOG2 = 12

# Max-log weights
WEIGHT_A = 2.0 * np.sin(np.pi / 8)
WEIGHT_B = np.cos(np.pi / 8) - np.sin(np.pi / 8)

# Point k at angle (2k + 1) pi/8 carries the Gray label k ^ (k >> 1)
ANGLES = (2 * np.arange(8) + 1) * np.pi / 8
LABELS = np.arange(8) ^ (np.arange(8) >> 1)
POINT_OF_LABEL = np.argsort(LABELS)


def max_log(i, q):
    """Soft values (s0, s1, s2) of c0, c1 and c2, positive for a 0."""
    s0 = WEIGHT_A * q + WEIGHT_B * np.sign(q) * np.maximum(0.0, np.abs(q) - np.abs(i))
    s1 = WEIGHT_A * i + WEIGHT_B * np.sign(i) * np.maximum(0.0, np.abs(i) - np.abs(q))
    s2 = WEIGHT_B * (np.abs(i) - np.abs(q))
    return np.stack([s0, s1, s2], axis=1)


def modulate(code):
    """Serial code bits, c0 first, to unit-amplitude 8PSK symbols."""
    triples = code.reshape(-1, BITS_PER_SYMBOL)
    labels = 4 * triples[:, 0] + 2 * triples[:, 1] + triples[:, 2]
    angles = ANGLES[POINT_OF_LABEL[labels]]
    return np.cos(angles), np.sin(angles)


def carrier_soft(i, q, soft_width, lead_in):
    """Soft values as carrier recovery forms them for a locked 8PSK carrier.
    The AGC holds the mean of (|d_I| + |d_Q|) / 2 at the reference, the noise
    is the mean distance of each component from the decided point, and each
    window's noise sets the step max(N / 2, 1) for the next window. The first
    window takes its step from a lead-in window of the same noise."""
    everything = np.concatenate([np.abs(i), np.abs(q), np.abs(lead_in[:, 0]), np.abs(lead_in[:, 1])])
    gain = AGC_REFERENCE / np.mean(everything)
    top = (1 << 15) - 1
    radius = 2.0 * AGC_REFERENCE / (np.cos(np.pi / 8) + np.sin(np.pi / 8))

    def decision(values):
        return np.clip(np.round(values * gain), -top - 1, top).astype(np.int64)

    def noise(d_i, d_q):
        sector = np.floor(np.arctan2(d_q, d_i) / (np.pi / 4)).astype(np.int64) % 8
        ideal_i = np.round(radius * np.cos(ANGLES[sector])).astype(np.int64)
        ideal_q = np.round(radius * np.sin(ANGLES[sector])).astype(np.int64)
        total = int(np.sum(np.abs(d_i - ideal_i)) + np.sum(np.abs(d_q - ideal_q)))
        return min(0xFFFF, total >> (MER_WINDOW_LOG2 + 1))

    window = 1 << MER_WINDOW_LOG2
    d_i = decision(i)
    d_q = decision(q)
    scale = cm.reciprocal(noise(decision(lead_in[:, 0]), decision(lead_in[:, 1])))
    soft = np.floor(max_log(d_i.astype(np.float64), d_q.astype(np.float64))).astype(np.int64)
    values = np.zeros(soft.shape, dtype=np.int64)
    steps = []
    for start in range(0, len(d_i), window):
        stop = min(start + window, len(d_i))
        values[start:stop] = [[cm.soft(v, scale, soft_width) for v in triple]
                              for triple in soft[start:stop].tolist()]
        block_noise = noise(d_i[start:stop], d_q[start:stop])
        steps.append(max(block_noise >> 1, 1) / gain)
        if stop - start == window:
            scale = cm.reciprocal(block_noise)
    return values, float(np.mean(steps))


def self_check():
    """Noiseless max-log signs give back every label."""
    for label in range(8):
        angle = ANGLES[POINT_OF_LABEL[label]]
        signs = max_log(np.array([np.cos(angle)]), np.array([np.sin(angle)]))[0]
        bits = [int(v < 0) for v in signs]
        if 4 * bits[0] + 2 * bits[1] + bits[2] != label:
            print("TEST FAILED max-log values of label %d decide %s" % (label, bits))
            sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--points", default="5.5,6.0,6.5,7.0")
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--bits", type=int, default=MEASURED_BITS)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    parser.add_argument("--reference", required=True)
    args = parser.parse_args()
    self_check()
    rng = np.random.default_rng(args.seed)
    points = [float(p) for p in args.points.split(",")]

    # Whole blocks past the measured bits so that every measured bit is
    # released. Six steps give three symbols of three code bits.
    measured = args.bits
    n_steps = (measured // vm.BLOCK_STEPS + 3) * vm.BLOCK_STEPS
    n_steps -= n_steps % 6
    reference = {"points": points, "bits": measured, "steps": [], "float_errors": []}
    streams = []
    with open(args.expected, "w") as expected:
        for c, ebn0 in enumerate(points):
            bits = rng.integers(0, 2, n_steps)
            code, positions = vm.puncture(vm.encode(bits), RATE)
            i, q = modulate(code)

            # Es = 1 and two information bits a symbol
            sigma = np.sqrt(1.0 / (2.0 * 2.0 * 10 ** (ebn0 / 10.0)))
            i = i + sigma * rng.standard_normal(len(i))
            q = q + sigma * rng.standard_normal(len(q))
            lead_angles = ANGLES[rng.integers(0, 8, 1 << MER_WINDOW_LOG2)]
            lead_in = np.stack([np.cos(lead_angles), np.sin(lead_angles)], axis=1)
            lead_in += sigma * rng.standard_normal(lead_in.shape)

            # Floating-point decoder on the unquantized max-log values, with
            # the punctured X bits of rate 2/3 erased
            serial = max_log(i, q).reshape(-1)
            x_llr = np.zeros(n_steps)
            y_llr = np.zeros(n_steps)
            period = n_steps // 2
            x_llr[0::2] = serial[0::3][:period]
            y_llr[0::2] = serial[1::3][:period]
            y_llr[1::2] = serial[2::3][:period]
            decoded = vm.decode_float(x_llr, y_llr)
            errors = int(np.sum(decoded[:measured] != bits[:measured]))
            reference["float_errors"].append(errors)

            values, step = carrier_soft(i, q, args.soft_width, lead_in)
            reference["steps"].append(step)
            streams.append((values.reshape(-1), positions))
            for b in bits[:measured]:
                expected.write("%d 0 %d 0\n" % (c, b))
            print("Eb/N0 %.2f dB: float decoder %d errors in %d bits, mean step %.3f of the "
                  "amplitude" % (ebn0, errors, measured, step))
    with open(args.stimulus, "w") as f:
        for c in range(len(points)):
            f.write("0 %d %d 0 0\n" % (c, vm.RATE_CODES[RATE]))
        for k in range(0, len(streams[0][0]), BITS_PER_SYMBOL):
            for c in range(len(points)):
                values, positions = streams[c]
                for n in range(k, k + BITS_PER_SYMBOL):
                    f.write("1 %d %d %d 0\n" % (c, positions[n], values[n]))
    with open(args.reference, "w") as f:
        json.dump(reference, f)


if __name__ == "__main__":
    main()
