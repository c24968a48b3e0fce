# ============================================================================
# svk_burst_top.py : burst carriers of the top-level scenarios
# ============================================================================

import dataclasses
import math

import numpy as np

import svk_burst_fixed as bfx
import svk_burst_rx as brx
import svk_burst_tx as btx
import svk_channel as ch
import svk_framing as fr
import svk_receiver as rx
import svk_settings as settings

# pulse tails kept on each side of a burst when it is shaped on its own
SHAPE_MARGIN = ch.PULSE_SPAN + 2

COUNTERS = ("BURST_CONFIRMED_COUNT", "BURST_ABANDONED_COUNT", "SYNC_ERROR_COUNT")

# interpolants between the fixed-point detection on the block's decimation
# phase and the model's own detection of the same unique word
DETECTION_SPREAD = 2


def number_list(text, kind=float):
    return [kind(float(word)) for word in text.replace(",", " ").split()]


def cycled(values, index, default):
    return values[index % len(values)] if values else default


# ----------------------------------------------------------------------------
# Transmitted bursts
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class SentBurst:
    """One burst as sent: start is the time of symbol k = 0 in symbols of the
    carrier's clock from ADC sample 0."""

    index: int
    start: float
    symbols: np.ndarray
    packets: np.ndarray
    level: float
    esn0_db: float
    phase: float
    offset_hz: float
    wrong_tail: bool

    @property
    def end(self):
        return self.start + self.symbols.size - 1


def plan_bursts(number, config, start_sample, rng):
    """Bursts of one carrier from its start sample on, as the case declares
    them. A wrong-tail burst is a unique word followed by the inverted tail and
    no payload."""
    rate = symbol_rate_of(config)
    guards = number_list(config["burst_guard"], int) or [0]
    esn0 = number_list(config["burst_esn0_db"])
    timings = number_list(config["burst_timing"])
    offsets = number_list(config["burst_offset_hz"])
    wrong = set(number_list(config["burst_wrong_tail"], int))
    first = config["burst_first_sample"] or start_sample
    clock = first * rate / ch.FS + config["burst_data_symbols"] + config["burst_lead"]
    bursts = []
    for index in range(config["burst_count"]):
        packets = fr.make_packets(config["burst_packets"], rng)
        frame = btx.build_frame(packets, config["rate"], config["modulation"])
        symbols = frame.symbols.astype(complex)
        if index in wrong:
            symbols = symbols[:btx.PREAMBLE].copy()
            symbols[btx.UNIQUE_WORD:] *= -1
            packets = packets[:0]
        whole = math.floor(clock) + (cycled(guards, index - 1, 0) if index else 0)
        start = whole + cycled(timings, index, 0.0)
        # terminals keep their own clocks, so a zero guard is read as at least
        # one nominal symbol from the last payload symbol
        if bursts and start < bursts[-1].end + 1:
            start += 1
        burst_esn0 = cycled(esn0, index, config["esn0_db"])
        level = 10 ** ((burst_esn0 - config["esn0_db"]) / 20)
        bursts.append(SentBurst(index, start, symbols, packets, level, burst_esn0, rng.uniform(),
                                cycled(offsets, index, 0.0), index in wrong))
        clock = bursts[-1].end + 1
    for burst in bursts:
        burst.start += config["burst_shift"]
    return bursts


def plan_data(config, start_sample, rng):
    """Coded payload of another terminal on the carrier's channel, at the
    carrier's rate and frequency, running from before the first sample to
    burst_data_symbols after it. It carries no preamble and is never
    delivered. Returns a list of at most one span."""
    length = config["burst_data_symbols"]
    if not length:
        return []
    rate = symbol_rate_of(config)
    first = math.floor((config["burst_first_sample"] or start_sample) * rate / ch.FS)
    count = length + SHAPE_MARGIN
    payloads = []
    while sum(part.size for part in payloads) < count:
        packets = fr.make_packets(btx.MAX_PACKETS, rng)
        frame = btx.build_frame(packets, config["rate"], config["modulation"])
        payloads.append(frame.symbols[btx.PREAMBLE:].astype(complex))
    symbols = np.concatenate(payloads)[:count]
    return [SentBurst(-1, first - SHAPE_MARGIN, symbols, packets[:0], 1.0, config["esn0_db"],
                      rng.uniform(), 0.0, False)]


