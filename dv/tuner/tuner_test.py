# =============================================================================
# tuner_test.py : stimulus, reference comparison and SFDR for svk_tuner
# =============================================================================
"""Usage: tuner_test.py generate|check SCENARIO BUILD_DIR [options]

Scenarios: exact, restart, gain, sfdr. generate writes stimulus and event
files (and sim_args, one line of plusargs per simulation run); check reads
the simulation output and prints TEST PASSED or TEST FAILED."""

import argparse
import json
import os
import sys

import numpy as np
import scipy.signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tuner_model  # noqa: E402

WORD = 1 << 32
SETTLE_OUTPUTS = 8
FFT_POINTS = 16384
SFDR_TARGET_DBC = 90.0
KAISER_BETA = 16.0
TONE_EXCLUSION_BINS = 12


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write_stimulus(path, valid, sample_i, sample_q):
    words = (valid.astype(np.int64) << 32) | ((sample_i & 0xFFFF) << 16) | (sample_q & 0xFFFF)
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(map("{:09x}".format, words.tolist())))
        handle.write("\n")


def write_events(path, events):
    with open(path, "w", encoding="ascii") as handle:
        for cycle, carrier, enable, restart, word, ratio in sorted(events, key=lambda e: e[0]):
            handle.write("%d %d %d %d %08x %d\n" % (cycle, carrier, enable, restart,
                                                     word & 0xFFFFFFFF, ratio))


def read_outputs(path):
    with open(path, encoding="ascii") as handle:
        fields = np.fromstring(handle.read(), dtype=np.int64, sep=" ").reshape(-1, 4)
    return [tuple(row) for row in fields.tolist()]


def save_run(directory, name, valid, sample_i, sample_q, events, cycles, params):
    write_stimulus(os.path.join(directory, name + "_stimulus.txt"), valid, sample_i, sample_q)
    write_events(os.path.join(directory, name + "_events.txt"), events)
    np.savez(os.path.join(directory, name + "_inputs.npz"), valid=valid, sample_i=sample_i,
             sample_q=sample_q)
    with open(os.path.join(directory, name + "_run.json"), "w", encoding="ascii") as handle:
        json.dump({"events": events, "cycles": cycles, **params}, handle)
    with open(os.path.join(directory, "sim_args"), "a", encoding="ascii") as handle:
        handle.write("+stimulus=%s +events=%s +output=%s +cycles=%d\n" % (
            os.path.join(directory, name + "_stimulus.txt"),
            os.path.join(directory, name + "_events.txt"),
            os.path.join(directory, name + "_output.txt"), cycles))


def load_run(directory, name):
    with open(os.path.join(directory, name + "_run.json"), encoding="ascii") as handle:
        run = json.load(handle)
    inputs = np.load(os.path.join(directory, name + "_inputs.npz"))
    outputs = read_outputs(os.path.join(directory, name + "_output.txt"))
    return run, inputs, outputs


def expected_outputs(run, inputs, num_carriers, input_width):
    events = [tuple(e) for e in run["events"]]
    return tuner_model.run(inputs["valid"], inputs["sample_i"], inputs["sample_q"], events,
                           num_carriers, input_width, run["cycles"])


def fail(reason):
    print("TEST FAILED " + reason)
    sys.exit(1)


def compare(name, actual, expected):
    if actual == expected:
        print("%s: %d outputs match the model" % (name, len(actual)))
        return
    for index, (got, want) in enumerate(zip(actual, expected)):
        if got != want:
            fail("%s: output %d is %s, model gives %s" % (name, index, got, want))
    fail("%s: %d outputs, model gives %d" % (name, len(actual), len(expected)))


# -----------------------------------------------------------------------------
# Stimulus building blocks
# -----------------------------------------------------------------------------
def valid_pattern(rng, cycles):
    """Bursts of full rate, random duty and idle gaps."""
    valid = np.zeros(cycles, dtype=bool)
    position = 0
    while position < cycles:
        kind = rng.integers(0, 4)
        length = int(rng.integers(20, 2000))
        end = min(cycles, position + length)
        if kind == 0:
            valid[position:end] = True
        elif kind == 1:
            valid[position:end] = rng.random(end - position) < 0.7
        elif kind == 2:
            valid[position:end] = rng.random(end - position) < 0.3
        else:
            valid[position:min(end, position + int(rng.integers(1, 60)))] = False
            valid[min(end, position + 60):end] = True
        position = end
    return valid


