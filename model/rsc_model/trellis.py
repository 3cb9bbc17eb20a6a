# Edge tables and the shift-register trellis

from dataclasses import dataclass, field

import numpy as np

NU_MAX = 4
M_MAX = 1 << NU_MAX
NU_WIDTH = 3
FEEDBACK = "feedback"
GENERAL = "general"


def edge_value(q_start, q_end, m, c):
    """Pack one edge table row as the register value {qS[3:0], qE[3:0], m, c[1:0]}."""
    return (q_start << 7) | (q_end << 3) | (m << 2) | c


def edge_fields(value):
    return (value >> 7) & 15, (value >> 3) & 15, (value >> 2) & 1, value & 3


@dataclass
class Trellis:
    nu: int
    valid: bool
    reason: str = ""
    lab_m: np.ndarray = field(default_factory=lambda: np.zeros((M_MAX, 2), dtype=np.uint8))
    lab_c: np.ndarray = field(default_factory=lambda: np.zeros((M_MAX, 2), dtype=np.uint8))
    tie_pred1: np.ndarray = field(default_factory=lambda: np.zeros(M_MAX, dtype=np.uint8))
    new_number: list = field(default_factory=list)
    kind: str = ""
    mask_a: int = 0
    mask_b: int = 0

    @property
    def states(self):
        return 1 << self.nu

    @property
    def general(self):
        return self.kind == GENERAL

    def edges(self):
        """Yield (p, q, m, c) of every edge in the shift-register numbering."""
        for q in range(self.states):
            for j in (0, 1):
                p = (q >> 1) | (j << (self.nu - 1))
                yield p, q, int(self.lab_m[q, j]), int(self.lab_c[q, j])

    def zero_edges(self):
        """Return the input bit and end state of the zero-output edge leaving every state."""
        count = self.states
        zero_input = np.full(count, -1, dtype=np.int64)
        zero_next = np.full(count, -1, dtype=np.int64)
        for p, q, m, c in self.edges():
            if c & 1 == 0:
                zero_input[p] = m
                zero_next[p] = q
        return zero_input, zero_next

    def zero_walk(self, start, steps):
        """Walk from the start states (any shape) along zero-output edges; return the inputs and end states."""
        zero_input, zero_next = self.zero_edges()
        state = np.array(start, dtype=np.int64)
        inputs = np.zeros(state.shape + (steps,), dtype=np.uint8)
        for step in range(steps):
            inputs[..., step] = zero_input[state]
            state = zero_next[state]
        return inputs, state

    def phi(self, steps):
        """Return Phi_W at the states 2^k, k = 0 .. nu - 1, for W = steps."""
        _, images = self.zero_walk(1 << np.arange(self.nu), steps)
        return images

    def apply_phi(self, images, state):
        """Phi_W of any state from its images at the states 2^k."""
        state = np.asarray(state, dtype=np.int64)
        result = np.zeros_like(state)
        for k, image in enumerate(images):
            result ^= np.where((state >> k) & 1, image, 0)
        return result

    def predecessors(self):
        """Return pred[q, j] = (q >> 1) | (j << (nu - 1)) for the active states."""
        states = np.arange(self.states)
        return np.stack([(states >> 1) | (j << (self.nu - 1)) for j in (0, 1)], axis=1)

    def encoder_tables(self):
        """Return next[p, u] and code bits out[p, u] (c, two bits) for the encoder, and the tail edge per state."""
        count = self.states
        next_state = np.full((count, 2), -1, dtype=np.int64)
        out = np.zeros((count, 2), dtype=np.int64)
        tail_next = np.zeros(count, dtype=np.int64)
        tail_out = np.zeros(count, dtype=np.int64)
        for p in range(count):
            j = p >> (self.nu - 1)
            for s in (0, 1):
                q = ((p << 1) | s) & (count - 1)
                u = int(self.lab_m[q, j])
                next_state[p, u] = q
                out[p, u] = int(self.lab_c[q, j])
                if s == 0:
                    tail_next[p] = q
                    tail_out[p] = int(self.lab_c[q, j])
        return next_state, out, tail_next, tail_out

    def packed(self):
        """Return the value of rsc_pkg::trellis_t as an integer (entries of unused states are 0)."""
        value = 1 if self.valid else 0
        value = (value << NU_WIDTH) | (self.nu & 7)
        tie = 0
        lab_m = 0
        lab_c = 0
        if self.valid:
            for q in range(self.states):
                tie |= int(self.tie_pred1[q]) << q
                for j in (0, 1):
                    lab_m |= int(self.lab_m[q, j]) << (2 * q + j)
                    lab_c |= int(self.lab_c[q, j]) << (4 * q + 2 * j)
        value = (value << M_MAX) | tie
        value = (value << (2 * M_MAX)) | lab_m
        value = (value << (4 * M_MAX)) | lab_c
        return value

    def packed_hex(self):
        return "%029x" % self.packed()


