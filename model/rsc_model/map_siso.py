# Max-log-MAP engine on windows

import numpy as np

from .siso import extrinsic

WINDOW = 32
PM_MAX = 255
SUM_EMPTY = 1023
FLOAT_BIG = 1.0e5
FLOAT_EMPTY = 1.0e6
MAX_LOG_MAP = 2
BITS = ("m", "c1", "c0")


class MapTrellis:
    """Edges, labels and flags of one code in the shift-register numbering."""

    def __init__(self, trellis, mode):
        self.nu = trellis.nu
        self.states = count = trellis.states
        self.inner = mode == "inner"
        lab_m = trellis.lab_m[:count].astype(np.int64)
        lab_c = trellis.lab_c[:count].astype(np.int64)
        self.labels = np.stack([lab_m, (lab_c >> 1) & 1, lab_c & 1], axis=-1)
        self.label_a = self.labels[..., 0] if self.inner else self.labels[..., 1]
        self.label_b = self.labels[..., 2]
        self.pred = trellis.predecessors()

        # successors q_i of every state p and the edge index j of p -> q_i
        states = np.arange(count)
        self.succ = np.stack([((states << 1) | i) & (count - 1) for i in (0, 1)], axis=1)
        self.succ_j = (states >> (self.nu - 1))[:, None]

    def costs(self, a, b):
        """Branch costs g[..., q, j] for step inputs a and b of any shape."""
        a = a[..., None, None]
        b = b[..., None, None]
        cost_a = np.where(self.label_a == 0, np.maximum(-a, 0), np.maximum(a, 0))
        cost_b = np.where(self.label_b == 0, np.maximum(-b, 0), np.maximum(b, 0))
        return cost_a + cost_b

    def alpha_flags(self, steps, known, start_state):
        """flag[lane, s, q] of alpha_s, set where q cannot be reached from a known start in s steps."""
        s = np.arange(steps)[None, :, None]
        q = np.arange(self.states)[None, None, :]
        start = np.asarray(start_state, dtype=np.int64)[:, None, None]
        near = s < self.nu
        prefix = np.where(near, start & ((1 << np.maximum(self.nu - s, 0)) - 1), 0)
        unreachable = near & ((q >> np.minimum(s, self.nu)) != prefix)
        return unreachable & np.asarray(known, dtype=bool)[:, None, None]

    def beta_flags(self, steps, length, terminated):
        """flag[lane, s, q] of beta_s+1, set where q cannot reach the terminated end in n - s - 1 steps."""
        remaining = np.asarray(length)[:, None, None] - 1 - np.arange(steps)[None, :, None]
        q = np.arange(self.states)[None, None, :]
        near = (remaining >= 0) & (remaining < self.nu)
        low = (1 << np.clip(self.nu - remaining, 0, self.nu)) - 1
        return near & ((q & low) != 0) & np.asarray(terminated, dtype=bool)[:, None, None]


def _forward(codes, g, start, fixed):
    """Forward metrics alpha_s for s = 0 .. columns over the whole stream."""
    lanes, columns = g.shape[:2]
    alpha = np.empty((lanes, columns + 1, codes.states), dtype=g.dtype)
    alpha[:, 0] = start
    for s in range(columns):
        previous = alpha[:, s]
        cand = previous[:, codes.pred] + g[:, s]
        if fixed:
            np.minimum(cand, PM_MAX, out=cand)
        alpha[:, s + 1] = cand.min(axis=-1) - previous.min(axis=-1)[:, None]
    return alpha


def _backward_step(codes, beta, g, fixed):
    """One backward step of every window block: beta_s+1 (..., M) and g_s (..., M, 2) give beta_s."""
    cand = beta[..., codes.succ] + g[..., codes.succ, codes.succ_j]
    if fixed:
        np.minimum(cand, PM_MAX, out=cand)
    return cand.min(axis=-1) - beta.min(axis=-1)[..., None]


def _backward(codes, g_blocks, ends, last, end_rule):
    """Backward metrics per window: beta[lane, w, k] is beta at step wL + k, k = 0 .. L.

    ends[lane, w] is the number of steps of window w (L, the last window's r, or 0 past the stream).
    """
    lanes, blocks = g_blocks.shape[:2]
    fixed = np.issubdtype(g_blocks.dtype, np.integer)
    shape = (lanes, blocks, g_blocks.shape[-2])
    equal = np.zeros(shape, dtype=g_blocks.dtype)
    end = np.broadcast_to(end_rule[:, None, :], shape)

    # acquire over every window from its end, the end rule for the last window
    acquired = np.where(last[..., None], end, equal)
    for k in range(WINDOW - 1, -1, -1):
        acquired = np.where((ends == k + 1)[..., None], np.where(last[..., None], end, equal), acquired)
        acquired = _backward_step(codes, acquired, g_blocks[:, :, k], fixed)

    # start every window from the acquisition over the window after it
    start = np.zeros(shape, dtype=g_blocks.dtype)
    start[:, :-1] = acquired[:, 1:]
    start = np.where(last[..., None], end, start)
    beta = np.empty((lanes, blocks, WINDOW + 1, shape[-1]), dtype=g_blocks.dtype)
    current = start
    for k in range(WINDOW - 1, -1, -1):
        current = np.where((ends == k + 1)[..., None], start, current)
        beta[:, :, k + 1] = current
        current = _backward_step(codes, current, g_blocks[:, :, k], fixed)
    beta[:, :, 0] = current
    return beta


