# Max-log-MAP stream decode written from the Decoding algorithm

import numpy as np

WINDOW = 32
PM_MAX = 255
EMPTY_MIN = 1023
LLR_MAX = 31
OUTPUTS = ("hm", "hc1", "hc0", "ext_a", "ext_b")


def branch_costs(trellis, mode, a, b):
    """Return g[s, q, j] for every step and edge."""
    count = trellis.states
    lab_m = trellis.lab_m[:count].astype(np.int64)
    lab_c = trellis.lab_c[:count].astype(np.int64)
    bit_a = lab_m if mode == "inner" else (lab_c >> 1) & 1
    bit_b = lab_c & 1

    def cost(bits, llr):
        llr = np.asarray(llr, dtype=np.int64)[:, None, None]
        return np.where(bits[None] == 0, np.maximum(-llr, 0), np.maximum(llr, 0))

    return cost(bit_a, a) + cost(bit_b, b)


class Stream:
    """One stream of n steps: forward metrics, windowed backward metrics, flags and LLRs."""

    def __init__(self, trellis, mode, scale, a, b, known, terminated, full_acquisition_end=True):
        self.nu = trellis.nu
        self.count = trellis.states
        self.mode = mode
        self.scale = scale
        self.a = np.asarray(a, dtype=np.int64)
        self.b = np.asarray(b, dtype=np.int64)
        self.n = len(self.a)
        self.known = bool(known)
        self.terminated = bool(terminated)
        self.full_acquisition_end = full_acquisition_end
        states = np.arange(self.count)
        self.pred = np.stack([(states >> 1) | (j << (self.nu - 1)) for j in (0, 1)], axis=1)
        self.succ = np.stack([((states << 1) | i) & (self.count - 1) for i in (0, 1)], axis=1)
        self.succ_j = states >> (self.nu - 1)
        lab_m = trellis.lab_m[:self.count].astype(np.int64)
        lab_c = trellis.lab_c[:self.count].astype(np.int64)
        self.labels = (lab_m, (lab_c >> 1) & 1, lab_c & 1)
        self.g = branch_costs(trellis, mode, self.a, self.b)
        self.metric_max = 0
        self.settled = max(self.nu, 2)
        self.forward()
        self.backward()

    # Start and end rules
    def known_metrics(self):
        metrics = np.full(self.count, PM_MAX, dtype=np.int64)
        metrics[0] = 0
        return metrics

    def end_metrics(self):
        return self.known_metrics() if self.terminated else np.zeros(self.count, dtype=np.int64)

    # Run the forward recursion over the whole stream
    def forward(self):
        alpha = np.zeros((self.n + 1, self.count), dtype=np.int64)
        alpha[0] = self.known_metrics() if self.known else 0
        for s in range(self.n):
            cand = np.minimum(alpha[s][self.pred] + self.g[s], PM_MAX)
            alpha[s + 1] = cand.min(axis=1) - alpha[s].min()
        self.alpha = alpha
        self.metric_max = max(self.metric_max, int(alpha[self.settled:].max(initial=0)))

    def backward_step(self, beta_next, s):
        cand = np.minimum(beta_next[self.succ] + self.g[s][self.succ, self.succ_j[:, None]], PM_MAX)
        return cand.min(axis=1) - beta_next.min()

    # Run the acquisitions and the backward recursion of every window
    def backward(self):
        windows = -(-self.n // WINDOW)
        beta_after = np.zeros((self.n, self.count), dtype=np.int64)
        for w in range(windows):
            start = w * WINDOW
            end = min(start + WINDOW, self.n)
            if w == windows - 1:
                beta = self.end_metrics()
            else:
                acquire_end = min(end + WINDOW, self.n)
                end_rule = w + 1 == windows - 1 and (self.full_acquisition_end or acquire_end - end < WINDOW)
                beta = self.end_metrics() if end_rule else np.zeros(self.count, dtype=np.int64)
                for s in range(acquire_end - 1, end - 1, -1):
                    beta = self.backward_step(beta, s)
            for s in range(end - 1, start - 1, -1):
                beta_after[s] = beta
                if self.n - (s + 1) >= self.settled:
                    self.metric_max = max(self.metric_max, int(beta.max()))
                beta = self.backward_step(beta, s)
        self.beta_after = beta_after

    # Flags of unreachable states
    def alpha_flags(self, s):
        states = np.arange(self.count)
        if not self.known or s >= self.nu:
            return np.zeros(self.count, dtype=bool)
        return states >= (1 << s)

    def beta_flags(self, position):
        states = np.arange(self.count)
        remaining = self.n - position
        if not self.terminated or remaining >= self.nu:
            return np.zeros(self.count, dtype=bool)
        return states % (1 << (self.nu - remaining)) != 0

    # A-posteriori LLRs of the three label bits, with or without the flags
    def llrs(self, flags=True):
        llr = np.zeros((self.n, 3), dtype=np.int64)
        for s in range(self.n):
            sums = self.alpha[s][self.pred] + self.g[s] + self.beta_after[s][:, None]
            counted = np.ones_like(sums, dtype=bool)
            if flags:
                counted = ~self.alpha_flags(s)[self.pred] & ~self.beta_flags(s + 1)[:, None]
            for bit, labels in enumerate(self.labels):
                zero = sums[counted & (labels == 0)]
                one = sums[counted & (labels == 1)]
                min0 = int(zero.min()) if zero.size else EMPTY_MIN
                min1 = int(one.min()) if one.size else EMPTY_MIN
                llr[s, bit] = min1 - min0
        return llr

    def extrinsic(self, llr, prior):
        return np.clip(((llr - prior) * self.scale + 8) >> 4, -LLR_MAX, LLR_MAX)

    def outputs(self, flags=True):
        llr = self.llrs(flags)
        result = {"llr": llr, "hm": (llr[:, 0] < 0).astype(np.int64), "hc1": (llr[:, 1] < 0).astype(np.int64),
                  "hc0": (llr[:, 2] < 0).astype(np.int64)}
        if self.mode == "inner":
            result["ext_a"] = self.extrinsic(llr[:, 0], self.a)
            result["ext_b"] = np.zeros(self.n, dtype=np.int64)
        else:
            result["ext_a"] = self.extrinsic(llr[:, 1], self.a)
            result["ext_b"] = self.extrinsic(llr[:, 2], self.b)
        return result
