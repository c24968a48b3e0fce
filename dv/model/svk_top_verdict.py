#!/usr/bin/env python3
# ============================================================================
# svk_top_verdict.py : top-level test verdict from simulation results
# ============================================================================

import math
import os
import re
import sys


class Failures(list):
    """Failing checks of one verdict. A check sets its name in check before it
    appends, and a message that starts with "carrier N:" is filed under
    carrierN_<check>, so that the known-failure list can name one carrier's
    check and no other."""

    def __init__(self):
        super().__init__()
        self.check = "verdict"
        self.identifiers = []

    def append(self, message):
        super().append(message)
        carrier = re.match(r"carrier (\d+):", message)
        self.identifiers.append(f"carrier{carrier.group(1)}_{self.check}" if carrier else self.check)

    def report(self):
        for identifier, message in zip(self.identifiers, self):
            print(f"CHECK FAILED {identifier} {message}")
        print("TEST FAILED " + "; ".join(self))


def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as text:
        return [line.split() for line in text if line.strip()]


# The block may read any bin whose power is within the rounding error of its
# transform of the peak's, so under phase noise its bin must hold at least this
# fraction of the model's peak power (Verification, section 4)
PHASE_NOISE_PEAK_FRACTION = 0.6
ACQ_POINTS = 1024

# Indices lost per phase step (resolver chapter of the interface specification)
SLIP_LOST_LIMIT = 0

# Symbols from an OQPSK step to its quarter turn (resolver chapter, section 5),
# and the margin of the item estimate: two symbols of model against block and
# one for the first item
TURN_LIMIT_SYMBOLS = 64
TURN_ALIGN_SYMBOLS = 3


def mer_db(error, signal):
    if error <= 0 or signal <= 0:
        return None
    return 10 * math.log10(signal / error)


def matched_model_mer(model, size, enable, windows, failures):
    """Model MER over the windows of the same index as the block's, for a
    carrier that the model receives from its enable. Window n of the block
    closes n windows after the enable, late by the chain delay and by one poll
    at most, both far below half a window."""
    carrier = int(size[1])
    sums = {int(line[2]): (float(line[3]), float(line[4])) for line in model
            if line[0] == "model_mer_window" and int(line[1]) == carrier}
    if enable is None or not sums:
        failures.append(f"carrier {carrier}: enable cycle or model MER windows missing")
        return None
    clocks = int(size[2]) * float(size[3])
    numbers = [round((int(window[4]) - enable) / clocks) for window in windows]
    if len(set(numbers)) != len(numbers) or any(number not in sums for number in numbers):
        failures.append(f"carrier {carrier}: block MER windows {numbers} not matched in the "
                        f"model's {len(sums)} windows")
        return None
    for window, number in zip(windows, numbers):
        block = mer_db(int(window[2], 16), int(window[3], 16))
        block_text = "no error" if block is None else f"{block:.2f} dB"
        print(f"MER carrier {carrier}: window {number} from the enable, block {block_text}, "
              f"model {mer_db(*sums[number]):.2f} dB")
    return mer_db(sum(sums[number][0] for number in numbers),
                  sum(sums[number][1] for number in numbers))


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
            failures.check = "steady_reads"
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
            failures.check = f"steady_{name}"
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
        failures.check = "counters_reads"
        if None in (corrected, uncorrectable, lock_losses) or span is None:
            failures.append(f"carrier {carrier}: final counters or packet span missing")
            continue
        first, following, tuser_seen, tuser_delivered = span
        print(f"carrier {carrier}: packets {first} to {following - 1} received, corrected "
              f"{corrected}, uncorrectable {uncorrectable}, lock losses {lock_losses}")
        failures.check = "counters_lock_losses"
        if losses.get(source) == 0 and lock_losses != 0:
            failures.append(f"carrier {carrier}: {lock_losses} lock losses, model 0")

        # packets up to three past the last one received may be in the output buffer
        listed = corrupted.get(source, [])
        failures.check = "counters_first"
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
        failures.check = "counters_tuser"
        if len(missing) != tuser_seen:
            failures.append(f"carrier {carrier}: {tuser_seen} of {len(missing)} uncorrectable "
                            "packets arrived with TUSER")
        failures.check = "counters_corrected"
        if clean.get(source) and not low_bytes <= corrected <= high_bytes:
            failures.append(f"carrier {carrier}: {corrected} corrected bytes, transmitter put "
                            f"{low_bytes} to {high_bytes} into the packets received")
        failures.check = "counters_corrupted"
        if listed and not inside:
            failures.append(f"carrier {carrier}: no corrupted packet within the packets received")
        failures.check = "counters_uncorrectable"
        if not low_words <= uncorrectable <= high_words:
            failures.append(f"carrier {carrier}: {uncorrectable} uncorrectable packets, "
                            f"{low_words} to {high_words} expected from TUSER and the transmitter")