def noisy_tones(rng, cycles, input_width):
    limit = (1 << (input_width - 1)) - 1
    n = np.arange(cycles)
    signal = np.zeros(cycles, dtype=complex)
    for _ in range(3):
        frequency = rng.uniform(-0.5, 0.5)
        signal += rng.uniform(0.1, 0.3) * np.exp(2j * np.pi * frequency * n)
    signal += 0.08 * (rng.standard_normal(cycles) + 1j * rng.standard_normal(cycles))
    sample_i = np.clip(np.round(signal.real * limit), -limit - 1, limit).astype(np.int64)
    sample_q = np.clip(np.round(signal.imag * limit), -limit - 1, limit).astype(np.int64)
    # stretches at the rails
    for _ in range(8):
        start = int(rng.integers(0, cycles - 200))
        sample_i[start:start + 200] = rng.choice([-limit - 1, limit], 200)
        sample_q[start:start + 200] = rng.choice([-limit - 1, limit], 200)
    return sample_i, sample_q


def start_events(configs):
    return [[0, carrier, 1, 1, word, ratio] for carrier, (word, ratio) in enumerate(configs)]


def random_configs(rng, num_carriers):
    ratios = [2, 3, 4, 5, 7, 8, 13, 16, 31, 32, 33, 47, 63, 64, 2, 6]
    words = [0, 0x80000000, 0x40000000, 0xFFFFFFFF]
    configs = []
    for carrier in range(num_carriers):
        word = words[carrier] if carrier < len(words) else int(rng.integers(0, WORD))
        configs.append((word, ratios[carrier % len(ratios)]))
    return configs


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def generate_exact(directory, num_carriers, input_width):
    rng = np.random.default_rng(20231)
    cycles = 60000
    valid = valid_pattern(rng, cycles)
    sample_i, sample_q = noisy_tones(rng, cycles, input_width)
    configs = random_configs(rng, num_carriers)
    events = start_events(configs)
    # restarts with new parameters, one on a valid sample, two back to back
    for cycle in sorted(rng.choice(np.arange(1000, cycles - 1000), 12, replace=False)):
        carrier = int(rng.integers(0, num_carriers))
        events.append([int(cycle), carrier, 1, 1, int(rng.integers(0, WORD)),
                       int(rng.integers(2, 65))])
    last = num_carriers - 1
    events.append([20000, last, 1, 1, 0x12345678, 5])
    events.append([20001, last, 1, 1, 0x12345678, 5])
    # disable and enable with and without a restart
    events.append([25000, 1 % num_carriers, 0, 0, 0, 0])
    events.append([26000, 1 % num_carriers, 1, 1, 0x0F0F0F0F, 9])
    events.append([30000, 2 % num_carriers, 0, 0, 0, 0])
    events.append([30017, 2 % num_carriers, 1, 0, 0, 0])
    # reset in mid-traffic, carriers keep their state
    events.append([40000, -1, 6, 0, 0, 0])
    # restarts on the edges of the suppression window of chosen outputs: in
    # the output clock, one clock after it, and one clock after the sample
    edges = [(50000, 0), (52000, 1), (54000, -tuner_model.LATENCY + 1)]
    for window, shift in edges:
        planned = tuner_model.run(valid, sample_i, sample_q, [tuple(e) for e in events],
                                  num_carriers, input_width, cycles)
        cycle, carrier = next((row[0], row[1]) for row in planned if row[0] >= window)
        events.append([cycle + shift, carrier, 1, 1, int(rng.integers(0, WORD)),
                       int(rng.integers(2, 65))])
    save_run(directory, "exact", valid, sample_i, sample_q, events, cycles, {})


def generate_restart(directory, num_carriers, input_width):
    rng = np.random.default_rng(5077)
    cycles = 30000
    valid = valid_pattern(rng, cycles)
    sample_i, sample_q = noisy_tones(rng, cycles, input_width)
    configs = random_configs(rng, num_carriers)
    base = start_events(configs)
    target = 3 % num_carriers
    disturbed = base + [[9001, target, 1, 1, 0x2468ACE1, 11],
                        [15000, target, 1, 1, 0x13579BDF, 2],
                        [15500, target, 0, 0, 0, 0],
                        [16000, target, 1, 1, 0x13579BDF, 64]]
    save_run(directory, "steady", valid, sample_i, sample_q, base, cycles, {})
    save_run(directory, "disturbed", valid, sample_i, sample_q, disturbed, cycles,
             {"target": target})


