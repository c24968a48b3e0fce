#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge and judge the coverage of a test run
# ============================================================================
"""Merges the coverage files that the listed tests left in BUILD/coverage with
verilator_coverage, after the exclusions of dv/coverage/exclusions.txt, and
fails when a figure is below its target or a part of the report is missing."""

import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
KNOWN = ROOT / "dv/known_failures.txt"
TARGETS = {"line": 90.0, "branch": 90.0}
SECTIONS = ["Tests", "Exclusions", "Line and branch", "Files", "Cover points", "Verdict"]

# Only the design is measured, and cover points come from every project file
DESIGN = re.compile(r"rtl/(?!checkers/|lint/)")
PROJECT = re.compile(r"(rtl|dv)/")


def function_lines(target):
    """Source lines of one function, given as file:name."""
    path, name = target.split(":")
    lines = (ROOT / path).read_text().splitlines() if (ROOT / path).exists() else []
    for start, text in enumerate(lines, 1):
        if re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
            for end in range(start, len(lines) + 1):
                if re.match(r"\s*endfunction\b", lines[end - 1]):
                    return path, set(range(start, end + 1))
    return path, set()


def read_exclusions():
    entries = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or fields[0] not in ("file", "function", "line", "rule", "test"):
            sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: expected kind, target and reason")
        entry = {"kind": fields[0], "target": fields[1], "reason": fields[2], "used": 0}
        if entry["kind"] == "function":
            entry["path"], entry["lines"] = function_lines(entry["target"])
        if entry["kind"] == "rule" and entry["target"] != "return-block":
            sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: unknown rule {entry['target']}")
        entries.append(entry)
    return entries


SOURCES = {}


def ends_in_return(fields):
    """True for a branch or case arm whose last source line is a return statement."""
    if fields.get("o") == "block" or "S" not in fields:
        return False
    if fields["f"] not in SOURCES:
        path = ROOT / fields["f"]
        SOURCES[fields["f"]] = path.read_text().splitlines() if path.exists() else []
    last = int(re.split(r"[,-]", fields["S"])[-1])
    lines = SOURCES[fields["f"]]
    return last <= len(lines) and re.search(r"\breturn\b", lines[last - 1]) is not None


def read_points(path):
    """Yields (fields, count) for every point of one Verilator coverage file."""
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        yield fields, int(match.group(2))


def excluded(fields, entries):
    for entry in entries:
        kind = entry["kind"]
        if (kind == "file" and fnmatch.fnmatch(fields["f"], entry["target"])
                or kind == "line" and entry["target"] == f"{fields['f']}:{fields['l']}"
                or kind == "function" and fields["f"] == entry["path"]
                and int(fields["l"]) in entry["lines"]
                or kind == "rule" and fields["t"] in TARGETS and ends_in_return(fields)):
            entry["used"] += 1
            return True
    return False


def normalize(fields):
    """Key of a point independent of the testbench, the instance and the parameters."""
    kind = fields.get("t")
    if kind in ("line", "branch"):
        if not DESIGN.match(fields.get("f", "")):
            return None
    elif kind in ("user", "covergroup"):
        if not PROJECT.match(fields.get("f", "")):
            return None
    else:
        return None
    module = fields.get("page", "").split("/")[-1].split("__")[0]
    kept = {name: value for name, value in fields.items() if name not in ("h", "page")}
    kept["page"] = f"v_{kind}/{module}"
    if kind == "user":
        kept["h"] = f"{module}.{fields['o']}"
    elif kind == "covergroup":
        kept["h"] = fields["h"]
    return "\x01" + "\x01".join(f"{name}\x02{kept[name]}" for name in sorted(kept))


def declared_cover_properties():
    names = set()
    for path in sorted(ROOT.glob("rtl/checkers/*.sv")) + sorted(ROOT.glob("dv/*/*.sv")):
        text = path.read_text()
        for match in re.finditer(r"(\w+)\s*:\s*cover\s+property", text):
            names.add((path.relative_to(ROOT).as_posix(), match.group(1)))
    return names


