# Vector writer round trips

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from rsc_model import codes, decoder, encoder, map_siso, qpp, siso, vectors  # noqa: E402

REPO = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
BUILD = os.environ.get("RSC_MODEL_BUILD", os.path.join(REPO, "build", "model"))


def read_cfg(path):
    with open(path) as handle:
        return dict(line.rstrip("\n").split("=", 1) for line in handle if "=" in line)


def read_rows(path):
    with open(path) as handle:
        return [[int(x) for x in line.split()] for line in handle]


def read_hex(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle]


def replay(algorithm, trellis, mode, a, b):
    """Outputs of one 90-step window of the siso vectors (unknown start, last step at the trellis end)."""
    if algorithm == "map":
        return map_siso.run_stream(trellis, mode, 11, a, b, 90, False, mode == "outer")
    return siso.run_windows(trellis, mode, 1, 11, a, b, 90, 0, 1)


def check_siso(folder, algorithm):
    failures = 0
    for mode, code, profile in (("inner", "acc", "random"), ("outer", "ff_16", "ties"),
                                ("outer", "rsc_1_5_7", "maxmag"), ("outer", "ff_7_6", "codeword")):
        out = os.path.join(folder, "siso_%s_%s_%s" % (mode, code, algorithm))
        vectors.main(["siso", "--mode", mode, "--code", code, "--rule", algorithm, "--scale", "11", "--steps", "90",
                      "--windows", "2", "--known", "0", "--last", "1", "--seed", "4", "--profile", profile,
                      "--out", out])
        steps = np.array(read_rows(os.path.join(out, "steps.txt")))
        expected = read_rows(os.path.join(out, "expected.txt"))
        if len(expected) != 180 or [row[0] for row in expected] != list(range(180)):
            failures += 1
            print("FAIL siso vectors %s deliver %d steps" % (code, len(expected)))
            continue
        valid = steps[steps[:, 0] == 1]
        trellis = codes.trellis(code)
        for window in range(2):
            part = valid[90 * window:90 * (window + 1)]
            result = replay(algorithm, trellis, mode, part[None, :, 5], part[None, :, 6])
            for step in range(90):
                row = expected[90 * window + step][1:]
                got = [int(result[key][0, step]) for key in ("hm", "hc1", "hc0", "ext_a", "ext_b")]
                if row != got:
                    failures += 1
                    print("FAIL siso vectors %s step %d" % (code, step))
                    break
    print("  %s siso vectors replay on the window model" % algorithm, flush=True)
    return failures


def check_decode(folder, algorithm):
    failures = 0
    out = os.path.join(folder, "decode_" + algorithm)
    vectors.main(["decode", "--k", "199", "--rate", "4/5", "--build", "small", "--outer", "rsc_1_5_7", "--inner",
                  "rec_7_t", "--ebn0", "2.5", "--seed", "9", "--max-iter", "6", "--stop", "crc,stable", "--crc", "24",
                  "--scale", "12", "--algorithm", algorithm, "--out", out])
    cfg = read_cfg(os.path.join(out, "cfg.txt"))
    result = read_cfg(os.path.join(out, "result.txt"))
    n = int(cfg["n"])
    iterations = int(result["iters_used"])
    for it in range(1, iterations + 1):
        for name, count in (("e_i2o_%d.txt", n), ("e_o2i_%d.txt", n), ("dec_%d.txt", int(cfg["k"]))):
            rows = read_rows(os.path.join(out, name % it))
            if len(rows) != count:
                failures += 1
                print("FAIL %s has %d lines" % (name % it, len(rows)))
    if os.path.exists(os.path.join(out, "dec_%d.txt" % (iterations + 1))):
        failures += 1
        print("FAIL decisions written past iters_used")
    slot = qpp.Slot(k=int(cfg["k"]), period=int(cfg["punct_period"]), mask=int(cfg["punct_mask"], 16),
                    f1=int(cfg["qpp_f1"]), f2=int(cfg["qpp_f2"]), crc_len=int(cfg["crc_len"]),
                    crc_poly=int(cfg["crc_poly"], 16), scale=int(cfg["scale"]), algorithm=int(cfg["rule"]))
    chan = np.array([row[0] for row in read_rows(os.path.join(out, "chan.txt"))])
    again = decoder.decode(slot, codes.trellis("rsc_1_5_7"), codes.trellis("rec_7_t"), chan[None], 2, 6, True, True)
    final = np.array([row[0] for row in read_rows(os.path.join(out, "dec_%d.txt" % iterations))])
    if int(again.iters_used[0]) != iterations or not np.array_equal(again.decisions[0], final):
        failures += 1
        print("FAIL decode vectors do not replay")
    if slot.algorithm != qpp.ALGORITHMS[algorithm]:
        failures += 1
        print("FAIL decode vectors carry algorithm %d" % slot.algorithm)
    print("  %s decode vectors: %d iterations, status %s" % (algorithm, iterations, result["status_name"]), flush=True)
    return failures


