#!/usr/bin/env python3
# ============================================================================
# svk_top_gen.py : top-level stimulus, expected packets and APB program
# ============================================================================

import argparse
import os
import sys

import numpy as np

import svk_burst_top as burst
import svk_burst_tx as btx
import svk_channel as ch
import svk_flip_search
import svk_framing as fr
import svk_receiver as rx
import svk_regmap
import svk_scenario
import svk_settings
import svk_symmetry

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
REPO_DIR = os.path.dirname(os.path.dirname(MODEL_DIR))
HEADER = os.path.join(REPO_DIR, "sw", "svk_regs.h")

# MER over consecutive windows of 4,096 symbols, 20,480 in all
MER_WINDOWS = 5
MER_TOLERANCE_DB = 0.3

# the model must receive its own stimulus cleanly at high Es/N0
MODEL_CHECK_ESN0_DB = 18.0
MODEL_SER_LIMIT = 1e-4

# ADC sample 0 reaches the block at testbench cycle 9, and a START written from
# cycle N restarts its carrier after the setup, access and wait-state cycles
ADC_FIRST_CYCLE = 9
# adc_gap_percent 100 holds adc_valid low from the first cycle, and adc_resume
# sends sample 0 in the cycle after the planned one
ADC_HELD_PERCENT = 100
ADC_RESUME_CYCLES = 1
# cycles between a slip read of slip_trace_plan and the next step of the carrier
SLIP_TRACE_LEAD = 1000
# cycles that the reads of one at_cycle can take before the next one
SLIP_TRACE_GAP = 200
START_ACCESS_CYCLES = 2
# a quarter-turn trace polls CYCLE_SLIP from this many cycles ahead of its step
# over a span that holds the chain delay and 64 symbols at 4 Msym/s and above
TURN_TRACE_LEAD = 200
TURN_TRACE_CYCLES = 8000

# clocks from the end of the START write to the enable, most of them the norm
# check of the matched filter by the engine
START_ENABLE_CYCLES = 24

# Bytes that one step can spoil: two resolver windows of code bits, one sync
# period with the old polarity and 97 traceback steps on each side
SLIP_POLARITY_BYTES = fr.CODEWORD_BYTES
SLIP_TRACEBACK_BITS = 194

# bits from lock to the last bit of the first delivered codeword beyond
# max(7, 10 - H) periods (framer chapter, section 9)
FIRST_CODEWORD_BITS = 19576
# carrier lock detector window of the LOCK register's reset value
LOCK_WINDOW_SYMBOLS = 256
# periods over which the framer model looks for a confirmed lock
FLIP_SEARCH_PERIODS = 600

# first payload byte and byte step of the sync-like pairs of place_false_locks
FALSE_PAIR_FIRST_BYTE = 150
FALSE_PAIR_STEP = 4

# symbols that a resolver timeout must keep from the end of an acquisition job
ACQ_TRACE_MARGIN = 60

# Cycles that the block's interpolant of a carrier may lag the model's item of
# the same index (the pipeline from the ADC through timing recovery), and the
# least distance of an acq_status read from the start or the end of a job
ACQ_ITEM_SLACK_CYCLES = 2000
ACQ_STATUS_MARGIN = 20000
ACQ_STATUS_POLL_CYCLES = 1000
# acquisition bins of the block and the model may differ by one
ACQ_BIN_TOLERANCE = 1

# lock threshold of the model's own receiver where a test programs one out of reach
MODEL_LOCK_THRESHOLD = 0x2000

# A status word is read this many cycles after the model's detection, past the
# latency budget of the detector and estimators. The model's interpolants are
# not those of the block bit for bit, so BURST_METRIC may differ by the
# relative tolerance.
METRIC_READ_DELAY = 400
METRIC_TOLERANCE = 0.005


