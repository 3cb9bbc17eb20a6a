#!/usr/bin/env python3
"""Mutant draw."""

import argparse
import fnmatch
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNIT_TESTS = os.path.join(ROOT, "dv", "mutants", "unit_tests.tsv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "enabled"]
HEADER = [
    "# Deliberate test bugs: every row below is a one-line fault put into a copy of the RTL to",
    "# show that the named test catches it. Rows are only added by draw_mutants.py. A row leaves",
    "# only if it does not build or its line is gone. The RTL holds no switch for any of them.",
]

# A line is control logic when it names state, sequencing or handshake signals, matched as whole
# words or word parts of an identifier (next_state, in_valid, fifo_full). Every other mutable
# line is datapath.
CONTROL_WORDS = ("state", "next", "valid", "ready", "enable", "en", "req", "ack", "grant",
                 "busy", "done", "start", "stop", "halt", "abort", "last", "first", "full",
                 "empty", "pending", "active", "idle", "fsm", "phase", "count", "cnt")

# Lines that are never mutated, besides simulation-only code and reset conditions
SKIP_LINE = re.compile(
    r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|localparam|"
    r"parameter|typedef|import|package|endpackage|interface|endinterface|modport|function|"
    r"endfunction|task|endtask|assert|assume|cover|property|endproperty|else\s*\$|`|"
    r"always|initial|genvar|case|unique|priority|default:|end|begin|\)|\$)")

SIMPLE_OPERAND = r"!?[A-Za-z_][\w.]*(?:\[[^\]\[]*\])*"

# One-line fault operators, tried in this order: name, pattern, replacement
OPERATORS = [
    ("invert_condition", re.compile(r"\bif \((.*)\) begin"), r"if (!(\1)) begin"),
    ("eq_to_ne", re.compile(r"=="), "!="),
    ("ne_to_eq", re.compile(r"!="), "=="),
    ("lt_to_le", re.compile(r"(?<=\s)<(?=\s)"), "<="),
    ("gt_to_ge", re.compile(r"(?<=\s)>(?=\s)"), ">="),
    ("ge_to_gt", re.compile(r"(?<=\s)>=(?=\s)"), ">"),
    ("plus_to_minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("minus_to_plus", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("drop_and_term", re.compile(r"\s&&\s" + SIMPLE_OPERAND + r"(?![\w.\[(])"), ""),
    ("drop_or_term", re.compile(r"\s\|\|\s" + SIMPLE_OPERAND + r"(?![\w.\[(])"), ""),
    ("and_to_or", re.compile(r"(?<=\s)&&(?=\s)"), "||"),
    ("or_to_and", re.compile(r"(?<=\s)\|\|(?=\s)"), "&&"),
    ("drop_not", re.compile(r"!(?=[A-Za-z_(])"), ""),
    ("zero_to_one", re.compile(r"1'b0"), "1'b1"),
    ("one_to_zero", re.compile(r"1'b1"), "1'b0"),
    ("off_by_one", re.compile(r"(?<![\w'.])(\d+)(?![\w'.])"), None),
]


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def is_control(text):
    words = re.findall(r"[A-Za-z]+", code_part(text).lower().replace("_", " "))
    return any(word in CONTROL_WORDS for word in words)


def apply_operator(name, pattern, replacement, code):
    """Apply one operator to the first match in the code, return the new code or None."""
    match = pattern.search(code)
    if not match:
        return None
    if name == "off_by_one":
        new = str(int(match.group(1)) + 1)
        return code[:match.start()] + new + code[match.end():]
    return code[:match.start()] + match.expand(replacement) + code[match.end():]


def unit_files(pattern="*"):
    files = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or name == "rsc_pkg.sv":
            continue
        if not any(fnmatch.fnmatch(name, part) for part in pattern.split(",")):
            continue
        if name.endswith("_if.sv") or name.endswith("_chk.sv"):
            continue
        files.append(os.path.join("rtl", name))
    return files


def candidate_lines(pattern="*"):
    """Mutable lines of every unit, skipping simulation-only blocks."""
    candidates = []
    for path in unit_files(pattern):
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().splitlines()
        hidden = 0
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS") or stripped.startswith("`ifdef"):
                hidden += 1
                continue
            if stripped.startswith("`endif") and hidden:
                hidden -= 1
                continue
            code = code_part(text)
            if hidden or not code.strip() or SKIP_LINE.match(code) or "rst_n" in code:
                continue
            if any(pattern.search(code) for _, pattern, _ in OPERATORS):
                candidates.append((path, number, text))
    return candidates


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_unit_tests():
    tests = {}
    with open(UNIT_TESTS) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 2:
                tests[fields[0]] = fields[1]
    return tests


def shuffled(items, seed, label):
    """Shuffle with shuf, fed a random source made from the seed, so every draw repeats."""
    with tempfile.NamedTemporaryFile(delete=False) as source:
        block = hashlib.sha256(f"{seed}:{label}".encode()).digest()
        for counter in range(4096):
            block = hashlib.sha256(block + counter.to_bytes(4, "little")).digest()
            source.write(block)
    try:
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    finally:
        os.remove(source.name)
    return [line for line in result.stdout.splitlines() if line]


def pick_operator(path, number, code, seed):
    applicable = [op for op in OPERATORS if apply_operator(*op, code) not in (None, code)]
    if not applicable:
        return None, None
    digest = hashlib.sha256(f"{seed}:{path}:{number}".encode()).digest()
    name, pattern, replacement = applicable[digest[0] % len(applicable)]
    return name, apply_operator(name, pattern, replacement, code)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30, help="rows to add, half control logic")
    parser.add_argument("--seed", default="rsc-mutants-1")
    parser.add_argument("--files", default="*",
                        help="draw only from RTL files whose name matches one of these comma-separated patterns")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["old"].strip()) for row in rows}
    unit_tests = read_unit_tests()
    candidates = [c for c in candidate_lines(args.files) if (c[0], c[2].strip()) not in taken]
    control = [f"{path}:{number}" for path, number, text in candidates if is_control(text)]
    datapath = [f"{path}:{number}" for path, number, text in candidates if not is_control(text)]
    print(f"draw: {len(unit_files(args.files))} units, {len(control)} control and {len(datapath)} datapath "
          f"lines free, {len(rows)} rows in the table")

    # Draw half from each pool, seeded by the table size so that a later draw differs
    wanted_control = (args.count + 1) // 2
    picks = shuffled(control, args.seed, f"control{len(rows)}")[:wanted_control]
    picks += shuffled(datapath, args.seed, f"datapath{len(rows)}")[:args.count - len(picks)]
    if len(picks) < args.count:
        print(f"draw: FAIL only {len(picks)} lines available for {args.count} rows")
        return 1

    texts = {f"{path}:{number}": text for path, number, text in candidates}
    # Number new rows past the highest id, so that the id of a removed row is never reused
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = []
    for key in picks:
        path, number = key.rsplit(":", 1)
        text = texts[key]
        code = code_part(text)
        name, new_code = pick_operator(path, number, code, args.seed)
        if name is None:
            continue
        unit = os.path.basename(path)[:-len(".sv")]
        test = unit_tests.get(unit, "-")
        new_rows.append({
            "id": f"m{next_id:03d}",
            "unit": unit,
            "file": path,
            "line": number,
            "old": text.strip(),
            "new": (new_code + text[len(code):]).strip(),
            "test": test,
            "enabled": "yes" if test != "-" else "no",
        })
        next_id += 1
        print(f"draw: {new_rows[-1]['id']} {'control ' if key in control else 'datapath'} "
              f"{path}:{number} {name}")

    if args.dry_run:
        print("draw: dry run, table not written")
        for row in new_rows:
            print("\t".join(str(row[column]) for column in COLUMNS))
        return 0

    # Append only, the existing rows stay as they are
    exists = os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if not exists:
            handle.write("\n".join(HEADER) + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    print(f"draw: {len(new_rows)} rows added to {os.path.relpath(TABLE, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
