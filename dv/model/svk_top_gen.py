#!/usr/bin/env python3
# ============================================================================
# svk_top_gen.py : top-level stimulus, expected packets and APB program
# ============================================================================

import argparse
import os
import sys

import numpy as np

import svk_channel as ch
import svk_framing as fr
import svk_receiver as rx
import svk_regmap
import svk_scenario
import svk_settings

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
REPO_DIR = os.path.dirname(os.path.dirname(MODEL_DIR))
HEADER = os.path.join(REPO_DIR, "sw", "svk_regs.h")

# MER over consecutive windows of 4,096 symbols, 20,480 in all
MER_WINDOWS = 5
MER_TOLERANCE_DB = 0.3

# the model must receive its own stimulus cleanly at high Es/N0
MODEL_CHECK_ESN0_DB = 18.0
MODEL_SER_LIMIT = 1e-4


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
    errors = svk_scenario.pairs(config["corrupt"])
    if any(index >= codewords for index, _ in errors):
        raise ValueError(f"carrier {number}: corrupted packet past the transmission")
    tx = fr.Transmission(packets, config["rate"], config["modulation"], errors, rng)
    if tx.symbols.size < symbols_needed - 2 * ch.PULSE_SPAN:
        raise RuntimeError(f"carrier {number}: transmission too short")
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
    return tx, wave


def compose(scenario, settings):
    """Sums the carriers with their impairments and one wideband noise floor."""
    samples = scenario["samples"]
    rng = np.random.default_rng(scenario["seed"])
    first = min(scenario.carriers)
    reference = scenario.carriers[first]
    density = 1.0 / (reference["symbol_rate"] * 10 ** (reference["esn0_db"] / 10))
    stream = ch.awgn(samples, density, rng)
    transmissions = {}
    for number, config in sorted(scenario.carriers.items()):
        carrier_rng = np.random.default_rng([scenario["seed"], number, config["seed"]])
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