def symbol_rate_of(config):
    return config["symbol_rate"] * (1 + config["rate_offset_ppm"] * 1e-6)


def burst_wave(config, bursts, samples):
    """Complex baseband of a burst carrier with unit power during a burst.
    Each burst is shaped on its own over its own span of samples, with its
    level, phase and frequency offset."""
    rate = symbol_rate_of(config)
    wave = np.zeros(samples, dtype=complex)
    for burst in bursts:
        first = max(int(math.floor((burst.start - SHAPE_MARGIN) * ch.FS / rate)), 0)
        last = min(int(math.ceil((burst.end + SHAPE_MARGIN) * ch.FS / rate)), samples)
        if last <= first:
            continue
        levels = burst.symbols
        if config["modulation"] == "BPSK":
            levels = levels.real.astype(complex)
        # shape() counts symbols from its first sample, here sample first
        offset = burst.start - first * rate / ch.FS
        part = ch.shape(levels, last - first, rate, config["rolloff"], offset)
        n = np.arange(first, last)
        turn = np.exp(2j * np.pi * (burst.phase + burst.offset_hz * (n - first) / ch.FS))
        wave[first:last] += burst.level * part * turn
    return wave


# ----------------------------------------------------------------------------
# Register fields
# ----------------------------------------------------------------------------
def add_fields(setting):
    """Shadow fields of the burst registers, ENABLE 0 for a continuous
    carrier. The gains follow from the levels in set_gains."""
    config = setting.config
    setting.fields.update({
        ("BURST", "ENABLE"): config["burst"],
        ("BURST", "PACKETS"): config["burst_packets"],
        ("BURST", "CONFIRM"): config["burst_confirm"],
        ("BURST_DETECT", "THRESHOLD"): config["burst_threshold"],
        ("BURST_GEAR", "GEAR"): config["burst_gear"],
        ("BURST_TIMING_GAIN", "KP"): 0,
        ("BURST_TIMING_GAIN", "KI"): 0,
        ("BURST_CARRIER_GAIN", "KP"): 0,
        ("BURST_CARRIER_GAIN", "KI"): 0,
    })


def set_gains(setting):
    """Burst gains of a burst carrier with the detector gains of its own
    loops, as CarrierSettings.set_loops derives them."""
    config = setting.config
    if not config["burst"]:
        return
    step = setting.timing_step / 2 ** settings.TIMING_STEP_FRACTION
    k1, k2 = settings.loop_constants(config["burst_timing_bandwidth"])
    setting.fields[("BURST_TIMING_GAIN", "KP")] = settings.gain_code(k1 * step / setting.timing_detector, 16)
    setting.fields[("BURST_TIMING_GAIN", "KI")] = settings.gain_code(k2 * step / setting.timing_detector, 20)
    bandwidth = config["burst_bandwidth"] or brx.BURST_BANDWIDTH[config["modulation"]]
    k1, k2 = settings.loop_constants(bandwidth)
    setting.fields[("BURST_CARRIER_GAIN", "KP")] = settings.gain_code(k1 / setting.carrier_detector, 16)
    setting.fields[("BURST_CARRIER_GAIN", "KI")] = settings.gain_code(k2 / setting.carrier_detector, 22)


def active_samples(config, bursts, samples):
    """ADC samples inside a burst, on which the carrier is levelled."""
    rate = symbol_rate_of(config)
    active = np.zeros(samples, dtype=bool)
    for burst in bursts:
        first = max(int(burst.start * ch.FS / rate), 0)
        active[first:int(burst.end * ch.FS / rate)] = True
    return active


