#!/usr/bin/env python3
# ============================================================================
# gate.py : gate copies of one mutant for its proof
# ============================================================================
"""Write the mutated file for each reading that the proof must cover and print
the name of every reading written."""

import argparse
import pathlib
import re
import sys

LOOP_HEADER = re.compile(r"^\s*for \(int (\w+) = [^;]*;[^;]*;[^)]*\) begin\b")


def simulator_reading(lines, index):
    """Rewrite the selects by the loop variable of the loop opened at index.

    Verilator cuts an index to the bits that address the selected range, so an
    index past the range lands inside it, where the language drops the write
    and reads x. Each select by the loop variable is taken modulo that power of
    two, which gives the simulator's element inside the range and leaves the
    language rule for the rest."""
    variable = LOOP_HEADER.match(lines[index]).group(1)
    select = re.compile(r"(?<![\w.$'])([A-Za-z_]\w*(?:\.\w+)*)\[\s*" + variable + r"\s*\]")
    depth = 0
    result = list(lines)
    for number in range(index, len(lines)):
        code = lines[number].partition("//")[0]
        if number > index:
            result[number] = select.sub(
                lambda match: f"{match.group(1)}[({variable}) % (2 ** $clog2($size({match.group(1)})))]",
                lines[number])
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if depth == 0:
            return result
    raise SystemExit(f"gate: no end of the loop opened at line {index + 1}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--file", required=True)
    parser.add_argument("--line", type=int, required=True)
    parser.add_argument("--old", required=True)
    parser.add_argument("--new", required=True)
    parser.add_argument("--out", required=True, help="folder that gets one subfolder per reading")
    arguments = parser.parse_args()

    lines = pathlib.Path(arguments.file).read_text().splitlines(keepends=True)
    index = arguments.line - 1
    if index >= len(lines) or lines[index].strip() != arguments.old:
        print(f"gate: line {arguments.line} of {arguments.file} does not hold the old text", file=sys.stderr)
        return 1
    lines[index] = lines[index].replace(arguments.old, arguments.new, 1)

    readings = {"language": lines}
    if LOOP_HEADER.match(lines[index]):
        readings["simulator"] = simulator_reading(lines, index)

    for name, text in readings.items():
        folder = pathlib.Path(arguments.out) / name
        folder.mkdir(parents=True, exist_ok=True)
        (folder / pathlib.Path(arguments.file).name).write_text("".join(text))
        print(name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
