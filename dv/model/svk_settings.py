# ============================================================================
# svk_settings.py : per-carrier register values and start sequence
# ============================================================================

import numpy as np

import svk_channel as ch
import svk_filters as flt
import svk_framing as fr
import svk_receiver as rx
import svk_symmetry

PHASE_BITS = 32
TIMING_STEP_FRACTION = 23
TIMING_RECIP_FRACTION = 16
START_TIMEOUT = 70_000
ACQ_RESULT_CLOCKS = 2087
ACQ_RESULT_CLOCKS_8PSK = 2090

# target levels per rail: 18-bit matched-filter output and 16-bit engine output
MATCHED_RMS = 2 ** 14
OUTPUT_RMS = 2 ** 12
MATCHED_NORM_MAX = 3.8
COEF_MAX = 0.99
OUTPUT_GAIN_MAX = 0x1FFFF
OUTPUT_EXPONENT_MAX = 7
CARRIER_TIMEOUT_RESET = 0x0040
# smallest MAP_TIMEOUT and HITS that a START accepts at a rate with ties
# (register chapter, section 5)
MAP_TIMEOUT_MIN_TIE = 3
HITS_MIN_TIE = 2


class CarrierSettings:
    """Register fields of one carrier, derived from its scenario entry."""

    def __init__(self, number, config):
        self.number = number
        self.config = config
        self.ratio = config["cic_ratio"]
        self.halfbands = config["halfbands"]
        self.decimation = self.ratio * 2 ** self.halfbands
        self.samples_per_symbol = ch.FS / (config["symbol_rate"] * self.decimation)
        if not 2.0 <= self.samples_per_symbol <= 4.0:
            raise ValueError(f"carrier {number}: s = {self.samples_per_symbol:.3f} outside [2, 4]")
        self.nco_word = int(round(config["nco_hz"] / ch.FS * 2 ** PHASE_BITS)) % 2 ** PHASE_BITS
        signed_word = self.nco_word - (2 ** PHASE_BITS if self.nco_word >= 2 ** 31 else 0)
        self.carrier_hz = signed_word * ch.FS / 2 ** PHASE_BITS
        step = 2.0 / self.samples_per_symbol
        self.timing_step = int(round(step * 2 ** TIMING_STEP_FRACTION))
        self.timing_step_recip = int(round(2 ** TIMING_RECIP_FRACTION / step))
        self.filters = self.design_filters()
        self.quantized = self.quantized_filters()
        self.active = None

        # loop and threshold fields, reset values until the unit chapters say otherwise
        self.fields = {
            ("OUTPUT_GAIN", "GAIN"): 0x10000,
            ("OUTPUT_GAIN", "EXPONENT"): 0,
            ("TIMING_GAIN", "KP"): 0,
            ("TIMING_GAIN", "KI"): 0,
            ("CARRIER_GAIN", "KP"): 0,
            ("CARRIER_GAIN", "KI"): 0,
            ("AGC", "REFERENCE"): 0x4000,
            ("AGC", "SHIFT"): 8,
            ("LOCK", "THRESHOLD"): 0x2000,
            ("LOCK", "LOCK_WINDOW_LOG2"): 8,
            ("LOCK", "MER_WINDOW_LOG2"): config["mer_window_log2"],
            ("ACQUISITION", "FRAMES"): config["acq_frames"],
            ("ACQUISITION", "SETTLE"): config["acq_settle"],
            ("RESOLVER_TIMEOUT", "TIMEOUT"): config["resolver_timeout"],
            ("FRAMER", "HITS"): config["framer_hits"],
            ("FRAMER", "MISSES"): config["framer_misses"],
            ("FRAMER", "MAP_TIMEOUT"): config["map_timeout"],
            ("CARRIER_TIMEOUT", "TIMEOUT"): CARRIER_TIMEOUT_RESET,
        }
        if config["modulation"] == "8PSK":
            # A / 4, which the 8PSK lock metric passes from about Es/N0 12 dB
            self.fields[("LOCK", "THRESHOLD")] = 0x1000
        # Fields that the start checks refuse are kept as written in refused,
        # and the set takes the smallest accepted value. The config keeps the
        # accepted one, so that every bound below is that of the running set.
        self.refused = {}
        written = config.setdefault("map_timeout_written", config["map_timeout"])
        if tie_group_size(config) > 1 and written < MAP_TIMEOUT_MIN_TIE:
            self.refused[("FRAMER", "MAP_TIMEOUT")] = written
            config["map_timeout"] = MAP_TIMEOUT_MIN_TIE
            self.fields[("FRAMER", "MAP_TIMEOUT")] = MAP_TIMEOUT_MIN_TIE
        written = config.setdefault("framer_hits_written", config["framer_hits"])
        if tie_group_size(config) > 1 and written < HITS_MIN_TIE:
            self.refused[("FRAMER", "HITS")] = written
            config["framer_hits"] = HITS_MIN_TIE
            self.fields[("FRAMER", "HITS")] = HITS_MIN_TIE
        self.fields[("CARRIER_TIMEOUT", "TIMEOUT")] = max(
            self.fields[("CARRIER_TIMEOUT", "TIMEOUT")], least_lock_timeout(config))
        if config["lock_threshold"]:
            self.fields[("LOCK", "THRESHOLD")] = config["lock_threshold"]
        if config["carrier_timeout"] >= 0:
            self.fields[("CARRIER_TIMEOUT", "TIMEOUT")] = config["carrier_timeout"]

    # ------------------------------------------------------------------------
    # Filters
    # ------------------------------------------------------------------------
    def design_filters(self):
        edge = (1 + self.config["rolloff"]) / 2
        halfband_filters = []
        for stage in range(self.halfbands):
            # signal edge as a fraction of this halfband's input rate
            passband = edge / (self.samples_per_symbol * 2 ** (self.halfbands - stage))
            halfband_filters.append(flt.halfband(max(passband, 0.05)))
        compensator = flt.compensator(self.ratio, self.halfbands, edge / self.samples_per_symbol,
                                      halfband_filters)
        matched = flt.matched(self.samples_per_symbol, self.config["rolloff"])
        return {"halfbands": halfband_filters, "compensator": compensator, "matched": matched}

    def set_levels(self, stream, input_width):
        """Scales the matched filter and the output gain for the level of this
        carrier in the quantized stream, as a driver would after a measurement.

        The tuner output is the input left-aligned to 16 bits times 2, the
        stage outputs are 18-bit, and the output gain maps them to 16 bits.
        """
        # the compensator is raised to its coefficient or norm limit first,
        # because the output gain alone cannot lift a weak carrier to the level
        compensator = self.filters["compensator"]
        boost = min(COEF_MAX / np.max(np.abs(compensator)),
                    MATCHED_NORM_MAX / np.sum(np.abs(compensator)))
        self.filters["compensator"] = compensator * max(boost, 1.0)
        self.quantized = self.quantized_filters()
        engine_input = stream * 2 ** (16 - input_width) * 2
        matched = rx.filter_chain(engine_input, self)
        settle = matched.size // 8
        if self.active is None:
            rms = np.sqrt(np.mean(np.abs(matched[settle:]) ** 2) / 2)
        else:
            # a burst carrier is levelled on its bursts, not on the idle time
            active = np.zeros(matched.size, dtype=bool)
            marks = self.active[::self.decimation][:matched.size]
            active[:marks.size] = marks
            rms = np.sqrt(np.mean(np.abs(matched[active]) ** 2) / 2)
        taps = self.filters["matched"]
        scale = min(MATCHED_RMS / rms, MATCHED_NORM_MAX / np.sum(np.abs(taps)),
                    COEF_MAX / np.max(np.abs(taps)))
        self.filters["matched"] = taps * scale
        self.quantized = self.quantized_filters()
        gain = OUTPUT_RMS * self.config.get("output_boost", 1.0) / (rms * scale) * 2 ** 18
        # smallest exponent whose mantissa fits, for the finest gain step
        exponent = 0
        while exponent < OUTPUT_EXPONENT_MAX and round(gain / 2 ** exponent) > OUTPUT_GAIN_MAX:
            exponent += 1
        mantissa = int(np.clip(round(gain / 2 ** exponent), 1, OUTPUT_GAIN_MAX))
        self.fields[("OUTPUT_GAIN", "GAIN")] = mantissa
        self.fields[("OUTPUT_GAIN", "EXPONENT")] = exponent
        output_rms = rms * scale * self.output_gain() / 2 ** 18
        self.level = {"matched_rms": rms * scale, "output_rms": output_rms}
        self.tuner_gain = 2 ** (16 - input_width) * 2
        self.set_loops(output_rms / 2 ** 15)

    def output_gain(self):
        """Output gain in units of 2^-18, mantissa times 2^exponent."""
        return (self.fields[("OUTPUT_GAIN", "GAIN")]
                * 2 ** self.fields[("OUTPUT_GAIN", "EXPONENT")])

    def set_loops(self, output_rms):
        """Loop gains for the scenario's loop bandwidths, from the detector gains
        at the programmed levels (second-order loops, damping 0.707)."""
        rolloff = self.config["rolloff"]
        esn0 = 10 ** (self.config["esn0_db"] / 10)
        rails = 1 if self.config["modulation"] == "BPSK" else 2
        amplitude_sq = output_rms ** 2 * esn0 / (1 + esn0) / (1 - rolloff / 4)
        if rails == 1:
            amplitude_sq *= 2
        if self.config["modulation"] == "OQPSK":
            # the OQPSK error comes from carrier recovery, after the AGC
            amplitude_sq = (self.fields[("AGC", "REFERENCE")] / 2 ** 15) ** 2
        timing_detector = gardner_slope(rolloff) * rails * amplitude_sq
        self.timing_detector = timing_detector
        k1, k2 = loop_constants(self.config["timing_bandwidth"])
        step = self.timing_step / 2 ** TIMING_STEP_FRACTION
        self.fields[("TIMING_GAIN", "KP")] = gain_code(k1 * step / timing_detector, 16)
        self.fields[("TIMING_GAIN", "KI")] = gain_code(k2 * step / timing_detector, 20)

        reference = self.fields[("AGC", "REFERENCE")] / 2 ** 15
        carrier_detector = 2 * np.pi * reference * (1 if rails == 1 else 2)
        if self.config["modulation"] == "8PSK":
            # Im(y conj(p)) with a unit point p and the point at radius A
            carrier_detector = 2 * np.pi * reference
        self.carrier_detector = carrier_detector
        k1, k2 = loop_constants(self.config["carrier_bandwidth"])
        self.fields[("CARRIER_GAIN", "KP")] = gain_code(k1 / carrier_detector, 16)
        self.fields[("CARRIER_GAIN", "KI")] = gain_code(k2 / carrier_detector, 22)

    def preload_delay_items(self):
        """Items between the last acquisition item and the one that takes the preload."""
        clocks_per_symbol = ch.FS / self.config["symbol_rate"]
        latency = ACQ_RESULT_CLOCKS_8PSK if self.config["modulation"] == "8PSK" else ACQ_RESULT_CLOCKS
        return int(np.ceil(latency / clocks_per_symbol)) + 1

    def quantized_filters(self):
        """The programmed filters as the engine sees them, as real taps."""
        words = self.coefficient_words()
        value = {(bank, index): signed(word) / 2 ** flt.COEF_FRACTION
                 for bank, index, word in words}
        halfbands = []
        for bank in range(self.halfbands):
            h = np.zeros(flt.HALFBAND_TAPS)
            h[flt.HALFBAND_TAPS // 2] = 0.5
            for index in range(flt.HALFBAND_SLOTS):
                offset = 13 - 2 * index
                h[13 + offset] = h[13 - offset] = value[(bank, index)]
            halfbands.append(h)
        compensator = np.array([value[(flt.BANK_COMPENSATOR, min(k, 12 - k))]
                                for k in range(flt.COMPENSATOR_TAPS)])
        matched = np.array([value[(flt.BANK_MATCHED, min(k, 64 - k))]
                            for k in range(flt.MATCHED_TAPS_MAX)])
        return {"halfbands": halfbands, "compensator": compensator, "matched": matched}

    def coefficient_words(self):
        """(bank, index, word) for every slot, outer tap first as the engine stores them."""
        words = []
        for bank, h in enumerate(self.filters["halfbands"]):
            centre = h.size // 2
            for index in range(flt.HALFBAND_SLOTS):
                words.append((bank, index, quantize(h[centre + 13 - 2 * index])))
        compensator = self.filters["compensator"]
        for index in range(flt.COMPENSATOR_SLOTS):
            words.append((flt.BANK_COMPENSATOR, index, quantize(compensator[index])))
        matched = self.filters["matched"]
        for index in range(flt.MATCHED_SLOTS):
            words.append((flt.BANK_MATCHED, index, quantize(matched[index])))
        return words

    # ------------------------------------------------------------------------
    # Register programming
    # ------------------------------------------------------------------------
    def register_words(self, regmap, refused=False):
        fields = dict(self.fields)
        if refused:
            fields.update(self.refused)
        rate = (self.config["program_rate"] or self.config["rate"]).replace("/", "_")
        value = regmap[f"RESOLVER_RATE_{rate}_VALUE"]
        for field in ("WINDOW_LOG2", "MARGIN", "THRESHOLD"):
            fields[("RESOLVER", field)] = ((value & regmap[f"RESOLVER_{field}_MASK"])
                                           >> regmap[f"RESOLVER_{field}_SHIFT"])
        fields[("NCO_WORD", "WORD")] = self.nco_word
        fields[("DECIMATION", "CIC_RATIO")] = self.ratio
        fields[("DECIMATION", "HALFBAND_COUNT")] = self.halfbands
        fields[("TIMING_STEP", "STEP")] = self.timing_step
        fields[("TIMING_STEP_RECIP", "RECIP")] = self.timing_step_recip
        fields[("MODE", "MODULATION")] = fr.MODULATION_INDEX[self.config["modulation"]]
        fields[("MODE", "CODE_RATE")] = fr.CODE_RATE_INDEX[self.config["program_rate"]
                                                           or self.config["rate"]]
        fields[("MODE", "DROP_UNCORRECTABLE")] = 0
        words = {}
        for (register, field), value in fields.items():
            words[register] = words.get(register, 0) | regmap.field(register, field, value)
        return words

    def program(self, regmap, program, carrier=None):
        carrier = self.number if carrier is None else carrier
        program.comment(f"carrier {carrier}: shadow set")
        for register, word in self.register_words(regmap).items():
            address = regmap.carrier(carrier, register)
            program.write(address, word)
            program.read(address, word)
        program.comment(f"carrier {carrier}: coefficients")
        for bank, index, word in self.coefficient_words():
            program.write(regmap.coefficient(carrier, bank, index), word)


# resolver window per rate, as the RESOLVER values of the header set it
RESOLVER_WINDOW_LOG2 = {"1/2": 8, "2/3": 9, "3/4": 10, "5/6": 10, "7/8": 10}


def tie_group_size(config):
    """Members of the tie group of the programmed rate (resolver chapter,
    section 8): 8PSK from its symmetries, QPSK and OQPSK a pair at rate 5/6."""
    rate = config["program_rate"] or config["rate"]
    if config["modulation"] == "8PSK":
        return len(svk_symmetry.tie_group(rate, 0))
    if config["modulation"] in ("QPSK", "OQPSK") and rate == "5/6":
        return 2
    return 1


def flip_bound(config):
    """Flip bound F = R (2 x 2^w + L) + ((G - 1) MAP_TIMEOUT + H + 1) x 1,632
    in decoded bits."""
    rate = config["program_rate"] or config["rate"]
    value = fr.CODE_RATE_VALUE[rate]
    period = len(fr.PUNCTURE_ORDERS[rate])
    return (value * (2 * 2 ** RESOLVER_WINDOW_LOG2[rate] + period)
            + ((tie_group_size(config) - 1) * config["map_timeout"] + framer_hits(config) + 1)
            * 1632)


def framer_hits(config):
    """framer_hits H with 0 taken as 1."""
    return max(config["framer_hits"], 1)


def framer_misses(config):
    return max(config["framer_misses"], 1)


def least_lock_timeout(config):
    """Smallest CARRIER_TIMEOUT whose timer covers the flip bound with b R
    decoded bits per symbol, where the START checks it: 8PSK at every rate,
    QPSK and OQPSK at a rate with ties. 0 elsewhere."""
    if config["modulation"] != "8PSK" and tie_group_size(config) == 1:
        return 0
    value = fr.CODE_RATE_VALUE[config["program_rate"] or config["rate"]]
    bits = 3 if config["modulation"] == "8PSK" else 2
    return int(np.ceil(flip_bound(config) / (256 * bits * value)))


# ----------------------------------------------------------------------------
# Rate rules of the START (register chapter, section 7)
# ----------------------------------------------------------------------------
LANE_LIMIT = 2 ** 20
MATCHED_LIMIT = 2 ** 23
AGGREGATE_LIMIT = 0x1EB8660D8844


def rate_loads(settings):
    """Sums of the four rate rules over a set of carrier settings, keyed by
    the carrier numbers of the block, with the limit of each."""
    lanes = [0, 0]
    matched = 0
    aggregate = 0
    for carrier, setting in settings.items():
        table = -(-2 ** 20 // setting.ratio)
        lanes[carrier % 2] += table
        matched += table * 2 ** 3 >> setting.halfbands
        aggregate += setting.timing_step * (table * 2 ** 3 >> setting.halfbands)
    return [("lane 0", lanes[0], LANE_LIMIT), ("lane 1", lanes[1], LANE_LIMIT),
            ("matched filter", matched, MATCHED_LIMIT),
            ("aggregate symbol rate", aggregate, AGGREGATE_LIMIT)]


def rate_refusals(settings):
    """Rules that a START of the whole set breaks, as text, none if accepted."""
    refusals = [f"{name} {load} above {limit}" for name, load, limit in rate_loads(settings)
                if load > limit]
    refusals += [f"carrier {carrier} decimation {setting.decimation} below 3"
                 for carrier, setting in settings.items() if setting.decimation < 3]
    return refusals


def loop_constants(bandwidth, damping=0.7071):
    """Proportional and integral gains per symbol for a noise bandwidth B_L T."""
    theta = bandwidth / (damping + 1 / (4 * damping))
    denominator = 1 + 2 * damping * theta + theta ** 2
    return 4 * damping * theta / denominator, 4 * theta ** 2 / denominator


def gain_code(value, fraction):
    code = int(round(value * 2 ** fraction))
    if not 0 < code < 2 ** 16:
        raise ValueError(f"loop gain {value:.3g} does not fit its 16-bit field")
    return code


def gardner_slope(rolloff, symbols=4000, offset=0.01, seed=1):
    """Slope of the mean Gardner error per symbol of timing offset, one rail of
    unit amplitude after the matched filter (raised-cosine overall pulse)."""
    rng = np.random.default_rng(seed)
    levels = rng.choice([-1.0, 1.0], symbols)
    span = np.arange(-16, 17)

    def raised_cosine(t):
        t = np.asarray(t, dtype=float)
        denominator = 1 - (2 * rolloff * t) ** 2
        safe = np.abs(denominator) > 1e-9
        out = np.full(t.shape, np.pi / 4 * np.sinc(1 / (2 * rolloff)))
        out[safe] = np.sinc(t[safe]) * np.cos(np.pi * rolloff * t[safe]) / denominator[safe]
        return out

    def samples(tau):
        # value at symbol k + tau for every k, from the symbols around it
        taps = raised_cosine(tau - span)
        return np.correlate(levels, taps, mode="same")

    def mean_error(tau):
        on_time = samples(tau)[20:-20]
        mid = samples(tau - 0.5)[20:-20]
        return np.mean(mid[1:] * (on_time[:-1] - on_time[1:]))

    return abs(mean_error(offset) - mean_error(-offset)) / (2 * offset)


def signed(word, width=18):
    return word - (1 << width) if word >> (width - 1) else word


def quantize(value, width=18, fraction=17):
    limit = 2 ** (width - 1)
    code = int(np.clip(np.round(value * 2 ** fraction), -limit, limit - 1))
    return code & (2 ** width - 1)


# ----------------------------------------------------------------------------
# Sequences
# ----------------------------------------------------------------------------
def register_checks(regmap, program, build=(16, 14, 4), psk8=False):
    """Identification, refused accesses and a rejected field value, and with
    psk8 the MODULATION value of 8PSK accepted."""
    carriers, input_width, soft_width = build
    program.comment("identification and build")
    program.read(regmap["ID"], regmap["ID_RESET"])
    program.read(regmap["VERSION"], regmap["VERSION_RESET"])
    program.read(regmap["BUILD"], regmap.pack("BUILD", NUM_CARRIERS=carriers,
                                               INPUT_WIDTH=input_width, SOFT_WIDTH=soft_width))
    if carriers < 16:
        program.comment("carrier block past the build is unmapped")
        program.read(regmap.carrier(carriers, "STATUS"), 0, error=True)
    program.comment("refused accesses")
    program.write(regmap["ID"], 0, error=True)
    program.read(0x0020, 0, error=True)
    program.read(regmap.carrier(0, "MODE"), regmap["MODE_RESET"])
    program.write(regmap.carrier(0, "MODE"), regmap.pack("MODE", CODE_RATE=5), error=True)
    program.read(regmap.carrier(0, "MODE"), regmap["MODE_RESET"])
    if psk8:
        program.comment("8PSK is a legal modulation")
        program.write(regmap.carrier(0, "MODE"), regmap.pack("MODE", MODULATION=3, CODE_RATE=4))
        program.read(regmap.carrier(0, "MODE"), regmap.pack("MODE", MODULATION=3, CODE_RATE=4))
        program.write(regmap.carrier(0, "MODE"), regmap["MODE_RESET"])
        program.read(regmap.carrier(0, "MODE"), regmap["MODE_RESET"])
    program.write(regmap.carrier(0, "DECIMATION"), regmap.pack("DECIMATION", CIC_RATIO=1),
                  error=True)
    program.read(regmap.carrier(0, "DECIMATION"), regmap["DECIMATION_RESET"])


def start(regmap, program, carrier, interval=None):
    """START of a carrier and the wait for its enable, polled every interval
    cycles where given."""
    status = regmap.carrier(carrier, "STATUS")
    program.comment(f"carrier {carrier}: start")
    program.write(regmap.carrier(carrier, "CONTROL"),
                  regmap.pack("CONTROL", COMMAND=regmap["COMMAND_START"]),
                  waits=program.start_waits)
    program.poll(status, regmap["STATUS_ENABLE_MASK"],
                 regmap["STATUS_ENABLE_MASK"] | regmap["STATUS_STARTING_MASK"], START_TIMEOUT,
                 interval)
    program.read(status, 0, regmap["STATUS_NORM_ERROR_MASK"] | regmap["STATUS_NORM_TIMEOUT_MASK"])


def start_refused(regmap, program, carrier):
    """A START that a start check refuses: PSLVERR after the wait states of a
    START, and the carrier stays stopped."""
    program.comment(f"carrier {carrier}: start refused")
    program.write(regmap.carrier(carrier, "CONTROL"),
                  regmap.pack("CONTROL", COMMAND=regmap["COMMAND_START"]), error=True,
                  waits=program.start_waits)
    program.read(regmap.carrier(carrier, "STATUS"), 0,
                 regmap["STATUS_ENABLE_MASK"] | regmap["STATUS_STARTING_MASK"]
                 | regmap["STATUS_RESTART_BUSY_MASK"])


def start_norm_error(regmap, program, carrier):
    """A START whose matched filter is far over the norm limit: the START is
    accepted, the norm check fails and the carrier stays stopped."""
    program.comment(f"carrier {carrier}: matched filter over the norm limit")
    for index in range(flt.MATCHED_SLOTS):
        program.write(regmap.coefficient(carrier, flt.BANK_MATCHED, index), 0x10000)
    status = regmap.carrier(carrier, "STATUS")
    program.write(regmap.carrier(carrier, "CONTROL"),
                  regmap.pack("CONTROL", COMMAND=regmap["COMMAND_START"]),
                  waits=program.start_waits)
    program.poll(status, 0, regmap["STATUS_STARTING_MASK"] | regmap["STATUS_RESTART_BUSY_MASK"],
                 START_TIMEOUT)
    program.read(status, regmap["STATUS_NORM_ERROR_MASK"],
                 regmap["STATUS_NORM_ERROR_MASK"] | regmap["STATUS_ENABLE_MASK"])


def stop(regmap, program, carrier):
    program.comment(f"carrier {carrier}: stop")
    program.write(regmap.carrier(carrier, "CONTROL"),
                  regmap.pack("CONTROL", COMMAND=regmap["COMMAND_STOP"]))
    program.poll(regmap.carrier(carrier, "STATUS"), 0,
                 regmap["STATUS_ENABLE_MASK"] | regmap["STATUS_RESTART_BUSY_MASK"], START_TIMEOUT)


def wait_lock(regmap, program, carrier, timeout):
    mask = (regmap["STATUS_CARRIER_LOCK_MASK"] | regmap["STATUS_RESOLVER_LOCK_MASK"]
            | regmap["STATUS_FRAMER_LOCK_MASK"])
    program.poll(regmap.carrier(carrier, "STATUS"), mask, mask, timeout)