def generate_gain(directory, num_carriers, input_width):
    rng = np.random.default_rng(7)
    limit = (1 << (input_width - 1)) - 1
    ratios = list(range(tuner_model.MIN_RATIO, tuner_model.MAX_RATIO + 1))
    groups = [ratios[i:i + num_carriers] for i in range(0, len(ratios), num_carriers)]
    levels = [(limit, 0), (-limit - 1, 0), (0, limit), (limit, -limit - 1),
              (12345 >> (16 - input_width), -777)]
    segments = []
    cycle = 0
    for level in levels:
        for group in groups:
            length = max(group) * 14 + 2 * tuner_model.LATENCY
            segments.append((cycle, length, group, level))
            cycle += length
    cycles = cycle
    valid = rng.random(cycles) < 0.8
    sample_i = np.zeros(cycles, dtype=np.int64)
    sample_q = np.zeros(cycles, dtype=np.int64)
    events = []
    for start, length, group, level in segments:
        sample_i[start:start + length] = level[0]
        sample_q[start:start + length] = level[1]
        for carrier in range(num_carriers):
            if carrier < len(group):
                events.append([start, carrier, 1, 1, 0, group[carrier]])
            else:
                events.append([start, carrier, 0, 0, 0, 0])
    save_run(directory, "gain", valid, sample_i, sample_q, events, cycles,
             {"segments": segments})


def read_sfdr_cases(path):
    runs = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if fields[0] == "tone":
                runs.append({"tone": float(fields[1]), "carriers": []})
            elif fields[0] == "carrier":
                runs[-1]["carriers"].append((int(fields[1]), float(fields[2])))
    return runs


def generate_sfdr(directory, num_carriers, input_width, cases):
    limit = (1 << (input_width - 1)) - 1
    for index, case in enumerate(read_sfdr_cases(cases)):
        tone_word = int(round(case["tone"] * WORD)) % WORD
        configs = []
        for ratio, offset in case["carriers"][:num_carriers]:
            nco_word = (tone_word - int(round(offset * WORD / ratio))) % WORD
            configs.append((nco_word, ratio))
        longest = max(ratio for _, ratio in configs)
        cycles = (FFT_POINTS + SETTLE_OUTPUTS + 2) * longest + tuner_model.LATENCY + 10
        phase = (np.arange(cycles, dtype=np.int64) * tone_word) % WORD
        angle = 2 * np.pi * phase / WORD
        sample_i = np.round(limit * np.cos(angle)).astype(np.int64)
        sample_q = np.round(limit * np.sin(angle)).astype(np.int64)
        valid = np.ones(cycles, dtype=bool)
        events = start_events(configs)
        save_run(directory, "sfdr%d" % index, valid, sample_i, sample_q, events, cycles,
                 {"offsets": [offset for _, offset in case["carriers"][:num_carriers]],
                  "tone": case["tone"]})


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_exact(directory, num_carriers, input_width):
    run, inputs, outputs = load_run(directory, "exact")
    expected = expected_outputs(run, inputs, num_carriers, input_width)
    carriers = {row[1] for row in expected}
    if len(carriers) < num_carriers:
        fail("exact: scenario leaves carriers without output")
    compare("exact", outputs, expected)


def check_restart(directory, num_carriers, input_width):
    steady_run, steady_inputs, steady = load_run(directory, "steady")
    disturbed_run, disturbed_inputs, disturbed = load_run(directory, "disturbed")
    target = disturbed_run["target"]
    compare("steady", steady, expected_outputs(steady_run, steady_inputs, num_carriers,
                                               input_width))
    compare("disturbed", disturbed, expected_outputs(disturbed_run, disturbed_inputs,
                                                     num_carriers, input_width))
    others_steady = [row for row in steady if row[1] != target]
    others_disturbed = [row for row in disturbed if row[1] != target]
    if others_steady != others_disturbed:
        fail("restart of carrier %d changed another carrier's output" % target)
    if [row for row in steady if row[1] == target] == [row for row in disturbed
                                                         if row[1] == target]:
        fail("restart of carrier %d had no effect" % target)
    print("restart: %d outputs of the other carriers identical" % len(others_steady))


