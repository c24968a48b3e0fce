# ============================================================================
# ber_check.py : Eb/N0 at BER 1e-4 against the reference
# ============================================================================

import argparse
import json
import re
import sys

import numpy as np

TARGET_BER = 1e-4
LIMIT_DB = 0.2


def crossing(points, errors, bits):
    ber = np.maximum(np.array(errors, dtype=float), 0.5) / bits
    logs = np.log10(ber)
    for k in range(len(points) - 1):
        if logs[k] >= np.log10(TARGET_BER) >= logs[k + 1]:
            frac = (logs[k] - np.log10(TARGET_BER)) / (logs[k] - logs[k + 1])
            return points[k] + frac * (points[k + 1] - points[k])
    return None


def fitted(points, errors, bits):
    """Least-squares line through log10 BER of the points with errors."""
    x = np.array([p for p, e in zip(points, errors) if e > 0])
    y = np.log10(np.array([e for e in errors if e > 0], dtype=float) / bits)
    if len(x) < 2:
        return None
    slope, offset = np.polyfit(x, y, 1)
    return (np.log10(TARGET_BER) - offset) / slope


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reference", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()
    with open(args.reference) as f:
        reference = json.load(f)
    rtl = {}
    with open(args.log) as f:
        for line in f:
            m = re.match(r"BER carrier (\d+) errors (\d+) bits (\d+)", line)
            if m:
                rtl[int(m.group(1))] = (int(m.group(2)), int(m.group(3)))
    points = reference["points"]
    bits = reference["bits"]
    if len(rtl) != len(points) or any(rtl[c][1] != bits for c in range(len(points))):
        print("TEST FAILED decoder did not deliver %d bits on every point" % bits)
        sys.exit(1)
    rtl_errors = [rtl[c][0] for c in range(len(points))]
    for c, p in enumerate(points):
        print("Eb/N0 %.2f dB  float %6d  decoder %6d  errors in %d bits"
              % (p, reference["float_errors"][c], rtl_errors[c], bits))
    float_db = crossing(points, reference["float_errors"], bits)
    rtl_db = crossing(points, rtl_errors, bits)
    if float_db is None or rtl_db is None:
        print("TEST FAILED BER 1e-4 not bracketed by the points")
        sys.exit(1)
    loss = rtl_db - float_db
    print("Eb/N0 at BER 1e-4 by interpolation: float %.3f dB, decoder %.3f dB, loss %.3f dB"
          % (float_db, rtl_db, loss))
    float_fit = fitted(points, reference["float_errors"], bits)
    rtl_fit = fitted(points, rtl_errors, bits)
    if float_fit is not None and rtl_fit is not None:
        print("Eb/N0 at BER 1e-4 by line fit: float %.3f dB, decoder %.3f dB, loss %.3f dB"
              % (float_fit, rtl_fit, rtl_fit - float_fit))
    if loss > LIMIT_DB:
        print("TEST FAILED loss %.3f dB above %.1f dB" % (loss, LIMIT_DB))
        sys.exit(1)
    print("TEST PASSED loss %.3f dB at BER 1e-4" % loss)


if __name__ == "__main__":
    main()
