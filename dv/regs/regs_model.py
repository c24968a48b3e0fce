# ============================================================================
# regs_model.py : clock-level reference model of the register chapter
# ============================================================================
"""Executes an operation list the way the testbench drives it and predicts the
log: APB completions, restarts, norm requests, acquisition requests,
coefficient writes and interrupt changes. Every rule comes from the register
chapter; the register layout is read from its tables."""

from fractions import Fraction

import regs_map

# svk_carrier_config_t, most significant field first, with widths
CONFIG_FIELDS = [
    ("nco_word", 32), ("cic_ratio", 7), ("halfband_count", 2), ("output_gain", 18), ("output_exponent", 3),
    ("timing_step", 24), ("timing_step_recip", 18), ("timing_kp", 16), ("timing_ki", 16),
    ("modulation", 2), ("carrier_kp", 16), ("carrier_ki", 16), ("agc_reference", 16),
    ("agc_shift", 5), ("lock_threshold", 16), ("lock_window_log2", 4),
    ("mer_window_log2", 4), ("carrier_lock_timeout", 16),
    ("acq_frames", 5), ("acq_settle", 16), ("code_rate", 3),
    ("resolver_window_log2", 4), ("resolver_margin", 8), ("resolver_threshold", 8),
    ("resolver_timeout", 16), ("framer_hits", 4), ("framer_misses", 4),
    ("framer_map_timeout", 16), ("drop_uncorrectable", 1),
    ("burst_mode", 1), ("burst_packets", 5), ("burst_confirm", 5), ("burst_threshold", 16),
    ("burst_gear", 16), ("burst_timing_kp", 16), ("burst_timing_ki", 16),
    ("burst_carrier_kp", 16), ("burst_carrier_ki", 16),
    ("burst_symbols", 16), ("burst_fill", 2), ("burst_rate", 47),
]

# Fields of the active set that a START forms and a STOP loads as 0
FORMED_FIELDS = ("burst_symbols", "burst_fill", "burst_rate")
FORMED_RESET = {name: 0 for name in FORMED_FIELDS}

# Pulse names of the operation list and the event each one drives
PULSE_EVENT = {"ov": "OVERRUN", "ll": "LOCK_LOSS", "sl": "CYCLE_SLIP", "rt": "RESOLVER_TIMEOUT",
               "ps": "POLARITY_SLIP", "sy": "SYNC_LOSS", "un": "UNCORRECTABLE",
               "de": "DELIVERED", "dr": "DROPPED", "ho": "HUNT_OVERFLOW",
               "ab": "BURST_ABANDONED", "cf": "BURST_CONFIRMED", "se": "SYNC_ERROR"}
COUNTER_MAX = 0xFFFFFFFF
NORM_TIMEOUT = 65536
START_EXTRA_WAITS = 6
RATE_LIMIT = (2 ** 47 * 8000) // 33333
CARRIER_BASE, CARRIER_STRIDE = 0x1000, 0x100
COEF_BASE, COEF_STRIDE, BANK_STRIDE = 0x8000, 0x800, 0x100
BANK_SLOTS = [7, 7, 7, 7, 33]
LEGAL = {
    ("DECIMATION", "CIC_RATIO"): lambda v: 2 <= v <= 64,
    ("TIMING_STEP", "STEP"): lambda v: 0x400000 <= v <= 0x800000,
    ("MODE", "CODE_RATE"): lambda v: v <= 4,
    ("ACQUISITION", "FRAMES"): lambda v: 1 <= v <= 16,
    ("CONTROL", "COMMAND"): lambda v: v != 3,
    ("TIMING_STEP_RECIP", "RECIP"): lambda v: 0x10000 <= v <= 0x20000,
    ("AGC", "REFERENCE"): lambda v: 1 <= v <= 0x7FFF,
    ("BURST", "PACKETS"): lambda v: 1 <= v <= 16,
    ("BURST", "CONFIRM"): lambda v: v <= 16,
}


