#!/usr/bin/env python3
"""Top-level test vectors from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import channel, codes, crc, encoder, qpp  # noqa: E402
from rsc_model.trellis import edge_value  # noqa: E402
from rsc_tb_common import BUILDS, MARKER, write, wire  # noqa: E402
from rsc_tb_trace import write_trace  # noqa: E402

EBN0_DEFAULT = 3.0

# Case table: K, rate, CRC length, frames, max_iter, stop mask (bit 0 CRC, bit 1 STABLE), Eb/N0 and options, among
# them the codes and the slot algorithm (0 and 1 SOVA, 2 max-log-MAP)
CASES = {
    "decode_single": dict(k=1024, rate="1/2", crc=16, jobs=1, max_iter=8, stop=3),
    "decode_b2b": dict(k=512, rate="1/2", crc=24, jobs=4, max_iter=6, stop=3),
    "rate_1_2": dict(k=1024, rate="1/2", crc=16, jobs=2, max_iter=6, stop=1),
    "rate_2_3": dict(k=1020, rate="2/3", crc=16, jobs=2, max_iter=6, stop=1, ebn0=3.0),
    "rate_3_4": dict(k=1022, rate="3/4", crc=16, jobs=2, max_iter=6, stop=1, ebn0=3.5),
    "rate_4_5": dict(k=1020, rate="4/5", crc=16, jobs=2, max_iter=6, stop=1, ebn0=4.0),
    "diversity": dict(k=512, rate="1/2", crc=16, jobs=3, max_iter=6, stop=1, ebn0=0.5, two=True,
                      weights=(6, 10, 1, 1)),
    "diversity_one": dict(k=512, rate="1/2", crc=16, jobs=3, max_iter=6, stop=1, two=True, weights=(8, 8, 0, 1)),
    "sync_slip": dict(k=512, rate="1/2", crc=16, jobs=4, max_iter=6, stop=1, two=True, slip=(1, 300, -3)),
    "sync_invert": dict(k=512, rate="1/2", crc=16, jobs=3, max_iter=6, stop=1, two=True, invert=1),
    "stop_crc": dict(k=1024, rate="1/2", crc=24, jobs=2, max_iter=12, stop=1, ebn0=2.5),
    "stop_stable": dict(k=1024, rate="1/2", crc=24, jobs=2, max_iter=12, stop=2, ebn0=2.5),
    "stop_limit": dict(k=1024, rate="1/2", crc=24, jobs=2, max_iter=5, stop=0, ebn0=1.5),
    "first_job_stable": dict(k=1024, rate="1/2", crc=24, jobs=2, max_iter=10, stop=2, ebn0=2.5, same=True),
    "axi_outstanding": dict(k=4096, rate="1/2", crc=16, jobs=1, max_iter=3, stop=0),
    "decode_gen": dict(k=1024, rate="1/2", crc=16, jobs=2, max_iter=8, stop=1, ebn0=8.0, inner="rec_4_n"),
    "desc_reserved": dict(k=512, rate="1/2", crc=16, jobs=4, max_iter=8, stop=3),
    # Largest K of the legal block sizes table for each build, by S
    "largest_k_2_3": dict(k={8: 8188, 2: 8192}, rate="2/3", crc=16, jobs=2, max_iter=6, stop=1, ebn0=3.5),
    "largest_k_3_4": dict(k={8: 8192, 2: 8192}, rate="3/4", crc=16, jobs=2, max_iter=6, stop=1, ebn0=3.5,
                          outer="rsc_1_5_7"),
    "largest_k_4_5": dict(k={8: 8188, 2: 8191}, rate="4/5", crc=16, jobs=2, max_iter=6, stop=1, ebn0=4.5),
    # Max-log-MAP decodes, the rate 3/4 mask with the systematic outer code
    "map_rate_1_2": dict(k=1024, rate="1/2", crc=16, jobs=2, max_iter=6, stop=1, algorithm=2),
    "map_rate_2_3": dict(k=1020, rate="2/3", crc=16, jobs=2, max_iter=6, stop=1, ebn0=3.0, algorithm=2),
    "map_rate_3_4": dict(k=1022, rate="3/4", crc=16, jobs=2, max_iter=6, stop=1, ebn0=3.5, outer="rsc_1_5_7",
                         algorithm=2),
    "map_rate_4_5": dict(k=1020, rate="4/5", crc=16, jobs=2, max_iter=6, stop=1, ebn0=4.0, algorithm=2),
    "map_stop_crc": dict(k=1024, rate="1/2", crc=24, jobs=2, max_iter=12, stop=1, ebn0=2.0, algorithm=2),
    "map_stop_stable": dict(k=1024, rate="1/2", crc=24, jobs=2, max_iter=12, stop=2, ebn0=2.0, algorithm=2),
    "map_iter_limit": dict(k=1024, rate="1/2", crc=24, jobs=2, max_iter=5, stop=0, ebn0=1.5, algorithm=2),
    "map_k64": dict(k=64, rate="1/2", crc=16, jobs=3, max_iter=8, stop=3, ebn0=3.0, algorithm=2),
    "map_k8192": dict(k=8192, rate="1/2", crc=32, jobs=1, max_iter=6, stop=1, ebn0=2.5, algorithm=2),
    "map_k8188": dict(k=8188, rate="1/2", crc=32, jobs=1, max_iter=6, stop=1, ebn0=2.5, algorithm=2),
    "map_general": dict(k=1024, rate="1/2", crc=16, jobs=2, max_iter=8, stop=1, ebn0=10.0, inner="rec_4_n",
                        algorithm=2),
    "map_state_output": dict(k=1024, rate="1/2", crc=16, jobs=2, max_iter=6, stop=1, outer="ff_7_6", algorithm=2),
    # Scale 2 keeps the extrinsics below the clip, so the LLRs that the unreachable-state flags change reach them
    "map_low_scale": dict(k=1024, rate="1/2", crc=16, jobs=2, max_iter=4, stop=0, outer="ff_7_6", scale=2,
                          algorithm=2),
    # Streams that end near a window boundary of the max-log-MAP engine, by S. At rate 1/2 every inner and outer
    # stream ends one step before a boundary (inner 159, outer 95 steps on the small build). At rate 2/3 every inner
    # stream ends one step after one, and the outer streams end at and one step after one (outer 128 and 129 steps
    # on the small build, 64 and 65 among others on the large build).
    "map_window_short": dict(k={8: 248, 2: 123}, rate="1/2", crc=16, jobs=3, max_iter=4, stop=0, ebn0=2.5,
                             algorithm=2),
    "map_window_over": dict(k={8: 172, 2: 168}, rate="2/3", crc=16, jobs=3, max_iter=4, stop=0, ebn0=3.0,
                            algorithm=2),
}

# Two steps a clock, large build: every K of rate 1/2 whose W = N/8 is odd and below 32, such a K at the other rates
# and with the general inner code, each rate at an odd W over exact iterations, and K = 8192 at rate 1/2
CASES.update({"steps_k%d" % k: dict(k=k, rate="1/2", crc=16, jobs=3, max_iter=6, stop=3, ebn0=2.5)
              for k in range(64, 121, 8)})
CASES.update({
    "steps_k65_2_3": dict(k=65, rate="2/3", crc=16, jobs=3, max_iter=6, stop=3, ebn0=3.5, tail=2),
    "steps_k74_3_4": dict(k=74, rate="3/4", crc=16, jobs=3, max_iter=6, stop=3, ebn0=4.0, outer="rsc_1_5_7", tail=2),
    "steps_k66_4_5": dict(k=66, rate="4/5", crc=16, jobs=3, max_iter=6, stop=3, ebn0=4.5, tail=2),
    "steps_k72_gen": dict(k=72, rate="1/2", crc=16, jobs=3, max_iter=6, stop=3, ebn0=9.0, inner="rec_4_n"),
    "steps_rate_1_2": dict(k=1944, rate="1/2", crc=24, jobs=2, max_iter=4, stop=0, ebn0=1.8),
    "steps_rate_2_3": dict(k=1921, rate="2/3", crc=24, jobs=2, max_iter=4, stop=0, ebn0=2.6),
    "steps_rate_3_4": dict(k=1910, rate="3/4", crc=24, jobs=2, max_iter=4, stop=0, ebn0=3.2, outer="rsc_1_5_7"),
    "steps_rate_4_5": dict(k=1909, rate="4/5", crc=24, jobs=2, max_iter=4, stop=0, ebn0=3.6),
    # Strong symbols over exact iterations, so path metrics and differences reach the clip
    "steps_strong_k64": dict(k=64, rate="1/2", crc=16, jobs=3, max_iter=4, stop=0, ebn0=8.0),
    "steps_strong_k1000": dict(k=1000, rate="1/2", crc=16, jobs=2, max_iter=4, stop=0, ebn0=6.0),
    "largest_k_1_2": dict(k=8192, rate="1/2", crc=32, jobs=1, max_iter=4, stop=0, ebn0=1.6),
})


def say(text):
    print(text, flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("seed", type=int)
    parser.add_argument("out")
    parser.add_argument("--algorithm", choices=sorted(qpp.ALGORITHMS), default=None,
                        help="slot algorithm in place of the case's")
    args = parser.parse_args()

    spec = CASES[args.case]
    algorithm = qpp.ALGORITHMS[args.algorithm] if args.algorithm else spec.get("algorithm", 0)
    os.makedirs(args.out, exist_ok=True)
    engines = BUILDS[args.build]
    rng = np.random.default_rng(args.seed)
    crc_len = spec["crc"]
    k = spec["k"][engines] if isinstance(spec["k"], dict) else spec["k"]
    slot = qpp.slot_for(k, spec["rate"], crc_len, scale=spec.get("scale", 12), algorithm=algorithm,
                        seed=args.seed)
    if slot.n % engines:
        sys.exit("S = %d does not divide N = %d" % (engines, slot.n))
    outer_name = spec.get("outer", codes.DEFAULT_OUTER)
    outer = codes.trellis(outer_name)
    inner = codes.trellis(spec.get("inner", codes.DEFAULT_INNER))
    two = spec.get("two", False)
    ebn0 = spec.get("ebn0", EBN0_DEFAULT)
    rate = (slot.k - crc_len) / slot.n
    jobs = spec["jobs"]
    preamble = 2
    # Frames after the jobs, whose symbols carry the last job frame's closing marker through the synchronizer
    total = preamble + jobs + spec.get("tail", 1)
    say("vectors: %s, K %d N %d S %d, algorithm %d, %d job frames after %d preamble frames, Eb/N0 %.1f dB" %
        (args.case, slot.k, slot.n, engines, algorithm, jobs, preamble, ebn0))

    # Data, code bits and both channels, marker included
    data = rng.integers(0, 2, (total, slot.k - crc_len)).astype(np.uint8)
    if spec.get("same"):
        data[:] = data[0]
    enc = encoder.encode(slot, outer, inner, data)
    frame_bits = encoder.frame_bits(enc["z"], MARKER)
    sent = channel.modulate(frame_bits)
    noise_rng = np.random.default_rng(args.seed + 1000)
    if spec.get("same"):
        noise_a = np.tile(noise_rng.standard_normal(sent.shape[1]), (total, 1))
        noise_b = np.tile(noise_rng.standard_normal(sent.shape[1]), (total, 1))
    else:
        noise_a = noise_rng.standard_normal(sent.shape)
        noise_b = noise_rng.standard_normal(sent.shape)
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (ebn0 / 10.0) * rate))
    sym_a = channel.quantise(sent + sigma * noise_a)
    sym_b = channel.quantise(sent + sigma * noise_b) if two else np.zeros_like(sym_a)
    if two and not spec.get("weights", (8, 8, 1, 1))[3]:
        sym_b = rng.integers(-32, 32, sym_a.shape)

    # The testbench inverts channel B from a frame on, saturating -32 to 31, and the design corrects it
    seen_b = sym_b.copy()
    if "invert" in spec:
        first = preamble + spec["invert"]
        seen_b[first:] = channel.invert(np.clip(-sym_b[first:], -32, 31))

    # Channel files, preamble frames apart
    write(os.path.join(args.out, "pre_a.hex"), wire(sym_a[:preamble].ravel()))
    write(os.path.join(args.out, "pre_b.hex"), wire(sym_b[:preamble].ravel()))
    write(os.path.join(args.out, "chan_a.hex"), wire(sym_a[preamble:].ravel()))
    write(os.path.join(args.out, "chan_b.hex"), wire(sym_b[preamble:].ravel()))

    # Receive weights per job frame
    wa, wb, ea, eb = spec.get("weights", (8, 8, 1, 1) if two else (8, 8, 1, 0))
    outer_rows, outer_nu, _ = codes.table(outer_name)
    inner_rows, inner_nu, _ = codes.table(spec.get("inner", codes.DEFAULT_INNER))
    peak = 64 * 8 * (wa * ea + wb * eb) // 8
    case = [("k", slot.k), ("period", slot.period), ("mask", slot.mask), ("f1", slot.f1), ("f2", slot.f2),
            ("crc_len", qpp.CRC_CODES[crc_len]), ("crc_poly", slot.crc_poly), ("scale", slot.scale),
            ("rule", slot.algorithm), ("nu_outer", outer_nu), ("nu_inner", inner_nu), ("marker_hi", MARKER >> 32),
            ("marker_lo", MARKER & 0xffffffff), ("acquire", int(0.6 * peak)), ("track", int(0.5 * peak)),
            ("misses", 3), ("jobs", jobs), ("preamble", preamble), ("n", slot.n), ("weight_a", wa),
            ("weight_b", wb), ("enable_a", ea), ("enable_b", eb), ("same", int(spec.get("same", False)))]
    if "slip" in spec:
        frame, offset, shift = spec["slip"]
        case += [("slip_frame", frame), ("slip_offset", offset), ("slip_shift", shift)]
    if "invert" in spec:
        case += [("invert_frame", spec["invert"])]
    write(os.path.join(args.out, "case.txt"), ["%s %d" % item for item in case])
    write(os.path.join(args.out, "outer.hex"), ["%03x" % edge_value(*row) for row in outer_rows])
    write(os.path.join(args.out, "inner.hex"), ["%03x" % edge_value(*row) for row in inner_rows])

    # Decode every job frame as the design sees it
    lines = []
    for j in range(jobs):
        f = preamble + j
        chan = channel.combine(sym_a[f, 64:], seen_b[f, 64:], wa, wb, enable_a=bool(ea), enable_b=bool(eb))
        result = write_trace(os.path.join(args.out, "trace%d" % j), slot, outer, inner, chan, engines,
                             spec["max_iter"], spec["stop"])
        check = 0 if ("slip" in spec and j == spec["slip"][0]) else 1
        status = int(result.status[0])
        lines.append("%d %d %d %d %d %d" % (spec["max_iter"], spec["stop"], check, status,
                                             int(result.iters_used[0]), int(result.corrected_bits[0])))
        words = crc.pack_words(result.decisions[:, :slot.k - crc_len])[0]
        write(os.path.join(args.out, "job%d.hex" % j), ["%016x" % int(w) for w in words])
        errors = int(np.sum(result.decisions[0, :slot.k - crc_len] != data[f]))
        say("vectors: job %d status %d iters %d corrected %d, %d bit errors%s" %
            (j, status, result.iters_used[0], result.corrected_bits[0], errors, "" if check else ", not checked"))
    write(os.path.join(args.out, "jobs.txt"), lines)
    say("vectors: written to %s" % args.out)


if __name__ == "__main__":
    main()
