#!/usr/bin/env python3
"""Top-level vectors for the cover-point cases, written by the model through rsc_tb_vectors.py."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rsc_tb_vectors as vectors  # noqa: E402
from rsc_tb_vectors import qpp  # noqa: E402

WARM_UP = 32
SEED_TRIES = 2000

# Cases added to the table of rsc_tb_vectors.py, in its own fields
CASES = {
    "tail_warm_up": dict(k=512, rate="1/2", crc=16, jobs=2, max_iter=6, stop=1),
}


def tail_in_warm_up(slot, engines):
    """True when an inner position of the last segment's warm-up reads an outer tail bit."""
    keep0, keep1 = slot.keeps(slot.k + qpp.TAIL_STEPS)
    tail = int(keep0[slot.k:].sum() + keep1[slot.k:].sum())
    first = (engines - 1) * (slot.n // engines)
    positions = np.arange(max(first - WARM_UP, 0), first)
    return bool(np.any(qpp.pi(positions, slot.f1, slot.f2, slot.n) >= slot.n - tail))


def main():
    case, build = sys.argv[1], sys.argv[2]
    vectors.CASES.update(CASES)
    if case == "tail_warm_up":
        engines = vectors.BUILDS[build]
        plain = qpp.slot_for

        # Draw permutations until one puts a tail bit in the last segment's warm-up
        def slot_for(*args, seed=0, **kwargs):
            for attempt in range(SEED_TRIES):
                slot = plain(*args, seed=seed + attempt, **kwargs)
                if tail_in_warm_up(slot, engines):
                    vectors.say("cover vectors: f1 %d f2 %d after %d draws" % (slot.f1, slot.f2, attempt + 1))
                    return slot
            sys.exit("cover vectors: no permutation with a tail bit in the last warm-up")

        qpp.slot_for = slot_for
    vectors.main()


if __name__ == "__main__":
    main()
