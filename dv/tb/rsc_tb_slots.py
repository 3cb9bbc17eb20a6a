#!/usr/bin/env python3
"""Vectors for job sequences over several configuration slots, with every expected value from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import channel, codes, crc, encoder, qpp  # noqa: E402
from rsc_model.trellis import edge_value  # noqa: E402
from rsc_tb_common import BUILDS, MARKER, write, wire  # noqa: E402
from rsc_tb_trace import write_trace  # noqa: E402

OP_DECODE = 1
OP_ENCODE = 2
PREAMBLE = 2
CLEAN_EBN0 = 40.0

# Slot settings: K, rate, CRC length, POLY register value, scale and algorithm. The slots of one case that carry DECODE
# jobs share N, so the synchronizer keeps its lock when the receive slot changes between frames. High POLY bits at
# and above L are written on purpose, since the commit must ignore them.
SLOTS = {
    "alternate": [
        (236, "1/2", 16, 0xA5A5_1021, 12, 0),
        (316, "2/3", 24, 0x5A86_4CFB, 10, 1),
        (356, "3/4", 32, 0x04C1_1DB7, 14, 0),
        (380, "4/5", 0, 0x0000_8005, 16, 1),
    ],
    "derive": [
        (128, "1/2", 16, 0x0000_1021, 12, 0),
        (172, "2/3", 24, 0x0086_4CFB, 10, 1),
    ],
    "abort": [
        (256, "1/2", 16, 0x0000_1021, 12, 0),
    ],
    "crc_none": [
        (508, "1/2", 0, 0x0000_1021, 12, 0),
        (508, "1/2", 32, 0x04C1_1DB7, 12, 0),
    ],
    # Two slots of each engine family beside a max-log-MAP slot, all at N = 480
    "mixed": [
        (236, "1/2", 16, 0x0000_1021, 12, 0),
        (316, "2/3", 24, 0x0086_4CFB, 10, 2),
        (356, "3/4", 32, 0x04C1_1DB7, 14, 1),
        (380, "4/5", 0, 0x0000_8005, 16, 2),
    ],
    # Copies of the receive slot that differ in ALGORITHM alone, then one with a new K
    "alg_switch": [
        (512, "1/2", 16, 0x0000_1021, 12, 0),
        (512, "1/2", 16, 0x0000_1021, 12, 2),
        (512, "1/2", 16, 0x0000_1021, 12, 1),
        (508, "1/2", 16, 0x0000_1021, 12, 2),
    ],
    "k64": [
        (64, "1/2", 16, 0x0000_1021, 12, 0),
        (64, "1/2", 32, 0x04C1_1DB7, 12, 0),
        (64, "1/2", 24, 0x0086_4CFB, 12, 0),
        (64, "1/2", 0, 0x0000_0000, 12, 0),
    ],
}

# Commits of the other algorithm around a job's check in the alg_switch case
ALG_SWITCH_TRIALS = 8

# Job lists: opcode, slot, max_iter, stop and, for a DECODE job, the Eb/N0 of its frame in dB
JOBS = {
    # Consecutive jobs never share a CRC length, and every slot runs both opcodes in both rounds
    "alternate": [
        ("D", 0, 8, 1, 2.5), ("E", 1), ("D", 2, 8, 1, 4.0), ("E", 3), ("D", 1, 8, 3, 3.0), ("E", 2),
        ("D", 3, 6, 1, 6.0), ("E", 0),
        ("D", 3, 6, 3, 5.0), ("E", 2), ("D", 1, 8, 1, 3.0), ("E", 0), ("D", 2, 8, 3, 5.5), ("E", 1),
        ("D", 0, 8, 0, 3.0), ("E", 3),
    ],
    # Stop on CRC has no effect without a CRC, so the first two decodes run to max_iter
    "crc_none": [
        ("D", 0, 4, 1, 2.0), ("E", 1), ("E", 0), ("D", 0, 6, 1, CLEAN_EBN0), ("E", 0), ("D", 0, 10, 3, 2.5),
        ("E", 1), ("D", 0, 3, 2, CLEAN_EBN0),
    ],
    # Every opcode on every slot, consecutive decodes changing engine
    "mixed": [
        ("D", 0, 8, 1, 2.5), ("D", 1, 8, 1, 3.0), ("E", 2), ("D", 2, 8, 3, 4.0), ("E", 1), ("D", 3, 6, 1, 6.0),
        ("E", 3), ("D", 1, 8, 3, 3.0), ("D", 0, 8, 0, 3.0), ("E", 0), ("D", 2, 8, 1, 5.5), ("D", 3, 6, 3, 5.0),
        ("D", 1, 6, 0, 2.5),
    ],
    # Decodes of waiting frames with the copy committed before each, then trials that commit the other copy around
    # the job's check, then frames left for the commit of a new K
    "alg_switch": [
        ("D", 1, 8, 1, 2.0), ("D", 0, 8, 1, 2.0), ("D", 2, 8, 3, 2.0), ("D", 1, 5, 0, 1.5), ("D", 0, 8, 2, 2.0),
        ("D", 1, 8, 3, 2.5),
    ] + [("T", 1 - t % 2, t % 2, 6, 0, 2.0) for t in range(ALG_SWITCH_TRIALS)] + [("F", 1, 2.0)] * 2,
    # Clean frames pass the CRC in iteration 1, next to jobs of other CRC lengths
    "k64": [
        ("D", 0, 6, 1, CLEAN_EBN0), ("D", 1, 6, 1, CLEAN_EBN0), ("E", 2), ("D", 0, 6, 1, CLEAN_EBN0),
        ("E", 3), ("D", 1, 6, 1, CLEAN_EBN0), ("D", 0, 6, 1, CLEAN_EBN0), ("E", 1), ("D", 0, 6, 3, CLEAN_EBN0),
        ("D", 1, 6, 1, CLEAN_EBN0),
    ],
}

# Commit trials on the receive slot: frames A, B and C per trial, A and B sent under the active copy and C under the
# next one, which the slot toggles to. The two copies are slots 0 and 1 of the table above, both committed to slot 0.
# They differ in K and rate at the same N, so that every toggle starts a new frame generation.
DERIVE_TRIALS = 10
DERIVE_MAX_ITER = 6
DERIVE_STOP = 1
DERIVE_EBN0 = 4.5

# Decodes that follow the aborted jobs, one clean frame each
ABORT_FRAMES = 66

# Outer code per case, the systematic code where rate 3/4 is used
OUTER = {"alternate": "rsc_1_5_7", "crc_none": codes.DEFAULT_OUTER, "k64": codes.DEFAULT_OUTER,
         "derive": codes.DEFAULT_OUTER, "abort": codes.DEFAULT_OUTER, "mixed": "rsc_1_5_7",
         "alg_switch": codes.DEFAULT_OUTER}

# Cases whose slots of one K and rate share the interleaver, so a frame decodes with any of them
SHARED_INTERLEAVER = {"alg_switch"}


def say(text):
    print("slots: " + text, flush=True)


def job_list(case):
    """Jobs of a case: ("D", slot, max_iter, stop, Eb/N0), ("E", slot), ("F", slot, Eb/N0) for a frame alone, or
    ("T", slot, other, max_iter, stop, Eb/N0) for a frame decoded with either of two slots."""
    if case == "derive":
        jobs = []
        for trial in range(DERIVE_TRIALS):
            jobs += [("D", trial % 2, DERIVE_MAX_ITER, DERIVE_STOP, DERIVE_EBN0), ("F", trial % 2, DERIVE_EBN0),
                     ("D", (trial + 1) % 2, DERIVE_MAX_ITER, DERIVE_STOP, DERIVE_EBN0)]
        return jobs + [("F", DERIVE_TRIALS % 2, CLEAN_EBN0)]
    if case == "abort":
        return [("D", 0, 2, 1, CLEAN_EBN0)] * ABORT_FRAMES
    return JOBS[case]


def make_slots(case, engines, seed):
    slots = []
    registers = []
    for number, (k, rate, length, poly, scale, algorithm) in enumerate(SLOTS[case]):
        period, mask = qpp.RATES[rate]
        slot = qpp.Slot(k=k, period=period, mask=mask, crc_len=length, scale=scale, algorithm=algorithm)
        slot.crc_poly = poly & ((1 << length) - 1) if length else 0
        slot.f1, slot.f2 = qpp.pick_qpp(slot.n, seed + 17 * number)
        shared = [other for other in slots if (other.k, other.period, other.mask) == (k, period, mask)]
        if case in SHARED_INTERLEAVER and shared:
            slot.f1, slot.f2 = shared[0].f1, shared[0].f2
        if not slot.legal() or slot.n % engines:
            sys.exit("slot %d of case %s is not legal for S = %d (N = %d)" % (number, case, engines, slot.n))
        slots.append(slot)
        registers.append(poly)
    return slots, registers


def decode_frame(out, name, slot, outer, inner, symbols, data, engines, max_iter, stop):
    """Model decode of one frame on channel A: trace, decoded words and the results."""
    chan = channel.combine(symbols[64:], np.zeros(slot.n, dtype=np.int64), enable_b=False)
    result = write_trace(os.path.join(out, "trace" + name), slot, outer, inner, chan, engines, max_iter, stop)
    words = crc.pack_words(result.decisions[:, :slot.k - slot.crc_len])[0]
    write(os.path.join(out, "job%s.hex" % name), ["%016x" % int(w) for w in words])
    errors = int(np.sum(result.decisions[0, :slot.k - slot.crc_len] != data))
    say("frame decoded for %s with %d bit errors" % (name, errors))
    return int(result.status[0]), int(result.iters_used[0]), int(result.corrected_bits[0])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(SLOTS))
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("seed", type=int)
    parser.add_argument("out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    engines = BUILDS[args.build]
    rng = np.random.default_rng([args.seed, engines, 18])
    noise = np.random.default_rng([args.seed, engines, 19])
    slots, registers = make_slots(args.case, engines, args.seed)
    outer = codes.trellis(OUTER[args.case])
    inner = codes.trellis(codes.DEFAULT_INNER)
    jobs = job_list(args.case)
    decodes = [job for job in jobs if job[0] != "E"]
    n = slots[decodes[0][1]].n
    if any(slots[job[1]].n != n for job in decodes):
        sys.exit("the frames of case %s differ in N" % args.case)
    for number, slot in enumerate(slots):
        say("slot %d: K %d, P %d mask 0x%x, N %d, f1 %d f2 %d, CRC %d poly 0x%x (register 0x%08x), scale %d, rule %d" %
            (number, slot.k, slot.period, slot.mask, slot.n, slot.f1, slot.f2, slot.crc_len, slot.crc_poly,
             registers[number], slot.scale, slot.algorithm))

    # Stream: preamble frames on the first receive slot, one frame per DECODE job, then a closing frame
    first_rx = decodes[0][1]
    frame_slots = [first_rx] * PREAMBLE + [job[1] for job in decodes] + [decodes[-1][1]]
    frame_ebn0 = [CLEAN_EBN0] * PREAMBLE + [job[-1] for job in decodes] + [CLEAN_EBN0]
    symbols = []
    frame_data = []
    for slot_number, ebn0 in zip(frame_slots, frame_ebn0):
        slot = slots[slot_number]
        data = rng.integers(0, 2, (1, slot.k - slot.crc_len)).astype(np.uint8)
        bits = encoder.frame_bits(encoder.encode(slot, outer, inner, data)["z"], MARKER)
        rate = (slot.k - slot.crc_len) / slot.n
        sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (ebn0 / 10.0) * rate))
        sent = channel.modulate(bits)
        symbols.append(channel.quantise(sent + sigma * noise.standard_normal(sent.shape))[0])
        frame_data.append(data[0])

    # Expected results, job by job
    lines = []
    frame = PREAMBLE
    for index, job in enumerate(jobs):
        slot = slots[job[1]]
        if job[0] in "DT":
            number, max_iter, stop = job[1], job[-3], job[-2]
            status, iters, corrected = decode_frame(args.out, str(index), slot, outer, inner, symbols[frame],
                                                    frame_data[frame], engines, max_iter, stop)
            lines.append("%d %d %d %d %d %d %d" % (OP_DECODE, number, max_iter, stop, status, iters, corrected))
            say("job %d: DECODE slot %d, max_iter %d, stop %d, frame %d at %.1f dB: model status %d, %d iterations, "
                "%d corrected" % (index, number, max_iter, stop, frame, job[-1], status, iters, corrected))
            if job[0] == "T":
                other = decode_frame(args.out, "%d_other" % index, slots[job[2]], outer, inner, symbols[frame],
                                     frame_data[frame], engines, max_iter, stop)
                write(os.path.join(args.out, "other%d.txt" % index), ["%d %d %d" % other])
                say("job %d: with slot %d instead, model status %d, %d iterations, %d corrected" %
                    ((index, job[2]) + other))
            frame += 1
        elif job[0] == "F":
            lines.append("0 %d 0 0 0 0 0" % job[1])
            say("job %d: frame %d sent with slot %d settings, not decoded by a checked job" % (index, frame, job[1]))
            frame += 1
        else:
            number = job[1]
            source = rng.integers(0, 2, (1, slot.k - slot.crc_len)).astype(np.uint8)
            bits = encoder.frame_bits(encoder.encode(slot, outer, inner, source)["z"], MARKER)[0]
            write(os.path.join(args.out, "source%d.hex" % index),
                  ["%016x" % int(w) for w in crc.pack_words(source)[0]])
            write(os.path.join(args.out, "frame%d.txt" % index), ["%d" % b for b in bits])
            lines.append("%d %d 1 0 0 0 0" % (OP_ENCODE, number))
            say("job %d: ENCODE slot %d, model frame of %d bits" % (index, number, len(bits)))

    # Settings for the testbench, in hex
    outer_rows, outer_nu, _ = codes.table(OUTER[args.case])
    inner_rows, inner_nu, _ = codes.table(codes.DEFAULT_INNER)
    peak = 64 * 8
    items = [("nu_outer", outer_nu), ("nu_inner", inner_nu), ("enable_a", 1), ("enable_b", 0),
             ("marker_hi", MARKER >> 32), ("marker_lo", MARKER & 0xffffffff), ("acquire", int(0.6 * peak)),
             ("track", int(0.5 * peak)), ("misses", 3), ("jobs", len(jobs)), ("frames", len(frame_slots)),
             ("preamble", PREAMBLE), ("frame_len", 64 + n), ("slots", len(slots))]
    trials = [index for index, job in enumerate(jobs) if job[0] == "T"]
    if trials:
        items += [("first_trial", trials[0])]
    for number, slot in enumerate(slots):
        items += [("slot%d_k" % number, slot.k), ("slot%d_period" % number, slot.period),
                  ("slot%d_mask" % number, slot.mask), ("slot%d_f1" % number, slot.f1),
                  ("slot%d_f2" % number, slot.f2), ("slot%d_crc_len" % number, qpp.CRC_CODES[slot.crc_len]),
                  ("slot%d_crc_poly" % number, registers[number]), ("slot%d_scale" % number, slot.scale),
                  ("slot%d_rule" % number, slot.algorithm), ("slot%d_n" % number, slot.n)]
    for number, slot_number in enumerate(frame_slots):
        items += [("frame%d_slot" % number, slot_number)]
    write(os.path.join(args.out, "case.txt"), ["%s %x" % item for item in items])
    write(os.path.join(args.out, "outer.hex"), ["%03x" % edge_value(*row) for row in outer_rows])
    write(os.path.join(args.out, "inner.hex"), ["%03x" % edge_value(*row) for row in inner_rows])
    write(os.path.join(args.out, "chan_a.hex"), wire(np.concatenate(symbols)))
    write(os.path.join(args.out, "jobs.txt"), lines)
    say("%d jobs and %d frames of %d symbols written to %s" % (len(jobs), len(frame_slots), 64 + n, args.out))


if __name__ == "__main__":
    main()
