# Renumbering, packing, slot derivations and legal block sizes

import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from rsc_model import codes, qpp  # noqa: E402
from rsc_model.trellis import renumber  # noqa: E402


def check_renumbering():
    failures = 0
    pairs = [("ff75_lsb", "ff75_msb"), ("rsc_16", "rsc_16_msb")]
    for lsb, msb in pairs:
        if codes.trellis(lsb).packed() != codes.trellis(msb).packed():
            failures += 1
            print("FAIL %s and %s renumber differently" % (lsb, msb))
    direct = codes.trellis("rec_7")
    transposed = codes.trellis("rec_7_t")
    if not (np.array_equal(direct.lab_m, transposed.lab_m) and np.array_equal(direct.lab_c, transposed.lab_c)):
        failures += 1
        print("FAIL transposed 1/(1+D+D^2) labels differ from the direct form")
    for name in list(codes.OUTER) + list(codes.INNER):
        if not codes.trellis(name).valid:
            failures += 1
            print("FAIL %s is flagged invalid" % name)
    for name in codes.MALFORMED:
        trellis = codes.trellis(name)
        if trellis.valid:
            failures += 1
            print("FAIL %s is accepted" % name)
        else:
            print("  %s rejected: %s" % (name, trellis.reason), flush=True)

    # relabel random shift-register codes with random permutations that keep state 0
    rng = np.random.default_rng(21)
    for trial in range(200):
        nu = int(rng.integers(1, 5))
        count = 1 << nu
        flips = rng.integers(0, 2, count)
        rows = [(q, ((q << 1) | s) & (count - 1), int(s ^ flips[q]), int(rng.integers(0, 4)))
                for q in range(count) for s in (0, 1)]
        order = rng.permutation(len(rows))
        rows = [rows[i] for i in order]
        mapping = np.concatenate([[0], 1 + rng.permutation(count - 1)])
        relabelled = [(int(mapping[qs]), int(mapping[qe]), m, c) for qs, qe, m, c in rows]
        base = renumber(rows, nu)
        other = renumber(relabelled, nu)
        if not base.valid or other.packed() != base.packed():
            failures += 1
            print("FAIL relabelled table trial %d nu %d" % (trial, nu))
            break
    print("  renumbering survives random relabelling", flush=True)
    return failures


def shift_register_shape(rows, count):
    """True when some numbering that keeps state 0 turns every edge into a distinct shift-register edge."""
    if len({(qs, qe) for qs, qe, _, _ in rows}) != len(rows) or not any(qs == qe == 0 for qs, qe, _, _ in rows):
        return False
    for rest in itertools.permutations(range(1, count)):
        number = (0,) + rest
        if all(number[qe] >> 1 == number[qs] & (count // 2 - 1) for qs, qe, _, _ in rows):
            return True
    return False


def check_against_search():
    """Random two-regular tables of 4 and 8 states: renumbering accepts exactly the shift-register graphs."""
    failures = 0
    rng = np.random.default_rng(23)
    accepted = 0
    for trial in range(600):
        nu = 2 if trial % 3 else 3
        count = 1 << nu
        if trial % 2:
            targets = np.repeat(np.arange(count), 2)
            rng.shuffle(targets)
            rows = [(e // 2, int(targets[e]), e % 2, 0) for e in range(2 * count)]
        else:
            mapping = np.concatenate([[0], 1 + rng.permutation(count - 1)])
            rows = [(int(mapping[q]), int(mapping[((q << 1) | s) % count]), s, 0) for q in range(count) for s in (0, 1)]
            if trial % 4 == 0:
                i, j = rng.choice(2 * count, 2, replace=False)
                rows[i], rows[j] = (rows[i][0], rows[j][1], rows[i][2], 0), (rows[j][0], rows[i][1], rows[j][2], 0)
        valid = renumber(rows, nu).valid
        accepted += valid
        if valid != shift_register_shape(rows, count):
            failures += 1
            print("FAIL renumbering disagrees with the search on %s" % rows)
            break
    print("  renumbering agrees with an exhaustive search (%d of 600 tables valid)" % accepted, flush=True)
    return failures


def check_slots():
    failures = 0
    expected = {("1/2", 8): (8192, 16392), ("1/2", 2): (8192, 16392), ("2/3", 8): (8188, 12288),
                ("2/3", 2): (8192, 12294), ("3/4", 8): (8192, 10928), ("3/4", 2): (8192, 10928),
                ("4/5", 8): (8188, 10240), ("4/5", 2): (8191, 10244)}
    for (rate, engines), (k_max, n) in expected.items():
        period, mask = qpp.RATES[rate]
        legal = qpp.legal_k(period, mask, engines)
        slot = qpp.Slot(k=legal[-1], period=period, mask=mask)
        if (legal[-1], slot.n) != (k_max, n):
            failures += 1
            print("FAIL largest K rate %s S %d: %d, N %d" % (rate, engines, legal[-1], slot.n))
    print("  largest legal K per rate and build as published", flush=True)

    # check the derived QPP lanes against a direct walk of pi
    for k, rate, engines in ((64, "1/2", 8), (2048, "1/2", 8), (1000, "2/3", 2), (4092, "4/5", 8), (300, "3/4", 2)):
        slot = qpp.slot_for(k, rate, 16)
        if slot.n % engines:
            continue
        if not qpp.is_permutation(slot.f1, slot.f2, slot.n):
            failures += 1
            print("FAIL picked polynomial is not a permutation")
        derived = qpp.derive(slot, engines)
        n, w = derived["n"], derived["w"]
        values = qpp.pi(np.arange(n), slot.f1, slot.f2, n)
        for j in range(-32, w + 32):
            lanes = [int(values[(t * w + j) % n]) for t in range(engines)]
            if len({v % w for v in lanes}) != 1 or len({v // w for v in lanes}) != engines:
                failures += 1
                print("FAIL QPP lanes collide at offset %d" % j)
                break
        pi_value = [derived["qpp_bank_pi"][t] * w + derived["qpp_off_pi"] for t in range(engines)]
        delta = [derived["qpp_bank_delta"][t] * w + derived["qpp_off_delta"] for t in range(engines)]
        dd = derived["qpp_bank_dd"] * w + derived["qpp_off_dd"]
        for step in range(w + 64):
            for t in range(engines):
                if pi_value[t] != values[(t * w - 32 + step) % n]:
                    failures += 1
                    print("FAIL QPP generator lane %d step %d" % (t, step))
                    break
                pi_value[t] = (pi_value[t] + delta[t]) % n
                delta[t] = (delta[t] + dd) % n
        punct = qpp.Punctured(slot)
        for t in range(engines):
            bit = max(t * w - 64, 0)
            if punct.step_of[bit] != derived["rd_step"][t] or punct.first[derived["own_step"][t]] < t * w:
                failures += 1
                print("FAIL read or own step of lane %d" % t)
        print("  slot K %d rate %s S %d derivations consistent" % (k, rate, engines), flush=True)
    return failures


def main():
    failures = check_renumbering() + check_against_search() + check_slots()
    print("%s test_trellis" % ("PASS" if failures == 0 else "FAIL"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
