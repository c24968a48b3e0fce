#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL mutants
# ============================================================================
"""draw: pick lines with shuf and a fault for each, append rows to the table.
run: apply each enabled row to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
ENABLED = ROOT / "dv/mutants/enabled_units.txt"
UNIT_TESTS = ROOT / "dv/mutants/unit_tests.txt"
MAX_WAIVERS = 2
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order from a per-line start point
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"\bif \(", "if (!"),
    (r"'0;", "'1;"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|enable|count|pointer|epoch|restart|lock|busy|idle|"
    r"full|empty|first|last|flush|if \(|case|start|done")


def read_rows(table=TABLE):
    rows = []
    if table.exists():
        for text in table.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def parse_file_ranges(specs):
    """Map each file to its allowed line ranges, from path or path:first-last."""
    ranges = {}
    for spec in specs:
        path, _, span = spec.partition(":")
        if span:
            first, _, last = span.partition("-")
            ranges.setdefault(path, []).append((int(first), int(last)))
        else:
            ranges.setdefault(path, []).append((1, sys.maxsize))
    return ranges


def candidate_lines(unit_dirs, file_ranges=None):
    lines = []
    for directory in unit_dirs:
        for path in sorted((ROOT / "rtl" / directory).glob("*.sv")):
            relative = path.relative_to(ROOT).as_posix()
            if file_ranges is not None and relative not in file_ranges:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if file_ranges is not None and not any(
                        first <= number <= last for first, last in file_ranges[relative]):
                    continue
                stripped = text.strip()
                if not stripped or stripped.startswith("//"):
                    continue
                if not ("<=" in stripped or "=" in stripped or stripped.startswith("if (")):
                    continue
                if re.match(r"(localparam|parameter|typedef|input|output|logic)\b", stripped):
                    continue
                if mutate(text, number) is not None:
                    lines.append((directory, path.relative_to(ROOT).as_posix(), number, text))
    return lines


def mutate(text, seed):
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(seed + step) % len(OPERATORS)]
        code, _, comment = text.partition("//")
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return new_code + ("//" + comment if comment else "")
    return None


def shuffled(items, count):
    """Draw with shuf from a fixed random source, so the draw can be repeated."""
    source = ROOT / "dv/mutants/random_source"
    numbered = "\n".join(str(index) for index in range(len(items)))
    result = subprocess.run(
        ["shuf", f"--random-source={source}", "-n", str(count)],
        input=numbered + "\n", capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def draw(arguments):
    rows = read_rows()
    taken = {(row["file"], row["line"]) for row in rows}
    file_ranges = None
    if arguments.files:
        file_ranges = parse_file_ranges(arguments.files)
        missing = [path for path in file_ranges if not (ROOT / path).is_file()]
        if missing:
            print(f"mutants: no such file {', '.join(missing)}")
            return 1
    candidates = candidate_lines(arguments.units, file_ranges)
    lines = [line for line in candidates if (line[1], str(line[2])) not in taken]
    control = [line for line in lines if CONTROL_WORDS.search(line[3])]
    datapath = [line for line in lines if not CONTROL_WORDS.search(line[3])]
    half = arguments.count // 2
    picked = [("control", line) for line in shuffled(control, half)]
    picked += [("data", line) for line in shuffled(datapath, arguments.count - half)]
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    tests = {}
    for line in UNIT_TESTS.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            unit, kind, test = line.split()
            tests[(unit, kind)] = test
    with TABLE.open("a") as table:
        for kind, (unit, path, number, text) in picked:
            new = mutate(text, number)
            if new is None:
                continue
            fields = [str(next_id), unit, kind, path, str(number), text.strip(), new.strip(),
                      tests.get((unit, kind), "none"), "-"]
            table.write("\t".join(fields) + "\n")
            next_id += 1


def run_one(row, build, timeout):
    work = build / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    target = work / row["file"]
    source = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(source) or source[index].strip() != row["old"]:
        # Edits above the line move it; a unique copy of the text is the same line
        matches = [number for number, text in enumerate(source) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        index = matches[0]
    source[index] = source[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(source))

    # Only the testbench of the row's test is built, and the compiler cache of the
    # test run supplies every object that the mutant leaves unchanged.
    venv = (ROOT / "build/venv").resolve()
    command = ["make", "--no-print-directory", f"test-{row['test']}", f"VENV={venv}",
               "BUILD=build", "JOBS=2", f"CCACHE_DIR={(ROOT / 'build/ccache').resolve()}"]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=timeout)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return row, "timeout"
    (work / "make.log").write_text(output)
    if "TEST PASSED" in output and result.returncode == 0:
        return row, "survived"
    built = any(path.is_file() and os.access(path, os.X_OK)
                for path in (work / "build/tb").glob("*/*"))
    if not built or re.search(
            r"^TEST FAILED build( of \S+)?$|Exiting due to \d+ error|: error:|%Error: .*\.sv:\d+:\d+:", output,
            re.MULTILINE):
        return row, "build error"
    shutil.rmtree(work, ignore_errors=True)
    return row, "killed"


def judge(row, build, timeout):
    """Verdict and note of one row. A surviving row's equivalence proof runs in
    the same worker, so that it overlaps the other rows' tests."""
    verdict = run_one(row, build, timeout)[1]
    if verdict == "survived" and row["waiver"] == "eqy":
        proof = subprocess.run([str(ROOT / "dv/mutants/eqy/run.sh"), row["id"]],
                               cwd=ROOT, capture_output=True, text=True)
        if proof.returncode == 0:
            return "equivalent", " (eqy proof passed)"
        return "survived", " (eqy proof failed)"
    if verdict == "survived" and row["waiver"] != "-":
        return "waived", f" ({row['waiver']})"
    return verdict, ""