def check_tables(folder):
    failures = 0
    packed = {}
    for code in ("ff75_lsb", "ff75_msb", "bad_shape"):
        out = os.path.join(folder, "trellis_" + code)
        vectors.main(["trellis", "--code", code, "--out", out])
        packed[code] = read_cfg(os.path.join(out, "cfg.txt"))
    if packed["ff75_lsb"]["trellis"] != packed["ff75_msb"]["trellis"] or packed["bad_shape"]["valid"] != "0":
        failures += 1
        print("FAIL trellis vectors")
    out = os.path.join(folder, "slot")
    vectors.main(["slot", "--k", "8188", "--rate", "4/5", "--build", "large", "--crc", "32", "--out", out])
    cfg = read_cfg(os.path.join(out, "cfg.txt"))
    if cfg["n"] != "10240" or cfg["s_divides_n"] != "1" or cfg["valid"] != "1" or len(cfg["crc_cols"].split(",")) != 64:
        failures += 1
        print("FAIL slot vectors")
    print("  trellis and slot vectors", flush=True)
    return failures


def check_frames(folder):
    failures = 0
    out = os.path.join(folder, "frame")
    vectors.main(["frame", "--k", "256", "--rate", "1/2", "--build", "large", "--frames", "5", "--invert-a", "1",
                  "--invert-b", "3", "--slip-b", "3:-2", "--erase-a", "burst:900:40", "--seed", "12", "--out", out])
    cfg = read_cfg(os.path.join(out, "cfg.txt"))
    marker = encoder.marker_bits(int(cfg["marker"], 16)).astype(np.int64)
    records = read_rows(os.path.join(out, "frames.txt"))
    for name, column, invert_column in (("a", 1, 4), ("b", 2, 5)):
        rows = read_rows(os.path.join(out, "chan_%s.txt" % name))
        symbols = np.array([row[0] for row in rows])
        for record in records:
            window = symbols[record[column]:record[column] + 64]
            score = int(np.sum(np.where(marker == 1, -window, window)))
            if record[invert_column]:
                score = -score
            if score < 320:
                failures += 1
                print("FAIL marker of frame %d on channel %s correlates %d" % (record[0], name, score))
    data_bits = int(cfg["k"]) - int(cfg["crc_len"])
    for record in records:
        if record[3]:
            continue
        expected = read_hex(os.path.join(out, "data_words_%d.txt" % record[0]))
        decoded = read_hex(os.path.join(out, "out_words_%d.txt" % record[0]))
        if record[9] != decoder.OK or expected != decoded:
            failures += 1
            print("FAIL frame %d does not decode" % record[0])
    if [record[3] for record in records] != [0, 0, 1, 0, 0] or data_bits != 240:
        failures += 1
        print("FAIL damaged frame flags")
    print("  frame streams carry the markers and decode", flush=True)
    return failures


def main():
    folder = os.path.join(BUILD, "selftest")
    os.makedirs(folder, exist_ok=True)
    failures = check_siso(folder, "battail") + check_siso(folder, "map") + check_decode(folder, "hagenauer")
    failures += check_decode(folder, "map") + check_tables(folder) + check_frames(folder)
    print("%s test_vectors" % ("PASS" if failures == 0 else "FAIL"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
