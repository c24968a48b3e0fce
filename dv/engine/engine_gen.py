# =============================================================================
# engine_gen.py : filter design, stimulus and expected outputs
# =============================================================================
"""Turns an engine case file into stimulus and expected-output files.

Usage: engine_gen.py CASE_FILE OUT_DIR

The case file holds one or more scenarios. Each scenario becomes a folder
under OUT_DIR with events.txt, inputs_<c>_<n>.txt and expect_<c>_<n>.txt.
"""

import os
import sys

import numpy as np
from scipy import signal

import engine_model as model

COEF_SCALE = 1 << model.COEF_FRACTION
FULL_SCALE = (1 << (model.SAMPLE_WIDTH - 1)) - 1
CIC_STAGES = 5

BANK_HALFBAND1 = 0
BANK_COMPENSATOR = 3
BANK_MATCHED = 4


# -----------------------------------------------------------------------------
# Filter design
# -----------------------------------------------------------------------------
def quantize(value):
    return int(np.clip(np.round(value * COEF_SCALE), -COEF_SCALE, COEF_SCALE - 1))


def design_halfband(taps):
    """Windowed halfband; slot p holds the tap at offset 13 - 2p."""
    assert taps % 4 == 3 and 3 <= taps <= 27
    response = signal.firwin(taps, 0.5, window=('kaiser', 6.0))
    centre = taps // 2
    slots = []
    for slot in range(model.PREFILTER_SLOTS):
        offset = 13 - 2 * slot
        slots.append(quantize(response[centre + offset]) if offset <= centre else 0)
    return slots


def cic_droop(frequency, ratio):
    """CIC magnitude at frequency in cycles per input sample."""
    frequency = np.maximum(frequency, 1e-12)
    return np.abs(np.sin(np.pi * frequency * ratio) / (ratio * np.sin(np.pi * frequency))) ** CIC_STAGES


def design_compensator(ratio, halfbands):
    """13-tap least-squares inverse of the CIC droop; slot 6 is the centre."""
    decimation = ratio * (1 << halfbands)
    grid = np.linspace(0.0, 0.2, 9)
    bands = []
    desired = []
    for low, high in zip(grid[:-1], grid[1:]):
        bands += [low, high]
        desired += [1.0 / cic_droop(low / decimation, ratio), 1.0 / cic_droop(high / decimation, ratio)]
    bands += [0.35, 0.5]
    desired += [0.0, 0.0]
    response = signal.firls(13, bands, desired, fs=1.0)
    response = response / np.sum(response)
    return [quantize(response[6 + (6 - slot)]) for slot in range(7)]


