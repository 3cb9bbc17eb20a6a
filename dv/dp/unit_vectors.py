#!/usr/bin/env python3
"""Vectors for the QPP generator and CRC unit testbenches."""

import argparse
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "model"))

from rsc_model import crc as crc_model  # noqa: E402
from rsc_model import qpp as qpp_model  # noqa: E402

ENGINES = {"large": 8, "small": 2}
WARMUP = 32


def qpp_case(args, rng, handle):
    # Start values from the slot derivation, expected addresses straight from the polynomial
    engines = ENGINES[args.build]
    while True:
        k = rng.choice([64, 92, 1000, 2048, 6144, 8188, 8192, rng.randrange(64, 8193)])
        rate = rng.choice(sorted(qpp_model.RATES))
        slot = qpp_model.slot_for(k, rate, seed=rng.randrange(1000))
        if slot.n % engines == 0:
            break
    d = qpp_model.derive(slot, engines)
    n, w = d["n"], d["w"]
    print("unit_vectors: qpp K %d rate %s N %d W %d f1 %d f2 %d" % (k, rate, n, w, slot.f1, slot.f2))
    steps = w + 2 * WARMUP
    values = [w, n, steps, d["qpp_off_pi"], d["qpp_off_delta"], d["qpp_bank_dd"], d["qpp_off_dd"]]
    values += d["qpp_bank_pi"] + d["qpp_bank_delta"]
    handle.write(" ".join("%d" % v for v in values) + "\n")
    for j in range(steps):
        row = []
        for t in range(engines):
            address = int(qpp_model.pi((t * w - WARMUP + j) % n, slot.f1, slot.f2, n))
            row += [address // w, address % w]
        handle.write(" ".join("%d" % v for v in row) + "\n")


def crc_case(rng, handle):
    # Random block, CRC run bit by bit as the expected value
    length = rng.choice([16, 24, 32])
    poly = {16: 0x1021, 24: 0x864CFB, 32: 0x04C11DB7}[length]
    if rng.random() < 0.5:
        poly = rng.randrange(1 << length) | 1
    k = rng.randrange(64, 8193)
    bits = [rng.randrange(2) for _ in range(k)]
    if rng.random() < 0.3:
        bits = [int(b) for b in crc_model.crc_append([bits[: k - length]], length, poly)[0]]
    expected = int(crc_model.crc_register([bits], length, poly)[0])
    cols = crc_model.crc_cols(length, poly)
    words = (k + 63) // 64
    handle.write("%d %d %d %d %d\n" % (length, k, words, poly, expected))
    handle.write(" ".join("%x" % c for c in cols) + "\n")
    for index in range(words):
        chunk = bits[64 * index: 64 * index + 64]
        value = sum(bit << position for position, bit in enumerate(chunk))
        handle.write("%x %d\n" % (value, len(chunk)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=["qpp", "crc"])
    parser.add_argument("--build", required=True, choices=sorted(ENGINES))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", type=int, default=8)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, args.unit + "_vectors.txt")
    with open(path, "w") as handle:
        handle.write("%d\n" % args.cases)
        for _ in range(args.cases):
            if args.unit == "qpp":
                qpp_case(args, rng, handle)
            else:
                crc_case(rng, handle)
    print("unit_vectors: wrote %d %s cases to %s" % (args.cases, args.unit, path), flush=True)


if __name__ == "__main__":
    main()
