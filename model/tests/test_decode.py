# Encode and decode on both schedules

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rsc_model import channel, codes, decoder, encoder, qpp  # noqa: E402
import scalar_decode  # noqa: E402

CASES = [
    # k, rate, outer, inner, crc
    (64, "1/2", "ff75_lsb", "acc", 16),
    (256, "1/2", "ff75_msb", "rec_7_t", 16),
    (260, "1/2", "ff_8", "rec_8", 24),
    (300, "1/2", "ff_2", "rec_16", 32),
    (400, "2/3", "rsc_1_5_7", "acc", 16),
    (364, "3/4", "rsc_1_5_7", "rec_7", 16),
    (520, "4/5", "rsc_16", "rec_16", 16),
    (200, "4/5", "rsc_1_5_7", "acc", 0),
]


def legal_near(k, rate, engines):
    period, mask = qpp.RATES[rate]
    return min(qpp.legal_k(period, mask, engines), key=lambda value: (abs(value - k), value))


def noiseless(rng, algorithm=0):
    failures = 0
    for k, rate, outer_name, inner_name, crc_len in CASES:
        for engines in (8, 2):
            size = legal_near(k, rate, engines)
            slot = qpp.slot_for(size, rate, crc_len, algorithm=algorithm, seed=3)
            outer = codes.trellis(outer_name)
            inner = codes.trellis(inner_name)
            data = rng.integers(0, 2, (4, size - crc_len)).astype(np.uint8)
            enc = encoder.encode(slot, outer, inner, data)
            samples = channel.modulate(enc["z"])
            chan = channel.combine(channel.quantise(samples), None, enable_b=False)
            fixed = decoder.decode(slot, outer, inner, chan, engines, 4, stop_crc=True, stop_stable=True)
            floating = decoder.decode(slot, outer, inner, samples * 8.0, engines, 4, stop_crc=True,
                                      stop_stable=True, fixed=False)
            ok = np.array_equal(fixed.decisions, enc["u"]) and np.all(fixed.status == decoder.OK)
            ok = ok and np.array_equal(floating.decisions, fixed.decisions) and np.all(fixed.corrected_bits == 0)
            expected_iters = 1 if crc_len else 2
            ok = ok and np.all(fixed.iters_used == expected_iters) and np.all(floating.iters_used == expected_iters)
            schedule = decoder.Schedule(slot, engines)
            print("  K %4d N %4d W %4d rate %s S %d %s + %s algorithm %d: %s" %
                  (size, slot.n, schedule.w, rate, engines, outer_name, inner_name, algorithm, "ok" if ok else "wrong"),
                  flush=True)
            if not ok:
                failures += 1
                print("FAIL noiseless decode K %d rate %s S %d algorithm %d" % (size, rate, engines, algorithm))
    return failures


def erasures():
    failures = 0
    for engines in (8, 2):
        for crc_len in (16, 24, 32):
            slot = qpp.slot_for(256, "1/2", crc_len)
            chan = np.zeros((1, slot.n), dtype=np.int64)
            result = decoder.decode(slot, codes.trellis("ff75_lsb"), codes.trellis("acc"), chan, engines, 3,
                                    stop_crc=True, stop_stable=True)
            if result.status[0] != decoder.CRC_FAIL:
                failures += 1
                print("FAIL all-erasure frame S %d CRC %d gives status %d" % (engines, crc_len, result.status[0]))
    print("  all-erasure frames complete CRC_FAIL", flush=True)
    return failures


def stopping(rng):
    failures = 0
    slot = qpp.slot_for(128, "1/2", 16)
    outer = codes.trellis("ff75_lsb")
    inner = codes.trellis("acc")
    data = rng.integers(0, 2, (2, 112)).astype(np.uint8)
    chan = channel.quantise(channel.modulate(encoder.encode(slot, outer, inner, data)["z"]))
    for stop_crc, stop_stable, expected in ((True, False, 1), (False, True, 2), (False, False, 5)):
        result = decoder.decode(slot, outer, inner, chan, 8, 5, stop_crc, stop_stable, keep_iterations=True)
        if not np.all(result.iters_used == expected) or len(result.per_iteration) != expected:
            failures += 1
            print("FAIL stop crc %d stable %d used %s" % (stop_crc, stop_stable, result.iters_used))
    print("  stop rules give the expected iteration counts", flush=True)
    return failures


def against_scalar(rng):
    """Compare every extrinsic and decision of noisy frames with the scalar schedule."""
    failures = 0
    for k, rate, outer_name, inner_name, engines, algorithm in ((64, "1/2", "ff75_lsb", "acc", 8, 0),
                                                                (150, "2/3", "rsc_1_5_7", "rec_7_t", 2, 1),
                                                                (124, "4/5", "rsc_16", "rec_8", 8, 0),
                                                                (64, "1/2", "ff75_lsb", "acc", 8, 2),
                                                                (150, "2/3", "ff_7_6", "rec_7_t", 2, 2),
                                                                (124, "4/5", "rsc_16", "rec_8", 8, 2),
                                                                (300, "3/4", "rsc_1_5_7", "rec_16", 2, 2)):
        size = legal_near(k, rate, engines)
        slot = qpp.slot_for(size, rate, 16, scale=11, algorithm=algorithm, seed=5)
        outer = codes.trellis(outer_name)
        inner = codes.trellis(inner_name)
        data = rng.integers(0, 2, (1, size - 16)).astype(np.uint8)
        z = encoder.encode(slot, outer, inner, data)["z"]
        chan = channel.quantise(channel.awgn(channel.modulate(z), 1.0, 0.5, rng))
        chan = channel.combine(chan, None, enable_b=False)
        result = decoder.decode(slot, outer, inner, chan, engines, 3, keep_iterations=True)
        reference = scalar_decode.decode(slot, outer, inner, chan[0], engines, 3)
        for iteration, (record, (e_i2o, e_o2i, decisions)) in enumerate(zip(result.per_iteration, reference)):
            same = (np.array_equal(record["e_i2o"][0], e_i2o) and np.array_equal(record["e_o2i"][0], e_o2i)
                    and np.array_equal(record["decisions"][0], decisions))
            if not same:
                failures += 1
                print("FAIL scalar schedule K %d rate %s S %d algorithm %d iteration %d" %
                      (size, rate, engines, algorithm, iteration + 1))
                break
        print("  K %d rate %s S %d algorithm %d: every extrinsic matches the scalar schedule" %
              (size, rate, engines, algorithm), flush=True)
    return failures


def main():
    rng = np.random.default_rng(31)
    failures = noiseless(rng) + erasures() + stopping(rng) + against_scalar(rng) + noiseless(rng, 2)
    print("%s test_decode" % ("PASS" if failures == 0 else "FAIL"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
