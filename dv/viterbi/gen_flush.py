# ============================================================================
# gen_flush.py : Viterbi burst stimulus and expected bits
# ============================================================================

import argparse
import os
import sys

import numpy as np

import gen_decode
import viterbi_model as vm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import svk_burst_tx as tx  # noqa: E402
import svk_framing as fr  # noqa: E402

RATES = list(fr.PUNCTURE_ORDERS)
TERMINATION_STEPS = 6
# information bits of the shortest burst, one codeword
SHORTEST_INFO = fr.CODEWORD_BYTES * 8


# ----------------------------------------------------------------------------
# Transmitter
# ----------------------------------------------------------------------------
def terminated_code_bits(info, rate):
    """Encoder from state 0, six zeros and the zeros that complete the last
    puncturing period. Returns the code bits and the trellis input bits."""
    completion = -(info.size + TERMINATION_STEPS) % fr.PUNCTURE_STEPS[rate]
    inputs = np.concatenate([info, np.zeros(TERMINATION_STEPS + completion, dtype=np.uint8)])
    x, y = fr.conv_encode(inputs)
    return fr.puncture(x, y, rate), inputs


def packet_burst(rng, packets, rate):
    """Code bits and trellis inputs of a burst of whole packets."""
    stream = tx.burst_codewords(fr.make_packets(packets, rng))
    code, inputs = terminated_code_bits(fr.bytes_to_bits(stream), rate)
    if not np.array_equal(code, tx.burst_code_bits(stream, rate)):
        print("TEST FAILED terminated code bits differ from the burst transmitter's")
        sys.exit(1)
    return code, inputs


def length_burst(rng, rate, flush_steps):
    """Random information bits, as many as give a last block of flush_steps."""
    period = fr.PUNCTURE_STEPS[rate]
    for info in range(SHORTEST_INFO, SHORTEST_INFO + vm.BLOCK_STEPS * period + 1):
        total = info + TERMINATION_STEPS + (-(info + TERMINATION_STEPS) % period)
        if (total - 1) % vm.BLOCK_STEPS + 1 == flush_steps:
            bits = rng.integers(0, 2, info).astype(np.uint8)
            return terminated_code_bits(bits, rate)
    raise ValueError("no burst of rate %s ends in a block of %d steps" % (rate, flush_steps))


# ----------------------------------------------------------------------------
# Channel and soft values
# ----------------------------------------------------------------------------
def soft_values(rng, code, rate, ebn0_db, soft_width):
    sigma = 0.0
    if ebn0_db is not None:
        code_rate = fr.CODE_RATE_VALUE[rate]
        sigma = np.sqrt(1.0 / (2.0 * code_rate * 10 ** (ebn0_db / 10.0)))
    received = 1.0 - 2.0 * code.astype(np.float64) + sigma * rng.standard_normal(code.size)
    return vm.quantize(received, 2.0 / (1 << (soft_width - 1)), soft_width)


def burst_items(values, rate):
    """(value, position, change, start, last) from code bit 0 to B - 1."""
    length = len(fr.PUNCTURE_ORDERS[rate])
    last = len(values) - 1
    return [(int(v), i % length, 0, int(i == 0), int(i == last)) for i, v in enumerate(values)]


class Burst:
    """One burst with the bits that the decoder must release for it."""

    def __init__(self, rng, code, inputs, rate, soft_width, ebn0_db=None, exact=False, tries=20):
        for _ in range(tries):
            values = soft_values(rng, code, rate, ebn0_db, soft_width)
            self.items = burst_items(values, rate)
            steps = vm.assemble_steps([item[:3] for item in self.items], rate)
            if len(steps) != inputs.size:
                print("TEST FAILED %d trellis steps from %d inputs" % (len(steps), inputs.size))
                sys.exit(1)
            decoded = np.array([b for b, _ in vm.decode_burst_bitexact(steps, soft_width)])
            self.channel_errors = int(np.sum((values < 0) != (code == 1)))
            self.residual = int(np.sum(decoded != inputs))
            if exact or self.residual == 0:
                break
        if not exact and self.residual != 0:
            print("TEST FAILED noise at %.1f dB not corrected by the model in %d draws" % (ebn0_db, tries))
            sys.exit(1)
        bits = decoded if exact else inputs
        self.steps = inputs.size
        self.expected = [(int(b), 0, int(k == 0), int(k == inputs.size - 1)) for k, b in enumerate(bits)]


# ----------------------------------------------------------------------------
# Scenarios: per carrier, a rate, a burst flag and generations of segments
# ----------------------------------------------------------------------------
def continuous(rng, rate, steps, soft_width, noisy):
    items, _ = gen_decode.carrier_items(rng, rate, steps, 3.0 if noisy else 12.0, soft_width,
                                        changes=0, jump=False)
    decoded = vm.decode_bitexact(vm.assemble_steps(items, rate), soft_width)
    return [(v, p, c, 0, 0) for v, p, c in items], [(b, t, 0, 0) for b, t in decoded]


def scenario_mixed(rng, args):
    """Every rate with 1, 3 and 16 packets, noise, continuous carriers beside,
    a restart with a flush pending."""
    plan = {}
    carrier = 0
    for index, rate in enumerate(RATES):
        clean = [Burst(rng, *packet_burst(rng, packets, rate), rate, args.soft_width)
                 for packets in (1, 16, 3)]
        plan[carrier] = (rate, True, [clean])
        noisy = [Burst(rng, *packet_burst(rng, packets, rate), rate, args.soft_width, ebn0_db=args.ebn0)
                 for packets in (3, 1)]
        plan[carrier + 1] = (rate, True, [noisy])
        carrier += 2
        if carrier >= args.carriers:
            break
    if carrier + 1 < args.carriers:
        # flush pending at the restart, then two bursts of the next epoch
        rate = RATES[3]
        cut = [Burst(rng, *packet_burst(rng, packets, rate), rate, args.soft_width) for packets in (1, 1)]
        after = [Burst(rng, *packet_burst(rng, packets, rate), rate, args.soft_width) for packets in (1, 3)]
        plan[carrier] = (rate, True, [cut, after])
        carrier += 1
    for rate in RATES[:args.carriers - carrier]:
        plan[carrier] = (rate, False, [("continuous", continuous(rng, rate, 6000, args.soft_width, False))])
        carrier += 1
    return plan


