# ============================================================================
# regs_test.py : svk_regs scenarios, expected log and comparison
# ============================================================================
"""gen <dir> <scenario> <carriers> <seed>: writes ops.txt and expected.log.
check <dir>: compares sim.log with expected.log."""

import math
import random
import sys
from fractions import Fraction

import regs_map
from regs_model import RegsModel, exact_loads

HEADER = regs_map.load_header()
FS = Fraction(1000, 3)        # MHz


def step_for(rate_msym, ratio, halfbands):
    """W = 2 Rs D / Fs in U1.23, rounded to nearest."""
    d = ratio << halfbands
    return int(round(Fraction(2) * Fraction(rate_msym) * d / FS * (1 << 23)))


class Ops:
    """Writes operations for the testbench and runs them on the model."""

    def __init__(self, carriers):
        self.n = carriers
        self.model = RegsModel(carriers)
        self.lines = []
        self.checks = 0

    def reset(self, clocks=4):
        self.lines.append(f"RESET {clocks}")
        self.model.op_reset(clocks)

    def write(self, address, data, strobe=0xF, pulses=()):
        text = " ".join(f"{p[0]} {' '.join(str(v) for v in (list(p[1:]) + [0] * 4)[:4])}"
                        for p in pulses)
        self.lines.append(f"W {address:x} {data & 0xFFFFFFFF:x} {strobe:x} {len(pulses)} {text}")
        self.checks += 1
        return self.model.op_apb(True, address, data & 0xFFFFFFFF, strobe,
                                 [(p[0],) + tuple((list(p[1:]) + [0] * 4)[:4]) for p in pulses])

    def read(self, address):
        self.lines.append(f"R {address:x} 0")
        self.checks += 1
        return self.model.op_apb(False, address, 0, 0)

    def wait(self, clocks):
        self.lines.append(f"WAIT {clocks}")
        self.model.op_wait(clocks)

    def pulse(self, *pulses):
        text = " ".join(f"{p[0]} {' '.join(str(v) for v in (list(p[1:]) + [0] * 4)[:4])}"
                        for p in pulses)
        self.lines.append(f"P {len(pulses)} {text}")
        self.model.op_pulse([(p[0],) + tuple((list(p[1:]) + [0] * 4)[:4]) for p in pulses])

    def level(self, name, a, b=0, c=0):
        self.lines.append(f"L {name} {a} {b} {c}")
        self.model.op_level(name, a, b, c)

    def abort(self, address, data, access_clocks, reset_clocks=3):
        self.lines.append(f"ABORT {address:x} {data:x} {access_clocks} {reset_clocks}")
        self.model.op_abort(True, address, data, access_clocks)

    def reset_read(self, address, clocks=3):
        self.lines.append(f"RESETREAD {clocks} {address:x}")
        self.model.op_reset_read(address)

    def force(self, counter, value):
        self.lines.append(f"FORCE {counter} {value:x}")
        self.model.op_force(counter, value)


def carrier_address(carrier, offset):
    return HEADER["SVK_CARRIER_BASE"] + carrier * HEADER["SVK_CARRIER_STRIDE"] + offset


def coef_address(carrier, bank, index):
    return (HEADER["SVK_COEF_BASE"] + carrier * HEADER["SVK_COEF_CARRIER_STRIDE"] +
            bank * HEADER["SVK_COEF_BANK_STRIDE"] + index * 4)


def program(ops, carrier, ratio, halfbands, step):
    ops.write(carrier_address(carrier, HEADER["SVK_DECIMATION"]),
              ratio | (halfbands << HEADER["SVK_DECIMATION_HALFBAND_COUNT_SHIFT"]))
    ops.write(carrier_address(carrier, HEADER["SVK_TIMING_STEP"]), step)


def command(ops, carrier, value):
    return ops.write(carrier_address(carrier, HEADER["SVK_CONTROL"]), value)


def expect(condition, message):
    if not condition:
        raise AssertionError(f"scenario expectation: {message}")


