#!/usr/bin/env python3
"""Vectors for a table commit during a decode: frames of two codes and the reference model's results with each."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import channel, codes, crc, encoder, qpp  # noqa: E402
from rsc_model.trellis import edge_value  # noqa: E402
from rsc_tb_common import BUILDS, MARKER, write, wire  # noqa: E402
from rsc_tb_trace import write_trace  # noqa: E402

# Code A is active when the test starts, code B is committed while the first job decodes. B has other memories,
# other code bits and another inner class, so no renumbering of A gives it.
CODES = [(codes.DEFAULT_OUTER, codes.DEFAULT_INNER), ("ff_8", "rec_7")]
K = 512
RATE = "1/2"
CRC_LEN = 16
EBN0 = 3.0
PREAMBLE = 2

# Job frames: code of the frame, max_iter, stop mask and the codes the model decodes the frame with. Frame 1 is
# queued behind a job during which B is committed, and frame 3 is fetched while A is committed again, so the model
# decodes both with either code.
JOB_FRAMES = [(0, 6, 0, (0,)), (0, 6, 0, (0, 1)), (1, 8, 1, (1,)), (1, 6, 0, (0, 1)), (0, 8, 1, (0,))]


def say(text):
    print("table vectors: " + text, flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("seed", type=int)
    parser.add_argument("out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    engines = BUILDS[args.build]
    rng = np.random.default_rng([args.seed, engines, 22])
    noise = np.random.default_rng([args.seed, engines, 23])

    slot = qpp.slot_for(K, RATE, CRC_LEN, seed=args.seed)
    if not slot.legal() or slot.n % engines:
        sys.exit("K %d at rate %s is not legal for S = %d (N = %d)" % (K, RATE, engines, slot.n))
    trellises = [(codes.trellis(outer), codes.trellis(inner)) for outer, inner in CODES]
    for number, (outer, inner) in enumerate(CODES):
        say("code %s: outer %s, inner %s" % ("AB"[number], outer, inner))
    say("K %d, N %d, f1 %d, f2 %d, S %d, Eb/N0 %.1f dB" % (slot.k, slot.n, slot.f1, slot.f2, engines, EBN0))

    # Stream: preamble frames of code A, the job frames, then a closing frame
    frame_codes = [0] * PREAMBLE + [frame[0] for frame in JOB_FRAMES] + [0]
    rate = (slot.k - slot.crc_len) / slot.n
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (EBN0 / 10.0) * rate))
    symbols = []
    frame_data = []
    for code in frame_codes:
        outer, inner = trellises[code]
        data = rng.integers(0, 2, (1, slot.k - slot.crc_len)).astype(np.uint8)
        sent = channel.modulate(encoder.frame_bits(encoder.encode(slot, outer, inner, data)["z"], MARKER))
        symbols.append(channel.quantise(sent + sigma * noise.standard_normal(sent.shape))[0])
        frame_data.append(data[0])

    # Model results of every job frame with each code it may be decoded with
    lines = []
    for job, (code, max_iter, stop, decoded_with) in enumerate(JOB_FRAMES):
        frame = PREAMBLE + job
        chan = channel.combine(symbols[frame][64:], np.zeros(slot.n, dtype=np.int64), enable_b=False)
        words = {}
        for table in (0, 1):
            outer, inner = trellises[table]
            folder = os.path.join(args.out, "trace%d_%s" % (job, "ab"[table]))
            result = write_trace(folder, slot, outer, inner, chan, engines, max_iter, stop)
            words[table] = crc.pack_words(result.decisions[:, :slot.k - slot.crc_len])[0]
            status = int(result.status[0])
            iters = int(result.iters_used[0])
            corrected = int(result.corrected_bits[0])
            errors = int(np.sum(result.decisions[0, :slot.k - slot.crc_len] != frame_data[frame]))
            say("job %d: frame of code %s decoded with code %s: status %d, %d iterations, %d corrected, "
                "%d bit errors%s" % (job, "AB"[code], "AB"[table], status, iters, corrected, errors,
                                     "" if table in decoded_with else ", for comparison only"))
            if table in decoded_with:
                write(os.path.join(args.out, "job%d_%s.hex" % (job, "ab"[table])),
                      ["%016x" % int(w) for w in words[table]])
                lines.append("%d %d %d %d %d %d %d" % (job, table, max_iter, stop, status, iters, corrected))

        # The test tells the tables apart only when they decode the frame differently
        differ = int(sum(bin(int(a) ^ int(b)).count("1") for a, b in zip(words[0], words[1])))
        say("job %d: the two codes give decisions that differ in %d bits" % (job, differ))
        if differ == 0:
            sys.exit("job %d: both codes decode the frame alike, so the table in use cannot be checked" % job)

    # Settings for the testbench, in hex
    peak = 64 * 8
    items = [("k", slot.k), ("period", slot.period), ("mask", slot.mask), ("f1", slot.f1), ("f2", slot.f2),
             ("crc_len", qpp.CRC_CODES[slot.crc_len]), ("crc_poly", slot.crc_poly), ("scale", slot.scale),
             ("rule", slot.algorithm), ("n", slot.n), ("enable_a", 1), ("enable_b", 0), ("marker_hi", MARKER >> 32),
             ("marker_lo", MARKER & 0xffffffff), ("acquire", int(0.6 * peak)), ("track", int(0.5 * peak)),
             ("misses", 3), ("preamble", PREAMBLE), ("frames", len(frame_codes)), ("frame_len", 64 + slot.n),
             ("lines", len(lines))]
    for number, (outer_name, inner_name) in enumerate(CODES):
        outer_rows, outer_nu, _ = codes.table(outer_name)
        inner_rows, inner_nu, _ = codes.table(inner_name)
        items += [("nu_outer_%s" % "ab"[number], outer_nu), ("nu_inner_%s" % "ab"[number], inner_nu)]
        write(os.path.join(args.out, "outer_%s.hex" % "ab"[number]), ["%03x" % edge_value(*row) for row in outer_rows])
        write(os.path.join(args.out, "inner_%s.hex" % "ab"[number]), ["%03x" % edge_value(*row) for row in inner_rows])
    write(os.path.join(args.out, "case.txt"), ["%s %x" % item for item in items])
    write(os.path.join(args.out, "chan_a.hex"), wire(np.concatenate(symbols)))
    write(os.path.join(args.out, "jobs.txt"), lines)
    say("%d result lines and %d frames of %d symbols written to %s" % (len(lines), len(frame_codes), 64 + slot.n,
                                                                        args.out))


if __name__ == "__main__":
    main()
