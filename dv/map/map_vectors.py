#!/usr/bin/env python3
# Max-log-MAP engine vector suites

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

from rsc_model import codes, qpp, vectors  # noqa: E402
from rsc_model.trellis import renumber  # noqa: E402

import map_reference  # noqa: E402

try:
    from rsc_model import map_siso  # noqa: E402
except ImportError:
    map_siso = None

WINDOW = map_reference.WINDOW
TAG_BITS = 24
# Bound cases must drive a stored metric this close to the 248 of the Decoding algorithm
METRIC_TARGET = 240

# Outer codes with a code bit that depends on the state only: ff_7_6 is (1 + D + D^2, D + D^2)
STATE_OUTPUT = {
    "ff_6_7": (codes.feedforward([0, 1, 1], [1, 1, 1], 2), 2),
}


def progress(message):
    print(message, flush=True)


# Code tables
def named_trellis(name):
    if name in STATE_OUTPUT:
        rows, nu = STATE_OUTPUT[name]
        return renumber(rows, nu)
    return codes.trellis(name)


def relabel(rows, nu, rng):
    """Give the states other numbers (state 0 stays) and shuffle the rows, as a firmware table may."""
    count = 1 << nu
    mapping = [0] + list(1 + rng.permutation(count - 1))
    rows = [(mapping[qs], mapping[qe], m, c) for qs, qe, m, c in rows]
    return [rows[i] for i in rng.permutation(len(rows))]


def random_outer(nu, rng, state_output=None):
    """Random outer table of the family; state_output names a code bit (1 or 0) that depends on the state only."""
    count = 1 << nu
    while True:
        rows = []
        for p in range(count):
            upper = int(rng.integers(0, 2))
            shared = int(rng.integers(0, 4))
            for s in (0, 1):
                c = int(rng.integers(0, 4))
                if state_output is not None:
                    mask = 1 << state_output
                    c = (c & ~mask) | (shared & mask)
                rows.append((p, ((p << 1) | s) & (count - 1), s ^ upper, c))
        trellis = renumber(relabel(rows, nu, rng), nu)
        if trellis.valid:
            return trellis


def random_inner(nu, rng):
    """Random recursive rate-1 inner table of the feedback or the general class."""
    while True:
        feedback = [1] + [int(x) for x in rng.integers(0, 2, nu - 1)] + [1]
        forward = [1] + [int(x) for x in rng.integers(0, 2, nu)]
        rows = codes.recursive_rate1(feedback, forward, nu)
        trellis = renumber(relabel(rows, nu, rng), nu, inner=True)
        if trellis.valid:
            return trellis


# Expected values
class ModelError(Exception):
    pass


def model_outputs(trellis, mode, scale, a, b, known, terminated):
    if map_siso is None:
        raise ModelError("the reference model has no max-log-MAP SISO (rsc_model.map_siso)")
    result = map_siso.run_stream(trellis, mode, scale, np.asarray(a)[None, :], np.asarray(b)[None, :], len(a),
                                 bool(known), bool(terminated), fixed=True)
    delivered = np.asarray(result["delivered"])[0]
    if not delivered.all():
        raise ModelError("the model delivers %d of %d steps" % (int(delivered.sum()), len(a)))
    return {name: np.asarray(result[name])[0].astype(np.int64) for name in map_reference.OUTPUTS}


class Suite:
    def __init__(self, name, seed, out):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.out = out
        self.cases = []
        self.model_errors = []
        self.metric_max = 0
        self.zero_llrs = 0
        self.flag_decided = 0
        self.acquisition_decided = 0

    def case(self, name, mode, code, trellis, scale=None):
        case = Case(self, name, mode, code, trellis, int(self.rng.integers(0, 17)) if scale is None else scale)
        self.cases.append(case)
        return case

    def write(self):
        os.makedirs(self.out, exist_ok=True)
        for case in self.cases:
            case.write(os.path.join(self.out, case.name))
        with open(os.path.join(self.out, "cases.txt"), "w") as handle:
            handle.write("%d\n" % len(self.cases))
            for case in self.cases:
                handle.write("%s %s %d 0x%s %s\n" % (case.name, case.mode, case.scale, case.trellis.packed_hex(),
                                                     case.code))