def check_lock_losses(model, captures, failures):
    """LOCK_LOSS_COUNT of a carrier against its model receiver. The model
    counts over the whole stimulus, so a loss of its own after the read also
    fails the test."""
    losses = {line[1]: int(line[2]) for line in model if line[0] == "model_lock_losses"}
    for line in model:
        if line[0] != "lock_loss_check":
            continue
        failures.check = line[0]
        carrier, source = line[1], line[2]
        block = captures.get(line[3])
        if block is None or source not in losses:
            failures.append(f"carrier {carrier}: lock losses of the block or the model missing")
            continue
        print(f"carrier {carrier}: {block} lock losses counted, model {losses[source]}")
        if block != losses[source]:
            failures.append(f"carrier {carrier}: {block} lock losses, model {losses[source]}")


EVENT_NAMES = {0: "OVERRUN", 1: "LOCK_LOSS", 2: "CYCLE_SLIP", 3: "RESOLVER_TIMEOUT",
               4: "POLARITY_SLIP", 5: "SYNC_LOSS", 6: "CORRECTED", 7: "UNCORRECTABLE",
               8: "DELIVERED", 9: "DROPPED", 10: "NORM_ERROR", 11: "ACQ_DONE",
               12: "HUNT_OVERFLOW"}


def event_counts(results, name):
    return {int(line[2]): int(line[3]) for line in results
            if line[0] == "event_count" and line[1] == name}


def check_noisy_start(carrier, planned, clocks, marks, failures):
    """The model's spectrum of a carrier with phase noise holds only where its
    frames begin at the symbol at which the block's begin, so the enable that
    the testbench records must lie within half a symbol of the planned one."""
    enable = marks.get(f"enable_{carrier}")
    if planned < 0:
        failures.append(f"carrier {carrier}: phase noise and no planned start, so the model's "
                        "acquisition frames are not placed where the block's begin")
        return
    if enable is None:
        failures.append(f"carrier {carrier}: enable cycle not recorded, the model's acquisition "
                        f"frames assume cycle {planned}")
        return
    print(f"acquisition carrier {carrier}: enabled at cycle {enable}, model's frames from "
          f"cycle {planned} (limit {clocks / 2:.0f} clocks, half a symbol)")
    if abs(enable - planned) > clocks / 2:
        failures.append(f"carrier {carrier}: enabled at cycle {enable}, the model's acquisition "
                        f"frames assume cycle {planned}, at most {clocks / 2:.0f} clocks apart")


def check_noisy_bin(test_dir, carrier, source, measured, expected, failures):
    """Under phase noise the line spans several bins of near-equal power, so
    the block's bin is judged by the model's power in it."""
    path = os.path.join(test_dir, f"spectrum_c{source}.txt")
    if not os.path.exists(path):
        failures.append(f"carrier {carrier}: model spectrum missing")
        return
    with open(path) as text:
        spectrum = [float(word) for word in text.read().split()]
    if len(spectrum) != ACQ_POINTS:
        failures.append(f"carrier {carrier}: model spectrum has {len(spectrum)} bins")
        return
    peak = max(spectrum)
    fraction = spectrum[measured % ACQ_POINTS] / peak if peak > 0 else 0.0
    print(f"acquisition carrier {carrier}: block bin {measured}, model bin {expected}, model "
          f"power in the block's bin {fraction:.3f} of its peak (limit "
          f"{PHASE_NOISE_PEAK_FRACTION}, phase noise)")
    if fraction < PHASE_NOISE_PEAK_FRACTION:
        failures.append(f"carrier {carrier}: acquisition bin {measured} holds {fraction:.3f} of "
                        f"the model's peak at bin {expected}, at least "
                        f"{PHASE_NOISE_PEAK_FRACTION} expected")


