# ============================================================================
# svk_burst_tx.py : burst transmitter of many terminals on one carrier
# ============================================================================

import dataclasses
import math

import numpy as np

import svk_channel as ch
import svk_framing as fr

UNIQUE_WORD = 64
TAIL = 32
PREAMBLE = UNIQUE_WORD + TAIL
PACKET_BITS = fr.CODEWORD_BYTES * 8
TERMINATION_STEPS = 6
MAX_PACKETS = 16
BURST_MODULATIONS = ("BPSK", "QPSK", "8PSK")

DIFFERENTIAL_SEED = (0, 1, 1, 1, 1, 1)

PERIOD_STEPS = fr.PUNCTURE_STEPS
PERIOD_BITS = {rate: len(order) for rate, order in fr.PUNCTURE_ORDERS.items()}

# p0 is the point of the all-zero label, at unit radius
PREAMBLE_POINT = {
    "BPSK": 1.0 + 0j,
    "QPSK": (1.0 + 1.0j) / math.sqrt(2),
    "8PSK": complex(fr.PSK8_POINTS[0]),
}
PREAMBLE_ANGLE = {"BPSK": 0.0, "QPSK": 1 / 8, "8PSK": 1 / 16}

# matched-filter input rate and pulse span of the burst channel
SAMPLES_PER_SYMBOL = 4
MATCHED_SPAN = 12


# ----------------------------------------------------------------------------
# Preamble
# ----------------------------------------------------------------------------
def differential_bits():
    """b(0) to b(94)."""
    bits = list(DIFFERENTIAL_SEED)
    while len(bits) < PREAMBLE - 1:
        bits.append(bits[-1] ^ bits[-6])
    return np.array(bits, dtype=np.int64)


def preamble_signs():
    """s(0) to s(95), unique word then tail."""
    signs = [1]
    for bit in differential_bits():
        signs.append(signs[-1] * (1 - 2 * int(bit)))
    return np.array(signs, dtype=np.int64)


SIGNS = preamble_signs()


