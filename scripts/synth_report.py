#!/usr/bin/env python3
"""Area and timing summary of make synth."""

import argparse
import json
import os
import re
import sys

MACRO_PREFIX = "RM_IHPSG13_"

# Units of the report, each a module (counted once) or a list of instances of the top. A module
# that synthesis kept in several variants (rsc_map_recursion_v1) gets one row a variant. The
# last field names the STEPS values that have the module.
ENGINE_UNITS = [
    ("SISO engine, one of S", "rsc_siso_engine", (1, 2)),
    ("  metric manager", "rsc_metric_manager", (1, 2)),
    ("    radix-4 ACS, one a state", "rsc_acs_radix4", (2,)),
    ("  hard decision traceback (HTU)", "rsc_htu", (1, 2)),
    ("  reliability update (RTU)", "rsc_rtu", (1, 2)),
    ("  output calculation", "rsc_output_calc", (1, 2)),
    ("max-log-MAP engine, one of S", "rsc_map_engine", (1, 2)),
    ("  recursion", "rsc_map_recursion", (1, 2)),
    ("  LLR stage", "rsc_map_llr", (1, 2)),
    ("  buffer", "rsc_map_buffer", (1, 2)),
    ("extrinsic array", "rsc_ext_mem", (1, 2)),
]
TOP_UNITS = [
    ("decoder, all engines", ["u_decoder"]),
    ("receive path", ["u_ingress", "u_frame_sync", "u_llr_store"]),
    ("job engine", ["u_job_engine"]),
    ("AXI manager", ["u_axi_mgr"]),
    ("register file", ["u_regfile"]),
    ("encoder", ["u_encoder"]),
]
GROUPS = ["clk", "macro_read", "macro_write", "in2reg", "reg2out", "in2out"]
# Groups of the engine loops, by the unit that holds the endpoint
LOOP_GROUPS = [
    ("metric_acs", "SISO metric manager, add-compare-select"),
    ("htu", "SISO hard decision traceback"),
    ("rtu", "SISO reliability update"),
    ("output_calc", "SISO output calculation"),
    ("map_recursion", "max-log-MAP recursions"),
]
WORST_PATHS = 10


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def read(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(f"missing or empty report {path}")
    with open(path) as handle:
        return handle.read()


class Figures:
    def __init__(self, cells=0, area=0.0, macros=0, macro_area=0.0):
        self.cells = cells
        self.area = area
        self.macros = macros
        self.macro_area = macro_area

    def add(self, other):
        self.cells += other.cells
        self.area += other.area
        self.macros += other.macros
        self.macro_area += other.macro_area


def module_variants(stats, module):
    if "\\" + module in stats:
        return [module]
    pattern = re.compile(r"\\" + re.escape(module) + r"_v[0-9]+$")
    return sorted((key[1:] for key in stats if pattern.match(key)), key=lambda name: int(name.rsplit("_v", 1)[1]))


def module_figures(stats, module, engines=None):
    # A black-box engine of a split build counts with the figures of its own run
    key = "\\" + module
    if key not in stats:
        fail(f"area.json has no module {module}")
    entry = stats[key]
    figures = Figures()
    inserted = Figures()
    try:
        cells = int(entry["num_cells"]["count"])
        area = float(entry["num_cells"]["area"])
        for cell, counts in entry["num_cells_by_type"].items():
            name = cell.lstrip("\\")
            if cell.startswith(MACRO_PREFIX):
                figures.macros += int(counts["count"])
                figures.macro_area += float(counts["area"])
            elif engines and name in engines:
                count = int(counts["count"])
                cells -= count
                area -= float(counts.get("area", 0.0) or 0.0)
                for _ in range(count):
                    inserted.add(engines[name])
    except (KeyError, TypeError, ValueError) as error:
        fail(f"area.json entry of {module} not understood ({error})")
    figures.cells = cells - figures.macros
    figures.area = area - figures.macro_area
    if figures.macros and figures.macro_area <= 0.0:
        fail(f"macros of {module} have no area; the macro liberty views were not read")
    figures.add(inserted)
    return figures


def top_instances(netlist, top):
    match = re.search(r"^module \\?" + re.escape(top) + r"\b(.*?)^endmodule", netlist,
                      re.MULTILINE | re.DOTALL)
    if not match:
        fail(f"netlist has no module {top}")
    instances = {}
    for cell, name in re.findall(r"^\s+\\?(\S+)\s+\\?(\S+)\s*\($", match.group(1), re.MULTILINE):
        instances[name] = cell
    return instances


def parse_paths(text):
    paths = []
    for block in re.split(r"\n(?=Startpoint: )", text):
        if not block.startswith("Startpoint: "):
            continue
        start = re.match(r"Startpoint: (\S+)", block)
        end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
        group = re.search(r"^Path Group: (\S+)", block, re.MULTILINE)
        kind = re.search(r"^Path Type: (\S+)", block, re.MULTILINE)
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", block, re.MULTILINE)
        if not (start and end and group and kind and slack):
            fail(f"timing path not understood: {block.splitlines()[0]}")
        paths.append({
            "start": start.group(1),
            "end": end.group(1),
            "group": group.group(1),
            "type": kind.group(1),
            "slack": float(slack.group(1)),
            "levels": logic_levels(block),
        })
    return paths


def logic_levels(block):
    # Count the cells between the launching and the capturing cell
    start = re.match(r"Startpoint: (\S+)", block).group(1)
    end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE).group(1)
    arrival = block.split("data arrival time", 1)[0]
    cells = []
    for instance, cell in re.findall(r"^\s.*\s(\S+)/\S+ \((\S+)\)$", arrival, re.MULTILINE):
        if cell != "net" and (not cells or cells[-1] != instance):
            cells.append(instance)
    if cells and cells[0] == start:
        cells.pop(0)
    if cells and cells[-1] == end:
        cells.pop()
    return len(cells)