def placed_packets(results, carrier):
    """Good packets with their indices and flagged packets placed into the
    indices missing before the next good one. Returns (good, flagged, lost)
    index lists."""
    good, flagged, lost = [], [], []
    pending = 0
    previous = None
    for line in results:
        if line[0] != "rx" or line[1] != carrier:
            continue
        index = int(line[4])
        if line[3] == "1" and index < 0:
            pending += 1
            continue
        if index < 0:
            continue
        if previous is not None and index > previous + 1:
            missing = list(range(previous + 1, index))
            flagged += missing[:pending]
            lost += missing[pending:]
        pending = 0
        if line[3] == "1":
            flagged.append(index)
        else:
            good.append(index)
        previous = index
    return good, flagged, lost


def check_slips(model, results, failures):
    """Flagged and lost packets of each planned phase step, counted over the
    transmitted packets that the step can spoil."""
    steps = {}
    for line in model:
        if line[0] == "slip_step":
            steps.setdefault(line[1], []).append(line[2:])
    marks = {line[1]: int(line[2]) for line in results if line[0] == "mark"}
    failures.check = "slip_step"
    for carrier, records in steps.items():
        good, flagged, lost = placed_packets(results, carrier)
        if not good:
            failures.append(f"carrier {carrier}: no packet received around the phase steps")
            continue
        # the code bits of the block count from its enable, which the model
        # planned and the testbench saw
        rate, bits, planned = float(records[0][7]), int(records[0][8]), int(records[0][9])
        enable = marks.get(f"enable_{carrier}")
        if enable is None:
            failures.append(f"carrier {carrier}: enable cycle not recorded")
            continue
        shift = bits * round((enable - planned) * rate * 3e-9)
        window = int(records[0][3])
        positions = sorted({(int(record[2]) - shift) % window for record in records})
        print(f"carrier {carrier}: enabled at cycle {enable}, planned {planned}, {len(records)} "
              f"steps at window positions {' '.join(str(position) for position in positions)} "
              f"of {window} code bits")
        claimed = set()
        for record in records:
            sample, degrees, bit = (int(word) for word in record[:3])
            first, last, limit = int(record[5]), int(record[6]), int(record[10])
            # an 8PSK step within a tie group may lose packets until the flips
            lost_limit = int(record[11]) if len(record) > 11 else SLIP_LOST_LIMIT
            bit -= shift
            position = bit % window
            span = range(max(first, good[0]), last + 1)
            step_flagged = [index for index in flagged if index in span]
            step_lost = [index for index in lost if index in span]
            claimed.update(step_flagged + step_lost)
            print(f"carrier {carrier}: {degrees:+d} degree step at sample {sample}, code bit "
                  f"{bit}, position {position}: {len(step_flagged)} packets flagged, "
                  f"{len(step_lost)} lost among packets {first} to {last} "
                  f"(limits {limit} and {lost_limit})")
            # packets ahead of the first delivered one were never to be delivered
            if good[-1] < last or last < good[0]:
                failures.append(f"carrier {carrier}: packets {first} to {last} of the step at "
                                f"sample {sample} not all received")
            if len(step_flagged) > limit or len(step_lost) > lost_limit:
                failures.append(f"carrier {carrier}: step at sample {sample} flagged "
                                f"{len(step_flagged)} and lost {len(step_lost)} packets, limits "
                                f"{limit} and {lost_limit}")
        stray = sorted(set(flagged + lost) - claimed)
        if stray:
            failures.append(f"carrier {carrier}: packets {stray[:8]} flagged or lost away from "
                            "every step")


