# ============================================================================
# svk_framing.py : packet framing, outer and inner code, mapping
# ============================================================================

import numpy as np
import reedsolo

PACKET_BYTES = 188
CODEWORD_BYTES = 204
PARITY_BYTES = CODEWORD_BYTES - PACKET_BYTES
GROUP_PACKETS = 8
SYNC_BYTE = 0x47
SYNC_BYTE_INVERTED = 0xB8

INTERLEAVER_BRANCHES = 12
INTERLEAVER_CELL = 17

SCRAMBLER_LOAD = [1, 0, 0, 1, 0, 1, 0, 1, 0, 0, 0, 0, 0, 0, 0]

GENERATOR_X = 0o171
GENERATOR_Y = 0o133
CONSTRAINT_LENGTH = 7

# Serial order per puncturing period: (branch, step), branch 0 = X, 1 = Y
PUNCTURE_ORDERS = {
    "1/2": [(0, 0), (1, 0)],
    "2/3": [(0, 0), (1, 0), (1, 1)],
    "3/4": [(0, 0), (1, 0), (1, 1), (0, 2)],
    "5/6": [(0, 0), (1, 0), (1, 1), (0, 2), (1, 3), (0, 4)],
    "7/8": [(0, 0), (1, 0), (1, 1), (1, 2), (1, 3), (0, 4), (1, 5), (0, 6)],
}
PUNCTURE_STEPS = {"1/2": 1, "2/3": 2, "3/4": 3, "5/6": 5, "7/8": 7}
CODE_RATE_INDEX = {"1/2": 0, "2/3": 1, "3/4": 2, "5/6": 3, "7/8": 4}
CODE_RATE_VALUE = {"1/2": 1 / 2, "2/3": 2 / 3, "3/4": 3 / 4, "5/6": 5 / 6, "7/8": 7 / 8}

BITS_PER_SYMBOL = {"BPSK": 1, "QPSK": 2, "OQPSK": 2, "8PSK": 3}
MODULATION_INDEX = {"BPSK": 0, "QPSK": 1, "OQPSK": 2, "8PSK": 3}

# 8PSK point k at angle (2k + 1) pi/8 carries the Gray label k XOR (k >> 1)
PSK8_POINTS = np.exp(1j * (2 * np.arange(8) + 1) * np.pi / 8)
PSK8_LABELS = np.arange(8) ^ (np.arange(8) >> 1)
PSK8_POINT_OF_LABEL = np.argsort(PSK8_LABELS)


def rs_codec():
    return reedsolo.RSCodec(PARITY_BYTES, nsize=255, fcr=0, prim=0x11D, generator=2)


# ----------------------------------------------------------------------------
# Packets
# ----------------------------------------------------------------------------
def make_packets(count, rng, identical=False):
    """Packets as delivered by the receiver, 0x47 first."""
    packets = np.zeros((count, PACKET_BYTES), dtype=np.uint8)
    packets[:, 0] = SYNC_BYTE
    if identical:
        packets[:, 1:] = rng.integers(0, 256, PACKET_BYTES - 1, dtype=np.uint8)
    else:
        packets[:, 1:] = rng.integers(0, 256, (count, PACKET_BYTES - 1), dtype=np.uint8)
    return packets


def mark_groups(packets):
    marked = packets.copy()
    marked[0::GROUP_PACKETS, 0] = SYNC_BYTE_INVERTED
    return marked


# ----------------------------------------------------------------------------
# Reed-Solomon
# ----------------------------------------------------------------------------
def rs_encode(marked):
    codec = rs_codec()
    words = np.zeros((marked.shape[0], CODEWORD_BYTES), dtype=np.uint8)
    for index, packet in enumerate(marked):
        words[index] = np.frombuffer(bytes(codec.encode(bytes(packet))), dtype=np.uint8)
    return words


