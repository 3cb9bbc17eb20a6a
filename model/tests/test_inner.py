# General inner codes on the segment schedule

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rsc_model import channel, codes, decoder, encoder, map_siso, qpp  # noqa: E402
from rsc_model.siso import PM_MAX, FLOAT_BIG, Engine, run_windows  # noqa: E402
from rsc_model.trellis import FEEDBACK, GENERAL, renumber  # noqa: E402
import scalar_decode  # noqa: E402

GENERAL_CODES = ["rec_4_n", "rec_4_n_t", "rec_8_n", "rec_16_n"]
FEEDBACK_CODES = ["acc", "rec_7", "rec_7_t", "rec_8", "rec_16"]


def report(ok, message):
    print("  %s: %s" % (message, "ok" if ok else "wrong"), flush=True)
    if not ok:
        print("FAIL %s" % message)
    return 0 if ok else 1


def classification():
    failures = 0
    for name in FEEDBACK_CODES:
        trellis = codes.trellis(name)
        failures += report(trellis.valid and trellis.kind == FEEDBACK, "%s is a feedback code" % name)
    for name in GENERAL_CODES:
        trellis = codes.trellis(name)
        failures += report(trellis.valid and trellis.kind == GENERAL, "%s is a general code" % name)

    # check other realisations and numberings of the same codes
    rows, nu, _ = codes.table("rec_8_n")
    msb = renumber(codes.msb_numbering(rows, nu), nu, True)
    failures += report(msb.valid and msb.kind == GENERAL, "rec_8_n with the newest bit at the MSB is general")
    rng = np.random.default_rng(5)
    x = rng.integers(0, 2, (2, 300)).astype(np.uint8)
    same = np.array_equal(encoder.inner_encode(codes.trellis("rec_4_n"), x),
                          encoder.inner_encode(codes.trellis("rec_4_n_t"), x))
    failures += report(same, "transposed rec_4_n_t encodes as rec_4_n")

    # reject tables that are not recursive, not linear or not one to one
    for name, reason in (("bad_inner_ff", "not recursive"), ("bad_inner_nonlinear", "not linear"),
                         ("bad_inner_same", "not linear")):
        trellis = codes.trellis(name)
        failures += report(not trellis.valid and reason in trellis.reason, "%s invalid (%s)" % (name, reason))
    for nu, forward in ((1, [1, 1]), (3, [1, 1, 0, 1]), (4, [1, 0, 0, 1, 1])):
        trellis = renumber(codes.feedforward_rate1(forward, nu), nu, True)
        failures += report(not trellis.valid, "feedforward rate-1 table with nu %d invalid" % nu)
    identity = [(q, ((q << 1) | u) & 3, u, u) for q in range(4) for u in (0, 1)]
    failures += report(not renumber(identity, 2, True).valid, "table with c = s = m invalid")
    for name, feedback, forward, nu in (("(1 + D)/(1 + D)", [1, 1], [1, 1], 1),
                                        ("(1 + D^2)/(1 + D)", [1, 1, 0], [1, 0, 1], 2)):
        trellis = renumber(codes.recursive_rate1(feedback, forward, nu), nu, True)
        failures += report(not trellis.valid and "impulse" in trellis.reason, "%s invalid (feedforward)" % name)
    trellis = renumber(codes.recursive_rate1([1, 0, 1], [1, 1, 0], 2), 2, True)
    failures += report(trellis.valid and trellis.kind == GENERAL, "(1 + D)/(1 + D^2) is a general code")

    # leave outer tables alone
    for name in codes.OUTER:
        trellis = codes.trellis(name)
        failures += report(trellis.valid and trellis.kind == "", "outer %s not classified" % name)
    return failures


def direct_walk(trellis, state, steps):
    """Follow the edge with output 0 from the encoder tables; return the inputs and the end state."""
    next_state, out, _, _ = trellis.encoder_tables()
    inputs = []
    for _ in range(steps):
        u = 0 if out[state, 0] & 1 == 0 else 1
        assert out[state, u] & 1 == 0
        inputs.append(u)
        state = int(next_state[state, u])
    return inputs, state


def phi():
    failures = 0
    for name in GENERAL_CODES:
        trellis = codes.trellis(name)
        ok = True
        for w in (1, 2, 3, 17, 257, 513, 2049, 8196):
            images = trellis.phi(w)
            for x in range(trellis.states):
                inputs, end = direct_walk(trellis, x, w)
                ok = ok and int(trellis.apply_phi(images, x)) == end
                walked, state = trellis.zero_walk(np.array([x]), w)
                ok = ok and list(walked[0]) == inputs and int(state[0]) == end
            for x in range(trellis.states):
                for y in range(trellis.states):
                    ok = ok and trellis.apply_phi(images, x ^ y) == trellis.apply_phi(images, x) ^ \
                        trellis.apply_phi(images, y)
        failures += report(ok, "%s Phi_W equals the direct walk" % name)
    return failures