def check_turns(model, results, marks, failures):
    """Quarter turns of OQPSK steps timed by their CYCLE_SLIP event. Item i of
    the block cannot leave carrier recovery before the enable plus i - 1
    symbols, so the event cycle bounds the turned item from above, and the
    bound is checked with a margin for the model's symbol count."""
    steps = {(line[1], int(line[2])): line for line in model if line[0] == "lock_step"}
    turns = {line[1]: [int(word) for word in line[2:]] for line in model
             if line[0] == "model_turns"}
    for line in model:
        if line[0] not in ("turn_trace", "turn_quiet"):
            continue
        failures.check = line[0]
        carrier, name, index, sample = line[1], line[2], int(line[3]), int(line[4])
        degrees, decision = line[5], int(line[6])
        step = steps.get((carrier, index))
        enable = marks.get(f"enable_{carrier}")
        if step is None or enable is None:
            failures.append(f"carrier {carrier}: step {index} or enable cycle not recorded")
            continue
        if not any(entry[0] == "event_trace_end" and entry[1] == name for entry in results):
            failures.append(f"carrier {carrier}: step {index} not traced to its end")
            continue
        clocks = float(step[6])
        events = [int(entry[3]) for entry in results
                  if entry[0] == "event_time" and entry[1] == name and entry[2] == "2"]
        later = [item - decision for item in turns.get(carrier, []) if item >= decision]
        model_text = f"{later[0]} symbols" if later else "no turn"
        if line[0] == "turn_quiet":
            print(f"carrier {carrier}: {degrees} degree step {index} at sample {sample}, "
                  f"{len(events)} CYCLE_SLIP events, none allowed (model turn after "
                  f"{model_text})")
            if events:
                failures.append(f"carrier {carrier}: step {index} outside resolver lock gave "
                                f"{len(events)} CYCLE_SLIP events")
            continue
        if len(events) != 1:
            failures.append(f"carrier {carrier}: step {index} gave {len(events)} CYCLE_SLIP "
                            "events, one expected")
            continue
        bound = (events[0] - enable) / clocks + TURN_ALIGN_SYMBOLS - decision
        print(f"carrier {carrier}: {degrees} degree step {index} at sample {sample}, item "
              f"{decision}, turn counted at cycle {events[0]}, at most {bound:.1f} symbols "
              f"after the step (limit {TURN_LIMIT_SYMBOLS}), model turn after {model_text}")
        if events[0] < sample or bound > TURN_LIMIT_SYMBOLS:
            failures.append(f"carrier {carrier}: turn of step {index} up to {bound:.1f} symbols "
                            f"after it, at most {TURN_LIMIT_SYMBOLS} allowed")


def check_acq_trace(line, results, captures, failures):
    """ACQ_DONE events traced in spans of a few thousand cycles. Once every job
    is started by a resolver timeout, the jobs follow one another at the period
    that the request rules give, and no job may start within one job length of
    the one before, as a request left over from the previous job would."""
    carrier, prefix, period, job, step, counter = line[1], line[2], *map(int, line[3:7])
    spans = [(int(record[4]), int(record[3])) for record in results
             if record[0] == "event_count" and record[1].startswith(prefix)]
    if not spans:
        failures.append(f"carrier {carrier}: ACQ_DONE not traced")
        return
    times = [end for end, count in spans for _ in range(count)]
    intervals = [later - earlier for earlier, later in zip(times, times[1:])]
    # one span of resolution, a poll and two symbols of item jitter
    tolerance = step + 200
    print(f"carrier {carrier}: {len(times)} acquisition results, intervals "
          f"{' '.join(str(interval) for interval in intervals)} cycles, period {period} and job "
          f"{job} cycles expected")
    if len(times) < 4:
        failures.append(f"carrier {carrier}: {len(times)} acquisition results traced")
    if any(count > 1 for _, count in spans):
        failures.append(f"carrier {carrier}: two acquisition results within {step} cycles")
    if any(interval < job - tolerance for interval in intervals):
        failures.append(f"carrier {carrier}: an acquisition job started within one job length "
                        "of the previous result")
    if any(abs(interval - period) > tolerance for interval in intervals[1:]):
        failures.append(f"carrier {carrier}: acquisition results not {period} cycles apart")
    if counter:
        before = captures.get(f"acq_count_before_{carrier}")
        after = captures.get(f"acq_count_after_{carrier}")
        if before is None or after is None:
            failures.append(f"carrier {carrier}: ACQ_DONE_COUNT not read")
        else:
            print(f"carrier {carrier}: ACQ_DONE_COUNT moved by {after - before}")
            if not len(times) <= after - before <= len(times) + 1:
                failures.append(f"carrier {carrier}: ACQ_DONE_COUNT moved by {after - before}, "
                                f"{len(times)} results traced")
    else:
        print(f"carrier {carrier}: the register header has no ACQ_DONE_COUNT, so the jobs are "
              "counted from the ACQ_DONE event alone")


