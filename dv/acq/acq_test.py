#!/usr/bin/env python3
# ============================================================================
# acq_test.py : svk_acq test cases, stimulus and verdict
# ============================================================================
"""Writes the command file and expected results of one case, or checks a run."""

import argparse
import json
import os
import sys

import numpy as np

import acq_model

MODULATION_CODE = {"bpsk": 0, "qpsk": 1, "oqpsk": 2, "8psk": 3}
SYMBOL_RATE = 8.0e6
# Es/N0 14 dB of the 8PSK cases, as the transmitter's Eb/N0
EBN0_8PSK = 14.0 - 10.0 * np.log10(3.0)
PERIOD = 9
EXTRA_ITEMS = 16
# Clocks from a result to the preload's use in carrier recovery, as the testbench plays it
APPLY_CLOCKS = 10


class Scenario:
    """Command writer that tracks epochs and the expected results."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.expected = []
        self.epoch = [0] * 16
        self.enable = [False] * 16
        self.config = {}
        self.jobs = None

    def mark(self, text):
        self.lines.append("M " + text)

    def configure(self, carrier, modulation, frames, settle):
        self.config[carrier] = (modulation, frames, settle)
        self.lines.append("C %d %d %d %d" % (carrier, MODULATION_CODE[modulation], frames, settle))

    def state(self, carrier, enable, restart):
        if restart:
            self.epoch[carrier] = (self.epoch[carrier] + 1) % 4
        self.enable[carrier] = enable
        self.lines.append("S %d %d %d %d" % (carrier, int(enable), self.epoch[carrier], int(restart)))

    def request(self, carriers, sources=("regs",)):
        """Request of the carriers from each named source in the same clock."""
        mask = 0
        for carrier in carriers:
            mask |= 1 << carrier
        masks = [mask if name in sources else 0 for name in ("regs", "carrier", "resolver")]
        self.lines.append("R %x %x %x" % tuple(masks))

    def stale_request(self, carriers, sources=("carrier", "resolver")):
        """Requests with the preload parity before the carrier's last preload."""
        mask = 0
        for carrier in carriers:
            mask |= 1 << carrier
        masks = [mask if name in sources else 0 for name in ("carrier", "resolver")]
        self.lines.append("O %x %x" % tuple(masks))

    def preload_delay(self, clocks):
        self.lines.append("P %d" % clocks)

    def idle(self, clocks):
        self.lines.append("T %d" % clocks)

    def reset(self, clocks):
        self.lines.append("X %d" % clocks)

    def wait_job(self, carrier):
        self.lines.append("B %d" % carrier)

    def wait_results(self):
        """Waits for the last expected result and for carrier recovery to apply it."""
        self.lines.append("W %d" % len(self.expected))
        self.lines.append("T %d" % (APPLY_CLOCKS + 2))

    def filler(self, served, count, protected=()):
        """Items of other carriers, and stale items of the served and protected ones."""
        for _ in range(count):
            carrier = int(self.rng.integers(0, 16))
            epoch = self.epoch[carrier]
            if carrier == served or carrier in protected:
                epoch = (epoch + 1 + int(self.rng.integers(0, 3))) % 4
            values = self.rng.integers(-32768, 32768, 4)
            self.lines.append("I %d %d %d %d %d %d 0" % (carrier, epoch, *values))

    def stream(self, carrier, items, period=PERIOD):
        """Items of the served carrier every period clocks, with filler between.
        Some slots present an item of the carrier that the sink does not take."""
        for row in items:
            self.lines.append("I %d %d %d %d %d %d 0" % (carrier, self.epoch[carrier], *row))
            others = int(self.rng.integers(0, period))
            self.filler(carrier, others)
            if period - 1 - others > 0 and self.rng.random() < 0.1:
                values = self.rng.integers(-32768, 32768, 4)
                self.lines.append("N %d %d %d %d %d %d 0" % (carrier, self.epoch[carrier], *values))
                others += 1
            if period - 1 - others > 0:
                self.lines.append("T %d" % (period - 1 - others))

    def job(self, carrier, offset, ebn0, seed, label, exact=True, count=None, gains=None,
            amplitude=7000.0, spike=None, period=PERIOD):
        """Streams a job from its start and records the expected result.

        gains scales the items of each frame, so that frames get different block
        exponents. spike (item, factor) scales one item.
        """
        modulation, frames, settle = self.config[carrier]
        frames = min(max(frames, 1), 16)
        needed = settle + frames * acq_model.POINTS + 1
        if ebn0 is None:
            items = acq_model.tone(count or needed + EXTRA_ITEMS, offset, amplitude=amplitude)
        else:
            items = acq_model.transmit(modulation, count or needed + EXTRA_ITEMS, offset, ebn0, seed,
                                       amplitude=amplitude)
        for frame, gain in enumerate(gains or []):
            window = slice(settle + frame * acq_model.POINTS, settle + (frame + 1) * acq_model.POINTS + 1)
            items[window] = np.clip(np.round(items[window] * gain), -32768, 32767).astype(np.int64)
        if spike is not None:
            items[spike[0]] = np.clip(items[spike[0]] * spike[1], -32768, 32767)
        self.wait_job(carrier)
        if count is not None and count < needed:
            self.stream(carrier, items, period)
            return
        self.stream(carrier, items, period)
        model = acq_model.job(items, modulation, frames, settle)
        self.expected.append({
            "label": label,
            "carrier": carrier,
            "epoch": self.epoch[carrier],
            "modulation": modulation,
            "offset": offset,
            "true_bin": acq_model.bins_per_offset(modulation) * offset,
            "bin": model["bin"] if exact else None,
            "frequency": model["frequency"] if exact else None,
            "correlation": model["correlation"] if exact else None,
            "accumulator": [int(value) for value in model["accumulator"]] if exact else None,
        })
        self.wait_results()

    def write(self, directory):
        with open(os.path.join(directory, "stimulus.txt"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(os.path.join(directory, "expected.json"), "w") as handle:
            json.dump(self.expected, handle, indent=1)
        if self.jobs is not None:
            with open(os.path.join(directory, "jobs.json"), "w") as handle:
                json.dump({str(carrier): count for carrier, count in self.jobs.items()}, handle)


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def case_target(scenario):
    """The documents' case: 8 Msym/s, 50 kHz, Eb/N0 8 dB, 1,024 points."""
    offset = 50.0e3 / SYMBOL_RATE
    scenario.configure(5, "qpsk", 1, 32)
    scenario.state(5, True, False)
    scenario.request([5])
    scenario.job(5, offset, 8.0, 101, "target K=1")
    scenario.configure(5, "qpsk", 2, 0)
    scenario.state(5, True, True)
    scenario.job(5, offset, 8.0, 102, "target K=2")


def case_sweep(scenario):
    """Offsets up to Rs/8 on both sides of the fold, OQPSK, and the square law."""
    bin_width = 1.0 / 4096
    qpsk = [0.125, -0.125, 0.125 - 0.5 * bin_width, -0.125 + 0.5 * bin_width,
            0.125 - 1.6 * bin_width, -0.125 + 1.6 * bin_width, 0.125 - 3.0 * bin_width,
            -0.125 + 3.0 * bin_width, 0.09, -0.031, 0.0]
    carrier = 9
    for index, offset in enumerate(qpsk):
        scenario.configure(carrier, "qpsk", 0 if offset == 0.0 else 1, 4)
        scenario.state(carrier, True, True)
        scenario.job(carrier, offset, 8.0, 200 + index, "qpsk %+.5f" % offset)
    scenario.configure(carrier, "qpsk", 2, 4)
    scenario.state(carrier, True, True)
    scenario.job(carrier, -0.1248, 8.0, 211, "qpsk -0.12480 louder frame 1", gains=[0.25, 1.0])
    for index, offset in enumerate([0.125, -0.1, 0.06]):
        scenario.configure(carrier, "oqpsk", 1, 4)
        scenario.state(carrier, True, True)
        scenario.job(carrier, offset, 8.0, 300 + index, "oqpsk %+.5f" % offset)
    scenario.configure(carrier, "qpsk", 16, 0)
    scenario.state(carrier, True, True)
    scenario.job(carrier, 37.0 / 4096, None, 0, "tone K=16 full scale", amplitude=32000.0)
    scenario.configure(carrier, "qpsk", 1, 0)
    scenario.state(carrier, True, True)
    scenario.job(carrier, 0.0, None, 0, "zero input, all bins tie", amplitude=0.0)
    for index, offset in enumerate([0.125, -0.125, 0.07, -0.2]):
        scenario.configure(carrier, "bpsk", 2 if index == 0 else 1, 4)
        scenario.state(carrier, True, True)
        scenario.job(carrier, offset, 8.0, 400 + index, "bpsk %+.5f" % offset)


def case_control(scenario):
    """Restart, disable and reset in mid-acquisition, collapsed requests, round robin."""
    offset = 50.0e3 / SYMBOL_RATE
    for carrier in (3, 7, 12):
        scenario.configure(carrier, "qpsk", 1, 8)
        scenario.state(carrier, True, False)
    scenario.configure(3, "qpsk", 2, 8)

    scenario.mark(" requests of 3 and 7 together, 3 served first, 7 requested again")
    scenario.request([3, 7])
    scenario.idle(3)
    scenario.request([7])
    scenario.request([7])
    scenario.job(3, 0.05, 8.0, 501, "aborted", count=400)

    scenario.mark(" restart of 3 in mid-acquisition, 7 served next")
    scenario.state(3, True, True)
    scenario.wait_job(7)
    scenario.request([7])
    scenario.job(7, offset, 8.0, 502, "carrier 7")

    scenario.mark(" 3 again after its restart, K = 2")
    scenario.job(3, -0.07, 8.0, 503, "carrier 3 after restart")

    scenario.mark(" disable of 12 during the transform of its first frame, then 3")
    scenario.configure(12, "qpsk", 2, 8)
    scenario.request([12])
    scenario.job(12, 0.02, 8.0, 504, "aborted", count=8 + acq_model.POINTS + 60)
    scenario.configure(3, "bpsk", 1, 0)
    scenario.request([3])
    scenario.state(12, False, False)
    scenario.job(3, 0.11, 8.0, 505, "carrier 3 bpsk")

    scenario.mark(" reset in mid-acquisition, then 7")
    scenario.request([7, 12])
    scenario.job(7, 0.01, 8.0, 506, "aborted", count=300)
    scenario.reset(3)
    scenario.filler(7, 5)
    scenario.request([7])
    scenario.job(7, -0.118, 8.0, 507, "carrier 7 after reset")

    scenario.mark(" block exponents that differ between frames, K = 4")
    scenario.configure(7, "qpsk", 4, 3)
    scenario.request([7])
    scenario.job(7, 0.04, 8.0, 508, "carrier 7 gain steps", gains=[1.0, 0.2, 4.0, 0.05])

    scenario.mark(" one item at 30 times the level of the others")
    scenario.configure(7, "qpsk", 1, 3)
    scenario.request([7])
    scenario.job(7, -0.052, 8.0, 509, "carrier 7 outlier", amplitude=1000.0, spike=(300, 30.0))

    scenario.mark(" items every third clock, K = 2")
    scenario.configure(7, "qpsk", 2, 3)
    scenario.request([7])
    scenario.job(7, 0.071, 8.0, 510, "carrier 7 every 3 clocks", period=3)
    scenario.idle(50)


def case_random(scenario):
    """Three carriers streaming, requests, restarts, disables and a reset at random times.

    Every result must lie within one bin of its carrier's offset. After a last
    request of every carrier and a quiet period, each carrier must have been served.
    """
    rng = scenario.rng
    carriers = {2: ("qpsk", 0.031), 6: ("bpsk", -0.083), 11: ("oqpsk", 0.094)}
    sources = {c: acq_model.transmit(mod, 40000, offset, 8.0, 600 + c) for c, (mod, offset) in carriers.items()}
    cursor = {c: 0 for c in carriers}

    def restart(carrier, enable):
        modulation = carriers[carrier][0]
        scenario.configure(carrier, modulation, int(rng.integers(1, 3)), int(rng.integers(0, 20)))
        scenario.state(carrier, enable, True)

    def slot(events):
        """Nine clocks: one item of each enabled carrier, filler, and maybe one event."""
        used = 0
        for carrier in carriers:
            if scenario.enable[carrier]:
                row = sources[carrier][cursor[carrier]]
                cursor[carrier] += 1
                scenario.lines.append("I %d %d %d %d %d %d 0" % (carrier, scenario.epoch[carrier], *row))
                used += 1
        others = int(rng.integers(0, 3))
        scenario.filler(-1, others, protected=carriers)
        used += others
        if events:
            draw = rng.random()
            carrier = int(rng.choice(list(carriers)))
            if draw < 0.003:
                scenario.request([c for c in carriers if rng.random() < 0.6])
                used += 1
            elif draw < 0.0038:
                restart(carrier, scenario.enable[carrier])
                used += 1
            elif draw < 0.0043 and scenario.enable[carrier]:
                scenario.state(carrier, False, False)
                used += 1
            elif draw < 0.0063 and not scenario.enable[carrier]:
                restart(carrier, True)
                used += 1
        scenario.idle(max(0, PERIOD - used))

    for carrier in carriers:
        restart(carrier, True)
    for index in range(15000):
        slot(True)
        if index == 7000:
            scenario.mark(" reset")
            scenario.reset(4)
    for carrier in carriers:
        if not scenario.enable[carrier]:
            restart(carrier, True)
    scenario.mark(" final")
    scenario.request(list(carriers))
    for _ in range(6000):
        slot(False)
    for carrier, (modulation, offset) in carriers.items():
        scenario.expected.append({"label": "random", "carrier": carrier, "modulation": modulation,
                                  "true_bin": acq_model.bins_per_offset(modulation) * offset})


def check_random(directory, expected):
    true_bin = {want["carrier"]: want["true_bin"] for want in expected}
    final = None
    served = {carrier: 0 for carrier in true_bin}
    failures = []
    count = 0
    tb_errors = None
    with open(os.path.join(directory, "results.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "M" and fields[2:] == ["final"]:
                final = int(fields[1])
            elif fields[0] == "R":
                cycle, carrier, _, bin_value, _ = (int(value) for value in fields[1:])
                count += 1
                if carrier not in true_bin:
                    failures.append("result for carrier %d, never enabled" % carrier)
                    continue
                if abs(bin_value - true_bin[carrier]) > 1.0:
                    failures.append("carrier %d: bin %d, offset at %.2f" % (carrier, bin_value, true_bin[carrier]))
                if final is not None and cycle > final:
                    served[carrier] += 1
            elif fields[0] == "E":
                tb_errors = int(fields[2])
    print("random: %d results, after the final request %s" % (count, served))
    if tb_errors is None:
        failures.append("testbench did not finish")
    elif tb_errors:
        failures.append("%d testbench errors" % tb_errors)
    if final is None:
        failures.append("final mark missing")
    for carrier, number in served.items():
        if number not in (1, 2):
            failures.append("carrier %d served %d times after the final request" % (carrier, number))
    if count < 8:
        failures.append("only %d results" % count)
    if failures:
        print("TEST FAILED " + "; ".join(failures))
        return 1
    print("TEST PASSED %d acquisitions under random events" % count)
    return 0


def case_merge(scenario):
    """One request outstanding per carrier until carrier recovery applies its preload."""
    carrier = 4
    scenario.jobs = {carrier: 4}
    scenario.configure(carrier, "qpsk", 1, 8)
    scenario.state(carrier, True, False)
    scenario.preload_delay(600)

    scenario.mark(" request from the registers")
    scenario.request([carrier])
    scenario.job(carrier, 0.021, 8.0, 701, "first")

    scenario.mark(" window")
    scenario.request([carrier], sources=("resolver",))
    scenario.idle(20)
    scenario.request([carrier], sources=("carrier",))
    scenario.idle(20)
    scenario.request([carrier], sources=("regs", "carrier", "resolver"))
    filler = acq_model.transmit("qpsk", 1200, 0.021, 8.0, 702)
    scenario.stream(carrier, filler)
    scenario.idle(2500)

    scenario.mark(" after")
    scenario.request([carrier], sources=("resolver",))
    scenario.idle(3)
    scenario.request([carrier], sources=("carrier",))
    scenario.job(carrier, -0.043, 8.0, 703, "resolver request after the preload")

    scenario.mark(" restart while the preload is outstanding")
    scenario.request([carrier], sources=("carrier",))
    scenario.state(carrier, True, True)
    scenario.job(carrier, 0.065, 8.0, 704, "restart")

    scenario.mark(" all three sources in one clock")
    scenario.preload_delay(APPLY_CLOCKS)
    scenario.idle(700)
    scenario.request([carrier], sources=("regs", "carrier", "resolver"))
    scenario.job(carrier, -0.09, 8.0, 705, "three sources")
    scenario.idle(50)


def case_stale(scenario):
    """Requests of symbols issued before the carrier's last preload start no job."""
    carrier = 6
    scenario.jobs = {carrier: 4}
    scenario.configure(carrier, "qpsk", 1, 8)
    scenario.state(carrier, True, False)
    scenario.preload_delay(600)

    scenario.mark(" first job")
    scenario.request([carrier])
    scenario.job(carrier, 0.031, 8.0, 711, "first")

    scenario.mark(" old parity after the preload")
    scenario.idle(700)
    scenario.stale_request([carrier], sources=("resolver",))
    scenario.idle(20)
    scenario.stale_request([carrier], sources=("carrier",))
    scenario.idle(20)
    scenario.stale_request([carrier])
    filler = acq_model.transmit("qpsk", 1200, 0.021, 8.0, 712)
    scenario.stream(carrier, filler)
    scenario.idle(2500)

    scenario.mark(" current parity")
    scenario.request([carrier], sources=("resolver",))
    scenario.job(carrier, -0.052, 8.0, 713, "resolver request, current parity")

    scenario.mark(" old parity, then a restart")
    scenario.idle(700)
    scenario.stale_request([carrier], sources=("resolver",))
    scenario.idle(20)
    scenario.state(carrier, True, True)
    scenario.job(carrier, 0.077, 8.0, 714, "restart")

    scenario.mark(" old parity after the restart and preload, then current")
    scenario.idle(700)
    scenario.stale_request([carrier])
    scenario.stream(carrier, filler)
    scenario.idle(2500)
    scenario.request([carrier], sources=("carrier",))
    scenario.job(carrier, -0.11, 8.0, 715, "carrier request, current parity")
    scenario.idle(50)


def case_8psk_target(scenario):
    """8PSK at 8 Msym/s, Es/N0 14 dB, 1,024 points, K = 4."""
    offset = 50.0e3 / SYMBOL_RATE
    scenario.configure(5, "8psk", 4, 32)
    scenario.state(5, True, False)
    scenario.request([5])
    scenario.job(5, offset, EBN0_8PSK, 111, "8psk target K=4")
    scenario.configure(5, "8psk", 4, 0)
    scenario.state(5, True, True)
    scenario.job(5, -offset, EBN0_8PSK, 112, "8psk target K=4 negative")


def case_8psk_sweep(scenario):
    """8PSK offsets up to Rs/16 and just inside both sides of the fold, K = 4."""
    bin_width = 1.0 / 8192
    fold = 0.0625
    offsets = [fold, -fold]
    for inside in (0.5, 1.6, 3.0):
        offsets += [fold - inside * bin_width, -fold + inside * bin_width]
    offsets += [0.041, -0.017, 0.0]
    carrier = 9
    for index, offset in enumerate(offsets):
        scenario.configure(carrier, "8psk", 4, 4)
        scenario.state(carrier, True, True)
        scenario.job(carrier, offset, EBN0_8PSK, 800 + index, "8psk %+.6f" % offset)
    scenario.configure(carrier, "8psk", 4, 0)
    scenario.state(carrier, True, True)
    scenario.job(carrier, 0.031, EBN0_8PSK, 820, "8psk gain steps", gains=[1.0, 0.1, 3.0, 0.02])
    scenario.configure(carrier, "8psk", 16, 0)
    scenario.state(carrier, True, True)
    scenario.job(carrier, 37.0 / 8192, None, 0, "8psk tone K=16 full scale", amplitude=32000.0)
    scenario.configure(carrier, "8psk", 4, 0)
    scenario.state(carrier, True, True)
    scenario.job(carrier, 0.0, None, 0, "8psk zero input, all bins tie", amplitude=0.0)


CASES = {"target": case_target, "sweep": case_sweep, "control": case_control, "random": case_random,
         "merge": case_merge, "stale": case_stale, "8psk_target": case_8psk_target,
         "8psk_sweep": case_8psk_sweep}


# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
def check(directory):
    with open(os.path.join(directory, "expected.json")) as handle:
        expected = json.load(handle)
    if expected and expected[0]["label"] == "random":
        return check_random(directory, expected)
    got = []
    spectra = []
    correlations = []
    tb_errors = None
    with open(os.path.join(directory, "results.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "R":
                got.append([int(value) for value in fields[1:]])
            elif fields and fields[0] == "A":
                spectra.append([int(value) for value in fields[1:]])
            elif fields and fields[0] == "K":
                correlations.append(int(fields[1]))
            elif fields and fields[0] == "E":
                tb_errors = int(fields[2])
    failures = []
    if tb_errors is None:
        failures.append("testbench did not finish")
    elif tb_errors:
        failures.append("%d testbench errors" % tb_errors)
    jobs_path = os.path.join(directory, "jobs.json")
    if os.path.exists(jobs_path):
        with open(jobs_path) as handle:
            jobs = {int(carrier): count for carrier, count in json.load(handle).items()}
        started = {carrier: 0 for carrier in jobs}
        with open(os.path.join(directory, "results.txt")) as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] == "J" and int(fields[2]) in started:
                    started[int(fields[2])] += 1
        print("job starts %s, expected %s" % (started, jobs))
        for carrier, count in jobs.items():
            if started[carrier] != count:
                failures.append("carrier %d: %d jobs started, expected %d" % (carrier, started[carrier], count))
    if len(got) != len(expected):
        failures.append("%d results, expected %d" % (len(got), len(expected)))
    if len(spectra) != len(got) or len(correlations) != len(got):
        failures.append("accumulator dumps do not match the results")
    for want, result, spectrum, correlation in zip(expected, got, spectra, correlations):
        cycle, carrier, epoch, bin_value, frequency = result
        error_bins = bin_value - want["true_bin"]
        rs = SYMBOL_RATE
        resolution = rs / acq_model.bins_per_offset(want["modulation"])
        print("%-26s carrier %2d bin %5d model %5s true %9.2f error %+6.2f bins (%+8.0f Hz at 8 Msym/s)"
              % (want["label"], carrier, bin_value, want["bin"], want["true_bin"], error_bins,
                 bin_value * resolution - want["offset"] * rs))
        if carrier != want["carrier"] or epoch != want["epoch"]:
            failures.append("%s: carrier %d epoch %d, expected %d %d"
                            % (want["label"], carrier, epoch, want["carrier"], want["epoch"]))
        if want["bin"] is not None and (bin_value != want["bin"] or frequency != want["frequency"]):
            failures.append("%s: bin %d word %08x, model %d %08x"
                            % (want["label"], bin_value, frequency, want["bin"], want["frequency"]))
        if want["accumulator"] is not None:
            wrong = [p for p in range(acq_model.POINTS) if spectrum[p] != want["accumulator"][p]]
            if wrong:
                failures.append("%s: %d accumulator words differ from the model, first at position %d"
                                % (want["label"], len(wrong), wrong[0]))
            if correlation != want["correlation"]:
                failures.append("%s: correlation %d, model %d" % (want["label"], correlation, want["correlation"]))
        if abs(error_bins) > 1.0:
            failures.append("%s: estimate %d is %.2f bins from the offset" % (want["label"], bin_value, error_bins))
    if failures:
        print("TEST FAILED " + "; ".join(failures))
        return 1
    print("TEST PASSED %d acquisitions" % len(got))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["generate", "check"])
    parser.add_argument("directory")
    parser.add_argument("--case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.action == "check":
        return check(args.directory)
    scenario = Scenario(args.seed)
    CASES[args.case](scenario)
    scenario.write(args.directory)
    return 0


if __name__ == "__main__":
    sys.exit(main())
