#!/usr/bin/env python3
# ============================================================================
# top_report.py : full-build slack from the unit-model timing log
# ============================================================================
"""Usage: top_report.py TIMING_LOG UNIT_COUNT OUTPUT

Reads the OpenSTA log of top_timing.tcl and writes a short summary. Exits
non-zero when a section or figure is missing or the figures disagree."""

import pathlib
import re
import sys

SECTIONS = ("instances", "check_setup", "unconstrained", "worst_slack", "endpoints", "worst_path",
            "end")


def fail(reason):
    print("top report: FAILED " + reason)
    sys.exit(1)


def split_sections(text):
    parts = re.split(r"^=== section (\S+)$", text, flags=re.M)
    sections = {}
    for name, body in zip(parts[1::2], parts[2::2]):
        sections[name] = body
    for name in SECTIONS:
        if name not in sections:
            fail("section %s missing" % name)
    if re.search(r"^Error", text, flags=re.M):
        fail("OpenSTA reported an error")
    return sections


def number(pattern, text, what):
    match = re.search(pattern, text, flags=re.M)
    if match is None:
        fail("%s missing" % what)
    return float(match.group(1))


def main():
    log_path, unit_count, output = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    path = pathlib.Path(log_path)
    if not path.exists():
        fail("missing %s" % path.name)
    sections = split_sections(path.read_text(errors="replace"))

    # Units and their models
    instances = re.findall(r"^instance (\S+) (\S+)$", sections["instances"], flags=re.M)
    if len(instances) != unit_count:
        fail("%d unit instances linked to models, expected %d" % (len(instances), unit_count))

    # Unconstrained endpoints are accepted only behind a model pin without arcs
    setup_text = sections["check_setup"]
    count = re.search(r"There (?:are|is) (\d+) unconstrained endpoints?", setup_text)
    unconstrained = re.findall(r"^unconstrained (\S+) driver (\S+) arcs (\d+)$",
                               sections["unconstrained"], flags=re.M)
    if len(unconstrained) != (int(count.group(1)) if count else 0):
        fail("%d unconstrained endpoints traced, check_setup gives %s"
             % (len(unconstrained), count.group(1) if count else "none"))
    for endpoint, driver, arcs in unconstrained:
        if driver == "none" or int(arcs) != 0:
            fail("unconstrained endpoint %s behind %s with %s arcs" % (endpoint, driver, arcs))
    other_warnings = [line.strip() for line in setup_text.splitlines()
                      if line.strip().startswith("Warning") and "unconstrained endpoint" not in line]
    drivers = {}
    for endpoint, driver, arcs in unconstrained:
        bus = re.sub(r"\[\d+\]$", "", driver)
        drivers[bus] = drivers.get(bus, 0) + 1

    # Worst slack, three ways
    worst = number(r"^worst slack(?: max)? (-?[0-9.]+)", sections["worst_slack"], "worst slack")
    tns = number(r"^tns(?: max)? (-?[0-9.]+)", sections["worst_slack"], "total negative slack")
    failing = int(number(r"^failing_endpoints (\d+)", sections["worst_slack"],
                         "failing endpoint count"))
    path_text = sections["worst_path"]
    start = re.search(r"^Startpoint: (\S+)", path_text, flags=re.M)
    arrival_part = path_text.split("data arrival time")[0]
    end_pins = re.findall(r"\s(\S+) \([^)]*\)$", arrival_part, flags=re.M)
    if start is None or not end_pins:
        fail("worst path without startpoint or endpoint")
    end_pin = end_pins[-1]
    path_slack = number(r"^\s*(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)", path_text,
                        "slack of the worst path")
    arrival = number(r"^\s*(-?[0-9.]+)\s+data arrival time", path_text, "data arrival time")
    required = number(r"^\s*(-?[0-9.]+)\s+data required time", path_text, "data required time")
    if abs(path_slack - worst) > 0.15:
        fail("worst slack %.1f ps and worst path slack %.1f ps disagree" % (worst, path_slack))
    if abs(required - arrival - path_slack) > 0.25:
        fail("worst path slack %.1f ps is not required minus arrival" % path_slack)
    if (worst < 0) != (failing > 0):
        fail("worst slack %.1f ps with %d failing endpoints" % (worst, failing))
    endpoints = re.findall(r"^(\S+)(?: \([^)]*\))?\s+-?[0-9.]+\s+-?[0-9.]+\s+(-?[0-9.]+) "
                           r"\((?:MET|VIOLATED)\)$", sections["endpoints"], flags=re.M)
    if not endpoints:
        fail("endpoint table empty")

    lines = []
    lines.append("Full build timed from unit models, slow corner, clock 3,000 ps")
    lines.append("")
    lines.append("%-20s %s" % ("Instance", "Model"))
    for instance, model in instances:
        lines.append("%-20s %s" % (instance, model))
    lines.append("")
    lines.append("Worst setup slack: %.1f ps (arrival %.1f ps, required %.1f ps)"
                 % (worst, arrival, required))
    lines.append("  from %s" % start.group(1))
    lines.append("  to   %s" % end_pin)
    lines.append("Total negative slack: %.1f ps" % tns)
    lines.append("Failing endpoints: %d" % failing)
    lines.append("")
    lines.append("%-56s %10s" % ("Worst endpoints", "Slack (ps)"))
    for endpoint, slack in endpoints:
        lines.append("%-56s %10s" % (endpoint, slack))
    lines.append("")
    lines.append("Unconstrained endpoints: %d, each behind a model output without arcs"
                 % len(unconstrained))
    for bus, pins in sorted(drivers.items()):
        lines.append("  %-54s %4d" % (bus, pins))
    if other_warnings:
        fail("check_setup: " + "; ".join(other_warnings))

    text = "\n".join(lines) + "\n"
    pathlib.Path(output).write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
