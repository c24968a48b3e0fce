#!/usr/bin/env python3
# ============================================================================
# burst_study.py : design study of the burst detector and estimators
# ============================================================================
"""Double-precision study of the burst detector, its threshold, the
estimators and the carrier loop hand-off, and a comparison of the
fixed-point detector and estimators with the double-precision ones. It is a
design study and checks nothing; its figures are quoted in the burst mode
chapter of the specification."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "scripts"))
import burst_sequences  # noqa: E402

OVERSAMPLE = 16
SPAN = 12
IDLE = 70
UNIQUE = 64
TAIL = 32
PAYLOAD = 40
MARGIN = 18
LAGS = (1, 8, 32)
PHASE_BLOCKS = 4
FIRST_TAIL = 15

SIGNS = np.array(burst_sequences.signs(), dtype=float)
PREAMBLE = SIGNS[:UNIQUE]
TAIL_SIGNS = SIGNS[UNIQUE:UNIQUE + TAIL]


def rrc(u, rolloff):
    x = np.asarray(u, dtype=float)
    a = rolloff
    with np.errstate(divide="ignore", invalid="ignore"):
        out = ((np.sin(np.pi * x * (1 - a)) + 4 * a * x * np.cos(np.pi * x * (1 + a)))
               / (np.pi * x * (1 - (4 * a * x) ** 2)))
    out = np.where(np.abs(x) < 1e-9, 1 - a + 4 * a / np.pi, out)
    edge = np.abs(np.abs(x) - 1 / (4 * a)) < 1e-9
    edge_value = (a / np.sqrt(2)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
    return np.where(edge, edge_value, out)


def pulse(rolloff, points):
    taps = rrc(np.arange(-SPAN * points, SPAN * points + 1) / points, rolloff)
    return taps / np.sqrt(np.sum(taps ** 2))


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------

def constellation(modulation):
    if modulation == "BPSK":
        return np.array([1.0 + 0j, -1.0 + 0j]), 0.0
    if modulation == "QPSK":
        points = np.exp(1j * (np.pi / 4 + np.pi / 2 * np.arange(4)))
        return points, np.pi / 4
    points = np.exp(1j * (np.pi / 8 + np.pi / 4 * np.arange(8)))
    return points, np.pi / 8


def burst_waveform(rng, count, esn0_db, modulation, rolloff, offsets, idle_data=False,
                   payload=PAYLOAD):
    """Matched-filter output at OVERSAMPLE points a symbol for `count` bursts,
    with its delay and the carrier phase at the start."""
    points, angle = constellation(modulation)
    symbols_total = IDLE + UNIQUE + TAIL + payload + MARGIN
    symbols = np.zeros((count, symbols_total), dtype=complex)
    if idle_data:
        symbols[:, :IDLE] = rng.choice(points, size=(count, IDLE))
    symbols[:, IDLE:IDLE + UNIQUE + TAIL] = SIGNS[None, :] * np.exp(1j * angle)
    start = IDLE + UNIQUE + TAIL
    symbols[:, start:start + payload] = rng.choice(points, size=(count, payload))

    taps = pulse(rolloff, OVERSAMPLE)
    length = symbols_total * OVERSAMPLE
    size = 1 << int(np.ceil(np.log2(length + 2 * len(taps))))
    upsampled = np.zeros((count, length), dtype=complex)
    upsampled[:, ::OVERSAMPLE] = symbols
    taps_f = np.fft.fft(taps, size)
    shaped = np.fft.ifft(np.fft.fft(upsampled, size, axis=1) * taps_f, axis=1)
    n = np.arange(size)
    phase0 = rng.uniform(0, 2 * np.pi, size=count)
    shaped *= np.exp(1j * (2 * np.pi * offsets[:, None] * n[None, :] / OVERSAMPLE + phase0[:, None]))
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    shaped += sigma * (rng.standard_normal(shaped.shape) + 1j * rng.standard_normal(shaped.shape))
    filtered = np.fft.ifft(np.fft.fft(shaped, axis=1) * taps_f, axis=1)
    # carrier phase at symbol time t is phase0 + 2 pi f (t + SPAN)
    return filtered, 2 * SPAN * OVERSAMPLE, phase0, symbols


def burst_interpolants(rng, count, esn0_db, modulation, rolloff, offsets, timing,
                       idle_data=False):
    """Interpolants x[b, i] at times timing[b] + i / 2 symbols, and the time of
    the last unique-word symbol."""
    filtered, delay, phase0, _ = burst_waveform(rng, count, esn0_db, modulation, rolloff,
                                                offsets, idle_data)
    symbols_total = IDLE + UNIQUE + TAIL + PAYLOAD + MARGIN
    steps = np.round(timing * OVERSAMPLE).astype(int)
    interpolants_total = 2 * (symbols_total - 2)
    index = delay + steps[:, None] + (OVERSAMPLE // 2) * np.arange(interpolants_total)[None, :]
    x = np.take_along_axis(filtered, index, axis=1)
    return x, steps / OVERSAMPLE, IDLE + UNIQUE - 1, phase0


def noise_interpolants(rng, count, symbols, rolloff):
    """Matched-filter noise at half-symbol spacing, unit variance."""
    taps = pulse(rolloff, 2)
    white = (rng.standard_normal((count, 2 * symbols + len(taps)))
             + 1j * rng.standard_normal((count, 2 * symbols + len(taps)))) / np.sqrt(2)
    size = 1 << int(np.ceil(np.log2(white.shape[1] + len(taps))))
    out = np.fft.ifft(np.fft.fft(white, size, axis=1) * np.fft.fft(taps, size), axis=1)
    return out[:, len(taps):len(taps) + 2 * symbols]


def data_interpolants(rng, rows, symbols, esn0_db, modulation, rolloff):
    """Matched-filter interpolants at half-symbol spacing of continuous random
    data, one carrier offset within plus and minus Rs/16 and one timing offset
    a row. esn0_db None leaves the noise out."""
    points, _ = constellation(modulation)
    taps = pulse(rolloff, OVERSAMPLE)
    length = (symbols + 2 * SPAN) * OVERSAMPLE
    size = 1 << int(np.ceil(np.log2(length + 2 * len(taps))))
    upsampled = np.zeros((rows, length), dtype=complex)
    upsampled[:, ::OVERSAMPLE] = rng.choice(points, size=(rows, symbols + 2 * SPAN))
    taps_f = np.fft.fft(taps, size)
    shaped = np.fft.ifft(np.fft.fft(upsampled, size, axis=1) * taps_f, axis=1)
    offsets = rng.uniform(-1 / 16, 1 / 16, size=rows)
    n = np.arange(size)
    shaped *= np.exp(1j * (2 * np.pi * offsets[:, None] * n[None, :] / OVERSAMPLE
                           + rng.uniform(0, 2 * np.pi, size=rows)[:, None]))
    if esn0_db is not None:
        sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
        shaped += sigma * (rng.standard_normal(shaped.shape) + 1j * rng.standard_normal(shaped.shape))
    filtered = np.fft.ifft(np.fft.fft(shaped, axis=1) * taps_f, axis=1)
    steps = rng.integers(0, OVERSAMPLE, size=rows)
    index = (2 * SPAN * OVERSAMPLE + steps[:, None]
             + (OVERSAMPLE // 2) * np.arange(2 * symbols)[None, :])
    return np.take_along_axis(filtered, index, axis=1)


# ----------------------------------------------------------------------------
# Detector
# ----------------------------------------------------------------------------

def windows(x):
    """Lag-1 correlation C(i) and product power S(i), the sum of the squared
    magnitudes of the 63 products, of the same-phase window of 64
    interpolants ending at interpolant i (NaN where the window is not full)."""
    count, total = x.shape
    reference = PREAMBLE[1:] * PREAMBLE[:-1]
    correlation = np.full((count, total), np.nan + 0j)
    power = np.full((count, total), np.nan)
    for parity in (0, 1):
        phase = x[:, parity::2]
        products = phase[:, 1:] * np.conj(phase[:, :-1])
        view = np.lib.stride_tricks.sliding_window_view(products, UNIQUE - 1, axis=1)
        c = view @ reference
        s = np.lib.stride_tricks.sliding_window_view(np.abs(products) ** 2, UNIQUE - 1, axis=1).sum(axis=2)
        positions = parity + 2 * np.arange(UNIQUE - 1, phase.shape[1])
        correlation[:, positions] = c
        power[:, positions] = s
    return correlation, power


def statistics(correlation, product_power, combined=True):
    """Pair power |C(i) + C(i-1)|^2 and the detection statistic, that power over
    the product power of both windows."""
    if combined:
        pair = correlation + np.roll(correlation, 1, axis=1)
        pair_power = product_power + np.roll(product_power, 1, axis=1)
    else:
        pair, pair_power = correlation, product_power
    power = np.abs(pair) ** 2
    ratio = power / pair_power
    ratio[:, :2 * UNIQUE + 1] = np.nan
    power[:, :2 * UNIQUE + 1] = np.nan
    return power, ratio


def first_detection(power, ratio, threshold, start=0):
    """First local maximum of the pair power above the threshold, with a
    look-ahead of one interpolant. Returns -1 where none."""
    previous = np.roll(power, 1, axis=1)
    following = np.roll(power, -1, axis=1)
    with np.errstate(invalid="ignore"):
        hit = (ratio >= threshold) & (power > previous) & (power >= following)
    hit[:, :start] = False
    hit[:, -1] = False
    found = hit.any(axis=1)
    return np.where(found, hit.argmax(axis=1), -1)


def local_maxima(power, ratio, threshold):
    previous = np.roll(power, 1, axis=1)
    following = np.roll(power, -1, axis=1)
    with np.errstate(invalid="ignore"):
        hit = (ratio >= threshold) & (power > previous) & (power >= following)
    hit[:, -1] = False
    return hit


# ----------------------------------------------------------------------------
# Estimators
# ----------------------------------------------------------------------------

def lag_correlation(window, lag):
    reference = PREAMBLE[lag:] * PREAMBLE[:-lag]
    return np.sum(reference * window[:, lag:] * np.conj(window[:, :-lag]), axis=1)


def wrap(value):
    return (value + 0.5) % 1.0 - 0.5


def estimate(x, correlation, product_power, detected, modulation):
    """Estimates of a detected burst. Times in symbols, frequency in cycles a
    symbol, phase in cycles."""
    rows = np.arange(x.shape[0])
    later = detected
    earlier = detected - 1
    pick = np.abs(correlation[rows, later]) >= np.abs(correlation[rows, earlier])
    centre = np.where(pick, later, earlier)
    below = np.sqrt(np.abs(correlation[rows, centre - 1]))
    peak = np.sqrt(np.abs(correlation[rows, centre]))
    above = np.sqrt(np.abs(correlation[rows, centre + 1]))
    curvature = 2 * peak - below - above
    fraction = -0.25 * (above - below) / curvature
    fraction = np.clip(fraction, -0.25, 0.25)
    peak_value = peak + (above - below) ** 2 / (8 * curvature)

    index = centre[:, None] - 2 * np.arange(UNIQUE - 1, -1, -1)[None, :]
    window = np.take_along_axis(x, index, axis=1)

    angles = {lag: np.angle(lag_correlation(window, lag)) / (2 * np.pi) for lag in LAGS}
    unwrapped = angles[1]
    previous_lag = 1
    for lag in LAGS[1:]:
        guess = unwrapped * lag / previous_lag
        unwrapped = guess + wrap(angles[lag] - guess)
        previous_lag = lag
    frequency = unwrapped / LAGS[-1]

    _, angle = constellation(modulation)
    # blocks of four symbols summed coherently, each turned by the frequency
    # estimate to symbol 63, then summed
    total = np.zeros(x.shape[0], dtype=complex)
    for block in range(PHASE_BLOCKS):
        last_symbol = UNIQUE - 1 - 4 * block
        part = window[:, last_symbol - 3:last_symbol + 1] * PREAMBLE[None, last_symbol - 3:last_symbol + 1]
        total += np.sum(part, axis=1) * np.exp(2j * np.pi * frequency * (1.5 + 4 * block))
    phase = np.angle(total) / (2 * np.pi) - angle / (2 * np.pi)
    phase = wrap(phase - frequency * fraction)

    signal = peak_value ** 2 / (UNIQUE - 1)
    noise = np.mean(np.abs(window) ** 2, axis=1) - peak ** 2 / (UNIQUE - 1)
    return dict(centre=centre, fraction=fraction, frequency=frequency,
                phase=phase, signal=signal, noise=noise)


# ----------------------------------------------------------------------------
# Studies
# ----------------------------------------------------------------------------

def false_detections(rng, symbols, rolloff, thresholds, combined=True):
    chunk = 50_000
    counts = np.zeros(len(thresholds), dtype=int)
    peaks = []
    done = 0
    while done < symbols:
        batch = min(chunk * 8, symbols - done)
        rows = batch // chunk
        x = noise_interpolants(rng, rows, chunk + UNIQUE, rolloff)
        correlation, product_power = windows(x)
        power, ratio = statistics(correlation, product_power, combined)
        hit = local_maxima(power, ratio, min(thresholds))
        peaks.append(ratio[hit])
        done += rows * chunk
    peaks = np.concatenate(peaks)
    for j, threshold in enumerate(thresholds):
        counts[j] = np.sum(peaks >= threshold)
    return counts, np.sort(peaks)[::-1][:12]


def data_detections(rng, symbols, esn0_db, modulation, rolloff, thresholds):
    """Local maxima of the pair statistic above each threshold on continuous
    data, with every window full."""
    chunk = 40_000
    rows = 4
    peaks = []
    done = 0
    while done < symbols:
        x = data_interpolants(rng, rows, chunk + UNIQUE, esn0_db, modulation, rolloff)
        correlation, product_power = windows(x)
        power, ratio = statistics(correlation, product_power)
        peaks.append(ratio[local_maxima(power, ratio, min(thresholds))])
        done += rows * chunk
    peaks = np.concatenate(peaks)
    return [int(np.sum(peaks >= threshold)) for threshold in thresholds], done


def detection_run(rng, count, esn0_db, modulation, rolloff, threshold, timing=None,
                  idle_data=False, combined=True):
    offsets = rng.uniform(-1 / 16, 1 / 16, size=count)
    if timing is None:
        timing = rng.integers(0, OVERSAMPLE, size=count) / OVERSAMPLE
    else:
        timing = np.full(count, timing)
    x, timing, last, phase0 = burst_interpolants(rng, count, esn0_db, modulation, rolloff,
                                                 offsets, timing, idle_data)
    correlation, product_power = windows(x)
    power, ratio = statistics(correlation, product_power, combined)
    detected = first_detection(power, ratio, threshold)
    ok = detected > 0
    result = dict(count=count, missed=int(np.sum(~ok)))
    if not ok.any():
        return result
    rows = np.where(ok)[0]
    est = estimate(x[rows], correlation[rows], product_power[rows], detected[rows], modulation)
    centre_time = timing[rows] + est["centre"] / 2
    timing_error = centre_time - est["fraction"] - last
    wrong = np.abs(timing_error) >= 0.5
    result["missed"] += int(np.sum(wrong))
    good = ~wrong
    if not good.any():
        return result
    result["timing_rms"] = float(np.sqrt(np.mean(timing_error[good] ** 2)))
    result["timing_mean"] = float(np.mean(timing_error[good]))
    frequency_error = est["frequency"][good] - offsets[rows][good]
    result["frequency_rms"] = float(np.sqrt(np.mean(frequency_error ** 2)))
    result["frequency_max"] = float(np.max(np.abs(frequency_error)))
    true_phase = phase0[rows] / (2 * np.pi) + offsets[rows] * (last + SPAN)
    phase_error = wrap(est["phase"] - true_phase)[good]
    result["phase_rms"] = float(np.sqrt(np.mean(phase_error ** 2)))
    es = 1.0
    n0 = 10 ** (-esn0_db / 10)
    result["signal_mean"] = float(np.mean(est["signal"][good]) / es)
    result["noise_mean"] = float(np.mean(est["noise"][good]) / n0)
    result["noise_ratio_spread"] = float(np.std(est["noise"][good] / n0))
    return result


def loop_constants(bandwidth, damping=0.7071):
    """Proportional and integral gains per symbol for a noise bandwidth B_L T,
    as the reference model sets its loops."""
    theta = bandwidth / (damping + 1 / (4 * damping))
    denominator = 1 + 2 * damping * theta + theta ** 2
    return 4 * damping * theta / denominator, 4 * theta ** 2 / denominator


def raised_cosine(u, rolloff):
    x = np.asarray(u, dtype=float)
    with np.errstate(divide="ignore", invalid="ignore"):
        out = np.sinc(x) * np.cos(np.pi * rolloff * x) / (1 - (2 * rolloff * x) ** 2)
    edge = np.abs(np.abs(x) - 1 / (2 * rolloff)) < 1e-9
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * rolloff)), out)


def sector(modulation):
    return {"BPSK": np.pi, "QPSK": np.pi / 2, "8PSK": np.pi / 4}[modulation]


def linear_peak(frequency_error, phase_error, burst, own, gear, first_tail, symbols):
    """Peak phase error over the payload of a noise-free linear loop started at
    tail symbol first_tail with the given errors (cycles a symbol, radians)."""
    phase = phase_error
    frequency = 2 * np.pi * frequency_error
    peak = 0.0
    for position in range(first_tail, TAIL + symbols):
        k1, k2 = burst if position < TAIL + gear else own
        if position >= TAIL:
            peak = max(peak, abs(phase))
        frequency -= k2 * phase
        phase += frequency - k1 * phase
    return peak


def handoff_run(rng, count, esn0_db, modulation, rolloff, threshold, burst_bandwidth,
                own_bandwidth, gear, payload, first_tail, ideal=False):
    """Detects bursts on the oversampled channel, then runs the carrier loop at
    symbol level over the tail and payload from the estimates, with the
    sampling instants fixed at the timing estimate."""
    offsets = rng.uniform(-1 / 16, 1 / 16, size=count)
    timing = rng.integers(0, OVERSAMPLE, size=count) / OVERSAMPLE
    points, angle = constellation(modulation)
    x, timing, last, phase0 = burst_interpolants(rng, count, esn0_db, modulation, rolloff,
                                                 offsets, timing)
    correlation, product_power = windows(x)
    power, ratio = statistics(correlation, product_power)
    detected = first_detection(power, ratio, threshold)
    rows = np.where(detected > 0)[0]
    est = estimate(x[rows], correlation[rows], product_power[rows], detected[rows], modulation)
    timing_error = timing[rows] + est["centre"] / 2 - est["fraction"] - last
    keep = np.abs(timing_error) < 0.5
    rows, timing_error = rows[keep], timing_error[keep]
    est = {key: value[keep] for key, value in est.items()}
    bursts = len(rows)

    span = 8
    sent = np.concatenate([np.broadcast_to(SIGNS * np.exp(1j * angle), (bursts, UNIQUE + TAIL)),
                           rng.choice(points, size=(bursts, payload))], axis=1)
    taps = raised_cosine(np.arange(-span, span + 1)[None, :] + timing_error[:, None], rolloff)
    length = TAIL + payload
    received = np.zeros((bursts, length), dtype=complex)
    for m in range(-span, span + 1):
        source = np.arange(UNIQUE, UNIQUE + length) - m
        valid = (source >= 0) & (source < sent.shape[1])
        received[:, valid] += taps[:, m + span, None] * sent[:, source[valid]]
    times = last + 1 + np.arange(length)
    truth = phase0[rows, None] + 2 * np.pi * offsets[rows, None] * (times[None, :] + SPAN + timing_error[:, None])
    received *= np.exp(1j * truth)
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    received += sigma * (rng.standard_normal(received.shape) + 1j * rng.standard_normal(received.shape))

    burst_gains = loop_constants(burst_bandwidth) if np.isscalar(burst_bandwidth) else burst_bandwidth
    own_gains = loop_constants(own_bandwidth) if np.isscalar(own_bandwidth) else own_bandwidth
    amplitude = np.sqrt(np.maximum(est["signal"], 1e-6))
    if ideal in (True, "frequency"):
        est["frequency"] = offsets[rows]
    if ideal in (True, "phase"):
        est["phase"] = phase0[rows] / (2 * np.pi) + offsets[rows] * (last + SPAN)
    phase = 2 * np.pi * (est["phase"] + est["frequency"] * (first_tail + 1))
    phase -= 2 * np.pi * np.round((phase - truth[:, first_tail]) / (2 * np.pi))
    frequency = 2 * np.pi * est["frequency"]
    peak = np.zeros(bursts)
    worst_step = sector(modulation) / 2
    crossed = np.zeros(bursts, dtype=bool)
    first_cross = np.full(bursts, -1)
    for position in range(first_tail, length):
        y = received[:, position] * np.exp(-1j * phase) / amplitude
        if position < TAIL:
            reference = np.full(bursts, TAIL_SIGNS[position] * np.exp(1j * angle))
        else:
            reference = points[np.argmin(np.abs(y[:, None] - points[None, :]), axis=1)]
        k1, k2 = burst_gains if position < TAIL + gear else own_gains
        error = np.imag(y * np.conj(reference))
        difference = phase - truth[:, position]
        if position >= TAIL:
            peak = np.maximum(peak, np.abs(difference))
            new = (np.abs(difference) > worst_step) & ~crossed
            first_cross[new] = position
            crossed |= new
        frequency += k2 * error
        phase += frequency + k1 * error
    final = difference
    slips = np.round(final / sector(modulation)) != 0
    return dict(bursts=bursts, slips=int(np.sum(slips)), crossed=int(np.sum(crossed)),
                first_cross=first_cross[crossed],
                peak_p99=float(np.degrees(np.percentile(peak, 99))),
                peak_max=float(np.degrees(np.max(peak))),
                frequency_rms=float(np.sqrt(np.mean((est["frequency"] - offsets[rows]) ** 2))),
                phase_rms=float(np.degrees(2 * np.pi * np.sqrt(np.mean(
                    wrap(est["phase"] - phase0[rows] / (2 * np.pi) - offsets[rows] * (last + SPAN)) ** 2)))))


def handoff(rng, args):
    """Hand-off rule figures and the noisy hand-off runs of 16-packet bursts."""
    cases = (("BPSK", 4.0, "1/2", 52_236), ("QPSK", 4.0, "1/2", 26_118), ("8PSK", 12.0, "2/3", 13_059))
    burst, own, gear = args.burst_bandwidth, 0.005, 512
    for modulation, esn0, rate, payload in cases:
        if args.modulation and modulation != args.modulation:
            continue
        stats = [detection_run(rng, 2000, esn0, modulation, 0.35, args.threshold) for _ in range(2)]
        sigma_f = rms(stats, "frequency_rms")
        sigma_p = 2 * np.pi * rms(stats, "phase_rms")
        quarter = np.degrees(sector(modulation)) / 4
        print(f"{modulation} {esn0:.0f} dB: frequency RMS {100 * sigma_f:.4f}% of Rs, phase RMS "
              f"{np.degrees(sigma_p):.2f} degrees, quarter sector {quarter:.2f} degrees", flush=True)
        for bandwidth in (0.005, 0.0075, 0.01, 0.013):
            peak = np.degrees(linear_peak(3 * sigma_f, 3 * sigma_p, loop_constants(bandwidth),
                                          loop_constants(own), gear, FIRST_TAIL, 2000))
            frequency_only = np.degrees(linear_peak(3 * sigma_f, 0.0, loop_constants(bandwidth),
                                                    loop_constants(own), gear, FIRST_TAIL, 2000))
            print(f"  linear, burst B_L T {bandwidth:.4f}, own {own}, gear {gear}: peak from payload 0 "
                  f"{peak:.2f} degrees (frequency error alone {frequency_only:.2f})", flush=True)
        if args.bursts == 0:
            continue
        total = dict(bursts=0, slips=0, crossed=0, peak_max=0.0)
        p99 = []
        for _ in range(max(1, args.bursts // 250)):
            result = handoff_run(rng, 250, esn0, modulation, 0.35, args.threshold, burst,
                                 own, gear, payload, FIRST_TAIL, ideal=args.exact_preloads)
            for key in ("bursts", "slips", "crossed"):
                total[key] += result[key]
            total["peak_max"] = max(total["peak_max"], result["peak_max"])
            p99.append(result["peak_p99"])
        label = "exact preloads" if args.exact_preloads else "estimated preloads"
        print(f"  noisy, {label}, burst B_L T {burst}, own {own}, gear {gear}, rate {rate}, "
              f"{payload} payload symbols: {total['bursts']} bursts, {total['slips']} ending rotated, "
              f"{total['crossed']} crossing half a sector, peak phase error 99th percentile "
              f"{np.mean(p99):.1f}, largest {total['peak_max']:.1f} degrees", flush=True)


# ----------------------------------------------------------------------------
# Fixed point, as the burst mode chapter states it
# ----------------------------------------------------------------------------

ALPHA = burst_sequences.cordic_angles()
CONSTANTS = burst_sequences.estimator_constants()
GAIN_K = burst_sequences.cordic_gain()


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


INPUT_SHIFT = 4
PRODUCT_SHIFT = 10
PRODUCT_BITS = 13


def product(a, b):
    """a times the conjugate of b, floored and limited to PRODUCT_BITS a rail."""
    real = (a[0] * b[0] + a[1] * b[1]) >> PRODUCT_SHIFT
    imag = (a[1] * b[0] - a[0] * b[1]) >> PRODUCT_SHIFT
    return sat(real, PRODUCT_BITS), sat(imag, PRODUCT_BITS)


def group_shift(vectors, even=False):
    largest = max(max(abs(v[0]), abs(v[1])) for v in vectors)
    if largest == 0:
        return 0
    shift = 0
    while all(-(1 << 20) <= (c << (shift + 1)) < (1 << 20) for v in vectors for c in v):
        shift += 1
    if even and shift % 2:
        shift -= 1
    return shift


def arctangent(vector, shift):
    x, y = vector[0] << shift, vector[1] << shift
    if x == 0 and y == 0:
        return 0, 0
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << 19
    for j in range(18):
        if y >= 0:
            x, y, angle = x + (y >> j), y - (x >> j), angle + ALPHA[j]
        else:
            x, y, angle = x - (y >> j), y + (x >> j), angle - ALPHA[j]
    return signed(angle, 20), x


def reciprocal(value, bits=16):
    zeros = bits - value.bit_length()
    mantissa = (value << zeros) >> (bits - 16)
    index = (mantissa >> 9) & 63
    seed = round(2 ** 16 / (1 + (index + 0.5) / 64))
    correction = ((1 << 32) - mantissa * seed) >> 15
    return zeros, (seed * correction) >> 16


def scaled(value, exponent):
    return value << exponent if exponent >= 0 else value >> -exponent


def fixed_estimate(interpolants, counts, modulation, reference, threshold):
    """Detection and estimates of one burst from 16-bit interpolants."""
    x = [(int(np.floor(v.real)) >> INPUT_SHIFT, int(np.floor(v.imag)) >> INPUT_SHIFT) for v in interpolants]
    reference_d = [int(v) for v in PREAMBLE[1:] * PREAMBLE[:-1]]
    windows_x = {0: [(0, 0)] * UNIQUE, 1: [(0, 0)] * UNIQUE}
    windows_z = {0: [(0, 0)] * (UNIQUE - 1), 1: [(0, 0)] * (UNIQUE - 1)}
    power_s = {0: 0, 1: 0}
    history, snapshots = [], []
    for i, value in enumerate(x):
        phase = i % 2
        new = product(value, windows_x[phase][-1])
        out = windows_z[phase][0]
        windows_z[phase] = windows_z[phase][1:] + [new]
        windows_x[phase] = windows_x[phase][1:] + [value]
        power_s[phase] += new[0] ** 2 + new[1] ** 2 - out[0] ** 2 - out[1] ** 2
        c = (sum(d * z[0] for d, z in zip(reference_d, windows_z[phase])),
             sum(d * z[1] for d, z in zip(reference_d, windows_z[phase])))
        previous = history[-1] if history else ((0, 0), 0, 0)
        pair = (c[0] + previous[0][0], c[1] + previous[0][1])
        pair_power = pair[0] ** 2 + pair[1] ** 2
        pair_s = power_s[phase] + previous[1]
        history.append((c, power_s[phase], pair_power, pair_s))
        snapshots.append(list(windows_x[phase]))
        if i >= 2:
            candidate = i - 1
            c_power, c_sum = history[candidate][2], history[candidate][3]
            if (256 * c_power >= threshold * c_sum and c_power > history[candidate - 1][2]
                    and c_power >= pair_power):
                return finish(history, snapshots, counts, candidate, modulation, reference)
    return None


def finish(history, snapshots, counts, detected, modulation, reference):
    magnitude = lambda v: v[0] ** 2 + v[1] ** 2
    centre = detected if magnitude(history[detected][0]) >= magnitude(history[detected - 1][0]) else detected - 1
    window = snapshots[centre]
    lag = {}
    for L in (8, 32):
        terms = [product(window[k], window[k - L]) for k in range(L, UNIQUE)]
        signs = [int(PREAMBLE[k] * PREAMBLE[k - L]) for k in range(L, UNIQUE)]
        lag[L] = (sum(s * t[0] for s, t in zip(signs, terms)), sum(s * t[1] for s, t in zip(signs, terms)))
    blocks = []
    for m in range(4):
        ks = range(60 - 4 * m, 64 - 4 * m)
        blocks.append((sum(int(PREAMBLE[k]) * window[k][0] for k in ks),
                       sum(int(PREAMBLE[k]) * window[k][1] for k in ks)))
    energy = sum(v[0] ** 2 + v[1] ** 2 for v in window)

    group = [history[centre - 1][0], history[centre][0], history[centre + 1][0]]
    shift = group_shift(group, even=True)
    (_, m_below), (phi1, m_centre), (_, m_above) = [arctangent(v, shift) for v in group]
    phi8, _ = arctangent(lag[8], group_shift([lag[8]]))
    phi32, _ = arctangent(lag[32], group_shift([lag[32]]))
    wrap20 = lambda v: ((v + (1 << 19)) % (1 << 20)) - (1 << 19)
    u8 = 8 * phi1 + wrap20(phi8 - 8 * phi1)
    u32 = 4 * u8 + wrap20(phi32 - 4 * u8)
    frequency_word = (u32 << 7) % (1 << 32)

    roots = [math_isqrt(256 * m) for m in (m_below, m_centre, m_above)]
    curvature = 2 * roots[1] - roots[0] - roots[2]
    difference = roots[2] - roots[0]
    if curvature <= 0:
        delta, peak = 0, roots[1]
    else:
        zeros, inverse = reciprocal(curvature)
        delta = max(-16384, min(16384, -scaled(difference * inverse, zeros - 17)))
        peak = min(roots[1] + scaled(difference ** 2 * inverse, zeros - 34), 65535)

    total = [0, 0]
    for m, h in enumerate((3, 11, 19, 27)):
        angle_m = scaled(h * u32, -6) % (1 << 20)
        index = angle_m >> 10
        cos_k = round(16384 * np.cos(2 * np.pi * (index + 0.5) / 1024))
        sin_k = round(16384 * np.sin(2 * np.pi * (index + 0.5) / 1024))
        re, im = blocks[m]
        total[0] += (re * cos_k - im * sin_k + (1 << 13)) >> 14
        total[1] += (im * cos_k + re * sin_k + (1 << 13)) >> 14
    theta_v, _ = arctangent(tuple(total), group_shift([tuple(total)]))
    theta0 = {"BPSK": 0, "QPSK": 1 << 17, "8PSK": 1 << 16}[modulation]
    theta63 = (theta_v - theta0 - scaled(delta * u32, -21)) % (1 << 20)

    qpsk = modulation == "QPSK"
    gamma = CONSTANTS["GAMMA_2" if qpsk else "GAMMA_1"]
    psi = CONSTANTS["PSI_2" if qpsk else "PSI_1"]
    zeros, inverse = reciprocal(max(peak, 1))
    gain = max(0, min((1 << 24) - 1, scaled(reference * gamma * inverse, zeros + shift // 2 - 27)))
    noise64 = max(0, energy - scaled(m_centre * CONSTANTS["LAMBDA"], -(shift + 16)))
    noise = min(scaled(reference * math_isqrt(noise64) * psi * inverse, zeros + shift // 2 - 46), 65535)
    return dict(centre=centre, count=counts[centre], delta=delta, frequency=frequency_word,
                phase=theta63 << 12, gain=gain, noise=noise)


def math_isqrt(value):
    import math
    return math.isqrt(value)


def fixed_check(rng, args):
    """Fixed-point estimates of the chapter against the double-precision ones."""
    for modulation, esn0, level in (("QPSK", 4.0, 0.3), ("QPSK", 4.0, 0.075), ("QPSK", 4.0, 0.025),
                                    ("8PSK", 12.0, 0.075), ("QPSK", 20.0, 0.3)):
        count = args.bursts
        offsets = rng.uniform(-1 / 16, 1 / 16, size=count)
        timing = rng.integers(0, OVERSAMPLE, size=count) / OVERSAMPLE
        x, timing, last, phase0 = burst_interpolants(rng, count, esn0, modulation, 0.35, offsets, timing)
        correlation, product_power = windows(x)
        power, ratio = statistics(correlation, product_power)
        detected = first_detection(power, ratio, args.threshold)
        scale = level * 2 ** 15
        reference = 0x4000
        errors = {"centre": 0, "frequency": [], "delta": [], "phase": [], "gain": [], "noise": []}
        done = 0
        for b in range(count):
            if detected[b] <= 0:
                continue
            est = estimate(x[b:b + 1], correlation[b:b + 1], product_power[b:b + 1], detected[b:b + 1], modulation)
            start = detected[b] - 2 * UNIQUE - 8
            samples = np.round(x[b, start:detected[b] + 2] * scale)
            samples = np.clip(samples.real, -32768, 32767) + 1j * np.clip(samples.imag, -32768, 32767)
            result = fixed_estimate(samples, list(range(start, detected[b] + 2)), modulation, reference,
                                    int(round(args.threshold * 256)))
            if result is None:
                continue
            done += 1
            errors["centre"] += (start + result["centre"]) != est["centre"][0]
            errors["frequency"].append(signed(result["frequency"], 32) / 2 ** 32 - est["frequency"][0])
            fixed_centre = (start + result["centre"]) / 2 - result["delta"] / 2 ** 16
            errors["delta"].append(fixed_centre - (est["centre"][0] / 2 - est["fraction"][0]))
            errors["phase"].append(wrap(result["phase"] / 2 ** 32 - est["phase"][0]))
            radius = np.sqrt(est["signal"][0]) * scale
            target = reference * (np.sqrt(2) if modulation == "QPSK" else 1)
            errors["gain"].append(result["gain"] / 2 ** 20 / (target / radius) - 1)
            c_m = np.sqrt(2 / np.pi) if modulation == "QPSK" else np.sqrt(1 / np.pi)
            expected = c_m * reference * np.sqrt(max(est["noise"][0], 0) / est["signal"][0])
            errors["noise"].append(result["noise"] / max(expected, 1) - 1)
        line = (f"{modulation} {esn0:.0f} dB, signal rail level {level} of full scale, {done} of {count} "
                f"bursts detected in fixed point, other centre {errors['centre']}")
        for key, unit, scale in (("frequency", "of Rs", 1), ("delta", "symbol (centre time)", 1),
                                 ("phase", "cycle", 1)):
            values = np.array(errors[key]) * scale
            line += f", {key} difference RMS {np.sqrt(np.mean(values ** 2)):.2e} {unit}"
        for key in ("gain", "noise"):
            values = np.array(errors[key])
            line += f", {key} ratio {1 + np.median(values):.4f} (median)"
        print(line, flush=True)


def rms(chunks, key):
    return float(np.sqrt(np.mean([c[key] ** 2 for c in chunks])))


def detection_summary(rng, bursts, esn0_db, modulation, threshold, timing=None, combined=True,
                      idle_data=False):
    chunks = []
    left = bursts
    while left > 0:
        number = min(2000, left)
        chunks.append(detection_run(rng, number, esn0_db, modulation, 0.35, threshold, timing,
                                    idle_data=idle_data, combined=combined))
        left -= number
    missed = sum(c["missed"] for c in chunks)
    line = f"missed {missed:4d} of {bursts}"
    if all("timing_rms" in c for c in chunks):
        line += (f", timing RMS {rms(chunks, 'timing_rms'):.4f} symbol"
                 f", frequency RMS {100 * rms(chunks, 'frequency_rms'):.4f}% of Rs"
                 f" (largest {100 * max(c['frequency_max'] for c in chunks):.3f}%)"
                 f", phase RMS {360 * rms(chunks, 'phase_rms'):.2f} degrees"
                 f", signal {np.mean([c['signal_mean'] for c in chunks]):.3f}"
                 f", noise {np.mean([c['noise_mean'] for c in chunks]):.2f} x N0")
    return line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--part", choices=["noise", "data", "detect", "estimators", "handoff", "fixed"], required=True)
    parser.add_argument("--bursts", type=int, default=10_000)
    parser.add_argument("--noise-symbols", type=int, default=20_000_000)
    parser.add_argument("--data-symbols", type=int, default=4_000_000)
    parser.add_argument("--threshold", type=float, default=20.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--burst-bandwidth", type=float, default=0.01)
    parser.add_argument("--modulation", default=None)
    parser.add_argument("--exact-preloads", action="store_true")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    if args.part == "noise":
        for combined, thresholds in ((True, [14, 16, 18, 20, 22, 24]), (False, [10, 12, 14, 16, 18])):
            counts, top = false_detections(rng, args.noise_symbols, 0.35, thresholds, combined)
            label = "pair" if combined else "single phase"
            print(f"noise only, {label} statistic, {args.noise_symbols:,} symbols")
            for threshold, number in zip(thresholds, counts):
                scaled = number * 2_000_000 / args.noise_symbols
                print(f"  threshold {threshold:5.1f}: {number:7d} maxima, {scaled:9.3f} per 2,000,000 symbols")
            print("  largest: " + " ".join(f"{v:.2f}" for v in top))

    if args.part == "data":
        thresholds = [20, 24, 28, 30, 32, 34, 36, 38, 40, 44, 48]
        cases = (("BPSK", 4.0), ("BPSK", 8.0), ("BPSK", 12.0), ("BPSK", 20.0), ("BPSK", None),
                 ("QPSK", 4.0), ("QPSK", 8.0), ("QPSK", 20.0), ("QPSK", None),
                 ("8PSK", 12.0), ("8PSK", 20.0), ("8PSK", None))
        for modulation, esn0 in cases:
            if args.modulation and modulation != args.modulation:
                continue
            counts, done = data_detections(rng, args.data_symbols, esn0, modulation, 0.35, thresholds)
            level = "noise-free" if esn0 is None else f"{esn0:.0f} dB"
            print(f"{modulation} data {level}, {done:,} symbols, local maxima per 2,000,000 symbols: "
                  + ", ".join(f"{t} {n * 2_000_000 / done:.2f} ({n})" for t, n in zip(thresholds, counts)),
                  flush=True)
        if args.modulation in (None, "BPSK") and args.bursts:
            for esn0 in (4.0, 5.0, 6.0, 7.0, 8.0):
                line = detection_summary(rng, args.bursts, esn0, "BPSK", 2 * args.threshold)
                print(f"BPSK {esn0:.0f} dB, whole symbol, threshold {2 * args.threshold:g}: {line}",
                      flush=True)

    if args.part == "detect":
        cases = (("whole symbol", None), ("quarter symbol", 0.25), ("half symbol", 0.5), ("on time", 0.0))
        for combined, thresholds in ((True, [18, 20, 22, 24]), (False, [12, 14, 16])):
            label = "pair" if combined else "single phase"
            for name, timing in cases:
                for threshold in thresholds:
                    line = detection_summary(rng, args.bursts, 4.0, "QPSK", threshold, timing, combined)
                    print(f"{label}, QPSK 4 dB, timing {name}, threshold {threshold}: {line}", flush=True)

    if args.part == "estimators":
        for modulation, esn0 in (("QPSK", 4.0), ("BPSK", 4.0), ("8PSK", 12.0), ("QPSK", 20.0)):
            line = detection_summary(rng, args.bursts, esn0, modulation, args.threshold)
            print(f"{modulation} {esn0:.0f} dB, whole symbol: {line}", flush=True)
        line = detection_summary(rng, args.bursts, 4.0, "QPSK", args.threshold, idle_data=True)
        print(f"QPSK 4 dB after data at zero guard: {line}", flush=True)
        line = detection_summary(rng, args.bursts, 30.0, "QPSK", args.threshold)
        print(f"QPSK 30 dB after silence: {line}", flush=True)

    if args.part == "handoff":
        handoff(rng, args)

    if args.part == "fixed":
        fixed_check(rng, args)


if __name__ == "__main__":
    main()