def rs_decode(words):
    """Returns (packets, ok flags)."""
    codec = rs_codec()
    packets = np.zeros((words.shape[0], PACKET_BYTES), dtype=np.uint8)
    ok = np.zeros(words.shape[0], dtype=bool)
    for index, word in enumerate(words):
        try:
            message = codec.decode(bytes(word))[0]
            packets[index] = np.frombuffer(bytes(message), dtype=np.uint8)
            ok[index] = True
        except reedsolo.ReedSolomonError:
            packets[index] = word[:PACKET_BYTES]
    return packets, ok


# ----------------------------------------------------------------------------
# Convolutional interleaver
# ----------------------------------------------------------------------------
def _branch_delay(stream, delays):
    """out[k] = in[k - delay(k mod 12)], zero before the start."""
    out = np.zeros_like(stream)
    index = np.arange(stream.size)
    source = index - delays[index % INTERLEAVER_BRANCHES]
    valid = source >= 0
    out[valid] = stream[source[valid]]
    return out


def interleave(stream):
    branch = np.arange(INTERLEAVER_BRANCHES)
    return _branch_delay(stream, branch * INTERLEAVER_CELL * INTERLEAVER_BRANCHES)


def deinterleave(stream):
    branch = np.arange(INTERLEAVER_BRANCHES)
    delays = (INTERLEAVER_BRANCHES - 1 - branch) * INTERLEAVER_CELL * INTERLEAVER_BRANCHES
    return _branch_delay(stream, delays)


INTERLEAVER_TOTAL_DELAY = (INTERLEAVER_BRANCHES - 1) * INTERLEAVER_CELL * INTERLEAVER_BRANCHES


# ----------------------------------------------------------------------------
# Scrambler
# ----------------------------------------------------------------------------
def scramble(stream):
    """Scrambles an interleaved byte stream that starts on a 0xB8 byte.

    The operation is its own inverse given the same sync positions, so the
    descrambler calls it on the received stream.
    """
    assert stream.size % CODEWORD_BYTES == 0
    out = stream.copy()
    register = list(SCRAMBLER_LOAD)
    for position in range(stream.size):
        group_offset = position % (CODEWORD_BYTES * GROUP_PACKETS)
        if group_offset == 0:
            register = list(SCRAMBLER_LOAD)
            continue
        mask = 0
        for _ in range(8):
            bit = register[13] ^ register[14]
            register = [bit] + register[:14]
            mask = (mask << 1) | bit
        if position % CODEWORD_BYTES != 0:
            out[position] ^= mask
    return out


# ----------------------------------------------------------------------------
# Convolutional code
# ----------------------------------------------------------------------------
def bytes_to_bits(data):
    return np.unpackbits(np.asarray(data, dtype=np.uint8))


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8))


def _taps(generator):
    # bit 6 of the generator taps the current input, bit 0 the oldest
    return [(generator >> (CONSTRAINT_LENGTH - 1 - delay)) & 1 for delay in range(CONSTRAINT_LENGTH)]


TAPS_X = np.array(_taps(GENERATOR_X), dtype=np.uint8)
TAPS_Y = np.array(_taps(GENERATOR_Y), dtype=np.uint8)


def conv_encode(bits):
    """Returns X and Y streams, one pair per input bit, zero start state."""
    bits = np.asarray(bits, dtype=np.uint8)
    padded = np.concatenate([np.zeros(CONSTRAINT_LENGTH - 1, dtype=np.uint8), bits])
    x = np.zeros(bits.size, dtype=np.uint8)
    y = np.zeros(bits.size, dtype=np.uint8)
    for delay in range(CONSTRAINT_LENGTH):
        window = padded[CONSTRAINT_LENGTH - 1 - delay:CONSTRAINT_LENGTH - 1 - delay + bits.size]
        x ^= TAPS_X[delay] & window
        y ^= TAPS_Y[delay] & window
    return x, y