def loops_of(setting):
    """Burst loops of the model in natural units from the programmed fields."""
    fields = setting.fields
    loops = rx.Loops(fields, setting.timing_step, setting.timing_step_recip)
    return brx.BurstLoops(
        loops.step, loops.recip, loops.reference, loops.agc_step,
        (loops.timing_kp, loops.timing_ki),
        (fields[("BURST_TIMING_GAIN", "KP")] / 2 ** 16, fields[("BURST_TIMING_GAIN", "KI")] / 2 ** 20),
        (loops.carrier_kp, loops.carrier_ki),
        (fields[("BURST_CARRIER_GAIN", "KP")] / 2 ** 16, fields[("BURST_CARRIER_GAIN", "KI")] / 2 ** 22),
        fields[("BURST_GEAR", "GEAR")], fields[("BURST", "CONFIRM")], fields[("BURST_DETECT", "THRESHOLD")])


# ----------------------------------------------------------------------------
# Model receiver
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class BurstRun:
    """What the model's burst receiver of one carrier made of one span from a
    restart: the detections, the packets it delivers and its counters."""

    start: int
    stop: int
    detections: list
    packets: np.ndarray
    confirmed: int
    abandoned: int
    sync_errors: int


def sync_errors(detection, packets):
    """Sync bytes of the model's decoded codewords that match neither the
    expected value nor its complement, before the Reed-Solomon decoder."""
    if detection.bits is None:
        return 0
    stream = fr.bits_to_bytes(detection.bits[:packets * btx.PACKET_BITS])
    words = fr.scramble(stream).reshape(packets, fr.CODEWORD_BYTES)
    misses = 0
    for index, byte in enumerate(words[:, 0]):
        expected = fr.SYNC_BYTE_INVERTED if index % fr.GROUP_PACKETS == 0 else fr.SYNC_BYTE
        misses += int(byte not in (expected, expected ^ 0xFF))
    return misses


def timing_input(received, setting, start, stop):
    """Matched-filter samples of one carrier from a restart, in units of full scale."""
    engine_input = received[start:stop] * setting.tuner_gain
    matched = rx.filter_chain(engine_input, setting)
    return matched * setting.output_gain() / 2 ** 18 / 2 ** 15


def receive(received, setting, start, stop):
    """The model's burst receiver of one carrier over ADC samples start to
    stop - 1, from a restart at start."""
    config = setting.config
    samples = timing_input(received, setting, start, stop)
    demodulator = brx.BurstDemodulator(loops_of(setting), config["modulation"], config["rate"],
                                       config["burst_packets"], keep_bits=True)
    detections = demodulator.run(samples)
    delivered = [d.packets for d in detections if d.packets is not None]
    packets = (np.concatenate(delivered) if delivered
               else np.zeros((0, fr.PACKET_BYTES), dtype=np.uint8))
    return BurstRun(start, stop, detections, packets,
                    sum(d.confirmed for d in detections),
                    sum(d.abandoned for d in detections),
                    sum(sync_errors(d, config["burst_packets"]) for d in detections))


def first_status(received, setting, start, stop, detection):
    """Status words of the first detection after a restart from the
    fixed-point detector and estimators, run on the model's waiting-state
    interpolants rounded to the 16-bit rails of the item to svk_burst."""
    config = setting.config
    # rx.filter_chain takes decimated output m from input m D, where the block
    # completes it at input m D + D - 1. The packets do not depend on that
    # phase but the status words do, so the stream is advanced by D - 1.
    samples = timing_input(received, setting, start + setting.decimation - 1, stop)
    demodulator = brx.BurstDemodulator(loops_of(setting), config["modulation"], config["rate"],
                                       config["burst_packets"])
    padded = np.concatenate([np.zeros(3, dtype=complex), samples])
    found = detection.estimate.detected
    _, _, values = demodulator.waiting_grid(padded, 0, 0.0, found + 2 + DETECTION_SPREAD)
    limit = bfx.FULL_SCALE
    index = np.arange(values.size)
    items = np.column_stack([index % 2, index % 256,
                             np.clip(np.round(values.real * limit), -limit, limit - 1),
                             np.clip(np.round(values.imag * limit), -limit, limit - 1)]).astype(np.int64)
    threshold = setting.fields[("BURST_DETECT", "THRESHOLD")]
    detected = bfx.scan(items, bfx.pass_threshold(threshold, config["modulation"]))
    if detected is None or abs(detected - found) > DETECTION_SPREAD:
        raise RuntimeError(f"carrier {setting.number}: the fixed-point detector finds interpolant "
                           f"{detected}, the model's receiver {found}")
    estimate = bfx.detection_estimate(items, detected, threshold, config["modulation"],
                                      setting.fields[("AGC", "REFERENCE")])
    return {"BURST_METRIC": estimate.metric, "BURST_FREQUENCY": estimate.frequency,
            "BURST_TIMING": (estimate.delta % (1 << 17)) | (estimate.on_time << 24)}


