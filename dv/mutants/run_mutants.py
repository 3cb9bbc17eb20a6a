#!/usr/bin/env python3
"""Mutant runner."""

import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw_mutants import TABLE, read_table  # noqa: E402

WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
KNOWN = os.path.join(ROOT, "dv", "mutants", "known_survivors.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
EQY_SECONDS = 900
MAX_WAIVERS = 2
# Time limit of one mutant, its testbench compile included, on a machine shared with the rest of CI
SLACK_SECONDS = 3600
# Failures of the testbench's own inputs, which judge no design and so kill no mutant
INPUT_FAILURES = ("cannot open", "vector generation")


def prove_equivalent(mutant_id, script, out):
    """Run the mutant's eqy proof, return (outcome, note)."""
    work = os.path.join(out, "eqy", mutant_id)
    log = os.path.join(out, "eqy", mutant_id + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    shutil.rmtree(work, ignore_errors=True)
    command = ["eqy", "-f", "-j", str(os.cpu_count() or 1), "-d", work, script]
    try:
        with open(log, "w") as handle:
            code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=EQY_SECONDS, env=dict(os.environ, TMPDIR="/tmp")).returncode
    except subprocess.TimeoutExpired:
        return "eqy timeout", f"{script} undecided after {EQY_SECONDS} s"
    if code != 0:
        return "eqy failed", f"{script} exited with {code}, see {log}"
    return "equivalent", f"proved by {script}"


def read_notes(path):
    """Mutant ids with their notes, from one of the id lists beside the table."""
    notes = {}
    if not os.path.exists(path):
        return notes
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split(None, 1)
            notes[fields[0]] = fields[1] if len(fields) > 1 else ""
    return notes


def test_builds():
    """Builds each registered test runs on, from the test lists."""
    builds = {}
    for name in sorted(os.listdir(os.path.join(ROOT, "dv", "tests"))):
        if not name.endswith(".list") or name == "known_failures.list":
            continue
        with open(os.path.join(ROOT, "dv", "tests", name)) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) >= 6:
                    builds[fields[0]] = fields[3].split(",")
    return builds


def copy_repo(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))


def run_mutant(row, out, build, jobs):
    """Apply one row to a copy and run its test, return (outcome, note)."""
    work = os.path.join(out, row["id"])
    repo = os.path.join(work, "repo")
    copy_repo(repo)

    # Apply the fault to its line
    path = os.path.join(repo, row["file"])
    if not os.path.exists(path):
        return "line gone", f"{row['file']} no longer exists"
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Follow the line when edits above it have moved it, taking the nearest copy
    index = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone", f"{row['file']} no longer holds the line of the table"
    index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    # Run the named test on the copy
    results_path = os.path.join(work, "results.json")
    command = [sys.executable, "scripts/run_tests.py", "--build", build, "--test", row["test"],
               "--seed", "1", "--out", os.path.join(work, "build"), "--parallel", "1",
               "--jobs", str(jobs), "--json", results_path]
    with open(os.path.join(work, "runner.log"), "w") as log:
        try:
            subprocess.run(command, cwd=repo, stdout=log, stderr=subprocess.STDOUT,
                           timeout=SLACK_SECONDS, stdin=subprocess.DEVNULL)
        except subprocess.TimeoutExpired:
            return "timeout", f"runner stopped after {SLACK_SECONDS} s"
    try:
        with open(results_path) as handle:
            result = json.load(handle)[row["test"]]
    except (OSError, ValueError, KeyError):
        return "error", f"no result from the runner, see {work}/runner.log"

    kind = result["kind"]
    if kind == "pass":
        return "survived", ""
    if kind == "fail" and any(words in result["reason"] for words in INPUT_FAILURES):
        return "error", "the testbench lost its inputs: " + result["reason"]
    if kind == "fail":
        return "killed", result["reason"]
    if kind == "crash":
        return "error", result["reason"]
    if kind == "compile":
        return "no build", result["reason"]
    if kind == "timeout":
        return "timeout", result["reason"]
    return "error", result["reason"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--ids", default="all", help="comma-separated ids, default every enabled row")
    parser.add_argument("--parallel", type=int, default=0)
    args = parser.parse_args()

    if not os.path.exists(TABLE):
        print(f"FAIL: no mutant table at {os.path.relpath(TABLE, ROOT)}; draw it with "
              "dv/mutants/draw_mutants.py")
        return 1
    rows = read_table()
    waivers = read_notes(WAIVERS)
    known = read_notes(KNOWN)
    equivalent = read_notes(EQUIVALENT)
    if len(waivers) > MAX_WAIVERS:
        print(f"FAIL: {len(waivers)} waived mutants, at most {MAX_WAIVERS} are allowed")
        return 1
    builds = test_builds()
    if args.ids == "all":
        chosen = [row for row in rows if row["enabled"] == "yes"]
    else:
        wanted = set(args.ids.split(","))
        chosen = [row for row in rows if row["id"] in wanted]

    cores = os.cpu_count() or 1
    parallel = args.parallel or max(1, cores // 2)
    jobs = max(1, cores // parallel)
    out = os.path.abspath(args.out)
    print(f"mutants: {len(chosen)} of {len(rows)} rows, {parallel} at a time")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        futures = {}
        for row in chosen:
            if row["test"] not in builds:
                results[row["id"]] = ("error", f"test {row['test']} is not registered")
                continue
            # Prefer the small build, which compiles in a fraction of the time
            build = "small" if "small" in builds[row["test"]] else builds[row["test"]][0]
            futures[pool.submit(run_mutant, row, out, build, jobs)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, note = future.result()
            if outcome == "survived" and row["id"] in waivers:
                outcome, note = "waived", waivers[row["id"]]
            elif outcome == "survived" and row["id"] in equivalent:
                outcome, note = prove_equivalent(row["id"], equivalent[row["id"]], out)
            elif outcome == "survived" and row["id"] in known:
                outcome, note = "known", "survived, listed in doc/known_issues.rst: " + known[row["id"]]
            results[row["id"]] = (outcome, note)
            print(f"mutants: {row['id']} {row['unit']} {row['test']}: {outcome} {note}".rstrip(),
                  flush=True)

    # Summary
    print()
    print(f"{'id':<6} {'unit':<24} {'test':<24} {'outcome':<10} note")
    by_id = {row["id"]: row for row in rows}
    for mutant_id in sorted(results):
        outcome, note = results[mutant_id]
        row = by_id[mutant_id]
        print(f"{mutant_id:<6} {row['unit']:<24} {row['test']:<24} {outcome:<10} {note}")
    counts = {}
    for outcome, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())) or
          "no enabled mutants")

    bad = sum(count for outcome, count in counts.items() if outcome not in ("killed", "waived", "known", "equivalent"))
    print(f"{'FAIL' if bad else 'PASS'}: mutants")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
