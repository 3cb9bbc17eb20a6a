# Scalar decode schedule for cross-checks

import numpy as np

import scalar_map
import scalar_siso

MAX_LOG_MAP = 2


def run_engine(trellis, mode, slot, a, b, known, last):
    """Return [(step, hm, hc1, hc0, ext_a, ext_b)] of the slot's engine over one window."""
    if slot.algorithm == MAX_LOG_MAP:
        rows = scalar_map.run_stream(trellis, mode, slot.scale, a, b, known, last and mode == "outer")
        return [row[:6] for row in rows]
    return scalar_siso.run_window(trellis, mode, slot.algorithm, slot.scale, a, b, known, last)


def kept_bits(slot):
    """Return per step the kept indices (or None) of y0 and y1, and the number of kept bits."""
    steps = slot.k + 4
    index = 0
    kept = []
    for s in range(steps):
        phase = 2 * (s % slot.period)
        pair = []
        for bit in (0, 1):
            if (slot.mask >> (phase + bit)) & 1:
                pair.append(index)
                index += 1
            else:
                pair.append(None)
        kept.append(pair)
    return kept, index


def edge_leaving(inner, state, input_bit=None, output_bit=None):
    """Return (input, output, end state) of the edge leaving state with the given input or output bit."""
    nu = inner.nu
    for s in (0, 1):
        q = ((state << 1) | s) % (1 << nu)
        j = state >> (nu - 1)
        m = int(inner.lab_m[q][j])
        c = int(inner.lab_c[q][j]) & 1
        if m == input_bit or c == output_bit:
            return m, c, q
    raise ValueError("no such edge")


def first_inner_half(slot, inner, chan, engines, perm):
    """First inner half of a general code, lane by lane."""
    n = len(chan)
    w = n // engines
    raw = [None] * n
    ends = []
    for t in range(engines):
        last = min(t * w + w + 31, n - 1)
        positions = list(range(t * w, last + 1))
        state = 0
        for step, hm, hc1, hc0, ext_a, ext_b in run_engine(
                inner, "inner", slot, [0] * len(positions), [int(chan[i]) for i in positions], True, last == n - 1):
            if step < w:
                raw[t * w + step] = ext_a
                state = edge_leaving(inner, state, input_bit=hm)[2]
        ends.append(state)

    # walk the basis states for Phi_W
    images = []
    for k in range(inner.nu):
        state = 1 << k
        for _ in range(w):
            state = edge_leaving(inner, state, output_bit=0)[2]
        images.append(state)
    starts = [0]
    for t in range(1, engines):
        mapped = 0
        for k in range(inner.nu):
            if (starts[-1] >> k) & 1:
                mapped ^= images[k]
        starts.append(ends[t - 1] ^ mapped)

    # correction pass
    e_i2o = [None] * n
    for t in range(engines):
        state = starts[t]
        for j in range(w):
            flip, _, state = edge_leaving(inner, state, output_bit=0)
            e_i2o[perm[t * w + j]] = -raw[t * w + j] if flip else raw[t * w + j]
    return e_i2o


def decode(slot, outer, inner, chan, engines, iterations):
    """Run a fixed number of iterations and return per iteration (E_i2o, E_o2i, decisions)."""
    kept, n = kept_bits(slot)
    w = n // engines
    perm = [(slot.f1 * i + slot.f2 * i * i) % n for i in range(n)]
    first_kept = [min(x for x in pair if x is not None) for pair in kept]
    last_kept = [max(x for x in pair if x is not None) for pair in kept]
    e_o2i = [0] * n
    history = []
    for iteration in range(iterations):
        if iteration == 0 and inner.kind == "general":
            e_i2o = first_inner_half(slot, inner, chan, engines, perm)
        else:
            e_i2o = [None] * n
            for t in range(engines):
                first = max(t * w - 32, 0)
                last = min(t * w + w + 31, n - 1)
                positions = list(range(first, last + 1))
                a = [0 if iteration == 0 else e_o2i[perm[i]] for i in positions]
                b = [int(chan[i]) for i in positions]
                for step, hm, hc1, hc0, ext_a, ext_b in run_engine(
                        inner, "inner", slot, a, b, first == 0, last == n - 1):
                    i = positions[step]
                    if t * w <= i < t * w + w:
                        e_i2o[perm[i]] = ext_a
        e_o2i = [None] * n
        decisions = [None] * slot.k
        for t in range(engines):
            s_first = min(s for s in range(len(kept)) if first_kept[s] >= t * w - 64)
            s_last = max(s for s in range(len(kept)) if last_kept[s] <= t * w + w + 63)
            steps = list(range(s_first, s_last + 1))
            a = [0 if kept[s][0] is None else e_i2o[kept[s][0]] for s in steps]
            b = [0 if kept[s][1] is None else e_i2o[kept[s][1]] for s in steps]
            for step, hm, hc1, hc0, ext_a, ext_b in run_engine(
                    outer, "outer", slot, a, b, s_first == 0, s_last == len(kept) - 1):
                s = steps[step]
                for index, value in zip(kept[s], (ext_a, ext_b)):
                    if index is not None and t * w <= index < t * w + w:
                        e_o2i[index] = value
                if s < slot.k and t * w <= first_kept[s] < t * w + w:
                    decisions[s] = hm
        history.append((np.array(e_i2o), np.array(e_o2i), np.array(decisions)))
    return history
