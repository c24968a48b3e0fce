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


STEADY = ("overrun_count", "lock_loss_count", "cycle_slip_count", "resolver_timeout_count",
          "polarity_slip_count", "sync_loss_count", "corrected_byte_count",
          "uncorrectable_count", "dropped_count", "hunt_overflow_count")


def check_counters(model, results, captures, failures):
    """Counters read over APB against the scoreboard and the transmitter."""
    clean = {line[1]: line[2] == "1" for line in model if line[0] == "model_clean"}
    losses = {line[1]: int(line[2]) for line in model if line[0] == "model_lock_losses"}
    corrupted = {}
    for line in model:
        if line[0] == "corrupted":
            corrupted.setdefault(line[1], []).append((int(line[2]), int(line[3]), line[4] == "1"))
    spans = {line[1]: [int(word) for word in line[2:]] for line in results if line[0] == "span"}

    for line in model:
        if line[0] != "steady_check":
            continue
        carrier, source = line[1], line[2]
        for name in STEADY:
            before = captures.get(f"steady_mark_{carrier}_{name}")
            after = captures.get(f"steady_check_{carrier}_{name}")
            if before is None or after is None:
                failures.append(f"carrier {carrier}: {name} not read at both marks")
                continue
            # RS corrections are expected only where the channel or the
            # transmitter put errors in
            if name == "corrected_byte_count" and (not clean.get(source) or corrupted.get(source)):
                print(f"carrier {carrier}: {after - before} bytes corrected while packets arrived")
                continue
            if name == "uncorrectable_count" and corrupted.get(source):
                continue
            if after != before:
                failures.append(f"carrier {carrier}: {name} moved from {before} to {after} "
                                "while packets arrived bit-exact")

    for line in model:
        if line[0] != "counters":
            continue
        carrier, source = line[1], line[2]
        corrected = captures.get(f"final_{carrier}_corrected_byte_count")
        uncorrectable = captures.get(f"final_{carrier}_uncorrectable_count")
        lock_losses = captures.get(f"final_{carrier}_lock_loss_count")
        span = spans.get(carrier)
        if None in (corrected, uncorrectable, lock_losses) or span is None:
            failures.append(f"carrier {carrier}: final counters or packet span missing")
            continue
        first, following, tuser_seen, tuser_delivered = span
        print(f"carrier {carrier}: packets {first} to {following - 1} received, corrected "
              f"{corrected}, uncorrectable {uncorrectable}, lock losses {lock_losses}")
        if losses.get(source) == 0 and lock_losses != 0:
            failures.append(f"carrier {carrier}: {lock_losses} lock losses, model 0")

        # packets up to three past the last one received may be in the output buffer
        listed = corrupted.get(source, [])
        if any(index < first for index, _, _ in listed):
            failures.append(f"carrier {carrier}: a corrupted packet precedes the first delivered")
            continue
        inside = [entry for entry in listed if entry[0] < following]
        pending = [entry for entry in listed if following <= entry[0] < following + 3]
        low_bytes = sum(count for _, count, ok in inside if ok)
        high_bytes = low_bytes + sum(count for _, count, ok in pending if ok)
        low_words = tuser_delivered
        high_words = low_words + sum(1 for _, _, ok in pending if not ok)
        if not clean.get(source):
            high_words += 3
        missing = [index for index, _, ok in inside if not ok]
        if len(missing) != tuser_seen:
            failures.append(f"carrier {carrier}: {tuser_seen} of {len(missing)} uncorrectable "
                            "packets arrived with TUSER")
        if clean.get(source) and not low_bytes <= corrected <= high_bytes:
            failures.append(f"carrier {carrier}: {corrected} corrected bytes, transmitter put "
                            f"{low_bytes} to {high_bytes} into the packets received")
        if listed and not inside:
            failures.append(f"carrier {carrier}: no corrupted packet within the packets received")
        if not low_words <= uncorrectable <= high_words:
            failures.append(f"carrier {carrier}: {uncorrectable} uncorrectable packets, "
                            f"{low_words} to {high_words} expected from TUSER and the transmitter")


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
    polarity_mark = {}
    for line in model:
        if line[0] == "slip_mark":
            mark[line[1]] = captures.get(line[2])
            polarity_mark[line[1]] = f"{line[2]}_polarity"
        elif line[0] == "slip_check":
            final = captures.get(line[2])
            if mark.get(line[1]) is None or final is None:
                failures.append(f"carrier {line[1]}: cycle-slip count not read")
            else:
                slips, expected = final - mark[line[1]], int(line[3])
                print(f"carrier {line[1]}: {slips} cycle slips counted, {expected} expected")
                if slips != expected:
                    failures.append(f"carrier {line[1]}: {slips} cycle slips, {expected} expected")
            if len(line) > 4 and line[4] != "-":
                before = captures.get(polarity_mark.get(line[1], ""))
                after = captures.get(f"{line[2]}_polarity")
                if before is None or after is None:
                    failures.append(f"carrier {line[1]}: polarity-slip count not read")
                else:
                    slips, expected = after - before, int(line[4])
                    print(f"carrier {line[1]}: {slips} polarity slips counted, {expected} expected")
                    if slips != expected:
                        failures.append(f"carrier {line[1]}: {slips} polarity slips, "
                                        f"{expected} expected")

    gaps = {line[1]: (int(line[2]), int(line[3])) for line in results if line[0] == "gaps"}
    for line in model:
        if line[0] == "loss_check":
            carrier, lost_limit, flagged_limit = line[1], int(line[2]), int(line[3])
            if carrier not in gaps:
                failures.append(f"carrier {carrier}: no packet-gap record")
                continue
            # every flagged packet stands in for one index of the sequence
            flagged, skipped = gaps[carrier]
            lost = skipped - flagged
            print(f"carrier {carrier}: {flagged} packets flagged, {skipped} indices skipped, "
                  f"{lost} lost (limits {flagged_limit} flagged, {lost_limit} lost)")
            if flagged > flagged_limit or lost > lost_limit:
                failures.append(f"carrier {carrier}: {flagged} packets flagged and {lost} lost, "
                                f"limits {flagged_limit} and {lost_limit}")

    counts = {(line[1], line[2]): line for line in results if line[0] == "count"}
    for line in model:
        if line[0] == "rs_check":
            carrier, flagged_min, bytes_min = line[1], int(line[3]), int(line[4])
            corrected = captures.get(line[2])
            tuser = counts.get((carrier, "tuser"))
            delivered_line = counts.get((carrier, "delivered"))
            if corrected is None or tuser is None or delivered_line is None:
                failures.append(f"carrier {carrier}: RS counters not read")
                continue
            # a drained stream has no packet in flight, so the counts must be exact
            uncorrectable, flagged = int(tuser[3], 16), int(tuser[5])
            packets = int(delivered_line[5])
            print(f"carrier {carrier}: {corrected} bytes corrected, {uncorrectable} uncorrectable "
                  f"counted, {flagged} of {packets} packets delivered with TUSER")
            if uncorrectable != flagged:
                failures.append(f"carrier {carrier}: UNCORRECTABLE_COUNT {uncorrectable}, "
                                f"{flagged} packets with TUSER")
            if int(delivered_line[3], 16) != packets:
                failures.append(f"carrier {carrier}: DELIVERED_COUNT {int(delivered_line[3], 16)}, "
                                f"{packets} packets received")
            if flagged < flagged_min:
                failures.append(f"carrier {carrier}: {flagged} uncorrectable packets, "
                                f"at least {flagged_min} expected")
            if not bytes_min <= corrected <= 8 * (packets - flagged):
                failures.append(f"carrier {carrier}: {corrected} corrected bytes, {bytes_min} to "
                                f"{8 * (packets - flagged)} expected")

    check_counters(model, results, captures, failures)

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