class Case:
    def __init__(self, suite, name, mode, code, trellis, scale):
        self.suite = suite
        self.rng = suite.rng
        self.name = name
        self.mode = mode
        self.code = code
        self.trellis = trellis
        self.scale = scale
        self.lines = []
        self.expected = []
        self.streams = 0

    def inputs(self, profile, steps):
        a, b = vectors.siso_inputs(profile, self.mode, self.trellis, steps, self.rng)
        return np.asarray(a, dtype=np.int64), np.asarray(b, dtype=np.int64)

    def decode(self, a, b, known, terminated):
        """Expected outputs from the model, checked against the Decoding algorithm."""
        stream = map_reference.Stream(self.trellis, self.mode, self.scale, a, b, known, terminated)
        spec = stream.outputs()
        suite = self.suite
        suite.metric_max = max(suite.metric_max, stream.metric_max)
        suite.zero_llrs += int((spec["llr"] == 0).sum())
        unflagged = stream.outputs(flags=False)
        suite.flag_decided += int(sum((spec[name] != unflagged[name]).sum() for name in map_reference.OUTPUTS))
        model = model_outputs(self.trellis, self.mode, self.scale, a, b, known, terminated)
        for name in map_reference.OUTPUTS:
            for step in np.flatnonzero(model[name] != spec[name])[:3]:
                suite.model_errors.append(
                    "case %s stream %d of %d steps (known %d, terminated %d), step %d: model %s %d, algorithm %d" %
                    (self.name, self.streams, len(a), known, terminated, step, name, model[name][step],
                     spec[name][step]))
        return model, stream

    def stream(self, a, b, known, last, bubbles=None, cut=None, alone=None):
        """Add a stream; bubbles[s] idle clocks go before step s, and cut stops the steps before that one.

        alone maps a step to the slot of a clock that carries it alone when the engine takes two steps a clock.
        """
        n = len(a)
        terminated = bool(last) and self.mode == "outer"
        result, stream = self.decode(a, b, known, terminated)
        number = self.streams
        self.streams += 1
        tags = self.rng.integers(0, 1 << TAG_BITS, n)
        steps = n if cut is None else cut
        for s in range(steps):
            if bubbles is not None and s > 0 and bubbles[s]:
                self.lines.append("B %d" % bubbles[s])
            if alone is not None and s in alone:
                self.lines.append("A %d" % alone[s])
            end = s == n - 1
            self.lines.append("S %d %d %d %d %d %d %d %d" % (number, s == 0, known and s == 0, last and end, end,
                                                              a[s], b[s], tags[s]))
        for s in range(n):
            self.expected.append("%d %d %d %d %d %d %d" % (number, tags[s], result["hm"][s], result["hc1"][s],
                                                           result["hc0"][s], result["ext_a"][s], result["ext_b"][s]))
        return stream

    def idle(self, clocks):
        if clocks:
            self.lines.append("B %d" % clocks)

    def flush(self, clocks):
        if clocks:
            self.lines.append("F %d" % clocks)

    def drain(self):
        self.lines.append("D")

    def kill(self):
        self.lines.append("K")

    def reset(self):
        self.lines.append("R")

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "drive.txt"), "w") as handle:
            handle.write("%d\n" % len(self.lines))
            handle.write("".join(line + "\n" for line in self.lines))
        with open(os.path.join(folder, "expected.txt"), "w") as handle:
            handle.write("%d\n" % len(self.expected))
            handle.write("".join(line + "\n" for line in self.expected))


def random_bubbles(rng, steps, chance, longest=3):
    return [int(rng.integers(1, longest + 1)) if rng.random() < chance else 0 for _ in range(steps)]


def gearbox_bubbles(period, mask, steps, phase):
    """One idle clock before every step that keeps both bits, as the outer gearbox reads one kept bit a clock."""
    bubbles = []
    for s in range(steps):
        slot = (s + phase) % period
        kept = ((mask >> (2 * slot)) & 1) + ((mask >> (2 * slot + 1)) & 1)
        bubbles.append(kept - 1)
    return bubbles


