#!/usr/bin/env python3
"""Input stamp of a unit layout."""

import argparse
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
CONFIG = "syn/config.mk"
STAMP = "layout.stamp"
FLOW_FOLDERS = ("logs", "objects", "reports", "results")
# Make command-line settings that only choose or place a run, with those that begin with PNR_
RUN_SETTINGS = ("DESIGN", "DESIGN_PARAMS", "NUM_CORES", "BUILD", "OUT", "FLOW_HOME")


class StampError(Exception):
    pass


def read_text(path):
    try:
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            return handle.read()
    except OSError as error:
        raise StampError(f"cannot read {path}: {error.strerror}") from error


def check_params(params):
    if len(params) % 2:
        raise StampError(f"DESIGN_PARAMS '{' '.join(params)}' is not pairs of name and value")
    return dict(zip(params[0::2], params[1::2]))


def verilog_files():
    """Sources that the flow reads for every top, in the order of syn/config.mk."""
    text = read_text(CONFIG)
    lists = re.findall(r"grep -v '\^\\#' \$\(REPO_ROOT\)/(\S+?)\)", text)
    if len(lists) != 1:
        raise StampError(f"cannot find the RTL file list of VERILOG_FILES in {CONFIG}")
    files = [lists[0]]
    for line in read_text(lists[0]).splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            files.append(line)
    return files


