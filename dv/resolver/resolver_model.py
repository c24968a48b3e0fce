# ============================================================================
# resolver_model.py : Resolver test transmitter, channel and maps
# ============================================================================

import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "viterbi"))
import viterbi_model as vm  # noqa: E402

RATES = ["1/2", "2/3", "3/4", "5/6", "7/8"]
LENGTH = {r: len(vm.ORDERS[r]) for r in RATES}
QPSK_PHASES = {"1/2": 1, "2/3": 3, "3/4": 2, "5/6": 3, "7/8": 4}
MOD_CODES = {"BPSK": 0, "QPSK": 1, "OQPSK": 2}


def invert(v):
    """Negation of a soft level: v stands for v + 1/2."""
    return -v - 1


# maps of (I, Q) to the two code bits of a symbol
MAPS = [
    lambda i, q: (i, q),
    lambda i, q: (q, invert(i)),
    lambda i, q: (q, i),
    lambda i, q: (i, invert(q)),
]

# received constellation transforms
def rotate(i, q):
    return invert(q), i


def swap(i, q):
    return q, i


def transform(name):
    steps = {"I": [], "R": [rotate], "R2": [rotate] * 2, "R3": [rotate] * 3,
             "S": [swap], "RS": [swap, rotate], "R2S": [swap] + [rotate] * 2, "R3S": [swap] + [rotate] * 3}[name]

    def apply(i, q):
        for f in steps:
            i, q = f(i, q)
        return i, q
    return apply


def expected_map(name, bpsk):
    """The map that undoes the transform up to a sign. BPSK has map 0 alone
    and only the transforms that a BPSK Costas loop leaves, 0 and 180 degrees."""
    g = transform(name)
    probe = (3, -6)
    if bpsk:
        assert MAPS[0](*g(probe[0], 0))[0] in (probe[0], invert(probe[0])), name
        return 0
    found = []
    for m, f in enumerate(MAPS):
        out = f(*g(*probe))
        if out == probe or out == (invert(probe[0]), invert(probe[1])):
            found.append(m)
    assert len(found) == 1, (name, found)
    return found[0]


def code_stream(rng, rate, n_bits, sigma, step, soft_width):
    """Serial soft code bits of a fresh transmission, positions from bit 0."""
    steps_per_period = max(k for _, k in vm.ORDERS[rate]) + 1
    periods = n_bits // LENGTH[rate] + 2
    bits = rng.integers(0, 2, periods * steps_per_period)
    code, positions = vm.puncture(vm.encode(bits), rate)
    received = 1.0 - 2.0 * code + sigma * rng.standard_normal(len(code))
    return vm.quantize(received, step, soft_width), positions, code


def read_checks(package_path):
    """Check masks as typed in the resolver package."""
    text = open(package_path).read()
    masks = {}
    for rate, name in zip(RATES, ["1_2", "2_3", "3_4", "5_6", "7_8"]):
        m = re.search(r"CHECK_%s\s*=\s*50'h([0-9a-fA-F_]+)" % name, text)
        masks[rate] = int(m.group(1).replace("_", ""), 16)
    return masks
