#!/usr/bin/env python3
"""Module merge for hierarchical synthesis."""

# The slang frontend keeps hierarchy by giving every instance its own module. This script merges
# modules whose bodies are the same, so that the eight SISO engines of the large build are
# synthesized once. Auto-named objects ($sel$12) are renamed by order of appearance before the
# compare, because their numbers come from a global counter. Black boxes are left out and read
# again from their liberty views.

import re
import sys

AUTO_NAME = re.compile(r"\$[^\s$]*\$\S*")
CELL_LINE = re.compile(r"^(\s*cell )(\S+)( .*)$")


def parse(path):
    header = []
    modules = []
    attributes = []
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                if line.startswith("attribute "):
                    attributes.append(line)
                elif line.startswith("module "):
                    current = {
                        "name": line.split()[1],
                        "attributes": attributes,
                        "body": [],
                    }
                    attributes = []
                elif line.strip() and not line.startswith("autoidx"):
                    header.append(line)
            elif line == "end\n":
                modules.append(current)
                current = None
            else:
                current["body"].append(line)
    if current is not None or attributes:
        sys.exit(f"FAIL: {path} ends inside a module")
    return header, modules


def base_name(name):
    return name.split("$", 1)[0]


def is_blackbox(module):
    return any(line.startswith("attribute \\blackbox 1") for line in module["attributes"])


def body_key(module, representative):
    names = {}

    def rename(match):
        return names.setdefault(match.group(0), f"$n{len(names)}")

    lines = []
    for line in module["body"]:
        cell = CELL_LINE.match(line)
        if cell:
            line = cell.group(1) + representative.get(cell.group(2), cell.group(2)) + cell.group(3)
        lines.append(AUTO_NAME.sub(rename, line))
    return base_name(module["name"]), "".join(lines)


def merge(modules):
    representative = {}
    while True:
        groups = {}
        for module in modules:
            if is_blackbox(module) or module["name"] in representative:
                continue
            key = body_key(module, representative)
            groups.setdefault(key, []).append(module["name"])
        merged = 0
        for names in groups.values():
            for name in names[1:]:
                representative[name] = names[0]
                merged += 1
        if merged == 0:
            return representative


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: merge_modules.py <in.il> <out.il>")
    header, modules = parse(sys.argv[1])
    print(f"merge_modules: {len(modules)} modules read")

    representative = merge(modules)
    kept = [m for m in modules if m["name"] not in representative and not is_blackbox(m)]

    # Name each kept module after its source module, numbered where several variants remain
    variants = {}
    for module in kept:
        variants.setdefault(base_name(module["name"]), []).append(module["name"])
    new_name = {}
    for base, names in variants.items():
        for index, name in enumerate(names):
            new_name[name] = base if len(names) == 1 else f"{base}_v{index + 1}"
    for old, rep in representative.items():
        new_name[old] = new_name[rep]

    with open(sys.argv[2], "w") as handle:
        handle.writelines(header)
        for module in kept:
            handle.writelines(module["attributes"])
            handle.write(f"module {new_name.get(module['name'], module['name'])}\n")
            for line in module["body"]:
                cell = CELL_LINE.match(line)
                if cell and cell.group(2) in new_name:
                    line = cell.group(1) + new_name[cell.group(2)] + cell.group(3) + "\n"
                handle.write(line)
            handle.write("end\n")

    for base, names in sorted(variants.items()):
        instances = sum(1 for old in new_name if base_name(old) == base)
        if instances > 1:
            print(f"merge_modules: {base[1:]}: {instances} instances share {len(names)} modules")
    print(f"merge_modules: {len(kept)} modules written to {sys.argv[2]}")


if __name__ == "__main__":
    main()