def puncture(x, y, rate):
    steps = PUNCTURE_STEPS[rate]
    periods = x.size // steps
    pairs = np.stack([x[:periods * steps], y[:periods * steps]]).reshape(2, periods, steps)
    order = PUNCTURE_ORDERS[rate]
    serial = np.stack([pairs[branch, :, step] for branch, step in order], axis=1)
    return serial.reshape(-1)


def depuncture(serial, rate):
    """Soft serial values to (x, y, known) arrays; punctured bits get 0 and known False."""
    steps = PUNCTURE_STEPS[rate]
    order = PUNCTURE_ORDERS[rate]
    periods = serial.size // len(order)
    values = np.zeros((2, periods, steps))
    known = np.zeros((2, periods, steps), dtype=bool)
    body = np.asarray(serial[:periods * len(order)], dtype=float).reshape(periods, len(order))
    for column, (branch, step) in enumerate(order):
        values[branch, :, step] = body[:, column]
        known[branch, :, step] = True
    return values[0].reshape(-1), values[1].reshape(-1), known[0].reshape(-1), known[1].reshape(-1)


# ----------------------------------------------------------------------------
# Mapping
# ----------------------------------------------------------------------------
def map_symbols(code_bits, modulation):
    """Code bits to complex symbols, bit 0 to +1. OQPSK delay is applied by
    shaping. 8PSK takes c0 c1 c2 of the serial stream as the label 4 c0 + 2 c1 + c2."""
    if modulation == "8PSK":
        bits = np.asarray(code_bits, dtype=np.int64)
        triples = bits[:bits.size // 3 * 3].reshape(-1, 3)
        labels = 4 * triples[:, 0] + 2 * triples[:, 1] + triples[:, 2]
        return PSK8_POINTS[PSK8_POINT_OF_LABEL[labels]]
    levels = 1.0 - 2.0 * np.asarray(code_bits, dtype=float)
    if modulation == "BPSK":
        return levels + 0j
    pairs = levels[:levels.size // 2 * 2].reshape(-1, 2)
    return pairs[:, 0] + 1j * pairs[:, 1]


# ----------------------------------------------------------------------------
# Whole transmitter
# ----------------------------------------------------------------------------
class Transmission:
    """One carrier's coded stream from a packet list."""

    def __init__(self, packets, rate, modulation, errors=(), rng=None):
        if packets.shape[0] % GROUP_PACKETS:
            raise ValueError("packet count must be a multiple of eight")
        self.packets = packets
        self.rate = rate
        self.modulation = modulation
        self.marked = mark_groups(packets)
        self.codewords = rs_encode(self.marked)
        self.corrected = {}
        self.uncorrectable = []
        if errors:
            self.corrupt(errors, rng or np.random.default_rng(0))
        self.interleaved = interleave(self.codewords.reshape(-1))
        self.scrambled = scramble(self.interleaved)
        self.info_bits = bytes_to_bits(self.scrambled)
        x, y = conv_encode(self.info_bits)
        self.code_bits = puncture(x, y, rate)
        self.symbols = map_symbols(self.code_bits, modulation)

    def corrupt(self, errors, rng):
        """Byte errors in codewords before interleaving, never in the sync
        byte. reedsolo decides which codewords stay correctable."""
        for index, count in errors:
            positions = rng.choice(np.arange(1, CODEWORD_BYTES), count, replace=False)
            self.codewords[index, positions] ^= rng.integers(1, 256, count, dtype=np.uint8)
            packets, ok = rs_decode(self.codewords[index:index + 1])
            if ok[0] and np.array_equal(packets[0], self.marked[index]):
                self.corrected[index] = count
            elif not ok[0]:
                self.uncorrectable.append(index)
            else:
                raise ValueError(f"codeword {index}: {count} byte errors decode to another word")

    def info_bits_per_symbol(self):
        return BITS_PER_SYMBOL[self.modulation] * CODE_RATE_VALUE[self.rate]
