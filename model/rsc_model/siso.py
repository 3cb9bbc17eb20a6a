# SOVA engine with register exchange

import numpy as np

DEPTH = 32
REL_MAX = 63
PM_MAX = 255
LLR_MAX = 31
FLOAT_BIG = 1.0e5
HAGENAUER = 0
BATTAIL = 1


class Engine:
    """One engine per lane, all lanes stepped together; fixed point or floating point."""

    HARD = ("hm", "hc1", "hc0")

    def __init__(self, trellis, mode, rule, scale, fixed=True, lanes=1):
        self.mode = mode
        self.inner = mode == "inner"
        self.rule = rule
        self.scale = scale
        self.fixed = fixed
        self.lanes = lanes
        self.states = trellis.states
        count = self.states
        lab_m = trellis.lab_m[:count].astype(np.uint32)
        lab_c = trellis.lab_c[:count].astype(np.uint32)
        self.labels = np.stack([lab_m, (lab_c >> 1) & 1, lab_c & 1], axis=-1)
        self.tie = trellis.tie_pred1[:count].astype(bool)
        if self.inner:
            self.label_a, self.label_b = lab_m, lab_c & 1
            self.rel_names = ("r0",)
            self.rel_hard = [0]
        else:
            self.label_a, self.label_b = (lab_c >> 1) & 1, lab_c & 1
            self.rel_names = ("r1", "r0")
            self.rel_hard = [1, 2]
        self.pred = trellis.predecessors()
        self.value_type = np.int16 if fixed else np.float32
        self.rel_top = REL_MAX if fixed else FLOAT_BIG
        self.lane_base = (np.arange(lanes) * count)[:, None]
        self.pm = np.zeros((lanes, count), dtype=self.value_type)
        self.hard = np.zeros((lanes, count, 3), dtype=np.uint32)
        self.rel = np.zeros((lanes, count, len(self.rel_names), DEPTH), dtype=self.value_type)

    def start(self, lanes, known, state=0):
        """Initialise metrics and exchange of the selected lanes for the first step of a window."""
        lanes = np.asarray(lanes, dtype=bool)
        known = np.broadcast_to(np.asarray(known, dtype=bool), lanes.shape)
        state = np.broadcast_to(np.asarray(state, dtype=np.int64), lanes.shape)
        top = PM_MAX if self.fixed else FLOAT_BIG
        init = np.where(known[:, None], np.full((1, self.states), top), 0).astype(self.value_type)
        init[np.arange(len(lanes)), state] = 0
        self.pm[lanes] = init[lanes]
        self.hard[lanes] = 0
        self.rel[lanes] = self.rel_top

    def _cost(self, labels, llr):
        llr = np.asarray(llr, dtype=self.value_type)[:, None, None]
        zero = np.maximum(-llr, 0)
        one = np.maximum(llr, 0)
        return np.where(labels[None] == 0, zero, one)

    def _split(self, values):
        """Return values of the predecessors p_0 and p_1 of every state (states on axis 1)."""
        half = self.states // 2
        return np.repeat(values[:, :half], 2, axis=1), np.repeat(values[:, half:], 2, axis=1)

    def step(self, a, b):
        """Apply one trellis step to every lane with priors or channel values a and b."""
        gain = self._cost(self.label_a, a) + self._cost(self.label_b, b)

        # add, compare, select
        pm0, pm1 = self._split(self.pm)
        cand0 = pm0 + gain[..., 0]
        cand1 = pm1 + gain[..., 1]
        if self.fixed:
            cand0 = np.minimum(cand0, PM_MAX)
            cand1 = np.minimum(cand1, PM_MAX)
        win = (cand1 < cand0) | ((cand1 == cand0) & self.tie[None])
        delta = np.abs(cand0 - cand1)
        mu = self.pm.min(axis=1)
        self.pm = (np.where(win, cand1, cand0) - mu[:, None]).astype(self.value_type)
        d = np.minimum(delta, REL_MAX) if self.fixed else delta
        top = self.value_type(self.rel_top)
        survivor = (self.lane_base + np.where(win, self.pred[None, :, 1], self.pred[None, :, 0])).ravel()

        # label bits of the surviving and competing edges
        win_h = win[..., None]
        us = np.where(win_h, self.labels[None, :, 1], self.labels[None, :, 0])
        uc = np.where(win_h, self.labels[None, :, 0], self.labels[None, :, 1])
        h0, h1 = self._split(self.hard)

        # exchange reliabilities from the old hard decisions
        shape = self.rel.shape
        flat = self.rel.reshape(shape[0] * shape[1], -1)
        differ = np.unpackbits((h0 ^ h1)[..., self.rel_hard, None].view(np.uint8), axis=-1, count=DEPTH - 1,
                               bitorder="little")
        rs = np.take(flat, survivor, axis=0).reshape(shape)[..., :DEPTH - 1]
        dd = d[..., None, None]

        # select by arithmetic, because a broadcast np.where is several times slower here
        if self.rule == BATTAIL:
            competitor = (self.lane_base + np.where(win, self.pred[None, :, 0], self.pred[None, :, 1])).ravel()
            rc = np.take(flat, competitor, axis=0).reshape(shape)[..., :DEPTH - 1]
            same = dd + rc
            if self.fixed:
                same = np.minimum(same, REL_MAX)
            limit = same + differ * (dd - same)
        else:
            limit = top - differ * (top - dd)
        updated = np.empty_like(self.rel)
        np.minimum(rs, limit, out=updated[..., 1:])
        stage0 = us[..., self.rel_hard] != uc[..., self.rel_hard]
        updated[..., 0] = np.where(stage0, np.minimum(top, d)[..., None], top)
        self.rel = updated

        # exchange hard decisions
        self.hard = (np.where(win_h, h1, h0) << np.uint32(1)) | us

    def best(self):
        return np.argmin(self.pm, axis=1)

    def read(self, state, stage, lanes=None):
        """Return hard decisions and reliabilities of one state and stage per lane."""
        if lanes is None:
            lanes = np.arange(self.lanes)
        state = np.asarray(state)
        bits = (self.hard[lanes, state] >> np.uint32(stage)) & 1
        out = {name: bits[:, i].astype(np.int64) for i, name in enumerate(self.HARD)}
        for i, name in enumerate(self.rel_names):
            out[name] = self.rel[lanes, state, i, stage]
        return out

    def extrinsic(self, hard, rel, prior):
        return extrinsic(np.where(hard == 0, rel, -rel), prior, self.scale, self.fixed)


