# Modulation, noise, quantiser and receive path combining

import numpy as np

LLR_MAX = 31
SYM_MIN = -32
SYM_MAX = 31


def modulate(bits):
    return 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)


def awgn(x, ebn0_db, rate, rng):
    esn0 = 10.0 ** (ebn0_db / 10.0) * rate
    sigma = np.sqrt(1.0 / (2.0 * esn0))
    return x + sigma * rng.standard_normal(np.shape(x))


def round_half_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def quantise(r, q_scale=8.0):
    return np.clip(round_half_away(np.asarray(r) * q_scale), SYM_MIN, SYM_MAX).astype(np.int64)


def invert(symbols):
    """Polarity correction of a channel, taken at full width so that -32 becomes +32 before combining."""
    return -np.asarray(symbols, dtype=np.int64)


def combine(a, b, weight_a=8, weight_b=8, erased_a=None, erased_b=None, enable_a=True, enable_b=True):
    """Receive path combining: clip((wA a + wB b + 4) >>> 3, -31, 31), erased or disabled inputs give 0."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64) if b is not None else np.zeros_like(a)
    term_a = weight_a * a if enable_a else np.zeros_like(a)
    term_b = weight_b * b if enable_b else np.zeros_like(a)
    if erased_a is not None:
        term_a = np.where(erased_a, 0, term_a)
    if erased_b is not None:
        term_b = np.where(erased_b, 0, term_b)
    return np.clip((term_a + term_b + 4) >> 3, -LLR_MAX, LLR_MAX)


def hard(llr):
    return (np.asarray(llr) < 0).astype(np.uint8)
