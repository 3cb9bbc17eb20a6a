# Scalar max-log-MAP engine for cross-checks

L = 32


def clip(x, low, high):
    return max(low, min(high, x))


def cost(bit, llr):
    return max(-llr, 0) if bit == 0 else max(llr, 0)


def run_stream(trellis, mode, scale, a, b, known, terminated, fixed=True):
    """Return [(step, hm, hc1, hc0, ext_a, ext_b, llr_m, llr_c1, llr_c0)] for one stream, step by step."""
    nu = trellis.nu
    count = 1 << nu
    n = len(a)
    top = 255 if fixed else 1.0e5
    empty = 1023 if fixed else 1.0e6
    inner = mode == "inner"

    # edges (p, q, m, c1, c0) with q the end state
    edge = {}
    for q in range(count):
        for j in (0, 1):
            p = (q >> 1) | (j << (nu - 1))
            c = int(trellis.lab_c[q][j])
            edge[q, j] = (p, q, int(trellis.lab_m[q][j]), c >> 1, c & 1)

    def gain(s, e):
        _, _, m, c1, c0 = e
        return cost(m if inner else c1, a[s]) + cost(c0, b[s])

    def saturate(x):
        return min(x, 255) if fixed else x

    # forward over the whole stream
    alpha = [[0 if q == 0 or not known else top for q in range(count)]]
    for s in range(n):
        mu = min(alpha[s])
        row = []
        for q in range(count):
            row.append(min(saturate(alpha[s][edge[q, j][0]] + gain(s, edge[q, j])) for j in (0, 1)) - mu)
        alpha.append(row)

    def backward(following, s):
        mu = min(following)
        row = []
        for p in range(count):
            cands = []
            for i in (0, 1):
                q = ((p << 1) | i) % count
                cands.append(saturate(following[q] + gain(s, edge[q, p >> (nu - 1)])))
            row.append(min(cands) - mu)
        return row

    # backward per window, each after its acquisition
    end_rule = [0 if q == 0 or not terminated else top for q in range(count)]
    windows = (n + L - 1) // L
    beta = []
    for w in range(windows):
        end = min(w * L + L, n)
        if w == windows - 1:
            metrics = list(end_rule)
        else:
            acquisition_end = min(w * L + 2 * L, n)
            metrics = list(end_rule) if w + 1 == windows - 1 else [0] * count
            for s in range(acquisition_end - 1, end - 1, -1):
                metrics = backward(metrics, s)
        window = {end: metrics}
        for s in range(end - 1, w * L - 1, -1):
            metrics = backward(metrics, s)
            window[s] = metrics
        beta.append(window)

    # a-posteriori LLRs of every step
    outputs = []
    for s in range(n):
        window = beta[s // L]
        m_left = n - s - 1
        minima = {}
        for (q, j), e in edge.items():
            p = e[0]
            if known and s < nu and p >= (1 << s):
                continue
            if terminated and m_left < nu and q % (1 << (nu - m_left)):
                continue
            total = alpha[s][p] + gain(s, e) + window[s + 1][q]
            for index, bit in enumerate(e[2:]):
                key = (index, bit)
                minima[key] = min(minima.get(key, total), total)
        llr = [minima.get((index, 1), empty) - minima.get((index, 0), empty) for index in range(3)]
        hard = [int(x < 0) for x in llr]

        def ext(value, prior):
            if fixed:
                return clip(((value - prior) * scale + 8) >> 4, -31, 31)
            return (value - prior) * scale / 16.0

        if inner:
            ext_a, ext_b = ext(llr[0], a[s]), 0
        else:
            ext_a, ext_b = ext(llr[1], a[s]), ext(llr[2], b[s])
        outputs.append((s, hard[0], hard[1], hard[2], ext_a, ext_b, llr[0], llr[1], llr[2]))
    return outputs