def scenario_sweep(rng, args):
    """Last blocks of every length from 1 to 128 that the rate allows."""
    plan = {}
    lengths = list(range(1, vm.BLOCK_STEPS + 1))
    for carrier in range(args.carriers):
        rate = args.rates[carrier % len(args.rates)]
        period = fr.PUNCTURE_STEPS[rate]
        # rate 2/3 has an even number of steps, so only even last blocks
        mine = [n for n in lengths[carrier // len(args.rates)::max(1, args.carriers // len(args.rates))]
                if period % 2 or n % 2 == 0]
        bursts = [Burst(rng, *length_burst(rng, rate, n), rate, args.soft_width,
                        ebn0_db=args.ebn0, exact=args.exact) for n in mine]
        plan[carrier] = (rate, True, [bursts])
    return plan


def scenario_packets(rng, args):
    """Bursts of args.packets packets back to back, as many as args.bursts,
    and with --lead as many as the other carriers together on carrier 0."""
    plan = {}
    for carrier in range(args.carriers):
        rate = args.rates[carrier % len(args.rates)]
        count = args.bursts * (args.carriers - 1) if args.lead and carrier == 0 else args.bursts
        bursts = [Burst(rng, *packet_burst(rng, args.packets, rate), rate, args.soft_width,
                        ebn0_db=args.ebn0, exact=args.exact) for _ in range(count)]
        plan[carrier] = (rate, True, [bursts])
    return plan


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def write_files(rng, plan, args):
    streams = {}
    restart_after = {}
    with open(args.expected, "w") as f:
        for carrier, (rate, burst, generations) in sorted(plan.items()):
            streams[carrier] = []
            for generation, segment in enumerate(generations):
                items = []
                if segment and segment[0] == "continuous":
                    items, expected = segment[1]
                else:
                    expected = []
                    for one in segment:
                        items.extend(one.items)
                        expected.extend(one.expected)
                for bit in expected:
                    f.write("%d %d %d %d %d %d\n" % ((carrier, generation) + bit))
                streams[carrier].append(items)
            if len(generations) > 1:
                restart_after[carrier] = True

    with open(args.stimulus, "w") as f:
        for carrier, (rate, burst, _) in sorted(plan.items()):
            f.write("0 %d %d %d 0\n" % (carrier, fr.CODE_RATE_INDEX[rate], int(burst)))
        cursor = {carrier: [0, 0] for carrier in streams}
        live = sorted(streams)
        turn = 0
        while live:
            if args.lead:
                others = [k for k in live if k != 0]
                carrier = 0 if 0 in live and (turn % 2 == 0 or not others) else others[(turn // 2) % len(others)]
                turn += 1
            else:
                carrier = live[rng.integers(0, len(live))]
            generation, index = cursor[carrier]
            if index == len(streams[carrier][generation]):
                if generation + 1 < len(streams[carrier]):
                    # a restart in the clocks that the last block waits in
                    f.write("5 %d 0 0 0\n" % carrier)
                    cursor[carrier] = [generation + 1, 0]
                else:
                    live.remove(carrier)
                continue
            value, position, change, start, last = streams[carrier][generation][index]
            f.write("1 %d %d %d %d %d %d\n" % (carrier, position, value, change, start, last))
            cursor[carrier][1] = index + 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", choices=("mixed", "sweep", "packets"), required=True)
    parser.add_argument("--carriers", type=int, default=16)
    parser.add_argument("--soft-width", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rates", default=",".join(RATES))
    parser.add_argument("--packets", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=3)
    parser.add_argument("--ebn0", type=float, default=None, help="Eb/N0 in dB, none for a clean channel")
    parser.add_argument("--exact", action="store_true",
                        help="expected bits from the bit-exact model, for noise it does not correct")
    parser.add_argument("--lead", action="store_true", help="carrier 0 takes every other code bit")
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    args = parser.parse_args()
    args.rates = args.rates.split(",")
    if args.ebn0 is None and args.scenario == "mixed":
        args.ebn0 = 6.5
    rng = np.random.default_rng(args.seed)
    plan = {"mixed": scenario_mixed, "sweep": scenario_sweep, "packets": scenario_packets}[args.scenario](rng, args)
    write_files(rng, plan, args)

    bursts = [one for _, burst, gens in plan.values() if burst for seg in gens for one in seg]
    lasts = sorted({(one.steps - 1) % vm.BLOCK_STEPS + 1 for one in bursts})
    errors = sum(one.channel_errors for one in bursts)
    residual = sum(one.residual for one in bursts)
    print("generated %d carriers, %d bursts, %d steps, last blocks of %d lengths (%d to %d), "
          "%d channel errors, %d left by the model"
          % (len(plan), len(bursts), sum(one.steps for one in bursts), len(lasts), lasts[0], lasts[-1],
             errors, residual))
    if args.ebn0 is not None and errors == 0:
        print("TEST FAILED the noise caused no channel error")
        sys.exit(1)
    if args.exact and residual == 0:
        print("TEST FAILED the model corrected every error, so the run compares nothing beyond the clean runs")
        sys.exit(1)


if __name__ == "__main__":
    main()