def start_and_answer(ops, carrier, error=0, settle=12):
    """START, answer the norm request, let the carrier come up."""
    decision = command(ops, carrier, HEADER["SVK_COMMAND_START"])
    if decision["error"]:
        return decision
    ops.wait(3)
    ops.pulse(("no", carrier, error))
    ops.wait(settle)
    return decision


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def scenario_map(ops, rng):
    """Reset values at the header's addresses, access types, refused accesses."""
    ops.reset()
    global_regs, carrier_regs = regs_map.load_doc()
    for register in global_regs.values():
        ops.read(HEADER[f"SVK_{register.name}"])
    for carrier in range(ops.n):
        for register in carrier_regs.values():
            ops.read(carrier_address(carrier, HEADER[f"SVK_{register.name}"]))
    # reset values from the table, compared in the model log as well
    for register in list(global_regs.values()) + list(carrier_regs.values()):
        reset = regs_map.register_reset(register, ops.model.params)
        if reset is None:
            continue
        base = 0 if register in global_regs.values() else carrier_address(0, 0)
        decision = ops.model.apb_decide(False, base + register.offset, 0, 0)
        expect(decision["read"] == reset, f"model reset of {register.name}")

    # RW fields: random legal values read back, reserved bits ignored
    for carrier in sorted({0, ops.n - 1, ops.n // 2}):
        for register in carrier_regs.values():
            if register.access() != "RW" or register.name == "EVENT_ENABLE":
                continue
            value = rng.getrandbits(32)
            if register.name == "DECIMATION":
                value = (value & ~0x7F) | rng.randint(2, 64)
            if register.name == "TIMING_STEP":
                value = (value & ~0xFFFFFF) | rng.randint(0x400000, 0x800000)
            if register.name == "MODE":
                value = (value & ~0x73) | rng.randint(0, 3) | (rng.randint(0, 4) << 4)
            if register.name == "ACQUISITION":
                value = (value & ~0x1F) | rng.randint(1, 16)
            if register.name == "TIMING_STEP_RECIP":
                value = (value & ~0x3FFFF) | rng.randint(0x10000, 0x20000)
            if register.name == "AGC":
                value = (value & ~0xFFFF) | rng.randint(1, 0x7FFF)
            address = carrier_address(carrier, register.offset)
            ops.write(address, value)
            ops.read(address)
        # RO registers refuse writes and keep their value
        for register in carrier_regs.values():
            if register.access() == "RO":
                ops.write(carrier_address(carrier, register.offset), rng.getrandbits(32))
        ops.write(carrier_address(carrier, HEADER["SVK_EVENT_ENABLE"]), 0xFFFFFFFF)
        ops.read(carrier_address(carrier, HEADER["SVK_EVENT_ENABLE"]))
        ops.write(carrier_address(carrier, HEADER["SVK_COUNTER_CLEAR"]),
                  HEADER["SVK_COUNTER_CLEAR_ALL_MASK"])
        ops.read(carrier_address(carrier, HEADER["SVK_COUNTER_CLEAR"]))
    for register in global_regs.values():
        ops.write(HEADER[f"SVK_{register.name}"], rng.getrandbits(32))

    # unmapped addresses, read and write
    unmapped = [0x001C, 0x0020, 0x0100, 0x0FFC, 0x001C | 0x0003,
                carrier_address(0, 0x01C), carrier_address(0, 0x02C), carrier_address(0, 0x03C),
                carrier_address(0, 0x06C), carrier_address(0, 0x07C), carrier_address(0, 0x0BC),
                carrier_address(0, 0x0FC), 0x2000, 0x7FFC,
                coef_address(0, 0, 7), coef_address(0, 3, 7), coef_address(0, 4, 33),
                coef_address(0, 5, 0), coef_address(0, 7, 63)]
    if ops.n < 16:
        unmapped += [carrier_address(ops.n, 0x004), coef_address(ops.n, 4, 0),
                     carrier_address(15, 0x080)]
    for address in unmapped:
        ops.read(address)
        ops.write(address, rng.getrandbits(32))

    # partial strobes, illegal values
    address = carrier_address(0, HEADER["SVK_NCO_WORD"])
    for strobe in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8):
        ops.write(address, rng.getrandbits(32), strobe)
    ops.read(address)
    ops.write(coef_address(0, 4, 0), 0x1234, 0x3)
    for ratio in (0, 1, 65, 127):
        ops.write(carrier_address(0, HEADER["SVK_DECIMATION"]), ratio)
    for step in (0, 0x3FFFFF, 0x800001, 0xFFFFFF):
        ops.write(carrier_address(0, HEADER["SVK_TIMING_STEP"]), step)
    expect(not ops.write(carrier_address(0, HEADER["SVK_MODE"]), 3)["error"], "8PSK accepted")
    for rate in (5, 6, 7):
        ops.write(carrier_address(0, HEADER["SVK_MODE"]), 1 | (rate << 4))
    for frames in (0, 17, 31):
        ops.write(carrier_address(0, HEADER["SVK_ACQUISITION"]), frames)
    for recip in (0, 0xFFFF, 0x10000, 0x20000, 0x20001, 0x3FFFF):
        ops.write(carrier_address(0, HEADER["SVK_TIMING_STEP_RECIP"]), recip)
    for reference in (0, 1, 0x7FFF, 0x8000, 0xFFFF):
        ops.write(carrier_address(0, HEADER["SVK_AGC"]), reference | 0x50000)
    ops.write(carrier_address(0, HEADER["SVK_CONTROL"]), 3)
    ops.write(carrier_address(0, HEADER["SVK_CONTROL"]), 0)
    ops.write(carrier_address(0, HEADER["SVK_CONTROL"]), HEADER["SVK_COMMAND_STOP"])
    for register in ("DECIMATION", "TIMING_STEP", "MODE", "ACQUISITION", "TIMING_STEP_RECIP",
                     "AGC"):
        ops.read(carrier_address(0, HEADER[f"SVK_{register}"]))

    # coefficient windows of a stopped carrier, every bank edge
    for carrier in sorted({0, ops.n - 1}):
        for bank, slots in ((0, 7), (1, 7), (2, 7), (3, 7), (4, 33)):
            for index in (0, slots - 1):
                ops.write(coef_address(carrier, bank, index), rng.getrandbits(32))
                ops.read(coef_address(carrier, bank, index))


def scenario_rules(ops, rng):
    """Rate-rule boundaries and the start handshake."""
    ops.reset()
    n = ops.n
    expect(n >= 5, "rules scenario needs five carriers")
    w = lambda rate, r, h: step_for(rate, r, h)

    # lane 0 at exactly Fs: c0 R=2 h=1, c2 R=4 h=1, c4 R=4 h=2
    for carrier, ratio, halfbands in ((0, 2, 1), (2, 4, 1), (4, 4, 2)):
        step = 0x600000
        program(ops, carrier, ratio, halfbands, step)
        decision = start_and_answer(ops, carrier)
        expect(not decision["error"], f"c{carrier} start at the lane boundary")
    lanes, matched, _ = exact_loads([(0, 2, 1, 0), (2, 4, 1, 0), (4, 4, 2, 0)])
    expect(lanes[0] == 1, "lane 0 exactly full")
    for carrier in (0, 2, 4):
        ops.read(carrier_address(carrier, HEADER["SVK_STATUS"]))

    # c2 restarted as R=2 h=2 overloads lane 0 and is refused, c2 keeps running
    program(ops, 2, 2, 2, 0x600000)
    decision = command(ops, 2, HEADER["SVK_COMMAND_START"])
    expect(decision["error"] == 1, "lane overload refused")
    ops.read(carrier_address(2, HEADER["SVK_STATUS"]))

    # D = 2 refused, the carrier stays stopped
    program(ops, 1, 2, 0, 0x600000)
    decision = command(ops, 1, HEADER["SVK_COMMAND_START"])
    expect(decision["error"] == 1, "D = 2 refused")
    ops.read(carrier_address(1, HEADER["SVK_STATUS"]))

    # stop everything, wait for the purge
    for carrier in (0, 2, 4):
        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    ops.wait(6)
    ops.read(HEADER["SVK_ENABLE_STATUS"])

    # matched filter exactly full with W = 0.5: accepted by rules 1 to 3, refused by rule 4,
    # because with W at least 0.5 rule 4 always binds before rule 2
    for carrier in range(4):
        program(ops, carrier, 4, 0, 0x400000)
    for carrier in range(3):
        expect(not start_and_answer(ops, carrier)["error"], "three D = 4 carriers at s = 4")
    decision = command(ops, 3, HEADER["SVK_COMMAND_START"])
    expect(decision["error"] == 1 and ops.model.last_rule == "rate", "fourth D = 4 carrier")
    for carrier in range(3):
        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    ops.wait(6)

    # aggregate: two 40 Msym/s carriers accepted, the third refused on rule 4
    for carrier in range(3):
        program(ops, carrier, 4, 0, w(40, 4, 0))
    for carrier in range(2):
        decision = start_and_answer(ops, carrier)
        expect(not decision["error"], "two 40 Msym/s carriers")
    decision = command(ops, 2, HEADER["SVK_COMMAND_START"])
    expect(decision["error"] == 1 and ops.model.last_rule == "rate", "three 40 Msym/s refused")
    members = [(c, 4, 0, w(40, 4, 0)) for c in range(3)]
    expect(exact_loads(members)[2] > Fraction(24, 100), "exact aggregate over 80 Msym/s")
    # restart of a running carrier at the same rate is accepted (its old set is replaced)
    decision = start_and_answer(ops, 1)
    expect(not decision["error"], "restart at unchanged rate")
    for carrier in range(2):
        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    ops.wait(6)

    # 3 x R=3 on one lane is exactly 1 and refused because T(3) rounds up
    for carrier, ratio in ((0, 3), (2, 3)):
        program(ops, carrier, ratio, 2, 0x500000)
        expect(not start_and_answer(ops, carrier)["error"], "R=3 pair")
    program(ops, 4, 3, 2, 0x500000)
    expect(command(ops, 4, HEADER["SVK_COMMAND_START"])["error"] == 1, "three thirds refused")
    for carrier in (0, 2):
        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    ops.wait(6)

    # norm failure: carrier stays stopped, NORM_ERROR and its event
    ops.write(carrier_address(3, HEADER["SVK_EVENT_ENABLE"]), 1 << HEADER["SVK_EVENT_NORM_ERROR_SHIFT"])
    program(ops, 3, 8, 1, 0x700000)
    start_and_answer(ops, 3, error=1)
    ops.read(carrier_address(3, HEADER["SVK_STATUS"]))
    ops.read(carrier_address(3, HEADER["SVK_EVENT_STATUS"]))
    ops.read(HEADER["SVK_IRQ_STATUS"])
    ops.write(carrier_address(3, HEADER["SVK_EVENT_STATUS"]), 0xFFF)
    ops.wait(3)

    # STARTING: second commands refused, coefficient write refused, shadow write allowed
    decision = command(ops, 3, HEADER["SVK_COMMAND_START"])
    expect(not decision["error"], "start after norm error")
    ops.read(carrier_address(3, HEADER["SVK_STATUS"]))
    command(ops, 3, HEADER["SVK_COMMAND_START"])
    command(ops, 3, HEADER["SVK_COMMAND_STOP"])
    ops.write(coef_address(3, 4, 5), 0x2FFFF)
    ops.write(carrier_address(3, HEADER["SVK_NCO_WORD"]), 0x12345678)
    # answers for another carrier are ignored
    ops.pulse(("no", 5, 0))
    ops.wait(5)
    ops.read(carrier_address(3, HEADER["SVK_STATUS"]))
    # pass answer while RESTART_BUSY is still held by a busy unit: R2 waits
    ops.level("idle", ((1 << n) - 1) & ~(1 << 3))
    ops.pulse(("no", 3, 0))
    ops.wait(10)
    ops.read(carrier_address(3, HEADER["SVK_STATUS"]))
    ops.level("idle", (1 << n) - 1)
    ops.wait(10)
    ops.read(carrier_address(3, HEADER["SVK_STATUS"]))
    ops.write(coef_address(3, 0, 0), 0x1)
    # shadow write lands on the next restart
    command(ops, 3, HEADER["SVK_COMMAND_STOP"])
    ops.wait(5)

    # norm requests of several carriers are served one at a time, lowest first
    program(ops, 5 % n, 16, 0, 0x600000)
    program(ops, 4, 16, 0, 0x600000)
    command(ops, 5 % n, HEADER["SVK_COMMAND_START"])
    command(ops, 4, HEADER["SVK_COMMAND_START"])
    ops.wait(4)
    ops.pulse(("no", 5 % n, 0))
    ops.wait(3)
    ops.pulse(("no", 4, 0))
    ops.wait(12)
    ops.read(HEADER["SVK_ENABLE_STATUS"])

    # answer in the same clock as the request, then timeout with no answer
    command(ops, 4, HEADER["SVK_COMMAND_STOP"])
    ops.wait(6)
    command(ops, 4, HEADER["SVK_COMMAND_START"])
    ops.wait(1)
    ops.pulse(("no", 4, 0))
    ops.wait(10)
    ops.read(carrier_address(4, HEADER["SVK_STATUS"]))
    command(ops, 4, HEADER["SVK_COMMAND_STOP"])
    ops.wait(6)
    # request clock Q = completion + 2, answers taken up to Q + 65,535
    for answer_offset, read_offset in ((65535, None), (None, 65536)):
        command(ops, 4, HEADER["SVK_COMMAND_STOP"])
        ops.wait(6)
        expect(not command(ops, 4, HEADER["SVK_COMMAND_START"])["error"], "timeout start")
        request = ops.model.t + 1
        if answer_offset is not None:
            ops.wait(request + answer_offset - ops.model.t)
            ops.pulse(("no", 4, 0))
            ops.wait(8)
            ops.read(carrier_address(4, HEADER["SVK_STATUS"]))
        else:
            ops.wait(request + read_offset - ops.model.t - 1)
            ops.read(carrier_address(4, HEADER["SVK_STATUS"]))
            ops.wait(4)
            ops.pulse(("no", 4, 0))
            ops.wait(4)
            ops.read(carrier_address(4, HEADER["SVK_STATUS"]))


def scenario_table(ops, rng):
    """Every entry of T(R) at the rule 4 boundary: W accepted, W + 1 refused."""
    from regs_model import rule_check
    ops.reset()
    w1 = step_for(40, 4, 0)
    program(ops, 1, 4, 0, w1)
    expect(not start_and_answer(ops, 1)["error"], "table reference carrier 1")
    for ratio in range(2, 65):
        halfbands = rng.choice([h for h in range(4) if (ratio << h) >= 8])
        d = ratio << halfbands
        target = Fraction(3, 4)
        w3 = int((Fraction(24, 100) - Fraction(w1, 1 << 26) - target / (2 * d)) * 8 * (1 << 23))
        program(ops, 3, 4, 0, w3)
        expect(not start_and_answer(ops, 3)["error"], f"table reference carrier 3 at R={ratio}")

        def passes(step):
            members = [(1, 4, 0, w1), (3, 4, 0, w3), (0, ratio, halfbands, step)]
            return rule_check(members, lambda c: c % 2)[0]

        low, high = 0x400000, 0x800000
        expect(passes(low) and not passes(high), f"boundary inside the W range at R={ratio}")
        while high - low > 1:
            middle = (low + high) // 2
            low, high = (middle, high) if passes(middle) else (low, middle)
        program(ops, 0, ratio, halfbands, high)
        expect(command(ops, 0, HEADER["SVK_COMMAND_START"])["error"] == 1, f"W + 1 at R={ratio}")
        program(ops, 0, ratio, halfbands, low)
        expect(not start_and_answer(ops, 0, settle=4)["error"], f"W at R={ratio}")
        command(ops, 0, HEADER["SVK_COMMAND_STOP"])
        command(ops, 3, HEADER["SVK_COMMAND_STOP"])
        ops.wait(4)


def scenario_rate_equal(ops, rng):
    """A set whose rule 4 sum equals the limit exactly is accepted."""
    from regs_model import RATE_LIMIT, ratio_table
    ops.reset()
    reference = ratio_table(4) << 3
    term = ratio_table(7)
    modulus = reference
    step0 = (RATE_LIMIT * pow(term, -1, modulus)) % modulus
    while step0 < 0x400000:
        step0 += modulus
    rest = (RATE_LIMIT - step0 * term) // reference
    step1 = rest // 2
    step3 = rest - step1
    expect(step0 * term + (step1 + step3) * reference == RATE_LIMIT, "exact rule 4 sum")
    expect(all(0x400000 <= w <= 0x800000 for w in (step0, step1, step3)), "legal steps")
    program(ops, 1, 4, 0, step1)
    program(ops, 3, 4, 0, step3)
    program(ops, 0, 7, 3, step0 + 1)
    for carrier in (1, 3):
        expect(not start_and_answer(ops, carrier)["error"], "reference carriers")
    expect(command(ops, 0, HEADER["SVK_COMMAND_START"])["error"] == 1, "one over the limit")
    program(ops, 0, 7, 3, step0)
    expect(not start_and_answer(ops, 0)["error"], "sum equal to the limit")
    ops.read(HEADER["SVK_ENABLE_STATUS"])


def scenario_busy(ops, rng):
    """RESTART_BUSY held until idle, commands refused while busy, epochs."""
    ops.reset()
    n = ops.n
    all_idle = (1 << n) - 1
    program(ops, 0, 8, 0, 0x600000)
    start_and_answer(ops, 0)
    # a unit keeps items of carrier 0: stop, then busy until idle returns
    ops.level("idle", all_idle & ~1)
    command(ops, 0, HEADER["SVK_COMMAND_STOP"])
    for _ in range(3):
        ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    expect(command(ops, 0, HEADER["SVK_COMMAND_START"])["error"] == 1, "start while busy")
    ops.read(HEADER["SVK_BUSY_STATUS"])
    ops.level("idle", all_idle)
    ops.wait(1)
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    # idle pulse shorter than the hold is ignored, a later one clears
    ops.level("idle", all_idle & ~1)
    start_and_answer(ops, 0, settle=0)
    ops.level("idle", all_idle)
    ops.level("idle", all_idle & ~1)
    ops.wait(20)
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    expect(command(ops, 0, HEADER["SVK_COMMAND_STOP"])["error"] == 1, "stop while busy")
    ops.level("idle", all_idle)
    ops.wait(2)
    ops.level("idle", all_idle & ~1)
    ops.wait(4)
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    ops.level("idle", all_idle)
    # idle ignored in the restart clock and the next one, read in clock P + 2
    start_and_answer(ops, 0, settle=8)
    command(ops, 0, HEADER["SVK_COMMAND_STOP"])
    ops.wait(1)
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    start_and_answer(ops, 0, settle=8)
    command(ops, 0, HEADER["SVK_COMMAND_STOP"])
    ops.wait(2)
    ops.level("idle", all_idle & ~1)
    ops.wait(3)
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    ops.level("idle", all_idle)
    ops.wait(4)
    # epochs wrap through many restarts
    for _ in range(5):
        start_and_answer(ops, 0, settle=6)
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    # stop of a stopped carrier does nothing
    command(ops, 0, HEADER["SVK_COMMAND_STOP"])
    ops.wait(6)
    command(ops, 0, HEADER["SVK_COMMAND_STOP"])
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))


