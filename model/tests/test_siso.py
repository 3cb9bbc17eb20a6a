# SISO engine cross-checks

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rsc_model import codes, siso  # noqa: E402
from rsc_model.vectors import siso_inputs  # noqa: E402
import scalar_siso  # noqa: E402


def window_outputs(result, lane=0):
    rows = []
    for step in np.nonzero(result["delivered"][lane])[0]:
        rows.append((int(step), int(result["hm"][lane, step]), int(result["hc1"][lane, step]),
                     int(result["hc0"][lane, step]), int(result["ext_a"][lane, step]), int(result["ext_b"][lane, step])))
    return rows


def check_against_scalar():
    failures = 0
    rng = np.random.default_rng(5)
    cases = [("inner", "acc"), ("inner", "rec_7_t"), ("inner", "rec_8_n"), ("inner", "rec_16_n"), ("inner", "rec_16"),
             ("outer", "ff75_lsb"), ("outer", "rsc_1_5_7"), ("outer", "ff_2"), ("outer", "ff_8"), ("outer", "rsc_16")]
    for mode, name in cases:
        trellis = codes.trellis(name)
        for profile in ("random", "maxmag", "erasures", "ties", "codeword"):
            for rule in (0, 1):
                length = int(rng.integers(5, 90))
                known = int(rng.integers(0, 2))
                last = int(rng.integers(0, 2))
                scale = int(rng.integers(0, 17))
                a, b = siso_inputs(profile, mode, trellis, length, rng)
                reference = scalar_siso.run_window(trellis, mode, rule, scale, list(map(int, a)), list(map(int, b)),
                                                   known, last)
                result = siso.run_windows(trellis, mode, rule, scale, a[None], b[None], length, known, last)
                vectorised = window_outputs(result)
                stepper = siso.StepEngine(trellis, mode, rule, scale)
                clocked = []
                for k in range(length):
                    clocked += stepper.clock(1, int(k == 0), known, int(last and k == length - 1), 0, int(a[k]), int(b[k]))
                for _ in range(siso.DEPTH - 1):
                    clocked += stepper.clock(0, 0, 0, 0, 1, 0, 0)
                clocked = [tuple(int(x) for x in row) for row in clocked]
                if reference != vectorised or reference != clocked:
                    failures += 1
                    print("FAIL siso %s %s %s rule %d length %d known %d last %d" %
                          (mode, name, profile, rule, length, known, last))
        print("  siso %s %s matches the scalar engine" % (mode, name), flush=True)
    return failures


def check_metric_bound():
    """Stored metrics stay within 62 max(nu, 2) after the first max(nu, 2) steps."""
    failures = 0
    rng = np.random.default_rng(6)
    for name in ("ff_2", "ff75_lsb", "ff_8", "ff_16"):
        trellis = codes.trellis(name)
        engine = siso.Engine(trellis, "outer", 0, 12, True, 64)
        engine.start(np.ones(64, dtype=bool), rng.integers(0, 2, 64).astype(bool))
        bound = 62 * max(trellis.nu, 2)
        for step in range(200):
            engine.step(31 * rng.choice([-1, 1], 64), 31 * rng.choice([-1, 1], 64))
            if step + 1 >= max(trellis.nu, 2) and engine.pm.max() > bound:
                failures += 1
                print("FAIL metric bound %s step %d max %d" % (name, step, engine.pm.max()))
                break
    print("  metric bound holds", flush=True)
    return failures


def main():
    failures = check_against_scalar() + check_metric_bound()
    print("%s test_siso" % ("PASS" if failures == 0 else "FAIL"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