def summary(merged):
    result = subprocess.run(["verilator_coverage", str(merged)], capture_output=True, text=True)
    figures = {}
    for text in result.stdout.splitlines():
        match = re.match(r"\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", text)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if result.returncode != 0:
        print(result.stdout + result.stderr)
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("tests", nargs="+")
    arguments = parser.parse_args()
    build = pathlib.Path(arguments.build)
    out = build / "coverage"
    report = []
    failures = []
    entries = read_exclusions()
    known = {text.split()[0] for text in KNOWN.read_text().splitlines()
             if text.strip() and not text.startswith("#")}
    listed = []

    # Data left by every test
    report.append("Tests")
    normal = out / "normalized"
    normal.mkdir(parents=True, exist_ok=True)
    for stale in normal.glob("*.dat"):
        stale.unlink()
    no_simulation = {entry["target"]: entry for entry in entries if entry["kind"] == "test"}
    inputs = []
    for test in arguments.tests:
        result_file = build / "logs" / f"{test}.result"
        status = result_file.read_text().split()[0] if result_file.exists() else "NOT RUN"
        runs = sorted((out / test).glob("*.dat"))
        if test in no_simulation:
            no_simulation[test]["used"] += 1
            report.append(f"  {test:<36} {status:<8} no simulation")
            continue
        report.append(f"  {test:<36} {status:<8} {len(runs)} coverage files")
        if status == "NOT RUN":
            failures.append(f"{test} has no result, so make test has not run it")
        elif not runs and status == "PASS":
            failures.append(f"{test} passed but left no coverage file")
        for number, run in enumerate(runs):
            points = {}
            for fields, count in read_points(run):
                key = normalize(fields)
                if key is None or excluded(fields, entries):
                    continue
                points[key] = points.get(key, 0) + count
            target = normal / f"{test}_{number}.dat"
            with target.open("w") as stream:
                stream.write("# SystemC::Coverage-3\n")
                for key, count in sorted(points.items()):
                    stream.write(f"C '{key}' {count}\n")
            inputs.append(target)

    report.append("Exclusions")
    for entry in entries:
        note = "" if entry["used"] else " (matches nothing)"
        report.append(f"  {entry['kind']:<8} {entry['target']:<52} {entry['reason']}{note}")

    # Merge and summarize with verilator_coverage
    merged = out / "merged.dat"
    if not inputs:
        failures.append("no coverage file to merge")
        figures = {}
    else:
        command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in inputs]
        if subprocess.run(command).returncode != 0:
            failures.append("verilator_coverage could not merge the coverage files")
            figures = {}
        else:
            figures = summary(merged)
            subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                            "--annotate-min", "1", str(merged)], capture_output=True)

    report.append("Line and branch")
    for kind, target in TARGETS.items():
        if kind not in figures or figures[kind][1] == 0:
            failures.append(f"no {kind} figure from verilator_coverage")
            continue
        hit, total = figures[kind]
        percent = 100.0 * hit / total
        verdict = "pass" if percent >= target else "FAIL"
        report.append(f"  {kind:<8} {percent:6.2f} % ({hit}/{total}), target {target:.0f} % {verdict}")
        if percent < target:
            text = f"{kind} coverage {percent:.2f} % is below {target:.0f} %"
            (listed if f"coverage:{kind}" in known else failures).append(text)

    # Per file, worst first
    report.append("Files")
    files = {}
    points = list(read_points(merged)) if merged.exists() and inputs else []
    for fields, count in points:
        if fields["t"] in TARGETS:
            entry = files.setdefault(fields["f"], {"line": [0, 0], "branch": [0, 0]})
            entry[fields["t"]][1] += 1
            entry[fields["t"]][0] += 1 if count else 0
    def ratio(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0
    for name, entry in sorted(files.items(), key=lambda item: ratio(item[1]["line"])):
        report.append(f"  {name:<52} line {ratio(entry['line']):6.2f} % ({entry['line'][0]}/{entry['line'][1]})"
                      f"  branch {ratio(entry['branch']):6.2f} % ({entry['branch'][0]}/{entry['branch'][1]})")

    # Cover properties and covergroup bins, each hit at least once
    report.append("Cover points")
    seen = set()
    missed = []
    for fields, count in points:
        if fields["t"] == "user":
            seen.add((fields["f"], fields["o"]))
        if fields["t"] in ("user", "covergroup") and count == 0:
            missed.append((fields["f"], fields["l"], fields["h"]))
    cover_total = sum(1 for fields, _ in points if fields["t"] in ("user", "covergroup"))
    report.append(f"  {cover_total - len(missed)} of {cover_total} hit")
    for path, line, name in missed:
        is_known = f"cover:{name}" in known
        report.append(f"  not hit: {path}:{line} {name}{' (known issue)' if is_known else ''}")
        (listed if is_known else failures).append(f"cover point {name} not hit")
    absent = sorted(declared_cover_properties() - seen)
    for path, name in absent:
        report.append(f"  not built into any test: {path} {name}")
        failures.append(f"cover property {name} of {path} is in no test build")
    if not cover_total:
        failures.append("no cover point in the coverage files")

    report.append("Verdict")
    for text in listed:
        report.append(f"  {text} (known issue in {KNOWN.name})")
    for text in failures:
        report.append(f"  {text}")
    report.append("  pass" if not failures else "  FAIL")

    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    missing = [name for name in SECTIONS if name not in report]
    if missing:
        print(f"coverage: report sections missing: {', '.join(missing)}")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