def scenario_events(ops, rng):
    """Counters, saturation, clear, interrupts and collisions."""
    ops.reset()
    n = ops.n
    last = n - 1
    ops.write(carrier_address(0, HEADER["SVK_EVENT_ENABLE"]), 1 << HEADER["SVK_EVENT_OVERRUN_SHIFT"])
    for name in ("ov", "ll", "sl", "rt", "ps", "sy", "un", "de", "dr", "ho"):
        ops.pulse((name, 1 | (1 << last)))
    ops.pulse(("ho", 1 << last))
    ops.pulse(("co", 0, 7))
    ops.pulse(("co", last, 15))
    ops.pulse(("co", last, 0))
    ops.pulse(("ov", 1), ("co", 0, 3), ("aq", last, 1500, 0xCAFEF00D))
    ops.pulse(("aq", 0, 0x3FF, 0x12345678))
    for carrier in sorted({0, last}):
        for offset in range(HEADER["SVK_COUNTER_FIRST"], HEADER["SVK_COUNTER_FIRST"] + 4 * HEADER["SVK_COUNTER_NUMBER"], 4):
            ops.read(carrier_address(carrier, offset))
        for register in ("EVENT_STATUS", "ACQ_BIN", "ACQ_FREQUENCY", "STATUS"):
            ops.read(carrier_address(carrier, HEADER[f"SVK_{register}"]))
    for register in ("IRQ_STATUS", "EVENT_PENDING"):
        ops.read(HEADER[f"SVK_{register}"])
    # W1C of some bits
    ops.write(carrier_address(0, HEADER["SVK_EVENT_STATUS"]), 0x00F)
    ops.read(carrier_address(0, HEADER["SVK_EVENT_STATUS"]))
    # clear and event in the same clock, W1C and event in the same clock
    ops.write(carrier_address(0, HEADER["SVK_COUNTER_CLEAR"]), HEADER["SVK_COUNTER_CLEAR_ALL_MASK"],
              pulses=[("ov", 1), ("co", 0, 5), ("ho", 1)])
    ops.write(carrier_address(0, HEADER["SVK_EVENT_STATUS"]), HEADER["SVK_EVENT_ALL_MASK"],
              pulses=[("ll", 1)])
    for offset in range(HEADER["SVK_COUNTER_FIRST"], HEADER["SVK_COUNTER_FIRST"] + 4 * HEADER["SVK_COUNTER_NUMBER"], 4):
        ops.read(carrier_address(0, offset))
    ops.read(carrier_address(0, HEADER["SVK_EVENT_STATUS"]))
    # saturation
    ops.force(0, 0xFFFFFFFE)
    ops.force(6, 0xFFFFFFF0)
    ops.force(10, 0xFFFFFFFF)
    ops.force(11, 0xFFFFFFFE)
    ops.pulse(("ov", 1), ("co", last, 15), ("aq", last, 7, 0x700000))
    ops.pulse(("ov", 1), ("co", last, 15), ("ho", 1 << last))
    ops.pulse(("ov", 1))
    ops.read(carrier_address(0, HEADER["SVK_OVERRUN_COUNT"]))
    ops.read(carrier_address(last, HEADER["SVK_OVERRUN_COUNT"]))
    ops.read(carrier_address(last, HEADER["SVK_CORRECTED_BYTE_COUNT"]))
    ops.read(carrier_address(last, HEADER["SVK_HUNT_OVERFLOW_COUNT"]))
    ops.pulse(("aq", last, 8, 0x800000))
    ops.read(carrier_address(last, HEADER["SVK_ACQ_DONE_COUNT"]))
    ops.write(carrier_address(last, HEADER["SVK_COUNTER_CLEAR"]), 1 << 11,
              pulses=[("aq", last, 9, 0x900000)])
    ops.read(carrier_address(last, HEADER["SVK_ACQ_DONE_COUNT"]))
    ops.write(carrier_address(last, HEADER["SVK_COUNTER_CLEAR"]), 1 << 10)
    ops.read(carrier_address(last, HEADER["SVK_HUNT_OVERFLOW_COUNT"]))
    ops.write(carrier_address(last, HEADER["SVK_COUNTER_CLEAR"]), 1 << 6)
    ops.read(carrier_address(last, HEADER["SVK_CORRECTED_BYTE_COUNT"]))
    # irq follows enables
    ops.write(carrier_address(last, HEADER["SVK_EVENT_ENABLE"]), 0x800)
    ops.write(carrier_address(last, HEADER["SVK_EVENT_ENABLE"]),
              1 << HEADER["SVK_EVENT_HUNT_OVERFLOW_SHIFT"])
    ops.read(HEADER["SVK_IRQ_STATUS"])
    ops.write(carrier_address(last, HEADER["SVK_EVENT_ENABLE"]), 0x000)
    ops.write(carrier_address(0, HEADER["SVK_EVENT_ENABLE"]), 0)
    ops.wait(3)
    # live status
    ops.level("lock", 1 | (1 << last))
    ops.level("rlock", 1 << last)
    ops.level("flock", 1)
    ops.level("hlock", 1 << last)
    ops.level("abusy", 1, last)
    ops.level("hyp", last, 19)
    ops.level("mer", last, 0x89ABCDEF, 0x01234567)
    ops.level("noise", 0, 0xBEEF)
    for carrier in sorted({0, last}):
        for register in ("STATUS", "MER_ERROR", "MER_SIGNAL", "NOISE"):
            ops.read(carrier_address(carrier, HEADER[f"SVK_{register}"]))
    # 8PSK hypotheses with a map of 8 or more at phase 7 need all seven bits
    for map_number, phase in ((8, 7), (13, 7), (15, 7), (15, 0), (3, 7)):
        ops.level("hyp", last, map_number * 8 + phase)
        word = ops.read(carrier_address(last, HEADER["SVK_STATUS"]))["read"]
        number = (word & HEADER["SVK_STATUS_HYPOTHESIS_MASK"]) >> HEADER["SVK_STATUS_HYPOTHESIS_SHIFT"]
        expect(number >> HEADER["SVK_HYPOTHESIS_MAP_SHIFT"] == map_number and
               number & HEADER["SVK_HYPOTHESIS_PHASE_MASK"] == phase,
               f"hypothesis map {map_number} phase {phase}")
    # hypothesis lock below the carrier lock threshold
    ops.level("lock", 0)
    ops.level("rlock", 0)
    ops.level("hlock", 1)
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    scenario_mer_snapshot(ops, last)
    # acquisition result and a restart: ACQ_DONE cleared by the restart
    program(ops, last, 8, 0, 0x600000)
    start_and_answer(ops, last)
    ops.pulse(("aq", last, 5, 77))
    ops.read(carrier_address(last, HEADER["SVK_STATUS"]))
    scenario_mer_restart(ops, last)


def scenario_mer_restart(ops, last):
    """Every restart, R1 of STOP or START and R2, releases a held snapshot."""
    error = carrier_address(last, HEADER["SVK_MER_ERROR"])
    signal = carrier_address(last, HEADER["SVK_MER_SIGNAL"])
    ops.level("mer", last, 0x210, 0x8000)
    ops.read(error)
    ops.level("mer", last, 0x220, 0x9000)
    expect(not command(ops, last, HEADER["SVK_COMMAND_STOP"])["error"], "STOP accepted")
    expect(ops.read(signal)["read"] == 0x9000, "R1 of STOP releases the snapshot")
    ops.read(error)
    ops.level("mer", last, 0x230, 0xA000)
    expect(not command(ops, last, HEADER["SVK_COMMAND_START"])["error"], "START accepted")
    expect(ops.read(signal)["read"] == 0xA000, "R1 of START releases the snapshot")
    ops.read(error)
    ops.level("mer", last, 0x240, 0xB000)
    ops.wait(3)
    ops.pulse(("no", last, 0))
    ops.wait(12)
    expect(ops.read(signal)["read"] == 0xB000, "R2 releases the snapshot")
    expect(ops.read(carrier_address(last, HEADER["SVK_STATUS"]))["read"] & 1, "carrier enabled")


def scenario_mer_snapshot(ops, last):
    """MER_SIGNAL held by a MER_ERROR read until the next MER_SIGNAL read."""
    error = carrier_address(last, HEADER["SVK_MER_ERROR"])
    signal = carrier_address(last, HEADER["SVK_MER_SIGNAL"])
    # window end between the two reads: the pair stays matched, then live again
    ops.level("mer", last, 0x100, 0x2000)
    ops.read(error)
    ops.level("mer", last, 0x180, 0x3000)
    ops.read(signal)
    ops.read(signal)
    # a second MER_ERROR read replaces the snapshot
    ops.read(error)
    ops.level("mer", last, 0x1C0, 0x4000)
    ops.read(error)
    ops.level("mer", last, 0x1D0, 0x5000)
    ops.read(signal)
    # other carriers and other words in between leave it held
    ops.read(error)
    ops.level("mer", last, 0x1E0, 0x6000)
    if last != 0:
        ops.level("mer", 0, 0x11, 0x22)
        ops.read(carrier_address(0, HEADER["SVK_MER_ERROR"]))
        ops.level("mer", 0, 0x33, 0x44)
        ops.read(carrier_address(0, HEADER["SVK_MER_SIGNAL"]))
    ops.read(carrier_address(last, HEADER["SVK_STATUS"]))
    ops.read(carrier_address(last, HEADER["SVK_NOISE"]))
    ops.read(signal)
    # a released snapshot is not used again
    ops.read(error)
    ops.level("mer", last, 0x1F0, 0x7000)
    ops.read(signal)
    ops.read(signal)