# ----------------------------------------------------------------------------
# Payload
# ----------------------------------------------------------------------------
def payload_length(packets, rate, modulation):
    """NS of the payload length formula."""
    periods = -(-(PACKET_BITS * packets + TERMINATION_STEPS) // PERIOD_STEPS[rate])
    return -(-(PERIOD_BITS[rate] * periods) // fr.BITS_PER_SYMBOL[modulation])


def burst_codewords(packets):
    """Codewords of one burst, 0xB8 on packets 0 and 8, scrambled without interleaving."""
    words = fr.rs_encode(fr.mark_groups(packets))
    return fr.scramble(words.reshape(-1))


def burst_code_bits(stream, rate):
    """Terminated, completed and punctured code bits of a scrambled codeword stream."""
    info = fr.bytes_to_bits(stream)
    steps = PERIOD_STEPS[rate]
    completion = -(info.size + TERMINATION_STEPS) % steps
    tail = np.zeros(TERMINATION_STEPS + completion, dtype=np.uint8)
    x, y = fr.conv_encode(np.concatenate([info, tail]))
    return fr.puncture(x, y, rate)


def burst_symbols(code_bits, modulation):
    """Payload symbols at unit radius, the last one completed with fill bits."""
    per_symbol = fr.BITS_PER_SYMBOL[modulation]
    fill = -code_bits.size % per_symbol
    bits = np.concatenate([code_bits, np.zeros(fill, dtype=np.uint8)])
    symbols = fr.map_symbols(bits, modulation)
    if modulation == "QPSK":
        symbols = symbols / math.sqrt(2)
    return symbols, fill


def preamble_symbols(modulation):
    return SIGNS * PREAMBLE_POINT[modulation]


@dataclasses.dataclass
class BurstFrame:
    """Symbols of one burst and what they carry."""

    packets: np.ndarray
    rate: str
    modulation: str
    code_bits: np.ndarray
    fill: int
    symbols: np.ndarray

    @property
    def payload(self):
        return self.symbols.size - PREAMBLE


def build_frame(packets, rate, modulation):
    if modulation not in BURST_MODULATIONS:
        raise ValueError(f"{modulation} is not allowed in burst mode")
    if not 1 <= packets.shape[0] <= MAX_PACKETS:
        raise ValueError("a burst carries 1 to 16 packets")
    code_bits = burst_code_bits(burst_codewords(packets), rate)
    payload, fill = burst_symbols(code_bits, modulation)
    symbols = np.concatenate([preamble_symbols(modulation), payload])
    return BurstFrame(packets, rate, modulation, code_bits, fill, symbols)


# ----------------------------------------------------------------------------
# Terminals and bursts
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Terminal:
    """Impairments of one terminal: frequency in cycles per nominal symbol,
    level as amplitude against the reference Es/N0, timing as the fraction of a
    symbol by which its unique words follow the receiver's on-time grid, symbol
    rate offset as a fraction of Rs."""

    frequency: float = 0.0
    level: float = 1.0
    timing: float = 0.0
    rate_offset: float = 0.0


@dataclasses.dataclass
class BurstRecord:
    """True values of one sent burst. Times are matched-filter input samples."""

    terminal: int
    frame: BurstFrame
    start: float
    period: float
    frequency: float
    level: float
    phase: float
    rate_offset: float
    sps: int

    def centre(self, k):
        """Centre of burst symbol k."""
        return self.start + k * self.period

    @property
    def end(self):
        return self.centre(self.frame.symbols.size - 1)

    @property
    def frequency_per_symbol(self):
        """Phase advance per symbol of the burst, cycles."""
        return self.frequency / (1.0 + self.rate_offset)

    def phase_at(self, k):
        """Carrier phase in cycles at the centre of burst symbol k."""
        return self.phase + self.frequency * (self.centre(k) - self.start) / self.sps


def shape_burst(record, rolloff, sps):
    """Shaped and rotated samples of one burst, and the index of its first sample."""
    span = ch.PULSE_SPAN
    first = int(math.floor(record.start)) - span * sps
    count = int(math.ceil(record.end)) + span * sps + 1 - first
    scale = 1.0 + record.rate_offset
    # shape() counts symbol periods from its first sample
    offset = (record.start - first) * scale / sps
    levels = record.frame.symbols.astype(complex)
    wave = ch.shape(levels, count, ch.FS * scale / sps, rolloff, offset)
    n = first + np.arange(count)
    rotation = np.exp(2j * np.pi * (record.phase + record.frequency * (n - record.start) / sps))
    return record.level * wave * rotation, first


class BurstCarrier:
    """Bursts of several terminals on one carrier, with idle noise between them."""

    def __init__(self, modulation, rate, packets, rolloff=0.35, sps=SAMPLES_PER_SYMBOL):
        if sps % 2:
            raise ValueError("interpolants fall on samples only at an even rate")
        self.modulation = modulation
        self.rate = rate
        self.packets = packets
        self.rolloff = rolloff
        self.sps = sps
        self.payload = payload_length(packets, rate, modulation)

    def schedule(self, terminals, order, guards, rng, phases=None, lead=8):
        """Records of bursts sent by terminals in the given order, each after its
        guard in symbols (zero puts the unique word in the symbol after the last
        payload symbol). The packets are drawn from rng."""
        records = []
        clock = float(lead)
        for index, (terminal, guard) in enumerate(zip(order, guards)):
            impairment = terminals[terminal]
            packets = fr.make_packets(self.packets, rng)
            frame = build_frame(packets, self.rate, self.modulation)
            symbol = math.floor(clock + guard)
            start = (symbol + impairment.timing) * self.sps
            # Terminals keep their own symbol clocks, so "the symbol after the
            # last payload symbol" is read as at least one nominal symbol later.
            if records and start < records[-1].end + self.sps:
                start += self.sps
            phase = rng.uniform() if phases is None else phases[index]
            record = BurstRecord(terminal, frame, start, self.sps / (1.0 + impairment.rate_offset),
                                 impairment.frequency, impairment.level, phase, impairment.rate_offset,
                                 self.sps)
            records.append(record)
            clock = record.end / self.sps + 1.0
        return records

    def samples(self, records, esn0_db, rng, trailer=200):
        """Matched-filter input: the bursts plus complex noise of the density that
        gives a burst of level 1 the stated Es/N0. esn0_db None sends no noise."""
        total = int(math.ceil(records[-1].end)) + trailer * self.sps if records else trailer * self.sps
        stream = np.zeros(total, dtype=complex)
        for record in records:
            wave, first = shape_burst(record, self.rolloff, self.sps)
            low = max(first, 0)
            high = min(first + wave.size, total)
            stream[low:high] += wave[low - first:high - first]
        if esn0_db is not None:
            stream += noise(total, esn0_db, self.sps, rng)
        return stream


def noise(count, esn0_db, sps, rng):
    """Complex noise whose density gives unit-radius symbols the stated Es/N0."""
    sigma = math.sqrt(sps / 10 ** (esn0_db / 10) / 2)
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def matched_taps(rolloff, sps, span=MATCHED_SPAN):
    """Root-raised-cosine matched filter of unit energy, odd length."""
    taps = ch.rrc_pulse(np.arange(-span * sps, span * sps + 1) / sps, rolloff)
    return taps / math.sqrt(np.sum(taps ** 2))