def unit_of(pin):
    parts = pin.split("/")[:-2]
    if not parts:
        return "(top)"
    return re.sub(r"\[[0-9]+\]", "[*]", "/".join(parts[:3]))


def peak_memory(path):
    text = read(path)
    match = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not match:
        fail(f"{path} has no peak memory")
    return int(match.group(1)) / 1e6


def read_stats(folder):
    try:
        return json.loads(read(os.path.join(folder, "area.json")))["modules"]
    except (ValueError, KeyError) as error:
        fail(f"{folder}/area.json not understood ({error})")


def read_timing(folder):
    # Check the report of one OpenROAD run and take its setup paths
    timing = read(os.path.join(folder, "timing.rpt"))
    if "end of timing report" not in timing:
        fail(f"{folder}/timing.rpt is cut")
    for line in timing.splitlines():
        if re.match(r"\s*(Error|\[ERROR)", line) or "not found" in line or "unknown" in line:
            fail(f"{folder}/timing.rpt: {line.strip()}")
    if not re.search(r"^repair done$", timing, re.MULTILINE):
        fail(f"{folder}/timing.rpt has no buffering step")
    if "setup paths" not in timing or "hold paths" not in timing:
        fail(f"{folder}/timing.rpt sections not found")
    setup_text = timing.split("\nsetup paths\n", 1)[1].split("\nhold paths\n", 1)[0]
    setup = parse_paths(setup_text)
    if not setup or any(p["type"] != "max" for p in setup):
        fail(f"no setup paths in {folder}/timing.rpt")
    return timing, setup


