#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cells, area, macros and slack per unit
# ============================================================================
"""Usage: synth_report.py REPORTS_DIR LOGS_DIR TOP OUTPUT

Reads the flow's synth_stat.txt, synth_timing.txt and the Yosys logs and
writes a short summary. Exits non-zero when a section is missing."""

import pathlib
import re
import sys


def fail(reason):
    print("synth report: FAILED " + reason)
    sys.exit(1)


def read_modules(stat_text):
    """Local cells, area, macros and child instances of every module."""
    modules = {}
    local_text = stat_text.split("=== design hierarchy ===")[0]
    parts = re.split(r"^=== (\S+) ===$", local_text, flags=re.M)
    for name, body in zip(parts[1::2], parts[2::2]):
        area = re.search(r"Chip area for (?:top )?module '\\(\S+)': ([0-9.]+)", body)
        cells = re.search(r"^\s+(\d+)\s+\S+ cells$", body, flags=re.M)
        if area is None or cells is None:
            fail("module %s without cell count or area" % name)
        children = {}
        macros = {}
        in_children = False
        for line in body.splitlines():
            fields = line.split()
            if len(fields) == 3 and fields[2] == "submodules":
                in_children = True
                continue
            if in_children and len(fields) == 3 and fields[1] == "-":
                children[fields[2]] = children.get(fields[2], 0) + int(fields[0])
                continue
            in_children = False
            if len(fields) == 3 and re.match(r"fake(ram|regfile)|svk_engine_tap_multiplier", fields[2]):
                macros[fields[2]] = int(fields[0])
        modules[name] = {
            "cells": int(cells.group(1)) - sum(children.values()),
            "area": float(area.group(2)),
            "macros": macros,
            "children": children,
        }
    return modules


def totals(modules, name):
    """Cells, area and macros of a module and everything below it."""
    module = modules.get(name)
    if module is None:
        fail("module %s missing from the statistics" % name)
    cells = module["cells"]
    area = module["area"]
    macros = dict(module["macros"])
    for child, count in module["children"].items():
        child_cells, child_area, child_macros = totals(modules, child)
        cells += count * child_cells
        area += count * child_area
        for macro, number in child_macros.items():
            macros[macro] = macros.get(macro, 0) + count * number
    return cells, area, macros


def unit_name(module):
    """Instance name of a unit from its elaborated module name."""
    return module.split("$")[-1].split(".")[-1] if "$" in module else module


def elapsed(log_path):
    if not log_path.exists():
        fail("missing log %s" % log_path.name)
    match = re.findall(r"Elapsed time: ([0-9:.]+)", log_path.read_text(errors="replace"))
    if not match:
        fail("no elapsed time in %s" % log_path.name)
    seconds = 0.0
    for field in match[-1].split(":"):
        seconds = seconds * 60 + float(field)
    return seconds


def main():
    reports, logs, top, output = sys.argv[1:5]
    reports = pathlib.Path(reports)
    logs = pathlib.Path(logs)
    stat_path = reports / "synth_stat.txt"
    timing_path = reports / "synth_timing.txt"
    for path in (stat_path, timing_path):
        if not path.exists():
            fail("missing %s" % path.name)

    modules = read_modules(stat_path.read_text(errors="replace"))
    if top not in modules:
        fail("top %s missing from the statistics" % top)

    timing = {}
    unit_slack = {}
    for line in timing_path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key == "unit_worst":
            unit, slack, start, end = value.split()
            unit_slack[unit] = (float(slack), start, end)
        else:
            timing[key] = value
    for key in ("worst_slack_ps", "worst_start", "worst_end", "failing_endpoints", "path_limit"):
        if key not in timing:
            fail("timing line %s missing" % key)

    seconds = elapsed(logs / "1_1_yosys_canonicalize.log") + elapsed(logs / "1_2_yosys.log")

    lines = []
    lines.append("Synthesis of %s, slow corner, clock 3,000 ps" % top)
    lines.append("")
    lines.append("%-28s %10s %14s %7s  %s" % ("Unit", "Cells", "Area (um^2)", "Macros",
                                              "Macro types"))
    rows = [("(top-level glue)", modules[top]["cells"], modules[top]["area"],
             modules[top]["macros"])]
    for child, count in sorted(modules[top]["children"].items(), key=lambda item: unit_name(item[0])):
        cells, area, macros = totals(modules, child)
        rows.append((unit_name(child), count * cells, count * area,
                     {macro: count * number for macro, number in macros.items()}))
    for name, cells, area, macros in rows:
        kinds = ", ".join("%d %s" % (number, macro) for macro, number in sorted(macros.items()))
        lines.append("%-28s %10d %14.1f %7d  %s" % (name, cells, area, sum(macros.values()),
                                                    kinds or "-"))
    cells, area, macros = totals(modules, top)
    lines.append("%-28s %10d %14.1f %7d" % ("whole design", cells, area, sum(macros.values())))
    lines.append("")
    lines.append("Worst setup slack on data pins: %s ps" % timing["worst_slack_ps"])
    lines.append("  from %s" % timing["worst_start"])
    lines.append("  to   %s" % timing["worst_end"])
    limit = int(timing["path_limit"])
    failing = int(timing["failing_endpoints"])
    lines.append("Failing data endpoints: %d%s" % (failing,
                                                  " (count capped)" if failing >= limit else ""))
    for unit, (slack, start, end) in sorted(unit_slack.items(), key=lambda item: item[1][0]):
        lines.append("  %-26s %10.1f ps  %s -> %s" % (unit, slack, start, end))
    lines.append("")
    lines.append("Yosys elapsed time: %.0f s" % seconds)

    text = "\n".join(lines) + "\n"
    pathlib.Path(output).write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