# puncturing period L of each code rate, 1/2 to 7/8
PERIOD = (2, 3, 4, 6, 8)
MODULATION_OQPSK = 2
MODULATION_8PSK = 3
BURST_DOC_PATH = "doc/interface/burst.rst"
PACKET_BITS = 1632
TERMINATION_STEPS = 6
FRAMES_MIN_8PSK = 4
CODE_RATE = (Fraction(1, 2), Fraction(2, 3), Fraction(3, 4), Fraction(5, 6), Fraction(7, 8))
FRAMER_PERIOD_BITS = 1632
TIMER_UNIT_SYMBOLS = 256
# decoded bits per symbol are b R, b per modulation BPSK, QPSK, OQPSK, 8PSK
SYMBOL_BITS = (1, 2, 2, 3)


def tie_minimum(check, field):
    """Smallest value of a FRAMER field that a START accepts at a tie, from the
    table of start checks."""
    checks = regs_map.parse_list_table(open(regs_map.DOC_PATH).read(), "Start checks of the shadow set")
    rule = dict(checks)[check]
    prefix = f"MODULATION and CODE_RATE have ties (G above 1) and {field} of FRAMER is below "
    assert rule.startswith(prefix), rule
    return int(rule[len(prefix):])


MAP_TIMEOUT_MIN_TIE = tie_minimum("Map timeout", "MAP_TIMEOUT")
HITS_MIN_TIE = tie_minimum("Framer hits", "HITS")


def lock_timer_rows():
    """L and the tie group size G of BPSK, QPSK, OQPSK and 8PSK per code rate,
    from the lock timer table. BPSK has no ties."""
    rows = regs_map.parse_list_table(open(regs_map.DOC_PATH).read(), "Lock timer per code rate")
    return [(int(row[1]), (1, int(row[2]), int(row[2]), int(row[3]))) for row in rows]


def resolver_rate_settings():
    """RESOLVER fields of each code rate, 1/2 to 7/8, from the table of settings
    per rate of the resolver chapter."""
    rows = regs_map.parse_list_table(open(regs_map.RESOLVER_DOC_PATH).read(), "Settings per rate")
    names = [f"{rate.numerator}/{rate.denominator}" for rate in CODE_RATE]
    assert [row[0] for row in rows] == names, "settings per rate out of order"
    return [{"resolver_window_log2": int(row[1]), "resolver_threshold": int(row[2]),
             "resolver_margin": int(row[3])} for row in rows]


RESOLVER_FIELDS = ("resolver_window_log2", "resolver_margin", "resolver_threshold")


def settled(shadow, settings):
    """The set that checks and restarts use: a RESOLVER of 0 takes the settings
    of the programmed code rate."""
    result = dict(shadow)
    if all(shadow[name] == 0 for name in RESOLVER_FIELDS):
        result.update(settings[shadow["code_rate"]])
    return result


def tie_group(shadow, rows):
    return rows[shadow["code_rate"]][1][shadow["modulation"]]


def flip_bound(shadow, rows):
    """F in decoded bits: resolver lock and the flips through a tie group."""
    period = rows[shadow["code_rate"]][0]
    group = tie_group(shadow, rows)
    rate = CODE_RATE[shadow["code_rate"]]
    hits = max(shadow["framer_hits"], 1)
    return (rate * (2 * 2 ** shadow["resolver_window_log2"] + period) +
            ((group - 1) * shadow["framer_map_timeout"] + hits + 1) * FRAMER_PERIOD_BITS)


def lock_timer_checked(shadow, rows):
    return shadow["modulation"] == MODULATION_8PSK or tie_group(shadow, rows) > 1


def lock_timer_pass(shadow, rows):
    timeout = shadow["carrier_lock_timeout"]
    if not lock_timer_checked(shadow, rows) or timeout == 0:
        return True
    bits = SYMBOL_BITS[shadow["modulation"]] * CODE_RATE[shadow["code_rate"]]
    return TIMER_UNIT_SYMBOLS * timeout * bits >= flip_bound(shadow, rows)