def pick(rng, items):
    return items[int(rng.integers(0, len(items)))]


# Suites
def suite_codes(suite):
    rng = suite.rng
    outer = [(name, named_trellis(name)) for name in list(codes.OUTER) + list(STATE_OUTPUT)]
    inner = [(name, named_trellis(name)) for name in codes.INNER]
    for nu in range(1, 5):
        for number in range(2):
            outer.append(("random_outer_nu%d_%d" % (nu, number), random_outer(nu, rng)))
            inner.append(("random_inner_nu%d_%d" % (nu, number), random_inner(nu, rng)))
    for mode, table in (("outer", outer), ("inner", inner)):
        for name, trellis in table:
            case = suite.case("%s_%s" % (mode, name), mode, name, trellis)
            bubble_chance = 0.15 if mode == "outer" else 0.0
            for profile, known, last in (("codeword", 1, 1), ("random", 0, 0), ("codeword", 0, 1),
                                         ("random", 1, 0)):
                steps = int(rng.integers(40, 260))
                a, b = case.inputs(profile, steps)
                case.stream(a, b, known, last, random_bubbles(rng, steps, bubble_chance))
                case.drain()


def suite_bubbles(suite):
    rng = suite.rng
    tables = [("ff75_lsb", named_trellis("ff75_lsb")), ("ff_16", named_trellis("ff_16")),
              ("rsc_16_msb", named_trellis("rsc_16_msb")), ("ff_8", named_trellis("ff_8")),
              ("ff_2", named_trellis("ff_2"))] + [("random_outer_nu%d" % nu, random_outer(nu, rng)) for nu in (1, 3)]
    for rate, (period, mask) in qpp.RATES.items():
        for number, (name, trellis) in enumerate(tables):
            case = suite.case("rate_%s_%s" % (rate.replace("/", "_"), name), "outer", name, trellis)
            for profile, known, last in (("codeword", 1, 1), ("random", 0, 0), ("codeword", 0, 1)):
                steps = int(rng.integers(60, 300))
                bubbles = gearbox_bubbles(period, mask, steps, int(rng.integers(0, period)))
                extra = random_bubbles(rng, steps, 0.1 * (number % 3))
                a, b = case.inputs(profile, steps)
                case.stream(a, b, known, last, [x + y for x, y in zip(bubbles, extra)])
                case.drain()


def end_acquisition_stream(rng, windows, nu):
    """Search a terminated outer stream of whole windows in which the acquisition from the end decides an output."""
    for attempt in range(300):
        if attempt % 20 == 0:
            trellis = random_outer(nu, rng)
        steps = windows * WINDOW
        a, b = vectors.siso_inputs(pick(rng, ["codeword", "random"]), "outer", trellis, steps, rng)
        known = int(rng.integers(0, 2))
        full = map_reference.Stream(trellis, "outer", 16, a, b, known, True).outputs()
        short = map_reference.Stream(trellis, "outer", 16, a, b, known, True, False).outputs()
        if any((full[name] != short[name]).any() for name in map_reference.OUTPUTS):
            return trellis, a, b, known
    return None