# ----------------------------------------------------------------------------
# Transmitted carriers
# ----------------------------------------------------------------------------
def build_carrier(number, config, samples, rng):
    symbol_rate = config["symbol_rate"] * (1 + config["rate_offset_ppm"] * 1e-6)
    symbols_needed = int(samples * symbol_rate / ch.FS) + 2 * ch.PULSE_SPAN + 8
    bits_per_symbol = fr.BITS_PER_SYMBOL[config["modulation"]] * fr.CODE_RATE_VALUE[config["rate"]]
    codewords = int(np.ceil(symbols_needed * bits_per_symbol / (fr.CODEWORD_BYTES * 8))) + 1
    codewords = -(-codewords // fr.GROUP_PACKETS) * fr.GROUP_PACKETS
    packets = fr.make_packets(codewords, rng, bool(config["identical"]))
    for bit in (int(word) for word in config["false_sync"].split(",") if word.strip()):
        choose_sync(packets, bit)
    errors = svk_scenario.pairs(config["corrupt"])
    if any(index >= codewords for index, _ in errors):
        raise ValueError(f"carrier {number}: corrupted packet past the transmission")
    tx = fr.Transmission(packets, config["rate"], config["modulation"], errors, rng)
    if tx.symbols.size < symbols_needed - 2 * ch.PULSE_SPAN:
        raise RuntimeError(f"carrier {number}: transmission too short")
    # uncoded spans: random constellation points in place of the coded symbols,
    # which keep the carrier loop locked while no resolver hypothesis is valid
    uncoded_rng = np.random.default_rng([config["seed"], number, 17])
    for first, length in svk_scenario.pairs(config["uncoded"]):
        begin = int(first * symbol_rate / ch.FS)
        end = int((first + length) * symbol_rate / ch.FS)
        tx.symbols[begin:end] = uncoded_rng.choice(tx.symbols, end - begin)
    symbols = tx.symbols
    skipped = [int(float(word)) for word in config["skip_symbols"].split(",") if word.strip()]
    if skipped:
        symbols = np.delete(symbols, skipped)
    wave = ch.baseband(symbols, config["modulation"], samples, symbol_rate, config["rolloff"],
                       config["timing_offset"])
    if config["iq_swap"]:
        if config["modulation"] == "OQPSK":
            raise ValueError(f"carrier {number}: I/Q swap of a staggered carrier")
        wave = wave.imag + 1j * wave.real
    # fades: first sample and length, each attenuated by fade_db
    for first, length in svk_scenario.pairs(config["fades"]):
        wave[first:first + length] *= 10 ** (-config["fade_db"] / 20)
    # a carrier that appears late is silent up to its onset sample
    wave[:config["onset_sample"]] = 0
    if config["off_at"] > 0:
        wave[config["off_at"]:] = 0
    for first, length in svk_scenario.pairs(config["silences"]):
        wave[first:first + length] = 0
    return tx, wave


def fixed_levels(scenario):
    """True where every carrier gives its RMS level at the ADC as a fraction
    of full scale, false where none does."""
    given = [config["amplitude"] > 0 for config in scenario.carriers.values()]
    if any(given) and not all(given):
        raise ValueError(f"{scenario.path}: amplitude given for some carriers and not others")
    return all(given)


def noise_density(scenario):
    """Noise density of the wideband floor, which gives the first carrier its
    Es/N0. Where the carriers have levels, the Es/N0 of every other one
    follows from its level and replaces the value of the scenario."""
    reference = scenario.carriers[min(scenario.carriers)]
    fixed = fixed_levels(scenario)
    power = reference["amplitude"] ** 2 if fixed else 1.0
    density = power / (reference["symbol_rate"] * 10 ** (reference["esn0_db"] / 10))
    if fixed:
        for config in scenario.carriers.values():
            config["esn0_db"] = 10 * np.log10(config["amplitude"] ** 2
                                              / (density * config["symbol_rate"]))
    return density


def choose_sync(packets, bit):
    """Payload byte whose scrambled and interleaved image is 0x47 in the
    decoded bits that end at bit"""
    if (bit - 7) % 8:
        raise ValueError(f"decoded bit {bit} ends no byte")
    position = (bit - 7) // 8
    index = position % fr.CODEWORD_BYTES
    word = position // fr.CODEWORD_BYTES - index % fr.INTERLEAVER_BRANCHES
    if not 3 <= index < fr.PACKET_BYTES or not 0 <= word < packets.shape[0]:
        raise ValueError(f"decoded bit {bit} is byte {index} of packet {word}")
    group = np.zeros(fr.CODEWORD_BYTES * fr.GROUP_PACKETS, dtype=np.uint8)
    mask = fr.scramble(group)[position % group.size]
    packets[word, index] = fr.SYNC_BYTE ^ mask


def compose(scenario, settings):
    """Sums the carriers with their impairments and one wideband noise floor.
    Carriers with levels are in units of full scale, the others at the powers
    that their Es/N0 gives."""
    samples = scenario["samples"]
    rng = np.random.default_rng(scenario["seed"])
    density = noise_density(scenario)
    stream = ch.awgn(samples, density, rng)
    transmissions = {}
    for number, config in sorted(scenario.carriers.items()):
        carrier_rng = np.random.default_rng([scenario["seed"], number, config["seed"]])
        if config["burst"]:
            tx, wave = None, burst.burst_wave(config, config["bursts"] + config["burst_data"], samples)
        else:
            tx, wave = build_carrier(number, config, samples, carrier_rng)
        power = density * config["symbol_rate"] * 10 ** (config["esn0_db"] / 10)
        noise_phase = ch.phase_noise(samples, config["phase_noise_hz"], carrier_rng)
        for sample, degrees in svk_scenario.pairs(config["jumps"], float):
            noise_phase[sample:] += np.deg2rad(degrees)
        frequency = settings[number].carrier_hz + config["offset_hz"]
        stream += np.sqrt(power) * ch.place(wave, frequency, np.deg2rad(config["phase_deg"]),
                                            noise_phase)
        transmissions[number] = tx
    return stream, transmissions


# ----------------------------------------------------------------------------
# Files for the testbench
# ----------------------------------------------------------------------------
def write_stimulus(path, i, q, chunk=1 << 20):
    mask = 0xFFFF
    with open(path, "w") as output:
        for first in range(0, i.size, chunk):
            part = zip(i[first:first + chunk].tolist(), q[first:first + chunk].tolist())
            output.write("".join(f"{a & mask:04x} {b & mask:04x}\n" for a, b in part))


def write_packets(path, packets):
    with open(path, "w") as output:
        for packet in packets:
            output.write(" ".join(f"{byte:02x}" for byte in packet) + "\n")


STEADY_COUNTERS = ("OVERRUN_COUNT", "LOCK_LOSS_COUNT", "CYCLE_SLIP_COUNT",
                   "RESOLVER_TIMEOUT_COUNT", "POLARITY_SLIP_COUNT", "SYNC_LOSS_COUNT",
                   "CORRECTED_BYTE_COUNT", "UNCORRECTABLE_COUNT", "DROPPED_COUNT",
                   "HUNT_OVERFLOW_COUNT")

EVENT_BITS = {"OVERRUN": 0, "LOCK_LOSS": 1, "CYCLE_SLIP": 2, "RESOLVER_TIMEOUT": 3,
              "POLARITY_SLIP": 4, "SYNC_LOSS": 5, "CORRECTED": 6, "UNCORRECTABLE": 7,
              "DELIVERED": 8, "DROPPED": 9, "NORM_ERROR": 10, "ACQ_DONE": 11,
              "HUNT_OVERFLOW": 12}


# handshakes between the symbol-rate units that the testbench probes
HANDSHAKES = ("engine_timing", "timing_carrier", "carrier_resolver", "resolver_viterbi")


def irq_event(regmap, program, carrier, event, timeout, ready=None):
    """Waits for one pending event, then checks the irq pin and IRQ_STATUS with
    the event masked, enabled, masked again and cleared by W1C. A new
    carrier-ready mask can silence a source that repeats (DELIVERED, DROPPED)
    before the bit is cleared."""
    bit = 1 << EVENT_BITS[event]
    status = regmap.carrier(carrier, "EVENT_STATUS")
    enable = regmap.carrier(carrier, "EVENT_ENABLE")
    summary = regmap["IRQ_STATUS"]
    program.comment(f"carrier {carrier}: event {event}")
    program.poll(status, bit, bit, timeout)
    if ready is not None:
        program.op("carrier_ready", ready)
        program.op("wait", 2000)
    program.read(summary, 0, 0xFFFF)
    program.op("irq_expect", 0)
    program.write(enable, bit)
    program.read(enable, bit)
    program.op("irq_expect", 1)
    program.read(summary, 1 << carrier, 0xFFFF)
    program.read(regmap["EVENT_PENDING"], 1 << carrier, 1 << carrier)
    program.write(enable, 0)
    program.op("irq_expect", 0)
    program.write(status, 0)
    program.read(status, bit, bit)
    program.write(enable, bit)
    program.op("irq_expect", 1)
    program.write(status, bit)
    program.op("irq_expect", 0)
    program.read(status, 0, bit)
    program.read(summary, 0, 0xFFFF)
    program.write(enable, 0)


def translate(scenario, settings, regmap, program, model, run=""):
    """Scenario sequence steps to testbench operations. A step that starts with
    a run name and a colon belongs to that run alone."""
    source_of = {}
    sync_marks = {}
    cycle_now = 0
    first_sample_cycle = ADC_FIRST_CYCLE
    build = (scenario["num_carriers"], scenario["input_width"], scenario["soft_width"])
    for step_number, step in enumerate(scenario.sequence):
        if step[0].endswith(":"):
            if step[0][:-1] != run:
                continue
            step = step[1:]
        op, args = step[0], step[1:]
        if op == "at_cycle":
            cycle_now = int(float(args[0]))
        if op == "check_registers":
            # check_registers [8psk]
            svk_settings.register_checks(regmap, program, build, "8psk" in args)
        elif op == "configure":
            # configure C [S]: DUT carrier C receives the signal of scenario carrier S
            carrier = int(args[0])
            source = int(args[1]) if len(args) > 1 else carrier
            source_of[carrier] = source
            settings[source].program(regmap, program, carrier)
            program.op("expect", carrier, f"expected_c{source}.txt")
            program.op("identical", carrier, scenario.carriers[source]["identical"])
            program.op("expect_tuser", carrier, f"uncorrectable_c{source}.txt")
        elif op == "switch":
            # switch C S CYCLE: C is stopped, because its coefficients cannot
            # be written while it runs, and takes the shadow set and
            # coefficients of scenario carrier S. A START written from a
            # planned cycle applies them, and only then does the scoreboard
            # expect the packets of S.
            carrier, source = int(args[0]), int(args[1])
            source_of[carrier] = source
            accepted_start(settings, source_of, carrier)
            svk_settings.stop(regmap, program, carrier)
            settings[source].program(regmap, program, carrier)
            cycle_now = int(float(args[2]))
            program.op("at_cycle", cycle_now)
            svk_settings.start(regmap, program, carrier, interval=1)
            program.op("mark", f"enable_{carrier}")
            program.op("expect", carrier, f"expected_c{source}.txt")
            program.op("identical", carrier, scenario.carriers[source]["identical"])
            program.op("expect_tuser", carrier, f"uncorrectable_c{source}.txt")
        elif op == "rate_rules":
            # rate_rules: the configured carriers as one set, which the START
            # rules must accept, so that every START of them is expected to pass
            running = {carrier: settings[source] for carrier, source in source_of.items()}
            for name, load, limit in svk_settings.rate_loads(running):
                print(f"model: rate rule {name}, load {load / limit:.4f} of its limit")
                model.append(f"rate_load {name.replace(' ', '_')} {load} {limit}")
            refusals = svk_settings.rate_refusals(running)
            if refusals:
                raise ValueError(f"{scenario.path}: the rate rules refuse the set, "
                                 + ", ".join(refusals))
        elif op in ("hold_check", "hold_report"):
            # hold_check NAME: no clock with valid high and ready low on the
            # named handshake between units, which must carry items.
            # hold_report NAME: the same clocks counted and printed alone
            if args[0] not in HANDSHAKES:
                raise ValueError(f"{scenario.path}: no probe on handshake {args[0]}")
            model.append(f"{op} {args[0]}")
        elif op == "start":
            accepted_start(settings, source_of, int(args[0]))
            svk_settings.start(regmap, program, int(args[0]))
        elif op == "adc_resume":
            # adc_resume CYCLE: the held ADC sends its first sample from a
            # planned cycle, so that every carrier started before it sees the
            # stimulus from sample 0
            if scenario["adc_gap_percent"] != ADC_HELD_PERCENT:
                raise ValueError(f"{scenario.path}: adc_resume needs adc_gap_percent "
                                 f"{ADC_HELD_PERCENT}")
            cycle_now = int(float(args[0]))
            first_sample_cycle = cycle_now + ADC_RESUME_CYCLES
            program.op("at_cycle", cycle_now)
            program.op("adc_gap", 0)
            program.op("mark", "adc_resume")
        elif op == "start_at":
            # start_at C CYCLE: the START of C is written from a planned cycle,
            # which the model's receiver of that carrier also starts from
            accepted_start(settings, source_of, int(args[0]))
            cycle_now = int(float(args[1]))
            program.op("at_cycle", cycle_now)
            svk_settings.start(regmap, program, int(args[0]), interval=1)
            program.op("mark", f"enable_{int(args[0])}")
        elif op == "start_rules":
            # start_rules C CYCLE: start_at under the model's start checks. A
            # shadow set that they refuse is written and started first, which
            # must end in PSLVERR, and the set with the smallest accepted value
            # is then started from the planned cycle.
            carrier = int(args[0])
            setting = settings[source_of.get(carrier, carrier)]
            if setting.refused:
                accepted = setting.register_words(regmap)
                refused = {register: word for register, word
                           in setting.register_words(regmap, refused=True).items()
                           if word != accepted[register]}
                for register, word in refused.items():
                    program.write(regmap.carrier(carrier, register), word)
                    program.read(regmap.carrier(carrier, register), word)
                svk_settings.start_refused(regmap, program, carrier)
                for register in refused:
                    program.write(regmap.carrier(carrier, register), accepted[register])
                    program.read(regmap.carrier(carrier, register), accepted[register])
            cycle_now = int(float(args[1]))
            program.op("at_cycle", cycle_now)
            svk_settings.start(regmap, program, carrier, interval=1)
            program.op("mark", f"enable_{carrier}")
        elif op == "event_count":
            # event_C C CYCLES: every event of C counted over a span of cycles
            carrier = int(args[0])
            program.op("event_count", f"{regmap.carrier(carrier, 'EVENT_STATUS'):04x}",
                       f"{regmap['EVENT_ALL_MASK']:08x}", int(float(args[1])),
                       regmap["WAIT_STATES"], f"events_{carrier}")
            model.append(f"event_record {carrier} events_{carrier}")
        elif op == "restart":
            # a START is refused while RESTART_BUSY, so wait for it to clear
            carrier = int(args[0])
            accepted_start(settings, source_of, carrier)
            program.poll(regmap.carrier(carrier, "STATUS"), 0,
                         regmap["STATUS_RESTART_BUSY_MASK"] | regmap["STATUS_STARTING_MASK"],
                         svk_settings.START_TIMEOUT)
            svk_settings.start(regmap, program, carrier)
        elif op == "stop":
            svk_settings.stop(regmap, program, int(args[0]))
        elif op == "lock":
            svk_settings.wait_lock(regmap, program, int(args[0]), int(float(args[1])))
        elif op == "packets":
            carrier, count, budget = int(args[0]), int(args[1]), int(float(args[2]))
            program.op("packets", carrier, count, budget)
            model.append(f"packets_required {carrier} {count}")
        elif op == "packets_bound":
            # packets_bound C N: N packets by the cycle that the lock and
            # delivery bounds give from the carrier's planned start
            carrier, count = int(args[0]), int(args[1])
            source = source_of.get(carrier, carrier)
            budget = packet_bound(scenario.carriers[source], start_samples(scenario, regmap),
                                  source, count, first_sample_cycle)
            print(f"model carrier {carrier}: {count} packets due by cycle {budget}")
            program.op("packets", carrier, count, budget)
            model.append(f"packets_required {carrier} {count}")
        elif op in ("turn_trace", "turn_quiet"):
            # turn_trace C I: CYCLE_SLIP events of C polled from just before its
            # lock_jumps step I, which must give one event within the turn bound
            # (turn_trace) or none (turn_quiet)
            carrier, index = int(args[0]), int(args[1])
            config = scenario.carriers[source_of.get(carrier, carrier)]
            sample, degrees, decision = config["lock_steps"][index]
            begin = sample + ADC_FIRST_CYCLE - TURN_TRACE_LEAD
            if begin <= cycle_now + SLIP_TRACE_GAP:
                raise ValueError(f"carrier {carrier}: trace of step {index} at cycle {begin}, "
                                 f"not after cycle {cycle_now}")
            cycle_now = begin + TURN_TRACE_CYCLES
            name = f"turn_{carrier}_{index}"
            program.op("at_cycle", begin)
            # optional STATUS fields that must hold just ahead of the step
            fields = args[2:]
            if len(fields) % 2:
                raise ValueError(f"{scenario.path}: {op} needs STATUS field and level pairs")
            if fields:
                value = mask = 0
                for field, level in zip(fields[0::2], fields[1::2]):
                    value |= regmap.field("STATUS", field, int(level))
                    mask |= regmap[f"STATUS_{field}_MASK"]
                program.read(regmap.carrier(carrier, "STATUS"), value, mask)
            program.op("event_trace", f"{regmap.carrier(carrier, 'EVENT_STATUS'):04x}",
                       f"{1 << EVENT_BITS['CYCLE_SLIP']:08x}", TURN_TRACE_CYCLES,
                       regmap["WAIT_STATES"], name)
            model.append(f"{op} {carrier} {name} {index} {sample} {degrees:g} {decision}")
        elif op == "count_range":
            # count_range C NAME LOW HIGH: a counter read against a range
            carrier, counter = int(args[0]), args[1]
            name = f"range_{counter.lower()}_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, counter), name)
            model.append(f"count_limit {carrier} {name} {int(args[2])} {int(args[3])} {counter}")
        elif op == "packets_after_mer":
            # packets_after_mer C N CYCLE: N more good packets from the end of
            # the carrier's MER windows, all of them received after the last one
            carrier, count, budget = int(args[0]), int(args[1]), int(float(args[2]))
            program.op("packets_more", carrier, count, budget)
            model.append(f"packets_after_mer {carrier} {count}")
        elif op == "mer":
            carrier, timeout = int(args[0]), int(float(args[1]))
            program.op("mer_windows", f"{regmap.carrier(carrier, 'MER_ERROR'):04x}",
                       f"{regmap.carrier(carrier, 'MER_SIGNAL'):04x}", MER_WINDOWS, timeout,
                       carrier)
            model.append(f"mer_check {carrier} {MER_TOLERANCE_DB}")
        elif op == "carrier_lock":
            carrier, timeout = int(args[0]), int(float(args[1]))
            lock = regmap["STATUS_CARRIER_LOCK_MASK"]
            program.poll(regmap.carrier(carrier, "STATUS"), lock, lock, timeout)
        elif op == "acq":
            carrier, timeout = int(args[0]), int(float(args[1]))
            unscheduled(scenario, carrier, op)
            done = regmap["STATUS_ACQ_DONE_MASK"]
            program.poll(regmap.carrier(carrier, "STATUS"), done, done, timeout)
            name = f"acq_bin_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "ACQ_BIN"), name)
            model.append(f"acq_check {carrier} {source_of.get(carrier, carrier)} {name}")
        elif op == "acq_status":
            # acq_status C: the state that the acquisition schedule gives at
            # the last at_cycle. A carrier whose job has ended has the model's
            # bin, ACQ_DONE, carrier lock, one result and the model's lock
            # losses. The carrier in service and a pending one have no result,
            # no lock and no lock loss, and only the first is ACQ_BUSY.
            carrier = int(args[0])
            source = source_of.get(carrier, carrier)
            config = scenario.carriers[source]
            job = (scenario.acq_plan or {}).get(carrier)
            if job is None:
                raise ValueError(f"carrier {carrier}: acq_status on a carrier without a job")
            status = regmap.carrier(carrier, "STATUS")
            events = regmap.carrier(carrier, "EVENT_STATUS")
            done_count = regmap.carrier(carrier, "ACQ_DONE_COUNT")
            fields = ("ACQ_DONE", "ACQ_BUSY", "CARRIER_LOCK", "RESOLVER_LOCK")
            mask = sum(regmap[f"STATUS_{field}_MASK"] for field in fields)
            (start_early, start_late), (end_early, end_late) = job["start"], job["end"]
            if end_late is not None and end_late + ACQ_STATUS_MARGIN <= cycle_now:
                if config["model_acquisitions"] != 1:
                    raise ValueError(f"carrier {carrier}: the model acquires "
                                     f"{config['model_acquisitions']} times, and only the "
                                     "first job is scheduled")
                clocks = ch.FS / symbol_rate_of(config)
                locked = (first_sample_cycle + start_samples(scenario, regmap).get(source, 0)
                          + ACQ_ITEM_SLACK_CYCLES
                          + (config["model_lock_symbol"] + LOCK_WINDOW_SYMBOLS) * clocks)
                if locked + ACQ_STATUS_MARGIN > cycle_now:
                    raise ValueError(f"carrier {carrier}: the model locks at cycle "
                                     f"{locked:.0f}, too late for a read at {cycle_now}")
                bins = {entry.split()[1]: int(entry.split()[2]) for entry in model
                        if entry.startswith("model_bin ")}
                if abs(bins[str(source)]) <= ACQ_BIN_TOLERANCE:
                    raise ValueError(f"carrier {carrier}: model bin {bins[str(source)]} cannot "
                                     "be told from the reset value of ACQ_BIN")
                done = regmap["STATUS_ACQ_DONE_MASK"]
                lock = regmap["STATUS_CARRIER_LOCK_MASK"]
                program.poll(status, done | lock, done | lock, ACQ_STATUS_POLL_CYCLES)
                name = f"acq_bin_{carrier}_{step_number}"
                program.capture(regmap.carrier(carrier, "ACQ_BIN"), name)
                model.append(f"acq_check {carrier} {source} {name}")
                program.read(done_count, 1)
                name = f"lock_loss_{carrier}_{step_number}"
                program.capture(regmap.carrier(carrier, "LOCK_LOSS_COUNT"), name)
                model.append(f"lock_loss_check {carrier} {source} {name}")
            elif start_late is not None and start_late + ACQ_STATUS_MARGIN <= cycle_now and (
                    end_early is None or cycle_now + ACQ_STATUS_MARGIN <= end_early):
                program.read(status, regmap["STATUS_ACQ_BUSY_MASK"], mask)
                program.read(events, 0, 1 << EVENT_BITS["ACQ_DONE"])
                program.read(done_count, 0)
                program.read(regmap.carrier(carrier, "LOCK_LOSS_COUNT"), 0)
                model.append(f"acq_state {carrier} in_service")
            elif start_early is None or cycle_now + ACQ_STATUS_MARGIN <= start_early:
                program.read(status, 0, mask)
                program.read(events, 0, 1 << EVENT_BITS["ACQ_DONE"])
                program.read(done_count, 0)
                program.read(regmap.carrier(carrier, "LOCK_LOSS_COUNT"), 0)
                model.append(f"acq_state {carrier} pending")
            else:
                raise ValueError(f"carrier {carrier}: a read at cycle {cycle_now} lies within "
                                 f"{ACQ_STATUS_MARGIN} cycles of the start or end of its job")
        elif op == "diagnose":
            carrier = int(args[0])
            for name in ("STATUS", "ACQ_FREQUENCY", "NOISE", "OVERRUN_COUNT", "LOCK_LOSS_COUNT",
                         "CYCLE_SLIP_COUNT", "RESOLVER_TIMEOUT_COUNT", "POLARITY_SLIP_COUNT",
                         "SYNC_LOSS_COUNT", "CORRECTED_BYTE_COUNT", "UNCORRECTABLE_COUNT",
                         "DELIVERED_COUNT", "DROPPED_COUNT"):
                program.capture(regmap.carrier(carrier, name), f"{name.lower()}_{carrier}")
        elif op == "drops":
            carrier = int(args[0])
            name = f"dropped_count_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "DROPPED_COUNT"), name)
            model.append(f"drops_check {carrier} {name}")
        elif op in ("slip_mark", "slip_check"):
            # slip_check C [N [P]]: N cycle slips (0 unless given) since the last
            # slip_mark of C, and P polarity slips where P is given
            carrier = int(args[0])
            name = f"{op}_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "CYCLE_SLIP_COUNT"), name)
            program.capture(regmap.carrier(carrier, "POLARITY_SLIP_COUNT"), f"{name}_polarity")
            expected = int(args[1]) if op == "slip_check" and len(args) > 1 else 0
            polarity = args[2] if op == "slip_check" and len(args) > 2 else "-"
            model.append(f"{op} {carrier} {name} {expected} {polarity}")
        elif op == "slip_check_ties":
            # slip_check_ties C: the map flips of an 8PSK first lock since the
            # last slip_mark, from the lowest member of the tie group of the
            # planned symmetry to that symmetry
            carrier = int(args[0])
            config = scenario.carriers[source_of.get(carrier, carrier)]
            if config["modulation"] != "8PSK" or config["symmetry"] < 0:
                raise ValueError(f"carrier {carrier}: slip_check_ties needs 8PSK and a symmetry")
            # the first 8PSK symbol of a carrier is its code bit 0, so the phase
            # is a multiple of 3 and every such phase has the same group
            flips = svk_symmetry.first_lock_flips(config["rate"], 0, config["symmetry"])
            name = f"slip_check_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "CYCLE_SLIP_COUNT"), name)
            program.capture(regmap.carrier(carrier, "POLARITY_SLIP_COUNT"), f"{name}_polarity")
            model.append(f"slip_check {carrier} {name} {flips} 0")
        elif op == "slip_check_plan":
            # the cycle and polarity slips of the carrier's planned steps
            carrier = int(args[0])
            kinds = scenario.carriers[source_of.get(carrier, carrier)]["planned_kinds"]
            name = f"slip_check_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "CYCLE_SLIP_COUNT"), name)
            program.capture(regmap.carrier(carrier, "POLARITY_SLIP_COUNT"), f"{name}_polarity")
            cycle, polarity = slip_counts(scenario.carriers[source_of.get(carrier, carrier)], kinds)
            model.append(f"slip_check {carrier} {name} {cycle} {polarity}")
        elif op == "slip_trace_plan":
            # slip_trace_plan [recovery]: cycle and polarity slips of every
            # carrier with planned steps, read ahead of each of its steps after
            # the first, so that every step is counted once with its kind and
            # not only in the final sum. With recovery, FRAMER_LOCK is also read
            # around every step that flips recover (recovery_reads).
            reads = []
            for carrier, config in scenario.carriers.items():
                samples, kinds = config.get("planned_samples", []), config.get("planned_kinds", [])
                for index in range(1, len(samples)):
                    done = kinds[:index]
                    cycle, polarity = slip_counts(config, done)
                    reads.append((samples[index] + ADC_FIRST_CYCLE - SLIP_TRACE_LEAD, carrier, index,
                                  "slips", (cycle, polarity)))
                if "recovery" in args:
                    reads += recovery_reads(carrier, config)
            for cycle_at, carrier, index, kind, values in sorted(reads):
                if cycle_at <= cycle_now + SLIP_TRACE_GAP:
                    raise ValueError(f"carrier {carrier}: {kind} read of step {index} at cycle "
                                     f"{cycle_at}, not after cycle {cycle_now}")
                cycle_now = cycle_at
                program.op("at_cycle", cycle_at)
                if kind == "slips":
                    name = f"slip_trace_{carrier}_{index}"
                    program.capture(regmap.carrier(carrier, "CYCLE_SLIP_COUNT"), name)
                    program.capture(regmap.carrier(carrier, "POLARITY_SLIP_COUNT"),
                                    f"{name}_polarity")
                    model.append(f"slip_check {carrier} {name} {values[0]} {values[1]}")
                else:
                    program.comment(f"carrier {carrier}: framer {kind} after step {index}")
                    program.read(regmap.carrier(carrier, "STATUS"),
                                 regmap.field("STATUS", "FRAMER_LOCK", values),
                                 regmap["STATUS_FRAMER_LOCK_MASK"])
        elif op == "lock_loss_check":
            # lock_loss_check C: LOCK_LOSS_COUNT against the lock losses of the
            # model's receiver over the whole stimulus
            carrier = int(args[0])
            unscheduled(scenario, carrier, op)
            name = f"lock_loss_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "LOCK_LOSS_COUNT"), name)
            model.append(f"lock_loss_check {carrier} {source_of.get(carrier, carrier)} {name}")
        elif op == "loss_check_plan":
            # no packet inserted, no index lost and at most the flagged packets
            # of every planned step
            carrier = int(args[0])
            config = scenario.carriers[source_of.get(carrier, carrier)]
            lost = sum(config.get("planned_lost", []))
            model.append(f"loss_check {carrier} {lost} {sum(config['planned_limits'])}")
        elif op == "sync_mark":
            # sync_mark C: SYNC_LOSS_COUNT after the last at_cycle, which must
            # fall after the carrier decodes and before its first planned step
            carrier = int(args[0])
            config = scenario.carriers[source_of.get(carrier, carrier)]
            steps = [sample for sample, _ in svk_scenario.pairs(config["jumps"], float)]
            if steps and cycle_now >= min(steps):
                raise ValueError(f"carrier {carrier}: sync mark at cycle {cycle_now} is not "
                                 "ahead of its first phase step")
            name = f"sync_mark_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "SYNC_LOSS_COUNT"), name)
            sync_marks[carrier] = name
        elif op == "sync_check_plan":
            # sync_check_plan C [exact]: no sync loss through the planned steps,
            # from the sync mark where the carrier has one and otherwise from
            # its start. An 8PSK step recovered by flips may cost one sync loss,
            # and exactly one where asked.
            carrier = int(args[0])
            name = f"sync_loss_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "SYNC_LOSS_COUNT"), name)
            config = scenario.carriers[source_of.get(carrier, carrier)]
            allowed = sum(1 for limit in config.get("planned_lost", []) if limit)
            least = allowed if "exact" in args[1:] else 0
            if carrier in sync_marks:
                model.append(f"count_since {carrier} {sync_marks[carrier]} {name} {allowed} "
                             f"SYNC_LOSS_COUNT {least}")
            else:
                model.append(f"count_limit {carrier} {name} {least} {allowed} SYNC_LOSS_COUNT")
        elif op == "good_after":
            # good_after C SAMPLE N: N good packets sent after the given ADC sample
            carrier = int(args[0])
            config = scenario.carriers[source_of.get(carrier, carrier)]
            rate = symbol_rate_of(config)
            bits = fr.BITS_PER_SYMBOL[config["modulation"]] * fr.CODE_RATE_VALUE[config["rate"]]
            info_byte = int(int(float(args[1])) * rate / ch.FS * bits) // 8
            # every byte of codeword i lies at interleaved position 204 i or later
            first = info_byte // fr.CODEWORD_BYTES + 1
            model.append(f"good_after {carrier} {first} {int(args[2])}")
        elif op == "expect_count":
            # expect_count C NAME VALUE: a counter register read against its value
            program.read(regmap.carrier(int(args[0]), args[1]), int(args[2]))
        elif op == "rs_counters":
            # rs_counters C FLAGGED BYTES: with the stream drained, UNCORRECTABLE_COUNT
            # equals the packets delivered with TUSER, at least FLAGGED of them, and
            # at least BYTES corrected bytes
            carrier = int(args[0])
            program.op("count_check", f"{regmap.carrier(carrier, 'DELIVERED_COUNT'):04x}",
                       carrier, "delivered")
            program.op("count_check", f"{regmap.carrier(carrier, 'UNCORRECTABLE_COUNT'):04x}",
                       carrier, "tuser")
            name = f"rs_corrected_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "CORRECTED_BYTE_COUNT"), name)
            model.append(f"rs_check {carrier} {name} {int(args[1])} {int(args[2])}")
        elif op == "loss_check":
            # loss_check C LOST FLAGGED: at most LOST packets missing from the
            # sequence and FLAGGED delivered with TUSER where none was sent
            model.append(f"loss_check {int(args[0])} {int(args[1])} {int(args[2])}")
        elif op in ("steady_mark", "steady_check"):
            # counters that must not move while packets arrive bit-exact
            carrier = int(args[0])
            for name in STEADY_COUNTERS:
                program.capture(regmap.carrier(carrier, name), f"{op}_{carrier}_{name.lower()}")
            model.append(f"{op} {carrier} {source_of.get(carrier, carrier)}")
        elif op == "counters":
            # counters against the scoreboard at the end of the test
            carrier = int(args[0])
            program.op("count_check", f"{regmap.carrier(carrier, 'DELIVERED_COUNT'):04x}",
                       carrier, "delivered")
            program.read(regmap.carrier(carrier, "DROPPED_COUNT"), 0)
            program.read(regmap.carrier(carrier, "OVERRUN_COUNT"), 0)
            for name in ("CORRECTED_BYTE_COUNT", "UNCORRECTABLE_COUNT", "LOCK_LOSS_COUNT"):
                program.capture(regmap.carrier(carrier, name), f"final_{carrier}_{name.lower()}")
            lock = (regmap["STATUS_CARRIER_LOCK_MASK"] | regmap["STATUS_RESOLVER_LOCK_MASK"]
                    | regmap["STATUS_FRAMER_LOCK_MASK"] | regmap["STATUS_ENABLE_MASK"])
            program.read(regmap.carrier(carrier, "STATUS"), lock, lock)
            model.append(f"counters {carrier} {source_of.get(carrier, carrier)}")
        elif op == "irq_event":
            irq_event(regmap, program, int(args[0]), args[1], int(float(args[2])),
                      args[3] if len(args) > 3 else None)
        elif op == "no_event":
            bit = 1 << EVENT_BITS[args[1]]
            program.read(regmap.carrier(int(args[0]), "EVENT_STATUS"), 0, bit)
        elif op == "event_enable":
            # event_enable C EVENT ...: the named events of C drive irq
            bits = sum(1 << EVENT_BITS[name] for name in args[1:])
            enable = regmap.carrier(int(args[0]), "EVENT_ENABLE")
            program.write(enable, bits)
            program.read(enable, bits)
        elif op == "clear_events":
            program.write(regmap.carrier(int(args[0]), "EVENT_STATUS"), regmap["EVENT_ALL_MASK"])
        elif op == "irq_none":
            program.read(regmap["IRQ_STATUS"], 0)
            program.op("irq_expect", 0)
        elif op == "norm_error":
            svk_settings.start_norm_error(regmap, program, int(args[0]))
        elif op == "decode_lock":
            # resolver and framer lock, whatever the carrier lock
            carrier, timeout = int(args[0]), int(float(args[1]))
            lock = regmap["STATUS_RESOLVER_LOCK_MASK"] | regmap["STATUS_FRAMER_LOCK_MASK"]
            program.poll(regmap.carrier(carrier, "STATUS"), lock, lock, timeout)
        elif op == "framer_lock":
            # frame sync lock alone, for a carrier that decodes without carrier
            # lock, where resolver lock cannot rise
            carrier, timeout = int(args[0]), int(float(args[1]))
            lock = regmap["STATUS_FRAMER_LOCK_MASK"]
            program.poll(regmap.carrier(carrier, "STATUS"), lock, lock, timeout)
        elif op == "status":
            # status C FIELD LEVEL ...: one STATUS read that checks the named fields alone
            carrier, pairs = int(args[0]), args[1:]
            if not pairs or len(pairs) % 2:
                raise ValueError(f"{scenario.path}: status needs field and level pairs")
            value = mask = 0
            for field, level in zip(pairs[0::2], pairs[1::2]):
                value |= regmap.field("STATUS", field, int(level))
                mask |= regmap[f"STATUS_{field}_MASK"]
            program.read(regmap.carrier(carrier, "STATUS"), value, mask)
        elif op == "status_symmetry":
            # status_symmetry C: the map field of the held hypothesis, read
            # from STATUS, is the planned 8PSK symmetry of the carrier
            carrier = int(args[0])
            config = scenario.carriers[source_of.get(carrier, carrier)]
            if config["modulation"] != "8PSK" or config["symmetry"] < 0:
                raise ValueError(f"carrier {carrier}: status_symmetry needs 8PSK and a symmetry")
            shift = regmap["STATUS_HYPOTHESIS_SHIFT"] + 3
            mask = regmap["STATUS_HYPOTHESIS_MASK"] >> shift << shift
            program.read(regmap.carrier(carrier, "STATUS"), config["symmetry"] << shift, mask)
        elif op == "event_range":
            # event_range C EVENT LOW HIGH: the count of the last event_count of C
            model.append(f"event_range {int(args[0])} events_{int(args[0])} "
                         f"{EVENT_BITS[args[1]]} {int(args[2])} {int(args[3])}")
        elif op in ("acq_trace", "acq_relock"):
            # acq_trace C CYCLES STEP: ACQ_DONE events of C in consecutive spans of
            # STEP cycles, and the period that the request rules give while every
            # job is started by a resolver timeout (carrier lock timer off).
            # acq_relock C CYCLES STEP: the same for a carrier that locks again one
            # lock window after every preload and is then asked for the next job
            # by its resolver timeout (lock timer on)
            carrier, span, step = int(args[0]), int(float(args[1])), int(float(args[2]))
            config = scenario.carriers[source_of.get(carrier, carrier)]
            setting = settings[source_of.get(carrier, carrier)]
            clocks = ch.FS / symbol_rate_of(config)
            timeout = config["resolver_timeout"]
            timer = setting.fields[("CARRIER_TIMEOUT", "TIMEOUT")]
            window = 2 ** setting.fields[("LOCK", "LOCK_WINDOW_LOG2")]
            latency = (svk_settings.ACQ_RESULT_CLOCKS_8PSK if config["modulation"] == "8PSK"
                       else svk_settings.ACQ_RESULT_CLOCKS)
            # request to job start and the first used item, the used items, and
            # the result latency
            job = (2 + config["acq_settle"] + 1024 * max(config["acq_frames"], 1)
                   + latency / clocks)
            if op == "acq_trace":
                if timer != 0 or not timeout:
                    raise ValueError("acq_trace needs the lock timer off and a resolver timeout")
                period = timeout * int(np.ceil(job / timeout))
                margin = min(period - job, job - (period - timeout))
                if margin < ACQ_TRACE_MARGIN:
                    raise ValueError(f"acq_trace: a resolver timeout falls {margin:.0f} symbols "
                                     "from a job's end, too close to tell merged from new")
            else:
                if not timeout or 256 * timer <= window:
                    raise ValueError("acq_relock needs a resolver timeout and a lock timer "
                                     "longer than the lock window")
                # The item after the result takes the preload, and the code bits
                # from it on carry no carrier lock until the window that it opens
                # gives lock. Only then does the timeout count start again.
                period = job + window + timeout - 1
            # the per-carrier job counter, where the register header has one
            counter = "SVK_ACQ_DONE_COUNT" in regmap.values
            if counter:
                program.capture(regmap.carrier(carrier, "ACQ_DONE_COUNT"),
                                f"acq_count_before_{carrier}")
            for index in range(-(-span // step)):
                program.op("event_count", f"{regmap.carrier(carrier, 'EVENT_STATUS'):04x}",
                           f"{1 << EVENT_BITS['ACQ_DONE']:08x}", step, regmap["WAIT_STATES"],
                           f"acq_trace_{carrier}_{index}")
            if counter:
                program.capture(regmap.carrier(carrier, "ACQ_DONE_COUNT"),
                                f"acq_count_after_{carrier}")
            model.append(f"acq_trace {carrier} acq_trace_{carrier}_ {period * clocks:.0f} "
                         f"{job * clocks:.0f} {step} {int(counter)}")
        elif op == "stale_requests":
            # stale_requests C N: at least N requests of C that reached the
            # acquisition engine with the parity of an earlier preload
            model.append(f"stale_requests {int(args[0])} {int(args[1])}")
        elif op == "resolver_lock":
            carrier, timeout = int(args[0]), int(float(args[1]))
            lock = regmap["STATUS_CARRIER_LOCK_MASK"] | regmap["STATUS_RESOLVER_LOCK_MASK"]
            program.poll(regmap.carrier(carrier, "STATUS"), lock, lock, timeout)
        elif op == "clear_counters":
            program.write(regmap.carrier(int(args[0]), "COUNTER_CLEAR"),
                          regmap["COUNTER_CLEAR_ALL_MASK"])
        elif op == "no_drops":
            carrier = int(args[0])
            program.read(regmap.carrier(carrier, "DROPPED_COUNT"), 0)
            program.read(regmap.carrier(carrier, "OVERRUN_COUNT"), 0)
        elif op == "burst_packets":
            # burst_packets C CYCLE: every packet that the model decodes from
            # the carrier's bursts, bit-exact and in order, by an absolute cycle
            carrier, budget = int(args[0]), int(float(args[1]))
            count = scenario.carriers[source_of.get(carrier, carrier)]["burst_result"]["packets"]
            program.op("packets", carrier, count, budget)
            model.append(f"packets_required {carrier} {count}")
        elif op == "burst_counters":
            # burst_counters C: the burst counters against the model's, and
            # DELIVERED_COUNT against the packets seen
            carrier = int(args[0])
            result = scenario.carriers[source_of.get(carrier, carrier)]["burst_result"]
            program.op("count_check", f"{regmap.carrier(carrier, 'DELIVERED_COUNT'):04x}",
                       carrier, "delivered")
            for counter in burst.COUNTERS:
                name = f"{counter.lower()}_{carrier}_{step_number}"
                program.capture(regmap.carrier(carrier, counter), name)
                model.append(f"count_limit {carrier} {name} {result[counter]} {result[counter]} {counter}")
            # the model decodes every burst without a resolver, so it slips nowhere
            for counter in ("CYCLE_SLIP_COUNT", "POLARITY_SLIP_COUNT"):
                name = f"{counter.lower()}_{carrier}_{step_number}"
                program.capture(regmap.carrier(carrier, counter), name)
                model.append(f"count_limit {carrier} {name} 0 0 {counter}")
        elif op == "burst_metric":
            # burst_metric C: BURST_METRIC of C read between the model's first
            # and second detections of the carrier, against the fixed-point
            # statistic of the model's interpolants within METRIC_TOLERANCE
            carrier = int(args[0])
            result = scenario.carriers[source_of.get(carrier, carrier)]["burst_result"]
            if result["status"] is None:
                raise ValueError(f"carrier {carrier}: burst_metric without a model detection")
            times = result["detection_samples"]
            begin = times[0] + first_sample_cycle + METRIC_READ_DELAY
            end = (times[1] if len(times) > 1 else scenario["samples"]) + first_sample_cycle
            if end - begin < 2 * METRIC_READ_DELAY:
                raise ValueError(f"carrier {carrier}: no time to read BURST_METRIC between "
                                 "its first two detections")
            at = (begin + end) // 2
            if at <= cycle_now:
                raise ValueError(f"carrier {carrier}: BURST_METRIC read at cycle {at}, not "
                                 f"after cycle {cycle_now}")
            cycle_now = at
            program.op("at_cycle", cycle_now)
            name = f"burst_metric_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "BURST_METRIC"), name)
            expected = result["status"]["BURST_METRIC"]
            low = int(np.floor(expected * (1 - METRIC_TOLERANCE)))
            high = int(np.ceil(expected * (1 + METRIC_TOLERANCE)))
            model.append(f"count_limit {carrier} {name} {low} {high} BURST_METRIC")
        elif op == "burst_losses":
            # burst_losses C: no packet lost but those of bursts cut by a restart
            carrier = int(args[0])
            result = scenario.carriers[source_of.get(carrier, carrier)]["burst_result"]
            model.append(f"loss_check {carrier} {result['cut']} 0")
        elif op == "burst_restart":
            # burst_restart C B F: a START that restarts C at fraction F of the
            # payload of its burst B
            carrier = int(args[0])
            config = scenario.carriers[source_of.get(carrier, carrier)]
            sample = burst_restart_sample(config, int(args[1]), float(args[2]))
            cycle_now = restart_cycle(regmap, scenario, sample)
            program.op("at_cycle", cycle_now)
            svk_settings.start(regmap, program, carrier, interval=1)
        elif op == "capture":
            carrier, name = int(args[0]), args[1]
            program.capture(regmap.carrier(carrier, name), f"{name.lower()}_{carrier}")
        elif op in ("reset", "reset_in_packet", "wait", "budget", "sink", "carrier_ready",
                    "resync", "adc_gap", "irq_expect", "gaps", "at_cycle"):
            program.op(op, *args)
        else:
            raise ValueError(f"{scenario.path}: unknown sequence step {op}")


# ----------------------------------------------------------------------------
# Start samples and phase steps
# ----------------------------------------------------------------------------
# ----------------------------------------------------------------------------
# Acquisition schedule
# ----------------------------------------------------------------------------
def first_sample_cycle_of(scenario):
    for step in scenario.sequence:
        words = step[1:] if step[0].endswith(":") else step
        if words[0] == "adc_resume":
            return int(float(words[1])) + ADC_RESUME_CYCLES
    return ADC_FIRST_CYCLE


def acq_requests(scenario, regmap):
    """Carrier, source and request cycle of every start, in sequence order. A
    start while the ADC is held is placed ahead of sample 0 in its order."""
    waits = scenario["num_carriers"] + regmap["START_WAIT_STATES_BASE"]
    source_of = {}
    requests = []
    for step in scenario.sequence:
        words = step[1:] if step[0].endswith(":") else step
        op = words[0]
        if op == "configure":
            source_of[int(words[1])] = int(words[2]) if len(words) > 2 else int(words[1])
        elif op in ("restart", "stop", "switch", "reset"):
            raise ValueError(f"{scenario.path}: the acquisition schedule covers starts alone, "
                             f"not {op}")
        elif op == "start":
            carrier = int(words[1])
            requests.append((carrier, source_of.get(carrier, carrier), len(requests)))
        elif op in ("start_at", "start_rules"):
            carrier = int(words[1])
            cycle = int(float(words[-1])) + START_ACCESS_CYCLES + waits + START_ENABLE_CYCLES
            requests.append((carrier, source_of.get(carrier, carrier), cycle))
    return requests


def acq_schedule(scenario, regmap, starts, lag):
    """Jobs of the continuous carriers under the rules of the acquisition
    engine chapter (section 3): one job at a time, the first pending carrier
    counting upwards from the carrier of the previous job (carrier 0 after
    reset), and from its first item after the start clock S + 1,024 K + 1
    items and the result latency (section 4 and 6). Item n of a carrier is
    taken to reach the engine lag cycles after the cycle of its sample in the
    model. Returns, per carrier, the first item of its first job and the
    cycles at which that job starts and ends, None for a job that does not
    start or end within the stimulus."""
    first_cycle = first_sample_cycle_of(scenario)
    end = first_cycle + scenario["samples"]
    count = scenario["num_carriers"]
    pending = {}
    for carrier, source, cycle in acq_requests(scenario, regmap):
        config = scenario.carriers[source]
        if config["burst"]:
            continue
        if carrier in pending:
            raise ValueError(f"carrier {carrier}: the acquisition schedule takes one start "
                             "per carrier")
        pending[carrier] = (source, cycle)
    jobs = {carrier: (None, None, None) for carrier in pending}
    served, now = 0, -1
    while pending:
        ready = [carrier for carrier, (_, cycle) in pending.items() if cycle <= now]
        if not ready:
            now = min(cycle for _, cycle in pending.values())
            continue
        carrier = min(ready, key=lambda number: (number - served - 1) % count)
        source, _ = pending.pop(carrier)
        config = scenario.carriers[source]
        clocks = ch.FS / symbol_rate_of(config)
        base = first_cycle + starts.get(source, 0) + lag
        first_item = max(0, int(np.floor((now - base) / clocks)) + 1)
        frames = min(max(config["acq_frames"], 1), 16)
        last_item = first_item + config["acq_settle"] + 1024 * frames
        latency = (svk_settings.ACQ_RESULT_CLOCKS_8PSK if config["modulation"] == "8PSK"
                   else svk_settings.ACQ_RESULT_CLOCKS)
        result = base + last_item * clocks + latency
        if now >= end:
            break
        jobs[carrier] = (first_item, now, result if result < end else None)
        if result >= end:
            break
        served, now = carrier, int(np.ceil(result))
    return jobs


def acq_plan(scenario, regmap, starts):
    """The schedule at the earliest and the latest item cycles, with the
    first item of a job that ends within the stimulus at both. A job that ends
    at one and not at the other lies too close to the end of the stimulus."""
    early = acq_schedule(scenario, regmap, starts, 0)
    late = acq_schedule(scenario, regmap, starts, ACQ_ITEM_SLACK_CYCLES)
    plan = {}
    for carrier in early:
        (item, start_early, end_early), (_, start_late, end_late) = early[carrier], late[carrier]
        if (end_early is None) != (end_late is None) or (start_early is None) != (start_late is None):
            raise ValueError(f"carrier {carrier}: its acquisition job ends too close to the end "
                             "of the stimulus to tell whether it is due")
        plan[carrier] = {"item": item, "start": (start_early, start_late),
                         "end": (end_early, end_late)}
        state = ("ends by cycle " + f"{end_late:.0f}" if end_late is not None
                 else "starts at cycle " + f"{start_late:.0f}" if start_late is not None
                 else "does not start")
        print(f"model carrier {carrier}: acquisition job from item {item}, {state}")
    return plan


def unscheduled(scenario, carrier, op):
    """Where the test follows the acquisition schedule, the model's bin and
    lock losses hold only for a carrier whose job ends within the stimulus."""
    job = (getattr(scenario, "acq_plan", None) or {}).get(carrier)
    if job is not None and job["end"][1] is None:
        raise ValueError(f"carrier {carrier}: {op} on a carrier whose acquisition job does "
                         "not end within the stimulus")


def accepted_start(settings, source_of, carrier):
    """A plain START step needs a shadow set that the start checks accept."""
    refused = settings[source_of.get(carrier, carrier)].refused
    if refused:
        names = ", ".join(f"{register}.{field} {value}" for (register, field), value
                          in refused.items())
        raise ValueError(f"carrier {carrier}: {names} is refused by the START, which only "
                         "start_rules expects")


def start_samples(scenario, regmap):
    """ADC sample at which each scenario carrier's receiver starts: the restart
    of a start_at step, sample 0 for a carrier started while the ADC is held,
    or sample 0 for a carrier started at no planned cycle."""
    waits = scenario["num_carriers"] + regmap["START_WAIT_STATES_BASE"]
    source_of = {}
    starts = {}
    held = scenario["adc_gap_percent"] == ADC_HELD_PERCENT
    for step in scenario.sequence:
        if step[0].endswith(":"):
            step = step[1:]
        if step[0] == "configure":
            source_of[int(step[1])] = int(step[2]) if len(step) > 2 else int(step[1])
        elif step[0] == "adc_resume":
            held = False
        elif step[0] == "start" and held:
            starts.setdefault(source_of.get(int(step[1]), int(step[1])), 0)
        elif step[0] in ("start_at", "start_rules", "switch"):
            carrier = int(step[1])
            if step[0] == "switch":
                source_of[carrier] = int(step[2])
            cycle = int(float(step[-1])) + START_ACCESS_CYCLES + waits + START_ENABLE_CYCLES
            starts.setdefault(source_of.get(carrier, carrier), cycle - ADC_FIRST_CYCLE)
    return starts


def window_bits(regmap, rate):
    value = regmap[f"RESOLVER_RATE_{rate.replace('/', '_')}_VALUE"]
    return 1 << ((value & regmap["RESOLVER_WINDOW_LOG2_MASK"])
                 >> regmap["RESOLVER_WINDOW_LOG2_SHIFT"])


def symbol_rate_of(config):
    return config["symbol_rate"] * (1 + config["rate_offset_ppm"] * 1e-6)


def plan_slips(number, config, regmap, start, delay):
    """Phase steps of 90, -90 and 180 degrees at pseudo-random positions within
    the resolver window. The first two steps take the first and the last symbol
    of a window, the others are drawn. Returns the jumps and one record per step.

    Decision d of the block, counted from its start, carries transmitted symbol
    k0 + d - delay, so a step half a symbol ahead of symbol k lands on code bit
    n = bits per symbol x (k - k0 + delay) of the resolver."""
    rng = np.random.default_rng([config["seed"], number, 90])
    window = window_bits(regmap, config["rate"])
    bits = fr.BITS_PER_SYMBOL[config["modulation"]]
    rate = symbol_rate_of(config)
    k0 = int(np.floor(start * rate / ch.FS))
    kinds = []
    choices = [int(float(word)) for word in config["slip_kinds"].split(",") if word.strip()]
    while len(kinds) < config["slip_steps"]:
        kinds += list(rng.permutation(choices or [90, -90, 180]))
    positions = [0, window - bits]
    while len(positions) < config["slip_steps"]:
        positions.append(int(rng.integers(0, window // bits)) * bits)
    jumps = []
    records = []
    for index in range(config["slip_steps"]):
        sample = config["slip_first"] + index * config["slip_spacing"]
        symbol = int(np.ceil(sample * rate / ch.FS - config["timing_offset"]))
        bit = bits * (symbol - k0 + delay)
        bit += (positions[index] - bit) % window
        symbol = bit // bits + k0 - delay
        step_sample = int(round((symbol - 0.5 + config["timing_offset"]) * ch.FS / rate))
        jumps.append((step_sample, kinds[index]))
        info_byte = int(bits * symbol * fr.CODE_RATE_VALUE[config["rate"]]) // 8
        records.append((step_sample, kinds[index], bit, bit // window, bit % window, info_byte))
    return jumps, records


def slip_counts(config, kinds):
    """Cycle slips, as "low:high" where they can differ, and polarity slips of
    a list of phase steps. An 8PSK step is one switch, except that a step
    within the tie group costs one to G - 1 flips and a -90 degree step next
    to a 180 degree partner the switch and those flips (resolver chapter,
    section 5). 8PSK counts no polarity slip."""
    if config["modulation"] != "8PSK":
        cycle = sum(1 for degrees in kinds if abs(degrees) == 90)
        return cycle, len(kinds) - cycle
    if config["symmetry"] >= 0:
        return planned_slips(config, kinds), 0
    group = len(svk_symmetry.tie_group(config["rate"], 0))
    low = high = 0
    for degrees in kinds:
        if within_tie_group(config, degrees):
            low, high = low + 1, high + group - 1
        elif flip_recovered(config, degrees):
            low, high = low + 2, high + group
        else:
            low, high = low + 1, high + 1
    return (str(low) if low == high else f"{low}:{high}"), 0


def planned_slips(config, kinds):
    """Exact cycle slips of 8PSK steps from the planned symmetry. A step of
    k x 45 degrees takes the right symmetry from (j, m) to (j, m + k). The
    switch of a step that leaves the group lands on the new right one, or on
    its 180 degree partner where flips recover the step, and every flip from
    there to the right member counts once."""
    held = config["symmetry"]
    slips = 0
    for degrees in kinds:
        turn = int(degrees) // 45
        right = (held & 8) | ((held + turn) % 8)
        group = svk_symmetry.members(config["rate"], 0, right)
        if within_tie_group(config, degrees):
            pass
        elif flip_recovered(config, degrees):
            held = right ^ 4
            slips += 1
        else:
            held = right
            slips += 1
        while held != right:
            held = svk_symmetry.next_member(held, group)
            slips += 1
    return slips


def within_tie_group(config, degrees):
    """An 8PSK step that moves the received symbols within the tie group of
    the right symmetry, which no syndrome shows."""
    if config["modulation"] != "8PSK" or degrees % 45:
        return False
    turn = (int(degrees) // 45) % 8
    # code bit 0 of the carrier is c0 of a symbol, so the phase is a multiple
    # of 3 modulo the period, and every such phase has the same group
    return turn != 0 and turn in svk_symmetry.tie_group(config["rate"], 0)


def flip_recovered(config, degrees):
    """An 8PSK step that the framer recovers by flips: a step within the tie
    group, or a -90 degree step whose switch lands on the 180 degree partner."""
    return within_tie_group(config, degrees) or (within_tie_group(config, 180)
                                                 and degrees % 360 == 270)


def packet_bound(config, starts, source, count, first_cycle=ADC_FIRST_CYCLE):
    """Cycle by which a carrier has delivered count packets: its enable, the
    model's carrier lock and one lock window, resolver lock within
    2 x 2^w + L code bits, framer lock, the first codeword after lock and a
    codeword period per further packet (resolver chapter, section 8.2, and
    framer chapter, section 9), from the cycle of ADC sample 0, which a held
    ADC sends late.

    Framer lock is bounded by F with one period per flip for a false
    candidate that holds it back. F needs H of 2 or more at a rate with ties,
    which the START enforces there (framer chapter, section 9). On the wrong
    member of a QPSK pair the flip search model, over starts that sweep two
    flip periods and flip latencies up to the chapter's maximum, must lock
    within that bound on the carrier's own decoded stream."""
    if source not in starts:
        raise ValueError(f"carrier {source}: packets_bound needs a planned start")
    rate = symbol_rate_of(config)
    clocks_per_symbol = ch.FS / rate
    bits_per_symbol = fr.BITS_PER_SYMBOL[config["modulation"]]
    code_rate = fr.CODE_RATE_VALUE[config["rate"]]
    clocks_per_bit = clocks_per_symbol / (bits_per_symbol * code_rate)
    period = fr.CODEWORD_BYTES * 8
    hits = svk_settings.framer_hits(config)
    group = svk_settings.tie_group_size(config)
    window = 2 ** svk_settings.RESOLVER_WINDOW_LOG2[config["rate"]]
    code_bits = 2 * window + len(fr.PUNCTURE_ORDERS[config["rate"]])
    symbols = config["model_lock_symbol"] + LOCK_WINDOW_SYMBOLS
    lock = svk_settings.flip_bound(config) + (group - 1) * period

    def due_cycle(lock):
        bits = (code_bits * code_rate + lock + SLIP_TRACEBACK_BITS + max(7, 10 - hits) * period
                + FIRST_CODEWORD_BITS + (count - 1) * period)
        return int(np.ceil(starts[source] + first_cycle + symbols * clocks_per_symbol
                           + bits * clocks_per_bit))

    if not (config["iq_swap"] and group == 2 and config["modulation"] != "8PSK"):
        return due_cycle(lock)

    # flip search model from the wrong member of the pair
    k0 = int(np.floor(starts[source] * rate / ch.FS))
    first = int(((k0 + symbols) * bits_per_symbol + code_bits) * code_rate)
    stream = config["decoded_bits"]
    patterns = [svk_flip_search.pair_pattern(stream.size, config["rate"]),
                np.zeros(stream.size, dtype=np.uint8)]
    found = svk_flip_search.latest_lock(stream, patterns, first, hits,
                                        svk_settings.framer_misses(config), config["map_timeout"],
                                        first + FLIP_SEARCH_PERIODS * period)
    if found is None:
        raise RuntimeError(f"carrier {source}: the framer model confirms no lock within "
                           f"{FLIP_SEARCH_PERIODS} periods or by the end of the stimulus")
    print(f"model carrier {source}: framer lock at most {found[0] / period:.2f} periods after "
          f"its start, confirmed at most {found[1] / period:.2f}, against "
          f"{lock / period:.2f} for F and one period per flip")
    if found[0] + code_bits * code_rate > lock:
        raise RuntimeError(f"carrier {source}: the flip search model locks past F and one "
                           "period per flip")
    return due_cycle(lock)


def recovery_reads(carrier, config):
    """FRAMER_LOCK reads around each step that flips recover. Sync is lost at
    the framer_misses-th sync position after the step, within misses + 1
    periods with the decoder latency, and no flip can come before a map
    timeout in HUNT, so the framer is out of lock at that time. It must be
    back within the flip bound F of the resolver chapter (section 8.2), plus
    one period per flip for a false candidate that holds it back."""
    rate = symbol_rate_of(config)
    bits = fr.BITS_PER_SYMBOL[config["modulation"]] * fr.CODE_RATE_VALUE[config["rate"]]
    clocks = ch.FS / (rate * bits)
    period = fr.CODEWORD_BYTES * 8 * clocks
    group = len(svk_symmetry.tie_group(config["rate"], 0))
    if config["map_timeout"] < 2:
        raise ValueError(f"carrier {carrier}: a recovery read needs a map timeout of 2 or more")
    reads = []
    for index, (sample, degrees) in enumerate(zip(config.get("planned_samples", []),
                                                  config.get("planned_kinds", []))):
        if not flip_recovered(config, degrees):
            continue
        lost = sample + ADC_FIRST_CYCLE + (svk_settings.framer_misses(config) + 1) * period
        back = lost + svk_settings.flip_bound(config) * clocks + (group - 1) * period
        reads.append((int(np.ceil(lost)), carrier, index, "out of lock", 0))
        reads.append((int(np.ceil(back)), carrier, index, "back in lock", 1))
    return reads


def flip_packets(config, regmap):
    """Packets that a step recovered by flips can cost: the misses to sync
    loss, one map timeout per flip through the group, the hits to lock, and
    the interleaver spread."""
    group = len(svk_symmetry.tie_group(config["rate"], 0))
    periods = (svk_settings.framer_misses(config) + (group - 1) * config["map_timeout"]
               + svk_settings.framer_hits(config) + 2)
    return periods + fr.INTERLEAVER_BRANCHES + 1


def slip_packets(config, regmap, info_byte, degrees):
    """Transmitted packets that a step at an interleaved byte can spoil, and the
    packets that may be flagged for it (resolver chapter of the interface
    specification, section 6). The run of bytes in error starts up to the
    traceback before the step. A byte at interleaved position p left codeword
    (p - 204 (p mod 12)) / 204."""
    window = window_bits(regmap, config["rate"])
    rate = fr.CODE_RATE_VALUE[config["rate"]]
    period = len(fr.PUNCTURE_ORDERS[config["rate"]])
    if abs(degrees) == 90 or config["modulation"] == "8PSK":
        decoded = int(np.ceil((rate * (2 * window + period) + SLIP_TRACEBACK_BITS) / 8)) + 1
    else:
        decoded = int(np.ceil(SLIP_TRACEBACK_BITS / 8))
    # an 8PSK switch lands on the right symmetry, which never inverts the stream
    run = decoded + (0 if config["modulation"] == "8PSK" else SLIP_POLARITY_BYTES)
    begin = info_byte - int(np.ceil(SLIP_TRACEBACK_BITS / 2 / 8))
    first_packet = begin // fr.CODEWORD_BYTES - (fr.INTERLEAVER_BRANCHES - 1)
    last_packet = (begin + run) // fr.CODEWORD_BYTES + 1
    flagged = fr.INTERLEAVER_BRANCHES + int(np.ceil(run / fr.CODEWORD_BYTES))
    lost = 0
    if flip_recovered(config, degrees):
        lost = flip_packets(config, regmap)
        # the interleaver spread is already in the range, and the framer can
        # wait a sync period for its first byte after the last flip and
        # another for a false candidate that holds the flip back
        last_packet += lost - fr.INTERLEAVER_BRANCHES + 1
        flagged += lost
    return first_packet, last_packet, flagged, lost


def quiet_span(number, config, start, settle, size, length=8192, guard=64):
    """Decisions from settle on that no phase step, silence, fade or switch-off
    touches, up to length of them: the first such span of 1,000 decisions or
    more, or else the longest. Sample times become decision indices to within
    the guard, which covers the chain delay."""
    rate = symbol_rate_of(config) / ch.FS
    spans = [(sample, sample) for sample, _ in svk_scenario.pairs(config["jumps"], float)]
    spans += [(first, first + length) for first, length in
              svk_scenario.pairs(config["silences"]) + svk_scenario.pairs(config["fades"])]
    if config["off_at"] > 0:
        spans.append((config["off_at"], config["off_at"] + 10 ** 12))
    quiet = [settle]
    for first, last in sorted(spans):
        quiet += [int((first - start) * rate) - guard, int((last - start) * rate) + guard]
    quiet.append(size)
    pieces = [(max(begin, settle), min(end, size)) for begin, end in zip(quiet[0::2], quiet[1::2])]
    pieces = [(begin, min(end, begin + length)) for begin, end in pieces if end - begin >= 100]
    if not pieces:
        raise RuntimeError(f"carrier {number}: no undisturbed decisions after lock")
    long_pieces = [piece for piece in pieces if piece[1] - piece[0] >= 1000]
    return long_pieces[0] if long_pieces else max(pieces, key=lambda piece: piece[1] - piece[0])


def receive_carrier(received, setting, start, tx, job_item=0):
    """The model's receiver of one carrier from its start sample, with the
    symbol error rate against the transmitted symbols from that sample on and
    its first acquisition job from the given item."""
    # A lock threshold above the usual one is a test of the block's lock rules
    # that the link may not reach. The model then locks at the usual
    # threshold, so that it still checks the stimulus.
    programmed = setting.fields[("LOCK", "THRESHOLD")]
    if setting.config["lock_threshold"] > MODEL_LOCK_THRESHOLD:
        setting.fields[("LOCK", "THRESHOLD")] = MODEL_LOCK_THRESHOLD
    run = rx.ModelRun(received[start:], setting, job_item)
    setting.fields[("LOCK", "THRESHOLD")] = programmed
    if run.lock_item is None:
        raise RuntimeError(f"carrier {setting.number}: the model's own receiver never locks")
    k0 = int(np.floor(start * symbol_rate_of(setting.config) / ch.FS))
    # a slow carrier may have few symbols after lock in a short test
    settle = run.lock_item + 1024
    if run.decided.size - settle < 1000:
        settle = run.lock_item + 64
    first, last = quiet_span(setting.number, setting.config, start, settle, run.decided.size)
    ser, delay = rx.align(run.decided[first:last], tx.symbols[k0 + first:], tx.modulation)
    if delay is None:
        raise RuntimeError(f"carrier {setting.number}: too few symbols after lock to check "
                           "the model")
    # the symmetry at which the model's 8PSK carrier locked, where the
    # scenario plans one through the carrier phase
    wanted = setting.config["symmetry"]
    if tx.modulation == "8PSK" and wanted >= 0:
        found = rx.psk8_symmetry(run.decided[first:last], tx.symbols[k0 + first:], delay)
        print(f"model carrier {setting.number}: locked at symmetry {found}, planned {wanted}")
        if found != wanted:
            raise RuntimeError(f"carrier {setting.number}: the model locks at symmetry {found}, "
                               f"the scenario plans {wanted}")
    return run, ser, delay


def compose_received(scenario, settings):
    stream, transmissions = compose(scenario, settings)
    i, q, scale, clipped = ch.quantize(stream, scenario["input_width"], scenario["rms_fraction"],
                                       fixed_levels(scenario))
    received = (i + 1j * q).astype(complex)
    for setting in settings.values():
        if setting.config["burst"]:
            sent = setting.config["bursts"] + setting.config["burst_data"]
            setting.active = burst.active_samples(setting.config, sent, received.size)
        setting.set_levels(received, scenario["input_width"])
        burst.set_gains(setting)
    return i, q, scale, clipped, received, transmissions


def place_slips(scenario, regmap, starts, model):
    """Phase steps of the carriers with slip_steps, placed with the chain delay
    of a first model run over the stimulus without them."""
    planned = [number for number, config in scenario.carriers.items()
               if config["slip_steps"] or config["lock_jumps"]]
    if not planned:
        return
    settings = carrier_settings(scenario)
    *_, received, transmissions = compose_received(scenario, settings)
    for number in planned:
        config = scenario.carriers[number]
        start = starts.get(number, 0)
        run, _, delay = receive_carrier(received, settings[number], start,
                                        transmissions[number])
        if config["lock_jumps"]:
            # symbols after the model's carrier lock to ADC samples, through the
            # transmitted symbol that the decision carries
            rate = symbol_rate_of(config)
            k0 = int(np.floor(start * rate / ch.FS))
            jumps = []
            config["lock_steps"] = []
            for index, (after, degrees) in enumerate(
                    svk_scenario.pairs(config["lock_jumps"], float)):
                symbol = k0 + run.lock_item + after - delay
                sample = int(round((symbol - 0.5 + config["timing_offset"]) * ch.FS / rate))
                print(f"model carrier {number}: {degrees:+g} degree step at sample {sample}, "
                      f"{after} symbols after the model's carrier lock")
                jumps.append(f"{sample}:{degrees:g}")
                config["lock_steps"].append((sample, degrees, run.lock_item + after))
                model.append(f"lock_step {number} {index} {sample} {degrees:g} "
                             f"{run.lock_item + after} {ch.FS / rate:.6f}")
            config["jumps"] = ",".join([config["jumps"]] * bool(config["jumps"]) + jumps)
        if not config["slip_steps"]:
            continue
        jumps, records = plan_slips(number, config, regmap, start, delay)
        config["planned_kinds"] = [degrees for _, degrees in jumps]
        config["planned_samples"] = [sample for sample, _ in jumps]
        config["planned_limits"] = []
        config["planned_lost"] = []
        text = ",".join(f"{sample}:{degrees}" for sample, degrees in jumps)
        config["jumps"] = ",".join(part for part in (config["jumps"], text) if part)
        window = window_bits(regmap, config["rate"])
        for sample, degrees, bit, window_index, position, info_byte in records:
            first, last, flagged, lost = slip_packets(config, regmap, info_byte, degrees)
            print(f"model carrier {number}: {degrees:+d} degree step at sample {sample}, "
                  f"code bit {bit}, window {window_index} of {window} bits, position {position}, "
                  f"packets {first} to {last}, at most {flagged} flagged and {lost} lost")
            model.append(f"slip_step {number} {sample} {degrees} {bit} {window} {position} "
                         f"{first} {last} {symbol_rate_of(config):.6f} "
                         f"{fr.BITS_PER_SYMBOL[config['modulation']]} "
                         f"{start + ADC_FIRST_CYCLE} {flagged} {lost}")
            config["planned_limits"].append(flagged)
            config["planned_lost"].append(lost)


def false_lock_runs(stream, patterns, placement, grid, config, beside):
    """Flips to the confirmed lock on the true sync bytes over the grid of
    count starts and flip latencies, with the chosen sync-like bytes"""
    bits = stream.copy()
    for bit in placement:
        bits[bit - 7:bit + 1] = fr.bytes_to_bits([fr.SYNC_BYTE])
    flips = []
    for start, latency in grid:
        search = svk_flip_search.FlipSearch(
            bits, patterns, start, svk_settings.framer_hits(config),
            svk_settings.framer_misses(config), config["map_timeout"], latency,
            start + FLIP_SEARCH_PERIODS * fr.CODEWORD_BYTES * 8, beside=beside)
        found = search.run()
        flips.append(None if found is None else
                     (sum(bit <= found[0] for bit in search.flip_bits), found[0] - start))
    return flips


def place_false_locks(scenario, starts):
    """Sync-like payload bytes in pairs one period apart, one pair starting in
    every period of the span in which an 8PSK first lock can reach the right
    member, each a few bytes later than the one before, so that the second
    byte of every pair is followed by a miss. The flip search model runs
    over count starts from two lock windows and periods before the model's
    carrier lock to one after it and over flip latencies up to the maximum.
    The search of the framer chapter must lock after the due flips within F
    at every point. A search that stops at lock goes round the group again
    wherever a pair follows the arrival within its period."""
    planned = [number for number, config in scenario.carriers.items() if config["false_lock"]]
    if not planned:
        return
    settings = carrier_settings(scenario)
    *_, received, transmissions = compose_received(scenario, settings)
    period = fr.CODEWORD_BYTES * 8
    for number in planned:
        config = scenario.carriers[number]
        if config["modulation"] != "8PSK" or config["symmetry"] < 0:
            raise ValueError(f"carrier {number}: false_lock needs 8PSK and a symmetry")
        tx = transmissions[number]
        run, _, _ = receive_carrier(received, settings[number], starts[number], tx)
        rate = symbol_rate_of(config)
        code_rate = fr.CODE_RATE_VALUE[config["rate"]]
        k0 = int(np.floor(starts[number] * rate / ch.FS))
        first = int((k0 + run.lock_item) * 3 * code_rate)
        group = svk_symmetry.members(config["rate"], 0, config["symmetry"])
        order = [group[0]]
        while len(order) < len(group):
            order.append(svk_symmetry.next_member(order[-1], group))
        stream = tx.info_bits
        patterns = [svk_flip_search.member_pattern(
            stream.size, config["rate"], svk_symmetry.inversion_pattern(config["symmetry"], member))
            for member in order]
        due = svk_symmetry.first_lock_flips(config["rate"], 0, config["symmetry"])
        spread = (LOCK_WINDOW_SYMBOLS * 3 * code_rate) + period
        grid = [(first + int(spread * step / 8), latency) for step in range(-16, 9)
                for latency in range(0, svk_flip_search.FLIP_LATENCY_MAX + 1, 760)]
        bound = svk_settings.flip_bound(config) + (len(group) - 1) * period

        # span of arrivals on the right member
        arrivals = []
        for start, latency in grid:
            search = svk_flip_search.FlipSearch(
                stream, patterns, start, svk_settings.framer_hits(config),
                svk_settings.framer_misses(config), config["map_timeout"], latency,
                start + FLIP_SEARCH_PERIODS * period)
            if search.run() is None:
                raise RuntimeError(f"carrier {number}: the flip search model confirms no lock")
            arrivals += [bit for bit, member in search.members if member == due]
        begin = min(arrivals) // period - 1
        end = max(arrivals) // period + 2
        # One pair a period, each a few bytes later than the one before, late
        # in the period so that a pair can follow most arrival phases
        placement = []
        for index, start_period in enumerate(range(begin, end + 1)):
            byte = FALSE_PAIR_FIRST_BYTE + FALSE_PAIR_STEP * index
            if byte >= fr.PACKET_BYTES:
                raise RuntimeError(f"carrier {number}: arrivals over {end - begin} periods "
                                   "leave no room for a pair in each")
            offset = 8 * byte + 7
            placement += [start_period * period + offset, (start_period + 1) * period + offset]

        new = false_lock_runs(stream, patterns, placement, grid, config, True)
        old = false_lock_runs(stream, patterns, placement, grid, config, False)
        late = [found for found in new if found is None or found[0] != due or found[1] > bound]
        if late:
            raise RuntimeError(f"carrier {number}: with the chosen bytes the flip search model "
                               f"locks after {late[0]} flips and bits")
        again = sum(found is None or found[0] > due for found in old)
        if not again:
            raise RuntimeError(f"carrier {number}: a search that stops at lock never goes round "
                               "the group again")
        config["false_sync"] = ",".join(str(bit) for bit in sorted(placement))
        print(f"model carrier {number}: {len(placement) // 2} sync-like pairs from period "
              f"{begin} to {end + 1}; a search that stops at lock goes round the group again at "
              f"{again} of {len(grid)} count starts and flip latencies, the present one locks "
              f"after {due} flips within F at all of them")


# ----------------------------------------------------------------------------
# Burst carriers
# ----------------------------------------------------------------------------
def carrier_settings(scenario):
    """Settings of every scenario carrier. Where any carrier runs in burst
    mode every carrier programs the burst registers, so that a carrier
    switched back to continuous mode gets ENABLE 0."""
    settings = {number: svk_settings.CarrierSettings(number, config)
                for number, config in scenario.carriers.items()}
    if any(config["burst"] for config in scenario.carriers.values()):
        for setting in settings.values():
            burst.add_fields(setting)
    return settings


def restart_cycle(regmap, scenario, sample):
    """Cycle from which a START write restarts its carrier at an ADC sample."""
    waits = scenario["num_carriers"] + regmap["START_WAIT_STATES_BASE"]
    return sample + ADC_FIRST_CYCLE - START_ACCESS_CYCLES - waits - START_ENABLE_CYCLES


def burst_restart_sample(config, index, fraction):
    """ADC sample at a fraction of the payload of a planned burst."""
    sent = config["bursts"][index]
    payload = sent.symbols.size - btx.PREAMBLE
    return int(burst.sample_of(config, sent.start + btx.PREAMBLE + fraction * payload))


def restart_samples(scenario, regmap):
    """Samples at which burst_restart steps restart each scenario carrier."""
    source_of = {}
    restarts = {}
    for step in scenario.sequence:
        if step[0].endswith(":"):
            step = step[1:]
        if step[0] in ("configure", "switch"):
            source_of[int(step[1])] = int(step[2]) if len(step) > 2 else int(step[1])
        elif step[0] == "burst_restart":
            source = source_of.get(int(step[1]), int(step[1]))
            config = scenario.carriers[source]
            restarts.setdefault(source, []).append(
                burst_restart_sample(config, int(step[2]), float(step[3])))
    return restarts


def place_bursts(scenario, starts, restarts):
    """Moves the bursts of a carrier with burst_grid_first, so that the
    model's first detection finds the on-time interpolant that far after the
    centre of unique-word symbol 63, from a first model run."""
    planned = [number for number, config in scenario.carriers.items()
               if config["burst"] and config["burst_grid_first"] >= 0]
    if not planned:
        return
    settings = carrier_settings(scenario)
    *_, received, _ = compose_received(scenario, settings)
    for number in planned:
        config = scenario.carriers[number]
        stop = min(restarts.get(number, []) + [received.size])
        run = burst.receive(received, settings[number], starts[number], stop)
        if not run.detections:
            raise RuntimeError(f"carrier {number}: no detection to place the bursts by")
        found = burst.grid_offset(run.detections[0])
        shift = (found - config["burst_grid_first"]) % 1.0
        print(f"model carrier {number}: first on-time interpolant {found:.3f} symbol after the "
              f"centre, bursts moved {shift:.3f} symbol later")
        config["burst_shift"] += shift
        burst_rng = np.random.default_rng([scenario["seed"], number, config["seed"], 5])
        config["bursts"] = burst.plan_bursts(number, config, starts[number], burst_rng)


def receive_bursts(number, config, setting, received, start, restarts, out, model, status_wanted):
    """The model's burst receiver over each span between restarts, the
    expected packets and the model's counters, and where wanted the status
    words of the first detection."""
    bounds = [start] + sorted(restarts) + [received.size]
    runs = [burst.receive(received, setting, low, high) for low, high in zip(bounds[:-1], bounds[1:])]
    for line in burst.report(number, config, config["bursts"], runs, setting.decimation):
        print(line)
    decoded, cut = burst.expected_stream(number, config, config["bursts"], runs)

    # packets of a burst cut by a restart may arrive in part, in their place
    stream = []
    for run in runs:
        stream += [d.packets for d in run.detections if d.packets is not None]
        stream += [b.packets for b in cut if burst.sample_of(config, b.start) < run.stop
                   < burst.sample_of(config, b.end + burst.SHAPE_MARGIN)]
    packets = np.concatenate(stream) if stream else np.zeros((0, fr.PACKET_BYTES), dtype=np.uint8)
    write_packets(os.path.join(out, f"expected_c{number}.txt"), packets)
    with open(os.path.join(out, f"uncorrectable_c{number}.txt"), "w"):
        pass
    confirmed = sum(run.confirmed for run in runs)
    abandoned = sum(run.abandoned for run in runs)
    errors = sum(run.sync_errors for run in runs)
    # ADC sample of each detection, and the status words of the first one
    times = [int(run.start + d.uw63 * setting.decimation) for run in runs for d in run.detections]
    status = None
    if status_wanted and runs[0].detections:
        status = burst.first_status(received, setting, runs[0].start, runs[0].stop,
                                    runs[0].detections[0])
        print(f"model carrier {number}: first detection at sample {times[0]}, fixed-point "
              + ", ".join(f"{name} 0x{value:x}" for name, value in status.items()))
    config["burst_result"] = {"packets": decoded.shape[0], "cut": sum(b.packets.shape[0] for b in cut),
                              "BURST_CONFIRMED_COUNT": confirmed, "BURST_ABANDONED_COUNT": abandoned,
                              "SYNC_ERROR_COUNT": errors, "detection_samples": times,
                              "status": status}
    print(f"model carrier {number}: {len(config['bursts'])} bursts sent, {confirmed} confirmed, "
          f"{abandoned} abandoned, {errors} sync errors, {decoded.shape[0]} packets decoded, "
          f"{len(cut)} bursts cut by a restart")
    model.append(f"transmitted {number} {packets.shape[0]}")
    model.append(f"burst_model {number} {confirmed} {abandoned} {errors} {decoded.shape[0]}")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("out")
    parser.add_argument("--header", default=HEADER)
    options = parser.parse_args()

    os.makedirs(options.out, exist_ok=True)
    scenario = svk_scenario.Scenario(options.scenario)
    regmap = svk_regmap.RegisterMap(options.header)
    starts = start_samples(scenario, regmap)
    model = [f"samples {scenario['samples']}"]
    noise_density(scenario)
    for number, config in scenario.carriers.items():
        if config["burst"]:
            if number not in starts:
                raise ValueError(f"carrier {number}: a burst carrier needs a start_at step")
            burst_rng = np.random.default_rng([scenario["seed"], number, config["seed"], 5])
            config["bursts"] = burst.plan_bursts(number, config, starts[number], burst_rng)
            data_rng = np.random.default_rng([scenario["seed"], number, config["seed"], 6])
            config["burst_data"] = burst.plan_data(config, starts[number], data_rng)
    place_bursts(scenario, starts, restart_samples(scenario, regmap))
    restarts = restart_samples(scenario, regmap)
    place_slips(scenario, regmap, starts, model)
    place_false_locks(scenario, starts)

    # where a test reads the acquisition state, the model's receivers of the
    # carriers whose jobs end in time take their first frames as the schedule gives
    scenario.acq_plan = None
    job_items = {}
    if any((step[1:] if step[0].endswith(":") else step)[0] == "acq_status"
           for step in scenario.sequence):
        scenario.acq_plan = acq_plan(scenario, regmap, starts)
        for carrier, source, _ in acq_requests(scenario, regmap):
            job = scenario.acq_plan.get(carrier)
            if job is None or job["end"][1] is None:
                continue
            if source in job_items:
                raise ValueError(f"carrier {source}: acq_status needs one receiver per source")
            job_items[source] = job["item"]

    settings = carrier_settings(scenario)
    i, q, scale, clipped, received, transmissions = compose_received(scenario, settings)
    write_stimulus(os.path.join(options.out, "stimulus.txt"), i, q)
    np.save(os.path.join(options.out, "stream.npy"), (i + 1j * q).astype(np.complex64))
    model += [f"adc_scale {scale:.6g}", f"adc_clipped {clipped:.3g}"]
    if fixed_levels(scenario):
        for number, config in scenario.carriers.items():
            print(f"model carrier {number}: {config['amplitude']:g} of full scale RMS, "
                  f"Es/N0 {config['esn0_db']:.2f} dB")

    mer_runs = {}
    mer_carriers = set()
    for step in scenario.sequence:
        words = step[1:] if step[0].endswith(":") else step
        if words[0] == "mer":
            mer_carriers.add(int(words[1]))
    for number, setting in settings.items():
        print(f"model carrier {number}: matched-filter rms {setting.level['matched_rms']:.0f}, "
              f"output rms {setting.level['output_rms']:.0f}, "
              f"output gain 0x{setting.fields[('OUTPUT_GAIN', 'GAIN')]:05x}")
    status_carriers = {int(words[1]) for words in (step[1:] if step[0].endswith(":") else step
                                                   for step in scenario.sequence)
                       if words[0] == "burst_metric"}
    for number, config in scenario.carriers.items():
        if config["burst"]:
            receive_bursts(number, config, settings[number], received, starts[number],
                           restarts.get(number, []), options.out, model, number in status_carriers)
    for number, tx in transmissions.items():
        if tx is None:
            continue
        write_packets(os.path.join(options.out, f"expected_c{number}.txt"), tx.packets)
        with open(os.path.join(options.out, f"uncorrectable_c{number}.txt"), "w") as output:
            output.write("".join(f"{index}\n" for index in tx.uncorrectable))
        model.append(f"transmitted {number} {tx.packets.shape[0]}")
        for index, count in sorted(tx.corrected.items()):
            model.append(f"corrupted {number} {index} {count} 1")
        for index in tx.uncorrectable:
            model.append(f"corrupted {number} {index} 0 0")
        start = starts.get(number, 0)
        run, ser, delay = receive_carrier(received, settings[number], start, tx,
                                          job_items.get(number, 0))
        scenario.carriers[number]["model_lock_symbol"] = run.lock_item
        scenario.carriers[number]["model_acquisitions"] = run.acquisitions
        scenario.carriers[number]["decoded_bits"] = tx.info_bits
        mer = run.mer_windows(MER_WINDOWS)
        mer_text = "no complete window" if mer is None else f"{mer:.2f} dB"
        print(f"model carrier {number}: start at sample {start}, {run.decided.size} symbols, "
              f"acquisition bin {run.bin}, lock at symbol {run.lock_item}, symbol error rate "
              f"{ser:.2e} at delay {delay}, MER {mer_text} over {MER_WINDOWS} windows of "
              f"{run.loops.mer_window}, {run.acquisitions} acquisitions")
        if mer is not None:
            model.append(f"model_mer {number} {mer:.3f}")
        # every window of a carrier started at a planned cycle, so that the
        # verdict can take the ones that the block reported
        if number in mer_carriers and number in starts:
            model.append(f"model_mer_size {number} {run.loops.mer_window} "
                         f"{ch.FS / symbol_rate_of(scenario.carriers[number]):.6f}")
            for index, (_, error, signal_sum) in enumerate(run.carrier.windows):
                model.append(f"model_mer_window {number} {index + 1} {error:.0f} "
                             f"{signal_sum:.0f}")
        mer_runs[number] = mer
        if scenario.carriers[number]["esn0_db"] >= MODEL_CHECK_ESN0_DB and ser > MODEL_SER_LIMIT:
            raise RuntimeError(f"carrier {number}: the model's own receiver sees a symbol "
                               f"error rate of {ser:.2e}, so the stimulus is suspect")
        if run.carrier.turns:
            print(f"model carrier {number}: quarter turns at items "
                  f"{' '.join(str(item) for item in run.carrier.turns)}")
        model.append(f"model_turns {number} {' '.join(str(item) for item in run.carrier.turns)}")
        model.append(f"model_bin {number} {run.bin}")
        model.append(f"model_lock_losses {number} {run.lock_losses}")
        model.append(f"model_clean {number} "
                     f"{int(ser == 0 and scenario.carriers[number]['esn0_db'] >= MODEL_CHECK_ESN0_DB)}")
        model.append(f"model_ser {number} {ser:.3e}")
        model.append(f"model_lock_item {number} {run.lock_item} {start}")
        if scenario.carriers[number]["phase_noise_hz"] > 0:
            np.savetxt(os.path.join(options.out, f"spectrum_c{number}.txt"), run.spectrum,
                       fmt="%.6e")
            model.append(f"phase_noise {number} {scenario.carriers[number]['phase_noise_hz']:g}")
            # the enable cycle at which the model's acquisition frames begin,
            # or -1 where the carrier starts at no planned cycle
            planned = start + ADC_FIRST_CYCLE if number in starts else -1
            clocks = ch.FS / symbol_rate_of(scenario.carriers[number])
            model.append(f"acq_enable {number} {planned} {clocks:.3f}")

    for number, setting in settings.items():
        with open(os.path.join(options.out, f"coefficients_c{number}.txt"), "w") as output:
            output.write("# bank index word\n")
            for bank, index, word in setting.coefficient_words():
                output.write(f"{bank} {index:2d} {word:05x}\n")

    # one program per run, each in its own folder that shares the stimulus
    runs = [word for word in scenario["runs"].replace(",", " ").split()] or [""]
    shared = sorted(os.listdir(options.out))
    for run in runs:
        folder = os.path.join(options.out, run) if run else options.out
        os.makedirs(folder, exist_ok=True)
        if run:
            for name in shared:
                link = os.path.join(folder, name)
                if not os.path.exists(link):
                    os.symlink(os.path.join("..", name), link)
        program = svk_regmap.Program(regmap, scenario["num_carriers"])
        program.op("build", scenario["num_carriers"], scenario["input_width"],
                   scenario["soft_width"])
        program.op("adc_gap", scenario["adc_gap_percent"])
        lines = list(model)
        translate(scenario, settings, regmap, program, lines, run)
        program.save(os.path.join(folder, "program.txt"))
        with open(os.path.join(folder, "model.txt"), "w") as output:
            output.write("\n".join(lines) + "\n")
    print(f"model: {scenario['samples']} samples, {len(transmissions)} carriers, "
          f"clipped fraction {clipped:.2g}")


if __name__ == "__main__":
    try:
        main()
    except (OSError, KeyError, ValueError, RuntimeError) as error:
        print(f"TEST FAILED model: {error}")
        sys.exit(1)
