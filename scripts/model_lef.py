#!/usr/bin/env python3
"""Abstract LEF of a timing model, so that OpenROAD can link the cell."""

import argparse
import re
import sys

PIN = re.compile(r'^\s*pin\s*\(\s*"?([^")]+)"?\s*\)\s*\{')
DIRECTION = re.compile(r"^\s*direction\s*:\s*(input|output|inout)\s*;")
CELL = re.compile(r'^\s*cell\s*\(\s*"?([^")]+)"?\s*\)\s*\{')
PIN_PITCH = 0.5


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", required=True)
    parser.add_argument("--lef", required=True)
    args = parser.parse_args()

    # Collect the cell and the direction of every bit pin
    print(f"model_lef: reading {args.lib}")
    cells = []
    pins = []
    pending = None
    with open(args.lib) as handle:
        for line in handle:
            cell = CELL.match(line)
            if cell:
                cells.append(cell.group(1))
            pin = PIN.match(line)
            if pin:
                pending = pin.group(1)
                continue
            direction = DIRECTION.match(line)
            if direction and pending is not None:
                pins.append((pending, direction.group(1).upper()))
                pending = None
    if len(cells) != 1:
        fail(f"{args.lib} holds {len(cells)} cells, one expected")
    if not pins or pending is not None:
        fail(f"pins of {args.lib} not understood")

    # Place the pins in a column on the left edge of a square block
    height = len(pins) * PIN_PITCH + 1.0
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', f"MACRO {cells[0]}",
             "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", f"  SIZE {height:.1f} BY {height:.1f} ;"]
    for index, (name, direction) in enumerate(pins):
        bottom = index * PIN_PITCH
        lines += [f"  PIN {name}", f"    DIRECTION {direction} ;", "    USE SIGNAL ;", "    PORT",
                  "      LAYER Metal2 ;", f"        RECT 0 {bottom:.1f} 0.2 {bottom + 0.2:.1f} ;", "    END",
                  f"  END {name}"]
    lines += [f"END {cells[0]}", "END LIBRARY"]
    with open(args.lef, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"model_lef: {cells[0]} with {len(pins)} pins written to {args.lef}")


if __name__ == "__main__":
    main()
