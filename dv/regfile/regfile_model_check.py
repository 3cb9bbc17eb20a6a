#!/usr/bin/env python3
"""Compare the slot and table commits logged by tb_regfile with the reference model."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import qpp, trellis  # noqa: E402

CRC_CODES = {0: 0, 16: 16, 24: 24, 32: 32}
MAX_ALGORITHM = 2


def check_slots(path):
    lines = open(path).read().split("\n")
    position = 0
    cases = 0
    failures = 0
    while position < len(lines):
        line = lines[position]
        position += 1
        if not line.strip() or line.startswith("  "):
            continue
        fields = [int(x) for x in line.split()]
        engines, k, period, mask, f1, f2, crc_len, poly, scale, algorithm, valid, s_divides_n, n, usable = fields
        slot = qpp.Slot(k=k, period=period, mask=mask, f1=f1, f2=f2, crc_len=crc_len, crc_poly=poly,
                        scale=scale)
        cases += 1
        problems = []
        legal_range = 1 <= period <= 8 and k <= 8192
        expected_n = slot.n if legal_range else 0
        if n != expected_n:
            problems.append("n %d, model %d" % (n, expected_n))
        if legal_range:
            model = qpp.derive(slot, engines)
            model_valid = int(model["valid"] and algorithm <= MAX_ALGORITHM)
            if valid != model_valid or s_divides_n != model["s_divides_n"]:
                problems.append("valid %d/%d s_divides_n %d/%d" % (valid, model_valid, s_divides_n,
                                                                   model["s_divides_n"]))
        if usable:
            values = [int(x) for x in lines[position].split()]
            position += 1
            lanes = []
            for _ in range(engines):
                lanes.append([int(x) for x in lines[position].split()])
                position += 1
            w, delta0, dd, off_pi, off_delta, off_dd, bank_dd, _ = values
            got = {
                "w": w, "enc_delta0": delta0, "enc_dd": dd, "qpp_off_pi": off_pi,
                "qpp_off_delta": off_delta, "qpp_off_dd": off_dd, "qpp_bank_dd": bank_dd,
                "qpp_bank_pi": [lane[0] for lane in lanes], "qpp_bank_delta": [lane[1] for lane in lanes],
                "rd_step": [lane[2] for lane in lanes], "rd_phase": [lane[3] for lane in lanes],
                "own_step": [lane[4] for lane in lanes],
            }
            for name, value in got.items():
                if list(model[name]) != value if isinstance(value, list) else model[name] != value:
                    problems.append("%s differs" % name)
        if problems:
            failures += 1
            print("FAIL slot K %d P %d mask 0x%x: %s" % (k, period, mask, ", ".join(problems)))
    return cases, failures


def check_tables(path):
    cases = 0
    failures = 0
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        inner, nu = int(fields[0]), int(fields[1])
        rows = [int(x) for x in fields[2:34]]
        got = int(fields[34], 16)
        model = trellis.from_values(rows, nu, inner=bool(inner))
        cases += 1
        if model.packed() != got:
            failures += 1
            print("FAIL table nu %d inner %d: rtl %x, model %s (%s)" % (nu, inner, got, model.packed_hex(),
                                                                      model.reason))
    return cases, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output folder of a tb_regfile run")
    args = parser.parse_args()
    total = 0
    failed = 0
    for name, checker in (("slot_cases.txt", check_slots), ("table_cases.txt", check_tables)):
        path = os.path.join(args.out, name)
        if not os.path.exists(path):
            print("FAIL %s missing" % path)
            return 1
        cases, failures = checker(path)
        print("%s: %d cases, %d differ from the model" % (name, cases, failures))
        total += cases
        failed += failures
    if total == 0 or failed:
        print("FAIL regfile model check")
        return 1
    print("PASS regfile model check, %d cases" % total)
    return 0


if __name__ == "__main__":
    sys.exit(main())
