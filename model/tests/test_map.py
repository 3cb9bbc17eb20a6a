# Max-log-MAP engine cross-checks

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rsc_model import codes, map_siso  # noqa: E402
from rsc_model.vectors import siso_inputs  # noqa: E402
import scalar_map  # noqa: E402

CASES = [("inner", "acc"), ("inner", "rec_7_t"), ("inner", "rec_4_n"), ("inner", "rec_8"), ("inner", "rec_16_n"),
         ("outer", "ff_2"), ("outer", "ff75_lsb"), ("outer", "ff75_msb"), ("outer", "ff_7_6"), ("outer", "rsc_1_5_7"),
         ("outer", "ff_8"), ("outer", "ff_16"), ("outer", "rsc_16")]
PROFILES = ("random", "maxmag", "erasures", "ties", "codeword")
FIELDS = ("hm", "hc1", "hc0", "ext_a", "ext_b", "llr_m", "llr_c1", "llr_c0")
LONGEST = 130


def report(ok, message):
    print("  %s: %s" % (message, "ok" if ok else "wrong"), flush=True)
    if not ok:
        print("FAIL %s" % message)
    return 0 if ok else 1


def rows(result, lane, length):
    return [(s,) + tuple(result[name][lane, s] for name in FIELDS) for s in range(length)]


def same_rows(reference, vectorised, fixed):
    if len(reference) != len(vectorised):
        return False
    if fixed:
        return all(tuple(int(x) for x in row) == tuple(ref) for row, ref in zip(vectorised, reference))
    return all(np.allclose(row, ref) for row, ref in zip(vectorised, reference))