def map_timeout_pass(shadow, rows):
    return tie_group(shadow, rows) == 1 or shadow["framer_map_timeout"] >= MAP_TIMEOUT_MIN_TIE


def hits_pass(shadow, rows):
    return tie_group(shadow, rows) == 1 or shadow["framer_hits"] >= HITS_MIN_TIE


def smallest_timeout(shadow, rows):
    """Smallest TIMEOUT that covers F, whether or not the START checks it."""
    bits = SYMBOL_BITS[shadow["modulation"]] * CODE_RATE[shadow["code_rate"]]
    return -(-flip_bound(shadow, rows) // (TIMER_UNIT_SYMBOLS * bits))


def burst_code_constants():
    """(P, L) of each code rate, 1/2 to 7/8, from the code constants table of
    the burst mode chapter."""
    rows = regs_map.parse_list_table(open(BURST_DOC_PATH).read(), "Code constants")
    names = [f"{rate.numerator}/{rate.denominator}" for rate in CODE_RATE]
    assert [row[0] for row in rows] == names, "code constants out of order"
    return [(int(row[1]), int(row[2])) for row in rows]


BURST_CODE = burst_code_constants()


def burst_length(packets, rate, modulation):
    """NS and the fill count NS m - B, with exact integer ceilings."""
    period, bits = BURST_CODE[rate]
    m = SYMBOL_BITS[modulation]
    code_bits = bits * -(-(PACKET_BITS * packets + TERMINATION_STEPS) // period)
    symbols = -(-code_bits // m)
    return symbols, symbols * m - code_bits


def own_rate(shadow):
    """The started carrier's term of rate rule 4, W x T(R) x 2^(3 - h)."""
    return shadow["timing_step"] * (ratio_table(shadow["cic_ratio"]) << (3 - shadow["halfband_count"]))


def formed_fields(shadow):
    symbols, fill = burst_length(shadow["burst_packets"], shadow["code_rate"], shadow["modulation"])
    return {"burst_symbols": symbols, "burst_fill": fill, "burst_rate": own_rate(shadow)}


def ratio_table(ratio):
    """T(R) = ceil(2^20 / R)."""
    return -(-(1 << 20) // ratio)


def rule_check(members, lane_of):
    """members: list of (carrier, R, h, W). Returns (pass, reason)."""
    lanes = [0, 0]
    matched = 0
    rate = 0
    for carrier, ratio, halfbands, step in members:
        t = ratio_table(ratio)
        lanes[lane_of(carrier)] += t
        matched += t << (3 - halfbands)
        rate += step * (t << (3 - halfbands))
    if max(lanes) > 1 << 20:
        return False, "lane"
    if matched > 1 << 23:
        return False, "matched"
    if rate > RATE_LIMIT:
        return False, "rate"
    return True, "pass"


def exact_loads(members):
    """Exact rational loads, used by the tests to confirm no overload is accepted."""
    lanes = [Fraction(0), Fraction(0)]
    matched = Fraction(0)
    rate = Fraction(0)
    for carrier, ratio, halfbands, step in members:
        lanes[carrier % 2] += Fraction(1, ratio)
        matched += Fraction(1, ratio << halfbands)
        rate += Fraction(step, 1 << 23) / (2 * (ratio << halfbands))
    return lanes, matched, rate


class Carrier:
    def __init__(self, shadow_reset, active_reset, counter_number):
        self.shadow = dict(shadow_reset)
        self.active = dict(active_reset)
        self.enable = 0
        self.epoch = 0
        self.starting = 0
        self.pending = 0
        self.passed = 0
        self.norm_error = 0
        self.norm_timeout = 0
        self.busy = 0
        self.busy_age = 0
        self.acq_done = 0
        self.acq_bin = 0
        self.acq_frequency = 0
        self.burst_metric = 0
        self.burst_frequency = 0
        self.burst_offset = 0
        self.burst_on_time = 0
        self.status = 0
        self.enable_mask = 0
        self.counters = [0] * counter_number
        self.mer_held = 0
        self.mer_snapshot = 0
        self.restart = 0
        self.enable_restart = 0
        self.acq_request = 0


class RegsModel:
    def __init__(self, num_carriers=16, input_width=14, soft_width=4):
        self.n = num_carriers
        self.params = {"NUM_CARRIERS": num_carriers, "INPUT_WIDTH": input_width,
                       "SOFT_WIDTH": soft_width}
        self.global_regs, self.carrier_regs = regs_map.load_doc()
        # Event bits and counters from the event table. Counters are in address
        # order, and each counter register is named after its event.
        events = regs_map.parse_list_table(open(regs_map.DOC_PATH).read(), "Events and counters")
        self.event_bit = {name: int(bit) for bit, name, _source, _increment in events}
        counted = [name for _bit, name, _source, increment in events if increment != "none"]
        registers = sorted((r for r in self.carrier_regs.values() if r.name.endswith("_COUNT")),
                           key=lambda r: r.offset)
        order = [next(name for name in counted if r.name.startswith(name + "_")) for r in registers]
        self.counter_event = [self.event_bit[name] for name in order]
        self.counter_index = {name: index for index, name in enumerate(order)}
        self.event_mask = (1 << len(events)) - 1
        self.counter_mask = (1 << len(self.counter_event)) - 1
        self.by_word = {r.offset >> 2: r for r in self.carrier_regs.values()}
        self.global_by_word = {r.offset >> 2: r for r in self.global_regs.values()}
        self.shadow_regs = {r.offset >> 2: r for r in self.carrier_regs.values()
                            if r.offset >= 0x80}
        self.shadow_reset = {}
        for register in self.shadow_regs.values():
            for f in register.fields:
                self.shadow_reset[f.description.split()[0].rstrip(",")] = int(f.reset, 16)
        self.timer_rows = lock_timer_rows()
        self.resolver_settings = resolver_rate_settings()
        self.active_reset = dict(settled(self.shadow_reset, self.resolver_settings), **FORMED_RESET)
        self.log = []
        self.set_levels_default()
        self.reset()

    # ------------------------------------------------------------------
    # State
    # ------------------------------------------------------------------
    def reset(self):
        self.carriers = [Carrier(self.shadow_reset, self.active_reset, len(self.counter_event))
                         for _ in range(self.n)]
        self.outstanding = None
        self.norm_request = None
        self.coef = None
        self.irq = 0
        self.irq_prev = 0
        self.t = 0

    def set_levels_default(self):
        self.levels = {"idle": (1 << self.n) - 1, "lock": 0, "rlock": 0, "hlock": 0, "flock": 0,
                       "abusy": (0, 0), "hyp": [0] * self.n, "mer": [(0, 0)] * self.n,
                       "noise": [0] * self.n, "bstate": [0] * self.n}

    def config_hex(self, carrier):
        value = 0
        for name, width in CONFIG_FIELDS:
            value = (value << width) | carrier.active[name]
        digits = (sum(w for _, w in CONFIG_FIELDS) + 3) // 4
        return f"{value:0{digits}x}"

    # ------------------------------------------------------------------
    # Register views
    # ------------------------------------------------------------------
    def shadow_word(self, carrier, register):
        value = 0
        for f in register.fields:
            value |= carrier.shadow[f.description.split()[0].rstrip(",")] << f.lsb
        return value

    def status_word(self, c):
        k = self.carriers[c]
        abusy, acarrier = self.levels["abusy"]
        fields = {"ENABLE": k.enable, "STARTING": k.starting, "RESTART_BUSY": k.busy,
                  "NORM_ERROR": k.norm_error, "NORM_TIMEOUT": k.norm_timeout,
                  "ACQ_DONE": k.acq_done, "ACQ_BUSY": int(abusy == 1 and acarrier == c),
                  "CARRIER_LOCK": (self.levels["lock"] >> c) & 1,
                  "RESOLVER_LOCK": (self.levels["rlock"] >> c) & 1,
                  "FRAMER_LOCK": (self.levels["flock"] >> c) & 1,
                  "HYPOTHESIS_LOCK": (self.levels["hlock"] >> c) & 1,
                  "HYPOTHESIS": self.levels["hyp"][c], "EPOCH": k.epoch}
        value = 0
        for f in self.carrier_regs["STATUS"].fields:
            value |= (fields[f.name] << f.lsb) & f.mask
        return value

    def carrier_interrupts(self):
        return [int(k.status & k.enable_mask != 0) for k in self.carriers]

    def global_read(self, register):
        name = register.name
        if name in ("ID", "VERSION", "BUILD"):
            return regs_map.register_reset(register, self.params)
        bits = {"IRQ_STATUS": self.carrier_interrupts(),
                "EVENT_PENDING": [int(k.status != 0) for k in self.carriers],
                "ENABLE_STATUS": [k.enable for k in self.carriers],
                "BUSY_STATUS": [k.busy for k in self.carriers]}[name]
        return sum(b << i for i, b in enumerate(bits))

    def carrier_read(self, c, register):
        k = self.carriers[c]
        name = register.name
        if register.offset >= 0x80:
            return self.shadow_word(k, register)
        if name.endswith("_COUNT"):
            return k.counters[(register.offset - 0x40) // 4]
        values = {
            "CONTROL": 0, "COUNTER_CLEAR": 0, "STATUS": None,
            "ACQ_BIN": k.acq_bin - (1 << 11) if k.acq_bin >= 1 << 10 else k.acq_bin,
            "ACQ_FREQUENCY": k.acq_frequency,
            "MER_ERROR": self.levels["mer"][c][0], "MER_SIGNAL": None,
            "NOISE": self.levels["noise"][c], "EVENT_STATUS": k.status,
            "EVENT_ENABLE": k.enable_mask,
            "BURST_METRIC": k.burst_metric, "BURST_FREQUENCY": k.burst_frequency,
            "BURST_TIMING": k.burst_offset | (k.burst_on_time << 24),
            "BURST_STATE": self.levels["bstate"][c],
        }
        if name == "STATUS":
            return self.status_word(c)
        if name == "MER_ERROR":
            k.mer_held, k.mer_snapshot = 1, self.levels["mer"][c][1]
        if name == "MER_SIGNAL":
            return self.mer_signal_read(k, c)
        return values[name] & 0xFFFFFFFF

    def mer_signal_read(self, k, c):
        """Value of a MER_SIGNAL read, which also releases a held snapshot."""
        if not k.mer_held:
            return self.levels["mer"][c][1]
        k.mer_held = 0
        return k.mer_snapshot

    # ------------------------------------------------------------------
    # Address decode
    # ------------------------------------------------------------------
    def decode(self, address):
        address &= 0xFFFC
        if address >= COEF_BASE:
            c = (address - COEF_BASE) // COEF_STRIDE
            bank = (address >> 8) & 7
            index = (address >> 2) & 0x3F
            if c < self.n and bank < len(BANK_SLOTS) and index < BANK_SLOTS[bank]:
                return ("coef", c, (bank, index))
            return ("none", 0, None)
        if CARRIER_BASE <= address < CARRIER_BASE + 16 * CARRIER_STRIDE:
            c = (address - CARRIER_BASE) // CARRIER_STRIDE
            word = (address & 0xFF) >> 2
            if c < self.n and word in self.by_word:
                return ("carrier", c, self.by_word[word])
            return ("none", 0, None)
        if address < 0x20 and (address >> 2) in self.global_by_word:
            return ("global", 0, self.global_by_word[address >> 2])
        return ("none", 0, None)

    # ------------------------------------------------------------------
    # One APB transfer: decision in the first access clock
    # ------------------------------------------------------------------
    def apb_decide(self, write, address, data, strobe):
        kind, c, target = self.decode(address)
        result = {"error": 0, "read": 0, "commit": None, "long": False}
        if kind == "none":
            result["error"] = 1
            return result
        if not write:
            if kind == "global":
                result["read"] = self.global_read(target)
            elif kind == "carrier":
                result["read"] = self.carrier_read(c, target)
            return result
        if kind == "carrier" and target.name == "CONTROL" and (data & 3) == 1:
            result["long"] = True
            k = self.carriers[c]
            shadow = settled(k.shadow, self.resolver_settings)
            ok = strobe == 0xF and not k.starting and not k.busy
            ok = ok and not (shadow["cic_ratio"] == 2 and shadow["halfband_count"] == 0)
            ok = ok and shadow["resolver_threshold"] * PERIOD[shadow["code_rate"]] < 128
            burst = shadow["burst_mode"]
            ok = ok and not (shadow["modulation"] == MODULATION_8PSK and
                             shadow["acq_frames"] < FRAMES_MIN_8PSK and not burst)
            ok = ok and (burst or lock_timer_pass(shadow, self.timer_rows))
            ok = ok and map_timeout_pass(shadow, self.timer_rows)
            ok = ok and hits_pass(shadow, self.timer_rows)
            ok = ok and not (burst and shadow["modulation"] == MODULATION_OQPSK)
            if ok:
                members = []
                for other in range(self.n):
                    o = self.carriers[other]
                    if other == c:
                        members.append((other, k.shadow["cic_ratio"], k.shadow["halfband_count"],
                                        k.shadow["timing_step"]))
                    elif o.enable or o.starting:
                        members.append((other, o.active["cic_ratio"], o.active["halfband_count"],
                                        o.active["timing_step"]))
                ok, self.last_rule = rule_check(members, lambda x: x % 2)
            result["error"] = int(not ok)
            result["commit"] = ("start", c) if ok else None
            return result
        if kind == "global" or strobe != 0xF or (
                kind == "carrier" and any(f.access == "RO" for f in target.fields)):
            result["error"] = 1
            return result
        if kind == "coef":
            k = self.carriers[c]
            if k.enable or k.starting:
                result["error"] = 1
            else:
                result["commit"] = ("coef", c, target, data)
            return result
        for f in target.fields:
            check = LEGAL.get((target.name, f.name))
            if check and not check((data & f.mask) >> f.lsb):
                result["error"] = 1
                return result
        if target.name == "CONTROL":
            k = self.carriers[c]
            if (data & 3) == 2:
                if k.starting or (k.enable and k.busy):
                    result["error"] = 1
                elif k.enable:
                    result["commit"] = ("stop", c)
            return result
        result["commit"] = ("write", c, target, data)
        return result

    # ------------------------------------------------------------------
    # Clock edge
    # ------------------------------------------------------------------
    def edge(self, pulses, commit):
        """Advances from clock t to t + 1. pulses: list of (name, a, b, c) driven
        in clock t. commit: the completing transfer's action or None."""
        n = self.n
        sets = [0] * n
        counters = len(self.counter_event)
        increments = [[0] * counters for _ in range(n)]
        norm_answer = None
        acq = None
        burst_status = None
        for name, a, b, cc, dd in pulses:
            if name in PULSE_EVENT:
                counter = self.counter_index[PULSE_EVENT[name]]
                for c in range(n):
                    if (a >> c) & 1:
                        increments[c][counter] += 1
            elif name == "co":
                if a < n:
                    increments[a][self.counter_index["CORRECTED"]] += b
            elif name == "no":
                norm_answer = (a, b)
            elif name == "bs":
                burst_status = (a, b & 0xFFFF, (b >> 16) & 1, cc & 0xFFFFFFFF, dd & 0x1FFFF)
            elif name == "aq":
                acq = (a, b, cc)
                if a < n:
                    increments[a][self.counter_index["ACQ_DONE"]] += 1
        for c in range(n):
            for i in range(counters):
                if increments[c][i]:
                    sets[c] |= 1 << self.counter_event[i]

        # norm check answer or expiry in clock t
        new_outstanding = self.outstanding
        norm_fail = [0] * n
        norm_expired = [0] * n
        norm_pass = [0] * n
        if self.outstanding is not None:
            oc, issued = self.outstanding
            if norm_answer is not None and norm_answer[0] == oc:
                new_outstanding = None
                if norm_answer[1]:
                    norm_fail[oc] = 1
                else:
                    norm_pass[oc] = 1
            elif self.t - issued == NORM_TIMEOUT - 1:
                new_outstanding = None
                norm_fail[oc] = 1
                norm_expired[oc] = 1
        new_request = None
        if self.outstanding is None:
            pending = [c for c in range(n) if self.carriers[c].pending]
            if pending:
                new_request = pending[0]
                new_outstanding = (pending[0], self.t + 1)

        # restarts fired in clock t
        command_restart = [0] * n
        start_restart = [0] * n
        if commit and commit[0] in ("start", "stop"):
            command_restart[commit[1]] = 1
            start_restart[commit[1]] = int(commit[0] == "start")
        enable_restart = [int(k.passed and not k.busy) for k in self.carriers]

        irq_next = int(any(self.carrier_interrupts()))
        idle = self.levels["idle"]
        for c, k in enumerate(self.carriers):
            fire = command_restart[c] or enable_restart[c]
            if norm_fail[c]:
                sets[c] |= 1 << self.event_bit["NORM_ERROR"]
            # registers written by the completing transfer
            clear_status = 0
            clear_counters = 0
            if commit and commit[0] == "write" and commit[1] == c:
                register, data = commit[2], commit[3]
                if register.name == "EVENT_STATUS":
                    clear_status = data & self.event_mask
                elif register.name == "EVENT_ENABLE":
                    k.enable_mask_next = data & self.event_mask
                elif register.name == "COUNTER_CLEAR":
                    clear_counters = data & self.counter_mask
            new_status = (k.status & ~clear_status) | sets[c]
            for i in range(counters):
                base = 0 if (clear_counters >> i) & 1 else k.counters[i]
                k.counters[i] = min(COUNTER_MAX, base + increments[c][i])
            k.status = new_status
            if hasattr(k, "enable_mask_next"):
                k.enable_mask = k.enable_mask_next
                del k.enable_mask_next

            # acquisition result
            if acq is not None and acq[0] == c:
                k.acq_bin = acq[1] & 0x7FF
                k.acq_frequency = acq[2] & 0xFFFFFFFF
            if fire:
                k.acq_done = 0
            elif acq is not None and acq[0] == c:
                k.acq_done = 1

            # burst detection record, kept across restarts
            if burst_status is not None and burst_status[0] == c:
                _, k.burst_metric, k.burst_on_time, k.burst_frequency, k.burst_offset = burst_status

            # busy
            if fire:
                busy_next, age_next = 1, 0
            elif k.busy and k.busy_age >= 2 and (idle >> c) & 1:
                busy_next, age_next = 0, k.busy_age + 1
            else:
                busy_next, age_next = k.busy, k.busy_age + 1

            # start sequence
            if start_restart[c]:
                k.starting, k.pending, k.norm_error, k.norm_timeout = 1, 1, 0, 0
            else:
                if new_request == c:
                    k.pending = 0
                if norm_pass[c]:
                    k.passed = 1
                if norm_fail[c]:
                    k.starting = 0
                    k.norm_error = 1
                if norm_expired[c]:
                    k.norm_timeout = 1
                if enable_restart[c]:
                    k.starting = 0
                    k.passed = 0

            # restart outputs
            k.acq_request = int(k.enable_restart and not k.active["burst_mode"])
            k.enable_restart = enable_restart[c]
            k.restart = fire
            if command_restart[c]:
                formed = formed_fields(k.shadow) if start_restart[c] else FORMED_RESET
                k.active = dict(settled(k.shadow, self.resolver_settings), **formed)
                k.enable = 0
            if enable_restart[c]:
                k.enable = 1
            if fire:
                k.epoch = (k.epoch + 1) % 4
                k.mer_held = 0
            k.busy, k.busy_age = busy_next, age_next

        # shadow writes land at the same edge, after the active copy was taken
        if commit and commit[0] == "write" and commit[2].offset >= 0x80:
            k = self.carriers[commit[1]]
            for f in commit[2].fields:
                k.shadow[f.description.split()[0].rstrip(",")] = (commit[3] & f.mask) >> f.lsb
        self.coef = None
        if commit and commit[0] == "coef":
            bank, index = commit[2]
            self.coef = (commit[1], bank, index, commit[3] & 0x3FFFF)
        self.outstanding = new_outstanding
        self.norm_request = new_request
        self.irq_prev = self.irq
        self.irq = irq_next
        self.t += 1
        self.emit_outputs()

    def emit_outputs(self):
        """Log lines of the clock that has just begun."""
        t = self.t
        for c, k in enumerate(self.carriers):
            if k.restart:
                self.log.append(f"RESTART {t} {c} {k.enable} {k.epoch} {self.config_hex(k)}")
        mask = sum(k.acq_request << c for c, k in enumerate(self.carriers))
        if mask:
            self.log.append(f"ACQREQ {t} {mask:0{(self.n + 3) // 4}x}")
        if self.norm_request is not None:
            self.log.append(f"NORMREQ {t} {self.norm_request}")
        if self.coef is not None:
            self.log.append(f"COEF {t} {self.coef[0]} {self.coef[1]} {self.coef[2]} "
                            f"{self.coef[3]:05x}")
        if self.irq != self.irq_prev:
            self.log.append(f"IRQ {t} {self.irq}")

    def idle_clock(self, pulses=()):
        self.edge(list(pulses), None)

    # ------------------------------------------------------------------
    # Operations, clock for clock as the testbench drives them
    # ------------------------------------------------------------------
    def op_reset(self, clocks):
        # unit inputs are levels of the testbench and survive the reset
        self.reset()
        self.irq_prev = 0
        self.log.append("RELEASE")

    def op_apb(self, write, address, data, strobe, pulses=()):
        self.idle_clock()                       # setup clock
        decision = self.apb_decide(write, address, data, strobe)
        waits = self.n + START_EXTRA_WAITS if decision["long"] else 1
        for _ in range(waits):
            self.idle_clock()
        read = 0 if (write or decision["error"]) else decision["read"]
        self.log.append(f"APB {self.t} {int(write)} {address:04x} "
                        f"{(data if write else 0):08x} {read:08x} {decision['error']} {waits}")
        self.edge(list(pulses), decision["commit"])
        return decision

    def op_abort(self, write, address, data, access_clocks):
        for _ in range(access_clocks):
            self.idle_clock()
        marker = len(self.log)
        self.idle_clock()
        del self.log[marker:]
        self.op_reset(0)

    def op_reset_read(self, address):
        self.op_reset(0)
        decision = self.apb_decide(False, address, 0, 0)
        self.idle_clock()
        read = 0 if decision["error"] else decision["read"]
        self.log.append(f"APB {self.t} 0 {address:04x} 00000000 {read:08x} {decision['error']} 1")
        self.edge([], None)

    def op_force(self, counter, value):
        for k in self.carriers:
            k.counters[counter] = value
        self.idle_clock()

    def op_wait(self, clocks):
        for _ in range(clocks):
            self.idle_clock()

    def op_pulse(self, pulses):
        self.idle_clock(pulses)

    def op_level(self, name, a, b, c):
        if name in ("hyp", "noise"):
            self.levels[name][a] = b
        elif name == "mer":
            self.levels[name][a] = (b, c)
        elif name == "abusy":
            self.levels[name] = (a, b)
        elif name == "bstate":
            self.levels[name][a] = b
        else:
            self.levels[name] = a
