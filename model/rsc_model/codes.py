# Named test codes as edge tables

from .trellis import renumber


def _bit_reverse(value, width):
    result = 0
    for i in range(width):
        result |= ((value >> i) & 1) << (width - 1 - i)
    return result


def _taps(value, coefficients):
    """Exclusive or of the register bits selected by coefficients[1:] (bit k - 1 of value is delay k)."""
    result = 0
    for k, coefficient in enumerate(coefficients[1:], start=1):
        if coefficient:
            result ^= (value >> (k - 1)) & 1
    return result


def feedforward(g0, g1, nu):
    """Rate-1/2 feedforward code, coefficient lists in powers of D, state bit k - 1 holds u delayed by k."""
    rows = []
    for q in range(1 << nu):
        for u in (0, 1):
            y0 = (u & g0[0]) ^ _taps(q, g0)
            y1 = (u & g1[0]) ^ _taps(q, g1)
            rows.append((q, ((q << 1) | u) & ((1 << nu) - 1), u, (y0 << 1) | y1))
    return rows


def recursive_systematic(feedback, forward, nu):
    """Rate-1/2 recursive systematic code (1, forward/feedback)."""
    rows = []
    for q in range(1 << nu):
        for u in (0, 1):
            w = u ^ _taps(q, feedback)
            y1 = (w & forward[0]) ^ _taps(q, forward)
            rows.append((q, ((q << 1) | w) & ((1 << nu) - 1), u, (u << 1) | y1))
    return rows


def recursive_rate1(feedback, forward, nu):
    """Rate-1 recursive code forward/feedback, output in c[0]."""
    rows = []
    for q in range(1 << nu):
        for u in (0, 1):
            w = u ^ _taps(q, feedback)
            z = (w & forward[0]) ^ _taps(q, forward)
            rows.append((q, ((q << 1) | w) & ((1 << nu) - 1), u, z))
    return rows


def msb_numbering(rows, nu):
    """Same edges in the same row order, with the newest bit at the state MSB."""
    return [(_bit_reverse(qs, nu), _bit_reverse(qe, nu), m, c) for qs, qe, m, c in rows]


def transposed_inner_7():
    """1/(1 + D + D^2) in transposed form: y = u + s1, s1' = s2 + y, s2' = y, state index (s1 << 1) | s2."""
    rows = []
    for s1 in (0, 1):
        for s2 in (0, 1):
            for u in (0, 1):
                y = u ^ s1
                rows.append(((s1 << 1) | s2, ((s2 ^ y) << 1) | y, u, y))
    rows.sort(key=lambda row: (row[0], row[2]))
    return rows


def transposed_inner_5_7():
    """(1 + D^2)/(1 + D + D^2) in transposed form: y = u + s1, s1' = s2 + y, s2' = u + y, state (s1 << 1) | s2."""
    rows = []
    for s1 in (0, 1):
        for s2 in (0, 1):
            for u in (0, 1):
                y = u ^ s1
                rows.append(((s1 << 1) | s2, ((s2 ^ y) << 1) | (u ^ y), u, y))
    rows.sort(key=lambda row: (row[0], row[2]))
    return rows


def feedforward_rate1(forward, nu):
    """Rate-1 feedforward code, output in c[0]."""
    rows = []
    for q in range(1 << nu):
        for u in (0, 1):
            rows.append((q, ((q << 1) | u) & ((1 << nu) - 1), u, (u & forward[0]) ^ _taps(q, forward)))
    return rows


def _relabel(rows, mapping):
    return [(mapping[qs], mapping[qe], m, c) for qs, qe, m, c in rows]


FF75 = feedforward([1, 1, 1], [1, 0, 1], 2)

OUTER = {
    "ff75_lsb": (FF75, 2),
    "ff75_msb": (msb_numbering(FF75, 2), 2),
    "rsc_1_5_7": (recursive_systematic([1, 1, 1], [1, 0, 1], 2), 2),
    "ff_2": (feedforward([1, 1], [1, 0], 1), 1),
    "ff_8": (feedforward([1, 1, 0, 1], [1, 1, 1, 1], 3), 3),
    "ff_16": (feedforward([1, 0, 0, 1, 1], [1, 1, 1, 0, 1], 4), 4),
    "rsc_16": (recursive_systematic([1, 0, 0, 1, 1], [1, 1, 1, 0, 1], 4), 4),
    "rsc_16_msb": (msb_numbering(recursive_systematic([1, 0, 0, 1, 1], [1, 1, 1, 0, 1], 4), 4), 4),
}

