# Iterative decoder on the segment schedule

from dataclasses import dataclass, field

import numpy as np

from . import crc
from .map_siso import MAX_LOG_MAP, run_stream
from .qpp import WARMUP_INNER, WARMUP_OUTER, Punctured, pi
from .siso import run_windows

OK = 0
CRC_FAIL = 1
WARMUP = "warmup"
BOUNDARY = "boundary"


class Schedule:
    """Windows, inputs and ownership of every engine in both halves."""

    def __init__(self, slot, engines):
        punct = Punctured(slot)
        n = punct.n
        if n % engines:
            raise ValueError("S = %d does not divide N = %d" % (engines, n))
        w = n // engines
        self.n = n
        self.w = w
        self.k = slot.k
        self.engines = engines
        self.punct = punct
        self.pi = pi(np.arange(n), slot.f1, slot.f2, n)

        # inner windows
        first = np.array([max(t * w - WARMUP_INNER, 0) for t in range(engines)])
        last = np.array([min(t * w + w + WARMUP_INNER - 1, n - 1) for t in range(engines)])
        self.inner_length = last - first + 1
        columns = int(self.inner_length.max())
        self.inner_pos = np.minimum(first[:, None] + np.arange(columns)[None, :], n - 1)
        inside = np.arange(columns)[None, :] < self.inner_length[:, None]
        self.inner_known = first == 0
        self.inner_last = last == n - 1
        starts = (np.arange(engines) * w)[:, None]
        self.inner_owned = inside & (self.inner_pos >= starts) & (self.inner_pos < starts + w)

        # windows from a known state at the segment start, for general inner codes
        length = np.minimum(w + WARMUP_INNER, n - np.arange(engines) * w)
        columns = int(length.max())
        self.start_length = length
        self.start_pos = np.minimum((np.arange(engines) * w)[:, None] + np.arange(columns)[None, :], n - 1)
        self.start_last = np.arange(engines) * w + length - 1 == n - 1

        # outer windows
        windows = [punct.outer_window(t * w - WARMUP_OUTER, t * w + w + WARMUP_OUTER - 1) for t in range(engines)]
        s_first = np.array([wnd[0] for wnd in windows])
        s_last = np.array([wnd[1] for wnd in windows])
        self.outer_first = s_first
        self.outer_length = s_last - s_first + 1
        columns = int(self.outer_length.max())
        self.outer_step = np.minimum(s_first[:, None] + np.arange(columns)[None, :], punct.steps - 1)
        inside = np.arange(columns)[None, :] < self.outer_length[:, None]
        self.outer_known = s_first == 0
        self.outer_last = s_last == punct.steps - 1
        idx0 = punct.idx0[self.outer_step]
        idx1 = punct.idx1[self.outer_step]
        self.outer_idx0 = idx0
        self.outer_idx1 = idx1
        self.outer_own0 = inside & (idx0 >= starts) & (idx0 < starts + w)
        self.outer_own1 = inside & (idx1 >= starts) & (idx1 < starts + w)
        info_first = punct.first[self.outer_step]
        self.outer_info = inside & (self.outer_step < slot.k) & (info_first >= starts) & (info_first < starts + w)

        # every value written exactly once per half
        assert np.array_equal(np.sort(self.inner_pos[self.inner_owned]), np.arange(n))
        written = np.concatenate([idx0[self.outer_own0], idx1[self.outer_own1]])
        assert np.array_equal(np.sort(written), np.arange(n))
        assert np.array_equal(np.sort(self.outer_step[self.outer_info]), np.arange(slot.k))


@dataclass
class DecodeResult:
    iters_used: np.ndarray
    status: np.ndarray
    corrected_bits: np.ndarray
    decisions: np.ndarray
    per_iteration: list = field(default_factory=list)


def run_engine(trellis, mode, slot, a, b, length, known, last, fixed, start_state=0):
    """Run the engine of the slot's algorithm on one stream per lane; last marks a stream that ends the trellis."""
    if slot.algorithm == MAX_LOG_MAP:
        terminated = np.asarray(last, dtype=bool) & (mode == "outer")
        return run_stream(trellis, mode, slot.scale, a, b, length, known, terminated, fixed, start_state)
    return run_windows(trellis, mode, slot.algorithm, slot.scale, a, b, length, known, last, fixed, start_state)


def _lanes(values, frames, engines):
    return values.reshape(frames * engines, -1)


def _inner_inputs(schedule, chan, e_o2i, pos, first_half):
    """Return the a-priori and channel inputs of an inner half at positions pos, one row per lane."""
    frames = chan.shape[0]
    engines = schedule.engines
    if first_half:
        a = np.zeros((frames, engines, pos.shape[1]), dtype=chan.dtype)
    else:
        a = e_o2i[:, schedule.pi[pos]]
    return _lanes(a, frames, engines), _lanes(chan[:, pos], frames, engines)


