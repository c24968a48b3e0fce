#!/usr/bin/env python3
# ============================================================================
# framer_burst.py : burst stimulus, reference and check for the framer
# ============================================================================

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
import svk_burst_tx as btx  # noqa: E402
import svk_framing as fr  # noqa: E402

import framer_model as fm  # noqa: E402

CODEWORD_BITS = 8 * fr.CODEWORD_BYTES
SYNC_POSITION = 7
MARK = 1
START = 2
LAST = 4
# lock moves in the clock after the bit, when the next bit may already be in
LOCK_SLACK = 2


# ----------------------------------------------------------------------------
# Decoded bits of one burst
# ----------------------------------------------------------------------------
def burst_bits(rng, packets, rate):
    """Decoded bits as the Viterbi decoder delivers them: the scrambled
    codewords, six termination bits and the completion steps, and the
    codewords that the Reed-Solomon decoder should receive."""
    payload = fr.make_packets(packets, np.random.default_rng(rng.randrange(1 << 30)))
    words = fr.rs_encode(fr.mark_groups(payload))
    stream = btx.burst_codewords(payload)
    info = [int(b) for b in fr.bytes_to_bits(stream)]
    steps = btx.PERIOD_STEPS[rate]
    completion = -(len(info) + btx.TERMINATION_STEPS) % steps
    tail = [0] * (btx.TERMINATION_STEPS + completion)
    return info + tail, [bytes(w) for w in words]


def flagged(bits, marks=()):
    """Stimulus values and flags of one burst."""
    out = []
    for index, bit in enumerate(bits):
        flags = MARK if index in marks else 0
        if index == 0:
            flags |= START
        if index == len(bits) - 1:
            flags |= LAST
        out.append((bit, flags))
    return out


# ----------------------------------------------------------------------------
# Reference of the burst path, from the burst chapter and the framer chapter
# ----------------------------------------------------------------------------
class BurstFramer:
    """One burst carrier. Codewords are delivered as the unit sends them to
    the Reed-Solomon decoder, descrambled, sync bytes in clear."""

    def __init__(self, packets):
        self.packets = packets
        self.inside = False
        self.done = False
        self.codewords = []
        self.sync_errors = 0
        self.slips = 0
        self.opened = []
        self.closed = []
        self.count = 0

    def bit(self, value, flags, count=None):
        """count numbers the carrier's bits from 1 over the whole run."""
        self.count = self.count + 1 if count is None else count
        if flags & START:
            self.open()
        if not self.inside or self.done:
            if flags & LAST:
                self.close()
            return
        value ^= self.invert
        self.window = ((self.window << 1) | value) & 0xFF
        if flags & MARK:
            self.pending = True
        word, offset = divmod(self.index, CODEWORD_BITS)
        if offset == SYNC_POSITION:
            self.sync(word)
        elif offset % 8 == SYNC_POSITION:
            self.current.append(self.window ^ self.mask())
        self.index += 1
        if offset == CODEWORD_BITS - 1 and word == self.packets - 1:
            self.done = True
        if flags & LAST:
            self.close()

    def open(self):
        if self.inside:
            self.cut()
        self.inside = True
        self.done = False
        self.index = 0
        self.invert = 0
        self.window = 0
        self.pending = False
        self.register = list(fr.SCRAMBLER_LOAD)
        self.current = None
        self.opened.append(self.count)

    def close(self, count=None):
        if self.inside:
            self.closed.append(self.count if count is None else count)
        self.cut()
        self.inside = False

    def cut(self):
        if self.current is not None and len(self.current) != fr.CODEWORD_BYTES:
            self.current = None

    def sync(self, word):
        expected = fr.SYNC_BYTE_INVERTED if word % fr.GROUP_PACKETS == 0 else fr.SYNC_BYTE
        if self.window == expected:
            value = self.window
            self.pending = False
        elif self.window == expected ^ 0xFF:
            value = expected
            self.invert ^= 1
            if not self.pending:
                self.slips += 1
            self.pending = False
        else:
            value = self.window
            self.sync_errors += 1
        # Group start reloads the scrambler, other syncs advance it in clear
        if expected == fr.SYNC_BYTE_INVERTED:
            self.register = list(fr.SCRAMBLER_LOAD)
        else:
            self.mask()
        self.current = [value]
        self.codewords.append(self.current)

    def mask(self):
        mask = 0
        for _ in range(8):
            bit = self.register[13] ^ self.register[14]
            self.register = [bit] + self.register[:14]
            mask = (mask << 1) | bit
        return mask

    def complete(self):
        return [bytes(w) for w in self.codewords if len(w) == fr.CODEWORD_BYTES]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def invert_from(items, start):
    return [(b ^ (1 if n >= start else 0), f) for n, (b, f) in enumerate(items)]


