#!/usr/bin/env python3
"""Line, branch and cover-point figures from the coverage data of make test."""

import argparse
import collections
import csv
import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import BUILD_SIZES, read_known_failures, read_registry  # noqa: E402

EXCLUSIONS = "dv/coverage/exclusions.tsv"
COVER_POINTS = "dv/coverage/cover_points.tsv"
COVER_DIR = "dv/cover/"


def read_tsv(path, columns):
    columns = (columns,) if isinstance(columns, int) else columns
    """Rows of a tab-separated file without its comment lines, as (line number, fields)."""
    rows = []
    errors = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) not in columns:
                errors.append(f"{path}:{number}: expected {' or '.join(map(str, columns))} tab-separated fields, "
                              f"got {len(fields)}")
                continue
            rows.append((number, [field.strip() for field in fields]))
    return rows, errors


def read_exclusions():
    """Return ({file: [(first, last, row)]}, errors) after checking every row against its source."""
    rows, errors = read_tsv(EXCLUSIONS, 5)
    ranges = collections.defaultdict(list)
    for number, (path, first, last, text, reason) in rows:
        where = f"{EXCLUSIONS}:{number}"
        if not reason:
            errors.append(f"{where}: no reason given")
            continue
        try:
            first, last = int(first), int(last)
        except ValueError:
            errors.append(f"{where}: line range '{first}-{last}' is not a number")
            continue
        if not os.path.exists(path):
            errors.append(f"{where}: {path} does not exist")
            continue
        with open(path) as handle:
            lines = handle.read().splitlines()
        if not 1 <= first <= last <= len(lines):
            errors.append(f"{where}: lines {first}-{last} outside {path} ({len(lines)} lines)")
            continue
        if text not in lines[first - 1]:
            errors.append(f"{where}: line {first} of {path} no longer contains '{text}'")
            continue
        ranges[path].append((first, last, number))
    return ranges, errors


def read_keys(path):
    """Yield (fields, count) for every point of a coverage file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            yield fields, int(count)


def source_lines(text):
    """Line numbers of a point's S field, a list of numbers and ranges."""
    numbers = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_code(path):
    """Return {file: ({line: hits}, {point: hits})} for the line and branch points of the RTL.

    A point is one block or arm that Verilator instruments. The same point in other testbenches or
    parameter sets is merged, so it counts as hit when any of them hit it.
    """
    files = {}
    for fields, count in read_keys(path):
        if fields.get("t") not in ("line", "branch"):
            continue
        name = os.path.relpath(os.path.abspath(fields.get("f", "")))
        if not name.startswith("rtl/"):
            continue
        lines, points = files.setdefault(name, ({}, {}))
        number = int(fields.get("l", "0"))
        point = (number, fields.get("n", ""), fields.get("t"), fields.get("o", ""))
        points[point] = points.get(point, 0) + count
        for covered in source_lines(fields.get("S", "")) or {number}:
            lines[covered] = lines.get(covered, 0) + count
    return files


def read_points(path):
    """Return {point name: hits} of the cover points in a merged coverage file."""
    points = collections.Counter()
    for fields, count in read_keys(path):
        if fields.get("t") != "user":
            continue
        source = os.path.relpath(os.path.abspath(fields.get("f", "")))
        if not source.startswith(COVER_DIR):
            continue
        module = os.path.splitext(os.path.basename(source))[0]
        tail = fields.get("h", "").split(f"u_{module}.", 1)[-1]
        points[f"{module}.{tail}"] += count
    return points


def run(command, log):
    with open(log, "a") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode


def excluded(ranges, line):
    return any(first <= line <= last for first, last, _ in ranges)


