#!/usr/bin/env python3
"""Random job sequences for rsc_top, drawn from one seed, with every expected value from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import channel, codes, crc, encoder, qpp  # noqa: E402
from rsc_model.trellis import edge_value, renumber  # noqa: E402
from rsc_tb_common import BUILDS, MARKER, write, wire  # noqa: E402
from rsc_tb_trace import write_trace  # noqa: E402

PREAMBLE = 2

# Symbols sent after the last job frame, so that its closing marker passes the synchronizer and the frame is queued
CLOSING_SYMBOLS = 320
SLOTS = 4
CRC_LENGTHS = (0, 16, 24, 32)
OP_DECODE = 1
OP_ENCODE = 2

# Slot algorithms a draw picks from (--algorithms), and their names
ALGORITHMS = [0, 1]
ALGORITHM_NAMES = {0: "Hagenauer", 1: "Battail", 2: "max-log-MAP"}

# Lowest symbol SNR of a job frame, so that the markers are still found in lock
ES_N0_MIN = -1.5

# Clock cycles of decoding and encoding a run may draw, estimated from W and N, to bound the run time (a cycle of
# the large build simulates about four times slower)
WORK_LIMITS = {2: 60_000, 8: 24_000}


def say(text):
    print("random: " + text, flush=True)


def poly_bits(rng, nu):
    """Coefficients 1, c1 .. c(nu-1), c(nu) with random middle taps."""
    return [1] + [int(x) for x in rng.integers(0, 2, nu - 1)] + [int(rng.integers(0, 2))]


def draw_named(rng, table):
    """Edge rows, memory and name of a code drawn from a table of named codes."""
    name = str(rng.choice(sorted(table)))
    rows, nu = table[name]
    return list(rows), nu, name


def draw_outer(rng):
    """Outer edge rows and their description: a named code or a random feedforward or systematic one."""
    kind = rng.choice(["named", "feedforward", "systematic"], p=[0.5, 0.3, 0.2])
    if kind == "named":
        return draw_named(rng, codes.OUTER)
    nu = int(rng.integers(1, 5))
    if kind == "feedforward":
        g0 = poly_bits(rng, nu)
        g1 = poly_bits(rng, nu)
        g1[nu] = 1 - g0[nu] if not (g0[nu] or g1[nu]) else g1[nu]
        return codes.feedforward(g0, g1, nu), nu, "feedforward g0 %s g1 %s" % (taps(g0), taps(g1))
    feedback = poly_bits(rng, nu)
    feedback[nu] = 1
    forward = poly_bits(rng, nu)
    return (codes.recursive_systematic(feedback, forward, nu), nu,
            "systematic (1, %s/%s)" % (taps(forward), taps(feedback)))


def draw_inner(rng):
    """Inner edge rows of a valid class: a named code, or a random feedback or general rate-1 code."""
    kind = rng.choice(["named", "feedback", "general"], p=[0.4, 0.3, 0.3])
    if kind == "named":
        return draw_named(rng, codes.INNER)
    for _ in range(100):
        nu = int(rng.integers(1, 5))
        feedback = poly_bits(rng, nu)
        feedback[nu] = 1
        forward = [1] + [0] * nu if kind == "feedback" else poly_bits(rng, nu)
        rows = codes.recursive_rate1(feedback, forward, nu)
        trellis = renumber(rows, nu, inner=True)
        if trellis.valid:
            return rows, nu, "%s %s/%s" % (trellis.kind, taps(forward), taps(feedback))
    raise RuntimeError("no valid inner code drawn")


def taps(coefficients):
    return "0x%x" % sum(c << k for k, c in enumerate(coefficients))


def shuffle_table(rng, rows, nu):
    """Relabel the states other than 0 and reorder the rows, which the commit must undo."""
    count = 1 << nu
    mapping = [0] + [int(x) + 1 for x in rng.permutation(count - 1)]
    order = rng.permutation(len(rows))
    return [(mapping[qs], mapping[qe], m, c) for qs, qe, m, c in (rows[i] for i in order)]


def draw_puncture(rng):
    """Period and keep mask: one of the rates of the legal block size table, or any legal pattern."""
    if rng.random() < 0.7:
        name = str(rng.choice(sorted(qpp.RATES)))
        period, mask = qpp.RATES[name]
        return period, mask, name
    while True:
        period = int(rng.integers(1, 9))
        mask = 0
        for p in range(period):
            mask |= int(rng.choice([1, 2, 3])) << (2 * p)
        kappa = bin(mask).count("1")
        if 5 * period <= 4 * kappa:
            return period, mask, "%d/%d" % (period, kappa)


def draw_k(rng, period, mask, crc_len, engines, long_allowed):
    """K over the legal range with S dividing N, mostly short."""
    legal = qpp.legal_k(period, mask, engines, crc_len)
    roll = rng.random()
    if long_allowed and roll < 0.06:
        low, high = 3000, 8192
    elif roll < 0.18:
        low, high = 1100, 3000
    else:
        low, high = 64, 1100
    choices = [k for k in legal if low <= k <= high]
    if not choices:
        choices = legal
    return int(rng.choice(choices))


def draw_slot(rng, engines, long_allowed, seed):
    period, mask, rate = draw_puncture(rng)
    crc_len = int(rng.choice(CRC_LENGTHS))
    k = draw_k(rng, period, mask, crc_len, engines, long_allowed)
    scale = int(rng.integers(8, 17)) if rng.random() < 0.8 else int(rng.integers(0, 17))
    algorithm = ALGORITHMS[int(rng.integers(0, len(ALGORITHMS)))]
    slot = qpp.Slot(k=k, period=period, mask=mask, crc_len=crc_len, scale=scale, algorithm=algorithm)
    if crc_len:
        slot.crc_poly = crc.POLY_DEFAULT[crc_len] if rng.random() < 0.6 else int(rng.integers(1, 1 << crc_len)) | 1
    slot.f1, slot.f2 = qpp.pick_qpp(slot.n, seed)
    assert slot.legal() and slot.n % engines == 0
    return slot, rate


def slot_text(slot, rate):
    return ("K %d, P %d mask 0x%x (rate %s), N %d, f1 %d f2 %d, CRC %d poly 0x%x, scale %d, %s" %
            (slot.k, slot.period, slot.mask, rate, slot.n, slot.f1, slot.f2, slot.crc_len, slot.crc_poly,
             slot.scale, ALGORITHM_NAMES[slot.algorithm]))


def decode_work(slot, engines, max_iter):
    return 2 * max_iter * (slot.n // engines + 200)


def draw_stream(rng, folder, rx, outer, inner, frames, enables, events, draw_seed, number):
    """Symbols of both channels for the receive path, written to the channel files, with what the checks need."""
    enable_a, enable_b = enables
    event, event_channel, event_frame = events
    frame_len = 64 + rx.n

    # Frames on the receive path: preamble, job frames and enough more that the last is queued
    total = PREAMBLE + frames + -(-CLOSING_SYMBOLS // frame_len)
    data = rng.integers(0, 2, (total, rx.k - rx.crc_len)).astype(np.uint8)
    sent = channel.modulate(encoder.frame_bits(encoder.encode(rx, outer, inner, data)["z"], MARKER))
    rate = (rx.k - rx.crc_len) / rx.n
    low = {"general": 6.0, "feedback": 0.5}[inner.kind]
    high = {"general": 13.0, "feedback": 4.0}[inner.kind]
    ebn0 = np.full(total, 20.0)
    erasure = np.zeros(total)
    for f in range(PREAMBLE, total):
        ebn0[f] = 40.0 if rng.random() < 0.1 else rng.uniform(low, high)
        ebn0[f] = max(ebn0[f], ES_N0_MIN - 10.0 * np.log10(rate))
        erasure[f] = float(rng.choice([0.0, 0.0, 0.0, 0.01, 0.05]))
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (ebn0 / 10.0) * rate))[:, None]
    noise = np.random.default_rng(draw_seed * 7919 + number)
    sym_a = channel.quantise(sent + sigma * noise.standard_normal(sent.shape))
    sym_b = channel.quantise(sent + sigma * noise.standard_normal(sent.shape))
    if not enable_a:
        sym_a = rng.integers(-32, 32, sym_a.shape)
    if not enable_b:
        sym_b = rng.integers(-32, 32, sym_b.shape)
    erased_a = np.zeros(sym_a.shape, dtype=bool)
    erased_b = np.zeros(sym_b.shape, dtype=bool)
    for f in range(PREAMBLE, total):
        erased_a[f, 64:] = rng.random(rx.n) < erasure[f]
        erased_b[f, 64:] = rng.random(rx.n) < erasure[f]

    # The testbench inverts a channel from a frame on, saturating -32 to 31
    seen = [sym_a.copy(), sym_b.copy()]
    frame_inverted = np.zeros(total, dtype=bool)
    if event == "invert":
        first = PREAMBLE + event_frame
        flipped = np.clip(-seen[event_channel][first:], -32, 31)
        seen[event_channel][first:] = flipped
        if enable_a and enable_b:
            seen[event_channel][first:] = channel.invert(flipped)
        elif enables[event_channel]:
            frame_inverted[first:] = True

    # Channel files, preamble frames apart
    write(os.path.join(folder, "pre_a.hex"), wire(sym_a[:PREAMBLE].ravel(), erased_a[:PREAMBLE].ravel()))
    write(os.path.join(folder, "pre_b.hex"), wire(sym_b[:PREAMBLE].ravel(), erased_b[:PREAMBLE].ravel()))
    write(os.path.join(folder, "chan_a.hex"), wire(sym_a[PREAMBLE:].ravel(), erased_a[PREAMBLE:].ravel()))
    write(os.path.join(folder, "chan_b.hex"), wire(sym_b[PREAMBLE:].ravel(), erased_b[PREAMBLE:].ravel()))
    return data, ebn0, erasure, erased_a, erased_b, seen, frame_inverted


def draw_phase(rng, engines, folder, number, draw_seed, work_left):
    """Draw one configuration and its jobs, write the vectors and the expected results, return the work used."""
    os.makedirs(folder, exist_ok=True)

    # Codes, as firmware may write them
    outer_rows, outer_nu, outer_name = draw_outer(rng)
    inner_rows, inner_nu, inner_name = draw_inner(rng)
    if rng.random() < 0.5:
        outer_rows = shuffle_table(rng, outer_rows, outer_nu)
        outer_name += ", states relabelled and rows reordered"
    if rng.random() < 0.5:
        inner_rows = shuffle_table(rng, inner_rows, inner_nu)
        inner_name += ", states relabelled and rows reordered"
    outer = renumber(outer_rows, outer_nu)
    inner = renumber(inner_rows, inner_nu, inner=True)
    assert outer.valid and inner.valid, (outer.reason, inner.reason)
    say("phase %d: outer %s, nu %d" % (number, outer_name, outer_nu))
    say("phase %d: inner %s, nu %d, %s class" % (number, inner_name, inner_nu, inner.kind))

    # Slots, the receive slot first, one long block at most
    slots = {}
    rates = {}
    used = sorted(int(s) for s in rng.choice(SLOTS, int(rng.integers(1, SLOTS + 1)), replace=False))
    rx_slot = int(rng.choice(used))
    long_allowed = work_left > WORK_LIMITS[engines] // 2
    for s in [rx_slot] + [s for s in used if s != rx_slot]:
        slots[s], rates[s] = draw_slot(rng, engines, long_allowed, draw_seed + 7 * s + 31 * number)
        if slots[s].k > 3000:
            long_allowed = False
        say("phase %d: slot %d%s: %s" % (number, s, " (receive)" if s == rx_slot else "",
                                          slot_text(slots[s], rates[s])))
    rx = slots[rx_slot]

    # Receive path: channels, weights and one event on one channel
    enable_a, enable_b = [(1, 1), (1, 0), (0, 1)][int(rng.choice(3, p=[0.5, 0.25, 0.25]))]
    weight_a = int(rng.integers(4, 16)) if enable_a else int(rng.integers(0, 16))
    weight_b = int(rng.integers(4, 16)) if enable_b else int(rng.integers(0, 16))
    peak = 64 * (weight_a * enable_a + weight_b * enable_b)
    event = str(rng.choice(["none", "slip", "invert"], p=[0.5, 0.25, 0.25]))
    event_channel = int(rng.integers(0, 2))
    gap_a = int(rng.choice([0, 5, 10, 30]))
    gap_b = int(rng.choice([0, 5, 10, 30]))
    say("phase %d: channels A %d B %d, weights %d and %d, gaps %d%% and %d%%" %
        (number, enable_a, enable_b, weight_a, weight_b, gap_a, gap_b))

    # Jobs, in groups posted back to back with a gap after each group, the preamble decodes counted first
    sq_log2 = int(rng.integers(2, 5))
    cq_log2 = int(rng.integers(2, 5))
    group_max = min(3, (1 << min(sq_log2, cq_log2)) - 1)
    count = int(rng.integers(2, 7))
    jobs = []
    frames = 0
    work = PREAMBLE * decode_work(rx, engines, 1)
    for _ in range(count):
        slot = int(rng.choice(used))
        if rng.random() < 0.65:
            max_iter = int(rng.integers(1, 9)) if rng.random() < 0.8 else int(rng.integers(9, 17))
            cost = decode_work(rx, engines, max_iter)
            if work + cost > work_left:
                max_iter = max(1, (work_left - work) * max_iter // cost)
                cost = decode_work(rx, engines, max_iter)
                if work + cost > work_left and jobs:
                    break
            work += cost
            jobs.append(dict(opcode=OP_DECODE, slot=rx_slot, max_iter=max_iter, stop=int(rng.integers(0, 4)),
                             frame=frames))
            frames += 1
        else:
            jobs.append(dict(opcode=OP_ENCODE, slot=slot, max_iter=int(rng.integers(0, 32)),
                             stop=int(rng.integers(0, 4))))
            work += slots[slot].n
    group = 0
    for index, job in enumerate(jobs):
        group += 1
        last = index == len(jobs) - 1
        job["group_end"] = int(last or group >= group_max or rng.random() < 0.4)
        job["gap"] = int(rng.choice([0, 50, 500, 3000])) if job["group_end"] else 0
        if job["group_end"]:
            group = 0
    say("phase %d: rings of %d and %d entries, %d jobs, %d on the receive path" %
        (number, 1 << sq_log2, 1 << cq_log2, len(jobs), frames))

    # Event position: a job frame, and for a slip a position inside its payload
    event_frame = int(rng.integers(0, frames)) if frames and event != "none" else -1
    if event_frame < 0:
        event = "none"
    frame_len = 64 + rx.n
    slip_offset = int(rng.integers(64 + 16, frame_len - 16)) if event == "slip" else 0
    slip_shift = int(rng.choice([-1, 1])) * int(rng.integers(1, 8)) if event == "slip" else 0
    if event == "slip":
        say("phase %d: channel %s slips by %d at symbol %d of job frame %d" %
            (number, "AB"[event_channel], slip_shift, slip_offset, event_frame))
    elif event == "invert":
        say("phase %d: channel %s inverted from job frame %d on" % (number, "AB"[event_channel], event_frame))

    data, ebn0, erasure, erased_a, erased_b, seen, frame_inverted = draw_stream(
        rng, folder, rx, outer, inner, frames, (enable_a, enable_b), (event, event_channel, event_frame),
        draw_seed, number)

    # Tables and settings for the testbench, in hex
    items = [("nu_outer", outer_nu), ("nu_inner", inner_nu), ("rx_slot", rx_slot), ("enable_a", enable_a),
             ("enable_b", enable_b), ("weight_a", weight_a), ("weight_b", weight_b), ("gap_a", gap_a),
             ("gap_b", gap_b), ("marker_hi", MARKER >> 32), ("marker_lo", MARKER & 0xffffffff),
             ("acquire", int(0.6 * peak)), ("track", int(0.5 * peak)), ("misses", 3), ("sq_log2", sq_log2),
             ("cq_log2", cq_log2), ("jobs", len(jobs)), ("frames", frames), ("preamble", PREAMBLE),
             ("frame_len", frame_len)]
    if event == "slip":
        items += [("slip_channel", event_channel), ("slip_frame", event_frame), ("slip_offset", slip_offset),
                  ("slip_shift_biased", slip_shift + 16)]
    if event == "invert":
        items += [("invert_channel", event_channel), ("invert_frame", event_frame)]
    for s in used:
        slot = slots[s]
        items += [("slot%d_k" % s, slot.k), ("slot%d_period" % s, slot.period), ("slot%d_mask" % s, slot.mask),
                  ("slot%d_f1" % s, slot.f1), ("slot%d_f2" % s, slot.f2),
                  ("slot%d_crc_len" % s, qpp.CRC_CODES[slot.crc_len]), ("slot%d_crc_poly" % s, slot.crc_poly),
                  ("slot%d_scale" % s, slot.scale), ("slot%d_rule" % s, slot.algorithm), ("slot%d_n" % s, slot.n)]
    write(os.path.join(folder, "case.txt"), ["%s %x" % item for item in items])
    write(os.path.join(folder, "outer.hex"), ["%03x" % edge_value(*row) for row in outer_rows])
    write(os.path.join(folder, "inner.hex"), ["%03x" % edge_value(*row) for row in inner_rows])

    # Expected results of every job
    lines = []
    for j, job in enumerate(jobs):
        text = "phase %d job %d: %s slot %d max_iter %d stop %d" % (
            number, j, "DECODE" if job["opcode"] == OP_DECODE else "ENCODE", job["slot"], job["max_iter"],
            job["stop"])
        check = status = iters = corrected = sync = 0
        if job["opcode"] == OP_DECODE:
            f = PREAMBLE + job["frame"]
            llr = channel.combine(seen[0][f, 64:], seen[1][f, 64:], weight_a, weight_b, erased_a[f, 64:],
                                  erased_b[f, 64:], bool(enable_a), bool(enable_b))
            if frame_inverted[f]:
                llr = -llr
            check = int(not (event == "slip" and job["frame"] == event_frame))
            sync = check
            text += ", job frame %d at Eb/N0 %.2f dB, erasures %.2f" % (job["frame"], ebn0[f], erasure[f])
            if check:
                result = write_trace(os.path.join(folder, "trace%d" % j), rx, outer, inner, llr, engines,
                                     job["max_iter"], job["stop"])
                status = int(result.status[0])
                iters = int(result.iters_used[0])
                corrected = int(result.corrected_bits[0])
                words = crc.pack_words(result.decisions[:, :rx.k - rx.crc_len])[0]
                write(os.path.join(folder, "job%d.hex" % j), ["%016x" % int(w) for w in words])
                errors = int(np.sum(result.decisions[0, :rx.k - rx.crc_len] != data[f]))
                text += ": model status %d, %d iterations, %d corrected, %d bit errors" % (
                    status, iters, corrected, errors)
            else:
                text += ": slipped, decoder compared on the LLRs it reads"
        else:
            slot = slots[job["slot"]]
            source = rng.integers(0, 2, (1, slot.k - slot.crc_len)).astype(np.uint8)
            bits = encoder.frame_bits(encoder.encode(slot, outer, inner, source)["z"], MARKER)[0]
            write(os.path.join(folder, "source%d.hex" % j), ["%016x" % int(w) for w in crc.pack_words(source)[0]])
            write(os.path.join(folder, "frame%d.txt" % j), ["%d" % b for b in bits])
            text += ": model frame of %d bits" % len(bits)
        lines.append("%d %d %d %d %d %d %d %d %d %d %d %d" % (
            job["opcode"], job["slot"], job["max_iter"], job["stop"], check, status, iters, corrected,
            job["group_end"], job["gap"], sync, int(job["opcode"] == OP_DECODE and frame_inverted[
                PREAMBLE + job["frame"]])))
        say(text)
    write(os.path.join(folder, "jobs.txt"), lines)
    return work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("seed", type=int, help="draw seed, the run's SEED plus the test's offset")
    parser.add_argument("out")
    parser.add_argument("--algorithms", default="0,1", help="slot algorithms to draw from, 2 for max-log-MAP")
    args = parser.parse_args()
    ALGORITHMS[:] = [int(value) for value in args.algorithms.split(",")]
    engines = BUILDS[args.build]
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng([args.seed, engines])
    phases = 1 if rng.random() < 0.6 else 2
    say("draw seed %d, S %d, %d phase%s" % (args.seed, engines, phases, "s" if phases > 1 else ""))
    work_left = WORK_LIMITS[engines]
    for number in range(phases):
        work_left -= draw_phase(rng, engines, os.path.join(args.out, "p%d" % number), number, args.seed,
                                max(work_left, WORK_LIMITS[engines] // 4))
    write(os.path.join(args.out, "random.txt"), ["phases %x" % phases])
    say("vectors written to %s" % args.out)


if __name__ == "__main__":
    main()