def inner_half(schedule, slot, inner, chan, e_o2i, first_half, fixed=True):
    """Return E_i2o and the hard output decisions z of one inner half."""
    frames = chan.shape[0]
    engines = schedule.engines
    pos = schedule.inner_pos
    a, b = _inner_inputs(schedule, chan, e_o2i, pos, first_half)
    result = run_engine(inner, "inner", slot, a, b, np.tile(schedule.inner_length, frames),
                        np.tile(schedule.inner_known, frames), np.tile(schedule.inner_last, frames), fixed)
    tt, kk = np.nonzero(schedule.inner_owned)
    delivered = result["delivered"].reshape(frames, engines, -1)
    assert delivered[:, tt, kk].all()
    ext = result["ext_a"].reshape(frames, engines, -1)
    hc0 = result["hc0"].reshape(frames, engines, -1)
    e_i2o = np.zeros(chan.shape, dtype=ext.dtype)
    e_i2o[:, schedule.pi[pos[tt, kk]]] = ext[:, tt, kk]
    z_hat = np.zeros(chan.shape, dtype=np.uint8)
    z_hat[:, pos[tt, kk]] = hc0[:, tt, kk]
    return e_i2o, z_hat


def segment_end_states(inner, start, decisions):
    """Run the encoder of every lane from its start state over its W input decisions (frames x S x W)."""
    next_state, _, _, _ = inner.encoder_tables()
    state = np.array(start, dtype=np.int64)
    for j in range(decisions.shape[-1]):
        state = next_state[state, decisions[..., j]]
    return state


def start_windows(schedule, slot, inner, chan, e_o2i, starts, first_half, fixed):
    """Run every segment from a known start state without warm-up; return ext, hm and hc0 of owned positions."""
    frames = chan.shape[0]
    engines = schedule.engines
    w = schedule.w
    a, b = _inner_inputs(schedule, chan, e_o2i, schedule.start_pos, first_half)
    result = run_engine(inner, "inner", slot, a, b, np.tile(schedule.start_length, frames), True,
                        np.tile(schedule.start_last, frames), fixed, np.asarray(starts).reshape(-1))
    assert result["delivered"][:, :w].all()
    return [result[name].reshape(frames, engines, -1)[:, :, :w] for name in ("ext_a", "hm", "hc0")]


def first_inner_half(schedule, slot, inner, chan, fixed=True):
    """First inner half of a general code: windows from state 0, boundary chain and correction pass."""
    frames = chan.shape[0]
    engines = schedule.engines
    w = schedule.w
    zero = np.zeros((frames, engines), dtype=np.int64)
    ext, hm, hc0 = start_windows(schedule, slot, inner, chan, None, zero, True, fixed)

    # chain the boundary states
    ends = segment_end_states(inner, zero, hm)
    images = inner.phi(w)
    starts = np.zeros((frames, engines), dtype=np.int64)
    for t in range(1, engines):
        starts[:, t] = ends[:, t - 1] ^ inner.apply_phi(images, starts[:, t - 1])

    # correct the signs in the pass
    flips, _ = inner.zero_walk(starts, w)
    corrected = np.where(flips == 1, -ext, ext)
    e_i2o = np.zeros(chan.shape, dtype=ext.dtype)
    e_i2o[:, schedule.pi] = corrected.reshape(frames, -1)
    z_hat = hc0.reshape(frames, -1).astype(np.uint8)
    info = {"e_first": ext.reshape(frames, -1), "ends": ends, "starts": starts, "phi": images}
    return e_i2o, z_hat, info


def boundary_inner_half(schedule, slot, inner, chan, e_o2i, starts, fixed=True):
    """Inner half that starts every segment from its boundary state; return E_i2o, z and the next boundaries."""
    frames = chan.shape[0]
    ext, hm, hc0 = start_windows(schedule, slot, inner, chan, e_o2i, starts, False, fixed)
    ends = segment_end_states(inner, starts, hm)
    following = np.zeros_like(starts)
    following[:, 1:] = ends[:, :-1]
    e_i2o = np.zeros(chan.shape, dtype=ext.dtype)
    e_i2o[:, schedule.pi] = ext.reshape(frames, -1)
    return e_i2o, hc0.reshape(frames, -1).astype(np.uint8), following


