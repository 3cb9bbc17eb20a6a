#!/usr/bin/env python3
"""Encoder to decoder loopback vectors: the job's source words, then both channels from the modulator stream."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import channel, codes, crc, encoder, qpp  # noqa: E402
from rsc_model.trellis import edge_value  # noqa: E402
from rsc_tb_common import BUILDS, MARKER, write, wire  # noqa: E402
from rsc_tb_trace import write_trace  # noqa: E402

CRC_LEN = 16
PREAMBLE = 2
MAX_ITER = 8
STOP_CRC = 1

# Block size, outer code and Eb/N0 of each channel per rate (the rate 3/4 mask needs the systematic code)
RATES = {
    "1_2": dict(rate="1/2", k=1024, outer="ff75_lsb", ebn0=1.5),
    "2_3": dict(rate="2/3", k=1020, outer="ff75_lsb", ebn0=2.0),
    "3_4": dict(rate="3/4", k=1022, outer="rsc_1_5_7", ebn0=2.5),
    "4_5": dict(rate="4/5", k=1020, outer="ff75_lsb", ebn0=3.0),
}

# Channel B repeats this many symbols in the middle of the last preamble frame, after lock
SLIP_B = 3


def say(text):
    print(text, flush=True)


def read_pairs(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            key, value = line.split()
            values[key] = int(value)
    return values


def make_slot(spec, engines, seed, inner_name):
    slot = qpp.slot_for(spec["k"], spec["rate"], CRC_LEN, algorithm=spec["algorithm"], seed=seed)
    if slot.n % engines:
        sys.exit("S = %d does not divide N = %d" % (engines, slot.n))
    return slot, codes.trellis(spec["outer"]), codes.trellis(inner_name)


def case_items(slot, spec, inner_name, engines):
    _, outer_nu, _ = codes.table(spec["outer"])
    _, inner_nu, _ = codes.table(inner_name)
    peak = 64 * 16
    return [("k", slot.k), ("period", slot.period), ("mask", slot.mask), ("f1", slot.f1), ("f2", slot.f2),
            ("crc_len", qpp.CRC_CODES[CRC_LEN]), ("crc_poly", slot.crc_poly), ("scale", slot.scale),
            ("rule", slot.algorithm), ("nu_outer", outer_nu), ("nu_inner", inner_nu), ("marker_hi", MARKER >> 32),
            ("marker_lo", MARKER & 0xffffffff), ("acquire", int(0.6 * peak)), ("track", int(0.5 * peak)),
            ("misses", 3), ("jobs", 1), ("preamble", PREAMBLE), ("n", slot.n), ("weight_a", 8), ("weight_b", 8),
            ("enable_a", 1), ("enable_b", 1), ("same", 0), ("engines", engines)]


def setup(args, spec, engines):
    """Slot, tables and the ENCODE job's source words."""
    slot, _, _ = make_slot(spec, engines, args.seed, args.inner)
    rng = np.random.default_rng(args.seed)
    data = rng.integers(0, 2, (1, slot.k - CRC_LEN)).astype(np.uint8)
    outer_rows, _, _ = codes.table(spec["outer"])
    inner_rows, _, _ = codes.table(args.inner)
    write(os.path.join(args.out, "case.txt"), ["%s %d" % item for item in case_items(slot, spec, args.inner, engines)])
    write(os.path.join(args.out, "outer.hex"), ["%03x" % edge_value(*row) for row in outer_rows])
    write(os.path.join(args.out, "inner.hex"), ["%03x" % edge_value(*row) for row in inner_rows])
    write(os.path.join(args.out, "source.hex"), ["%016x" % int(w) for w in crc.pack_words(data)[0]])
    say("loopback: rate %s, K %d N %d S %d, outer %s inner %s, algorithm %d, source words written to %s" %
        (spec["rate"], slot.k, slot.n, engines, spec["outer"], args.inner, slot.algorithm, args.out))


