#!/usr/bin/env python3
"""Stimulus and expected packets for the RS decoder unit test."""
import argparse
import random

import reedsolo

CODEWORD = 204
PACKET = 188
SHORTENING = 255 - CODEWORD


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--carriers", type=int, default=6)
    parser.add_argument("--codewords", type=int, default=40)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    codec = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2)

    def draw_errors():
        roll = rng.random()
        if roll < 0.70:
            return rng.randint(0, 8)
        if roll < 0.78:
            return 8
        return rng.randint(9, 20)

    def make_codeword(index, sweep=None):
        packet = bytearray(rng.randrange(256) for _ in range(PACKET))
        packet[0] = 0xB8 if index % 8 == 0 else 0x47
        codeword = bytes(codec.encode(bytes(SHORTENING) + bytes(packet)))[SHORTENING:]
        received = bytearray(codeword)
        count = draw_errors()
        style = rng.random()
        if sweep is not None:
            # Every position in turn, with up to seven random partners
            partners = [p for p in range(CODEWORD) if p != sweep]
            positions = [sweep] + rng.sample(partners, rng.randint(0, 7))
        elif style < 0.1 and count <= 16:
            positions = rng.sample(range(PACKET, CODEWORD), count)
        elif style < 0.2 and count >= 1:
            positions = [0] + rng.sample(range(1, CODEWORD), count - 1)
        else:
            positions = rng.sample(range(CODEWORD), count)
        for position in positions:
            received[position] ^= rng.randrange(1, 256)
        try:
            _, decoded, errata = codec.decode(bytes(SHORTENING) + bytes(received))
            decoded = bytes(decoded)
            # A correction in the unsent zero prefix is a failure of the shortened code
            correctable = all(position >= SHORTENING for position in errata)
            decoded = decoded[SHORTENING:]
            corrected = len(errata)
        except reedsolo.ReedSolomonError:
            correctable = False
        if count <= 8:
            assert correctable and decoded == codeword
        if correctable:
            out = bytearray(decoded[:PACKET])
            flag = 0
        else:
            out = bytearray(received[:PACKET])
            flag = 1
            corrected = 0
        out[0] = 0x47
        return received, flag, corrected, out

    # Per-carrier codeword lists, then a byte-interleaved schedule. Carrier 0
    # sends a back-to-back burst and restarts while the burst is still queued;
    # carrier 1 restarts half way through a codeword.
    burst_carrier = 0
    burst_codewords = 8
    restarts = {burst_carrier: (burst_codewords, False), 1: (args.codewords // 2, True)}
    streams = []
    expected = []
    for carrier in range(args.carriers):
        items = []
        epoch = 0
        sweeping = carrier == args.carriers - 1
        for index in range(CODEWORD if sweeping else args.codewords):
            if carrier in restarts and index == restarts[carrier][0]:
                if restarts[carrier][1]:
                    received, _, _, _ = make_codeword(index)
                    for position in range(CODEWORD // 2):
                        items.append(("B", carrier, epoch, int(position == 0), received[position]))
                items.append(("R", carrier, 0, 0, 0))
                epoch = (epoch + 1) % 4
            if carrier == 2 and index % 10 == 5:
                # A codeword cut short, as after a sync loss, then stray bytes
                received, _, _, _ = make_codeword(index)
                for position in range(rng.randrange(1, CODEWORD)):
                    items.append(("B", carrier, epoch, int(position == 0), received[position]))
            if carrier == 3 and index % 10 == 5:
                for _ in range(rng.randrange(1, 30)):
                    items.append(("B", carrier, epoch, 0, rng.randrange(256)))
            received, flag, corrected, out = make_codeword(index, index if sweeping else None)
            for position in range(CODEWORD):
                items.append(("B", carrier, epoch, int(position == 0), received[position]))
            expected.append((carrier, epoch, flag, corrected, out))
        streams.append(items)

    schedule = []
    cursors = [0] * args.carriers
    burst = CODEWORD * burst_codewords + 1
    schedule.extend(streams[burst_carrier][:burst])
    cursors[burst_carrier] = burst
    while any(cursors[c] < len(streams[c]) for c in range(args.carriers)):
        carrier = rng.randrange(args.carriers)
        if cursors[carrier] < len(streams[carrier]):
            schedule.append(streams[carrier][cursors[carrier]])
            cursors[carrier] += 1

    with open(args.stimulus, "w") as handle:
        for kind, carrier, epoch, first, data in schedule:
            handle.write(f"{kind} {carrier} {epoch} {first} {data:02x}\n")
    with open(args.expected, "w") as handle:
        for carrier, epoch, flag, corrected, out in expected:
            handle.write(f"{carrier} {epoch} {flag} {corrected} {out.hex()}\n")


if __name__ == "__main__":
    main()
