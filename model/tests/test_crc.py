# CRC forms

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from rsc_model import crc  # noqa: E402


def main():
    failures = 0
    rng = np.random.default_rng(11)
    for length, poly in sorted(crc.POLY_DEFAULT.items()):
        for count in (64, 100, 256, 1000, 8160):
            bits = rng.integers(0, 2, count).astype(np.uint8)
            bitwise = int(crc.crc_register(bits, length, poly)[0])
            columns = crc.crc_register_words(bits, length, poly)
            block = crc.crc_append(bits[None], length, poly)
            if bitwise != columns or not crc.crc_pass(block, length, poly)[0]:
                failures += 1
                print("FAIL crc %d over %d bits" % (length, count))
            block[0, int(rng.integers(0, block.shape[1]))] ^= 1
            if crc.crc_pass(block, length, poly)[0]:
                failures += 1
                print("FAIL crc %d misses a single error" % length)
        zeros = np.zeros((1, 512), dtype=np.uint8)
        if crc.crc_pass(zeros, length, poly)[0]:
            failures += 1
            print("FAIL crc %d passes an all-zero block" % length)
        print("  crc %d: bitwise and column forms agree" % length, flush=True)

    # check a known value: CRC-16 0x1021 from all ones over ASCII 123456789 is 0x29B1
    text = np.unpackbits(np.frombuffer(b"123456789", dtype=np.uint8))
    value = int(crc.crc_register(text, 16, 0x1021)[0])
    if value != 0x29B1:
        failures += 1
        print("FAIL crc 16 check value 0x%04x" % value)
    print("%s test_crc" % ("PASS" if failures == 0 else "FAIL"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