def link(args, spec, engines):
    """Both channels from the modulator stream, and the model's decode of the job frame."""
    slot, outer, inner = make_slot(spec, engines, args.seed, args.inner)
    rng = np.random.default_rng(args.seed)
    data = rng.integers(0, 2, (1, slot.k - CRC_LEN)).astype(np.uint8)
    with open(os.path.join(args.out, "mod_frame.txt")) as handle:
        sent_bits = np.array([int(line) for line in handle if line.strip()], dtype=np.uint8)
    expected = encoder.frame_bits(encoder.encode(slot, outer, inner, data)["z"], MARKER)[0]
    if len(sent_bits) != len(expected):
        sys.exit("loopback: the modulator sent %d bits, the model encodes %d" % (len(sent_bits), len(expected)))
    differ = int(np.sum(sent_bits != expected))
    say("loopback: modulator frame of %d bits, %d differ from the model's encoder" % (len(sent_bits), differ))
    if differ:
        sys.exit("loopback: modulator frame differs from the model")

    # Independent noise on both channels for every copy of the frame
    frames = PREAMBLE + 2
    rate = (slot.k - CRC_LEN) / slot.n
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (spec["ebn0"] / 10.0) * rate))
    noise = np.random.default_rng(args.seed + 1000)
    sent = np.tile(channel.modulate(sent_bits), (frames, 1))
    sym_a = channel.quantise(sent + sigma * noise.standard_normal(sent.shape))
    sym_b = channel.quantise(sent + sigma * noise.standard_normal(sent.shape))

    # Channel B repeats symbols in the middle of the last preamble frame, and the block realigns it at the next marker
    cut = 64 + slot.n // 2
    last = sym_b[PREAMBLE - 1]
    slipped = np.concatenate([last[:cut], last[cut - SLIP_B:cut], last[cut:]])
    pre_b = np.concatenate([sym_b[:PREAMBLE - 1].ravel(), slipped])
    write(os.path.join(args.out, "pre_a.hex"), wire(sym_a[:PREAMBLE].ravel()))
    write(os.path.join(args.out, "pre_b.hex"), wire(pre_b))
    write(os.path.join(args.out, "chan_a.hex"), wire(sym_a[PREAMBLE:].ravel()))
    write(os.path.join(args.out, "chan_b.hex"), wire(sym_b[PREAMBLE:].ravel()))
    say("loopback: %d preamble frames, channel B repeats %d symbols at symbol %d of the last" %
        (PREAMBLE, SLIP_B, cut))

    # Model decode of the job frame as the receive path combines it
    chan = channel.combine(sym_a[PREAMBLE, 64:], sym_b[PREAMBLE, 64:])
    result = write_trace(os.path.join(args.out, "trace0"), slot, outer, inner, chan, engines, MAX_ITER, STOP_CRC)
    decided = result.decisions[:, :slot.k - CRC_LEN]
    errors = int(np.sum(decided != data))
    status = int(result.status[0])
    write(os.path.join(args.out, "jobs.txt"), ["%d %d 1 %d %d %d" % (MAX_ITER, STOP_CRC, status,
                                                                       int(result.iters_used[0]),
                                                                       int(result.corrected_bits[0]))])
    write(os.path.join(args.out, "job0.hex"), ["%016x" % int(w) for w in crc.pack_words(decided)[0]])
    say("loopback: model decode at %.1f dB per channel, status %d, %d iterations, %d corrected, %d bit errors" %
        (spec["ebn0"], status, result.iters_used[0], result.corrected_bits[0], errors))
    if status != 0 or errors:
        sys.exit("loopback: the model does not decode this frame, choose a higher Eb/N0")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["setup", "link"])
    parser.add_argument("rate", choices=sorted(RATES))
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("seed", type=int)
    parser.add_argument("out")
    parser.add_argument("--inner", default=codes.DEFAULT_INNER)
    parser.add_argument("--ebn0", type=float, default=None, help="Eb/N0 of each channel in dB, else the rate's")
    parser.add_argument("--algorithm", choices=sorted(qpp.ALGORITHMS), default="hagenauer", help="slot algorithm")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    spec = dict(RATES[args.rate], algorithm=qpp.ALGORITHMS[args.algorithm])
    if args.ebn0 is not None:
        spec["ebn0"] = args.ebn0
    if args.step == "setup":
        setup(args, spec, BUILDS[args.build])
    else:
        link(args, spec, BUILDS[args.build])


if __name__ == "__main__":
    main()
