# Interleaver, puncturing and slot derivations

from dataclasses import dataclass

import numpy as np

from . import crc as crc_mod
from .map_siso import MAX_LOG_MAP
from .siso import BATTAIL, HAGENAUER

K_MIN = 64
K_MAX = 8192
TAIL_STEPS = 4
WARMUP_INNER = 32
WARMUP_OUTER = 64
CRC_LENGTHS = {"none": 0, "16": 16, "24": 24, "32": 32}
CRC_CODES = {0: 0, 16: 1, 24: 2, 32: 3}
ALGORITHMS = {"hagenauer": HAGENAUER, "battail": BATTAIL, "map": MAX_LOG_MAP}
ALGORITHM_MAX = max(ALGORITHMS.values())

RATES = {
    "1/2": (1, 0x03),
    "2/3": (2, 0x07),
    "3/4": (3, 0x17),
    "4/5": (4, 0x57),
}


def pi(index, f1, f2, n):
    index = np.asarray(index, dtype=np.int64) % n
    return (f1 * index + f2 * ((index * index) % n)) % n


def is_permutation(f1, f2, n):
    values = pi(np.arange(n), f1, f2, n)
    return len(np.unique(values)) == n


def prime_factors(n):
    factors = []
    p = 2
    while p * p <= n:
        if n % p == 0:
            factors.append(p)
            while n % p == 0:
                n //= p
        p += 1
    if n > 1:
        factors.append(n)
    return factors


def pick_qpp(n, seed=0):
    """Pick (f1, f2) for which pi is a permutation of 0..N-1, checked by brute force."""
    rng = np.random.default_rng(seed * 100003 + n)
    primes = prime_factors(n)
    odd = [p for p in primes if p != 2]
    base = int(np.prod(odd)) if odd else 1
    if n % 4 == 0:
        base *= 2
    for _ in range(200):
        multiples = (n - 1) // base
        f2 = base * int(rng.integers(1, multiples + 1)) if multiples >= 1 else 0
        if n % 2 == 0 and n % 4 != 0 and f2 % 2 == 1:
            f2 = (f2 + base) % n if (f2 + base) < n else f2 - base
        while True:
            f1 = int(rng.integers(1, n))
            if all(f1 % p for p in primes):
                break
        if n % 2 == 0 and n % 4 != 0 and (f1 + f2) % 2 == 0:
            continue
        if is_permutation(f1, f2, n):
            return f1, f2
    for f1 in range(1, n):
        if all(f1 % p for p in primes) and is_permutation(f1, 0, n):
            return f1, 0
    raise ValueError("no permutation polynomial for N = %d" % n)


@dataclass
class Slot:
    k: int
    period: int = 1
    mask: int = 0x3
    f1: int = 0
    f2: int = 0
    crc_len: int = 0
    crc_poly: int = 0
    scale: int = 12
    algorithm: int = 0

    def keeps(self, steps):
        """Return keep0[s], keep1[s] for the given number of steps."""
        phase = np.arange(steps) % self.period
        keep0 = (self.mask >> (2 * phase)) & 1
        keep1 = (self.mask >> (2 * phase + 1)) & 1
        return keep0.astype(bool), keep1.astype(bool)

    def punctured(self):
        return Punctured(self)

    @property
    def n(self):
        keep0, keep1 = self.keeps(self.k + TAIL_STEPS)
        return int(keep0.sum() + keep1.sum())

    def kappa(self):
        return bin(self.mask & ((1 << (2 * self.period)) - 1)).count("1")

    def legal(self):
        """Every legality rule of the slot apart from S dividing N."""
        if not (K_MIN <= self.k <= K_MAX and self.k > self.crc_len):
            return False
        if not 1 <= self.period <= 8:
            return False
        if self.mask >> (2 * self.period):
            return False
        for p in range(self.period):
            if not (self.mask >> (2 * p)) & 3:
                return False
        if 5 * self.period > 4 * self.kappa():
            return False
        n = self.n
        if self.f1 >= n or self.f2 >= n:
            return False
        return self.scale <= 16 and self.algorithm <= ALGORITHM_MAX


