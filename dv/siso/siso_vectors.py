#!/usr/bin/env python3
# SISO engine vector suites

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import vectors  # noqa: E402

OUTER_CODES = ["ff_2", "ff75_lsb", "ff75_msb", "rsc_1_5_7", "ff_8", "ff_16", "rsc_16", "rsc_16_msb"]
INNER_CODES = ["acc", "rec_7", "rec_7_t", "rec_8", "rec_16"]
RULES = ["hagenauer", "battail"]


def code_cases(mode, codes):
    cases = []
    for number, code in enumerate(codes):
        for rule in RULES:
            cases.append((f"{code}_{rule}_random", mode, code, rule, "random", 12, 150, 2, 1, 1))
            cases.append((f"{code}_{rule}_codeword", mode, code, rule, "codeword", 12, 150, 2, 1, 1))
        rule = RULES[number % 2]
        cases.append((f"{code}_{rule}_open", mode, code, rule, "random", 10, 120, 3, 0, 0))
    return cases


def corner_cases():
    cases = []
    for mode, codes in (("outer", ["ff_2", "ff75_lsb", "ff_8", "rsc_16"]),
                        ("inner", ["acc", "rec_7_t", "rec_8", "rec_16"])):
        for number, code in enumerate(codes):
            rule = RULES[number % 2]
            other = RULES[1 - number % 2]
            cases.append((f"{mode}_{code}_ties", mode, code, rule, "ties", 12, 100, 2, 1, 1))
            cases.append((f"{mode}_{code}_ties_open", mode, code, other, "ties", 12, 100, 2, 0, 0))
            cases.append((f"{mode}_{code}_erasures", mode, code, rule, "erasures", 12, 80, 2, 1, 1))
            cases.append((f"{mode}_{code}_maxmag", mode, code, other, "maxmag", 16, 100, 2, 1, 1))
            cases.append((f"{mode}_{code}_maxmag_open", mode, code, rule, "maxmag", 16, 100, 2, 0, 0))
        for steps in (1, 5, 31, 32, 33):
            code = codes[steps % len(codes)]
            cases.append((f"{mode}_short_{steps}", mode, code, "battail", "random", 8, steps, 3, 1, 1))
        cases.append((f"{mode}_scale0", mode, codes[1], "hagenauer", "random", 0, 60, 2, 1, 1))
        cases.append((f"{mode}_unknown_last", mode, codes[2], "battail", "codeword", 12, 90, 2, 0, 1))
        cases.append((f"{mode}_known_open", mode, codes[3], "hagenauer", "codeword", 12, 90, 3, 1, 0))
    return cases


SUITES = {
    "outer": lambda: code_cases("outer", OUTER_CODES),
    "inner": lambda: code_cases("inner", INNER_CODES),
    "codes": lambda: code_cases("outer", OUTER_CODES) + code_cases("inner", INNER_CODES),
    "corner": corner_cases,
}


def main(argv):
    if len(argv) != 4 or argv[1] not in SUITES:
        print("usage: siso_vectors.py {%s} SEED OUT" % ",".join(SUITES), flush=True)
        return 2
    suite, seed, out = argv[1], int(argv[2]), argv[3]
    cases = SUITES[suite]()
    os.makedirs(out, exist_ok=True)
    print(f"siso_vectors: suite {suite}, seed {seed}, {len(cases)} cases", flush=True)
    for number, (name, mode, code, rule, profile, scale, steps, windows, known, last) in enumerate(cases):
        vectors.main(["siso", "--mode", mode, "--code", code, "--rule", rule, "--profile", profile,
                      "--scale", str(scale), "--steps", str(steps), "--windows", str(windows),
                      "--known", str(known), "--last", str(last), "--seed", str(seed * 1000 + number),
                      "--out", os.path.join(out, name)])
    with open(os.path.join(out, "cases.txt"), "w") as handle:
        for case in cases:
            handle.write(case[0] + "\n")
    print(f"siso_vectors: wrote {len(cases)} cases to {out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