def has_tie(trellis, b, fixed, scale):
    """True when a window from state 0 with every prior 0 meets an ACS tie or an equal best metric."""
    engine = Engine(trellis, "inner", 0, scale, fixed, 1)
    engine.start(np.array([True]), True)
    top = PM_MAX if fixed else FLOAT_BIG
    for value in b:
        zero = np.zeros(1, dtype=engine.value_type)
        gain = engine._cost(engine.label_a, zero) + engine._cost(engine.label_b, np.array([value]))
        pm0, pm1 = engine._split(engine.pm)
        cand0 = pm0 + gain[..., 0]
        cand1 = pm1 + gain[..., 1]
        if np.any((cand0 == cand1) & (cand0 < top)):
            return True
        engine.step(zero, np.array([value]))
        if np.sum(engine.pm[0] == engine.pm[0].min()) > 1:
            return True
    return False


def correction(rng):
    """Decode from state 0 and correct by the zero-output walk; compare with a decode from the true state."""
    failures = 0
    for fixed, scale in ((True, 16), (False, 12)):
        for name in GENERAL_CODES:
            trellis = codes.trellis(name)
            next_state, out, _, _ = trellis.encoder_tables()
            compared = trials = 0
            ok = True
            while compared < 60 and trials < 4000:
                trials += 1
                length = int(rng.integers(6, 48))
                start = int(rng.integers(1, trellis.states))
                state = start
                z = np.zeros(length, dtype=np.uint8)
                for i in range(length):
                    u = int(rng.integers(0, 2))
                    z[i] = out[state, u] & 1
                    state = int(next_state[state, u])
                samples = channel.awgn(channel.modulate(z), 2.0, 0.5, rng)
                b = np.clip(channel.quantise(samples), -31, 31) if fixed else samples * 8.0
                if has_tie(trellis, b, fixed, scale):
                    continue
                compared += 1
                zero_prior = np.zeros((1, length), dtype=b.dtype)
                runs = [run_windows(trellis, "inner", 0, scale, zero_prior, b[None, :], length, True, True, fixed,
                                    origin) for origin in (start, 0)]
                flips = np.array(direct_walk(trellis, start, length)[0])
                true_run, zero_run = runs
                ok = ok and np.array_equal(true_run["hm"][0], zero_run["hm"][0] ^ flips)
                ok = ok and np.array_equal(true_run["hc0"][0], zero_run["hc0"][0])
                ok = ok and np.array_equal(true_run["ext_a"][0], np.where(flips == 1, -1, 1) * zero_run["ext_a"][0])
            ok = ok and compared >= 60
            failures += report(ok, "%s %s: %d windows without ties, correction equals the decode from the true state"
                               % (name, "fixed" if fixed else "float", compared))
    return failures


def map_correction(rng):
    """Max-log-MAP streams from state 0 equal those from the true state with the LLRs of flipped inputs negated."""
    failures = 0
    for fixed in (True, False):
        for name in GENERAL_CODES:
            trellis = codes.trellis(name)
            next_state, out, _, _ = trellis.encoder_tables()
            lanes, length = 48, 100
            starts = rng.integers(1, trellis.states, lanes)
            streams = rng.integers(1, length + 1, lanes)
            z = np.zeros((lanes, length), dtype=np.uint8)
            for lane in range(lanes):
                state = int(starts[lane])
                for i in range(length):
                    u = int(rng.integers(0, 2))
                    z[lane, i] = out[state, u] & 1
                    state = int(next_state[state, u])
            samples = channel.awgn(channel.modulate(z), 2.0, 0.5, rng)
            b = np.clip(channel.quantise(samples), -31, 31) if fixed else samples * 8.0
            zero_prior = np.zeros_like(b)
            true_run, zero_run = [map_siso.run_stream(trellis, "inner", 16, zero_prior, b, streams, True, False, fixed,
                                                      origin) for origin in (starts, 0)]
            flips, _ = trellis.zero_walk(starts, length)
            sign = np.where(flips == 1, -1, 1)
            decided = zero_run["llr_m"] != 0
            ok = np.array_equal(true_run["llr_m"], sign * zero_run["llr_m"])
            ok = ok and np.array_equal(true_run["llr_c0"], zero_run["llr_c0"])
            ok = ok and np.array_equal(true_run["ext_a"], sign * zero_run["ext_a"])
            ok = ok and np.array_equal(true_run["hm"][decided], (zero_run["hm"] ^ flips)[decided])
            failures += report(ok, "%s %s: max-log-MAP from state 0 with negated LLRs equals the decode from the true "
                               "state on %d streams" % (name, "fixed" if fixed else "float", lanes))
    return failures


