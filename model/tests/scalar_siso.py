# Scalar SOVA engine for cross-checks

T = 32


def clip(x, low, high):
    return max(low, min(high, x))


def cost(bit, llr):
    return max(-llr, 0) if bit == 0 else max(llr, 0)


def run_window(trellis, mode, rule, scale, a, b, known, last):
    """Return [(step, hm, hc1, hc0, ext_a, ext_b)] for one window, written state by state."""
    nu = trellis.nu
    count = 1 << nu
    pred = [[(q >> 1) | (j << (nu - 1)) for j in (0, 1)] for q in range(count)]
    lab_m = [[int(trellis.lab_m[q][j]) for j in (0, 1)] for q in range(count)]
    lab_c1 = [[int(trellis.lab_c[q][j]) >> 1 for j in (0, 1)] for q in range(count)]
    lab_c0 = [[int(trellis.lab_c[q][j]) & 1 for j in (0, 1)] for q in range(count)]
    labels = {"hm": lab_m, "hc1": lab_c1, "hc0": lab_c0}
    rel_of = {"r0": "hm"} if mode == "inner" else {"r1": "hc1", "r0": "hc0"}
    pm = [0 if (q == 0 or not known) else 255 for q in range(count)]
    hard = {name: [[0] * T for _ in range(count)] for name in labels}
    rel = {name: [[63] * T for _ in range(count)] for name in rel_of}
    outputs = []
    length = len(a)

    def emit(step, state, stage):
        item = {name: hard[name][state][stage] for name in labels}
        exts = []
        for rel_name, prior in (("r1", a[step]), ("r0", b[step])) if mode == "outer" else (("r0", a[step]),):
            bit = item[rel_of[rel_name]]
            value = rel[rel_name][state][stage]
            soft = value if bit == 0 else -value
            exts.append(clip(((soft - prior) * scale + 8) >> 4, -31, 31))
        if mode == "inner":
            exts.append(0)
        outputs.append((step, item["hm"], item["hc1"], item["hc0"], exts[0], exts[1]))

    for i in range(length):
        la = lab_m if mode == "inner" else lab_c1
        mu = min(pm)
        new_pm = [0] * count
        new_hard = {name: [None] * count for name in labels}
        new_rel = {name: [None] * count for name in rel_of}
        for q in range(count):
            cand = [min(pm[pred[q][j]] + cost(la[q][j], a[i]) + cost(lab_c0[q][j], b[i]), 255) for j in (0, 1)]
            if cand[1] < cand[0]:
                win = 1
            elif cand[0] < cand[1]:
                win = 0
            else:
                win = int(trellis.tie_pred1[q])
            delta = abs(cand[0] - cand[1])
            new_pm[q] = cand[win] - mu
            sp = pred[q][win]
            cp = pred[q][1 - win]
            for name, lab in labels.items():
                new_hard[name][q] = [lab[q][win]] + hard[name][sp][:T - 1]
            d = min(delta, 63)
            for rel_name, hard_name in rel_of.items():
                lab = labels[hard_name]
                row = []
                for k in range(T):
                    if k == 0:
                        us, uc, rs, rc = lab[q][win], lab[q][1 - win], 63, 63
                    else:
                        us, uc = hard[hard_name][sp][k - 1], hard[hard_name][cp][k - 1]
                        rs, rc = rel[rel_name][sp][k - 1], rel[rel_name][cp][k - 1]
                    if us != uc:
                        row.append(min(rs, d))
                    elif rule == 0:
                        row.append(rs)
                    else:
                        row.append(min(rs, min(d + rc, 63)))
                new_rel[rel_name][q] = row
        pm = new_pm
        hard = new_hard
        rel = new_rel
        best = min(range(count), key=lambda q: (pm[q], q))
        if i == length - 1 and last and mode == "outer":
            best = 0
        if i - (T - 1) >= 0:
            emit(i - (T - 1), best, T - 1)
        if i == length - 1 and last:
            for stage in range(T - 2, -1, -1):
                if i - stage >= 0:
                    emit(i - stage, best, stage)
    return outputs