def check_gain(directory, num_carriers, input_width):
    run, inputs, outputs = load_run(directory, "gain")
    compare("gain", outputs, expected_outputs(run, inputs, num_carriers, input_width))
    bound = max(abs(tuner_model.gain_error(r)) for r in range(2, 65))
    align = 16 - input_width
    worst = 0.0
    checked = set()
    for start, length, group, level in run["segments"]:
        # NCO at phase 0 gives cos = 131071 and sin = 0
        mixed_i = ((level[0] << align) * 131071 + (1 << 15)) >> 16
        mixed_q = ((level[1] << align) * 131071 + (1 << 15)) >> 16
        for carrier, ratio in enumerate(group):
            rows = [row for row in outputs if row[1] == carrier and start <= row[0] < start + length]
            if len(rows) < SETTLE_OUTPUTS + 2:
                fail("gain: R=%d produced %d outputs" % (ratio, len(rows)))
            for _, _, value_i, value_q in rows[5:]:
                for got, mixed in ((value_i, mixed_i), (value_q, mixed_q)):
                    # stated bound plus truncation (1/16 LSB) and output rounding
                    allowed = abs(mixed) * bound + 0.5625
                    error = abs(got - mixed)
                    if error > allowed:
                        fail("gain: R=%d gives %d for %d" % (ratio, got, mixed))
                    if mixed != 0:
                        worst = max(worst, error / abs(mixed))
            checked.add(ratio)
    if checked != set(range(2, 65)):
        fail("gain: ratios %s not checked" % sorted(set(range(2, 65)) - checked))
    print("gain: all 63 ratios within %.3g of unity plus 0.5625 LSB, worst measured %.3g"
          % (bound, worst))


def sfdr_dbc(values):
    window = scipy.signal.windows.kaiser(FFT_POINTS, KAISER_BETA)
    spectrum = np.abs(scipy.fft.fft(values * window))
    peak = int(np.argmax(spectrum))
    spurs = spectrum.copy()
    spurs[[(peak + k) % FFT_POINTS for k in range(-TONE_EXCLUSION_BINS, TONE_EXCLUSION_BINS + 1)]] = 0
    spur = int(np.argmax(spurs))
    offset = spur - FFT_POINTS if spur > FFT_POINTS // 2 else spur
    return 20 * np.log10(spectrum[peak] / spurs[spur]), peak, offset


def check_sfdr(directory, num_carriers, input_width, cases):
    worst = None
    for index in range(len(read_sfdr_cases(cases))):
        with open(os.path.join(directory, "sfdr%d_run.json" % index), encoding="ascii") as handle:
            run = json.load(handle)
        with open(os.path.join(directory, "sfdr%d_output.txt" % index), encoding="ascii") as handle:
            outputs = np.fromstring(handle.read(), dtype=np.int64, sep=" ").reshape(-1, 4)
        for carrier, offset in enumerate(run["offsets"]):
            rows = outputs[outputs[:, 1] == carrier]
            if len(rows) < SETTLE_OUTPUTS + FFT_POINTS:
                fail("sfdr: carrier %d gave %d outputs" % (carrier, len(rows)))
            rows = rows[SETTLE_OUTPUTS:SETTLE_OUTPUTS + FFT_POINTS]
            values = rows[:, 2] + 1j * rows[:, 3]
            sfdr, peak, spur = sfdr_dbc(values)
            ratio = run["events"][carrier][5]
            expected_peak = int(round(offset * FFT_POINTS)) % FFT_POINTS
            if abs(peak - expected_peak) > 1:
                fail("sfdr: carrier %d tone in bin %d, expected %d" % (carrier, peak, expected_peak))
            print("sfdr: run %d carrier %2d R=%2d tone %+.4f of output rate: %6.1f dBc "
                  "(worst spur at bin %d)" % (index, carrier, ratio, offset, sfdr, spur))
            if worst is None or sfdr < worst[0]:
                worst = (sfdr, index, carrier, ratio)
    print("sfdr: worst %.1f dBc (run %d, carrier %d, R=%d), Kaiser window beta %.0f, "
          "%d points" % (worst + (KAISER_BETA, FFT_POINTS)))
    if worst[0] < SFDR_TARGET_DBC:
        fail("sfdr %.1f dBc below %.0f dBc" % (worst[0], SFDR_TARGET_DBC))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["generate", "check"])
    parser.add_argument("scenario", choices=["exact", "restart", "gain", "sfdr"])
    parser.add_argument("directory")
    parser.add_argument("--carriers", type=int, default=16)
    parser.add_argument("--input-width", type=int, default=14)
    parser.add_argument("--cases", default="dv/tests/cases/tuner_sfdr.txt")
    args = parser.parse_args()
    os.makedirs(args.directory, exist_ok=True)
    extra = (args.cases,) if args.scenario == "sfdr" else ()
    if args.action == "generate":
        sim_args = os.path.join(args.directory, "sim_args")
        if os.path.exists(sim_args):
            os.remove(sim_args)
        globals()["generate_" + args.scenario](args.directory, args.carriers,
                                              args.input_width, *extra)
    else:
        globals()["check_" + args.scenario](args.directory, args.carriers, args.input_width,
                                           *extra)
        print("TEST PASSED tuner_%s" % args.scenario)


if __name__ == "__main__":
    main()
