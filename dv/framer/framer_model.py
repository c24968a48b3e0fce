#!/usr/bin/env python3
"""Transmitter model, stimulus and result check for the framer unit test."""
import argparse
import random

import reedsolo

PACKET = 188
CODEWORD = 204
BRANCHES = 12
CELL = 17
FILL = BRANCHES - 1
GROUP = 8
HUNT_CAPACITY = 33
CONFIRM_SCORES = 2
# Decoded bits still under the old map after a flip request, and the bits
# after them that the traceback can spoil
FLIP_LATENCY_BITS = 1520
TRACEBACK_ERROR_BITS = 97
SEED = [1, 0, 0, 1, 0, 1, 0, 1, 0, 0, 0, 0, 0, 0, 0]  # r1 .. r15

CODEC = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2)


class Transmitter:
    """Packets in groups of eight, RS, convolutional interleaver, scrambler."""

    def __init__(self, rng, identical):
        self.rng = rng
        self.identical = identical
        self.payload = bytes(rng.randrange(256) for _ in range(PACKET - 1))
        self.branches = [[0] * (CELL * j) for j in range(BRANCHES)]
        self.register = list(SEED)
        self.count = 0
        self.position = 0
        self.codewords = []
        self.chosen = {}

    def choose(self, bit, value):
        """Payload byte whose scrambled and interleaved image ends at the given
        bit of the stream as value. Bytes 1 and 2 carry the count, and the
        parity bytes cannot be chosen."""
        if (bit - 7) % 8:
            raise ValueError(f"bit {bit} ends no byte")
        position = (bit - 7) // 8
        index = position % CODEWORD
        word = position // CODEWORD - index % BRANCHES
        if not 3 <= index < PACKET or word < self.count:
            raise ValueError(f"bit {bit} is byte {index} of codeword {word}")
        self.chosen[(word, index)] = value ^ scramble_mask(position)

    def codeword(self):
        sync = 0xB8 if self.count % 8 == 0 else 0x47
        if self.identical:
            body = self.payload
        else:
            body = bytes([self.count & 0xFF, (self.count >> 8) & 0xFF]) + bytes(
                self.rng.randrange(256) for _ in range(PACKET - 3))
        packet = bytearray([sync]) + body
        for (number, index), value in self.chosen.items():
            if number == self.count:
                packet[index] = value
        word = bytes(CODEC.encode(bytes(255 - CODEWORD) + packet))[255 - CODEWORD:]
        self.count += 1
        self.codewords.append(word)
        return word

    def scramble_step(self):
        out = self.register[13] ^ self.register[14]
        self.register = [out] + self.register[:14]
        return out

    def bytes_out(self, word):
        sent = []
        for index, value in enumerate(word):
            branch = self.position % BRANCHES
            self.position += 1
            cells = self.branches[branch]
            if cells:
                cells.append(value)
                value = cells.pop(0)
            if index == 0:
                # Interleaved sync positions carry this codeword's own sync byte
                if value == 0xB8:
                    self.register = list(SEED)
                else:
                    for _ in range(8):
                        self.scramble_step()
                sent.append(value)
            else:
                mask = 0
                for _ in range(8):
                    mask = (mask << 1) | self.scramble_step()
                sent.append(value ^ mask)
        return sent

    def bits(self, codewords):
        out = []
        for _ in range(codewords):
            for value in self.bytes_out(self.codeword()):
                out.extend((value >> (7 - bit)) & 1 for bit in range(8))
        return out


def scramble_mask(position):
    """Scrambler byte of interleaved byte position, which repeats every group"""
    register = list(SEED)
    mask = 0
    for offset in range(1, position % (GROUP * CODEWORD) + 1):
        mask = 0
        for _ in range(8):
            out = register[13] ^ register[14]
            register = [out] + register[:14]
            mask = (mask << 1) | out
    return 0 if position % CODEWORD == 0 else mask


class SpecSync:
    """Sync search of the interface specification for one carrier: the
    candidate queue, the flywheel in lock, the search beside a lock until it
    is confirmed with its standby and takeovers, polarity and group phase.
    The window is kept as received and read through one polarity flag.
    Re-resolution marks are not modelled; the streams given to it carry none."""

    def __init__(self, hits, misses, capacity=HUNT_CAPACITY, timeout=0, beside=True,
                 mixed=False):
        self.hits = max(hits, 1)
        self.beside = beside
        self.mixed = mixed
        self.misses = max(misses, 1)
        self.timeout = timeout
        self.hunt_count = 0
        self.score_age = None
        self.flip_pending = False
        self.flip_bits = []
        self.reach_bits = []
        self.scored = False
        self.confirm = 0
        self.proven = False
        self.capacity = capacity
        self.invert = 0
        self.window = 0
        self.locked = None
        self.standby = None
        self.queue = []
        self.next_sync = None
        self.miss_count = 0
        self.delivering = False
        self.lock_bits = []
        self.start_bits = []
        self.standby_bits = []
        self.takeover_bits = []
        self.handover_bits = []
        self.confirm_bits = []
        self.loss_bits = []
        self.held = 0
        self.overflows = 0
        self.losses = 0
        self.slips = 0

    @staticmethod
    def fresh(window, invert, position):
        return {"due": position + CODEWORD * 8, "hits": 1, "invert": invert,
                "polarity": False, "previous": window == 0xB8, "group": False,
                "confirmed": False, "slot": 0, "scores": 0}

    @staticmethod
    def classify(candidate, window):
        """Sync position of one candidate; returns hit, slip and abandon, and
        updates the candidate."""
        slot = (candidate["slot"] + 1) % GROUP
        expected = 0xB8 if slot == 0 else 0x47
        group = candidate["group"]
        hit = window == expected if group else window in (0x47, 0xB8)
        slip = group and window == expected ^ 0xFF
        if not group and hit:
            if not candidate["polarity"]:
                equal = (window == 0xB8) == candidate["previous"]
                candidate["previous"] = window == 0xB8
                if equal:
                    candidate["polarity"] = True
                    if window == 0xB8:
                        candidate["invert"] ^= 1
            elif window == 0xB8:
                candidate.update(group=True, confirmed=False, slot=0)
        abandon = False
        if group:
            candidate["slot"] = slot
            if hit and slot == 0:
                candidate["confirmed"] = True
            if slip:
                candidate["invert"] ^= 1
                if not candidate["confirmed"]:
                    candidate["group"] = False
                    abandon = True
        return hit, slip, abandon

    def seen(self, invert):
        """Window through one polarity flag. With mixed set the window is
        kept through the carrier's flag, as a check of the cases that need
        the window as received."""
        if self.mixed:
            return self.window ^ (0xFF if invert != self.invert else 0)
        return self.window ^ (0xFF if invert else 0)

    def searching(self):
        """With beside off, the search of the earlier framer chapter, which
        stopped at lock and dropped the candidates"""
        if not self.beside:
            return self.locked is None
        return self.locked is None or self.confirm < CONFIRM_SCORES

    def lock(self, candidate, position, rise=True):
        if not self.beside:
            self.queue = []
        self.locked = candidate
        self.invert = candidate["invert"]
        self.next_sync = position + CODEWORD * 8
        self.miss_count = 0
        self.confirm = 0
        self.proven = False
        self.delivering = False
        if rise:
            self.lock_bits.append(position)
        self.start_check(position)

    def offer(self, candidate, position):
        """A candidate at framer_hits: lock in HUNT, takeover of an unproven
        flywheel, else the standby if the carrier has none, else held in the
        queue with its count at framer_hits. In LOCK a candidate comes here
        only from a hit or slip at its own sync position."""
        if self.locked is None:
            self.lock(candidate, position)
        elif not self.proven:
            displaced = self.locked
            fresh = self.miss_count == 0
            displaced["due"] = self.next_sync
            displaced["invert"] = self.invert
            displaced["scores"] = 0
            self.takeover_bits.append(position)
            self.lock(candidate, position, rise=False)
            # A fresh displaced flywheel replaces a standby that has not scored
            if fresh and (self.standby is None or self.standby["scores"] == 0):
                self.standby = displaced
                self.standby_bits.append(position)
        elif self.standby is None:
            candidate["scores"] = 0
            self.standby = candidate
            self.standby_bits.append(position)
        elif len(self.queue) < self.capacity:
            self.held += 1
            self.queue.append(candidate)
        else:
            self.overflows += 1

    def hand_over(self, position):
        """The standby takes the lock at a sync position of the flywheel.
        Delivery stops, and a standby that scored twice in a row confirms."""
        standby = self.standby
        self.standby = None
        self.locked = standby
        self.invert = standby["invert"]
        self.next_sync = standby["due"]
        self.miss_count = 0
        self.confirm = standby["scores"]
        self.proven = standby["scores"] > 0
        self.delivering = False
        self.handover_bits.append(position)
        if self.confirm >= CONFIRM_SCORES:
            self.confirmed(position)

    def confirmed(self, position):
        # Confirmation ends the search
        self.confirm_bits.append(position)
        self.queue = []
        self.standby = None

    def start_check(self, position):
        candidate = self.locked
        if candidate["group"] and candidate["slot"] == 0 and not self.delivering:
            self.delivering = True
            self.start_bits.append(position)

    def run(self, bits, until_start=False):
        for position, value in enumerate(bits):
            if until_start and self.start_bits:
                break
            stored = value ^ self.invert if self.mixed else value
            self.window = ((self.window << 1) | stored) & 0xFF
            self.scored = False
            if self.locked is not None and position == self.next_sync:
                self.flywheel(position)
            elif self.standby is not None and position == self.standby["due"]:
                self.check_standby(position)
            elif self.searching():
                self.hunt(position)
            self.map_timeout(position)
        return self

    def map_timeout(self, position):
        """Bits out of confirmed lock. A flip that falls due waits until the
        carrier has not scored at a sync position within the last period."""
        if self.locked is not None and self.confirm >= CONFIRM_SCORES:
            self.hunt_count = 0
            self.score_age = None
            self.flip_pending = False
            return
        held = self.scored or (self.score_age is not None and self.score_age + 1 < CODEWORD * 8)
        if self.scored:
            self.score_age = 0
        elif self.score_age is not None:
            self.score_age += 1
        if not self.flip_pending:
            self.hunt_count += 1
            if self.timeout and self.hunt_count == self.timeout * CODEWORD * 8:
                self.flip_pending = True
                self.hunt_count = 0
                self.reach_bits.append(position)
        if self.flip_pending and not held:
            self.flip_bits.append(position)
            self.flip_pending = False

    def check_standby(self, position):
        standby = self.standby
        hit, slip, _ = self.classify(standby, self.seen(standby["invert"]))
        if hit or slip:
            self.scored = True
            standby["due"] = position + CODEWORD * 8
            standby["scores"] = min(standby["scores"] + 1, CONFIRM_SCORES)
        else:
            self.standby = None

    def hunt(self, position):
        due = self.queue and self.queue[0]["due"] == position
        if due:
            candidate = self.queue.pop(0)
            hit, slip, _ = self.classify(candidate, self.seen(candidate["invert"]))
            if hit or slip:
                self.scored = True
                candidate["hits"] = min(candidate["hits"] + 1, self.hits)
                candidate["due"] = position + CODEWORD * 8
                if candidate["hits"] == self.hits:
                    self.offer(candidate, position)
                else:
                    self.queue.append(candidate)
        elif self.seen(self.invert) in (0x47, 0xB8):
            candidate = self.fresh(self.seen(self.invert), self.invert, position)
            # Beside a lock a candidate reaches framer_hits only at a score
            if self.hits == 1 and self.locked is None:
                self.offer(candidate, position)
            elif len(self.queue) < self.capacity:
                self.queue.append(candidate)
            else:
                self.overflows += 1

    def flywheel(self, position):
        candidate = self.locked
        hit, slip, abandon = self.classify(candidate, self.seen(self.invert))
        self.invert = candidate["invert"]
        self.next_sync = position + CODEWORD * 8
        if abandon:
            self.delivering = False
        if slip:
            self.slips += 1
        if hit or slip:
            self.scored = True
            self.miss_count = 0
            self.proven = True
            if self.confirm < CONFIRM_SCORES:
                self.confirm += 1
                if self.confirm == CONFIRM_SCORES:
                    self.confirmed(position)
        else:
            if self.confirm < CONFIRM_SCORES:
                self.confirm = 0
            losing = self.miss_count + 1 >= self.misses
            if self.standby is not None and (not self.proven or losing):
                self.hand_over(position)
                return
            if losing:
                # Candidates stay for the search in HUNT, none after confirmation
                self.locked = None
                self.losses += 1
                self.loss_bits.append(position)
                return
            self.miss_count += 1
        self.start_check(position)