def scenario_pairing(ops, rng):
    """START refused when the resolver threshold reaches the wrong-hypothesis weight."""
    ops.reset()
    carrier = ops.n - 1
    mode = carrier_address(carrier, HEADER["SVK_MODE"])
    resolver = carrier_address(carrier, HEADER["SVK_RESOLVER"])
    keep = HEADER["SVK_MODE_RESET"] & ~HEADER["SVK_MODE_CODE_RATE_MASK"]
    rates = ("1_2", "2_3", "3_4", "5_6", "7_8")
    weights = (64, 128 / 3, 32, 128 / 6, 16)
    for rate, (name, weight) in enumerate(zip(rates, weights)):
        ops.write(mode, keep | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
        setting = HEADER[f"SVK_RESOLVER_RATE_{name}_VALUE"]
        base = setting & ~HEADER["SVK_RESOLVER_THRESHOLD_MASK"]
        largest = math.ceil(weight) - 1
        for threshold in (largest, largest + 1):
            ops.write(resolver, base | (threshold << HEADER["SVK_RESOLVER_THRESHOLD_SHIFT"]))
            decision = start_and_answer(ops, carrier)
            expect(decision["error"] == int(threshold >= weight),
                   f"rate {name} threshold {threshold} against weight {weight:.1f}")
            command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
            ops.wait(4)
        # the header's setting of the rate and the rate 1/2 setting written as such, and
        # nonzero values with zero fields, which are used as written
        window_only = setting & HEADER["SVK_RESOLVER_WINDOW_LOG2_MASK"]
        threshold_only = (largest + 1) << HEADER["SVK_RESOLVER_THRESHOLD_SHIFT"]
        for value in (setting, HEADER["SVK_RESOLVER_RATE_1_2_VALUE"], window_only, threshold_only):
            ops.write(resolver, value)
            decision = start_and_answer(ops, carrier)
            threshold = (value & HEADER["SVK_RESOLVER_THRESHOLD_MASK"]) >> HEADER["SVK_RESOLVER_THRESHOLD_SHIFT"]
            expect(decision["error"] == int(threshold >= weight), f"rate {name} RESOLVER {value:08x}")
            command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
            ops.wait(4)
        # the reset value 0 takes the threshold of the rate's setting
        ops.write(resolver, HEADER["SVK_RESOLVER_RESET"])
        expect(HEADER["SVK_RESOLVER_RESET"] == 0, "RESOLVER resets to 0")
        threshold = (setting & HEADER["SVK_RESOLVER_THRESHOLD_MASK"]) >> HEADER["SVK_RESOLVER_THRESHOLD_SHIFT"]
        decision = start_and_answer(ops, carrier)
        expect(decision["error"] == int(threshold >= weight), f"rate {name} RESOLVER 0")
        ops.read(resolver)
        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
        ops.wait(4)
    ops.read(carrier_address(carrier, HEADER["SVK_STATUS"]))


def scenario_frames(ops, rng):
    """8PSK START refused below four acquisition frames, other modulations unaffected."""
    ops.reset()
    carrier = ops.n - 1
    mode = carrier_address(carrier, HEADER["SVK_MODE"])
    acquisition = carrier_address(carrier, HEADER["SVK_ACQUISITION"])
    resolver = carrier_address(carrier, HEADER["SVK_RESOLVER"])
    status = carrier_address(carrier, HEADER["SVK_STATUS"])
    keep_mode = HEADER["SVK_MODE_RESET"] & ~HEADER["SVK_MODE_MODULATION_MASK"]
    keep_acquisition = HEADER["SVK_ACQUISITION_RESET"] & ~HEADER["SVK_ACQUISITION_FRAMES_MASK"]
    eight = HEADER["SVK_MODULATION_8PSK"]
    minimum = HEADER["SVK_ACQUISITION_FRAMES_MIN_8PSK"]
    program(ops, carrier, 8, 0, 0x600000)

    # every modulation against frames around the bound
    for modulation in (HEADER["SVK_MODULATION_BPSK"], HEADER["SVK_MODULATION_QPSK"],
                       HEADER["SVK_MODULATION_OQPSK"], eight):
        ops.write(mode, keep_mode | modulation)
        for frames in (1, minimum - 1, minimum, minimum + 1, 16):
            ops.write(acquisition, keep_acquisition | frames)
            decision = start_and_answer(ops, carrier)
            refused = modulation == eight and frames < minimum
            expect(decision["error"] == int(refused), f"modulation {modulation} frames {frames}")
            ops.read(status)
            command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
            ops.wait(4)

    # a running QPSK carrier restarted as 8PSK keeps its set until the frames suffice
    ops.write(mode, keep_mode | HEADER["SVK_MODULATION_QPSK"])
    ops.write(acquisition, keep_acquisition | 1)
    expect(not start_and_answer(ops, carrier)["error"], "QPSK with one frame")
    ops.write(mode, keep_mode | eight)
    expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "8PSK restart, one frame")
    ops.read(status)
    ops.write(acquisition, keep_acquisition | minimum)
    expect(not start_and_answer(ops, carrier)["error"], "8PSK restart, enough frames")
    ops.read(status)
    ops.write(acquisition, keep_acquisition | (minimum - 1))
    expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "frames lowered")
    ops.read(status)
    ops.read(acquisition)

    # another carrier with one frame is not held back by the 8PSK shadow
    if ops.n > 1:
        program(ops, 0, 8, 0, 0x600000)
        ops.write(carrier_address(0, HEADER["SVK_ACQUISITION"]), keep_acquisition | 1)
        expect(not start_and_answer(ops, 0)["error"], "QPSK beside an 8PSK carrier")
        command(ops, 0, HEADER["SVK_COMMAND_STOP"])
    command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    ops.wait(4)

    # 8PSK at every code rate with the rate's RESOLVER setting and a timer long enough
    ops.write(acquisition, keep_acquisition | minimum)
    ops.write(carrier_address(carrier, HEADER["SVK_CARRIER_TIMEOUT"]), 64)
    for rate, name in enumerate(("1_2", "2_3", "3_4", "5_6", "7_8")):
        ops.write(mode, eight | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
        ops.write(resolver, HEADER[f"SVK_RESOLVER_RATE_{name}_VALUE"])
        expect(not start_and_answer(ops, carrier)["error"], f"8PSK at rate {name}")
        ops.read(mode)
        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
        ops.wait(4)
    ops.read(status)


MODULATIONS = ("BPSK", "QPSK", "OQPSK", "8PSK")
RATE_NAMES = ("1_2", "2_3", "3_4", "5_6", "7_8")


def timer_table():
    """Smallest TIMEOUT cells of the lock timer table per rate and modulation,
    as (value, checked)."""
    rows = regs_map.parse_list_table(open(regs_map.DOC_PATH).read(), "Lock timer per code rate")
    table = []
    for row in rows:
        cells = {}
        for names, cell in ((("BPSK",), row[4]), (("QPSK", "OQPSK"), row[5]), (("8PSK",), row[6])):
            value, _, note = cell.partition(",")
            for name in names:
                cells[name] = (int(value), note.strip() != "not checked")
        table.append(cells)
    return table


def scenario_timer(ops, rng):
    """START refused when the carrier lock timer is shorter than the flip bound."""
    from regs_model import (hits_pass, lock_timer_checked, lock_timer_pass, map_timeout_pass,
                            smallest_timeout)
    ops.reset()
    carrier = ops.n - 1
    rows = ops.model.timer_rows
    address = {name: carrier_address(carrier, HEADER[f"SVK_{name}"])
               for name in ("MODE", "RESOLVER", "FRAMER", "CARRIER_TIMEOUT", "STATUS")}
    framer_reset = HEADER["SVK_FRAMER_RESET"]
    keep_framer = framer_reset & ~(HEADER["SVK_FRAMER_HITS_MASK"] | HEADER["SVK_FRAMER_MAP_TIMEOUT_MASK"])
    names = RATE_NAMES
    program(ops, carrier, 8, 0, 0x600000)

    def configure(modulation, rate, window, hits, map_timeout):
        setting = HEADER[f"SVK_RESOLVER_RATE_{names[rate]}_VALUE"]
        setting = (setting & ~HEADER["SVK_RESOLVER_WINDOW_LOG2_MASK"]) | window
        ops.write(address["MODE"], modulation | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
        ops.write(address["RESOLVER"], setting)
        ops.write(address["FRAMER"], keep_framer | hits |
                  (map_timeout << HEADER["SVK_FRAMER_MAP_TIMEOUT_SHIFT"]))
        shadow = dict(ops.model.carriers[carrier].shadow)
        return shadow

    def smallest(shadow):
        return smallest_timeout(shadow, rows)

    def try_start(timeout, shadow, label):
        ops.write(address["CARRIER_TIMEOUT"], timeout)
        shadow = dict(shadow, carrier_lock_timeout=timeout)
        passes = (lock_timer_pass(shadow, rows) and map_timeout_pass(shadow, rows) and
                  hits_pass(shadow, rows))
        decision = start_and_answer(ops, carrier)
        expect(decision["error"] == int(not passes), f"{label} TIMEOUT {timeout}")
        if not decision["error"]:
            command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
            ops.wait(4)
        return passes

    eight = HEADER["SVK_MODULATION_8PSK"]
    reset_timeout = HEADER["SVK_CARRIER_TIMEOUT_RESET"]
    default_hits = framer_reset & HEADER["SVK_FRAMER_HITS_MASK"]
    default_map = (framer_reset & HEADER["SVK_FRAMER_MAP_TIMEOUT_MASK"]) >> HEADER["SVK_FRAMER_MAP_TIMEOUT_SHIFT"]

    # every modulation and rate at its RESOLVER setting and the reset FRAMER: the table's
    # smallest TIMEOUT and one less where checked, TIMEOUT 1 where not, the reset value and 0
    table = timer_table()
    for name in MODULATIONS:
        modulation = HEADER[f"SVK_MODULATION_{name}"]
        for rate in range(len(names)):
            window = HEADER[f"SVK_RESOLVER_RATE_{names[rate]}_VALUE"] & HEADER["SVK_RESOLVER_WINDOW_LOG2_MASK"]
            shadow = configure(modulation, rate, window, default_hits, default_map)
            least = smallest(shadow)
            label = f"{name} rate {names[rate]}"
            checked = lock_timer_checked(shadow, rows)
            expect((least, checked) == table[rate][name], f"{label} against the table")
            expect(least <= reset_timeout, f"{label} reset TIMEOUT covers the bound")
            if checked:
                expect(not try_start(least - 1, shadow, label), f"{label} one below refused")
                expect(try_start(least, shadow, label), f"{label} smallest accepted")
            else:
                expect(try_start(1, shadow, label), f"{label} not checked")
            expect(try_start(reset_timeout, shadow, label), f"{label} reset TIMEOUT accepted")
            expect(try_start(0, shadow, label), f"{label} timer off accepted")
        ops.read(address["STATUS"])

    # a RESOLVER of 0 is checked with the window of the rate's setting, which the table assumes
    ops.write(address["FRAMER"], framer_reset)
    ops.write(address["RESOLVER"], HEADER["SVK_RESOLVER_RESET"])
    for name in MODULATIONS:
        modulation = HEADER[f"SVK_MODULATION_{name}"]
        for rate in range(len(names)):
            least, checked = table[rate][name]
            if not checked:
                continue
            ops.write(address["MODE"], modulation | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
            for timeout in (least - 1, least):
                ops.write(address["CARRIER_TIMEOUT"], timeout)
                decision = start_and_answer(ops, carrier)
                expect(decision["error"] == int(timeout < least),
                       f"{name} rate {names[rate]} RESOLVER 0 TIMEOUT {timeout}")
                if not decision["error"]:
                    command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
                    ops.wait(4)

    # HITS of 0 counts as 1 where it is not refused, large windows, the largest map timeout,
    # no map timeout where the flips are dropped
    cases = [(2, 10, 0, 4), (2, 10, 1, 4), (4, 10, 15, 4), (0, 15, 3, 4), (0, 0, 3, 4),
             (3, 15, 2, 9), (2, 10, 3, 0), (0, 8, 3, 1), (1, 8, 3, 0xFFFF), (4, 10, 3, 0xFFFF)]
    for rate, window, hits, map_timeout in cases:
        shadow = configure(eight, rate, window, hits, map_timeout)
        least = smallest(shadow)
        label = f"rate {names[rate]} w {window} H {hits} MAP_TIMEOUT {map_timeout}"
        if least <= 0xFFFF:
            expect(try_start(least, shadow, label), f"{label} smallest passes")
            expect(not try_start(least - 1, shadow, label), f"{label} one below fails")
        else:
            expect(not try_start(0xFFFF, shadow, label), f"{label} out of reach")
        expect(try_start(0, shadow, label), f"{label} timer off")
    expect(smallest(configure(eight, 2, 10, 0, 4)) == smallest(configure(eight, 2, 10, 1, 4)),
           "HITS 0 as 1")
    for modulation in (HEADER["SVK_MODULATION_QPSK"], HEADER["SVK_MODULATION_OQPSK"]):
        for rate, window, hits, map_timeout in ((3, 15, 2, 3), (3, 0, 15, 0xFFFF)):
            shadow = configure(modulation, rate, window, hits, map_timeout)
            least = smallest(shadow)
            label = f"modulation {modulation} w {window} H {hits} MAP_TIMEOUT {map_timeout}"
            if least <= 0xFFFF:
                expect(try_start(least, shadow, label), f"{label} smallest passes")
                expect(not try_start(least - 1, shadow, label), f"{label} one below fails")
            else:
                expect(not try_start(0xFFFF, shadow, label), f"{label} out of reach")

    # rates without ties are not checked for BPSK, QPSK and OQPSK
    for modulation in (HEADER["SVK_MODULATION_BPSK"], HEADER["SVK_MODULATION_QPSK"],
                       HEADER["SVK_MODULATION_OQPSK"]):
        shadow = configure(modulation, 4, 10, 3, 0xFFFF)
        expect(try_start(1, shadow, f"modulation {modulation}"), "rate 7/8 not checked")
    shadow = configure(HEADER["SVK_MODULATION_BPSK"], 3, 15, 15, 0xFFFF)
    expect(try_start(1, shadow, "BPSK rate 5/6"), "BPSK has no tie")

    # a running carrier keeps its set when a restart fails the check
    for modulation, rate in ((eight, 4), (HEADER["SVK_MODULATION_OQPSK"], 3)):
        shadow = configure(modulation, rate, 10, 3, 4)
        ops.write(address["CARRIER_TIMEOUT"], smallest(shadow))
        expect(not start_and_answer(ops, carrier)["error"], f"modulation {modulation} running")
        ops.write(address["CARRIER_TIMEOUT"], smallest(shadow) - 1)
        expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "restart refused")
        ops.read(address["STATUS"])
        ops.read(address["CARRIER_TIMEOUT"])
        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
        ops.wait(4)


def scenario_map_timeout(ops, rng):
    """MAP_TIMEOUT below 3 refused at every modulation and rate with ties."""
    from regs_model import (MAP_TIMEOUT_MIN_TIE, lock_timer_pass, map_timeout_pass, smallest_timeout,
                            tie_group)
    ops.reset()
    carrier = ops.n - 1
    rows = ops.model.timer_rows
    address = {name: carrier_address(carrier, HEADER[f"SVK_{name}"])
               for name in ("MODE", "RESOLVER", "FRAMER", "CARRIER_TIMEOUT", "STATUS")}
    keep_framer = HEADER["SVK_FRAMER_RESET"] & ~HEADER["SVK_FRAMER_MAP_TIMEOUT_MASK"]
    minimum = MAP_TIMEOUT_MIN_TIE
    program(ops, carrier, 8, 0, 0x600000)
    ties = 0
    for name in MODULATIONS:
        modulation = HEADER[f"SVK_MODULATION_{name}"]
        for rate in range(len(RATE_NAMES)):
            ops.write(address["MODE"], modulation | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
            ops.write(address["RESOLVER"], HEADER[f"SVK_RESOLVER_RATE_{RATE_NAMES[rate]}_VALUE"])
            shadow = dict(ops.model.carriers[carrier].shadow)
            tie = tie_group(shadow, rows) > 1
            ties += tie
            # the timer off, the reset timer, and a timer just long enough at the
            # smallest MAP_TIMEOUT accepted
            least = smallest_timeout(dict(shadow, framer_map_timeout=minimum), rows)
            for timeout in (0, HEADER["SVK_CARRIER_TIMEOUT_RESET"], least):
                ops.write(address["CARRIER_TIMEOUT"], timeout)
                for map_timeout in (0, 1, 2, 3, 4):
                    ops.write(address["FRAMER"], keep_framer |
                              (map_timeout << HEADER["SVK_FRAMER_MAP_TIMEOUT_SHIFT"]))
                    trial = dict(shadow, framer_map_timeout=map_timeout, carrier_lock_timeout=timeout)
                    expect(map_timeout_pass(trial, rows) == (not tie or map_timeout >= 3),
                           f"{name} rate {RATE_NAMES[rate]} MAP_TIMEOUT {map_timeout}")
                    # the timer passes below the smallest accepted value, so only the
                    # map check refuses there
                    expect(lock_timer_pass(trial, rows) or map_timeout > minimum,
                           f"{name} rate {RATE_NAMES[rate]} timer at MAP_TIMEOUT {map_timeout}")
                    refused = not (map_timeout_pass(trial, rows) and lock_timer_pass(trial, rows))
                    decision = start_and_answer(ops, carrier)
                    expect(decision["error"] == int(refused),
                           f"{name} rate {RATE_NAMES[rate]} MAP_TIMEOUT {map_timeout} TIMEOUT {timeout}")
                    if not decision["error"]:
                        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
                        ops.wait(4)
            ops.read(address["STATUS"])
    expect(ties == 5, "ties at 8PSK 2/3, 5/6, 7/8 and QPSK, OQPSK 5/6")

    # a running carrier at a tie keeps its set when MAP_TIMEOUT is lowered
    ops.write(address["MODE"], HEADER["SVK_MODULATION_QPSK"] | (3 << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
    ops.write(address["RESOLVER"], HEADER["SVK_RESOLVER_RATE_5_6_VALUE"])
    ops.write(address["CARRIER_TIMEOUT"], HEADER["SVK_CARRIER_TIMEOUT_RESET"])
    ops.write(address["FRAMER"], HEADER["SVK_FRAMER_RESET"])
    expect(not start_and_answer(ops, carrier)["error"], "QPSK rate 5/6 running")
    ops.write(address["FRAMER"], keep_framer | (1 << HEADER["SVK_FRAMER_MAP_TIMEOUT_SHIFT"]))
    expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "restart refused")
    ops.read(address["STATUS"])
    ops.read(address["FRAMER"])


def scenario_framer_hits(ops, rng):
    """HITS below 2 refused at every modulation and rate with ties."""
    from regs_model import (HITS_MIN_TIE, hits_pass, lock_timer_pass, map_timeout_pass,
                            smallest_timeout, tie_group)
    ops.reset()
    carrier = ops.n - 1
    rows = ops.model.timer_rows
    address = {name: carrier_address(carrier, HEADER[f"SVK_{name}"])
               for name in ("MODE", "RESOLVER", "FRAMER", "CARRIER_TIMEOUT", "STATUS")}
    keep_framer = HEADER["SVK_FRAMER_RESET"] & ~HEADER["SVK_FRAMER_HITS_MASK"]
    minimum = HITS_MIN_TIE
    program(ops, carrier, 8, 0, 0x600000)
    ties = 0
    for name in MODULATIONS:
        modulation = HEADER[f"SVK_MODULATION_{name}"]
        for rate in range(len(RATE_NAMES)):
            ops.write(address["MODE"], modulation | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
            ops.write(address["RESOLVER"], HEADER[f"SVK_RESOLVER_RATE_{RATE_NAMES[rate]}_VALUE"])
            shadow = dict(ops.model.carriers[carrier].shadow)
            tie = tie_group(shadow, rows) > 1
            ties += tie

            # timer off, reset timer, timer just long enough at the smallest HITS accepted
            least = smallest_timeout(dict(shadow, framer_hits=minimum), rows)
            for timeout in (0, HEADER["SVK_CARRIER_TIMEOUT_RESET"], least):
                ops.write(address["CARRIER_TIMEOUT"], timeout)
                for hits in (0, 1, 2, 3):
                    ops.write(address["FRAMER"], keep_framer |
                              (hits << HEADER["SVK_FRAMER_HITS_SHIFT"]))
                    trial = dict(shadow, framer_hits=hits, carrier_lock_timeout=timeout)
                    label = f"{name} rate {RATE_NAMES[rate]} HITS {hits}"
                    expect(hits_pass(trial, rows) == (not tie or hits >= 2), label)
                    expect(map_timeout_pass(trial, rows), f"{label} map timeout")
                    # the timer passes below the smallest accepted value, so only the
                    # hits check refuses there
                    expect(lock_timer_pass(trial, rows) or hits > minimum, f"{label} timer")
                    refused = not (hits_pass(trial, rows) and lock_timer_pass(trial, rows))
                    decision = start_and_answer(ops, carrier)
                    expect(decision["error"] == int(refused), f"{label} TIMEOUT {timeout}")
                    if not decision["error"]:
                        command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
                        ops.wait(4)
            ops.read(address["STATUS"])
    expect(ties == 5, "ties at 8PSK 2/3, 5/6, 7/8 and QPSK, OQPSK 5/6")

    # HITS 1 with MAP_TIMEOUT 2 at a tie, and HITS 1 at a rate without ties
    keep_misses = keep_framer & ~HEADER["SVK_FRAMER_MAP_TIMEOUT_MASK"]
    ops.write(address["CARRIER_TIMEOUT"], HEADER["SVK_CARRIER_TIMEOUT_RESET"])
    ops.write(address["FRAMER"], keep_misses | (1 << HEADER["SVK_FRAMER_HITS_SHIFT"]) |
              (2 << HEADER["SVK_FRAMER_MAP_TIMEOUT_SHIFT"]))
    ops.write(address["MODE"], HEADER["SVK_MODULATION_8PSK"] | (4 << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
    ops.write(address["RESOLVER"], HEADER["SVK_RESOLVER_RATE_7_8_VALUE"])
    expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "both FRAMER checks")
    ops.write(address["MODE"], HEADER["SVK_MODULATION_QPSK"] | (4 << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
    expect(not start_and_answer(ops, carrier)["error"], "QPSK rate 7/8 HITS 1")
    command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    ops.wait(4)

    # a running carrier at a tie keeps its set when HITS is lowered
    ops.write(address["MODE"], HEADER["SVK_MODULATION_OQPSK"] | (3 << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
    ops.write(address["RESOLVER"], HEADER["SVK_RESOLVER_RATE_5_6_VALUE"])
    ops.write(address["FRAMER"], HEADER["SVK_FRAMER_RESET"])
    expect(not start_and_answer(ops, carrier)["error"], "OQPSK rate 5/6 running")
    ops.write(address["FRAMER"], keep_framer | (1 << HEADER["SVK_FRAMER_HITS_SHIFT"]))
    expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "restart refused")
    ops.read(address["STATUS"])
    ops.read(address["FRAMER"])


def scenario_defaults(ops, rng):
    """START from reset values with only MODE and NCO_WORD written, every
    modulation and rate, and the rate's resolver setting in the active set."""
    fields = (("resolver_window_log2", "WINDOW_LOG2"), ("resolver_margin", "MARGIN"),
              ("resolver_threshold", "THRESHOLD"))
    for name in MODULATIONS:
        for rate in range(len(RATE_NAMES)):
            ops.reset()
            carrier = rng.randrange(ops.n)
            label = f"{name} rate {RATE_NAMES[rate]} carrier {carrier}"
            ops.write(carrier_address(carrier, HEADER["SVK_MODE"]),
                      HEADER[f"SVK_MODULATION_{name}"] | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"]))
            ops.write(carrier_address(carrier, HEADER["SVK_NCO_WORD"]), rng.getrandbits(32))
            expect(not start_and_answer(ops, carrier)["error"], f"{label} reset values")
            # the restart log line carries the active set, here the header's setting of the rate
            setting = HEADER[f"SVK_RESOLVER_RATE_{RATE_NAMES[rate]}_VALUE"]
            active = ops.model.carriers[carrier].active
            for field, register_field in fields:
                want = ((setting & HEADER[f"SVK_RESOLVER_{register_field}_MASK"])
                        >> HEADER[f"SVK_RESOLVER_{register_field}_SHIFT"])
                expect(active[field] == want, f"{label} active {field}")
            ops.read(carrier_address(carrier, HEADER["SVK_RESOLVER"]))
            ops.read(carrier_address(carrier, HEADER["SVK_STATUS"]))
            # a second carrier at the reset rates breaks rule 4
            if ops.n > 1:
                other = (carrier + 1) % ops.n
                expect(command(ops, other, HEADER["SVK_COMMAND_START"])["error"] == 1,
                       f"{label} second reset carrier")


def scenario_reset(ops, rng):
    """Access in the first clock after reset, reset in mid-access."""
    ops.reset()
    ops.reset_read(HEADER["SVK_ID"])
    ops.reset_read(carrier_address(0, HEADER["SVK_DECIMATION"]))
    ops.write(carrier_address(0, HEADER["SVK_NCO_WORD"]), 0xA5A5A5A5)
    ops.abort(carrier_address(0, HEADER["SVK_NCO_WORD"]), 0x11111111, 1)
    ops.read(carrier_address(0, HEADER["SVK_NCO_WORD"]))
    ops.abort(carrier_address(0, HEADER["SVK_NCO_WORD"]), 0x22222222, 0)
    ops.read(carrier_address(0, HEADER["SVK_NCO_WORD"]))
    # START cut at its last wait state, and in the middle
    for access in (ops.n + 6, 3):
        ops.abort(carrier_address(1 % ops.n, HEADER["SVK_CONTROL"]), 1, access)
        ops.read(carrier_address(1 % ops.n, HEADER["SVK_STATUS"]))
        ops.read(HEADER["SVK_ENABLE_STATUS"])
    # running carrier, then reset: carrier stopped with epoch 0
    program(ops, 0, 4, 1, 0x700000)
    start_and_answer(ops, 0)
    ops.pulse(("ov", 1))
    ops.level("mer", 0, 0x55, 0x66)
    ops.read(carrier_address(0, HEADER["SVK_MER_ERROR"]))
    ops.level("mer", 0, 0x77, 0x88)
    ops.reset(2)
    ops.read(carrier_address(0, HEADER["SVK_MER_SIGNAL"]))
    ops.read(carrier_address(0, HEADER["SVK_STATUS"]))
    ops.read(carrier_address(0, HEADER["SVK_OVERRUN_COUNT"]))


def scenario_random(ops, rng):
    """Random traffic over a few carriers with random unit behaviour."""
    ops.reset()
    n = ops.n
    carriers = list(range(min(n, 6)))
    all_idle = (1 << n) - 1
    idle = all_idle
    for _ in range(700):
        choice = rng.random()
        c = rng.choice(carriers)
        if choice < 0.15:
            ratio = rng.choice([2, 3, 4, 5, 8, 12, 16, 33, 64])
            program(ops, c, ratio, rng.randint(0, 3), rng.randint(0x400000, 0x800000))
        elif choice < 0.30:
            command(ops, c, rng.choice([1, 1, 2, 0, 3]))
        elif choice < 0.40:
            if ops.model.outstanding is not None and rng.random() < 0.8:
                c = ops.model.outstanding[0]
            ops.pulse(("no", c, int(rng.random() < 0.25)))
        elif choice < 0.50:
            idle = all_idle & ~(rng.getrandbits(len(carriers))) if rng.random() < 0.5 else all_idle
            ops.level("idle", idle)
        elif choice < 0.65:
            names = rng.sample(["ov", "ll", "sl", "rt", "ps", "sy", "un", "de", "dr"], 3)
            pulses = [(name, rng.getrandbits(len(carriers))) for name in names]
            if rng.random() < 0.5:
                pulses.append(("co", c, rng.randint(0, 15)))
            if rng.random() < 0.2:
                pulses.append(("aq", c, rng.getrandbits(11), rng.getrandbits(32)))
            ops.pulse(*pulses)
        elif choice < 0.75:
            ops.write(coef_address(c, rng.randint(0, 4), rng.randint(0, 6)), rng.getrandbits(32))
        elif choice < 0.85:
            offset = rng.choice([0x04, 0x08, 0x0C, 0x20, 0x40, 0x58, 0x64, 0x84, 0x8C])
            ops.read(carrier_address(c, offset))
        elif choice < 0.92:
            register = rng.choice(["EVENT_STATUS", "EVENT_ENABLE", "COUNTER_CLEAR"])
            ops.write(carrier_address(c, HEADER[f"SVK_{register}"]), rng.getrandbits(12),
                      pulses=[("ov", 1 << c)] if rng.random() < 0.3 else [])
        else:
            ops.wait(rng.randint(1, 20))
    ops.level("idle", all_idle)
    ops.wait(30)
    for c in carriers:
        for offset in (0x04, 0x20, 0x40, 0x44, 0x58, 0x84, 0x8C):
            ops.read(carrier_address(c, offset))


# ----------------------------------------------------------------------------
# Burst mode
# ----------------------------------------------------------------------------
BURST_REGISTERS = ("BURST", "BURST_DETECT", "BURST_GEAR", "BURST_TIMING_GAIN", "BURST_CARRIER_GAIN")
BURST_STATUS_REGISTERS = ("BURST_METRIC", "BURST_FREQUENCY", "BURST_TIMING", "BURST_STATE")
BURST_COUNTERS = ("BURST_CONFIRMED_COUNT", "BURST_ABANDONED_COUNT", "SYNC_ERROR_COUNT")


def burst_word(enable, packets, confirm):
    return ((enable << HEADER["SVK_BURST_ENABLE_SHIFT"]) |
            (packets << HEADER["SVK_BURST_PACKETS_SHIFT"]) |
            (confirm << HEADER["SVK_BURST_CONFIRM_SHIFT"]))


def mode_word(modulation, rate):
    return modulation | (rate << HEADER["SVK_MODE_CODE_RATE_SHIFT"])


def acq_requests(ops, carrier, since):
    """ACQREQ lines of the model log from index since that name the carrier."""
    count = 0
    for line in ops.model.log[since:]:
        parts = line.split()
        if parts[0] == "ACQREQ" and (int(parts[2], 16) >> carrier) & 1:
            count += 1
    return count


def spec_length_examples():
    """(modulation, N, rate index, NS) from the examples table of the burst mode chapter."""
    rows = regs_map.parse_list_table(open("doc/interface/burst.rst").read(),
                                     "Payload length NS, examples")
    examples = []
    for row in rows:
        for rate, cell in enumerate(row[2:7]):
            examples.append((row[0], int(row[1]), rate, int(cell.replace(",", ""))))
    return examples


def scenario_burst_map(ops, rng):
    """Reset values, read-back, refused writes and illegal PACKETS and CONFIRM."""
    from regs_map import register_reset
    ops.reset()
    _, carrier_regs = regs_map.load_doc()
    carriers = sorted({0, ops.n // 2, ops.n - 1})
    reset = {name: register_reset(carrier_regs[name], ops.model.params)
             for name in BURST_REGISTERS + BURST_STATUS_REGISTERS + BURST_COUNTERS}
    expect(reset["BURST"] == burst_word(0, 1, 8), "BURST resets to ENABLE 0, PACKETS 1, CONFIRM 8")
    expect(reset["BURST_DETECT"] == 0x1400 and reset["BURST_GEAR"] == 0x200, "detector and gear")
    expect(reset["BURST_STATE"] is None, "BURST_STATE is live")
    for carrier in carriers:
        for name, value in reset.items():
            decision = ops.read(carrier_address(carrier, HEADER[f"SVK_{name}"]))
            if value is not None:
                expect(decision["read"] == value and not decision["error"], f"{name} reset")

    # every RW field with legal values, reserved bits set
    for carrier in carriers:
        for _ in range(6):
            for name in BURST_REGISTERS:
                value = rng.getrandbits(32)
                if name == "BURST":
                    value &= ~(HEADER["SVK_BURST_PACKETS_MASK"] | HEADER["SVK_BURST_CONFIRM_MASK"])
                    value |= burst_word(0, rng.randint(1, 16), rng.randint(0, 16))
                address = carrier_address(carrier, HEADER[f"SVK_{name}"])
                expect(not ops.write(address, value)["error"], f"{name} write")
                mask = sum(f.mask for f in carrier_regs[name].fields)
                expect(ops.read(address)["read"] == value & mask, f"{name} read-back")
        for name in BURST_STATUS_REGISTERS + BURST_COUNTERS:
            decision = ops.write(carrier_address(carrier, HEADER[f"SVK_{name}"]), rng.getrandbits(32))
            expect(decision["error"] == 1, f"{name} write refused")

    # PACKETS 1 to 16 and CONFIRM 0 to 16 accepted, the rest refused with nothing changed
    address = carrier_address(carriers[-1], HEADER["SVK_BURST"])
    ops.write(address, burst_word(1, 5, 3))
    for packets in range(32):
        for confirm in (0, 1, 15, 16, 17, 24, 31):
            decision = ops.write(address, burst_word(rng.randint(0, 1), packets, confirm))
            legal = 1 <= packets <= 16 and confirm <= 16
            expect(decision["error"] == int(not legal), f"PACKETS {packets} CONFIRM {confirm}")
        ops.read(address)
    ops.write(address, burst_word(1, 5, 3))
    for value in (burst_word(1, 0, 3), burst_word(1, 17, 3), burst_word(1, 5, 17),
                  burst_word(0, 31, 31)):
        expect(ops.write(address, value)["error"] == 1, "illegal BURST refused")
        expect(ops.read(address)["read"] == burst_word(1, 5, 3), "refused BURST write kept nothing")
    expect(ops.write(address, burst_word(1, 16, 16), strobe=0x7)["error"] == 1, "partial strobe")
    ops.read(address)


def scenario_burst_start(ops, rng):
    """START checks of burst mode and the acquisition request."""
    ops.reset()
    carrier = ops.n - 1
    address = {name: carrier_address(carrier, HEADER[f"SVK_{name}"])
               for name in ("BURST", "MODE", "ACQUISITION", "CARRIER_TIMEOUT", "FRAMER", "STATUS",
                            "RESOLVER")}
    program(ops, carrier, 8, 0, 0x600000)
    keep_acquisition = HEADER["SVK_ACQUISITION_RESET"] & ~HEADER["SVK_ACQUISITION_FRAMES_MASK"]
    keep_framer = HEADER["SVK_FRAMER_RESET"] & ~HEADER["SVK_FRAMER_MAP_TIMEOUT_MASK"]

    def attempt(burst, modulation, rate, label, refused):
        ops.write(address["BURST"], burst_word(burst, rng.randint(1, 16), rng.randint(0, 16)))
        ops.write(address["MODE"], mode_word(modulation, rate))
        since = len(ops.model.log)
        decision = start_and_answer(ops, carrier)
        expect(decision["error"] == int(refused), label)
        if not decision["error"]:
            expect(acq_requests(ops, carrier, since) == int(not burst), f"{label} acquisition request")
            ops.read(address["STATUS"])
            command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
            ops.wait(4)

    # OQPSK refused in burst mode at every rate, the others accepted
    for name in MODULATIONS:
        modulation = HEADER[f"SVK_MODULATION_{name}"]
        for rate in range(len(RATE_NAMES)):
            for burst in (1, 0):
                refused = burst and modulation == HEADER["SVK_MODULATION_OQPSK"]
                attempt(burst, modulation, rate, f"{name} rate {RATE_NAMES[rate]} burst {burst}",
                        refused)

    # the 8PSK frames check and the lock timer do not apply to a burst carrier
    eight = HEADER["SVK_MODULATION_8PSK"]
    ops.write(address["ACQUISITION"], keep_acquisition | 1)
    for rate in range(len(RATE_NAMES)):
        attempt(1, eight, rate, f"8PSK burst one frame rate {RATE_NAMES[rate]}", False)
        attempt(0, eight, rate, f"8PSK one frame rate {RATE_NAMES[rate]}", True)
    ops.write(address["ACQUISITION"], HEADER["SVK_ACQUISITION_RESET"])
    ops.write(address["CARRIER_TIMEOUT"], 1)
    for name, modulation, rate in (("8PSK", eight, 0), ("8PSK", eight, 4),
                                   ("QPSK", HEADER["SVK_MODULATION_QPSK"], 3)):
        attempt(1, modulation, rate, f"{name} burst timer 1 rate {RATE_NAMES[rate]}", False)
        attempt(0, modulation, rate, f"{name} timer 1 rate {RATE_NAMES[rate]}", True)
    ops.write(address["CARRIER_TIMEOUT"], HEADER["SVK_CARRIER_TIMEOUT_RESET"])

    # the map timeout and hits checks still apply
    ops.write(address["FRAMER"], keep_framer | (1 << HEADER["SVK_FRAMER_MAP_TIMEOUT_SHIFT"]))
    attempt(1, eight, 1, "8PSK burst MAP_TIMEOUT 1 at a tie", True)
    attempt(1, eight, 2, "8PSK burst MAP_TIMEOUT 1 without a tie", False)
    ops.write(address["FRAMER"], (HEADER["SVK_FRAMER_RESET"] & ~HEADER["SVK_FRAMER_HITS_MASK"]) |
              (1 << HEADER["SVK_FRAMER_HITS_SHIFT"]))
    attempt(1, eight, 1, "8PSK burst HITS 1 at a tie", True)
    attempt(1, eight, 2, "8PSK burst HITS 1 without a tie", False)
    ops.write(address["FRAMER"], HEADER["SVK_FRAMER_RESET"])

    # mode switch of a running carrier, and a refused switch that keeps the running set
    ops.write(address["MODE"], mode_word(HEADER["SVK_MODULATION_OQPSK"], 0))
    ops.write(address["BURST"], burst_word(0, 3, 8))
    since = len(ops.model.log)
    expect(not start_and_answer(ops, carrier)["error"], "continuous OQPSK running")
    expect(acq_requests(ops, carrier, since) == 1, "continuous carrier requests acquisition")
    ops.write(address["BURST"], burst_word(1, 3, 8))
    expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "switch to OQPSK burst")
    ops.read(address["STATUS"])
    ops.write(address["MODE"], mode_word(HEADER["SVK_MODULATION_QPSK"], 2))
    since = len(ops.model.log)
    expect(not start_and_answer(ops, carrier)["error"], "switch to QPSK burst")
    expect(acq_requests(ops, carrier, since) == 0, "burst carrier requests no acquisition")
    ops.write(address["BURST"], burst_word(0, 3, 8))
    since = len(ops.model.log)
    expect(not start_and_answer(ops, carrier)["error"], "switch back to continuous")
    expect(acq_requests(ops, carrier, since) == 1, "continuous again requests acquisition")
    ops.read(address["STATUS"])


def scenario_burst_length(ops, rng):
    """NS, fill and burst rate in the active set for every modulation, rate and N."""
    from regs_model import burst_length, own_rate
    names = {"BPSK": 0, "QPSK": 1, "8PSK": 3}
    for modulation_name, packets, rate, symbols in spec_length_examples():
        got = burst_length(packets, rate, names[modulation_name])[0]
        expect(got == symbols, f"model NS {got} against the burst chapter's {symbols}")
    expect(burst_length(16, 0, 0)[0] < 1 << 16, "NS fits 16 bits")

    ops.reset()
    n = ops.n
    other = 0 if n > 1 else None
    if other is not None:
        program(ops, other, 64, 3, 0x400000)
        expect(not start_and_answer(ops, other)["error"], "slow carrier beside the tested one")
    candidates = [c for c in range(n) if c != other]
    for name in MODULATIONS:
        modulation = HEADER[f"SVK_MODULATION_{name}"]
        burst = int(name != "OQPSK")
        for rate in range(len(RATE_NAMES)):
            for packets in range(1, 17):
                carrier = rng.choice(candidates)
                halfbands = rng.randint(0, 3)
                ratio = rng.randint(3 if halfbands == 0 else 2, 64)
                program(ops, carrier, ratio, halfbands, rng.randint(0x400000, 0x800000))
                ops.write(carrier_address(carrier, HEADER["SVK_BURST"]),
                          burst_word(burst, packets, rng.randint(0, 16)))
                ops.write(carrier_address(carrier, HEADER["SVK_MODE"]), mode_word(modulation, rate))
                label = f"{name} rate {RATE_NAMES[rate]} N {packets} carrier {carrier}"
                expect(not start_and_answer(ops, carrier, settle=8)["error"], label)
                active = ops.model.carriers[carrier].active
                symbols, fill = burst_length(packets, rate, modulation)
                expect(0 <= fill < (1, 2, 2, 3)[modulation], f"{label} fill below m")
                expect((active["burst_symbols"], active["burst_fill"]) == (symbols, fill), label)
                expect(active["burst_rate"] == own_rate(ops.model.carriers[carrier].shadow), label)
                command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
                ops.wait(4)


def scenario_burst_status(ops, rng):
    """Detection records kept across restarts, live burst state."""
    ops.reset()
    n = ops.n
    carriers = sorted({0, n // 2, n - 1})

    def read_record(carrier):
        return [ops.read(carrier_address(carrier, HEADER[f"SVK_{name}"]))["read"]
                for name in ("BURST_METRIC", "BURST_FREQUENCY", "BURST_TIMING")]

    def status(carrier, metric, on_time, frequency, offset):
        return ("bs", carrier, metric | (on_time << 16), frequency, offset & 0x1FFFF)

    records = {}
    for carrier in carriers:
        record = (rng.getrandbits(16), rng.randint(0, 1), rng.getrandbits(32),
                  rng.randint(-(1 << 16), (1 << 16) - 1))
        ops.pulse(status(carrier, *record))
        records[carrier] = record
    # extreme offsets and the other carriers untouched
    ops.pulse(status(carriers[-1], 0xFFFF, 1, 0xFFFFFFFF, -(1 << 16)))
    records[carriers[-1]] = (0xFFFF, 1, 0xFFFFFFFF, -(1 << 16))
    for carrier in carriers:
        metric, on_time, frequency, offset = records[carrier]
        expect(read_record(carrier) == [metric, frequency, (offset & 0x1FFFF) | (on_time << 24)],
               f"record of carrier {carrier}")
    if n < 16:
        ops.pulse(status(n, 0x1234, 1, 0x5678, 3))
        ops.pulse(status(15, 0x1234, 1, 0x5678, 3))
        for carrier in carriers:
            read_record(carrier)

    # kept across STOP, START and enable restarts, and stored in a restart clock
    carrier = carriers[-1]
    program(ops, carrier, 8, 0, 0x600000)
    ops.write(carrier_address(carrier, HEADER["SVK_BURST"]), burst_word(1, 2, 8))
    start_and_answer(ops, carrier)
    before = read_record(carrier)
    command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    expect(read_record(carrier) == before, "record kept across STOP")
    ops.wait(4)
    ops.write(carrier_address(carrier, HEADER["SVK_CONTROL"]), HEADER["SVK_COMMAND_START"],
              pulses=[status(carrier, 0x0A0B, 0, 0x0C0D0E0F, 0x10000)])
    expect(read_record(carrier) == [0x0A0B, 0x0C0D0E0F, 0x10000], "stored in the START clock")
    ops.pulse(status(carrier, 0x0A0C, 0, 0x0C0D0E0F, 0x10000))
    expect(read_record(carrier) == [0x0A0C, 0x0C0D0E0F, 0x10000], "stored after the START")
    ops.wait(3)
    ops.pulse(("no", carrier, 0))
    ops.wait(12)
    expect(read_record(carrier) == [0x0A0C, 0x0C0D0E0F, 0x10000], "kept across R2")
    ops.read(carrier_address(carrier, HEADER["SVK_STATUS"]))

    # burst state is live, every value of the field
    for value in (1, 2, 0, 3, 2):
        for index, c in enumerate(carriers):
            ops.level("bstate", c, (value + index) % 4)
        for c in carriers:
            word = ops.read(carrier_address(c, HEADER["SVK_BURST_STATE"]))["read"]
            expect(word == (value + carriers.index(c)) % 4, f"BURST_STATE of carrier {c}")
    ops.level("bstate", carrier, 2)
    ops.wait(5)
    ops.read(carrier_address(carrier, HEADER["SVK_BURST_STATE"]))
    for c in carriers:
        ops.level("bstate", c, 0)

    # reset clears the records
    ops.reset(2)
    for c in carriers:
        expect(read_record(c) == [0, 0, 0], f"record of carrier {c} after reset")


def scenario_burst_events(ops, rng):
    """Events 13 to 15 with counters 13, 12 and 14, clears, saturation and the interrupt."""
    ops.reset()
    n = ops.n
    last = n - 1
    pulses = {"ab": "BURST_ABANDONED", "cf": "BURST_CONFIRMED", "se": "SYNC_ERROR"}
    counter_of = {"ab": "BURST_ABANDONED_COUNT", "cf": "BURST_CONFIRMED_COUNT",
                  "se": "SYNC_ERROR_COUNT"}
    expect((HEADER["SVK_BURST_CONFIRMED_COUNT"] - HEADER["SVK_COUNTER_FIRST"]) // 4 == 12 and
           (HEADER["SVK_BURST_ABANDONED_COUNT"] - HEADER["SVK_COUNTER_FIRST"]) // 4 == 13 and
           (HEADER["SVK_SYNC_ERROR_COUNT"] - HEADER["SVK_COUNTER_FIRST"]) // 4 == 14,
           "counters 12 to 14")
    expected = {c: {name: 0 for name in pulses} for c in range(n)}
    for name, event in pulses.items():
        mask = 1 | (1 << last)
        for _ in range(rng.randint(1, 4)):
            ops.pulse((name, mask))
            for c in {0, last}:
                expected[c][name] += 1
        for c in sorted({0, last}):
            word = ops.read(carrier_address(c, HEADER["SVK_EVENT_STATUS"]))["read"]
            expect(word & (1 << HEADER[f"SVK_EVENT_{event}_SHIFT"]), f"{event} pending")
    ops.pulse(("ab", 1), ("cf", 1), ("se", 1 << last))
    expected[0]["ab"] += 1
    expected[0]["cf"] += 1
    expected[last]["se"] += 1
    for c in sorted({0, last}):
        for name, register in counter_of.items():
            value = ops.read(carrier_address(c, HEADER[f"SVK_{register}"]))["read"]
            expect(value == expected[c][name], f"{register} of carrier {c}")
    if n > 2:
        for register in counter_of.values():
            expect(ops.read(carrier_address(1, HEADER[f"SVK_{register}"]))["read"] == 0,
                   f"{register} of an idle carrier")

    # W1C of each new bit, with and without the event in the same clock
    for name, event in pulses.items():
        bit = 1 << HEADER[f"SVK_EVENT_{event}_SHIFT"]
        ops.write(carrier_address(0, HEADER["SVK_EVENT_STATUS"]), bit)
        expect(not ops.read(carrier_address(0, HEADER["SVK_EVENT_STATUS"]))["read"] & bit, "cleared")
        ops.write(carrier_address(0, HEADER["SVK_EVENT_STATUS"]), bit, pulses=[(name, 1)])
        expect(ops.read(carrier_address(0, HEADER["SVK_EVENT_STATUS"]))["read"] & bit, "event wins")

    # COUNTER_CLEAR of each new counter alone, then with its event in the same clock
    for name, register in counter_of.items():
        index = (HEADER[f"SVK_{register}"] - HEADER["SVK_COUNTER_FIRST"]) // 4
        address = carrier_address(0, HEADER[f"SVK_{register}"])
        ops.write(carrier_address(0, HEADER["SVK_COUNTER_CLEAR"]), 1 << index)
        expect(ops.read(address)["read"] == 0, f"{register} cleared")
        ops.pulse((name, 1))
        ops.write(carrier_address(0, HEADER["SVK_COUNTER_CLEAR"]), 1 << index, pulses=[(name, 1)])
        expect(ops.read(address)["read"] == 1, f"{register} cleared and counted")
        if last != 0:
            expect(ops.read(carrier_address(last, HEADER[f"SVK_{register}"]))["read"] ==
                   expected[last][name], f"{register} of the other carrier kept")

    # saturation of counters 12 to 14
    for index in (12, 13, 14):
        ops.force(index, 0xFFFFFFFE)
    ops.pulse(("ab", 1), ("cf", 1), ("se", 1))
    ops.pulse(("ab", 1), ("cf", 1), ("se", 1))
    for register in counter_of.values():
        expect(ops.read(carrier_address(0, HEADER[f"SVK_{register}"]))["read"] == 0xFFFFFFFF,
               f"{register} saturates")

    # interrupt from each new event alone
    ops.write(carrier_address(0, HEADER["SVK_EVENT_STATUS"]), HEADER["SVK_EVENT_ALL_MASK"])
    ops.write(carrier_address(last, HEADER["SVK_EVENT_STATUS"]), HEADER["SVK_EVENT_ALL_MASK"])
    for name, event in pulses.items():
        bit = 1 << HEADER[f"SVK_EVENT_{event}_SHIFT"]
        ops.write(carrier_address(last, HEADER["SVK_EVENT_ENABLE"]), bit)
        expect(ops.read(carrier_address(last, HEADER["SVK_EVENT_ENABLE"]))["read"] == bit, "enable")
        ops.pulse((name, 1 << last))
        expect(ops.read(HEADER["SVK_IRQ_STATUS"])["read"] == 1 << last, f"{event} interrupt")
        ops.write(carrier_address(last, HEADER["SVK_EVENT_STATUS"]), bit)
        ops.wait(2)
        expect(ops.read(HEADER["SVK_IRQ_STATUS"])["read"] == 0, f"{event} interrupt cleared")
    ops.write(carrier_address(last, HEADER["SVK_EVENT_ENABLE"]), 0)
    ops.write(carrier_address(0, HEADER["SVK_COUNTER_CLEAR"]), HEADER["SVK_COUNTER_CLEAR_ALL_MASK"])
    for register in counter_of.values():
        expect(ops.read(carrier_address(0, HEADER[f"SVK_{register}"]))["read"] == 0, "clear all")


def scenario_burst_idle(ops, rng):
    """RESTART_BUSY held by burst_regs_idle, which the testbench drives for carrier 9."""
    ops.reset()
    expect(ops.n >= 10, "burst_idle needs carrier 9")
    carrier = 9
    all_idle = (1 << ops.n) - 1
    status = carrier_address(carrier, HEADER["SVK_STATUS"])
    busy = HEADER["SVK_STATUS_RESTART_BUSY_MASK"]
    program(ops, carrier, 8, 0, 0x600000)
    ops.write(carrier_address(carrier, HEADER["SVK_BURST"]), burst_word(1, 4, 8))
    expect(not start_and_answer(ops, carrier)["error"], "burst carrier 9 running")
    ops.level("idle", all_idle & ~(1 << carrier))
    command(ops, carrier, HEADER["SVK_COMMAND_STOP"])
    ops.wait(10)
    expect(ops.read(status)["read"] & busy, "busy held by the detector")
    expect(command(ops, carrier, HEADER["SVK_COMMAND_START"])["error"] == 1, "START while busy")
    ops.level("idle", all_idle)
    ops.wait(2)
    expect(not ops.read(status)["read"] & busy, "busy released")
    expect(not start_and_answer(ops, carrier)["error"], "START after release")
    ops.read(status)


SCENARIOS = {"map": scenario_map, "rules": scenario_rules, "table": scenario_table,
             "equal": scenario_rate_equal, "busy": scenario_busy,
             "events": scenario_events, "reset": scenario_reset, "random": scenario_random,
             "pairing": scenario_pairing, "frames": scenario_frames,
             "timer": scenario_timer, "map_timeout": scenario_map_timeout,
             "framer_hits": scenario_framer_hits,
             "defaults": scenario_defaults, "burst_map": scenario_burst_map,
             "burst_start": scenario_burst_start, "burst_length": scenario_burst_length,
             "burst_status": scenario_burst_status, "burst_events": scenario_burst_events,
             "burst_idle": scenario_burst_idle}


def generate(directory, names, carriers, seed):
    ops = Ops(carriers)
    rng = random.Random(seed)
    for name in names.split(","):
        SCENARIOS[name](ops, rng)
    with open(f"{directory}/ops.txt", "w") as f:
        f.write("\n".join(ops.lines) + "\n")
    with open(f"{directory}/expected.log", "w") as f:
        f.write("\n".join(ops.model.log) + "\n")
    print(f"regs_test: {len(ops.lines)} operations, {len(ops.model.log)} expected log lines")


def split_segments(lines):
    """Log lines grouped per reset segment and sorted within a clock."""
    segments = [[]]
    for line in lines:
        if line == "RELEASE":
            segments.append([])
        elif line and not line.startswith("END"):
            parts = line.split()
            segments[-1].append((int(parts[1]), line))
    return [sorted(s) for s in segments]


def check(directory):
    expected = split_segments(open(f"{directory}/expected.log").read().splitlines())
    actual = split_segments(open(f"{directory}/sim.log").read().splitlines())
    errors = 0
    if len(expected) != len(actual):
        print(f"regs_test: {len(actual)} reset segments, expected {len(expected)}")
        errors += 1
    lines = 0
    for index, (want, got) in enumerate(zip(expected, actual)):
        for position in range(max(len(want), len(got))):
            w = want[position][1] if position < len(want) else "(none)"
            g = got[position][1] if position < len(got) else "(none)"
            lines += 1
            if w != g:
                errors += 1
                if errors <= 12:
                    print(f"regs_test: segment {index}\n  expected {w}\n  got      {g}")
    if errors:
        print(f"TEST FAILED {errors} log mismatches")
        return 1
    print(f"regs_test: {lines} log lines match")
    return 0


if __name__ == "__main__":
    if sys.argv[1] == "gen":
        generate(sys.argv[2], sys.argv[3], int(sys.argv[4]), int(sys.argv[5]))
    else:
        sys.exit(check(sys.argv[2]))