def read_engine(folder):
    # One engine of a split build, from the run of its layout top and its timing model
    top = os.path.basename(os.path.normpath(folder))
    if not top.endswith("_pnr"):
        fail(f"engine run folder {folder} is not named after a layout top")
    module = top[:-len("_pnr")]
    summary = read(os.path.join(folder, "summary.rpt"))
    if "FAIL" in summary:
        fail(f"{folder}/summary.rpt reports a failure")
    model = read(os.path.join(folder, "model.log"))
    if "model written to" not in model:
        fail(f"{folder} has no timing model of {module}")
    read(os.path.join(folder, f"{module}.lib"))
    read(os.path.join(folder, f"{module}.lef"))
    stats = read_stats(folder)
    timing, setup = read_timing(folder)
    return {
        "folder": folder,
        "top": top,
        "module": module,
        "stats": stats,
        "figures": module_figures(stats, module),
        "netlist": read(os.path.join(folder, f"{top}.v")),
        "timing": timing,
        "setup": setup,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", default="rsc_top")
    parser.add_argument("--params", default="", help="parameters of the top, such as S=8 STEPS=2")
    parser.add_argument("--engine", action="append", default=[],
                        help="run folder of an engine that the build holds as a black box")
    args = parser.parse_args()
    params = dict(item.split("=", 1) for item in args.params.split() if "=" in item)
    steps = int(params.get("STEPS", "1"))
    whole = args.top == "rsc_top"

    # Area
    print(f"synth_report: reading {args.dir}")
    stats = read_stats(args.dir)
    netlist = read(os.path.join(args.dir, f"{args.top}.v"))
    instances = top_instances(netlist, args.top)
    yosys_log = read(os.path.join(args.dir, "yosys.log"))
    if "End of script." not in yosys_log:
        fail("yosys.log is cut")

    # Read the engine runs of a split build
    engine_runs = []
    for folder in args.engine:
        print(f"synth_report: reading engine run {folder}")
        engine_runs.append(read_engine(folder))
    engine_figures = {run["module"]: run["figures"] for run in engine_runs}
    for module in engine_figures:
        by_type = stats["\\" + args.top]["num_cells_by_type"]
        instanced = by_type.get(module) or by_type.get("\\" + module)
        if stats.get("\\" + module, {}).get("num_cells", {}).get("count") or not instanced:
            fail(f"area.json does not hold {module} as a black box")

    # A stand-in top lists the units it holds, the whole design every unit of its STEPS
    rows = []
    sources = [run["stats"] for run in engine_runs] + [stats]
    for label, module, unit_steps in ENGINE_UNITS:
        source = next((entry for entry in sources
                       if module_variants(entry, module) and
                       not (module in engine_figures and entry is stats)), stats)
        variants = module_variants(source, module)
        if not variants and whole and steps in unit_steps:
            fail(f"area.json has no module {module}")
        if variants and steps not in unit_steps:
            fail(f"area.json has module {module}, which STEPS = {steps} does not use")
        for variant in variants:
            name = label if len(variants) == 1 else f"{label}, {variant.rsplit('_', 1)[1]}"
            rows.append((name, variant, module_figures(source, variant)))
    for label, names in TOP_UNITS if whole else []:
        figures = Figures()
        modules = []
        for name in names:
            if name not in instances:
                fail(f"netlist top has no instance {name}")
            modules.append(instances[name])
            figures.add(module_figures(stats, instances[name], engine_figures))
        rows.append((label, ", ".join(modules), figures))
    total = module_figures(stats, args.top, engine_figures)
    rows.append(("whole design", args.top, total))

    words = netlist.split()
    engines = sum(1 for cell in words if cell == "rsc_siso_engine")
    map_engines = sum(1 for cell in words if cell == "rsc_map_engine")
    print()
    if engine_runs:
        print("split build: each engine mapped and timed once in its own run, the rest with the engines as "
              "black boxes and their timing models, and the engines' figures added once per instance")
    print(f"{'unit':34} {'module':40} {'cells':>10} {'area um2':>12} {'macros':>7} "
          f"{'macro um2':>12}")
    for label, module, figures in rows:
        print(f"{label:34} {module[:40]:40} {figures.cells:>10,} {figures.area:>12,.0f} "
              f"{figures.macros:>7} {figures.macro_area:>12,.0f}")
    print(f"SISO engine instances in the netlist: {engines}, max-log-MAP engine instances: {map_engines}")
    if engine_runs and "S" in params:
        for module, count in (("rsc_siso_engine", engines), ("rsc_map_engine", map_engines)):
            if module in engine_figures and count != int(params["S"]):
                fail(f"netlist has {count} instances of {module} for S = {params['S']}")
    macro_counts = {}
    for text in [netlist] + [run["netlist"] for run in engine_runs]:
        for cell in re.findall(r"^\s+\\?(" + MACRO_PREFIX + r"\S+)\s", text, re.MULTILINE):
            macro_counts[cell] = macro_counts.get(cell, 0) + 1
    print("macro instances in the netlist modules, each module counted once: " +
          (", ".join(f"{count} {cell}" for cell, count in sorted(macro_counts.items())) or "none"))
    dual_port = any("_2P_" in cell for cell in macro_counts)
    if whole and steps == 2 and not dual_port:
        fail("no dual-port macro in the netlist at STEPS = 2")
    if steps == 1 and dual_port:
        fail("dual-port macro in the netlist at STEPS = 1")
    print(f"total area, cells and macros: {(total.area + total.macro_area) / 1e6:.3f} mm2")

    # Timing
    timing, setup = read_timing(args.dir)
    macro_match = re.search(r"^macro instances (\d+)$", timing, re.MULTILINE)
    setup_match = re.search(r"^worst setup slack (-?[0-9.]+) ns$", timing, re.MULTILINE)
    hold_match = re.search(r"^worst hold slack (-?[0-9.]+) ns$", timing, re.MULTILINE)
    tns_match = re.search(r"^tns max (-?[0-9.]+)$", timing, re.MULTILINE)
    if not (macro_match and setup_match and hold_match and tns_match):
        fail("timing.rpt summary lines not found")
    timed_macros = module_figures(stats, args.top).macros
    if int(macro_match.group(1)) != timed_macros:
        fail(f"STA sees {macro_match.group(1)} macros, the netlist {timed_macros}")
    models = re.findall(r"^engine model (\S+)$", timing, re.MULTILINE)
    if len(models) != len(engine_runs):
        fail(f"timing.rpt read {len(models)} engine models for {len(engine_runs)} engine runs")

    print()
    label = "the rest of the build, the engines by their models" if engine_runs else "the build"
    print(f"worst setup slack {float(setup_match.group(1)):.3f} ns, total negative slack "
          f"{float(tns_match.group(1)):.3f} ns, worst hold slack {float(hold_match.group(1)):.3f} ns "
          f"({label}, hold before clock tree synthesis, for information)")
    print()
    print(f"{'path group':12} {'worst setup slack ns':>22}")
    for group in GROUPS:
        slacks = [p["slack"] for p in setup if p["group"] == group]
        shown = f"{min(slacks):.3f}" if slacks else "no paths"
        print(f"{group:12} {shown:>22}")
    loop_names = [name for name, _ in LOOP_GROUPS]
    for group in sorted({p["group"] for p in setup} - set(GROUPS) - set(loop_names)):
        fail(f"unexpected path group {group}")

    # Engine runs of a split build, their ports timed in the run above through the models
    worst_build = float(setup_match.group(1))
    if engine_runs:
        print()
        print("engine runs, worst setup slack of the paths inside the engine (groups clk, macro_read, "
              "macro_write and the loops)")
        for run in engine_runs:
            inside = [p["slack"] for p in run["setup"] if p["group"] not in ("in2reg", "reg2out", "in2out")]
            if not inside:
                fail(f"no paths inside {run['module']} in {run['folder']}/timing.rpt")
            worst_build = min(worst_build, min(inside))
            print(f"{run['module']:20} {min(inside):>9.3f} ns, {run['figures'].cells:,} cells, "
                  f"{run['figures'].area / 1e6:.2f} mm2, {run['folder']}")
        print(f"worst setup slack of the split build {worst_build:.3f} ns")

    # Engine loops, each group's worst path
    print()
    print("engine loops, flop to flop paths into the unit, worst setup path of each group")
    print(f"{'path group':14} {'slack ns':>9} {'levels':>7}  startpoint -> endpoint")
    loop_sources = [(timing, setup)] + [(run["timing"], run["setup"]) for run in engine_runs]
    for group, label in LOOP_GROUPS:
        paths = []
        for text, source_paths in loop_sources:
            endpoints_match = re.search(r"^group " + group + r" endpoints (\d+)$", text, re.MULTILINE)
            if not endpoints_match:
                fail(f"timing.rpt does not say how many endpoints group {group} has")
            if int(endpoints_match.group(1)) > 0:
                paths += [p for p in source_paths if p["group"] == group]
        if not paths:
            if whole:
                fail(f"no {label} paths (group {group})")
            print(f"{group:14} {'no paths':>9}")
            continue
        worst = min(paths, key=lambda p: p["slack"])
        print(f"{group:14} {worst['slack']:>9.3f} {worst['levels']:>7}  {worst['start']} -> {worst['end']}")

    print()
    print(f"{WORST_PATHS} worst setup paths" + (" of the rest of the build" if engine_runs else ""))
    print(f"{'slack ns':>9}  {'group':11} startpoint -> endpoint")
    for path in sorted(setup, key=lambda p: p["slack"])[:WORST_PATHS]:
        print(f"{path['slack']:>9.3f}  {path['group']:11} {path['start']} -> {path['end']}")

    # Endpoints by unit
    endpoints = read_endpoints(os.path.join(args.dir, "endpoints.rpt"))
    units = {}
    for pin, slack in endpoints:
        count, failing, worst = units.get(unit_of(pin), (0, 0, None))
        worst = slack if worst is None else min(worst, slack)
        units[unit_of(pin)] = (count + 1, failing + (slack < 0.0), worst)
    worst_endpoint = min(slack for _, slack in endpoints)
    if abs(worst_endpoint - float(setup_match.group(1))) > 0.0015:
        fail(f"endpoints.rpt worst slack {worst_endpoint:.3f} ns differs from the summary")
    print()
    print("setup slack by unit, arrays of lanes and banks counted as one unit")
    print(f"{'unit':44} {'endpoints':>10} {'failing':>8} {'worst ns':>9}")
    for unit, (count, failing, worst) in sorted(units.items(), key=lambda item: item[1][2]):
        print(f"{unit:44} {count:>10,} {failing:>8,} {worst:>9.3f}")
    # A pin reached from several groups has one path per group
    reported = {path["end"] for path in parse_paths(read(os.path.join(args.dir, "unit_paths.rpt")))}
    if len(reported) != len(units):
        fail(f"unit_paths.rpt holds paths to {len(reported)} endpoints for {len(units)} units")
    print(f"worst path into each unit: {os.path.join(args.dir, 'unit_paths.rpt')}")
    failing = sum(entry[1] for entry in units.values())
    print(f"{failing} failing setup endpoints of {len(endpoints):,}")

    # Memory
    print()
    for folder in [args.dir] + args.engine:
        model = os.path.join(folder, "model.time")
        shown = f", timing model {peak_memory(model):.1f} GB" if folder in args.engine else ""
        print(f"peak memory, {folder}: yosys {peak_memory(os.path.join(folder, 'yosys.time')):.1f} GB, "
              f"OpenROAD {peak_memory(os.path.join(folder, 'sta.time')):.1f} GB{shown}")


def read_endpoints(path):
    # An endpoint reached from several groups is listed once per group
    worst = {}
    for line in read(path).splitlines():
        if not re.search(r"\((VIOLATED|MET)\)$", line):
            continue
        match = re.match(r"(\S+) .*?(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \((VIOLATED|MET)\)$", line)
        if not match:
            fail(f"endpoints.rpt: line not understood: {line.strip()}")
        slack = float(match.group(4))
        worst[match.group(1)] = min(slack, worst.get(match.group(1), slack))
    if not worst:
        fail("endpoints.rpt lists no endpoint")
    return list(worst.items())


if __name__ == "__main__":
    main()