def translate(scenario, settings, regmap, program, model):
    """Scenario sequence steps to testbench operations."""
    source_of = {}
    build = (scenario["num_carriers"], scenario["input_width"], scenario["soft_width"])
    for step_number, step in enumerate(scenario.sequence):
        op, args = step[0], step[1:]
        if op == "check_registers":
            svk_settings.register_checks(regmap, program, build)
        elif op == "configure":
            # configure C [S]: DUT carrier C receives the signal of scenario carrier S
            carrier = int(args[0])
            source = int(args[1]) if len(args) > 1 else carrier
            source_of[carrier] = source
            settings[source].program(regmap, program, carrier)
            program.op("expect", carrier, f"expected_c{source}.txt")
            program.op("identical", carrier, scenario.carriers[source]["identical"])
            program.op("expect_tuser", carrier, f"uncorrectable_c{source}.txt")
        elif op == "start":
            svk_settings.start(regmap, program, int(args[0]))
        elif op == "restart":
            # a START is refused while RESTART_BUSY, so wait for it to clear
            carrier = int(args[0])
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
        elif op == "mer":
            carrier, timeout = int(args[0]), int(float(args[1]))
            program.op("mer_windows", f"{regmap.carrier(carrier, 'MER_ERROR'):04x}",
                       f"{regmap.carrier(carrier, 'MER_SIGNAL'):04x}", MER_WINDOWS, timeout)
            model.append(f"mer_check {carrier} {MER_TOLERANCE_DB}")
        elif op == "carrier_lock":
            carrier, timeout = int(args[0]), int(float(args[1]))
            lock = regmap["STATUS_CARRIER_LOCK_MASK"]
            program.poll(regmap.carrier(carrier, "STATUS"), lock, lock, timeout)
        elif op == "acq":
            carrier, timeout = int(args[0]), int(float(args[1]))
            done = regmap["STATUS_ACQ_DONE_MASK"]
            program.poll(regmap.carrier(carrier, "STATUS"), done, done, timeout)
            name = f"acq_bin_{carrier}_{step_number}"
            program.capture(regmap.carrier(carrier, "ACQ_BIN"), name)
            model.append(f"acq_check {carrier} {source_of.get(carrier, carrier)} {name}")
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
        elif op == "clear_events":
            program.write(regmap.carrier(int(args[0]), "EVENT_STATUS"), regmap["EVENT_ALL_MASK"])
        elif op == "irq_none":
            program.read(regmap["IRQ_STATUS"], 0)
            program.op("irq_expect", 0)
        elif op == "norm_error":
            svk_settings.start_norm_error(regmap, program, int(args[0]))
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
        elif op == "capture":
            carrier, name = int(args[0]), args[1]
            program.capture(regmap.carrier(carrier, name), f"{name.lower()}_{carrier}")
        elif op in ("reset", "reset_in_packet", "wait", "budget", "sink", "carrier_ready",
                    "resync", "adc_gap", "irq_expect", "gaps"):
            program.op(op, *args)
        else:
            raise ValueError(f"{scenario.path}: unknown sequence step {op}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("out")
    parser.add_argument("--header", default=HEADER)
    options = parser.parse_args()

    os.makedirs(options.out, exist_ok=True)
    scenario = svk_scenario.Scenario(options.scenario)
    regmap = svk_regmap.RegisterMap(options.header)
    settings = {number: svk_settings.CarrierSettings(number, config)
                for number, config in scenario.carriers.items()}

    stream, transmissions = compose(scenario, settings)
    i, q, scale, clipped = ch.quantize(stream, scenario["input_width"], scenario["rms_fraction"])
    write_stimulus(os.path.join(options.out, "stimulus.txt"), i, q)
    np.save(os.path.join(options.out, "stream.npy"), (i + 1j * q).astype(np.complex64))

    model = [f"samples {scenario['samples']}", f"adc_scale {scale:.6g}",
             f"adc_clipped {clipped:.3g}"]
    received = (i + 1j * q).astype(complex)
    mer_runs = {}
    for number, setting in settings.items():
        setting.set_levels(received, scenario["input_width"])
        print(f"model carrier {number}: matched-filter rms {setting.level['matched_rms']:.0f}, "
              f"output rms {setting.level['output_rms']:.0f}, "
              f"output gain 0x{setting.fields[('OUTPUT_GAIN', 'GAIN')]:05x}")
    for number, tx in transmissions.items():
        write_packets(os.path.join(options.out, f"expected_c{number}.txt"), tx.packets)
        with open(os.path.join(options.out, f"uncorrectable_c{number}.txt"), "w") as output:
            output.write("".join(f"{index}\n" for index in tx.uncorrectable))
        model.append(f"transmitted {number} {tx.packets.shape[0]}")
        for index, count in sorted(tx.corrected.items()):
            model.append(f"corrupted {number} {index} {count} 1")
        for index in tx.uncorrectable:
            model.append(f"corrupted {number} {index} 0 0")
        run = rx.ModelRun(received, settings[number])
        if run.lock_item is None:
            raise RuntimeError(f"carrier {number}: the model's own receiver never locks")
        # a slow carrier may have few symbols after lock in a short test
        settle = run.lock_item + 1024
        if run.decided.size - settle < 1000:
            settle = run.lock_item + 64
        ser, delay = rx.align(run.decided[settle:settle + 8192], tx.symbols[settle:], tx.modulation)
        if delay is None:
            raise RuntimeError(f"carrier {number}: too few symbols after lock to check the model")
        mer = run.mer_windows(MER_WINDOWS)
        mer_text = "no complete window" if mer is None else f"{mer:.2f} dB"
        print(f"model carrier {number}: {run.decided.size} symbols, acquisition bin {run.bin}, "
              f"lock at symbol {run.lock_item}, symbol error rate {ser:.2e} at delay {delay}, "
              f"MER {mer_text} over {MER_WINDOWS} windows of {run.loops.mer_window}, "
              f"{run.acquisitions} acquisitions")
        if mer is not None:
            model.append(f"model_mer {number} {mer:.3f}")
        mer_runs[number] = mer
        if scenario.carriers[number]["esn0_db"] >= MODEL_CHECK_ESN0_DB and ser > MODEL_SER_LIMIT:
            raise RuntimeError(f"carrier {number}: the model's own receiver sees a symbol "
                               f"error rate of {ser:.2e}, so the stimulus is suspect")
        model.append(f"model_bin {number} {run.bin}")
        model.append(f"model_lock_losses {number} {run.lock_losses}")
        model.append(f"model_clean {number} "
                     f"{int(ser == 0 and scenario.carriers[number]['esn0_db'] >= MODEL_CHECK_ESN0_DB)}")
        model.append(f"model_ser {number} {ser:.3e}")

    for number, setting in settings.items():
        with open(os.path.join(options.out, f"coefficients_c{number}.txt"), "w") as output:
            output.write("# bank index word\n")
            for bank, index, word in setting.coefficient_words():
                output.write(f"{bank} {index:2d} {word:05x}\n")

    program = svk_regmap.Program(regmap, scenario["num_carriers"])
    program.op("build", scenario["num_carriers"], scenario["input_width"], scenario["soft_width"])
    program.op("adc_gap", scenario["adc_gap_percent"])
    translate(scenario, settings, regmap, program, model)
    program.save(os.path.join(options.out, "program.txt"))

    with open(os.path.join(options.out, "model.txt"), "w") as output:
        output.write("\n".join(model) + "\n")
    print(f"model: {scenario['samples']} samples, {len(transmissions)} carriers, "
          f"clipped fraction {clipped:.2g}")


if __name__ == "__main__":
    try:
        main()
    except (OSError, KeyError, ValueError, RuntimeError) as error:
        print(f"TEST FAILED model: {error}")
        sys.exit(1)