def lock_bound(hits):
    """Stated bound, in bits, from the last bit of the first error-free sync
    byte to lock."""
    return (max(hits, 1) - 1) * CODEWORD * 8


def start_bound(hits):
    """Stated bound, in bits, from the same bit to the delivery start."""
    return max(max(hits, 1) + 6, 9) * CODEWORD * 8


# Bits from the delivery start to the last bit of the first delivered codeword
FIRST_CODEWORD_BITS = 8 * (FILL * CODEWORD + CODEWORD - 1)


def spoiled(lead, first, end):
    """Transmitted codewords holding a byte sent with bits first to end - 1,
    the bits being counted in a stream that starts lead bits before the
    transmitter's first bit. A byte sent at interleaved position p on branch
    j = p mod 12 belongs to codeword p // 204 - j."""
    words = set()
    for position in range((first - lead) // 8, (end - lead + 7) // 8):
        word = position // CODEWORD - position % BRANCHES
        if word >= 0:
            words.add(word)
    return sorted(words)


def generate_reset(args):
    """Two carriers locked and delivering when the whole unit is reset."""
    rng = random.Random(args.seed)
    carriers = {}
    notes = []
    for carrier in range(2):
        tx = Transmitter(rng, identical=False)
        bits = [rng.randrange(2) for _ in range(rng.randrange(900, 1600))] + tx.bits(args.codewords)
        if carrier == 1:
            bits = [b ^ 1 for b in bits]
        carriers[carrier] = [("B", 0, b, 0) for b in bits]
        notes.append((carrier, tx.codewords))
    schedule = []
    cursors = {carrier: 0 for carrier in carriers}
    while any(cursors[c] < len(carriers[c]) for c in carriers):
        carrier = rng.choice([c for c in carriers if cursors[c] < len(carriers[c])])
        schedule.append((carrier,) + carriers[carrier][cursors[carrier]])
        cursors[carrier] += 1
    reset_at = len(schedule) * 2 // 5
    with open(args.stimulus, "w") as handle:
        for carrier in carriers:
            handle.write(f"C {carrier} 3 3 0\n")
        for number, (carrier, kind, epoch, value, mark) in enumerate(schedule):
            if number == reset_at:
                handle.write("Z 0 0 0 0\n")
            handle.write(f"{kind} {carrier} {epoch} {value} {mark}\n")
    with open(args.expected, "w") as handle:
        for carrier, words in notes:
            for word in words:
                handle.write(f"{carrier} 0 {word.hex()}\n")
        handle.write("# scenario 1\n")


def generate_stall(args):
    """A carrier that locks from its hunt at a group start, beside a carrier
    that keeps the byte queue full. The second stream opens at packet 6, so
    its third sync byte is the inverted one and delivery starts at the bit
    that locks it."""
    rng = random.Random(args.seed)
    carriers = {}
    notes = []
    for carrier in range(2):
        tx = Transmitter(rng, identical=False)
        bits = tx.bits(args.codewords)
        if carrier == 0:
            bits = [rng.randrange(2) for _ in range(rng.randrange(900, 1600))] + bits
        else:
            bits = [rng.randrange(2) for _ in range(rng.randrange(30000, 34000))] + \
                bits[6 * 8 * CODEWORD:]
        carriers[carrier] = [("B", 0, b, 0) for b in bits]
        notes.append((carrier, tx.codewords))
    schedule = []
    cursors = {carrier: 0 for carrier in carriers}
    while any(cursors[c] < len(carriers[c]) for c in carriers):
        carrier = rng.choice([c for c in carriers if cursors[c] < len(carriers[c])])
        schedule.append((carrier,) + carriers[carrier][cursors[carrier]])
        cursors[carrier] += 1
    with open(args.stimulus, "w") as handle:
        for carrier in carriers:
            handle.write(f"C {carrier} 3 3 0\n")
        for carrier, kind, epoch, value, mark in schedule:
            handle.write(f"{kind} {carrier} {epoch} {value} {mark}\n")
    with open(args.expected, "w") as handle:
        for carrier, words in notes:
            for word in words:
                handle.write(f"{carrier} 0 {word.hex()}\n")
        handle.write("# stall 1\n")


def sweep_bounds(rng):
    """Every framer_hits, first group slot and polarity on a clean stream:
    lock exactly at the stated bit, and the delivery start bound reached."""
    tx = Transmitter(rng, identical=False)
    sent = tx.bits(40)
    period = 8 * CODEWORD
    for hits in range(1, 16):
        worst = 0
        for skip in range(GROUP):
            for invert in (0, 1):
                bits = [b ^ invert for b in sent[skip * period:]]
                model = SpecSync(hits, 3).run(bits, until_start=True)
                if model.lock_bits[:1] != [7 + lock_bound(hits)]:
                    raise SystemExit(f"sweep H={hits} slot {skip}: lock {model.lock_bits[:1]}")
                start = model.start_bits[0] - 7
                if start % period or start > start_bound(hits):
                    raise SystemExit(f"sweep H={hits} slot {skip}: start {start}")
                worst = max(worst, start)
        if worst != start_bound(hits):
            raise SystemExit(f"sweep H={hits}: worst start {worst}, bound {start_bound(hits)}")


def sweep_double_inversions(rng):
    """Two unannounced inversions within the first 11 periods after the first
    sync byte, for every first group slot: the last delivery start of the
    specification's search is at a true group slot 0."""
    tx = Transmitter(rng, identical=False)
    period = 8 * CODEWORD
    sent = tx.bits(GROUP + 40)
    for skip in range(GROUP):
        first = (GROUP + skip) * period + 7
        for early in range(11):
            for late in range(early + 1, 12):
                bits = sent[first - 12:]
                for inversion in (early, late):
                    at = first + inversion * period + 800 - (first - 12)
                    bits = bits[:at] + [b ^ 1 for b in bits[at:]]
                model = SpecSync(3, 3).run(bits)
                starts = [bit - 12 for bit in model.start_bits]
                if not starts or starts[-1] % period or (starts[-1] // period + skip) % GROUP:
                    raise SystemExit(f"sweep slot {skip}, inversions {early} and {late}:"
                                     f" delivery starts {starts}")


def generate_bounds(args):
    """Carriers hunting in random payload, each checked against the lock and
    first-codeword bounds and against the specification's sync search."""
    sweep_bounds(random.Random(args.seed + 1))
    rng = random.Random(args.seed)
    carriers = {}
    config = {}
    notes = []
    bounds = []

    def carrier_stream(hits, lead, skip, invert, dense=0):
        tx = Transmitter(rng, identical=False)
        sent = tx.bits(args.codewords)[skip * 8 * CODEWORD:]
        noise = [rng.randrange(2) for _ in range(lead)]
        # A run of 0x47 bytes early in the lead gives a candidate every byte
        for index in range(dense):
            start = 64 + 8 * index
            noise[start:start + 8] = [(0x47 >> (7 - bit)) & 1 for bit in range(8)]
        bits = noise + sent
        if invert:
            bits = [b ^ 1 for b in bits]
        return tx, bits

    # Carrier, hits, lead bits, codewords skipped (group slot of the first
    # sync), inverted, bytes of 0x47 in the lead
    plan = [(0, 3, rng.randrange(900, 1600), 0, False, 0),
            (1, 3, rng.randrange(900, 1600), 7, True, 0),
            (2, 1, 0, 7, False, 0),
            (3, 2, rng.randrange(900, 1600), 6, True, 0),
            (4, 8, rng.randrange(900, 1600), 3, False, 0),
            (5, 15, rng.randrange(900, 1600), 5, True, 0),
            (6, 3, 2 * 8 * CODEWORD + rng.randrange(200), 1, False, CODEWORD)]
    for carrier, hits, lead, skip, invert, dense in plan:
        tx, bits = carrier_stream(hits, lead, skip, invert, dense)
        model = SpecSync(hits, 3).run(bits)
        first_sync = lead + 7
        if not model.lock_bits or not model.start_bits:
            raise SystemExit(f"carrier {carrier}: the specification's search never delivers")
        start = model.start_bits[0]
        codeword = skip + (start - first_sync) // (8 * CODEWORD)
        if (start - first_sync) % (8 * CODEWORD) != 0:
            raise SystemExit(f"carrier {carrier}: delivery starts off the true sync")
        carriers[carrier] = [("B", 0, b, 0) for b in bits]
        config[carrier] = (hits, 3, 0)
        notes.append((carrier, tx.codewords))
        bounds.append((carrier, hits, first_sync, model.lock_bits[0], start, codeword,
                       model.overflows, len(bits)))

    schedule = []
    cursors = {carrier: 0 for carrier in carriers}
    while any(cursors[c] < len(carriers[c]) for c in carriers):
        carrier = rng.choice([c for c in carriers if cursors[c] < len(carriers[c])])
        schedule.append((carrier,) + carriers[carrier][cursors[carrier]])
        cursors[carrier] += 1
    with open(args.stimulus, "w") as handle:
        for carrier in sorted(config):
            hits, misses, timeout = config[carrier]
            handle.write(f"C {carrier} {hits} {misses} {timeout}\n")
        for carrier, kind, epoch, value, mark in schedule:
            handle.write(f"{kind} {carrier} {epoch} {value} {mark}\n")
    with open(args.expected, "w") as handle:
        for carrier, words in notes:
            for word in words:
                handle.write(f"{carrier} 0 {word.hex()}\n")
        for row in bounds:
            handle.write("B " + " ".join(str(x) for x in row) + "\n")
        handle.write("# bounds 1\n")


def check_bounds(expected, bounds, delivered, locks, events):
    """Lock at the bit the specification gives, within the stated bound, and
    the first codeword delivered is the one the specification gives."""
    # Bits of a carrier that can follow the completing bit into the unit
    # before the byte leaves under back-pressure: the byte queue, the
    # deinterleaver and the output buffer, eight bits a byte
    in_flight = 8 * (4 + 1 + 2) + 8
    report = []
    for carrier, hits, first_sync, lock, start, codeword, overflows, total in bounds:
        if lock - first_sync > lock_bound(hits):
            fail(f"carrier {carrier} model lock {lock - first_sync} bits past the bound")
        if start - first_sync > start_bound(hits):
            fail(f"carrier {carrier} model delivery start {start - first_sync} bits past the bound")
        if start - lock > start_bound(hits) - lock_bound(hits):
            fail(f"carrier {carrier} model delivery start {start - lock} bits after lock")
        seen = locks.get(carrier, [])
        if not seen or not lock + 1 <= seen[0] <= lock + 2:
            fail(f"carrier {carrier} locked after {seen[:1]} bits, expected {lock + 1} or {lock + 2}")
        words = delivered.get((carrier, 0), [])
        if not words or len(words[0][0]) != CODEWORD:
            fail(f"carrier {carrier} delivered no whole codeword")
        reference = expected[(carrier, 0)]
        for number, (word, _) in enumerate(words):
            index = codeword + number
            if len(word) != CODEWORD:
                if number != len(words) - 1:
                    fail(f"carrier {carrier} codeword {number} has {len(word)} bytes")
                continue
            if index >= len(reference) or word != reference[index]:
                fail(f"carrier {carrier} codeword {number} is not transmitted codeword {index}")
        complete = start + FIRST_CODEWORD_BITS
        leave = words[0][1]
        if not complete + 1 <= leave <= complete + 1 + in_flight:
            fail(f"carrier {carrier} first codeword left after {leave} bits, completed at {complete}")
        if codeword + len(words) < len(reference) - FILL - 1:
            fail(f"carrier {carrier} delivered {len(words)} codewords from {codeword}")
        got = events.get(carrier, [0, 0, 0, 0, 0])
        if got[:2] != [0, 0] or got[4] != overflows:
            fail(f"carrier {carrier} losses, slips {got[:2]}, overflows {got[4]}, "
                 f"expected 0, 0 and {overflows}")
        report.append(f"c{carrier} H={hits} lock {lock - first_sync} first {leave - first_sync - 1}"
                      f" overflow {overflows}")
    print("TEST PASSED framer bounds: " + ", ".join(report))

def wrong_member(rng, modulation, total):
    """Decoded stream on the wrong member of a tie. At QPSK rate 5/6 it is the
    transmitted stream XOR the input 1, 1, 0, 1, 0 repeated. For 8PSK it is
    taken as random bits."""
    if modulation == 3:
        return [rng.randrange(2) for _ in range(total)]
    tx = Transmitter(rng, identical=False)
    sent = tx.bits(total // (8 * CODEWORD) + 1)[:total]
    pattern = (1, 1, 0, 1, 0)
    return [bit ^ pattern[index % len(pattern)] for index, bit in enumerate(sent)]


def check_flip_rule(label, model, timeout, least):
    """Every request framer_map_timeout periods after the previous one plus
    its hold, and at least the flips asked for."""
    period = 8 * CODEWORD
    if len(model.flip_bits) < least:
        raise SystemExit(f"{label}: {len(model.flip_bits)} flips, fewer than {least}")
    previous = -1
    for reach, flip in zip(model.reach_bits, model.flip_bits):
        if reach - previous != timeout * period or flip < reach:
            raise SystemExit(f"{label}: count reached at {reach}, flip at {flip},"
                             f" previous flip at {previous}")
        previous = flip


def generate_flip(args):
    """Payload decoded on the wrong member of a tie, and two carriers whose
    stream turns to the right member after their second flip request."""
    rng = random.Random(args.seed)
    period = 8 * CODEWORD
    carriers = {}
    config = {}
    modulation = {}
    notes = []
    rows = []
    holds = []

    # Carrier, hits, misses, map timeout, modulation, code rate
    plan = [(0, 1, 3, 4, 1, 3), (1, 0, 1, 4, 1, 3), (2, 1, 1, 3, 3, 4), (3, 0, 3, 3, 3, 4),
            (4, 2, 3, 3, 1, 3), (5, 3, 3, 4, 3, 4)]
    for carrier, hits, misses, timeout, mod, rate in plan:
        bits = wrong_member(rng, mod, (12 * timeout + 8) * period)
        model = SpecSync(hits, misses, timeout=timeout).run(bits)
        label = f"carrier {carrier} H={hits} M={misses} T={timeout}"
        check_flip_rule(label, model, timeout, 12)
        # At one hit a random standby takes over every false lock that misses
        if hits <= 1 and not model.takeover_bits:
            raise SystemExit(f"{label}: no takeover of a false lock on the wrong member")
        carriers[carrier] = [("B", 0, b, 0) for b in bits]
        config[carrier] = (hits, misses, timeout)
        modulation[carrier] = (mod, rate)
        rows.append((carrier, 0, model))
        holds.extend(flip - reach for reach, flip in zip(model.reach_bits, model.flip_bits))

    # The latest first sync byte of section 8: D bits of the old member, 97
    # bits of traceback errors, then the stream one bit after a sync byte starts
    for carrier, hits, mod, rate in ((6, 3, 1, 3), (7, 5, 3, 4)):
        timeout = 3
        wrong = wrong_member(rng, mod, 4 * timeout * period)
        early = SpecSync(hits, 3, timeout=timeout).run(wrong)
        turn = early.flip_bits[1] + 1 + FLIP_LATENCY_BITS
        tx = Transmitter(rng, identical=False)
        sent = tx.bits(args.codewords)
        # The last spoiled bit is the sync byte's first bit in error
        spoiled = [rng.randrange(2) for _ in range(TRACEBACK_ERROR_BITS - 1)] + [sent[0] ^ 1]
        bits = wrong[:turn] + spoiled + sent[1:]
        first_sync = turn + TRACEBACK_ERROR_BITS + period - 1 + 7
        if first_sync - early.flip_bits[1] != FLIP_LATENCY_BITS + TRACEBACK_ERROR_BITS + 1639:
            raise SystemExit(f"carrier {carrier}: first sync {first_sync - early.flip_bits[1]}"
                             " bits after the flip")
        model = SpecSync(hits, 3, timeout=timeout).run(bits)
        lock = first_sync + (hits - 1) * period
        label = f"carrier {carrier} H={hits} turning"
        check_flip_rule(label, model, timeout, 2)
        if model.flip_bits != early.flip_bits[:2] or model.lock_bits[-1:] != [lock] or \
                model.locked is None or not model.start_bits:
            raise SystemExit(f"{label}: flips {model.flip_bits}, locks {model.lock_bits},"
                             f" lock expected at {lock}")
        carriers[carrier] = [("B", 0, b, 0) for b in bits]
        config[carrier] = (hits, 3, timeout)
        modulation[carrier] = (mod, rate)
        rows.append((carrier, 1, model))
        notes.append((carrier, tx.codewords))

    schedule = []
    cursors = {carrier: 0 for carrier in carriers}
    while any(cursors[c] < len(carriers[c]) for c in carriers):
        carrier = rng.choice([c for c in carriers if cursors[c] < len(carriers[c])])
        schedule.append((carrier,) + carriers[carrier][cursors[carrier]])
        cursors[carrier] += 1
    with open(args.stimulus, "w") as handle:
        for carrier in sorted(config):
            hits, misses, timeout = config[carrier]
            handle.write(f"C {carrier} {hits} {misses} {timeout}\n")
        for carrier, (mod, rate) in sorted(modulation.items()):
            handle.write(f"M {carrier} {mod} {rate} 0\n")
        for carrier, turning, _ in rows:
            if not turning:
                handle.write(f"Q {carrier} 0 0 0\n")
        for carrier, kind, epoch, value, mark in schedule:
            handle.write(f"{kind} {carrier} {epoch} {value} {mark}\n")
    with open(args.expected, "w") as handle:
        for carrier, words in notes:
            for word in words:
                handle.write(f"{carrier} 0 {word.hex()}\n")
        for carrier, turning, model in rows:
            locked = int(model.locked is not None)
            handle.write(f"P {carrier} {turning} {model.losses} {locked} " +
                         " ".join(str(bit) for bit in model.flip_bits) + "\n")
            if model.lock_bits:
                handle.write(f"K {carrier} " + " ".join(str(bit) for bit in model.lock_bits) + "\n")
        handle.write(f"# flip 1 longest_hold {max(holds)}\n")


def check_flip(expected, rows, locks, flips, delivered, events):
    """Flip requests and locks at the model's bits, losses as the model gives,
    and the turning carriers deliver the transmitted codewords in order."""
    report = []
    for carrier, turning, losses, locked, wanted, lock_bits in rows:
        seen = flips.get(carrier, [])
        if len(seen) != len(wanted):
            fail(f"carrier {carrier} made {len(seen)} flip requests, the model {len(wanted)}")
        for number, (bit, got) in enumerate(zip(wanted, seen)):
            if not bit + 1 <= got <= bit + 2:
                fail(f"carrier {carrier} flip {number} after {got} bits, expected {bit + 1} or {bit + 2}")
        got_locks = locks.get(carrier, [])
        if len(got_locks) != len(lock_bits) or \
                any(not bit + 1 <= got <= bit + 2 for bit, got in zip(lock_bits, got_locks)):
            fail(f"carrier {carrier} locked after {got_locks[:4]} bits, the model at {lock_bits[:4]}")
        got = events.get(carrier, [0, 0, 0, 0, 0, 0])
        if got[0] != losses or got[2] != len(wanted) or got[3] != locked:
            fail(f"carrier {carrier} losses, flips, lock {got[0]}, {got[2]}, {got[3]},"
                 f" expected {losses}, {len(wanted)}, {locked}")
        if turning:
            words = [w for w in delivered.get((carrier, 0), []) if len(w) == CODEWORD]
            reference = expected[(carrier, 0)]
            if len(words) < 20:
                fail(f"carrier {carrier} delivered {len(words)} codewords after the turn")
            start = [k for k in range(len(reference)) if reference[k] == words[0]]
            if not start or any(start[0] + number >= len(reference) or
                                word != reference[start[0] + number]
                                for number, word in enumerate(words)):
                fail(f"carrier {carrier} codewords are not the transmitted ones in order")
        report.append(f"c{carrier}:{len(seen)} flips {losses} losses")
    print("TEST PASSED framer flip: " + ", ".join(report))


def false_lock_stream(rng, case, codewords):
    """Noise decoded on the wrong member up to the bit after a flip request
    at which the new map arrives, the bits that the traceback spoils, then
    the transmitted stream from lead bits before true sync byte s0. Chosen
    payload bytes place 0x47 at d bits before sync byte s0 + k for each
    (k, d), sync byte s0 + k has a bit in error for each k spoiled, and each
    forced (offset, value) writes the window that ends offset bits after s0
    as received. Without flips the stream starts at the transmitter's first
    bit. Returns the bits, the transmitter, the bit of s0 and the codeword
    that s0 starts."""
    period = 8 * CODEWORD
    if case["turn_after"]:
        noise = [rng.randrange(2) for _ in range((case["turn_after"] + 2) * case["timeout"] *
                                                 period)]
        early = SpecSync(case["hits"], case["misses"], timeout=case["timeout"]).run(noise)
        turn = early.flip_bits[case["turn_after"] - 1] + 1 + FLIP_LATENCY_BITS
        traceback = [rng.randrange(2) for _ in range(TRACEBACK_ERROR_BITS)]
    else:
        noise, turn, traceback = [], 0, []
    tx = Transmitter(rng, identical=False)
    first = case["first"]
    for k, d in case["false"]:
        tx.choose((first + k) * period + 7 - d, 0x47)
    sent = tx.bits(codewords)
    for k in case["spoiled"]:
        sent[(first + k) * period] ^= 1
    if case["invert"]:
        sent = [bit ^ 1 for bit in sent]
    start = first * period + 7 - case["lead"]
    bits = noise[:turn] + traceback + sent[start:]
    s0 = turn + len(traceback) + case["lead"]

    # Forced windows lie before the delivery start and leave the sync bytes
    for offset, value in case["forced"]:
        end = s0 + offset
        bits[end - 7:end + 1] = [(value >> (7 - bit)) & 1 for bit in range(8)]
    for k in range(-first, codewords - first):
        sync = (first + k) * period
        if sync >= start and bits[s0 + k * period - 7:s0 + k * period + 1] != sent[sync:sync + 8]:
            raise SystemExit(f"a forced window overwrites sync byte s0 + {k}")
    return bits, tx, s0, first


def false_lock_kind(case, model, s0, bits):
    """Whether the search of the case does what the case is for"""
    period = 8 * CODEWORD
    hits = case["hits"]
    lock = s0 + (hits - 1) * period
    confirm = model.confirm_bits[-1:]
    kind = case["kind"]
    if kind == "takeover":
        return lock in model.takeover_bits and \
            any(0 < lock - bit < period for bit in model.lock_bits) and \
            confirm == [lock + 2 * period]
    if kind == "handback":
        return lock in model.lock_bits and \
            any(lock < bit < lock + period for bit in model.takeover_bits) and \
            model.handover_bits and confirm == [lock + 2 * period]
    gained = lock in model.lock_bits + model.takeover_bits
    later = [bit for bit in model.takeover_bits + model.handover_bits if bit > lock]
    if kind == "proven":
        return gained and any(bit > lock for bit in model.standby_bits) and not later and \
            confirm == [lock + 4 * period]
    if kind == "proven_lost":
        return gained and any(bit > lock for bit in model.standby_bits) and later and \
            any(bit > lock for bit in model.loss_bits)
    if kind == "standby_confirms":
        # The true standby scores twice beside a proven false flywheel and
        # takes over at the miss that reaches framer_misses
        handover = [bit for bit in model.handover_bits if bit > s0]
        after = [bit for bit in model.takeover_bits + model.loss_bits if bit > s0]
        return lock in model.standby_bits and not after and len(handover) == 1 and \
            lock + 2 * period < handover[0] < lock + 3 * period and confirm == handover
    if kind == "held":
        return model.held > 0 and any((bit - s0) % period == 0 for bit in model.standby_bits) \
            and model.handover_bits
    if kind == "late_hit":
        # At one hit the true candidate waits beside a false lock for its
        # second sync byte, then keeps the lock
        takeover = lock + period
        after = [bit for bit in model.takeover_bits + model.handover_bits + model.loss_bits
                 if bit > takeover]
        return takeover in model.takeover_bits and lock not in model.takeover_bits and \
            not after and confirm == [lock + 3 * period]
    if kind == "double":
        before = [bit for bit in model.takeover_bits if lock - period < bit < lock]
        between = [bit for bit in model.takeover_bits if lock < bit < lock + period]
        back = [bit for bit in model.handover_bits if lock + period < bit < lock + 2 * period]
        return any(lock - period < bit < min(before + [lock]) for bit in model.lock_bits) and \
            before and lock in model.takeover_bits and between and \
            between[0] in model.standby_bits and back and confirm == [lock + 2 * period]
    if kind == "kept":
        return any(0 < rise - loss < period and (rise - s0) % period == 0
                   for loss in model.loss_bits for rise in model.lock_bits)
    if kind == "raw":
        mixed = SpecSync(hits, case["misses"], timeout=case["timeout"], mixed=True).run(bits)
        return lock in model.takeover_bits and lock - 7 in model.takeover_bits and \
            (mixed.lock_bits, mixed.takeover_bits) != (model.lock_bits, model.takeover_bits)
    raise ValueError(kind)


PERIOD_BITS = 8 * CODEWORD

# Carrier, case, framer_hits, framer_misses, framer_map_timeout, flips before
# the turn, codeword of s0, chosen sync bytes (k, d), spoiled sync bytes,
# transmitted bits ahead of s0, stream inverted, forced windows (offset, value)
FALSE_LOCK_PLAN = [
    (0, "takeover", 2, 1, 4, 1, 16, [(0, 400), (1, 400)], [], 416, False, []),
    (1, "takeover", 3, 2, 4, 2, 14, [(0, 600), (1, 600), (2, 600)], [], 616, False, []),
    (2, "handback", 2, 1, 3, 1, 17, [(1, 1232), (2, 1232)], [], 416, False, []),
    (3, "handback", 3, 2, 4, 1, 22, [(1, 1032), (2, 1032), (3, 1032)], [], 416, False, []),
    (4, "proven", 2, 2, 4, 1, 17, [(2, 1232), (3, 1232), (4, 1232)], [3], 416, False, []),
    (5, "proven", 3, 3, 8, 1, 20, [(0, 600), (1, 600), (2, 600), (2, 1232), (3, 1232),
                                   (4, 1232)], [4], 616, False, []),
    (6, "proven_lost", 2, 1, 8, 1, 18, [(2, 1232), (3, 1232)], [3], 500, False, []),
    (7, "held", 15, 2, 0, 0, 2, [], [-2, -1], 2 * PERIOD_BITS + 7, False,
     [(j * PERIOD_BITS + 288, 0x47) for j in range(-2, 14)] +
     [(j * PERIOD_BITS + 672, 0x47) for j in range(-1, 14)]),
    (8, "kept", 2, 1, 4, 1, 16, [(-1, 304), (0, 304)], [-1], 1952, False, []),
    (9, "kept", 3, 1, 4, 1, 18, [(-2, 400), (-1, 400), (0, 400)], [-2], 3680, False, []),
    (10, "raw", 2, 1, 4, 1, 19, [], [], 880, True,
     [(-800, 0xB8), (PERIOD_BITS - 800, 0xB8), (-7, 0x47), (PERIOD_BITS - 7, 0x47)]),
    (11, "late_hit", 1, 1, 4, 1, 16, [(0, 200)], [], 416, False, []),
    (12, "double", 2, 1, 4, 1, 17, [(0, 1000), (1, 1000), (0, 800), (1, 800), (1, 1232),
                                    (2, 1232)], [], 1500, False, []),
    (13, "standby_confirms", 2, 3, 8, 1, 18, [(-1, 400), (0, 400), (1, 400)], [-1], 2100,
     False, []),
]


def generate_false_lock(args):
    """False candidates on the right map around the true sync bytes after a
    flip request, each placed by chosen payload bytes or forced windows"""
    rng = random.Random(args.seed)
    period = 8 * CODEWORD
    carriers = {}
    config = {}
    notes = []
    rows = []
    for carrier, kind, hits, misses, timeout, turn_after, first, false, spoiled, lead, \
            invert, forced in FALSE_LOCK_PLAN:
        case = {"kind": kind, "hits": hits, "misses": misses, "timeout": timeout,
                "turn_after": turn_after, "first": first, "false": false,
                "spoiled": spoiled, "lead": lead, "invert": invert, "forced": forced}
        # Each case draws from its own generator, so that one can be moved alone
        bits, tx, s0, first = false_lock_stream(random.Random(args.seed * 100 + carrier), case,
                                                args.codewords)
        model = SpecSync(hits, misses, timeout=timeout).run(bits)
        earlier = SpecSync(hits, misses, timeout=timeout, beside=False).run(bits)
        label = f"carrier {carrier} {kind} H={hits} M={misses} T={timeout}"
        check_flip_rule(label, model, timeout, turn_after)
        starts = [bit for bit in model.start_bits if bit > s0 - period]
        if len(model.flip_bits) != turn_after or model.locked is None or \
                model.confirm < CONFIRM_SCORES or (model.next_sync - s0) % period or \
                not starts or (starts[-1] - s0) % period:
            raise SystemExit(f"{label}: flips {model.flip_bits}, locks {model.lock_bits},"
                             f" starts {model.start_bits}, s0 {s0}")
        if not false_lock_kind(case, model, s0, bits):
            raise SystemExit(f"{label}: standby {model.standby_bits}, takeover"
                             f" {model.takeover_bits}, handover {model.handover_bits}, held"
                             f" {model.held}, losses {model.loss_bits}, locks {model.lock_bits},"
                             f" confirm {model.confirm_bits}, s0 {s0}")
        # At two hits a handback leaves the flips, lock and delivery of a
        # search that stops at lock, and the case checks the revised rule only
        same = (earlier.flip_bits, earlier.lock_bits, earlier.losses, earlier.start_bits) == \
            (model.flip_bits, model.lock_bits, model.losses, model.start_bits)
        if same and not (kind == "handback" and hits == 2):
            raise SystemExit(f"{label}: a search that stops at lock gives the same result")
        codeword = first + (starts[-1] - s0) // period
        carriers[carrier] = [("B", 0, b, 0) for b in bits]
        config[carrier] = (hits, misses, timeout)
        notes.append((carrier, tx.codewords))
        rows.append((carrier, model, starts[-1], codeword))

        def periods(marks):
            return [round((bit - s0) / period, 2) for bit in marks]
        print(f"{label}: from s0 in periods, rises {periods(model.lock_bits)}, takeovers"
              f" {periods(model.takeover_bits)}, standby {periods(model.standby_bits)},"
              f" handovers {periods(model.handover_bits)}, confirmed"
              f" {periods(model.confirm_bits)}; a search that stops at lock:"
              f" {len(earlier.flip_bits)} flips, {earlier.losses} losses")

    schedule = []
    cursors = {carrier: 0 for carrier in carriers}
    while any(cursors[c] < len(carriers[c]) for c in carriers):
        carrier = rng.choice([c for c in carriers if cursors[c] < len(carriers[c])])
        schedule.append((carrier,) + carriers[carrier][cursors[carrier]])
        cursors[carrier] += 1
    with open(args.stimulus, "w") as handle:
        for carrier in sorted(config):
            hits, misses, timeout = config[carrier]
            handle.write(f"C {carrier} {hits} {misses} {timeout}\n")
        for carrier, kind, epoch, value, mark in schedule:
            handle.write(f"{kind} {carrier} {epoch} {value} {mark}\n")
    with open(args.expected, "w") as handle:
        for carrier, words in notes:
            for word in words:
                handle.write(f"{carrier} 0 {word.hex()}\n")
        for carrier, model, start, codeword in rows:
            handle.write(f"P {carrier} 1 {model.losses} 1 " +
                         " ".join(str(bit) for bit in model.flip_bits) + "\n")
            handle.write(f"K {carrier} " + " ".join(str(bit) for bit in model.lock_bits) + "\n")
            handle.write(f"G {carrier} {start} {codeword} {model.slips} {model.overflows}\n")
        handle.write("# false_lock 1\n")


def check_false_lock(expected, rows, starts, locks, falls, flips, paired, events):
    """Flip requests, lock rises and falls at the model's bits, and delivery
    from the model's codeword at the model's bit. Every carrier is checked
    and each failing one is reported."""
    in_flight = 8 * (4 + 1 + 2) + 8
    report = []
    failures = []

    def verdict(carrier, losses, wanted, lock_bits, start, codeword, slips, overflows):
        seen = flips.get(carrier, [])
        if len(seen) != len(wanted) or \
                any(not bit + 1 <= got <= bit + 2 for bit, got in zip(wanted, seen)):
            return f"flip requests after {seen} bits, the model at {wanted}"
        got_locks = locks.get(carrier, [])
        if len(got_locks) != len(lock_bits) or \
                any(not bit + 1 <= got <= bit + 2 for bit, got in zip(lock_bits, got_locks)):
            return f"locked after {got_locks} bits, the model at {lock_bits}"
        if len(falls.get(carrier, [])) != losses:
            return f"lock fell after {falls.get(carrier, [])} bits, the model has {losses} losses"
        got = events.get(carrier, [0, 0, 0, 0, 0, 0])
        if got[:5] != [losses, slips, len(wanted), 1, overflows]:
            return (f"losses, slips, flips, lock, overflows {got[:5]},"
                    f" expected {[losses, slips, len(wanted), 1, overflows]}")
        words = paired.get((carrier, 0), [])
        reference = expected[(carrier, 0)]
        whole = [(word, leave) for word, leave in words if len(word) == CODEWORD]
        if len(whole) < 20 or len(whole) < len(words) - 1:
            return f"delivered {len(whole)} whole codewords of {len(words)}"
        for number, (word, _) in enumerate(whole):
            if codeword + number >= len(reference) or word != reference[codeword + number]:
                return f"codeword {number} is not transmitted codeword {codeword + number}"
        complete = start + FIRST_CODEWORD_BITS
        leave = whole[0][1]
        if not complete + 1 <= leave <= complete + 1 + in_flight:
            return f"first codeword left after {leave} bits, completed at {complete}"
        report.append(f"c{carrier}:{len(seen)} flips {len(got_locks)} locks {losses} losses"
                      f" {len(whole)} codewords from {codeword}")
        return None

    for (carrier, _, losses, _, wanted, lock_bits), (start, codeword, slips, overflows) in \
            zip(rows, starts):
        reason = verdict(carrier, losses, wanted, lock_bits, start, codeword, slips, overflows)
        if reason is not None:
            failures.append(f"carrier {carrier} {reason}")
    for reason in failures:
        print(f"TEST FAILED {reason}")
    if failures:
        raise SystemExit(1)
    print("TEST PASSED framer false lock: " + ", ".join(report))


def generate(args):
    if args.scenario == "false_lock":
        generate_false_lock(args)
        return
    if args.scenario == "flip":
        generate_flip(args)
        return
    if args.scenario == "reset":
        generate_reset(args)
        return
    if args.scenario == "bounds":
        generate_bounds(args)
        return
    if args.scenario == "stall":
        generate_stall(args)
        return
    sweep_double_inversions(random.Random(args.seed + 1))
    rng = random.Random(args.seed)
    carriers = {}
    config = {}
    notes = []

    spoils = {}

    def stream(items, epoch, bits, marks=()):
        mark_set = set(marks)
        for index, value in enumerate(bits):
            items.append(("B", epoch, value, int(index in mark_set)))

    def invert_from(bits, start):
        return bits[:start] + [b ^ 1 for b in bits[start:]]

    # Carrier 0: random payload, a re-resolution that inverts the stream 37
    # bits ahead of a sync byte. That sync shows the new polarity, nothing is
    # counted, and the bytes in between leave inverted.
    tx = Transmitter(rng, identical=False)
    lead = rng.randrange(900, 1600)
    bits = [rng.randrange(2) for _ in range(lead)] + tx.bits(args.codewords)
    sync_at = len(bits) - 20 * 8 * CODEWORD
    flip_at = sync_at - 37
    bits = invert_from(bits, flip_at)
    items = []
    stream(items, 0, bits, marks=[flip_at])
    carriers[0] = items
    config[0] = (3, 3, 0)
    notes.append(("X", 0, 0, tx.codewords))
    spoils[(0, 0)] = spoiled(lead, flip_at, sync_at)

    # Carrier 1: identical packets, inverted from the start, one unannounced slip
    tx = Transmitter(rng, identical=True)
    bits = [rng.randrange(2) for _ in range(rng.randrange(900, 1600))] + tx.bits(args.codewords)
    bits = [b ^ 1 for b in bits]
    slip_at = len(bits) - 25 * 8 * CODEWORD + 203
    bits = bits[:slip_at] + [b ^ 1 for b in bits[slip_at:]]
    items = []
    stream(items, 0, bits)
    carriers[1] = items
    config[1] = (3, 3, 0)
    notes.append(("X", 1, 0, tx.codewords))

    # Carrier 2: three sync bytes in a row destroyed, so the flywheel lets go
    tx = Transmitter(rng, identical=False)
    lead = rng.randrange(900, 1600)
    bits = [rng.randrange(2) for _ in range(lead)] + tx.bits(args.codewords)
    first_bad = 30
    for codeword in range(first_bad, first_bad + 3):
        start = lead + codeword * 8 * CODEWORD
        for bit in range(8):
            if bit % 3 == 0:
                bits[start + bit] ^= 1
    items = []
    stream(items, 0, bits)
    carriers[2] = items
    config[2] = (3, 3, 0)
    notes.append(("X", 2, 0, tx.codewords))

    # Carrier 3: noise with the map timeout set, a restart into a real stream,
    # and a second restart while that stream is locked and delivering
    noise = [rng.randrange(2) for _ in range(args.noise_bits)]
    tx = Transmitter(rng, identical=False)
    bits = [rng.randrange(2) for _ in range(rng.randrange(900, 1600))] + tx.bits(args.codewords)
    second = Transmitter(rng, identical=False)
    second_bits = [rng.randrange(2) for _ in range(333)] + second.bits(args.codewords // 2 + 12)
    items = []
    stream(items, 0, noise)
    items.append(("R", 1, 0, 0))
    stream(items, 1, bits[:len(bits) - 20 * 8 * CODEWORD + 77])
    items.append(("R", 2, 0, 0))
    stream(items, 2, second_bits)
    carriers[3] = items
    config[3] = (4, 3, 2)
    noise_flips = len(SpecSync(4, 3, timeout=2).run(noise).flip_bits)
    notes.append(("X", 3, 1, tx.codewords[:args.codewords - 20]))
    notes.append(("X", 3, 2, second.codewords))

    # Carrier 4: joins mid-group and inverts unannounced after its polarity is
    # known but before its group phase is, so the next two syncs look like
    # group starts. Lock comes at codeword 5 and the inversion is counted at 7.
    tx = Transmitter(rng, identical=False)
    every = tx.bits(args.codewords)
    begin = 3 * 8 * CODEWORD - 5
    invert_at = 5 * 8 * CODEWORD + 800 - begin
    bits = every[begin:]
    bits = bits[:invert_at] + [b ^ 1 for b in bits[invert_at:]]
    items = []
    stream(items, 0, bits)
    carriers[4] = items
    config[4] = (3, 3, 0)
    notes.append(("X", 4, 0, tx.codewords))

    # Carrier 5: twelve hits for lock, and an unannounced inversion while the
    # group phase is known but the carrier still verifies, which is not counted
    tx = Transmitter(rng, identical=False)
    bits = tx.bits(args.codewords)
    invert_at = 9 * 8 * CODEWORD + 600
    bits = bits[:invert_at] + [b ^ 1 for b in bits[invert_at:]]
    items = []
    stream(items, 0, bits)
    carriers[5] = items
    config[5] = (12, 3, 0)
    notes.append(("X", 5, 0, tx.codewords))

    # Carrier 6: re-resolutions that keep the polarity, one 500 bits ahead of
    # a sync byte and one on the fifth bit of a later sync byte. Both syncs
    # are hits, so the polarity is kept and nothing is counted.
    tx = Transmitter(rng, identical=False)
    lead = rng.randrange(900, 1600)
    bits = [rng.randrange(2) for _ in range(lead)] + tx.bits(args.codewords)
    first_mark = lead + 30 * 8 * CODEWORD - 500
    second_mark = lead + 40 * 8 * CODEWORD + 4
    items = []
    stream(items, 0, bits, marks=[first_mark, second_mark])
    carriers[6] = items
    config[6] = (3, 3, 0)
    notes.append(("X", 6, 0, tx.codewords))

    # Carrier 7: a re-resolution that keeps the polarity, then an unannounced
    # inversion eight codewords later, which is counted once
    tx = Transmitter(rng, identical=False)
    lead = rng.randrange(900, 1600)
    bits = [rng.randrange(2) for _ in range(lead)] + tx.bits(args.codewords)
    mark = lead + 28 * 8 * CODEWORD - 900
    bits = invert_from(bits, lead + 36 * 8 * CODEWORD - 300)
    items = []
    stream(items, 0, bits, marks=[mark])
    carriers[7] = items
    config[7] = (3, 3, 0)
    notes.append(("X", 7, 0, tx.codewords))

    # Carrier 8: two re-resolutions ahead of one sync byte, the first of them
    # inverting, then an inverting one on the fourth bit of a sync byte. That
    # byte mixes both polarities and is a miss, and the next sync settles the
    # polarity. Neither inversion is counted.
    tx = Transmitter(rng, identical=False)
    lead = rng.randrange(900, 1600)
    bits = [rng.randrange(2) for _ in range(lead)] + tx.bits(args.codewords)
    first_sync = lead + 36 * 8 * CODEWORD
    first_mark = first_sync - 700
    second_mark = first_sync - 200
    mixed_sync = lead + 46 * 8 * CODEWORD
    third_mark = mixed_sync + 3
    bits = invert_from(invert_from(bits, first_mark), third_mark)
    items = []
    stream(items, 0, bits, marks=[first_mark, second_mark, third_mark])
    carriers[8] = items
    config[8] = (3, 3, 0)
    notes.append(("X", 8, 0, tx.codewords))
    spoils[(8, 0)] = sorted(set(spoiled(lead, first_mark, first_sync)) |
                            set(spoiled(lead, mixed_sync, mixed_sync + 8 * CODEWORD)))

    # Carrier 9: an inverting re-resolution while the true candidate hunts.
    # The first sync is group slot 2, so the polarity is known at slot 3 and
    # the inverted slot 4 looks like a group start, at which the carrier
    # locks. Slot 5 is then a slip that the mark settles, so nothing is counted.
    tx = Transmitter(rng, identical=False)
    lead = rng.randrange(900, 1600)
    sent = tx.bits(args.codewords)[2 * 8 * CODEWORD:]
    bits = [rng.randrange(2) for _ in range(lead)] + sent
    mark = lead + 7 + 8 * CODEWORD + 500
    bits = invert_from(bits, mark)
    items = []
    stream(items, 0, bits, marks=[mark])
    carriers[9] = items
    config[9] = (3, 3, 0)
    notes.append(("X", 9, 0, tx.codewords))

    # Carrier 10: the first sync is group slot 7 and the stream inverts once
    # before slot 0 and again before slot 2. Slots 7 and 0 then fix the wrong
    # polarity, slot 1 looks like a group start at which the carrier locks,
    # and slot 2 is a hit there. The slips at slots 0 and 2 of the next group
    # drop that phase, and delivery starts at the true slot 0 after them.
    tx = Transmitter(rng, identical=False)
    every = tx.bits(args.codewords)
    begin = 7 * 8 * CODEWORD - 5
    first_sync = 7 * 8 * CODEWORD + 7
    bits = every[begin:]
    bits = invert_from(bits, first_sync + 800 - begin)
    bits = invert_from(bits, first_sync + 2 * 8 * CODEWORD + 800 - begin)
    model = SpecSync(3, 3).run(bits)
    lock = 9 * 8 * CODEWORD + 7 - begin
    start = 24 * 8 * CODEWORD + 7 - begin
    if model.lock_bits != [lock] or model.start_bits[-1:] != [start] or model.slips != 2:
        raise SystemExit(f"carrier 10: the specification's search locks at {model.lock_bits},"
                         f" starts at {model.start_bits}, {model.slips} slips")
    items = []
    stream(items, 0, bits)
    carriers[10] = items
    config[10] = (3, 3, 0)
    notes.append(("X", 10, 0, tx.codewords))
    double_slips = model.slips

    # Carrier 11: a map timeout of two periods and three hits for lock, with
    # the first sync byte 100 bits after the count's second period begins.
    # The candidate's second sync restarts the count, so no flip falls between
    # it and lock, which a flip every two periods would do.
    tx = Transmitter(rng, identical=False)
    lead = 2 * 8 * CODEWORD + 100 - 7
    bits = [rng.randrange(2) for _ in range(lead)] + tx.bits(args.codewords)
    model = SpecSync(3, 3, timeout=2).run(bits)
    second_sync = lead + 7 + 8 * CODEWORD
    if model.lock_bits != [second_sync + 8 * CODEWORD] or \
            any(bit >= second_sync for bit in model.flip_bits):
        raise SystemExit(f"carrier 11: the specification's search locks at {model.lock_bits},"
                         f" flips at {model.flip_bits}")
    items = []
    stream(items, 0, bits)
    carriers[11] = items
    config[11] = (3, 3, 2)
    notes.append(("X", 11, 0, tx.codewords))
    timeout_flips = len(model.flip_bits)

    # Carriers 12 and 13: 8PSK at rates 7/8 and 2/3, where the resolver steps
    # through tie groups of four and two. Noise long enough for three flips at
    # a map timeout of two periods, then a stream that locks.
    modulation = {}
    psk8_flips = {}
    for carrier, rate in ((12, 4), (13, 1)):
        tx = Transmitter(rng, identical=False)
        lead = 7 * 8 * CODEWORD + rng.randrange(8 * CODEWORD)
        bits = [rng.randrange(2) for _ in range(lead)] + tx.bits(args.codewords)
        model = SpecSync(3, 3, timeout=2).run(bits)
        if len(model.flip_bits) < 3:
            raise SystemExit(f"carrier {carrier}: the specification's search flips at {model.flip_bits}")
        items = []
        stream(items, 0, bits)
        carriers[carrier] = items
        config[carrier] = (3, 3, 2)
        modulation[carrier] = (3, rate)
        notes.append(("X", carrier, 0, tx.codewords))
        psk8_flips[carrier] = len(model.flip_bits)

    schedule = []
    cursors = {carrier: 0 for carrier in carriers}
    while any(cursors[c] < len(carriers[c]) for c in carriers):
        carrier = rng.choice([c for c in carriers if cursors[c] < len(carriers[c])])
        schedule.append((carrier,) + carriers[carrier][cursors[carrier]])
        cursors[carrier] += 1

    with open(args.stimulus, "w") as handle:
        for carrier in sorted(config):
            hits, misses, timeout = config[carrier]
            handle.write(f"C {carrier} {hits} {misses} {timeout}\n")
        for carrier, (mod, rate) in sorted(modulation.items()):
            handle.write(f"M {carrier} {mod} {rate} 0\n")
        for carrier, kind, epoch, value, mark in schedule:
            handle.write(f"{kind} {carrier} {epoch} {value} {mark}\n")
    with open(args.expected, "w") as handle:
        for _, carrier, epoch, words in notes:
            for word in words:
                handle.write(f"{carrier} {epoch} {word.hex()}\n")
        for (carrier, epoch), words in spoils.items():
            handle.write(f"! {carrier} {epoch} " + " ".join(str(w) for w in words) + "\n")
        handle.write(f"# noise {args.noise_bits} timeout {config[3][2]}"
                     f" double_slips {double_slips} noise_flips {noise_flips}"
                     f" timeout_flips {timeout_flips}"
                     f" psk8_flips_12 {psk8_flips[12]} psk8_flips_13 {psk8_flips[13]}\n")


def check(args):
    expected = {}
    meta = {}
    spoils = {}
    bounds = []
    starts = []
    flip_rows = []
    with open(args.expected) as handle:
        for line in handle:
            if line.startswith("P"):
                fields = [int(x) for x in line.split()[1:]]
                flip_rows.append(fields[:4] + [fields[4:], []])
                continue
            if line.startswith("K"):
                fields = [int(x) for x in line.split()[1:]]
                flip_rows[-1][5] = fields[1:]
                continue
            if line.startswith("G"):
                starts.append([int(x) for x in line.split()[2:]])
                continue
            if line.startswith("B"):
                bounds.append([int(x) for x in line.split()[1:]])
                continue
            if line.startswith("!"):
                fields = [int(x) for x in line.split()[1:]]
                spoils[(fields[0], fields[1])] = set(fields[2:])
                continue
            if line.startswith("#"):
                fields = line.split()
                meta = {fields[i]: int(fields[i + 1]) for i in range(1, len(fields), 2)}
                continue
            carrier, epoch, word = line.split()
            expected.setdefault((int(carrier), int(epoch)), []).append(bytes.fromhex(word))
    delivered = {}
    leaving = {}
    locks = {}
    falls = {}
    flips = {}
    events = {}
    current_epoch = {}
    slip_marks = []
    resets = 0
    stale_after_restart = 0
    with open(args.results) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "D":
                key = (int(fields[1]), int(fields[2]))
                first, value = int(fields[3]), int(fields[4], 16)
                if key[0] in current_epoch and key[1] != current_epoch[key[0]]:
                    # The output buffer may still hold bytes of the old epoch
                    stale_after_restart += 1
                    continue
                words = delivered.setdefault(key, [])
                if first:
                    words.append(bytearray())
                if not words:
                    fail(f"carrier {key[0]} byte before any first flag")
                words[-1].append(value)
                leaving.setdefault(key, {})[len(words) - 1] = int(fields[5])
            elif fields[0] == "L":
                locks.setdefault(int(fields[1]), []).append(int(fields[2]))
            elif fields[0] == "F":
                falls.setdefault(int(fields[1]), []).append(int(fields[2]))
            elif fields[0] == "P":
                flips.setdefault(int(fields[1]), []).append(int(fields[2]))
            elif fields[0] == "E":
                events[int(fields[1])] = [int(x) for x in fields[2:]]
            elif fields[0] == "R":
                current_epoch[int(fields[1])] = int(fields[2])
            elif fields[0] == "Z":
                # A reset cuts the codeword in delivery short
                for words in delivered.values():
                    if words and len(words[-1]) != CODEWORD:
                        words.pop()
                resets += 1
            elif fields[0] == "S":
                carrier = int(fields[1])
                started = sum(len(v) for k, v in delivered.items() if k[0] == carrier)
                slip_marks.append((carrier, started))

    def tolerate(carrier, number):
        # Codewords that hold bytes sent between an unannounced slip and its detection
        return any(carrier == c and n - 2 <= number <= n + FILL + 1 for c, n in slip_marks)

    def segments(key):
        """Delivered codewords in runs of consecutive transmitted codewords."""
        words = delivered.get(key, [])
        reference = expected[key]
        runs = 0
        index = None
        checked = 0
        for number, word in enumerate(words):
            if len(word) != CODEWORD and number != len(words) - 1:
                fail(f"carrier {key[0]} codeword {number} has {len(word)} bytes")
            if len(word) != CODEWORD:
                continue
            if index is not None and index < len(reference) and word == reference[index]:
                index += 1
                checked += 1
                continue
            if index is not None and tolerate(key[0], number):
                index += 1
                continue
            # Bytes between a re-resolution and the sync that settles it
            if index is not None and index in spoils.get(key, ()):
                index += 1
                continue
            # A new run starts after a fresh lock. Delivery cannot start before
            # the first group start after the stream begins, which also settles
            # the choice among equal codewords of an identical payload.
            matches = [k for k in range(GROUP, len(reference)) if reference[k] == word]
            if not matches or (index is not None and matches[-1] < index):
                fail(f"carrier {key[0]} codeword {number} matches no transmitted codeword")
            later = [k for k in matches if index is None or k >= index]
            index = later[0] + 1
            runs += 1
            checked += 1
        return runs, checked, index

    report = []
    if "flip" in meta:
        check_flip(expected, flip_rows, locks, flips, delivered, events)
        return
    if "false_lock" in meta:
        paired = {key: [(word, leaving[key][number]) for number, word in enumerate(words)]
                  for key, words in delivered.items()}
        check_false_lock(expected, flip_rows, starts, locks, falls, flips, paired, events)
        return
    if "bounds" in meta:
        paired = {key: [(word, leaving[key][number]) for number, word in enumerate(words)]
                  for key, words in delivered.items()}
        check_bounds(expected, bounds, paired, locks, events)
        return
    if "stall" in meta:
        for carrier in (0, 1):
            runs, checked, last = segments((carrier, 0))
            total = len(expected[(carrier, 0)])
            if runs != 1 or checked < 20 or last is None or last < total - FILL - 1:
                fail(f"carrier {carrier} runs {runs}, codewords {checked}, last {last}")
            if events.get(carrier, [0, 0, 0])[:3] != [0, 0, 0]:
                fail(f"carrier {carrier} events {events.get(carrier)}")
            report.append(f"c{carrier}:{checked}")
        print("TEST PASSED framer stall: codewords checked " + " ".join(report))
        return
    if "scenario" in meta:
        if resets != 1:
            fail("the reset never happened")
        for carrier in (0, 1):
            runs, checked, last = segments((carrier, 0))
            total = len(expected[(carrier, 0)])
            if runs != 2 or checked < 30 or last is None or last < total - FILL - 1:
                fail(f"carrier {carrier} runs {runs}, codewords {checked}, last {last}")
            if events.get(carrier, [0, 0, 0])[:3] != [0, 0, 0]:
                fail(f"carrier {carrier} events {events.get(carrier)}")
            report.append(f"c{carrier}:{checked}")
        print("TEST PASSED framer reset: codewords checked " + " ".join(report))
        return
    # Carrier, epoch, runs allowed, least codewords compared
    cases = [(0, 0, 1, 40), (1, 0, 1, 28), (2, 0, 2, 12), (3, 1, 1, 20), (3, 2, 1, 20),
             (4, 0, 1, 40), (5, 0, 1, 40), (6, 0, 1, 40), (7, 0, 1, 25), (8, 0, 1, 20),
             (9, 0, 1, 40), (10, 0, 1, 30), (11, 0, 1, 40), (12, 0, 1, 40), (13, 0, 1, 40)]
    for carrier, epoch, runs_allowed, least in cases:
        runs, checked, last = segments((carrier, epoch))
        if runs == 0 or runs > runs_allowed:
            fail(f"carrier {carrier} delivered {runs} runs, expected 1 to {runs_allowed}")
        total = len(expected[(carrier, epoch)])
        # With identical packets a codeword's number is known only modulo 8,
        # so that carrier is held to the count of codewords instead
        ended = last is not None and (carrier == 1 or last >= total - FILL - 1)
        if checked < least or not ended:
            fail(f"carrier {carrier} delivered {checked} of {total} codewords, last {last}")
        report.append(f"c{carrier}e{epoch}:{checked}")
    # Event totals per carrier: losses, slips, flips
    for carrier, wanted in ((0, [0, 0, 0]), (1, [0, 1, 0]), (2, [1, 0, 0]),
                            (3, [0, 0, meta["noise_flips"]]), (4, [0, 1, 0]),
                            (5, [0, 0, 0]), (6, [0, 0, 0]), (7, [0, 1, 0]),
                            (8, [0, 0, 0]), (9, [0, 0, 0]),
                            (10, [0, meta["double_slips"], 0]),
                            (11, [0, 0, meta["timeout_flips"]]),
                            (12, [0, 0, meta["psk8_flips_12"]]),
                            (13, [0, 0, meta["psk8_flips_13"]])):
        got = events.get(carrier, [0, 0, 0, 0])[:3]
        if got != wanted:
            fail(f"carrier {carrier} losses, slips, flips {got}, expected {wanted}")
    if (3, 0) in delivered:
        fail("carrier 3 delivered noise")
    if stale_after_restart > 3:
        fail(f"{stale_after_restart} bytes of an old epoch after a restart")
    print("TEST PASSED framer: codewords checked " + " ".join(report))


def fail(reason):
    print(f"TEST FAILED {reason}")
    raise SystemExit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--codewords", type=int, default=72)
    parser.add_argument("--noise-bits", type=int, default=30000)
    parser.add_argument("--scenario", choices=["main", "reset", "bounds", "flip", "stall", "false_lock"], default="main")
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