def extrinsic(soft, prior, scale, fixed):
    """Output calculator: soft output minus prior, times the scale."""
    if fixed:
        value = ((soft.astype(np.int64) - prior) * scale + 8) >> 4
        return np.clip(value, -LLR_MAX, LLR_MAX)
    return (soft - prior) * (scale / 16.0)


def run_windows(trellis, mode, rule, scale, a, b, length, known, last, fixed=True, start_state=0):
    """Run one window per lane; window steps are columns 0 .. length - 1 of a and b (lanes x columns).

    A known window starts in start_state (per lane or common). Returns the delivered mask and hm, hc1, hc0,
    ext_a, ext_b per lane and window step.
    """
    a = np.asarray(a)
    b = np.asarray(b)
    lanes, columns = a.shape
    length = np.broadcast_to(np.asarray(length), (lanes,))
    last = np.broadcast_to(np.asarray(last, dtype=bool), (lanes,))
    engine = Engine(trellis, mode, rule, scale, fixed, lanes)
    engine.start(np.ones(lanes, dtype=bool), known, start_state)
    shape = (lanes, columns)
    delivered = np.zeros(shape, dtype=bool)
    hard = {name: np.zeros(shape, dtype=np.int64) for name in engine.HARD}
    rel = {name: np.zeros(shape, dtype=engine.value_type) for name in engine.rel_names}
    lane_index = np.arange(lanes)
    steps = int(length.max())

    for c in range(steps):
        engine.step(a[:, c], b[:, c])

        # pick the state to read, state 0 at the end of a terminated trellis
        best = engine.best()
        ending = (length - 1 == c)
        if not engine.inner:
            best = np.where(ending & last, 0, best)

        # deliver stage T - 1
        target = c - (DEPTH - 1)
        if target >= 0:
            active = lane_index[c < length]
            values = engine.read(best[active], DEPTH - 1, active)
            delivered[active, target] = True
            for name, value in values.items():
                (hard if name in hard else rel)[name][active, target] = value

        # flush the remaining stages at the trellis end
        flushing = lane_index[ending & last]
        if len(flushing):
            for stage in range(DEPTH - 2, -1, -1):
                target = c - stage
                if target < 0:
                    continue
                values = engine.read(best[flushing], stage, flushing)
                delivered[flushing, target] = True
                for name, value in values.items():
                    (hard if name in hard else rel)[name][flushing, target] = value

    # compute the extrinsic outputs
    result = {"delivered": delivered, "hm": hard["hm"], "hc1": hard["hc1"], "hc0": hard["hc0"]}
    zero = np.zeros(shape, dtype=np.int64 if fixed else np.float64)
    if engine.inner:
        result["ext_a"] = engine.extrinsic(hard["hm"], rel["r0"], a[:, :columns])
        result["ext_b"] = zero
    else:
        result["ext_a"] = engine.extrinsic(hard["hc1"], rel["r1"], a[:, :columns])
        result["ext_b"] = engine.extrinsic(hard["hc0"], rel["r0"], b[:, :columns])
    result["ext_a"] = np.where(delivered, result["ext_a"], 0)
    result["ext_b"] = np.where(delivered, result["ext_b"], 0)
    return result