def outer_half(schedule, slot, outer, e_i2o, fixed=True):
    """Return E_o2i and the K information decisions of one outer half."""
    frames = e_i2o.shape[0]
    engines = schedule.engines
    idx0 = schedule.outer_idx0
    idx1 = schedule.outer_idx1
    a = np.where(idx0 >= 0, e_i2o[:, np.maximum(idx0, 0)], 0)
    b = np.where(idx1 >= 0, e_i2o[:, np.maximum(idx1, 0)], 0)
    result = run_engine(outer, "outer", slot, _lanes(a, frames, engines), _lanes(b, frames, engines),
                        np.tile(schedule.outer_length, frames), np.tile(schedule.outer_known, frames),
                        np.tile(schedule.outer_last, frames), fixed)
    delivered = result["delivered"].reshape(frames, engines, -1)
    ext_a = result["ext_a"].reshape(frames, engines, -1)
    ext_b = result["ext_b"].reshape(frames, engines, -1)
    hm = result["hm"].reshape(frames, engines, -1)
    e_o2i = np.zeros(e_i2o.shape, dtype=ext_a.dtype)
    t0, k0 = np.nonzero(schedule.outer_own0)
    t1, k1 = np.nonzero(schedule.outer_own1)
    ti, ki = np.nonzero(schedule.outer_info)
    assert delivered[:, t0, k0].all() and delivered[:, t1, k1].all() and delivered[:, ti, ki].all()
    e_o2i[:, idx0[t0, k0]] = ext_a[:, t0, k0]
    e_o2i[:, idx1[t1, k1]] = ext_b[:, t1, k1]
    decisions = np.zeros((frames, slot.k), dtype=np.uint8)
    decisions[:, schedule.outer_step[ti, ki]] = hm[:, ti, ki]
    return e_o2i, decisions


def decode(slot, outer, inner, chan, engines, max_iter, stop_crc=False, stop_stable=False, fixed=True,
           keep_iterations=False, schedule=None, later=WARMUP):
    """Decode frames of channel values (frames x N) and return a DecodeResult.

    later selects the inner halves after the first of a general code: WARMUP (the specified schedule) or
    BOUNDARY (every segment from the boundary state of the previous inner half, kept for comparison).
    """
    chan = np.atleast_2d(np.asarray(chan, dtype=np.int64 if fixed else np.float64))
    frames = chan.shape[0]
    if schedule is None:
        schedule = Schedule(slot, engines)
    chan_hard = (chan < 0).astype(np.uint8)
    iters_used = np.zeros(frames, dtype=np.int64)
    corrected = np.zeros(frames, dtype=np.int64)
    final = np.zeros((frames, slot.k), dtype=np.uint8)
    previous = np.zeros((frames, slot.k), dtype=np.uint8)
    e_o2i = np.zeros(chan.shape, dtype=chan.dtype)
    active = np.arange(frames)
    per_iteration = []
    boundaries = np.zeros((frames, engines), dtype=np.int64)

    for iteration in range(1, max_iter + 1):
        # run both halves on the frames still going
        record = {}
        if inner.general and iteration == 1:
            e_i2o, z_hat, record = first_inner_half(schedule, slot, inner, chan[active], fixed)
            boundaries[active] = record["starts"]
        elif inner.general and later == BOUNDARY:
            e_i2o, z_hat, following = boundary_inner_half(schedule, slot, inner, chan[active], e_o2i[active],
                                                          boundaries[active], fixed)
            boundaries[active] = following
        else:
            e_i2o, z_hat = inner_half(schedule, slot, inner, chan[active], e_o2i[active], iteration == 1, fixed)
        e_o2i_new, decisions = outer_half(schedule, slot, outer, e_i2o, fixed)
        e_o2i[active] = e_o2i_new
        corrected[active] = np.sum(z_hat != chan_hard[active], axis=1)
        final[active] = decisions
        if keep_iterations:
            record.update({"frames": active.copy(), "e_i2o": e_i2o, "e_o2i": e_o2i_new, "decisions": decisions,
                           "z_hat": z_hat})
            per_iteration.append(record)

        # check the stopping rules in order
        passed = crc.crc_pass(decisions, slot.crc_len, slot.crc_poly) if slot.crc_len else np.zeros(len(active), bool)
        stop = np.zeros(len(active), dtype=bool)
        if stop_crc and slot.crc_len:
            stop |= passed
        if stop_stable and iteration >= 2:
            stop |= np.all(decisions == previous[active], axis=1)
        if iteration == max_iter:
            stop[:] = True
        previous[active] = decisions
        iters_used[active[stop]] = iteration
        active = active[~stop]
        if len(active) == 0:
            break

    if slot.crc_len:
        status = np.where(crc.crc_pass(final, slot.crc_len, slot.crc_poly), OK, CRC_FAIL)
    else:
        status = np.full(frames, OK)
    return DecodeResult(iters_used=iters_used, status=status, corrected_bits=corrected, decisions=final,
                        per_iteration=per_iteration)