def stream_batch(mode, trellis, rng, fixed):
    """One lane per length 1 .. LONGEST, cycling through the start and end rules and the profiles."""
    lanes = LONGEST
    length = np.arange(1, lanes + 1)
    known = (np.arange(lanes) & 1).astype(bool)
    terminated = ((np.arange(lanes) >> 1) & 1).astype(bool)
    a = np.zeros((lanes, LONGEST), dtype=np.int64 if fixed else np.float64)
    b = np.zeros_like(a)
    for lane in range(lanes):
        profile = PROFILES[(lane // 4) % len(PROFILES)]
        a[lane], b[lane] = siso_inputs(profile, mode, trellis, LONGEST, rng)
    if not fixed:
        a += rng.uniform(-0.5, 0.5, a.shape)
        b += rng.uniform(-0.5, 0.5, b.shape)
    return a, b, length, known, terminated


def against_scalar():
    """Every length from 1 to 130 (every residue mod 32), known and unknown starts, open and terminated ends."""
    failures = 0
    rng = np.random.default_rng(21)
    for mode, name in CASES:
        trellis = codes.trellis(name)
        for fixed in (True, False):
            scale = int(rng.integers(0, 17))
            a, b, length, known, terminated = stream_batch(mode, trellis, rng, fixed)
            result = map_siso.run_stream(trellis, mode, scale, a, b, length, known, terminated, fixed)
            wrong = 0
            for lane in range(LONGEST):
                n = int(length[lane])
                reference = scalar_map.run_stream(trellis, mode, scale, list(a[lane, :n]), list(b[lane, :n]),
                                                  bool(known[lane]), bool(terminated[lane]), fixed)
                delivered = result["delivered"][lane]
                if not (same_rows(reference, rows(result, lane, n), fixed) and delivered[:n].all()
                        and not delivered[n:].any()):
                    wrong += 1
            failures += report(wrong == 0, "%s %s %s, lengths 1 to %d, %d streams differ from the scalar engine" %
                               (mode, name, "fixed" if fixed else "floating", LONGEST, wrong))
    return failures


def state_only_bit():
    """The second code bit of ff_7_6 is D + D^2, so both edges that leave a state carry the same bit."""
    trellis = codes.trellis("ff_7_6")
    edges = list(trellis.edges())
    same = all(c0 & 1 == other & 1 for p, _, _, c0 in edges for p2, _, _, other in edges if p == p2)
    varies = len({c & 1 for _, _, _, c in edges}) == 2
    return report(same and varies, "ff_7_6 second code bit depends only on the start state")


def erasures():
    """A stream of erasures decides 0 with zero extrinsics wherever both bit values are open."""
    failures = 0
    for mode, name in CASES:
        trellis = codes.trellis(name)
        zero = np.zeros((1, 100), dtype=np.int64)
        result = map_siso.run_stream(trellis, mode, 16, zero, zero, 100, False, False)
        ok = all(not result[field].any() for field in FIELDS if field not in ("llr_c1", "ext_b"))
        if mode == "outer":
            ok = ok and not result["llr_c1"].any() and not result["ext_b"].any()
        else:
            ok = ok and (result["llr_c1"] == map_siso.SUM_EMPTY).all()
        failures += report(ok, "%s %s all erasures, open stream gives LLR 0, decision 0 and extrinsic 0" % (mode, name))
    return failures


def ties():
    """A zero LLR difference decides 0."""
    rng = np.random.default_rng(22)
    zeros = 0
    wrong = 0
    for mode, name in CASES:
        trellis = codes.trellis(name)
        a = rng.choice([-1, 0, 0, 1], (16, 80))
        b = rng.choice([-1, 0, 0, 1], (16, 80))
        result = map_siso.run_stream(trellis, mode, 16, a, b, 80, rng.integers(0, 2, 16), mode == "outer")
        for bit in ("m", "c1", "c0"):
            tie = result["llr_" + bit] == 0
            zeros += int(tie.sum())
            wrong += int(result["h" + bit][tie].sum())
    return report(zeros > 1000 and wrong == 0, "%d zero LLR differences decide 0" % zeros)


def without_flags(function, *args):
    """Run with every unreachable-state flag cleared, to show what the flags change."""
    saved = map_siso.MapTrellis.alpha_flags, map_siso.MapTrellis.beta_flags

    def clear(self, steps, per_lane, _):
        return np.zeros((len(per_lane), steps, self.states), dtype=bool)

    map_siso.MapTrellis.alpha_flags = map_siso.MapTrellis.beta_flags = clear
    try:
        return function(*args)
    finally:
        map_siso.MapTrellis.alpha_flags, map_siso.MapTrellis.beta_flags = saved


def unreachable_flags():
    """Short streams with a known start and a terminated end, at full magnitude and at scale 2.

    Without the flags, the saturated metric of an unreachable state joins the minima. A flagged sum is at least 255
    above the offset of its step, and some counted path is at most 62 nu <= 248 above it, so the flags never change
    a hard decision. They do change the LLR wherever every edge with one value of a bit is unreachable (the tail
    input, or a code bit that depends only on the state next to a known start): the flagged LLR is the empty value
    1023 and the unflagged one a few hundred, which gives a different extrinsic below the clip.
    """
    failures = 0
    rng = np.random.default_rng(23)
    for mode, name in CASES:
        trellis = codes.trellis(name)
        lanes, steps = 512, 12
        a = 31 * rng.choice([-1, 1], (lanes, steps))
        b = 31 * rng.choice([-1, 1], (lanes, steps))
        length = rng.integers(1, steps + 1, lanes)
        known = rng.integers(0, 2, lanes) | (np.arange(lanes) < lanes // 2)
        terminated = rng.integers(0, 2, lanes) | (np.arange(lanes) < lanes // 2)
        flagged = map_siso.run_stream(trellis, mode, 2, a, b, length, known, terminated)
        plain = without_flags(map_siso.run_stream, trellis, mode, 2, a, b, length, known, terminated)

        def differ(fields):
            return int(sum((flagged[field] != plain[field]).any(axis=1) for field in fields).astype(bool).sum())

        llr = differ(("llr_m", "llr_c1", "llr_c0"))
        ext = differ(("ext_a", "ext_b"))
        hard = differ(("hm", "hc1", "hc0"))
        failures += report(llr > 0 and ext > 0 and hard == 0,
                           "%s %s without flags %d of %d streams change LLRs, %d extrinsics, %d decisions" %
                           (mode, name, llr, lanes, ext, hard))
    return failures


def clean_agreement():
    """Floating point and fixed point decide alike on noise-free code sequences."""
    failures = 0
    rng = np.random.default_rng(24)
    for mode, name in CASES:
        trellis = codes.trellis(name)
        next_state, out, _, _ = trellis.encoder_tables()
        lanes, steps = 8, 100
        bits = np.zeros((3, lanes, steps), dtype=np.int64)
        for lane in range(lanes):
            state = 0
            for s in range(steps):
                u = int(rng.integers(0, 2))
                c = int(out[state, u])
                bits[:, lane, s] = (u, c >> 1, c & 1)
                state = int(next_state[state, u])
        magnitude = rng.integers(4, 32, (2, lanes, steps))
        a = np.where(bits[0 if mode == "inner" else 1] == 0, 1, -1) * magnitude[0]
        b = np.where(bits[2] == 0, 1, -1) * magnitude[1]
        known = np.arange(lanes) % 2 == 0
        fixed = map_siso.run_stream(trellis, mode, 12, a, b, steps, known, False)
        floating = map_siso.run_stream(trellis, mode, 12, a.astype(float), b.astype(float), steps, known, False,
                                       fixed=False)
        ok = all(np.array_equal(fixed[field], floating[field]) for field in ("hm", "hc1", "hc0"))
        ok = ok and np.array_equal(fixed["hm"], bits[0]) and np.array_equal(fixed["hc0"], bits[2])
        for field in ("ext_a", "ext_b", "llr_m", "llr_c0"):
            ok = ok and np.array_equal(np.sign(fixed[field]), np.sign(np.round(floating[field], 9)))
        failures += report(ok, "%s %s floating and fixed point agree in sign on clean inputs" % (mode, name))
    return failures


def main():
    failures = against_scalar()
    failures += state_only_bit() + erasures() + ties() + unreachable_flags() + clean_agreement()
    print("%s test_map" % ("PASS" if failures == 0 else "FAIL"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
