"""Timing and carrier recovery chain: bit-exact model and double-precision model."""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "timing"))
import carrier_model as cm  # noqa: E402
import timing_model as tm  # noqa: E402

EIGHT_COS, EIGHT_SIN = math.cos(math.pi / 8), math.sin(math.pi / 8)


def run_fixed(samples, tcfg, ccfg, preload, soft_width):
    """Bit-exact chain. Returns per-symbol results from carrier recovery."""
    timing = tm.TimingCarrier(tcfg["step"], tcfg["recip"], tcfg["kp"], tcfg["ki"], ccfg["modulation"])
    carrier = cm.CarrierContext(ccfg, soft_width)
    carrier.preload(preload)
    results = []
    for sample in samples:
        for mid, on_time in timing.push(sample):
            result = carrier.step(mid, on_time)
            if result["timing_error"] is not None:
                timing.external_error(result["timing_error"], result["locked"])
            results.append(result)
    return results


class FloatTiming:
    def __init__(self, tcfg, modulation):
        self.nominal = tcfg["step"] / 2 ** 23
        self.kp = tcfg["kp"] / 2 ** 16
        self.ki = tcfg["ki"] / 2 ** 20
        self.modulation = modulation
        self.eta = 0.0
        self.step = self.nominal
        self.integrator = 0.0
        self.window = [0j] * 3
        self.on_time_next = False
        self.pending_mid = 0j
        self.prev_on = 0j
        self.count = 0
        self.schedule = {}
        self.reserved = []

    @staticmethod
    def farrow(w, mu):
        xm1, x0, x1, x2 = w
        return (x0 + mu * ((6 * x1 - 3 * x0 - 2 * xm1 - x2)
                           + mu * (3 * (x1 + xm1 - 2 * x0) + mu * ((x2 - xm1) + 3 * (x0 - x1)))) / 6)

    def loop(self, error, closed=True):
        if not closed:
            return self.nominal - self.integrator
        self.integrator += self.ki * error
        return self.nominal - self.kp * error - self.integrator

    def push(self, sample):
        m = self.count
        self.count += 1
        if m in self.schedule:
            self.step = self.schedule.pop(m)
        window = self.window + [sample]
        self.window = window[1:]
        diff = self.eta - self.step
        strobes = []
        if diff < 0:
            strobes.append(self.eta / self.nominal)
            diff += 1.0
            if diff < 0:
                strobes.append((self.eta + 1.0) / self.nominal)
                diff += 1.0
        self.eta = diff
        items = []
        for mu in strobes:
            value = self.farrow(window, min(mu, 1.0))
            if not self.on_time_next:
                self.pending_mid = value
            else:
                items.append((self.pending_mid, value))
                if self.modulation == cm.OQPSK:
                    self.reserved.append(m + tm.LOOP_DELAY)
                else:
                    error = (self.pending_mid.real * (self.prev_on.real - value.real)
                             + self.pending_mid.imag * (self.prev_on.imag - value.imag))
                    self.schedule[m + tm.LOOP_DELAY] = self.loop(error)
                self.prev_on = value
            self.on_time_next = not self.on_time_next
        return items

    def external_error(self, error, locked):
        self.schedule[self.reserved.pop(0)] = self.loop(error, locked)


class FloatCarrier:
    def __init__(self, ccfg, preload):
        self.cfg = ccfg
        self.kp = ccfg["kp"] / 2 ** 16
        self.ki = ccfg["ki"] / 2 ** 22
        self.ref = ccfg["agc_reference"] / 2 ** 15
        self.phase = 0.0
        self.freq = preload / 2 ** 32
        if self.freq >= 0.5:
            self.freq -= 1.0
        self.gain = 1.0
        self.locked = False
        self.lock_sum = 0.0
        self.lock_count = 0
        self.have_prev = False
        self.prev_on = 0j
        self.prev_mid_q = 0.0

    def step(self, mid, on_time):
        cfg = self.cfg
        out = {"error_power": None, "signal_power": None, "timing_error": None}
        on_d = on_time * self.gain * np.exp(-2j * math.pi * self.phase)
        mid_d = mid * self.gain * np.exp(-2j * math.pi * (self.phase - self.freq / 2))
        modulation = cfg["modulation"]
        if modulation == cm.OQPSK:
            decide = self.have_prev
            d_i, d_q = self.prev_on.real, mid_d.imag
            out["timing_error"] = (mid_d.real * (self.prev_on.real - on_d.real)
                                   + self.prev_on.imag * (self.prev_mid_q - mid_d.imag))
        else:
            decide = True
            d_i, d_q = on_d.real, on_d.imag
        phase_next = self.phase + self.freq
        if decide:
            s_i = 1 if d_i >= 0 else -1
            s_q = 1 if d_q >= 0 else -1
            if modulation == cm.BPSK:
                error, amplitude = d_q * s_i, abs(d_i)
                metric = abs(d_i) - abs(d_q)
            elif modulation == cm.PSK8:
                major = abs(d_i) >= abs(d_q)
                point = complex(s_i * (EIGHT_COS if major else EIGHT_SIN),
                                s_q * (EIGHT_SIN if major else EIGHT_COS))
                projected = complex(d_i, d_q) * point.conjugate()
                error, amplitude = projected.imag, projected.real
                metric = amplitude - 5 * abs(error)
            else:
                error, amplitude = d_q * s_i - d_i * s_q, (abs(d_i) + abs(d_q)) / 2
                metric = 2 * min(abs(d_i), abs(d_q)) - max(abs(d_i), abs(d_q))
            self.freq += self.ki * error
            phase_next = self.phase + self.freq + self.kp * error
            self.gain += (self.ref - amplitude) / 2 ** cfg["agc_shift"]
            if modulation == cm.PSK8:
                ideal_i, ideal_q = self.ref * point.real, self.ref * point.imag
            else:
                ideal_i = self.ref * s_i
                ideal_q = 0.0 if modulation == cm.BPSK else self.ref * s_q
            out["error_power"] = (d_i - ideal_i) ** 2 + (d_q - ideal_q) ** 2
            out["signal_power"] = ideal_i ** 2 + ideal_q ** 2
            self.lock_sum += metric
            self.lock_count += 1
            if self.lock_count == 1 << cfg["lock_window_log2"]:
                mean = self.lock_sum / self.lock_count
                threshold = cfg["lock_threshold"] / 2 ** 15
                if self.locked and mean < threshold / 2:
                    self.locked = False
                elif not self.locked and mean >= threshold:
                    self.locked = True
                self.lock_sum, self.lock_count = 0.0, 0
        self.phase = phase_next
        self.prev_on = on_d
        self.prev_mid_q = mid_d.imag
        self.have_prev = True
        out["locked"] = self.locked
        return out


def run_float(signal, tcfg, ccfg, preload):
    """Double-precision chain on the unquantized matched-filter output."""
    timing = FloatTiming(tcfg, ccfg["modulation"])
    carrier = FloatCarrier(ccfg, preload)
    results = []
    for sample in signal:
        for mid, on_time in timing.push(sample):
            result = carrier.step(mid, on_time)
            if result["timing_error"] is not None:
                timing.external_error(result["timing_error"], result["locked"])
            results.append(result)
    return results