class Punctured:
    """Kept-bit indexing of the outer code bits of one slot."""

    def __init__(self, slot):
        steps = slot.k + TAIL_STEPS
        keep0, keep1 = slot.keeps(steps)
        self.steps = steps
        count = keep0.astype(np.int64) + keep1.astype(np.int64)
        start = np.concatenate([[0], np.cumsum(count)[:-1]])
        self.idx0 = np.where(keep0, start, -1)
        self.idx1 = np.where(keep1, start + keep0, -1)
        self.first = start
        self.last = start + count - 1
        self.n = int(count.sum())
        self.step_of = np.repeat(np.arange(steps), count)
        phases = []
        for s in range(steps):
            base = 2 * (s % slot.period)
            if keep0[s]:
                phases.append(base)
            if keep1[s]:
                phases.append(base + 1)
        self.phase_of = np.array(phases, dtype=np.int64)

    def outer_window(self, start, stop):
        """First and last step whose kept bits all lie in [start, stop], cut to the trellis."""
        s_first = int(np.searchsorted(self.first, start, side="left"))
        s_last = int(np.searchsorted(self.last, stop, side="right")) - 1
        return s_first, min(s_last, self.steps - 1)


def derive(slot, engines):
    """Slot derivations for a build with the given number of engines."""
    punct = Punctured(slot)
    n = punct.n
    w = n // engines
    d = {
        "valid": int(slot.legal()),
        "s_divides_n": int(n % engines == 0),
        "n": n,
        "w": w,
        "enc_delta0": (slot.f1 + slot.f2) % n,
        "enc_dd": (2 * slot.f2) % n,
    }
    f1, f2 = slot.f1, slot.f2
    lanes_pi = []
    lanes_delta = []
    for t in range(engines):
        p = (t * w - WARMUP_INNER) % n
        lanes_pi.append(int(pi(p, f1, f2, n)))
        lanes_delta.append((f1 + f2 * (2 * p + 1)) % n)
    dd = (2 * f2) % n
    safe_w = max(w, 1)
    d["qpp_bank_pi"] = [v // safe_w for v in lanes_pi]
    d["qpp_off_pi"] = lanes_pi[0] % safe_w
    d["qpp_bank_delta"] = [v // safe_w for v in lanes_delta]
    d["qpp_off_delta"] = lanes_delta[0] % safe_w
    d["qpp_bank_dd"] = dd // safe_w
    d["qpp_off_dd"] = dd % safe_w
    d["qpp_pi"] = lanes_pi
    d["qpp_delta"] = lanes_delta
    d["rd_step"] = []
    d["rd_phase"] = []
    d["own_step"] = []
    for t in range(engines):
        bit = max(t * w - WARMUP_OUTER, 0)
        d["rd_step"].append(int(punct.step_of[bit]))
        d["rd_phase"].append(int(punct.phase_of[bit]))
        d["own_step"].append(int(np.searchsorted(punct.first, t * w, side="left")))
    if slot.crc_len:
        d["crc_cols"] = crc_mod.crc_cols(slot.crc_len, slot.crc_poly)
    else:
        d["crc_cols"] = [0] * 64
    return d


def legal_k(period, mask, engines, crc_len=0):
    """Every K of the family for which S divides N (the other rules on K alone also hold)."""
    per_step = [bin((mask >> (2 * p)) & 3).count("1") for p in range(period)]
    prefix = np.concatenate([[0], np.cumsum(per_step)])
    k = np.arange(max(K_MIN, crc_len + 1), K_MAX + 1)
    steps = k + TAIL_STEPS
    n = (steps // period) * prefix[-1] + prefix[steps % period]
    return [int(x) for x in k[n % engines == 0]]


def slot_for(k, rate, crc_len=0, crc_poly=None, scale=12, algorithm=0, seed=0):
    """Build a slot for a rate name with a valid permutation polynomial."""
    period, mask = RATES[rate]
    slot = Slot(k=k, period=period, mask=mask, crc_len=crc_len, scale=scale, algorithm=algorithm)
    if crc_len:
        slot.crc_poly = crc_poly if crc_poly is not None else crc_mod.POLY_DEFAULT[crc_len]
    slot.f1, slot.f2 = pick_qpp(slot.n, seed)
    return slot