def design_rrc(taps, rolloff, samples_per_symbol):
    """Root-raised-cosine with unit DC gain; slot p holds offset 32 - p."""
    assert taps % 2 == 1 and taps <= 65
    centre = taps // 2
    time = (np.arange(taps) - centre) / samples_per_symbol
    response = np.zeros(taps)
    for index, t in enumerate(time):
        if abs(t) < 1e-9:
            response[index] = 1.0 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * t) - 1.0) < 1e-9:
            response[index] = (rolloff / np.sqrt(2)) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff)) +
                (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            response[index] = (np.sin(np.pi * t * (1 - rolloff)) +
                               4 * rolloff * t * np.cos(np.pi * t * (1 + rolloff))) / (
                                   np.pi * t * (1 - (4 * rolloff * t) ** 2))
    response = response / np.sum(response)
    slots = []
    for slot in range(model.MATCHED_SLOTS):
        offset = 32 - slot
        slots.append(quantize(response[centre + offset]) if offset <= centre else 0)
    return slots


def design_set(spec):
    """Coefficient set of one carrier from its case-file fields."""
    halfbands = int(spec.get('halfbands', 0))
    hb_taps = int(spec.get('hbtaps', 27))
    coefs = {
        'hb': [design_halfband(hb_taps) for _ in range(3)],
        'comp': design_compensator(int(spec['ratio']), halfbands),
        'mf': design_rrc(int(spec.get('taps', 65)), float(spec.get('rolloff', 0.35)),
                         float(spec.get('sps', 3.0))),
    }
    kind = spec.get('norm', 'pass')
    if kind == 'fail_hb':
        coefs['hb'][halfbands - 1] = [COEF_SCALE // 8] * 7
    elif kind == 'fail_mf':
        coefs['mf'] = [min(c * 4, COEF_SCALE - 1) for c in coefs['mf']]
    elif kind in ('edge_pass', 'edge_fail'):
        # matched bank with a norm one below or exactly at its limit, with the
        # most negative coefficient in the outer slot
        target = model.MATCHED_LIMIT - (1 if kind == 'edge_pass' else 0)
        mf = [0] * 33
        mf[0] = -COEF_SCALE
        mf[32] = -(target % 2 + 2 * 5000)
        remaining = (target - abs(mf[32])) // 2 - COEF_SCALE
        for slot in range(1, 32):
            share = remaining // (32 - slot)
            mf[slot] = share if slot % 2 else -share
            remaining -= share
        coefs['mf'] = mf
    elif kind in ('hb_pass', 'hb_fail'):
        # first halfband bank just below or exactly at its limit (the norm of a
        # halfband is even)
        target = model.HALFBAND_LIMIT - (1 if kind == 'hb_pass' else 0) - (1 << 16)
        hb = [0] * 7
        remaining = target // 2
        for slot in range(7):
            share = remaining // (7 - slot)
            hb[slot] = -share if slot % 2 else share
            remaining -= share
        coefs['hb'][0] = hb
    return coefs


# -----------------------------------------------------------------------------
# Input samples
# -----------------------------------------------------------------------------
def make_samples(rng, count, amplitude, bursts=True):
    """Smooth random signal with bursts of full-scale noise."""
    time = np.arange(count)
    smooth = np.zeros(count)
    for _ in range(4):
        frequency = rng.uniform(0.0, 0.2)
        smooth += np.cos(2 * np.pi * frequency * time + rng.uniform(0, 2 * np.pi))
    smooth = smooth / 4 * amplitude * FULL_SCALE
    noise = rng.integers(-FULL_SCALE - 1, FULL_SCALE + 1, count)
    burst = ((time // 64) % 8 == 5) & bursts
    values = np.where(burst, noise, np.round(smooth)).astype(np.int64)
    return [int(v) for v in values]


# -----------------------------------------------------------------------------
# Case file
# -----------------------------------------------------------------------------
def parse_fields(tokens):
    fields = {}
    for token in tokens:
        key, value = token.split('=')
        fields[key] = value
    return fields


def parse_case(path):
    scenarios = []
    current = None
    with open(path) as handle:
        for line in handle:
            tokens = line.split('#')[0].split()
            if not tokens:
                continue
            if tokens[0] == 'scenario':
                current = {'name': tokens[1], 'carriers': {}, 'restarts': [], 'norms': [],
                           'overflow': [], 'cycles': 20000, 'stall': 0, 'seed': 1, 'bypass': 0,
                           'saturate': 0}
                scenarios.append(current)
            elif tokens[0] in ('cycles', 'stall', 'seed', 'bypass', 'saturate'):
                current[tokens[0]] = int(tokens[1])
            elif tokens[0] == 'carrier':
                current['carriers'][int(tokens[1])] = parse_fields(tokens[2:])
            elif tokens[0] == 'restart':
                fields = parse_fields(tokens[2:])
                fields['carrier'] = int(tokens[1])
                current['restarts'].append(fields)
            elif tokens[0] == 'norm':
                fields = parse_fields(tokens[2:])
                fields['carrier'] = int(tokens[1])
                current['norms'].append(fields)
            elif tokens[0] == 'reset':
                fields = parse_fields(tokens[1:])
                current['reset'] = (int(fields['at']), int(fields['length']))
            elif tokens[0] == 'hold':
                current['hold'] = (int(tokens[1]), int(tokens[2]))
            elif tokens[0] == 'overflow':
                current['overflow'] = [int(t) for t in tokens[1:]]
            else:
                raise ValueError(f'{path}: unknown line {line.strip()}')
    return scenarios


def coef_events(cycle, carrier, coefs):
    events = []
    for bank in range(3):
        for index, value in enumerate(coefs['hb'][bank]):
            events.append((cycle, f'coef {carrier} {BANK_HALFBAND1 + bank} {index} {value}'))
            cycle += 1
    for index, value in enumerate(coefs['comp']):
        events.append((cycle, f'coef {carrier} {BANK_COMPENSATOR} {index} {value}'))
        cycle += 1
    for index, value in enumerate(coefs['mf']):
        events.append((cycle, f'coef {carrier} {BANK_MATCHED} {index} {value}'))
        cycle += 1
    # writes past the end of a bank or to no bank must change nothing
    for bank, index in ((BANK_HALFBAND1, 8), (BANK_HALFBAND1 + 2, 14), (BANK_COMPENSATOR, 7),
                        (BANK_MATCHED, 33), (BANK_MATCHED, 63), (5, 0), (7, 3)):
        events.append((cycle, f'coef {carrier} {bank} {index} {(1 << 17) - 1}'))
        cycle += 1
    return events, cycle


def write_list(path, pairs):
    with open(path, 'w') as handle:
        for first, second in pairs:
            handle.write(f'{first} {second}\n')


def build_scenario(scenario, out_dir):
    for width in model.SATURATIONS:
        model.SATURATIONS[width] = 0
    folder = os.path.join(out_dir, scenario['name'])
    os.makedirs(folder, exist_ok=True)
    rng = np.random.default_rng(scenario['seed'])
    events = []
    cycle = 10

    # Segments: list 0 from the first start, list n after the nth restart
    segments = []
    for carrier, spec in sorted(scenario['carriers'].items()):
        segments.append((carrier, 0, spec, int(spec.get('start', 2000))))
    restarts_seen = {}
    for restart in scenario['restarts']:
        carrier = restart['carrier']
        restarts_seen[carrier] = restarts_seen.get(carrier, 0) + 1
        spec = dict(scenario['carriers'][carrier])
        spec.update({k: v for k, v in restart.items() if k != 'carrier'})
        segments.append((carrier, restarts_seen[carrier], spec, int(restart['at'])))

    if 'reset' in scenario:
        events.append((scenario['reset'][0], f'reset 0 {scenario["reset"][1]}'))
        reload = sum(scenario['reset'])
    for carrier, index, spec, start in segments:
        coefs = design_set(spec)
        halfbands = int(spec.get('halfbands', 0))
        mantissa = int(round(float(spec.get('gain', 1.0)) * (1 << 16)))
        exponent = int(spec.get('exponent', 0))
        assert -(1 << 17) <= mantissa < (1 << 17) and 0 <= exponent < 8
        gain = mantissa << exponent
        gain_field = (exponent << 18) | (mantissa & 0x3FFFF)
        count = scenario['cycles'] // int(spec['ratio']) + 8
        count = min(count, int(spec.get('samples', count)))
        amplitude = float(spec.get('amplitude', 0.6))
        samples = list(zip(make_samples(rng, count, amplitude), make_samples(rng, count, amplitude)))
        write_list(os.path.join(folder, f'inputs_{carrier}_{index}.txt'), samples)
        if carrier not in scenario['overflow']:
            outputs = model.run_carrier(samples, halfbands, coefs, gain)
            write_list(os.path.join(folder, f'expect_{carrier}_{index}.txt'), outputs)
        else:
            write_list(os.path.join(folder, f'expect_{carrier}_{index}.txt'), [])
        if index == 0:
            coef_list, cycle = coef_events(cycle, carrier, coefs)
        elif 'reset' in scenario and start > scenario['reset'][0]:
            # after a reset every bank is written again, from the first clock
            coef_list, reload = coef_events(reload, carrier, coefs)
            assert reload < start
        elif 'stop' not in spec:
            # restart of a running carrier keeps its coefficients
            assert spec == scenario['carriers'][carrier] | {'at': spec['at']}
            coef_list = []
        else:
            stop = int(spec['stop'])
            events.append((stop, f'stop {carrier}'))
            coef_list, _ = coef_events(stop + 1, carrier, coefs)
            assert stop + 1 + len(coef_list) < start
        events += coef_list
        phase = int(spec.get('phase', carrier % int(spec['ratio'])))
        events.append((start - 1,
                       f'config {carrier} {spec["ratio"]} {phase} {halfbands} {gain_field}'))
        events.append((start, f'start {carrier} {index}'))

    for norm in scenario['norms']:
        carrier = norm['carrier']
        spec = dict(norm)
        spec.setdefault('ratio', 4)
        coefs = design_set(spec)
        halfbands = int(spec.get('halfbands', 0))
        coef_list, cycle = coef_events(cycle, carrier, coefs)
        events += coef_list
        at = int(norm['at'])
        assert at > cycle
        events.append((at - 1, f'config {carrier} {spec["ratio"]} 0 {halfbands} 65536'))
        events.append((at, f'norm {carrier} {int(model.norm_error(halfbands, coefs))}'))

    assert cycle < 2000, 'coefficient loading overlaps the first start'
    clipped = model.SATURATIONS
    print(f'{scenario["name"]}: {clipped[model.SAMPLE_WIDTH]} stage outputs and '
          f'{clipped[model.MF_WIDTH]} gain outputs saturate in the model')
    if scenario['saturate'] and 0 in clipped.values():
        raise SystemExit(f'{scenario["name"]}: a saturation point is not exercised')
    with open(os.path.join(folder, 'events.txt'), 'w') as handle:
        handle.write(f'cycles {scenario["cycles"]}\n')
        handle.write(f'stall {scenario["stall"]}\n')
        handle.write(f'seed {scenario["seed"]}\n')
        handle.write(f'bypass {scenario["bypass"]}\n')
        if 'hold' in scenario:
            handle.write(f'hold {scenario["hold"][0]} {scenario["hold"][1]}\n')
        for carrier in scenario['overflow']:
            handle.write(f'overflow {carrier}\n')
        for when, text in sorted(events, key=lambda item: item[0]):
            handle.write(f'{when} {text}\n')
        handle.write('end\n')
    return folder


# -----------------------------------------------------------------------------
# Model cross-check against SciPy
# -----------------------------------------------------------------------------
def full_response(slots, kind):
    """Whole impulse response of a bank, in real units."""
    if kind == 'hb':
        taps = np.zeros(27)
        taps[13] = 0.5
        for slot, value in enumerate(slots):
            taps[13 - (13 - 2 * slot)] = taps[13 + (13 - 2 * slot)] = value / COEF_SCALE
    elif kind == 'comp':
        taps = np.zeros(13)
        for slot, value in enumerate(slots):
            taps[6 - (6 - slot)] = taps[6 + (6 - slot)] = value / COEF_SCALE
    else:
        taps = np.zeros(65)
        for slot, value in enumerate(slots):
            taps[32 - (32 - slot)] = taps[32 + (32 - slot)] = value / COEF_SCALE
    return taps


def check_model(rng):
    """The fixed-point model must follow lfilter and decimation to a few LSB."""
    for halfbands in range(4):
        spec = {'ratio': 4, 'halfbands': halfbands, 'hbtaps': 23, 'taps': 49, 'rolloff': 0.25}
        coefs = design_set(spec)
        gain = 1 << 16
        count = 4096
        samples = [(v, 0) for v in make_samples(rng, count, 0.3, bursts=False)]
        fixed = np.array([i for i, _ in model.run_carrier(samples, halfbands, coefs, gain)], float)
        signal_in = np.array([i for i, _ in samples], float)
        for stage in range(halfbands):
            filtered = signal.lfilter(full_response(coefs['hb'][stage], 'hb'), 1.0, signal_in)
            signal_in = filtered[1::2]
        signal_in = signal.lfilter(full_response(coefs['comp'], 'comp'), 1.0, signal_in)
        signal_in = signal.lfilter(full_response(coefs['mf'], 'mf'), 1.0, signal_in) / 4
        error = np.max(np.abs(fixed - signal_in[:len(fixed)]))
        if len(fixed) != count >> halfbands or error > 2.0:
            raise SystemExit(f'model check failed for h = {halfbands}: error {error}')


def main():
    case_file, out_dir = sys.argv[1], sys.argv[2]
    check_model(np.random.default_rng(0))
    names = []
    for scenario in parse_case(case_file):
        build_scenario(scenario, out_dir)
        names.append(scenario['name'])
    with open(os.path.join(out_dir, 'scenarios.txt'), 'w') as handle:
        handle.write('\n'.join(names) + '\n')


if __name__ == '__main__':
    main()