def _minima(codes, sums, counted, empty):
    """min0 and min1 of every label bit over the counted edges; sums and counted are (..., M, 2)."""
    top = np.inf if sums.dtype.kind == "f" else np.iinfo(sums.dtype).max
    masked = np.where(counted, sums, top)
    result = {}
    for index, name in enumerate(BITS):
        for value in (0, 1):
            lowest = np.where(codes.labels[..., index] == value, masked, top).min(axis=(-2, -1))
            result[name, value] = np.where(lowest == top, empty, lowest)
    return result


def run_stream(trellis, mode, scale, a, b, length, known, terminated, fixed=True, start_state=0):
    """Run one max-log-MAP stream per lane; stream steps are columns 0 .. length - 1 of a and b (lanes x columns).

    known marks a known start state (state 0, or start_state per lane) and terminated a stream that ends at the
    end of the outer trellis. Returns per lane and column the delivered mask, hm, hc1, hc0, ext_a, ext_b and the
    a-posteriori LLRs llr_m, llr_c1, llr_c0. Columns past a lane's length are not delivered and hold 0.

    Readings of the Decoding algorithm document, section Max-log-MAP engine, where it leaves a choice:
    every stream step is delivered, so delivered is set for columns 0 .. length - 1. In floating point a known
    start or a terminated end gives its state 0 and every other state 1e5, the recursions keep the subtraction of
    the minimum (it changes no difference), and an empty minimum is 1e6 even where a counted sum would exceed it.
    A known start other than state 0 (start_state, used only by schedule comparisons) flags the states that
    cannot be reached from it in the same way as state 0 does.
    """
    codes = MapTrellis(trellis, mode)
    count = codes.states
    value_type = np.int32 if fixed else np.float64
    a = np.asarray(a, dtype=value_type)
    b = np.asarray(b, dtype=value_type)
    lanes, columns = a.shape
    length = np.broadcast_to(np.asarray(length, dtype=np.int64), (lanes,))
    known = np.broadcast_to(np.asarray(known, dtype=bool), (lanes,))
    terminated = np.broadcast_to(np.asarray(terminated, dtype=bool), (lanes,))
    start_state = np.broadcast_to(np.asarray(start_state, dtype=np.int64), (lanes,))
    top = PM_MAX if fixed else FLOAT_BIG
    empty = SUM_EMPTY if fixed else FLOAT_EMPTY

    # pad the stream to whole windows
    blocks = max(-(-columns // WINDOW), 1)
    padded = blocks * WINDOW
    g = np.zeros((lanes, padded, count, 2), dtype=value_type)
    g[:, :columns] = codes.costs(a, b)

    # forward recursion over the whole stream
    states = np.arange(count)
    start = np.where(known[:, None] & (states[None, :] != start_state[:, None]), top, 0).astype(value_type)
    alpha = _forward(codes, g, start, fixed)

    # backward recursion per window after its acquisition
    window_start = np.arange(blocks)[None, :] * WINDOW
    ends = np.clip(length[:, None] - window_start, 0, WINDOW)
    last = (window_start < length[:, None]) & (window_start + WINDOW >= length[:, None])
    end_rule = np.where(terminated[:, None] & (states[None, :] != 0), top, 0).astype(value_type)
    beta = _backward(codes, g.reshape(lanes, blocks, WINDOW, count, 2), ends, last, end_rule)
    beta_next = beta[:, :, 1:].reshape(lanes, padded, count)

    # sum every edge and take the masked minima
    alpha_flag = codes.alpha_flags(padded, known, start_state)
    beta_flag = codes.beta_flags(padded, length, terminated)
    sums = alpha[:, :padded][:, :, codes.pred] + g + beta_next[..., None]
    counted = ~alpha_flag[:, :, codes.pred] & ~beta_flag[..., None]
    minima = _minima(codes, sums, counted, empty)

    # decide and compute the extrinsic outputs
    delivered = np.arange(columns)[None, :] < length[:, None]
    result = {"delivered": delivered}
    for name in BITS:
        llr = (minima[name, 1] - minima[name, 0])[:, :columns]
        result["llr_" + name] = np.where(delivered, llr, 0)
        result["h" + name] = np.where(delivered, llr < 0, 0).astype(np.int64)
    zero = np.zeros((lanes, columns), dtype=np.int64 if fixed else np.float64)
    if codes.inner:
        result["ext_a"] = extrinsic(result["llr_m"], a, scale, fixed)
        result["ext_b"] = zero
    else:
        result["ext_a"] = extrinsic(result["llr_c1"], a, scale, fixed)
        result["ext_b"] = extrinsic(result["llr_c0"], b, scale, fixed)
    result["ext_a"] = np.where(delivered, result["ext_a"], 0)
    result["ext_b"] = np.where(delivered, result["ext_b"], 0)
    return result