def self_check():
    """Payload length of the transmitter against the examples of the burst
    chapter, and clean bursts through the reference."""
    examples = {("BPSK", 1): [3276, 2457, 2184, 1968, 1872], ("BPSK", 16): [52236, 39177, 34824, 31344, 29856],
                ("QPSK", 3): [4902, 3677, 3268, 2943, 2804], ("8PSK", 3): [3268, 2451, 2179, 1962, 1870],
                ("8PSK", 16): [17412, 13059, 11608, 10448, 9952]}
    for (modulation, packets), lengths in examples.items():
        for rate, length in zip(btx.PERIOD_STEPS, lengths):
            if btx.payload_length(packets, rate, modulation) != length:
                raise SystemExit(f"payload length {modulation} {packets} {rate}")
    rng = random.Random(1)
    for packets in (1, 9):
        bits, words = burst_bits(rng, packets, "3/4")
        model = BurstFramer(packets)
        for value, flags in flagged(bits):
            model.bit(value, flags)
        if model.complete() != words or model.sync_errors or model.slips:
            raise SystemExit(f"reference does not return the codewords of a clean {packets}-packet burst")


def generate(args):
    self_check()
    rng = random.Random(args.seed)
    rates = list(btx.PERIOD_STEPS)
    carriers = {}
    config = {}
    expected = []
    totals = {}

    def burst_carrier(carrier, packets, plans):
        """plans: one (epoch, items, words) per burst, restarts as ("R",)."""
        config[carrier] = packets
        model = {}
        items = []
        count = 0
        reference = None
        for plan in plans:
            if plan[0] == "R":
                items.append(("R", 0, 0, 0))
                reference.close(count)
                continue
            epoch, burst = plan
            reference = model.setdefault(epoch, BurstFramer(packets))
            for value, flags in burst:
                count += 1
                items.append(("B", epoch, value, flags))
                reference.bit(value, flags, count)
        carriers[carrier] = items
        for epoch, reference in model.items():
            for word in reference.complete():
                expected.append(f"{carrier} {epoch} {word.hex()}")
            totals[(carrier, epoch)] = reference

    def clean(packets, rate):
        bits, words = burst_bits(rng, packets, rate)
        return flagged(bits), words

    def junk(count):
        return [(rng.randrange(2), 0) for _ in range(count)]

    # Carrier 0: one-packet bursts at every rate, noise bits between them
    plans = []
    for rate in rates:
        burst, _ = clean(1, rate)
        plans.append((0, junk(rng.randrange(50, 900)) + burst))
    burst_carrier(0, 1, plans)

    # Carrier 1: three-packet bursts back to back, no gap
    plans = []
    for rate in ("5/6", "7/8", "1/2", "2/3"):
        burst, _ = clean(3, rate)
        plans.append((0, burst))
    burst_carrier(1, 3, plans)

    # Carrier 2: sixteen packets, the second group opening at codeword 8
    burst, _ = clean(16, "7/8")
    burst_carrier(2, 16, [(0, burst)])

    # Carrier 3: an inversion inside codeword 4 (slip at the sync of codeword
    # 5) and one inside codeword 8, met by its 0xB8
    burst, _ = clean(16, "1/2")
    burst = invert_from(burst, 4 * CODEWORD_BITS + 777)
    burst = invert_from(burst, 7 * CODEWORD_BITS + 1000)
    burst_carrier(3, 16, [(0, burst)])

    # Carrier 4: corrupted sync bytes of codewords 0 and 2, decoded anyway
    burst, _ = clean(3, "2/3")
    for position in (SYNC_POSITION - 3, 2 * CODEWORD_BITS + SYNC_POSITION):
        value, flags = burst[position]
        burst[position] = (value ^ 1, flags)
    burst_carrier(4, 3, [(0, burst)])

    # Carrier 5: an inversion announced by a mark, then an unannounced one
    burst, _ = clean(3, "3/4")
    burst = invert_from(burst, 300)
    marked = [(v, f | (MARK if n == 310 else 0)) for n, (v, f) in enumerate(burst)]
    marked = invert_from(marked, CODEWORD_BITS + 50)
    burst_carrier(5, 3, [(0, marked)])

    # Carrier 6: the whole burst inverted, so the first sync byte slips, and
    # a clean burst after it, which starts with the polarity flag cleared
    burst, _ = clean(1, "1/2")
    following, _ = clean(1, "3/4")
    burst_carrier(6, 1, [(0, invert_from(burst, 0)), (0, junk(30) + following)])

    # Carrier 7: restart in the middle of a burst, then a whole burst
    first, _ = clean(3, "1/2")
    second, _ = clean(3, "5/6")
    burst_carrier(7, 3, [(0, first[:CODEWORD_BITS + 900]), ("R",), (1, junk(40) + second)])

    # Carrier 8: a mark on the last bit of a sync byte with an inversion
    # inside it, a miss that the next sync settles
    burst, _ = clean(3, "7/8")
    position = CODEWORD_BITS + SYNC_POSITION
    burst = invert_from(burst, position - 2)
    burst[position] = (burst[position][0], burst[position][1] | MARK)
    burst_carrier(8, 3, [(0, burst)])

    # Carrier 9: a burst whose eight bits after the last codeword reach a
    # sync position, and a burst that follows at once
    first, _ = clean(1, "5/6")
    second, _ = clean(1, "7/8")
    burst_carrier(9, 1, [(0, first), (0, second)])

    # Carriers 10 to 13: continuous carriers beside the bursts
    continuous = {}
    for carrier in range(10, 14):
        tx = fm.Transmitter(rng, identical=False)
        bits = [rng.randrange(2) for _ in range(rng.randrange(100, 2000))] + tx.bits(args.codewords)
        carriers[carrier] = [("B", 0, b, 0) for b in bits]
        continuous[carrier] = tx.codewords

    schedule = []
    cursors = {carrier: 0 for carrier in carriers}
    while any(cursors[c] < len(carriers[c]) for c in carriers):
        carrier = rng.choice([c for c in carriers if cursors[c] < len(carriers[c])])
        schedule.append((carrier,) + carriers[carrier][cursors[carrier]])
        cursors[carrier] += 1

    with open(args.stimulus, "w") as handle:
        for carrier in range(14):
            handle.write(f"C {carrier} 3 3 0\n")
        for carrier, packets in sorted(config.items()):
            handle.write(f"U {carrier} 1 {packets} 0\n")
        for carrier, kind, epoch, value, flags in schedule:
            handle.write(f"{kind} {carrier} {epoch} {value} {flags}\n")
    with open(args.expected, "w") as handle:
        handle.write("\n".join(expected) + "\n")
        for (carrier, epoch), reference in sorted(totals.items()):
            opened = " ".join(str(n) for n in reference.opened)
            closed = " ".join(str(n) for n in reference.closed)
            handle.write(f"T {carrier} {epoch} {reference.sync_errors} {reference.slips}"
                         f" | {opened} | {closed}\n")
        for carrier, words in continuous.items():
            for word in words:
                handle.write(f"K {carrier} {word.hex()}\n")


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
def check(args):
    expected = {}
    totals = {}
    continuous = {}
    with open(args.expected) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "T":
                carrier, epoch = int(fields[1]), int(fields[2])
                text = line.split("|")
                totals[(carrier, epoch)] = (int(fields[3]), int(fields[4]),
                                            [int(x) for x in text[1].split()],
                                            [int(x) for x in text[2].split()])
            elif fields[0] == "K":
                continuous.setdefault(int(fields[1]), []).append(bytes.fromhex(fields[2]))
            else:
                expected.setdefault((int(fields[0]), int(fields[1])), []).append(bytes.fromhex(fields[2]))

    delivered = {}
    rises = {}
    falls = {}
    events = {}
    epoch_of = {}
    with open(args.results) as handle:
        for line in handle:
            fields = line.split()
            kind = fields[0]
            if kind == "D":
                key = (int(fields[1]), int(fields[2]))
                words = delivered.setdefault(key, [])
                if int(fields[3]):
                    words.append(bytearray())
                if not words:
                    fm.fail(f"carrier {key[0]} byte before any first flag")
                words[-1].append(int(fields[4], 16))
            elif kind == "R":
                carrier = int(fields[1])
                epoch_of[carrier] = int(fields[2])
            elif kind in ("L", "F"):
                carrier = int(fields[1])
                target = rises if kind == "L" else falls
                target.setdefault((carrier, epoch_of.get(carrier, 0)), []).append(int(fields[2]))
            elif kind == "E":
                events[int(fields[1])] = [int(x) for x in fields[2:]]

    failures = []
    report = []
    for key, words in sorted(expected.items()):
        got = [bytes(w) for w in delivered.get(key, []) if len(w) == fr.CODEWORD_BYTES]
        if got != words:
            same = sum(1 for a, b in zip(got, words) if a == b)
            failures.append(f"carrier {key[0]} epoch {key[1]}: {len(got)} codewords delivered,"
                            f" {len(words)} expected, {same} equal in order")
        report.append(f"c{key[0]}e{key[1]}:{len(got)}")
    for key in delivered:
        if key[0] < 10 and key not in expected:
            failures.append(f"carrier {key[0]} epoch {key[1]} delivered codewords the reference has none of")

    # Event totals of each burst carrier over its epochs
    for carrier in range(10):
        errors = sum(v[0] for k, v in totals.items() if k[0] == carrier)
        slips = sum(v[1] for k, v in totals.items() if k[0] == carrier)
        got = events.get(carrier)
        if got is None:
            failures.append(f"carrier {carrier} has no event totals")
            continue
        losses, got_slips, flips, _, overflows, got_errors = got
        if (losses, flips, overflows) != (0, 0, 0):
            failures.append(f"carrier {carrier} losses {losses} flips {flips} overflows {overflows}")
        if (got_errors, got_slips) != (errors, slips):
            failures.append(f"carrier {carrier} sync errors {got_errors} slips {got_slips},"
                            f" reference {errors} and {slips}")

    # Lock from the first bit of a burst to its last, counted in bits of the
    # carrier accepted at the input over the whole run
    def near(got, wanted):
        return len(got) == len(wanted) and all(0 <= g - w <= LOCK_SLACK for g, w in zip(got, wanted))

    for carrier in range(10):
        opened = sorted(sum((v[2] for k, v in totals.items() if k[0] == carrier), []))
        closed = sorted(sum((v[3] for k, v in totals.items() if k[0] == carrier), []))
        got_rises = sorted(sum((v for k, v in rises.items() if k[0] == carrier), []))
        got_falls = sorted(sum((v for k, v in falls.items() if k[0] == carrier), []))
        if not near(got_rises, opened) or not near(got_falls, closed):
            failures.append(f"carrier {carrier} lock rose at {got_rises} and fell at {got_falls},"
                            f" bursts opened at {opened} and closed at {closed}")

    # Continuous carriers: runs of the transmitted codewords
    for carrier, words in continuous.items():
        got = [bytes(w) for w in delivered.get((carrier, 0), []) if len(w) == fr.CODEWORD_BYTES]
        if len(got) < len(words) - fm.FILL - 12 or not got:
            failures.append(f"continuous carrier {carrier} delivered {len(got)} of {len(words)}")
        elif got[0] not in words or words[words.index(got[0]):words.index(got[0]) + len(got)] != got:
            failures.append(f"continuous carrier {carrier} codewords out of order or wrong")
        report.append(f"k{carrier}:{len(got)}")
        if events.get(carrier, [1])[:3] != [0, 0, 0] or events[carrier][5] != 0:
            failures.append(f"continuous carrier {carrier} events {events.get(carrier)}")

    if failures:
        for failure in failures:
            print("TEST FAILED " + failure)
        raise SystemExit(1)
    summary = " ".join(f"c{c}:{sum(v[0] for k, v in totals.items() if k[0] == c)}x"
                       f"{sum(v[1] for k, v in totals.items() if k[0] == c)}s" for c in range(10))
    print("TEST PASSED framer burst: codewords " + " ".join(report) + "; sync errors and slips " + summary)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("--seed", type=int, default=17)
    parser.add_argument("--codewords", type=int, default=30)
    parser.add_argument("--stimulus")
    parser.add_argument("--expected")
    parser.add_argument("--results")
    args = parser.parse_args()
    if args.mode == "generate":
        generate(args)
    else:
        check(args)


if __name__ == "__main__":
    main()