def strip_comments(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", " ", text, flags=re.S)


def closing_paren(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    raise ValueError("unbalanced parentheses")


def top_parameters(top):
    """Parameters of the layout top that DESIGN_PARAMS can set, from its source."""
    unit = f"syn/units/{top}.sv"
    sources = [unit] if os.path.exists(os.path.join(ROOT, unit)) else verilog_files()[1:]
    for source in sources:
        text = strip_comments(read_text(source))
        match = re.search(rf"\bmodule\s+{re.escape(top)}\b", text)
        if match:
            break
    else:
        raise StampError(f"no module {top} in syn/units or the RTL file list")

    # Skip the package imports of the header
    position = match.end()
    while True:
        imports = re.match(r"\s*import\s[^;]*;", text[position:])
        if not imports:
            break
        position += imports.end()

    # Take the parameter port list, or else the parameters of the body
    header = re.match(r"\s*#\s*\(", text[position:])
    if not header:
        body = text[position:text.find("endmodule", position)]
        return {name for declaration in re.findall(r"\bparameter\b([^;]*);", body)
                for name in re.findall(r"(\w+)\s*=(?!=)", declaration)}
    start = position + header.end() - 1
    try:
        items = split_items(text[start + 1:closing_paren(text, start)])
    except ValueError as error:
        raise StampError(f"cannot read the parameters of {top} in {source}: {error}") from error
    names = set()
    keyword = "parameter"
    for item in items:
        words = re.findall(r"[A-Za-z_]\w*", item.split("=", 1)[0])
        if not words:
            raise StampError(f"cannot read parameter '{item.strip()}' of {top} in {source}")
        if words[0] in ("parameter", "localparam"):
            keyword = words[0]
        if keyword == "parameter":
            names.add(words[-1])
    return names


def split_items(text):
    items = []
    depth = 0
    current = ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current)
            current = ""
        else:
            current += char
    if current.strip():
        items.append(current)
    return items


def layout_steps(top, params):
    """STEPS of the layout, which picks the unit's settings, or '' for a top without it."""
    values = check_params(params)
    has_steps = "STEPS" in top_parameters(top)
    if has_steps and "STEPS" not in values:
        raise StampError(f"{top} has a STEPS parameter, so DESIGN_PARAMS must give STEPS, "
                         "the value that picks the unit's settings")
    if not has_steps and "STEPS" in values:
        raise StampError(f"{top} has no STEPS parameter, but DESIGN_PARAMS gives STEPS")
    return values.get("STEPS", "")


def hierarchy_files(top):
    """RTL files of the top's hierarchy, its packages and interfaces among them.

    Every file of the RTL list holds the module, package or interface of its own name, so a file
    belongs to the hierarchy when a file already in it names that identifier. The flow reads the
    whole list, but only these files can change the layout's netlist.
    """
    listed = verilog_files()[1:]
    by_name = {os.path.splitext(os.path.basename(name))[0]: name for name in listed}
    unit = f"syn/units/{top}.sv"
    if os.path.exists(os.path.join(ROOT, unit)):
        start = unit
    elif top in by_name:
        start = by_name[top]
    else:
        raise StampError(f"no module {top} in syn/units or the RTL file list")

    found = [start]
    pending = [start]
    while pending:
        text = strip_comments(read_text(pending.pop()))
        for name in sorted(set(re.findall(r"\b[A-Za-z_]\w*\b", text)) & by_name.keys()):
            if by_name[name] not in found:
                found.append(by_name[name])
                pending.append(by_name[name])
    return [name for name in found if name != unit]


def flow_settings(top, params):
    """Exported settings of syn/config.mk as the flow sees them for this layout.

    Only these reach the flow, so a setting of another unit does not change the stamp. The
    values are those of make itself, with the paths of this tree and of the work folder made
    relative, so that stamps of two checkouts of one tree agree.
    """
    config = read_text(CONFIG)
    names = sorted(set(re.findall(r"^\s*export\s+([A-Za-z_]\w*)", config, flags=re.M))
                   - {"VERILOG_FILES", "NUM_CORES", "DESIGN_NAME", "VERILOG_TOP_PARAMS"})
    with tempfile.TemporaryDirectory() as work:
        makefile = os.path.join(work, "dump.mk")
        with open(makefile, "w") as handle:
            handle.write(f"include {os.path.join(ROOT, CONFIG)}\n")
            handle.write("dump:\n" + "".join(f"\t@printf '%s=%s\\n' {name} \"$${name}\"\n" for name in names))
        environment = {key: value for key, value in os.environ.items()
                       if key not in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS")}
        result = subprocess.run(
            ["make", "--no-print-directory", "-s", "-f", makefile, "dump", f"DESIGN_NAME={top}",
             f"VERILOG_TOP_PARAMS={' '.join(params)}", f"WORK_HOME={work}/work"],
            capture_output=True, text=True, env=environment, cwd=ROOT)
        if result.returncode != 0:
            raise StampError(f"cannot read the settings of {CONFIG} for {top}: "
                             + (result.stderr.strip().splitlines() or ["make failed"])[-1])
        # Take the macro liberty copies that syn/config.mk writes into the work folder
        digest = hashlib.sha256()
        for name in sorted(glob.glob(f"{work}/work/sram_lib/*")):
            with open(name, "rb") as handle:
                digest.update(os.path.basename(name).encode() + b"\0" + handle.read())
        settings = []
        for line in result.stdout.splitlines():
            line = line.replace(ROOT + "/", "REPO/").replace(f"{work}/work", "WORK")
            settings.append(" ".join(line.split()))
    settings.append(f"SRAM_LIB_COPIES={digest.hexdigest()}")
    if len(settings) != len(names) + 1:
        raise StampError(f"read {len(settings)} settings of {CONFIG} for {top}, expected {len(names)}")
    return settings


def layout_inputs(top, settings):
    """Files of this tree that the layout of the top depends on."""
    files = hierarchy_files(top)
    # Add the scripts and constraints that the settings name, and the top's own files
    for setting in settings:
        for word in setting.split("=", 1)[1].split():
            if word.startswith("REPO/") and not word.startswith("REPO/rtl/"):
                files.append(word[len("REPO/"):])
    files += glob.glob(f"syn/units/{glob.escape(top)}.sv", root_dir=ROOT)
    files += glob.glob(f"syn/units/{glob.escape(top)}_*", root_dir=ROOT)

    # Add the scripts that a floorplan or hook script sources
    pending = [name for name in files if name.endswith(".tcl")]
    while pending:
        for name in re.findall(r"[\w-]+\.tcl\b", strip_comments(read_text(pending.pop()))):
            for folder in ("syn", "syn/units"):
                path = f"{folder}/{name}"
                if path not in files and os.path.isfile(os.path.join(ROOT, path)):
                    files.append(path)
                    pending.append(path)

    unique = []
    for name in files:
        if os.path.isfile(os.path.join(ROOT, name)) and name not in unique:
            unique.append(name)
    return unique


def command_settings():
    """Settings on the make command line, which the flow takes over those of syn/config.mk."""
    match = re.search(r"(?:^| )-- (.*)$", os.environ.get("MAKEFLAGS", ""))
    settings = []
    for word in re.split(r"(?<!\\) ", match.group(1)) if match else []:
        name = word.split("=", 1)[0]
        if word and name not in RUN_SETTINGS and not name.startswith("PNR_"):
            settings.append(word.replace("\\ ", " "))
    return sorted(settings)


def stamp_text(top, params, settings=()):
    layout_steps(top, params)
    lines = [f"top {top}", f"params {' '.join(params)}".rstrip()]
    lines += [f"setting {setting}" for setting in settings]
    config = flow_settings(top, params)
    lines += [f"config {setting}" for setting in config]
    for path in layout_inputs(top, config):
        with open(os.path.join(ROOT, path), "rb") as handle:
            lines.append(f"{hashlib.sha256(handle.read()).hexdigest()}  {path}")
    return "\n".join(lines) + "\n"


def parse_stamp(text, path):
    fields = {"top": None, "params": None, "settings": [], "config": {}}
    files = {}
    for number, line in enumerate(text.splitlines(), 1):
        key = re.fullmatch(r"(top|params)(?: (.*))?", line)
        setting = re.fullmatch(r"setting (.+)", line)
        config = re.fullmatch(r"config (\w+)=(.*)", line)
        digest = re.fullmatch(r"([0-9a-f]{64})  (\S+)", line)
        if key:
            fields[key.group(1)] = key.group(2) or ""
        elif setting:
            fields["settings"].append(setting.group(1))
        elif config:
            fields["config"][config.group(1)] = config.group(2)
        elif digest:
            files[digest.group(2)] = digest.group(1)
        else:
            raise StampError(f"{path}:{number}: cannot parse '{line}'")
    if None in fields.values():
        raise StampError(f"{path}: no top or params line")
    return fields, files


def quoted(words):
    return f"'{' '.join(words)}'" if words else "none"


def differences(work, top, params, settings=()):
    """Why the layout in the work folder is not one of this tree's inputs, empty when it is."""
    path = os.path.join(work, STAMP)
    if not os.path.exists(path):
        return [f"no input stamp {path}, so the layout may be of other inputs "
                "(a layout started before make pnr wrote stamps has none)"]
    try:
        with open(path, errors="replace") as handle:
            old_fields, old_files = parse_stamp(handle.read(), path)
    except StampError as error:
        return [str(error)]
    new_fields, new_files = parse_stamp(stamp_text(top, params, settings), "this tree")

    found = []
    if old_fields["top"] != top:
        found.append(f"stamp {path} is of top {old_fields['top']}")
    if old_fields["params"] != new_fields["params"]:
        found.append(f"laid out with DESIGN_PARAMS {quoted(old_fields['params'].split())}, "
                     f"now {quoted(params)}")
    if old_fields["settings"] != new_fields["settings"]:
        found.append(f"laid out with the make command-line settings {quoted(old_fields['settings'])}, "
                     f"now {quoted(new_fields['settings'])}")
    changed = sorted(name for name in set(old_fields["config"]) | set(new_fields["config"])
                     if old_fields["config"].get(name) != new_fields["config"].get(name))
    if changed:
        shown = ", ".join(changed[:4]) + (f" and {len(changed) - 4} more" if len(changed) > 4 else "")
        found.append(f"flow settings of {CONFIG} changed since the layout: {shown}")
    for label, names in (
            ("changed since the layout", [n for n in new_files if old_files.get(n, new_files[n]) != new_files[n]]),
            ("not read by the layout", [n for n in new_files if n not in old_files]),
            ("no longer read", [n for n in old_files if n not in new_files])):
        if names:
            shown = ", ".join(names[:4]) + (f" and {len(names) - 4} more" if len(names) > 4 else "")
            found.append(f"{label}: {shown}")
    return found


def prepare(work, top, params):
    """Clear a work folder of a layout of other inputs and write the stamp of this tree."""
    settings = command_settings()
    text = stamp_text(top, params, settings)
    outputs = [os.path.join(work, name) for name in FLOW_FOLDERS
               if os.path.isdir(os.path.join(work, name))]
    if outputs:
        causes = differences(work, top, params, settings)
        if causes:
            print(f"pnr_stamp: {work} holds a layout of other inputs, starting over")
            for cause in causes:
                print(f"pnr_stamp:   {cause}")
            for folder in outputs:
                shutil.rmtree(folder)
        else:
            print(f"pnr_stamp: {work} holds a layout of this tree's inputs, resuming")
    os.makedirs(work, exist_ok=True)
    path = os.path.join(work, STAMP)
    with open(path + ".new", "w") as handle:
        handle.write(text)
    os.replace(path + ".new", path)
    print(f"pnr_stamp: wrote {path} with {len(text.splitlines()) - 2 - len(settings)} input files"
          + (f" and the settings {' '.join(settings)}" if settings else ""))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("steps", "prepare", "check", "show"))
    parser.add_argument("top", help="layout top, the flow's DESIGN_NAME")
    parser.add_argument("params", nargs="*", help="DESIGN_PARAMS, pairs of name and value")
    parser.add_argument("--work", help="work folder of the layout (prepare and check)")
    args = parser.parse_args()
    if args.action in ("prepare", "check") and not args.work:
        parser.error(f"{args.action} needs --work")

    try:
        if args.action == "steps":
            print(layout_steps(args.top, args.params))
        elif args.action == "show":
            sys.stdout.write(stamp_text(args.top, args.params))
        elif args.action == "prepare":
            prepare(args.work, args.top, args.params)
        else:
            causes = differences(args.work, args.top, args.params)
            for cause in causes:
                print(f"FAIL: {args.work}: {cause}")
            if causes:
                return 1
            print(f"pnr_stamp: {args.work} holds a layout of this tree's inputs")
    except StampError as error:
        print(f"FAIL: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