class StepEngine:
    """Clock-level view of one engine driven by (valid, first, known, last, flush, a, b) per clock."""

    def __init__(self, trellis, mode, rule, scale, fixed=True):
        self.engine = Engine(trellis, mode, rule, scale, fixed, 1)
        self.priors = []
        self.window_start = 0
        self.count = 0
        self.final_state = 0
        self.flush_stage = None

    def _output(self, step, state, stage):
        values = self.engine.read(np.array([state]), stage, np.array([0]))
        engine = self.engine
        a, b = self.priors[step]
        if engine.inner:
            ext_a = engine.extrinsic(values["hm"], values["r0"], a)[0]
            ext_b = 0
        else:
            ext_a = engine.extrinsic(values["hc1"], values["r1"], a)[0]
            ext_b = engine.extrinsic(values["hc0"], values["r0"], b)[0]
        return (step, int(values["hm"][0]), int(values["hc1"][0]), int(values["hc0"][0]), ext_a, ext_b)

    def clock(self, valid, first, known, last, flush, a, b):
        """Advance one clock and return the outputs delivered in it (a list of tuples)."""
        out = []
        if valid:
            if first:
                self.engine.start(np.array([True]), np.array([bool(known)]))
                self.window_start = self.count
                self.flush_stage = None
            self.priors.append((a, b))
            self.engine.step(np.array([a]), np.array([b]))
            state = int(self.engine.best()[0])
            if last and not self.engine.inner:
                state = 0
            step = self.count - (DEPTH - 1)
            if step >= self.window_start:
                out.append(self._output(step, state, DEPTH - 1))
            if last:
                self.final_state = state
                self.flush_stage = DEPTH - 2
            self.count += 1
        elif flush and self.flush_stage is not None and self.flush_stage >= 0:
            step = self.count - 1 - self.flush_stage
            if step >= self.window_start:
                out.append(self._output(step, self.final_state, self.flush_stage))
            self.flush_stage -= 1
        return out
