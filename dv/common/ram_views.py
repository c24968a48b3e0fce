# =============================================================================
# ram_views.py : compares the RAM wrapper views and their macro choice
# =============================================================================
"""Usage: ram_views.py FLOP_TRACE MACRO_TRACE MACRO_LOG

Passes when both views read back identical data and every macro-mapped shape
uses the tiling that the mapping rule of doc/architecture/memories.rst picks."""

import sys

FLOP_LIMIT_BITS = 4096

# name, depth, width, LEF outline in um
SINGLE_PORT = [
    ("fakeram7_128x64", 128, 64, 16.720, 21.600),
    ("fakeram7_2048x39", 2048, 39, 20.330, 166.600),
    ("fakeram7_256x256", 256, 256, 33.250, 84.000),
    ("fakeram7_256x32", 256, 32, 8.360, 42.000),
    ("fakeram7_256x34", 256, 34, 8.930, 42.000),
    ("fakeram7_64x21", 64, 21, 5.510, 11.200),
    ("fakeram7_64x25", 64, 25, 13.110, 6.000),
    ("fakeram7_64x256", 64, 256, 33.250, 46.800),
    ("fakeram7_64x28", 64, 28, 14.630, 6.000),
    ("fakeram_256x128", 256, 128, 16.720, 84.000),
    ("fakeram_256x64", 256, 64, 16.720, 42.000),
    ("fakeram_32x46", 32, 46, 6.080, 11.200),
    ("fakeram_512x8", 512, 8, 4.180, 42.000),
    ("fakeram_64x20", 64, 20, 5.320, 11.200),
    ("fakeram_64x22", 64, 22, 5.890, 11.200),
]
TWO_PORT = [
    ("fakeregfile_128x64", 128, 64, 8.360, 33.600),
    ("fakeregfile_64x64", 64, 64, 8.360, 28.000),
    ("fakeregfile_32x46", 32, 46, 6.080, 16.800),
]


def footprint(macro):
    _, _, _, outline_x, outline_y = macro
    return (round(outline_x * 1000) + 4000) * (round(outline_y * 1000) + 4000) // 1000


def part_cost(macros, depth, width, choice):
    """Footprint and macro count of one part; choice is type * 8 + log2 fold."""
    index, fold_bits = divmod(choice, 8)
    _, macro_depth, macro_width, _, _ = macros[index]
    words = -(-depth // (1 << fold_bits))
    tiles = -(-words // macro_depth) * -(-(width << fold_bits) // macro_width)
    return tiles * footprint(macros[index]), tiles


def best_choice(macros, depth, width, fold_limit_bits):
    best = 0
    for index, macro in enumerate(macros):
        for fold_bits in range(fold_limit_bits + 1):
            choice = index * 8 + fold_bits
            if fold_bits and (width << fold_bits) > macro[2]:
                continue
            if part_cost(macros, depth, width, choice) < part_cost(macros, depth, width, best):
                best = choice
    return best


def choose(macros, depth, width, fold_limit_bits):
    """(main width, main choice, rest choice) by the rule of memories.rst."""
    single = best_choice(macros, depth, width, fold_limit_bits)
    best = (part_cost(macros, depth, width, single), (width, single, 0))
    for index, macro in enumerate(macros):
        main = width // macro[2] * macro[2]
        rest = width - main
        if main == 0 or rest == 0:
            continue
        rest_choice = best_choice(macros, depth, rest, fold_limit_bits)
        main_cost = part_cost(macros, depth, main, index * 8)
        rest_cost = part_cost(macros, depth, rest, rest_choice)
        cost = (main_cost[0] + rest_cost[0], main_cost[1] + rest_cost[1])
        if cost < best[0]:
            best = (cost, (main, index * 8, rest_choice))
    return best[1]


def describe(macros, depth, width, mapping):
    main, main_choice, rest_choice = mapping
    parts = [(main, main_choice)] + ([(width - main, rest_choice)] if main != width else [])
    text = []
    for part_width, choice in parts:
        index, fold_bits = divmod(choice, 8)
        tiles = part_cost(macros, depth, part_width, choice)[1]
        text.append("%d bits on %d %s, fold %d" % (part_width, tiles, macros[index][0],
                                                     1 << fold_bits))
    return "; ".join(text)


def fail(reason):
    print("TEST FAILED " + reason)
    sys.exit(1)


def main():
    flop_trace, macro_trace, macro_log = sys.argv[1:4]
    with open(flop_trace, encoding="ascii") as handle:
        flop = sorted(handle.read().splitlines())
    with open(macro_trace, encoding="ascii") as handle:
        macro = sorted(handle.read().splitlines())
    if not flop:
        fail("empty trace")
    if flop != macro:
        for index, (left, right) in enumerate(zip(flop, macro)):
            if left != right:
                fail("views differ: '%s' against '%s'" % (left, right))
        fail("views differ in length, %d against %d reads" % (len(flop), len(macro)))
    print("ram: %d checked reads identical in both views" % len(flop))

    shapes = set()
    for line in flop:
        fields = line.split()
        shapes.add((fields[0], int(fields[1]), int(fields[2])))
    reported = {}
    with open(macro_log, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if fields[:1] == ["shape"]:
                reported[(fields[1], int(fields[2]), int(fields[3]))] = tuple(
                    int(fields[index]) for index in (5, 6, 7))
    for kind, depth, width in sorted(shapes):
        forced = kind.endswith("-forced")
        if depth * width <= FLOP_LIMIT_BITS and not forced:
            if (kind, depth, width) in reported:
                fail("%s %dx%d mapped to macros" % (kind, depth, width))
            print("ram: %s %dx%d stays in flops" % (kind, depth, width))
            continue
        two_port = kind.startswith("1r1w")
        macros = TWO_PORT if two_port else SINGLE_PORT
        expected = choose(macros, depth, width, 6 if two_port else 0)
        if reported.get((kind, depth, width)) != expected:
            fail("%s %dx%d tiled as %s, rule gives %s" % (kind, depth, width,
                                                         reported.get((kind, depth, width)),
                                                         expected))
        print("ram: %s %dx%d: %s" % (kind, depth, width, describe(macros, depth, width, expected)))
    print("TEST PASSED common_ram")


if __name__ == "__main__":
    main()
