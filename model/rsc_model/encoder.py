# Encoder chain

import numpy as np

from . import crc
from .qpp import TAIL_STEPS, Punctured, pi

MARKER_DEFAULT = 0x73F6_E89E_5FB8_DE48


def outer_encode(trellis, u):
    """Return y0, y1 (frames x (K + 4)) of the outer code, tail steps included."""
    u = np.atleast_2d(u)
    frames, k = u.shape
    next_state, out, tail_next, tail_out = trellis.encoder_tables()
    state = np.zeros(frames, dtype=np.int64)
    code = np.zeros((frames, k + TAIL_STEPS), dtype=np.int64)
    for s in range(k):
        bit = u[:, s].astype(np.int64)
        code[:, s] = out[state, bit]
        state = next_state[state, bit]
    for s in range(k, k + TAIL_STEPS):
        code[:, s] = tail_out[state]
        state = tail_next[state]
    assert np.all(state == 0)
    return ((code >> 1) & 1).astype(np.uint8), (code & 1).astype(np.uint8)


def puncture(slot, y0, y1):
    punct = Punctured(slot)
    frames = y0.shape[0]
    v = np.zeros((frames, punct.n), dtype=np.uint8)
    keep0 = punct.idx0 >= 0
    keep1 = punct.idx1 >= 0
    v[:, punct.idx0[keep0]] = y0[:, keep0]
    v[:, punct.idx1[keep1]] = y1[:, keep1]
    return v


def inner_encode(trellis, x):
    """Return z (frames x N) of the rate-1 inner code, open at the end."""
    frames, n = x.shape
    next_state, out, _, _ = trellis.encoder_tables()
    state = np.zeros(frames, dtype=np.int64)
    z = np.zeros((frames, n), dtype=np.uint8)
    for i in range(n):
        bit = x[:, i].astype(np.int64)
        z[:, i] = out[state, bit] & 1
        state = next_state[state, bit]
    return z


def marker_bits(marker=MARKER_DEFAULT):
    return np.array([(marker >> (63 - i)) & 1 for i in range(64)], dtype=np.uint8)


def encode(slot, outer, inner, data):
    """Encode data bits (frames x (K - L)); return a dict with u, v, x and z."""
    data = np.atleast_2d(np.asarray(data, dtype=np.uint8))
    u = crc.crc_append(data, slot.crc_len, slot.crc_poly)
    y0, y1 = outer_encode(outer, u)
    v = puncture(slot, y0, y1)
    n = v.shape[1]
    x = v[:, pi(np.arange(n), slot.f1, slot.f2, n)]
    z = inner_encode(inner, x)
    return {"u": u, "y0": y0, "y1": y1, "v": v, "x": x, "z": z}


def frame_bits(z, marker=MARKER_DEFAULT):
    """Marker followed by the code bits, per frame."""
    z = np.atleast_2d(z)
    return np.concatenate([np.tile(marker_bits(marker), (z.shape[0], 1)), z], axis=1)