def noiseless(rng):
    failures = 0
    for name in GENERAL_CODES:
        inner = codes.trellis(name)
        next_state, _, _, _ = inner.encoder_tables()
        outer = codes.trellis("ff75_lsb")
        for k in (64, 2048, 8192):
            for engines in (8, 2):
                slot = qpp.slot_for(k, "1/2", 16, seed=3)
                frames = 2 if k == 8192 else 3
                data = rng.integers(0, 2, (frames, k - 16)).astype(np.uint8)
                enc = encoder.encode(slot, outer, inner, data)
                samples = channel.modulate(enc["z"])
                chan = channel.combine(channel.quantise(samples), None, enable_b=False)
                fixed = decoder.decode(slot, outer, inner, chan, engines, 4, stop_crc=True, stop_stable=True,
                                       keep_iterations=True)
                floating = decoder.decode(slot, outer, inner, samples * 8.0, engines, 4, stop_crc=True,
                                          stop_stable=True, fixed=False)

                # true states at the segment starts
                w = slot.n // engines
                state = np.zeros(frames, dtype=np.int64)
                boundaries = np.zeros((frames, engines), dtype=np.int64)
                for i in range(slot.n):
                    if i % w == 0:
                        boundaries[:, i // w] = state
                    state = next_state[state, enc["x"][:, i]]

                ok = np.array_equal(fixed.decisions, enc["u"]) and np.all(fixed.status == decoder.OK)
                ok = ok and np.array_equal(floating.decisions, fixed.decisions) and np.all(fixed.corrected_bits == 0)
                ok = ok and np.all(fixed.iters_used == 1) and np.all(floating.iters_used == 1)
                ok = ok and np.array_equal(fixed.per_iteration[0]["starts"], boundaries)
                failures += report(ok, "K %d N %d W %d S %d %s: noise-free decode" % (k, slot.n, w, engines, name))
    return failures


def against_scalar(rng):
    """Compare every extrinsic and decision of noisy frames with the scalar schedule."""
    failures = 0
    for k, rate, outer_name, inner_name, engines, algorithm, scale in ((64, "1/2", "ff75_lsb", "rec_4_n", 8, 0, 12),
                                                                       (150, "2/3", "rsc_1_5_7", "rec_8_n", 2, 1, 11),
                                                                       (124, "4/5", "rsc_16", "rec_16_n", 8, 0, 16),
                                                                       (92, "4/5", "ff75_lsb", "rec_4_n_t", 8, 1, 13),
                                                                       (64, "1/2", "ff75_lsb", "rec_4_n", 8, 2, 12),
                                                                       (150, "2/3", "rsc_1_5_7", "rec_8_n", 2, 2, 11),
                                                                       (124, "4/5", "rsc_16", "rec_16_n", 8, 2, 16)):
        period, mask = qpp.RATES[rate]
        size = min(qpp.legal_k(period, mask, engines), key=lambda value: (abs(value - k), value))
        slot = qpp.slot_for(size, rate, 16, scale=scale, algorithm=algorithm, seed=5)
        outer = codes.trellis(outer_name)
        inner = codes.trellis(inner_name)
        data = rng.integers(0, 2, (1, size - 16)).astype(np.uint8)
        z = encoder.encode(slot, outer, inner, data)["z"]
        chan = channel.quantise(channel.awgn(channel.modulate(z), 6.0, 0.5, rng))
        chan = channel.combine(chan, None, enable_b=False)
        result = decoder.decode(slot, outer, inner, chan, engines, 3, keep_iterations=True)
        reference = scalar_decode.decode(slot, outer, inner, chan[0], engines, 3)
        same = True
        for record, (e_i2o, e_o2i, decisions) in zip(result.per_iteration, reference):
            same = same and (np.array_equal(record["e_i2o"][0], e_i2o) and np.array_equal(record["e_o2i"][0], e_o2i)
                             and np.array_equal(record["decisions"][0], decisions))
        failures += report(same and len(result.per_iteration) == 3,
                           "K %d rate %s S %d W %d %s algorithm %d: every extrinsic matches the scalar schedule" %
                           (size, rate, engines, slot.n // engines, inner_name, algorithm))
    return failures


def main():
    rng = np.random.default_rng(47)
    failures = classification() + phi() + correction(rng) + against_scalar(rng) + noiseless(rng) + map_correction(rng)
    print("%s test_inner" % ("PASS" if failures == 0 else "FAIL"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