def renumber(edges, nu, inner=False):
    """Check an edge table (rows of (qS, qE, m, c)) and convert it to the shift-register numbering."""
    if not 1 <= nu <= NU_MAX:
        return Trellis(nu=nu, valid=False, reason="nu out of range")
    count = 1 << nu
    rows = [tuple(int(x) for x in row) for row in list(edges)[:2 * count]]
    if len(rows) < 2 * count:
        return Trellis(nu=nu, valid=False, reason="too few rows")

    # check degrees, labels and the zero loop
    if any(qs >= count or qe >= count for qs, qe, _, _ in rows):
        return Trellis(nu=nu, valid=False, reason="state index out of range")
    if inner and any(c & 2 for _, _, _, c in rows):
        return Trellis(nu=nu, valid=False, reason="inner code with c[1] set")
    out_edges = [[] for _ in range(count)]
    in_edges = [[] for _ in range(count)]
    for index, (qs, qe, m, c) in enumerate(rows):
        out_edges[qs].append(index)
        in_edges[qe].append(index)
    for q in range(count):
        if len(out_edges[q]) != 2 or len(in_edges[q]) != 2:
            return Trellis(nu=nu, valid=False, reason="state %d degree" % q)
        if rows[out_edges[q][0]][2] == rows[out_edges[q][1]][2]:
            return Trellis(nu=nu, valid=False, reason="state %d input labels" % q)
    if not any(qs == 0 and qe == 0 for qs, qe, _, _ in rows):
        return Trellis(nu=nu, valid=False, reason="no zero loop")

    # distance to state 0 by reverse search
    dist = [None] * count
    dist[0] = 0
    for level in range(1, nu + 1):
        for qs, qe, _, _ in rows:
            if dist[qs] is None and dist[qe] == level - 1:
                dist[qs] = level
    if any(d is None for d in dist):
        return Trellis(nu=nu, valid=False, reason="state too far from 0")
    cls = [1 if d == nu else 0 for d in dist]

    # assign new numbers from state 0 outwards
    new = [None] * count
    new[0] = 0
    for _ in range(nu):
        for qs, qe, _, _ in rows:
            if new[qs] is not None and new[qe] is None:
                new[qe] = ((new[qs] << 1) | cls[qe]) & (count - 1)
    if any(n is None for n in new) or sorted(new) != list(range(count)):
        return Trellis(nu=nu, valid=False, reason="numbering not a permutation")
    for qs, qe, _, _ in rows:
        if new[qe] != ((new[qs] << 1) | cls[qe]) & (count - 1):
            return Trellis(nu=nu, valid=False, reason="not a shift-register graph")

    # store labels per end state and predecessor
    trellis = Trellis(nu=nu, valid=True, new_number=new)
    first_index = np.full((M_MAX, 2), -1)
    for index, (qs, qe, m, c) in enumerate(rows):
        q = new[qe]
        j = new[qs] >> (nu - 1)
        trellis.lab_m[q, j] = m
        trellis.lab_c[q, j] = c
        if first_index[q, j] >= 0:
            return Trellis(nu=nu, valid=False, reason="parallel edges")
        first_index[q, j] = index
    for q in range(count):
        trellis.tie_pred1[q] = 1 if first_index[q, 1] < first_index[q, 0] else 0
    if inner:
        return classify(trellis)
    return trellis


def parity(value):
    return bin(value).count("1") & 1


def classify(trellis):
    """Put a renumbered inner trellis in the feedback or general class, or mark it invalid."""
    nu = trellis.nu
    edges = list(trellis.edges())
    if all(q & 1 == m for _, q, m, _ in edges):
        return Trellis(nu=nu, valid=False, reason="inner code not recursive")
    if all(c & 1 == q & 1 for _, q, _, c in edges):
        trellis.kind = FEEDBACK
        return trellis

    # masks from the input-0 edges of the states 2^k
    mask_a = mask_b = 0
    for p, q, m, c in edges:
        if m == 0 and p and p & (p - 1) == 0:
            k = p.bit_length() - 1
            mask_a |= (q & 1) << k
            mask_b |= (c & 1) << k
    linear = all(q & 1 == parity(mask_a & p) ^ m and c & 1 == parity(mask_b & p) ^ m for p, q, m, c in edges)
    if not linear:
        return Trellis(nu=nu, valid=False, reason="inner code not linear with distinct outputs")
    trellis.kind = GENERAL
    trellis.mask_a = mask_a
    trellis.mask_b = mask_b
    return trellis


def from_values(values, nu, inner=False):
    return renumber([edge_fields(v) for v in values], nu, inner)