def run(arguments):
    enabled = {line.strip() for line in ENABLED.read_text().splitlines()
               if line.strip() and not line.startswith("#")}
    rows = [row for row in read_rows(ROOT / arguments.table) if row["unit"] in enabled
            and (not arguments.ids or row["id"] in arguments.ids)]
    if not rows:
        print("mutants: 0 rows enabled (no unit listed in dv/mutants/enabled_units.txt)")
        return 0
    build = ROOT / "build/mutants"
    build.mkdir(parents=True, exist_ok=True)
    waivers = [row for row in read_rows() if row["waiver"] not in ("-", "eqy")]
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} rows waived by reason, at most {MAX_WAIVERS} allowed")
        return 1
    # A test that fails unmutated in the last test run kills nothing
    results = {}
    for path in (ROOT / "build/logs").glob("*.result"):
        status, seconds = path.read_text().split()[:2]
        results[path.stem] = (status, int(seconds))
    broken = {row["test"] for row in rows if results.get(row["test"], ("PASS", 0))[0] != "PASS"}
    if broken:
        print(f"mutants: the test run failed {', '.join(sorted(broken))}, so their rows cannot be judged")
        return 1

    # Rows with an equivalence proof first, because a proof can outlast any
    # test, then the longest test first
    order = sorted(rows, key=lambda row: (row["waiver"] == "eqy",
                                          results.get(row["test"], ("PASS", 0))[1]), reverse=True)
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.parallel) as pool:
        verdicts = dict(pool.map(lambda row: (row["id"], judge(row, build, arguments.timeout)),
                                 order))
    for row in rows:
        verdict, note = verdicts[row["id"]]
        ok = verdict in ("killed", "equivalent", "waived")
        failures += 0 if ok else 1
        print(f"mutant {row['id']:>3} {row['unit']:<9} {row['file']}:{row['line']} "
              f"{verdict}{note}")
    print(f"mutants: {len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--files", nargs="+", metavar="PATH[:FIRST-LAST]",
                             help="draw only from these files of the units, or line ranges of them")
    draw_parser.add_argument("units", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--parallel", type=int, default=max(1, (len(os.sched_getaffinity(0)) * 3 + 3) // 4))
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--table", default=TABLE.relative_to(ROOT).as_posix(),
                            help="the mutant table, or the table of deliberate test bugs")
    run_parser.add_argument("ids", nargs="*")
    arguments = parser.parse_args()
    return draw(arguments) if arguments.command == "draw" else run(arguments)


if __name__ == "__main__":
    sys.exit(main())
