#!/usr/bin/env python3
# =============================================================================
# svk_acq_tables.py : writes the acquisition twiddle table
# =============================================================================
"""Writes rtl/acq/svk_acq_table_pkg.sv, the quarter-wave sine table of the
FFT twiddles: round(32768 sin(2 pi j / 1024)) for j = 0 to 255, and the
quarter-wave end value for j = 256, clamped to 32767."""

import math
import os

ENTRIES = 256
SCALE = 32768


def main():
    values = [min(math.floor(SCALE * math.sin(2 * math.pi * j / 1024) + 0.5), SCALE - 1)
              for j in range(ENTRIES + 1)]
    lines = [
        "// " + "=" * 76,
        "// svk_acq_table_pkg.sv : FFT twiddle table, written by svk_acq_tables.py",
        "// " + "=" * 76,
        "",
        "package svk_acq_table_pkg;",
        "",
        f"  localparam int unsigned TABLE_ENTRIES = {ENTRIES};",
        "",
        f"  localparam logic [15:0] SINE_QUARTER = 16'd{values[ENTRIES]};",
        "",
        "  localparam logic [15:0] SINE_TABLE[TABLE_ENTRIES] = '{",
    ]
    lines += [f"      16'd{value}," for value in values[:ENTRIES - 1]]
    lines += [f"      16'd{values[ENTRIES - 1]}", "  };", "", "endpackage", ""]
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "svk_acq_table_pkg.sv")
    with open(path, "w") as output:
        output.write("\n".join(lines))


if __name__ == "__main__":
    main()