def check_stale_requests(line, test_dir, failures):
    """Requests that reached the acquisition engine with the parity of an
    earlier preload, as the monitor on the engine's ports records them. The
    count shows that the test placed what it is meant to, and the ACQ_DONE
    trace shows that the engine ignored them."""
    carrier, required = line[1], int(line[2])
    records = read_lines(os.path.join(test_dir, "acq_requests.txt"))
    stale = [record for record in records
             if record[0] == "stale_request" and record[1] == carrier]
    preloads = next((record[2] for record in records
                     if record[0] == "preloads" and record[1] == carrier), "0")
    delays = sorted({int(record[4]) for record in stale})
    print(f"carrier {carrier}: {len(stale)} requests of an earlier preload over {preloads} "
          f"preloads, {' '.join(str(delay) for delay in delays) or 'none'} clocks after the "
          f"preload, at least {required} required")
    if len(stale) < required:
        failures.append(f"carrier {carrier}: {len(stale)} requests of an earlier preload "
                        f"reached the engine, at least {required} required")


def check_holds(model, test_dir, failures):
    """Clocks with valid high and ready low on the handshakes between units,
    as the probes bound into the units record them over the whole run."""
    for line in model:
        if line[0] not in ("hold_check", "hold_report"):
            continue
        failures.check = f"{line[0]}_{line[1]}"
        records = [record for record in read_lines(os.path.join(test_dir, f"hold_{line[1]}.txt"))
                   if record[0] == "hold" and len(record) == 14 and record[1] == line[1]]
        if len(records) != 1:
            failures.append(f"handshake {line[1]}: no probe record")
            continue
        figures = dict(zip(records[0][2::2], (int(word) for word in records[0][3::2])))
        print(f"handshake {line[1]}: {figures['transfers']} items, {figures['held']} clocks held "
              f"in {figures['holds']} holds, longest {figures['longest']}, first at cycle "
              f"{figures['first']}, last at cycle {figures['last']}")
        if figures["transfers"] == 0:
            failures.append(f"handshake {line[1]}: the probe saw no item")
        elif line[0] == "hold_check" and figures["held"]:
            failures.append(f"handshake {line[1]}: ready low for {figures['held']} clocks with "
                            f"valid high, from cycle {figures['first']} to {figures['last']}, "
                            "none allowed")


def compare_runs(first_dir, second_dir, carriers):
    """Delivered stream, counters and events of the given carriers in two runs."""
    failures = Failures()
    failures.check = "compare"
    runs = [read_lines(os.path.join(folder, "results.txt")) for folder in (first_dir, second_dir)]
    # packets are compared up to the end of the shorter run, because the
    # other one can go on for carriers of its own
    ends = [next((int(line[1]) for line in results if line[0] == "cycles"), None)
            for results in runs]
    if None in ends:
        failures.append("a run ended without its cycle count")
        ends = [0, 0]
    end = min(ends)
    for carrier in carriers:
        streams = [[tuple(line[3:6]) for line in results if line[0] == "rx" and line[1] == carrier
                    and int(line[2]) <= end] for results in runs]
        counters = [{line[1]: line[2] for line in results if line[0] == "capture"
                     and line[1].endswith(f"_{carrier}") and not line[1].startswith("acq_bin")}
                    for results in runs]
        events = [event_counts(results, f"events_{carrier}") for results in runs]
        print(f"carrier {carrier}: {len(streams[0])} and {len(streams[1])} packets up to cycle {end}, "
              f"{len(counters[0])} registers, {sum(events[0].values())} and "
              f"{sum(events[1].values())} events")
        if not streams[0] or not counters[0] or not events[0]:
            failures.append(f"carrier {carrier}: nothing recorded in the first run")
        # the shorter run may end while the other still delivers
        length = min(len(streams[0]), len(streams[1]))
        if streams[0][:length] != streams[1][:length]:
            where = next(k for k in range(length) if streams[0][k] != streams[1][k])
            failures.append(f"carrier {carrier}: packet {where} differs, {streams[0][where]} "
                            f"against {streams[1][where]}")
        if abs(len(streams[0]) - len(streams[1])) > 1:
            failures.append(f"carrier {carrier}: {len(streams[0])} and {len(streams[1])} packets")
        for name in sorted(set(counters[0]) | set(counters[1])):
            # a packet may complete in one run during the read that the other has sent
            if (name.startswith("delivered_count") and None not in (counters[0].get(name),
                                                                    counters[1].get(name))
                    and abs(int(counters[0][name], 16) - int(counters[1][name], 16)) <= 1):
                continue
            if counters[0].get(name) != counters[1].get(name):
                failures.append(f"carrier {carrier}: {name} {counters[0].get(name)} against "
                                f"{counters[1].get(name)}")
        for bit in sorted(set(events[0]) | set(events[1])):
            if bit == 8:
                continue
            if events[0].get(bit) != events[1].get(bit):
                failures.append(f"carrier {carrier}: {EVENT_NAMES.get(bit, bit)} events "
                                f"{events[0].get(bit)} against {events[1].get(bit)}")
    if failures:
        failures.report()
        sys.exit(1)
    print(f"TEST PASSED runs of {os.path.basename(os.path.normpath(first_dir))} and "
          f"{os.path.basename(os.path.normpath(second_dir))} agree")


