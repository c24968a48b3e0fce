# ============================================================================
# svk_scenario.py : scenario file reader
# ============================================================================

CARRIER_DEFAULTS = {
    "modulation": "QPSK",
    "rate": "1/2",
    "program_rate": "",
    "symbol_rate": 8e6,
    "cic_ratio": 4,
    "halfbands": 0,
    "rolloff": 0.35,
    "esn0_db": 30.0,
    "amplitude": 0.0,
    "nco_hz": 0.0,
    "offset_hz": 0.0,
    "rate_offset_ppm": 0.0,
    "phase_deg": 0.0,
    "timing_offset": 0.0,
    "phase_noise_hz": 0.0,
    "identical": 0,
    "jumps": "",
    "off_at": 0,
    "corrupt": "",
    "skip_symbols": "",
    "acq_frames": 4,
    "acq_settle": 1024,
    "mer_window_log2": 12,
    "resolver_timeout": 4096,
    "map_timeout": 4,
    "framer_hits": 3,
    "framer_misses": 3,
    "iq_swap": 0,
    "fades": "",
    "fade_db": 20.0,
    "timing_bandwidth": 0.005,
    "carrier_bandwidth": 0.01,
    "onset_sample": 0,
    "silences": "",
    "uncoded": "",
    "slip_steps": 0,
    "slip_kinds": "",
    "symmetry": -1,
    "lock_jumps": "",
    "false_lock": 0,
    "false_sync": "",
    "lock_threshold": 0,
    "carrier_timeout": -1,
    "slip_first": 0,
    "slip_spacing": 0,
    "seed": 1,
    "burst": 0,
    "burst_packets": 1,
    "burst_count": 0,
    "burst_lead": 100,
    "burst_data_symbols": 0,
    "burst_first_sample": 0,
    "burst_grid_first": -1.0,
    "burst_shift": 0.0,
    "burst_guard": "40",
    "burst_esn0_db": "",
    "burst_timing": "",
    "burst_offset_hz": "",
    "burst_wrong_tail": "",
    "burst_confirm": 8,
    "burst_threshold": 0x1400,
    "burst_gear": 0x200,
    "burst_bandwidth": 0.0,
    "burst_timing_bandwidth": 0.01,
    "output_boost": 1.0,
}

GLOBAL_DEFAULTS = {
    "seed": 1,
    "samples": 1_000_000,
    "num_carriers": 16,
    "input_width": 14,
    "soft_width": 4,
    "rms_fraction": 0.2,
    "adc_gap_percent": 0,
    "runs": "",
    "compare_carriers": "",
}


def _convert(value, default):
    if isinstance(default, str):
        return value
    if isinstance(default, int) and not isinstance(default, bool):
        return int(float(value))
    return float(value)


def pairs(text, kind=int):
    """Parses "a:b,c:d" into [(a, b), (c, d)]."""
    result = []
    for item in text.split(","):
        if item.strip():
            left, right = item.split(":")
            result.append((int(float(left)), kind(right)))
    return result


class Scenario:
    def __init__(self, path):
        self.path = path
        self.globals = dict(GLOBAL_DEFAULTS)
        self.carriers = {}
        self.sequence = []
        section = "global"
        with open(path) as text:
            for raw in text:
                line = raw.split("#", 1)[0].strip()
                if not line:
                    continue
                if line.startswith("["):
                    words = line.strip("[]").split()
                    if words[0] == "carrier":
                        section = int(words[1])
                        self.carriers[section] = dict(CARRIER_DEFAULTS)
                    elif words[0] == "sequence":
                        section = "sequence"
                    else:
                        raise ValueError(f"{path}: unknown section {line}")
                    continue
                if section == "sequence":
                    self.sequence.append(line.split())
                    continue
                key, value = (part.strip() for part in line.split("=", 1))
                table = self.globals if section == "global" else self.carriers[section]
                defaults = GLOBAL_DEFAULTS if section == "global" else CARRIER_DEFAULTS
                if key not in defaults:
                    raise ValueError(f"{path}: unknown key {key}")
                table[key] = _convert(value, defaults[key])

    def __getitem__(self, key):
        return self.globals[key]