# Keep later outer codes out of OUTER, because the random tests draw from OUTER and their seeds must keep their draws
OUTER_LATER = {
    "ff_7_6": (feedforward([1, 1, 1], [0, 1, 1], 2), 2),
}

INNER = {
    "acc": (recursive_rate1([1, 1], [1, 0], 1), 1),
    "rec_7": (recursive_rate1([1, 1, 1], [1, 0, 0], 2), 2),
    "rec_7_t": (transposed_inner_7(), 2),
    "rec_8": (recursive_rate1([1, 0, 1, 1], [1, 0, 0, 0], 3), 3),
    "rec_16": (recursive_rate1([1, 0, 0, 1, 1], [1, 0, 0, 0, 0], 4), 4),
    # general codes: (1 + D^2)/(1 + D + D^2), (1 + D + D^3)/(1 + D^2 + D^3), (1 + D + D^2 + D^4)/(1 + D^3 + D^4)
    "rec_4_n": (recursive_rate1([1, 1, 1], [1, 0, 1], 2), 2),
    "rec_4_n_t": (transposed_inner_5_7(), 2),
    "rec_8_n": (recursive_rate1([1, 0, 1, 1], [1, 1, 0, 1], 3), 3),
    "rec_16_n": (recursive_rate1([1, 0, 0, 1, 1], [1, 1, 1, 0, 1], 4), 4),
}

_rec_4_n = INNER["rec_4_n"][0]

_bad_degree = list(FF75)
_bad_degree[1] = (0, 2, 1, _bad_degree[1][3])
_bad_labels = list(FF75)
_bad_labels[3] = (1, 3, 0, _bad_labels[3][3])
_bad_range = list(FF75)
_bad_range[5] = (2, 5, 1, _bad_range[5][3])

MALFORMED = {
    "bad_degree": (_bad_degree, 2),
    "bad_labels": (_bad_labels, 2),
    "bad_no_loop": (_relabel(FF75, {0: 1, 1: 0, 2: 2, 3: 3}), 2),
    "bad_far": ([(0, 0, 0, 0), (0, 1, 1, 3), (1, 0, 0, 1), (1, 2, 1, 2),
                 (2, 1, 0, 2), (2, 3, 1, 1), (3, 2, 0, 3), (3, 3, 1, 0)], 2),
    "bad_shape": ([(0, 0, 0, 0), (0, 1, 1, 3), (1, 2, 0, 1), (1, 3, 1, 2),
                   (2, 0, 0, 2), (2, 3, 1, 1), (3, 1, 0, 3), (3, 2, 1, 0)], 2),
    "bad_range": (_bad_range, 2),
    "bad_inner_c1": ([(qs, qe, m, c | 2) for qs, qe, m, c in INNER["acc"][0]], 1),
    "bad_inner_ff": (feedforward_rate1([1, 0, 1], 2), 2),
    "bad_inner_nonlinear": ([(qs, qe, m, c ^ (qs == 3)) for qs, qe, m, c in _rec_4_n], 2),
    "bad_inner_same": ([(qs, qe, m, 0 if qs == 2 else c) for qs, qe, m, c in _rec_4_n], 2),
}

DEFAULT_OUTER = "ff75_lsb"
DEFAULT_INNER = "acc"


def table(name):
    """Return (rows, nu, is_inner) of a named code."""
    if name in OUTER or name in OUTER_LATER:
        rows, nu = OUTER.get(name) or OUTER_LATER[name]
        return rows, nu, False
    if name in INNER:
        return INNER[name][0], INNER[name][1], True
    if name in MALFORMED:
        return MALFORMED[name][0], MALFORMED[name][1], name.startswith("bad_inner")
    raise KeyError("unknown code %s" % name)


def trellis(name):
    rows, nu, inner = table(name)
    return renumber(rows, nu, inner)


def default_code(mode, nu):
    """First named code of a mode with the given memory."""
    codes = INNER if mode == "inner" else OUTER
    for name, (_, code_nu) in codes.items():
        if code_nu == nu:
            return name
    raise KeyError("no %s code with nu %d" % (mode, nu))
