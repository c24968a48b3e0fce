#!/usr/bin/env python3
# ============================================================================
# svk_top_verdict.py : top-level test verdict from simulation results
# ============================================================================

import math
import os
import sys


def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as text:
        return [line.split() for line in text if line.strip()]


def mer_db(error, signal):
    if error <= 0 or signal <= 0:
        return None
    return 10 * math.log10(signal / error)


def main():
    test_dir = sys.argv[1]
    results = read_lines(os.path.join(test_dir, "results.txt"))
    model = read_lines(os.path.join(test_dir, "model.txt"))
    failures = []

    rc_path = os.path.join(test_dir, "sim.rc")
    rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
    verdict = [line for line in results if line[0] == "sim"]
    if rc != "0":
        failures.append(f"simulation exit code {rc}")
    if not verdict:
        failures.append("simulation ended without a verdict (assertion or crash, see sim.log)")
    elif verdict[-1][1] != "PASSED":
        failures.append("simulation: " + " ".join(verdict[-1][2:]))

    delivered = {}
    for line in results:
        if line[0] == "packets":
            delivered[int(line[1])] = int(line[2])
    for line in model:
        if line[0] == "packets_required":
            carrier, required = int(line[1]), int(line[2])
            if delivered.get(carrier, 0) < required:
                failures.append(f"carrier {carrier}: {delivered.get(carrier, 0)} of {required} "
                                "packets after lock")

    captures = {line[1]: int(line[2], 16) for line in results if line[0] == "capture"}
    model_mer = {int(line[1]): float(line[2]) for line in model if line[0] == "model_mer"}
    windows = [line for line in results if line[0] == "mer_window"]
    for line in model:
        if line[0] == "mer_check":
            carrier, tolerance = int(line[1]), float(line[2])
            error = sum(int(window[2], 16) for window in windows)
            signal = sum(int(window[3], 16) for window in windows)
            measured = mer_db(error, signal)
            expected = model_mer.get(carrier)
            if measured is None or expected is None:
                failures.append(f"carrier {carrier}: MER not available (block windows "
                                f"{len(windows)}, model {expected})")
                continue
            print(f"MER carrier {carrier}: block {measured:.2f} dB over {len(windows)} windows, "
                  f"model {expected:.2f} dB, difference {measured - expected:+.2f} dB "
                  f"(limit {tolerance} dB)")
            if abs(measured - expected) > tolerance:
                failures.append(f"carrier {carrier}: MER {measured:.2f} dB against model "
                                f"{expected:.2f} dB")

    model_bins = {int(line[1]): int(line[2]) for line in model if line[0] == "model_bin"}
    for line in model:
        if line[0] == "acq_check":
            carrier, source = int(line[1]), int(line[2])
            word = captures.get(line[3])
            if word is None:
                failures.append(f"carrier {carrier}: no acquisition result")
                continue
            measured = word - (1 << 32) if word >> 31 else word
            expected = model_bins[source]
            print(f"acquisition carrier {carrier}: block bin {measured}, model bin {expected}")
            if abs(measured - expected) > 1:
                failures.append(f"carrier {carrier}: acquisition bin {measured}, model {expected}")

    for line in model:
        if line[0] == "drops_check":
            dropped = captures.get(line[2], 0)
            print(f"carrier {line[1]}: {dropped} packets dropped at its stalled sink")
            if dropped == 0:
                failures.append(f"carrier {line[1]}: no packet dropped while its sink was not ready")

    mark = {}
    for line in model:
        if line[0] == "slip_mark":
            mark[line[1]] = captures.get(line[2])
        elif line[0] == "slip_check":
            final = captures.get(line[2])
            if mark.get(line[1]) is None or final is None:
                failures.append(f"carrier {line[1]}: cycle-slip count not read")
            else:
                slips, expected = final - mark[line[1]], int(line[3])
                print(f"carrier {line[1]}: {slips} cycle slips counted, {expected} expected")
                if slips != expected:
                    failures.append(f"carrier {line[1]}: {slips} cycle slips, {expected} expected")

    cycles = next((int(line[1]) for line in results if line[0] == "cycles"), 0)
    timing = read_lines(os.path.join(test_dir, "sim.time"))
    if len(timing) == 2 and cycles:
        seconds = float(timing[1][0]) - float(timing[0][0])
        print(f"simulated {cycles} cycles in {seconds:.1f} s, {cycles / max(seconds, 1e-3):.0f} cycles/s")

    if failures:
        for name, value in captures.items():
            print(f"register {name} = 0x{value:08x}")
        print("TEST FAILED " + "; ".join(failures))
        sys.exit(1)
    print(f"TEST PASSED {os.path.basename(os.path.normpath(test_dir))}")


if __name__ == "__main__":
    main()