def main():
    if sys.argv[1] == "compare":
        compare_runs(sys.argv[2], sys.argv[3], sys.argv[4:])
        return
    test_dir = sys.argv[1]
    results = read_lines(os.path.join(test_dir, "results.txt"))
    model = read_lines(os.path.join(test_dir, "model.txt"))
    failures = Failures()
    failures.check = "simulation"

    rc_path = os.path.join(test_dir, "sim.rc")
    rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
    verdict = [line for line in results if line[0] == "sim"]
    own_errors = next((int(line[1]) for line in results if line[0] == "testbench_errors"), None)
    scoreboards = [line for line in results if line[0] == "scoreboard_errors"]
    if rc != "0":
        failures.append(f"simulation exit code {rc}")
    # every model file starts with the sample count, and without it no model
    # check would run
    if not model or model[0][0] != "samples":
        failures.append("model.txt missing or incomplete")
    if not verdict:
        failures.append("simulation ended without a verdict (assertion or crash, see sim.log)")
    elif verdict[-1][1] != "PASSED" and (own_errors != 0 or not scoreboards):
        failures.append("simulation: " + " ".join(verdict[-1][2:]))

    # Scoreboard errors are judged per carrier, because the simulation's own
    # verdict names only the first carrier that failed.
    failures.check = "scoreboard"
    for line in scoreboards:
        failures.append(f"carrier {line[1]}: {line[2]} scoreboard errors, the first "
                        + " ".join(line[3:]))

    # packet steps in order
    # Each requirement is paired with the record of its own step, because the
    # scoreboard restarts its count at a mode switch and a later record of the
    # carrier belongs to another span.
    failures.check = "packets_required"
    delivered = {}
    for line in results:
        if line[0] == "packets":
            delivered.setdefault(int(line[1]), []).append(int(line[2]))
    steps = {}
    for line in model:
        if line[0] == "packets_required":
            carrier, required = int(line[1]), int(line[2])
            index = steps.get(carrier, 0)
            steps[carrier] = index + 1
            records = delivered.get(carrier, [])
            if index >= len(records):
                failures.append(f"carrier {carrier}: no record of packet step {index + 1}, "
                                f"{required} packets required")
            elif records[index] < required:
                failures.append(f"carrier {carrier}: {records[index]} of {required} "
                                f"packets after lock in packet step {index + 1}")
    for carrier, records in delivered.items():
        if len(records) > steps.get(carrier, 0):
            failures.append(f"carrier {carrier}: {len(records)} packet records for "
                            f"{steps.get(carrier, 0)} packet steps")

    captures = {line[1]: int(line[2], 16) for line in results if line[0] == "capture"}
    records = [line for line in results if line[0] == "mer_window"]
    marks = {line[1]: int(line[2]) for line in results if line[0] == "mark"}
    failures.check = "mer_check"
    if any(len(line) != 6 for line in records):
        failures.append("MER window record without its carrier")
    for line in model:
        failures.check = line[0]
        if line[0] == "mer_check":
            # the block's windows of this carrier alone, against the model's
            # windows of the same index from the carrier's enable
            carrier, tolerance = int(line[1]), float(line[2])
            windows = [record for record in records
                       if len(record) == 6 and int(record[5]) == carrier]
            size = next((entry for entry in model if entry[0] == "model_mer_size"
                         and int(entry[1]) == carrier), None)
            if size is None:
                failures.append(f"carrier {carrier}: MER measured on a carrier without a planned "
                                "start, so its windows cannot be matched to the model's")
                continue
            expected = matched_model_mer(model, size, marks.get(f"enable_{carrier}"),
                                         windows, failures)
            error = sum(int(window[2], 16) for window in windows)
            signal = sum(int(window[3], 16) for window in windows)
            measured = mer_db(error, signal)
            if measured is None or expected is None or not windows:
                failures.append(f"carrier {carrier}: MER not available (block windows "
                                f"{len(windows)}, model {expected})")
                continue
            print(f"MER carrier {carrier}: block {measured:.2f} dB over {len(windows)} windows, "
                  f"model {expected:.2f} dB, difference {measured - expected:+.2f} dB "
                  f"(limit {tolerance} dB)")
            if abs(measured - expected) > tolerance:
                failures.append(f"carrier {carrier}: MER {measured:.2f} dB against model "
                                f"{expected:.2f} dB")
        if line[0] == "packets_after_mer":
            # good packets that arrive after the carrier's last MER window
            carrier, required = line[1], int(line[2])
            closes = [int(record[4]) for record in records
                      if len(record) == 6 and record[5] == carrier]
            if not closes:
                failures.append(f"carrier {carrier}: no MER window to place the packets after")
                continue
            later = [entry for entry in results if entry[0] == "rx" and entry[1] == carrier
                     and int(entry[2]) > max(closes) and entry[3] == "0" and int(entry[4]) >= 0]
            print(f"carrier {carrier}: {len(later)} good packets after its last MER window at "
                  f"cycle {max(closes)}, {required} required")
            if len(later) < required:
                failures.append(f"carrier {carrier}: {len(later)} good packets after the MER "
                                f"windows, {required} required")

    model_bins = {int(line[1]): int(line[2]) for line in model if line[0] == "model_bin"}
    noisy = {int(line[1]) for line in model if line[0] == "phase_noise"}
    noisy_starts = {int(line[1]): (int(line[2]), float(line[3])) for line in model
                    if line[0] == "acq_enable"}
    marks = {line[1]: int(line[2]) for line in results if line[0] == "mark"}
    for line in model:
        failures.check = line[0]
        if line[0] == "acq_check":
            carrier, source = int(line[1]), int(line[2])
            word = captures.get(line[3])
            if word is None:
                failures.append(f"carrier {carrier}: no acquisition result")
                continue
            measured = word - (1 << 32) if word >> 31 else word
            expected = model_bins[source]
            if source in noisy:
                planned, clocks = noisy_starts.get(source, (-1, 0.0))
                check_noisy_start(carrier, planned, clocks, marks, failures)
                check_noisy_bin(test_dir, carrier, source, measured, expected, failures)
                continue
            print(f"acquisition carrier {carrier}: block bin {measured}, model bin {expected}")
            if abs(measured - expected) > 1:
                failures.append(f"carrier {carrier}: acquisition bin {measured}, model {expected}")

    for line in model:
        failures.check = line[0]
        if line[0] == "drops_check":
            dropped = captures.get(line[2], 0)
            print(f"carrier {line[1]}: {dropped} packets dropped at its stalled sink")
            if dropped == 0:
                failures.append(f"carrier {line[1]}: no packet dropped while its sink was not ready")

    mark = {}
    polarity_mark = {}
    for line in model:
        failures.check = line[0]
        if line[0] == "slip_mark":
            mark[line[1]] = captures.get(line[2])
            polarity_mark[line[1]] = f"{line[2]}_polarity"
        elif line[0] == "slip_check":
            final = captures.get(line[2])
            if mark.get(line[1]) is None or final is None:
                failures.append(f"carrier {line[1]}: cycle-slip count not read")
            else:
                # "low:high" where the count may lie in a range
                slips = final - mark[line[1]]
                low, high = (int(word) for word in (line[3].split(":") * 2)[:2])
                expected = line[3].replace(":", " to ")
                print(f"carrier {line[1]}: {slips} cycle slips counted, {expected} expected")
                if not low <= slips <= high:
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

    gaps = {line[1]: [int(word) for word in line[2:6]] for line in results if line[0] == "gaps"}
    for line in model:
        failures.check = line[0]
        if line[0] == "loss_check":
            carrier, lost_limit, flagged_limit = line[1], int(line[2]), int(line[3])
            if len(gaps.get(carrier, [])) != 4:
                failures.append(f"carrier {carrier}: no packet-gap record")
                continue
            # a flagged packet stands in for one missing index, and flagged
            # packets after the last good one are not placed
            flagged, skipped, lost, extra = gaps[carrier]
            print(f"carrier {carrier}: {flagged} packets flagged, {skipped} indices skipped, "
                  f"{lost} lost, {extra} inserted (limits {flagged_limit} flagged, "
                  f"{lost_limit} lost, 0 inserted)")
            if flagged > flagged_limit or lost > lost_limit or extra:
                failures.append(f"carrier {carrier}: {flagged} packets flagged, {lost} lost and "
                                f"{extra} inserted, limits {flagged_limit}, {lost_limit} and 0")

    counts = {(line[1], line[2]): line for line in results if line[0] == "count"}
    for line in model:
        failures.check = line[0]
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
    check_lock_losses(model, captures, failures)
    check_slips(model, results, failures)
    check_turns(model, results, marks, failures)
    check_holds(model, test_dir, failures)
    for line in model:
        if line[0] == "model_turns" and len(line) > 2:
            print(f"model carrier {line[1]}: quarter turns at items {' '.join(line[2:])}")
    for line in model:
        failures.check = line[0]
        if line[0] == "count_limit":
            value = captures.get(line[2])
            low, high = int(line[3]), int(line[4])
            print(f"carrier {line[1]}: {line[5]} {value}, {low} to {high} allowed")
            if value is None or not low <= value <= high:
                failures.append(f"carrier {line[1]}: {line[5]} {value}, {low} to {high} allowed")
        if line[0] == "count_since":
            before, after = captures.get(line[2]), captures.get(line[3])
            if before is None or after is None:
                failures.append(f"carrier {line[1]}: {line[5]} not read at the mark and the end")
            else:
                least = int(line[6]) if len(line) > 6 else 0
                print(f"carrier {line[1]}: {line[5]} {before} at the mark, {after} at the end, "
                      f"{least} to {line[4]} more allowed")
                if not least <= after - before <= int(line[4]):
                    failures.append(f"carrier {line[1]}: {line[5]} rose by {after - before} "
                                    f"after the mark, {least} to {line[4]} allowed")
        if line[0] == "acq_trace":
            check_acq_trace(line, results, captures, failures)
        if line[0] == "stale_requests":
            check_stale_requests(line, test_dir, failures)
        if line[0] == "event_range":
            count = event_counts(results, line[2]).get(int(line[3]))
            low, high = int(line[4]), int(line[5])
            name = EVENT_NAMES.get(int(line[3]), line[3])
            print(f"carrier {line[1]}: {count} {name} events counted, {low} to {high} expected")
            if count is None or not low <= count <= high:
                failures.append(f"carrier {line[1]}: {count} {name} events, {low} to {high} "
                                "expected")
        if line[0] == "good_after":
            good, _, _ = placed_packets(results, line[1])
            after = [index for index in good if index >= int(line[2])]
            print(f"carrier {line[1]}: {len(after)} good packets from transmitted packet "
                  f"{line[2]} on, {line[3]} required")
            if len(after) < int(line[3]):
                failures.append(f"carrier {line[1]}: {len(after)} good packets from packet "
                                f"{line[2]} on, {line[3]} required")
    for line in model:
        failures.check = line[0]
        if line[0] == "event_record":
            counts = event_counts(results, line[2])
            if not counts:
                failures.append(f"carrier {line[1]}: events not counted")
            else:
                print(f"carrier {line[1]}: events " + ", ".join(
                    f"{EVENT_NAMES.get(bit, bit)} {count}" for bit, count in sorted(counts.items())
                    if count))

    cycles = next((int(line[1]) for line in results if line[0] == "cycles"), 0)
    timing = read_lines(os.path.join(test_dir, "sim.time"))
    if len(timing) == 2 and cycles:
        seconds = float(timing[1][0]) - float(timing[0][0])
        print(f"simulated {cycles} cycles in {seconds:.1f} s, {cycles / max(seconds, 1e-3):.0f} cycles/s")

    if failures:
        for name, value in captures.items():
            print(f"register {name} = 0x{value:08x}")
        failures.report()
        sys.exit(1)
    print(f"TEST PASSED {os.path.basename(os.path.normpath(test_dir))}")


if __name__ == "__main__":
    main()