def suite_lengths(suite):
    rng = suite.rng
    longest = 5 * WINDOW
    tables = {nu: [("random_outer_nu%d" % nu, random_outer(nu, rng)), (codes.default_code("outer", nu), None)]
              for nu in range(1, 5)}
    cases = {}
    for steps in range(1, longest + 1):
        nu = 1 + steps % 4
        name, trellis = tables[nu][(steps // 4) % 2]
        if (nu, name) not in cases:
            cases[(nu, name)] = suite.case("outer_%s" % name, "outer", name, trellis or named_trellis(name))
        case = cases[(nu, name)]
        for last in (1, 0):
            known = (steps + last) % 2
            a, b = case.inputs(pick(rng, ["random", "codeword", "codeword"]), steps)
            case.stream(a, b, known, last, random_bubbles(rng, steps, 0.05))
            case.drain()

    # Exactly L steps after a window, where the acquisition from the terminated end decides an output
    for windows in range(2, 6):
        for nu in (1, 3, 4, 4):
            found = end_acquisition_stream(rng, windows, nu)
            if found is None:
                continue
            suite.acquisition_decided += 1
            case = suite.case("outer_acquisition_%d_nu%d_%d" % (windows, nu, suite.acquisition_decided), "outer",
                              "random_outer", found[0], 16)
            case.stream(found[1], found[2], found[3], 1)
            case.drain()
    if suite.acquisition_decided == 0:
        raise ModelError("no stream found where the acquisition from the terminated end decides an output")

    # Inner streams, whose last step leaves the end open
    for nu in range(1, 5):
        trellis = random_inner(nu, rng)
        case = suite.case("inner_random_nu%d" % nu, "inner", "random_inner", trellis)
        for residue in range(nu, WINDOW + 1, 4):
            steps = int(rng.integers(0, 5)) * WINDOW + residue
            a, b = case.inputs("codeword", steps)
            case.stream(a, b, residue % 2, 1, None)
            case.drain()


def suite_corner(suite):
    rng = suite.rng

    # Ties and erasures on every size
    for mode in ("outer", "inner"):
        for nu in range(1, 5):
            trellis = random_outer(nu, rng) if mode == "outer" else random_inner(nu, rng)
            case = suite.case("%s_ties_nu%d" % (mode, nu), mode, "random_%s" % mode, trellis)
            before = suite.zero_llrs
            for known, last in ((1, 1), (0, 0), (1, 0), (0, 1)):
                steps = int(rng.integers(30, 200))
                a, b = case.inputs("ties", steps)
                case.stream(a, b, known, last)
                case.drain()
            if suite.zero_llrs == before:
                raise ModelError("case %s has no zero LLR" % case.name)

            case = suite.case("%s_erasures_nu%d" % (mode, nu), mode, "random_%s" % mode, trellis)
            for known, last in ((1, 1), (0, 0)):
                steps = int(rng.integers(40, 200))
                a, b = case.inputs("erasures", steps)
                case.stream(a, b, known, last)
                case.drain()
            steps = 6 * WINDOW
            a, b = case.inputs("codeword", steps)
            first = int(rng.integers(WINDOW, 3 * WINDOW))
            a[first:first + 2 * WINDOW] = 0
            b[first:first + 2 * WINDOW] = 0
            case.stream(a, b, 1, 1)
            case.drain()

    # Metrics at the bound, from the strongest of several maximum-magnitude inputs
    for mode in ("outer", "inner"):
        for nu in (2, 3, 4):
            trellis = named_trellis(codes.default_code(mode, nu))
            case = suite.case("%s_maxmag_nu%d" % (mode, nu), mode, codes.default_code(mode, nu), trellis, 16)
            for known, last in ((1, 1), (0, 0), (1, 0), (0, 1)):
                steps = int(rng.integers(nu, 200))
                strongest = None
                for attempt in range(20):
                    a, b = case.inputs(pick(rng, ["maxmag", "codeword"]), steps)
                    a, b = 31 * np.where(a < 0, -1, 1), 31 * np.where(b < 0, -1, 1)
                    spread = map_reference.Stream(trellis, mode, 16, a, b, known, last and mode == "outer").metric_max
                    if strongest is None or spread > strongest[0]:
                        strongest = (spread, a, b)
                case.stream(strongest[1], strongest[2], known, last, random_bubbles(rng, steps, 0.1))
                case.drain()
    if suite.metric_max < METRIC_TARGET:
        raise ModelError("stored metrics reach only %d, below %d" % (suite.metric_max, METRIC_TARGET))

    # Large backward spreads where the unreachable-state flags decide a result. A flag changes an output mostly
    # where it empties a minimum, and a scale of a few sixteenths keeps the extrinsic of that LLR below the clip.
    for nu in (2, 3, 4):
        for known, last in ((1, 0), (0, 1), (1, 1)):
            found = None
            for attempt in range(1000):
                if attempt % 50 == 0:
                    trellis = random_outer(nu, rng)
                steps = int(rng.integers(nu, 3 * WINDOW))
                scale = int(rng.integers(1, 5))
                a, b = vectors.siso_inputs(pick(rng, ["maxmag", "random"]), "outer", trellis, steps, rng)
                spec = map_reference.Stream(trellis, "outer", scale, a, b, known, last)
                flagged = spec.outputs()
                plain = spec.outputs(flags=False)
                if any((flagged[name] != plain[name]).any() for name in map_reference.OUTPUTS):
                    found = (trellis, a, b, scale)
                    break
            if found is None:
                raise ModelError("no flag-decided stream found at nu %d" % nu)
            case = suite.case("outer_flags_nu%d_known%d_last%d" % (nu, known, last), "outer", "random_outer",
                              found[0], found[3])
            case.stream(found[1], found[2], known, last)
            case.drain()
    if suite.flag_decided == 0:
        raise ModelError("no result decided by the unreachable-state flags")

    # Outputs that depend on the state only
    for name in ["ff_7_6"] + list(STATE_OUTPUT):
        case = suite.case("outer_%s" % name, "outer", name, named_trellis(name))
        for profile, known, last in (("codeword", 1, 1), ("random", 0, 0), ("ties", 1, 1), ("maxmag", 0, 1)):
            steps = int(rng.integers(20, 250))
            a, b = case.inputs(profile, steps)
            case.stream(a, b, known, last, random_bubbles(rng, steps, 0.1))
            case.drain()
    for nu in range(1, 5):
        bit = nu % 2
        case = suite.case("outer_state_c%d_nu%d" % (bit, nu), "outer", "random_state_output",
                          random_outer(nu, rng, bit))
        for profile, known, last in (("codeword", 1, 1), ("random", 0, 0), ("ties", 0, 1)):
            steps = int(rng.integers(20, 250))
            a, b = case.inputs(profile, steps)
            case.stream(a, b, known, last)
            case.drain()


def suite_kill(suite):
    rng = suite.rng
    for number in range(8):
        mode = pick(rng, ["outer", "inner"])
        nu = int(rng.integers(1, 5))
        trellis = random_outer(nu, rng) if mode == "outer" else random_inner(nu, rng)
        case = suite.case("kill_%d_%s_nu%d" % (number, mode, nu), mode, "random_%s" % mode, trellis)

        def full(steps=None, **options):
            steps = steps or int(rng.integers(1, 8 * WINDOW))
            a, b = case.inputs(pick(rng, ["codeword", "random"]), steps)
            case.stream(a, b, int(rng.integers(0, 2)), int(rng.integers(0, 2)),
                        random_bubbles(rng, steps, 0.1 if mode == "outer" else 0.0), **options)
            return steps

        # Kill in mid-stream, then a stream to the end
        steps = int(rng.integers(2, 8 * WINDOW))
        full(steps, cut=int(rng.integers(1, steps)))
        case.idle(int(rng.integers(0, 4)))
        case.kill()
        full()
        case.drain()

        # New first step during the drain, at every depth of it
        full()
        case.idle(int(rng.integers(0, 5 * WINDOW)))
        full()
        case.flush(int(rng.integers(0, WINDOW)))
        case.drain()

        # New first step in mid-stream, without an end
        steps = int(rng.integers(2, 8 * WINDOW))
        full(steps, cut=int(rng.integers(1, steps)))
        full()
        case.drain()

        # Kill during the drain, and a kill while idle
        full()
        case.idle(int(rng.integers(0, 5 * WINDOW)))
        case.kill()
        case.idle(int(rng.integers(0, 3)))
        case.kill()
        full(int(rng.integers(1, 3 * WINDOW)))
        case.drain()


def suite_reset(suite):
    rng = suite.rng
    for number in range(8):
        mode = pick(rng, ["outer", "inner"])
        nu = int(rng.integers(1, 5))
        trellis = random_outer(nu, rng) if mode == "outer" else random_inner(nu, rng)
        case = suite.case("reset_%d_%s_nu%d" % (number, mode, nu), mode, "random_%s" % mode, trellis)
        steps = int(rng.integers(2, 8 * WINDOW))
        a, b = case.inputs("codeword", steps)
        case.stream(a, b, 1, 1, cut=int(rng.integers(1, steps)))
        case.reset()
        for _ in range(2):
            steps = int(rng.integers(1, 6 * WINDOW))
            a, b = case.inputs("codeword", steps)
            case.stream(a, b, int(rng.integers(0, 2)), 1)
            case.idle(int(rng.integers(0, 5 * WINDOW)))
            case.reset()
        steps = int(rng.integers(1, 6 * WINDOW))
        a, b = case.inputs("random", steps)
        case.stream(a, b, 0, 0)
        case.drain()


def suite_long(suite):
    rng = suite.rng
    for number, (rate, (period, mask)) in enumerate(qpp.RATES.items()):
        for mode in ("outer", "inner"):
            nu = 1 + (2 * number + (mode == "inner")) % 4
            trellis = random_outer(nu, rng) if mode == "outer" else random_inner(nu, rng)
            case = suite.case("%s_long_%d_nu%d" % (mode, number, nu), mode, "random_%s" % mode, trellis)
            steps = int(rng.integers(3000, 4300)) if mode == "outer" else int(rng.integers(6000, 8300))
            a, b = case.inputs("codeword", steps)
            bubbles = gearbox_bubbles(period, mask, steps, 0) if mode == "outer" else None
            case.stream(a, b, number % 2, mode == "outer" or number < 2, bubbles)
            case.drain()


def suite_steps(suite):
    """Single steps at every offset in a window, second-only clocks and every last-window length."""
    rng = suite.rng

    # One single step at every offset of a window, in either slot, everything else two to a clock. A single
    # step at an even offset puts every later window boundary inside a clock.
    for mode in ("outer", "inner"):
        for nu in (2, 4):
            trellis = random_outer(nu, rng) if mode == "outer" else random_inner(nu, rng)
            case = suite.case("%s_offsets_nu%d" % (mode, nu), mode, "random_%s" % mode, trellis)
            for offset in range(WINDOW):
                steps = int(rng.integers(3, 6)) * WINDOW + int(rng.integers(0, WINDOW))
                place = offset + WINDOW * int(rng.integers(0, 2))
                a, b = case.inputs(pick(rng, ["codeword", "random"]), steps)
                case.stream(a, b, int(rng.integers(0, 2)), int(rng.integers(0, 2)),
                            alone={place: int(rng.integers(0, 2))})
                case.drain()

    # Second-only clocks at a known start, in mid-stream and at the end, alone and together
    for mode in ("outer", "inner"):
        trellis = random_outer(4, rng) if mode == "outer" else random_inner(4, rng)
        case = suite.case("%s_second_only" % mode, mode, "random_%s" % mode, trellis)
        for places in ("start", "middle", "end", "all"):
            for number in range(4):
                steps = int(rng.integers(2, 5 * WINDOW))
                alone = {}
                if places in ("start", "all"):
                    alone[0] = 1
                if places in ("middle", "all"):
                    for s in rng.choice(np.arange(1, steps), size=min(3, steps - 1), replace=False):
                        alone[int(s)] = 1
                if places in ("end", "all"):
                    alone[steps - 1] = 1
                a, b = case.inputs(pick(rng, ["codeword", "random"]), steps)
                case.stream(a, b, 1 if places != "middle" else number % 2, 1, alone=alone)
                case.drain()

    # Streams without gaps that start and end on either step of a clock, as the decoder lanes do.
    # A stream that starts on the second step pairs its later steps across the clock boundary, and one
    # whose last step is alone ends on a first-only clock.
    for mode in ("outer", "inner"):
        trellis = random_outer(4, rng) if mode == "outer" else random_inner(4, rng)
        case = suite.case("%s_phases" % mode, mode, "random_%s" % mode, trellis)
        for start in (0, 1):
            for end_alone in (0, 1):
                for windows in (0, 2, 9):
                    steps = windows * WINDOW + int(rng.integers(2, WINDOW))
                    if (steps - start) % 2 != end_alone:
                        steps += 1
                    alone = {}
                    if start:
                        alone[0] = 1
                    if end_alone:
                        alone[steps - 1] = 0
                    a, b = case.inputs(pick(rng, ["codeword", "random"]), steps)
                    case.stream(a, b, int(rng.integers(0, 2)), 1, alone=alone)
                    case.drain()

    # Terminated streams of every length residue, starting on either step of a clock
    for nu in range(1, 5):
        trellis = random_outer(nu, rng)
        case = suite.case("outer_residues_nu%d" % nu, "outer", "random_outer", trellis)
        for residue in range(nu - 1, WINDOW, 4):
            for start in (0, 1):
                steps = int(rng.integers(1, 4)) * WINDOW + residue
                if steps == 0:
                    continue
                a, b = case.inputs(pick(rng, ["codeword", "random", "maxmag"]), steps)
                case.stream(a, b, int(rng.integers(0, 2)), 1, alone={0: 1} if start else None)
                case.drain()


def boundary_lengths():
    """Stream lengths 1 to 9 and within two steps of every window boundary up to five windows and one step."""
    longest = 5 * WINDOW + 1
    near = {WINDOW * k + d for k in range(1, 6) for d in range(-2, 3)}
    return sorted(x for x in set(range(1, 10)) | near if x <= longest)


def window_singles(rng, steps, pattern):
    """Slots of the steps that a clock carries alone at two steps a clock, for one of four patterns.

    0 leaves every step paired from the first slot, 1 starts on the second slot so that every later window boundary
    falls inside a clock, 2 puts the last step of every window and the first of the next alone, and 3 scatters single
    steps at random.
    """
    alone = {}
    if pattern == 1:
        alone[0] = 1
    elif pattern == 2:
        for boundary in range(WINDOW, steps, WINDOW):
            alone[boundary - 1] = int(rng.integers(0, 2))
            alone[boundary] = int(rng.integers(0, 2))
        alone[steps - 1] = int(rng.integers(0, 2))
    elif pattern == 3:
        for s in range(steps):
            if rng.random() < 0.1:
                alone[s] = int(rng.integers(0, 2))
        if rng.random() < 0.5:
            alone[0] = 1
    return alone


def boundary_bubbles(rng, steps):
    """Idle clocks before some window boundaries and before the last step of some windows."""
    bubbles = random_bubbles(rng, steps, 0.05)
    for boundary in range(WINDOW, steps, WINDOW):
        if rng.random() < 0.5:
            bubbles[boundary] += 1
        if rng.random() < 0.3:
            bubbles[boundary - 1] += int(rng.integers(1, 3))
    return bubbles


def suite_windows(suite):
    """Streams ending near window boundaries, back to back, and kills and new streams at every phase of a window."""
    rng = suite.rng
    lengths = boundary_lengths()
    kinds = (("inner", 0), ("outer", 0), ("outer", 1))

    # A scale of 0 would zero every extrinsic
    def new_case(name, mode, nu):
        trellis = random_outer(nu, rng) if mode == "outer" else random_inner(nu, rng)
        return suite.case("%s_%s_nu%d" % (mode, name, nu), mode, "random_%s" % mode, trellis,
                          int(rng.integers(1, 17)))

    # Every boundary length in every kind, with each single-step pattern
    cases = {}
    for number, steps in enumerate(lengths):
        nu = 1 + number % 4
        for mode, terminated in kinds:
            if (mode, nu) not in cases:
                cases[(mode, nu)] = new_case("lengths", mode, nu)
            case = cases[(mode, nu)]
            for pattern in range(4):
                known = (pattern + steps) % 2
                last = terminated if mode == "outer" else pattern % 2
                a, b = case.inputs(pick(rng, ["codeword", "codeword", "random"]), steps)
                bubbles = boundary_bubbles(rng, steps) if mode == "outer" and pattern >= 2 else None
                case.stream(a, b, known, last, bubbles, alone=window_singles(rng, steps, pattern))
                case.drain()

    # Whole windows where the acquisition from the terminated end decides an output, with each single-step pattern
    for windows in range(2, 6):
        for nu in (3, 4):
            found = end_acquisition_stream(rng, windows, nu)
            if found is None:
                continue
            trellis, a, b, known = found
            suite.acquisition_decided += 1
            case = suite.case("outer_end_acquisition_%d_nu%d" % (windows, nu), "outer", "random_outer", trellis, 16)
            for pattern in range(4):
                case.stream(a, b, known, 1, alone=window_singles(rng, len(a), pattern))
                case.drain()
    if suite.acquisition_decided == 0:
        raise ModelError("no stream found where the acquisition from the terminated end decides an output")

    def next_stream(case, steps=None):
        steps = steps or pick(rng, lengths)
        a, b = case.inputs(pick(rng, ["codeword", "random"]), steps)
        last = int(rng.integers(0, 2))
        case.stream(a, b, int(rng.integers(0, 2)), last, alone=window_singles(rng, steps, int(rng.integers(0, 4))))

    # Back-to-back chains of boundary lengths without an idle clock, the last one drained
    for mode in ("outer", "inner"):
        for number in range(2):
            nu = int(rng.integers(1, 5))
            case = new_case("chains_%d" % number, mode, nu)
            for _ in range(12):
                for _ in range(int(rng.integers(2, 6))):
                    next_stream(case)
                case.drain()

    # A kill or a new first step after every step of the first four windows, so at every phase of an even and of an
    # odd window period
    for mode in ("outer", "inner"):
        for action in ("kill", "first"):
            nu = int(rng.integers(1, 5))
            case = new_case("cut_%s" % action, mode, nu)
            for cut in range(1, 4 * WINDOW + 1):
                steps = cut + int(rng.integers(1, 2 * WINDOW))
                a, b = case.inputs(pick(rng, ["codeword", "random"]), steps)
                case.stream(a, b, int(rng.integers(0, 2)), int(rng.integers(0, 2)), cut=cut,
                            alone=window_singles(rng, steps, int(rng.integers(0, 4))))
                if action == "kill":
                    case.kill()
                    case.idle(int(rng.integers(0, 3)))
                next_stream(case)
                case.drain()

    # A kill or a new first step in every clock of the drain after an end step, from idle or flush clocks
    for mode in ("outer", "inner"):
        for action in ("kill", "first"):
            nu = int(rng.integers(1, 5))
            case = new_case("drain_%s" % action, mode, nu)
            for gap in range(4 * WINDOW + 12):
                next_stream(case, pick(rng, lengths) if gap % 3 else int(rng.integers(1, 5 * WINDOW + 2)))
                if gap % 2:
                    case.flush(gap)
                else:
                    case.idle(gap)
                if action == "kill":
                    case.kill()
                    case.idle(int(rng.integers(0, 3)))
                next_stream(case)
                case.drain()


SUITES = {
    "codes": suite_codes,
    "bubbles": suite_bubbles,
    "lengths": suite_lengths,
    "long": suite_long,
    "corner": suite_corner,
    "kill": suite_kill,
    "reset": suite_reset,
    "steps": suite_steps,
    "windows": suite_windows,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", choices=sorted(SUITES), required=True)
    parser.add_argument("--build", default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Seed each suite and build apart
    seed = [args.seed, sorted(SUITES).index(args.suite), sorted(vectors.BUILDS).index(args.build)]
    suite = Suite(args.suite, seed, args.out)
    progress("map_vectors: suite %s, build %s, seed %d" % (args.suite, args.build, args.seed))
    try:
        SUITES[args.suite](suite)
    except ModelError as error:
        progress("FAIL: %s" % error)
        return 1
    for error in suite.model_errors[:20]:
        progress("MODEL: %s" % error)
    if suite.model_errors:
        progress("FAIL: the model disagrees with the Decoding algorithm in %d values" % len(suite.model_errors))
        return 1
    suite.write()
    streams = sum(case.streams for case in suite.cases)
    steps = sum(len(case.expected) for case in suite.cases)
    progress("map_vectors: %d cases, %d streams, %d steps, largest metric %d, %d zero LLRs, %d flag-decided outputs, "
             "%d streams decided by the acquisition's end rule" % (len(suite.cases), streams, steps, suite.metric_max,
                                                                   suite.zero_llrs, suite.flag_decided,
                                                                   suite.acquisition_decided))
    return 0


if __name__ == "__main__":
    sys.exit(main())