def sample_of(config, symbol):
    return symbol * ch.FS / symbol_rate_of(config)


def expected_stream(number, config, bursts, runs):
    """Checks the runs against the bursts sent and returns the packets that
    the block must deliver, in order, with the bursts cut by a restart. Every
    burst that a run covers whole must be decoded bit-exact and every wrong
    tail abandoned, or the stimulus is suspect."""
    problems = []
    stream = []
    cut = []
    for number_of_run, run in enumerate(runs):
        covered = [b for b in bursts if run.start <= sample_of(config, b.start - SHAPE_MARGIN)
                   and sample_of(config, b.end + SHAPE_MARGIN) < run.stop]
        straddling = [b for b in bursts if sample_of(config, b.start) < run.stop
                      < sample_of(config, b.end + SHAPE_MARGIN)]
        if number_of_run == len(runs) - 1 and straddling:
            problems.append(f"burst {straddling[0].index} runs past the end of the stimulus")
        else:
            cut += straddling
        decoded = [d for d in run.detections if d.packets is not None]
        for burst in covered:
            if burst.wrong_tail:
                continue
            if not any(np.array_equal(d.packets, burst.packets) and d.ok.all() for d in decoded):
                problems.append(f"burst {burst.index} not decoded")
        for detection in decoded:
            if not detection.ok.all():
                problems.append(f"{int((~detection.ok).sum())} packets of a burst uncorrectable")
        wrong = sum(b.wrong_tail for b in covered)
        if run.abandoned != wrong:
            problems.append(f"{wrong} wrong tails sent, {run.abandoned} bursts abandoned")
        stream += [d.packets for d in decoded]
    if problems:
        raise RuntimeError(f"carrier {number}: the model's burst receiver on its own stimulus: "
                           + "; ".join(problems))
    packets = np.concatenate(stream) if stream else np.zeros((0, fr.PACKET_BYTES), dtype=np.uint8)
    return packets, cut


def grid_offset(detection):
    """Time of the nearest on-time interpolant after the centre of unique-word
    symbol 63, in symbols, as the model's detection places it."""
    return (detection.estimate.delta + (0.0 if detection.estimate.on_time else 0.5)) % 1.0


def report(number, config, bursts, runs, decimation):
    """One line per detection of the model, for the test log."""
    lines = []
    for run in runs:
        for detection in run.detections:
            time = run.start + detection.uw63 * decimation
            nearest = min(bursts, key=lambda b: abs(sample_of(config, b.start + btx.UNIQUE_WORD - 1) - time))
            error = (time - sample_of(config, nearest.start + btx.UNIQUE_WORD - 1)) / sample_of(config, 1)
            state = ("confirmed" if detection.confirmed else "abandoned" if detection.abandoned
                     else "cut short")
            grid = grid_offset(detection)
            decoded = "" if detection.packets is None else f", {int(detection.ok.sum())} of {detection.ok.size} packets"
            lines.append(f"model carrier {number}: burst {nearest.index} at Es/N0 {nearest.esn0_db:g} dB, "
                         f"unique word located {error:+.3f} symbol from its centre (filter delay "
                         f"included), metric {detection.estimate.metric:.1f}, on-time interpolant "
                         f"{grid:.3f} symbol after the centre, {detection.mismatches} tail mismatches, "
                         f"{state}{decoded}")
    return lines
