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
REMOVED = os.path.join(ROOT, "dv", "mutants", "removed.tsv")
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

# Severity tasks of elaboration checks. A generate if or initial block that holds nothing else
# builds no hardware, and a fault in its condition only stops the tools that elaborate the copy
# (lint, synthesis, eqy) while the test compile, which runs with -Wno-fatal, warns and goes on.
# Such a row never builds, so its lines are not drawn.
CHECK_TASKS = ("$error", "$fatal", "$warning", "$info")
PROCEDURAL = ("always", "always_ff", "always_comb", "always_latch", "initial")
TOKEN = re.compile(r"\$?[A-Za-z_][\w$]*|\d*'[sS]?[bBoOdDhH]?[\w?]+|\d+|[=!<>]=|&&|\|\||\S")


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


def tokens_of(lines):
    """Words and symbols of the code with their line numbers, comments and strings removed."""
    tokens = []
    comment = False
    for number, text in enumerate(lines, 1):
        if text.lstrip().startswith("`"):
            continue
        text = re.sub(r'"(?:[^"\\]|\\.)*"', '""', text)
        position = 0
        while position < len(text):
            if comment:
                close = text.find("*/", position)
                if close < 0:
                    break
                comment, position = False, close + 2
                continue
            if text.startswith("//", position):
                break
            if text.startswith("/*", position):
                comment, position = True, position + 2
                continue
            match = TOKEN.match(text, position)
            if not match:
                position += 1
                continue
            tokens.append((match.group(0), number))
            position = match.end()
    return tokens


def skip_group(tokens, index):
    """Index past the parenthesised group that opens at index, or None."""
    if index >= len(tokens) or tokens[index][0] != "(":
        return None
    depth = 0
    for position in range(index, len(tokens)):
        if tokens[position][0] == "(":
            depth += 1
        elif tokens[position][0] == ")":
            depth -= 1
            if depth == 0:
                return position + 1
    return None


def skip_label(tokens, index):
    if index + 1 < len(tokens) and tokens[index][0] == ":" and re.match(r"[A-Za-z_]", tokens[index + 1][0]):
        return index + 2
    return index


def check_statement(tokens, index):
    """Index past the statement at index when it holds nothing but elaboration checks, else None."""
    if index is None or index >= len(tokens):
        return None
    word = tokens[index][0]

    # Severity task with its arguments
    if word in CHECK_TASKS:
        index += 1
        if index < len(tokens) and tokens[index][0] == "(":
            index = skip_group(tokens, index)
        if index is None or index >= len(tokens) or tokens[index][0] != ";":
            return None
        return index + 1

    # Block of checks
    if word == "begin":
        index = skip_label(tokens, index + 1)
        while index is not None and index < len(tokens) and tokens[index][0] != "end":
            index = check_statement(tokens, index)
        if index is None or index >= len(tokens):
            return None
        return skip_label(tokens, index + 1)

    # Condition over checks, every branch included
    if word == "if":
        index = check_statement(tokens, skip_group(tokens, index + 1))
        if index is not None and index < len(tokens) and tokens[index][0] == "else":
            index = check_statement(tokens, index + 1)
        return index
    return None


def elaboration_check_lines(lines):
    """Numbers of the lines of generate ifs and initial blocks that hold nothing but checks."""
    tokens = tokens_of(lines)
    found = set()
    scopes = []
    pending = False
    for index, (word, _) in enumerate(tokens):
        procedural = pending or (scopes and scopes[-1])

        # Track procedural scopes by their begin and end
        if word in PROCEDURAL:
            pending = True
        elif word in ("function", "task"):
            scopes.append(True)
        elif word in ("endfunction", "endtask", "end") and scopes:
            scopes.pop()
        elif word == "begin":
            scopes.append(bool(procedural))
            pending = False

        # Take a check-only block whole, from its keyword to its last token
        if word == "initial":
            start, stop = index, check_statement(tokens, index + 1)
        elif word == "if" and not procedural and (index == 0 or tokens[index - 1][0] != "else"):
            start, stop = index, check_statement(tokens, index)
        else:
            continue
        if stop is not None:
            found.update(number for _, number in tokens[start:stop])
    return found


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
    """Mutable lines of every unit, skipping simulation-only blocks and elaboration checks."""
    candidates = []
    for path in unit_files(pattern):
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().splitlines()
        checks = elaboration_check_lines(lines)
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
            if hidden or number in checks or not code.strip() or SKIP_LINE.match(code) or "rst_n" in code:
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


def removed_ids():
    ids = []
    if os.path.exists(REMOVED):
        with open(REMOVED) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ids.append(line.split()[0])
    return ids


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
    # Number new rows past the highest id of the table and of the removed rows, never reusing one
    used = [row["id"] for row in rows] + removed_ids()
    next_id = max((int(mutant_id[1:]) for mutant_id in used), default=0) + 1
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
