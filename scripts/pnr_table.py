#!/usr/bin/env python3
"""Results table of the unit layouts."""

import argparse
import json
import os
import re
import sys

import pnr_stamp

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.exists(path):
        raise ReportError(f"missing {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except ValueError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def synthesized_cells(path, unit):
    """Cell count of the unit's top in the synthesis statistics."""
    text = read_text(path)
    section = text.split(f"=== {unit} ===", 1)
    if len(section) < 2:
        raise ReportError(f"no statistics of {unit} in {path}")
    match = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", section[1], re.M)
    if not match:
        raise ReportError(f"no cell count in {path}")
    return int(match.group(1))


def final_checks(path):
    """Worst slack of each corner and check, and the net counts, from syn/final_checks.tcl."""
    slack = {}
    nets = {}
    current = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        header = re.fullmatch(r"corner (\w+) (setup|hold)", line)
        if header:
            current = (header.group(1), header.group(2))
            slack.setdefault(current, None)
            continue
        count = re.fullmatch(r"(signal|unrouted) nets (\d+)", line)
        if count:
            nets[count.group(1)] = int(count.group(2))
            continue
        if line.endswith("(MET)") or line.endswith("(VIOLATED)"):
            if current is None:
                raise ReportError(f"{path}:{number}: slack line before any corner header")
            try:
                value = float(line.rsplit(None, 2)[-2])
            except ValueError as error:
                raise ReportError(f"{path}:{number}: cannot parse slack in '{line}'") from error
            if slack[current] is None or value < slack[current]:
                slack[current] = value
            continue
        if line and not re.fullmatch(r"(max|min)_delay/(setup|hold) group \S+|Required\s+Actual|"
                                     r"Endpoint\s+Delay\s+Delay\s+Slack|-+", line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if slack.get((corner, check)) is None:
                raise ReportError(f"no {check} slack at the {corner} corner in {path}")
    for kind in ("signal", "unrouted"):
        if kind not in nets:
            raise ReportError(f"no {kind} net count in {path}")
    return slack, nets


class Layout:
    """A layout top with its DESIGN_PARAMS and the work folder that make pnr gives it."""

    def __init__(self, top, params, source):
        self.top = top
        self.params = params
        self.source = source
        self.error = None
        if len(params) % 2:
            self.error = f"{source}: DESIGN_PARAMS '{' '.join(params)}' is not pairs of name and value"
        pairs = zip(params[0::2], params[1::2])
        self.folder = top + "".join(f"-{name}{value}" for name, value in pairs)

    def label(self):
        return f"{self.top} ({' '.join(self.params)})" if self.params else self.top

    def command(self):
        params = f' DESIGN_PARAMS="{" ".join(self.params)}"' if self.params else ""
        return f"make pnr DESIGN={self.top}{params}"


def read_list(path):
    """Layouts of a list such as syn/pnr_large.list, one a line, with # comments."""
    layouts = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if words:
            layouts.append(Layout(words[0], words[1:], f"{path}:{number}"))
    return layouts


def folder_layout(folder):
    """Layout of a work folder found on disk, its parameters read back from the folder name."""
    top, *parts = folder.split("-")
    params = []
    for part in parts:
        match = re.fullmatch(r"([A-Za-z_]\w*?)(\d+)", part)
        params += match.groups() if match else [part, "?"]
    layout = Layout(top, params, folder)
    if layout.folder != folder:
        layout.folder = folder
        layout.error = f"cannot read DESIGN_PARAMS from the folder name {folder}"
    return layout


def unit_row(out, layout):
    work = os.path.join(out, "pnr", layout.folder)
    unit = layout.top
    logs = os.path.join(work, "logs", PLATFORM, unit, "base")
    reports = os.path.join(work, "reports", PLATFORM, unit, "base")
    final = os.path.join(logs, "6_report.json")
    row = {}
    row["cells"] = synthesized_cells(os.path.join(reports, "synth_stat.txt"), unit)
    row["macros"] = int(read_metric(final, "finish__design__instance__count__macros"))
    row["area"] = float(read_metric(final, "finish__design__instance__area"))
    row["die"] = float(read_metric(final, "finish__design__die__area"))
    row["utilization"] = float(read_metric(final, "finish__design__instance__utilization"))
    row["drc"] = int(read_metric(os.path.join(logs, "5_2_route.json"),
                                 "detailedroute__route__drc_errors"))
    row["slack"], nets = final_checks(os.path.join(reports, "6_final_checks.rpt"))
    row["nets"] = nets["signal"]
    row["unrouted"] = nets["unrouted"]
    return row


def misses(row):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            if row["slack"][(corner, check)] < 0:
                found.append(f"negative {check} slack at the {corner} corner")
    if row["unrouted"]:
        found.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        found.append(f"{row['drc']} router DRC violations")
    return found


def table_line(layout, row, problems):
    unit = layout.label()
    target = f"`{layout.command()}`"
    # Name a report by its file alone in the table
    short = [re.sub(r"\S*/([^/\s]+)", r"\1", problem) for problem in problems]
    result = "pass" if not problems else "FAIL: " + ", ".join(short)
    if row is None:
        return f"| {unit} |" + " - |" * 11 + f" {result} | {target} |"
    slack = [f"{row['slack'][(corner, check)]:.3f}" for corner in CORNERS for check in CHECKS]
    routed = row["nets"] - row["unrouted"]
    return (f"| {unit} | {row['cells']:,} | {row['macros']} | {row['area']:,.0f} | "
            f"{row['die'] / 1e6:.3f} | {100 * row['utilization']:.0f} % | {' | '.join(slack)} | "
            f"{routed:,} of {row['nets']:,} | {row['drc']} | {result} | {target} |")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", action="append",
                        help="OUT of the make pnr runs, repeated for runs in several folders (default build)")
    parser.add_argument("--list",
                        help="layout list such as syn/pnr_large.list, each of whose layouts must pass")
    parser.add_argument("folders", nargs="*", help="work folders under OUT/pnr, default every one")
    args = parser.parse_args()
    outs = args.out or ["build"]
    if args.list and args.folders:
        parser.error("give either --list or work folders")

    # Find each work folder, the first OUT that holds one
    found = {}
    for out in outs:
        folder = os.path.join(out, "pnr")
        names = os.listdir(folder) if os.path.isdir(folder) else []
        for name in sorted(names):
            if os.path.isdir(os.path.join(folder, name)):
                found.setdefault(name, out)

    # Take the layouts from the list, or else from the folders
    if args.list:
        try:
            layouts = read_list(args.list)
        except ReportError as error:
            print(f"FAIL: {error}")
            return 1
        where = args.list
    else:
        layouts = [folder_layout(name) for name in (args.folders or sorted(found))]
        where = ", ".join(outs)
    if not layouts:
        print(f"FAIL: no layouts in {where}")
        return 1

    # Read every layout, keeping a row for a layout whose reports are incomplete
    lines = []
    failed = []
    passed = 0
    for layout in layouts:
        print(f"pnr_table: reading {layout.label()}", file=sys.stderr)
        try:
            if layout.error:
                raise ReportError(layout.error)
            pnr_stamp.layout_steps(layout.top, layout.params)
            if layout.folder not in found:
                raise ReportError(f"no work folder {layout.folder} under {', '.join(outs)}")

            # Fail a layout of other inputs before reading its reports
            work = os.path.join(found[layout.folder], "pnr", layout.folder)
            problems = pnr_stamp.differences(work, layout.top, layout.params)
            row = None if problems else unit_row(found[layout.folder], layout)
            problems = problems or misses(row)
        except (ReportError, pnr_stamp.StampError) as error:
            row = None
            problems = [str(error)]
        lines.append(table_line(layout, row, problems))
        failed += [f"{layout.label()}: {problem}" for problem in problems]
        passed += not problems

    # Results table
    print("| unit | cells | macros | cell area (um^2) | die (mm^2) | utilization | "
          "setup slow (ns) | hold slow (ns) | setup fast (ns) | hold fast (ns) | "
          "routed nets | router DRC | result | measured by |")
    print("|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---|")
    for line in lines:
        print(line)

    for line in failed:
        print(f"FAIL: {line}")
    print(f"{'FAIL' if failed else 'PASS'}: {passed} of {len(layouts)} layouts pass, "
          f"{len(failed)} problems")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