def measure(build, out, tests, exclusions, planned, minimum, say):
    """Return the list of failures of one build."""
    failures = []
    folder = os.path.join(out, "coverage", build)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "verilator_coverage.log")
    if os.path.exists(log):
        os.remove(log)

    # Find one coverage file per registered test
    known_failures = read_known_failures()
    chosen = sorted(name for name, test in tests.items() if build in test.builds)
    files = []
    for name in chosen:
        path = os.path.join(out, build, name, "coverage.dat")
        if os.path.exists(path):
            files.append(path)
        elif name in known_failures:
            say(f"{build}: no coverage data from test {name}, a listed known failure, left out")
        else:
            failures.append(f"{build}: no coverage data from test {name} ({path})")
    if not files:
        failures.append(f"{build}: no coverage data at all")
        return failures
    say(f"{build}: merging {len(files)} coverage files into {folder}")

    # Merge with verilator_coverage
    merged = os.path.join(folder, "merged.dat")
    info = os.path.join(folder, "coverage.info")
    if (run(["verilator_coverage", "--write", merged] + files, log) != 0
            or run(["verilator_coverage", "--write-info", info, merged], log) != 0):
        failures.append(f"{build}: verilator_coverage failed, see {log}")
        return failures
    run(["verilator_coverage", "--annotate", os.path.join(folder, "annotated"),
         "--annotate-min", "1", merged], log)

    # Line and branch figures of the RTL
    per_file = []
    totals = collections.Counter()
    for name, (lines, branches) in sorted(read_code(merged).items()):
        ranges = exclusions.get(name, [])
        counts = collections.Counter()
        for number, hits in lines.items():
            if excluded(ranges, number):
                counts["lines excluded"] += 1
                continue
            counts["lines"] += 1
            counts["lines hit"] += hits > 0
        for (number, *_), hits in branches.items():
            if excluded(ranges, number):
                counts["branches excluded"] += 1
                continue
            counts["branches"] += 1
            counts["branches hit"] += hits > 0
        totals.update(counts)
        per_file.append((name, counts))
    if not totals["lines"]:
        failures.append(f"{build}: no RTL lines in {merged}")
        return failures

    say(f"{build}: files with missed lines or branches")
    say(f"  {'file':<32} {'lines':>13} {'branches':>13}")
    for name, counts in sorted(per_file, key=lambda item: -(item[1]["lines"] - item[1]["lines hit"]
                                                             + item[1]["branches"]
                                                             - item[1]["branches hit"])):
        missed = counts["lines"] - counts["lines hit"] + counts["branches"] - counts["branches hit"]
        if missed:
            say(f"  {name:<32} {counts['lines hit']:>6}/{counts['lines']:<6} "
                f"{counts['branches hit']:>6}/{counts['branches']:<6}")
    figures = {}
    for kind in ("lines", "branches"):
        figure = 100.0 * totals[f"{kind} hit"] / totals[kind] if totals[kind] else 0.0
        figures[kind] = figure
        verdict = "ok" if figure >= minimum else "FAIL"
        say(f"{build}: {kind} {totals[kind + ' hit']} of {totals[kind]} hit, {figure:.1f} % "
            f"({totals[kind + ' excluded']} excluded), target {minimum:.0f} % {verdict}")
        if figure < minimum:
            failures.append(f"{build}: {kind} {figure:.1f} % below {minimum:.0f} %")

    # Cover points of the test plan
    points = read_points(merged)
    say(f"{build}: cover points")
    for name, item, builds in planned:
        if builds is not None and build not in builds:
            continue
        hits = points.pop(name, None)
        shown = "absent" if hits is None else str(hits)
        say(f"  {name:<52} {shown:>9}  {item}")
        if not hits:
            failures.append(f"{build}: cover point {name} ({item}) {'absent' if hits is None else 'unhit'}")
    for name, hits in sorted(points.items()):
        failures.append(f"{build}: cover point {name} is not listed in {COVER_POINTS}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build")
    parser.add_argument("--build", default="large,small")
    parser.add_argument("--min", type=float, default=90.0, help="line and branch target in percent")
    args = parser.parse_args()

    def say(text):
        print(text, flush=True)

    failures = []
    tests, errors = read_registry()
    failures += [f"registry: {error}" for error in errors]
    exclusions, errors = read_exclusions()
    failures += errors
    # A third column names the builds of a point that only two-step tests reach, all builds otherwise
    rows, errors = read_tsv(COVER_POINTS, (2, 3))
    failures += errors
    planned = [(fields[0], fields[1], fields[2].split(",") if len(fields) == 3 else None) for _, fields in rows]

    for build in args.build.split(","):
        if build not in BUILD_SIZES:
            failures.append(f"unknown build {build}")
            continue
        failures += measure(build, args.out, tests, exclusions, planned, args.min, say)

    for failure in failures:
        print(f"FAIL {failure}")
    print(f"{'FAIL' if failures else 'PASS'}: make coverage, builds {args.build}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
