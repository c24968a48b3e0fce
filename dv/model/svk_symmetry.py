# ============================================================================
# svk_symmetry.py : 8PSK symmetries, soft triples and tie groups
# ============================================================================

import functools
import math

import numpy as np

import svk_framing as fr
import svk_receiver as rx

SYMMETRIES = 16


def symmetry_parts(symmetry):
    """(turn, conjugate) of a symmetry: the received symbol is the sent one,
    conjugated where asked, then turned by turn x 45 degrees."""
    return symmetry % 8, symmetry // 8


def apply_symmetry(points, symmetry):
    turn, conjugate = symmetry_parts(symmetry)
    points = np.conj(points) if conjugate else points
    return points * np.exp(1j * turn * np.pi / 4)


# ----------------------------------------------------------------------------
# Soft triples
# ----------------------------------------------------------------------------
def quarter_back(triple):
    """Triple of the symbol turned by -90 degrees, from the triple of the symbol.
    A +90 degree turn maps (s0, s1, s2) to (s1, -s0, -s2)."""
    s0, s1, s2 = triple
    return -s1, s0, -s2


def undo(soft, symmetry):
    """Triple of the sent symbol from the six soft values (T0, T45) of the
    received one, by permutation and negation only."""
    turn, conjugate = symmetry_parts(symmetry)
    triple = tuple(soft[3:6]) if turn % 2 else tuple(soft[0:3])
    for _ in range(turn // 2):
        triple = quarter_back(triple)
    if conjugate:
        triple = (-triple[0], triple[1], triple[2])
    return triple


def undo_stream(soft, symmetry):
    """Serial soft code bits (positive for 0) of a stream of six-value items."""
    triples = [undo(item, symmetry) for item in soft]
    return np.asarray(triples, dtype=float).reshape(-1)


# ----------------------------------------------------------------------------
# Tie groups
# ----------------------------------------------------------------------------
def hard_labels(symmetry_sent, hypothesis):
    """Hard bits (c0, c1, c2) under a hypothesis for each sent label, noise free."""
    out = []
    for label in range(8):
        point = fr.PSK8_POINTS[fr.PSK8_POINT_OF_LABEL[label]]
        received = apply_symmetry(np.array([point]), symmetry_sent)[0]
        triple = undo(rx.psk8_soft(received.real, received.imag), hypothesis)
        out.append(tuple(int(value < 0) for value in triple))
    return out


def inversion_pattern(symmetry_sent, hypothesis):
    """Per-symbol inversion (c0, c1, c2) that the hypothesis adds to every
    sent label, or None where the difference depends on the label."""
    labels = [((label >> 2) & 1, (label >> 1) & 1, label & 1) for label in range(8)]
    differences = {tuple(a ^ b for a, b in zip(bits, sent))
                   for bits, sent in zip(hard_labels(symmetry_sent, hypothesis), labels)}
    return differences.pop() if len(differences) == 1 else None


def _rank_insert(basis, vector):
    """Gaussian elimination over GF(2) on integers; returns the reduced vector."""
    for pivot in sorted(basis, reverse=True):
        if vector >> pivot & 1:
            vector ^= basis[pivot]
    if vector:
        basis[vector.bit_length() - 1] = vector
    return vector


@functools.lru_cache(maxsize=None)
def periodic_codeword(rate, pattern, phase, repeats=4):
    """Whether the pattern (c0, c1, c2) repeated on every symbol is a codeword
    of the punctured code when code bit n of the stream has position
    (n + phase) mod L of the puncturing order. Found from the encoder alone,
    over cyclic inputs of up to four periods."""
    period = len(fr.PUNCTURE_ORDERS[rate])
    steps = fr.PUNCTURE_STEPS[rate]
    code_period = period * 3 // math.gcd(period, 3)
    for scale in range(1, repeats + 1):
        bits = code_period * scale
        info = bits // period * steps
        # image of each cyclic unit input, in serial order from position 0
        basis = {}
        for position in range(info):
            unit = np.zeros(info, dtype=np.uint8)
            unit[position] = 1
            # enough earlier periods to fill the encoder state cyclically
            cyclic = np.tile(unit, fr.CONSTRAINT_LENGTH + 1)
            x, y = fr.conv_encode(cyclic)
            x, y = x[-info:], y[-info:]
            serial = fr.puncture(x, y, rate)
            _rank_insert(basis, int("".join(str(bit) for bit in serial), 2))
        target = np.array([pattern[(t - phase) % 3] for t in range(bits)], dtype=np.uint8)
        if _rank_insert(dict(basis), int("".join(str(bit) for bit in target), 2)) == 0:
            return True
    return False


def tie_group(rate, phase, sent=0):
    """Symmetries whose hard bits differ from those of the right one, for the
    symmetry that was sent, by a periodic codeword at the phase."""
    group = []
    for hypothesis in range(SYMMETRIES):
        pattern = inversion_pattern(sent, hypothesis)
        if pattern is not None and (not any(pattern) or periodic_codeword(rate, pattern, phase)):
            group.append(hypothesis)
    return group


def tie_table():
    """Tie group of the identity per rate and phase."""
    return {(rate, phase): tie_group(rate, phase)
            for rate in fr.PUNCTURE_ORDERS
            for phase in range(len(fr.PUNCTURE_ORDERS[rate]))}


# ----------------------------------------------------------------------------
# Flips
# ----------------------------------------------------------------------------
def next_member(symmetry, group):
    """Member that a map flip moves to: the other one of a pair, and in a
    group of four s XOR 4 where bits 3 and 2 of s are equal, else s XOR 8."""
    if len(group) == 2:
        return group[1] if symmetry == group[0] else group[0]
    if len(group) == 4:
        return symmetry ^ (4 if (symmetry >> 3 & 1) == (symmetry >> 2 & 1) else 8)
    return symmetry


def members(rate, phase, symmetry):
    return sorted(symmetry ^ value for value in tie_group(rate, phase))


def first_lock_flips(rate, phase, symmetry):
    """Flips from the lowest member of the group, which the first lock takes,
    to the right symmetry."""
    group = members(rate, phase, symmetry)
    held, flips = group[0], 0
    while held != symmetry:
        held = next_member(held, group)
        flips += 1
        if flips > len(group):
            raise ValueError(f"flip order of group {group} never reaches {symmetry}")
    return flips
