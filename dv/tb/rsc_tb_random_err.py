#!/usr/bin/env python3
"""Random job sequences with errors, aborts and commits mixed in, every expected value from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import channel, crc, encoder, qpp  # noqa: E402
from rsc_model.decoder import decode  # noqa: E402
from rsc_model.trellis import edge_value, renumber  # noqa: E402
from rsc_tb_common import BUILDS, MARKER, write  # noqa: E402
from rsc_tb_random import (CLOSING_SYMBOLS, ES_N0_MIN, OP_DECODE, OP_ENCODE, PREAMBLE, SLOTS, WORK_LIMITS,  # noqa: E402
                           decode_work, draw_inner, draw_outer, draw_slot, draw_stream, shuffle_table, slot_text)

# Faults of one job, as numbered in jobs.txt
FAULT_NONE = 0
FAULT_ABORT = 1
FAULT_ABORT_QUEUED = 2
FAULT_DESC = 3
FAULT_BUS_DESC = 4
FAULT_BUS_READ = 5
FAULT_BUS_WRITE = 6
FAULT_BUS_CPL = 7
FAULT_ABORT_IDLE = 8

FAULT_NAMES = {FAULT_NONE: "none", FAULT_ABORT: "abort", FAULT_ABORT_QUEUED: "abort while queued",
               FAULT_DESC: "descriptor error", FAULT_BUS_DESC: "error response on the descriptor read",
               FAULT_BUS_READ: "error response on a data read", FAULT_BUS_WRITE: "error response on a data write",
               FAULT_BUS_CPL: "error response on the completion write",
               FAULT_ABORT_IDLE: "ABORT write without VALID or naming the job before"}

# Descriptor checks of the error log
DESC_OPCODE = 1
DESC_SLOT = 2
DESC_S_DIVIDES_N = 3
DESC_MAX_ITER = 4
DESC_ALIGN = 7
DESC_FRAME = 8

# Descriptor checks drawn on one job, at most
DESC_FAULTS_MAX = 3

RESP_SLVERR = 2
RESP_DECERR = 3

# DECODE jobs whose frame depends on when an abort lands, at most this many a phase
UNCERTAIN_MAX = 2

# Roles of the slots that no job of the phase uses: left uncommitted, committed with K below the minimum, or
# committed legal with S not dividing N
SPARE_ROLES = ("uncommitted", "invalid", "odd")

# Memory at or under this latency with every handshake ready counts as answering within 40 cycles
FAST_LATENCY = 36


def say(text):
    print("random_err: " + text, flush=True)


def odd_slot(engines):
    """A legal slot at rate 2/3 whose N is not a multiple of S."""
    period, mask = qpp.RATES["2/3"]
    for k in range(qpp.K_MIN + 2, qpp.K_MAX):
        slot = qpp.Slot(k=k, period=period, mask=mask, crc_len=16, crc_poly=crc.POLY_DEFAULT[16], f1=1, f2=0)
        if slot.n % engines:
            assert slot.legal()
            return slot
    raise RuntimeError("no slot with S not dividing N")


def invalid_slot():
    """K under the minimum, so the commit leaves the slot not valid."""
    return qpp.Slot(k=32, period=1, mask=0x3, crc_len=0, f1=1, f2=0)


def draw_memory(rng):
    """Latency and handshake rates of the memory and the modulator for one group."""
    if rng.random() < 0.4:
        latency = int(rng.integers(0, FAST_LATENCY + 1))
        return [latency, latency, 100, 100, 100]
    return [int(rng.integers(0, 160)), int(rng.integers(0, 160)), int(rng.integers(30, 101)),
            int(rng.integers(30, 101)), int(rng.integers(40, 101))]


def draw_desc(rng, job, rx_slot, used, spare):
    """Failing descriptor fields of one job and the check the error log names.

    The lowest failing check is named. A DECODE job on a committed slot other than the receive slot passes checks 1
    to 7 and fails check 8 on its frame record, which it then releases.
    """
    decode_job = job["opcode"] == OP_DECODE
    spare_faults = [("slot", s) for s, role in spare.items() if role != "odd"]
    spare_faults += [("odd", s) for s, role in spare.items() if role == "odd"]
    other_slots = [("frame", s) for s in used if s != rx_slot] if decode_job else []
    if other_slots and rng.random() < 0.5:
        kind, slot = other_slots[int(rng.integers(0, len(other_slots)))]
        job["slot_field"] = int(slot)
        return [DESC_FRAME, 0, 0]
    groups = ["opcode", "align"] + (["max_iter"] if decode_job else [])
    if spare_faults or other_slots:
        groups.append("slot")
    weights = np.array([3.0 if g == "slot" else 1.0 for g in groups])
    count = min(len(groups), int(rng.choice([1, 2, DESC_FAULTS_MAX], p=[0.6, 0.3, 0.1])))
    chosen = [str(g) for g in rng.choice(groups, count, replace=False, p=weights / weights.sum())]
    codes = []
    if "opcode" in chosen:
        job["opcode_field"] = int(rng.choice([0x00] + list(range(0x03, 0x100))))
        codes.append(DESC_OPCODE)
    if "slot" in chosen:
        pool = other_slots if other_slots and (not spare_faults or rng.random() < 0.5) else spare_faults
        kind, slot = pool[int(rng.integers(0, len(pool)))]
        job["slot_field"] = int(slot)
        codes.append({"slot": DESC_SLOT, "odd": DESC_S_DIVIDES_N, "frame": DESC_FRAME}[kind])
    if "max_iter" in chosen:
        job["max_iter"] = 0 if rng.random() < 0.4 else int(rng.integers(17, 32))
        codes.append(DESC_MAX_ITER)
    align = [0, 0]
    if "align" in chosen:
        # Mostly the address the job uses, sometimes the other, which must be aligned as well
        other = rng.random() < 0.2
        align = [int(other) if decode_job else int(not other), int(rng.integers(1, 8))]
        codes.append(DESC_ALIGN)
    return [min(codes)] + align


def draw_fault(rng, job, rx_slot, used, spare, words, uncertain):
    """Fault of one job and its three parameters, and how the job takes a frame: 0 never, 1 always, 2 maybe."""
    decode_job = job["opcode"] == OP_DECODE
    kinds = [FAULT_NONE, FAULT_ABORT, FAULT_ABORT_QUEUED, FAULT_ABORT_IDLE, FAULT_DESC, FAULT_BUS_DESC,
             FAULT_BUS_WRITE if decode_job else FAULT_BUS_READ, FAULT_BUS_CPL]
    if decode_job:
        weights = [0.22, 0.16, 0.07, 0.05, 0.20, 0.08, 0.12, 0.10]
    else:
        weights = [0.28, 0.16, 0.07, 0.05, 0.14, 0.08, 0.12, 0.10]
    while True:
        fault = int(rng.choice(kinds, p=weights))
        if decode_job and fault in (FAULT_ABORT, FAULT_ABORT_QUEUED) and uncertain >= UNCERTAIN_MAX:
            continue
        break
    params = [0, 0, 0]
    if fault == FAULT_DESC:
        params = draw_desc(rng, job, rx_slot, used, spare)
    elif fault == FAULT_ABORT_QUEUED:
        params[0] = int(rng.integers(0, 200))
    elif fault == FAULT_ABORT_IDLE:
        params[1] = int(rng.integers(0, 2))
    elif fault in (FAULT_BUS_DESC, FAULT_BUS_CPL):
        params[0] = int(rng.choice([RESP_SLVERR, RESP_DECERR]))
    elif fault in (FAULT_BUS_READ, FAULT_BUS_WRITE):
        params[0] = int(rng.choice([RESP_SLVERR, RESP_DECERR]))
        params[1] = int(rng.integers(0, words))
        params[2] = 1 if fault == FAULT_BUS_READ or rng.random() < 0.6 else int(rng.integers(2, 5))
    if not decode_job:
        takes = 0
    elif fault == FAULT_DESC:
        takes = int(params[0] == DESC_FRAME)
    elif fault == FAULT_BUS_DESC:
        takes = 0
    elif fault in (FAULT_ABORT, FAULT_ABORT_QUEUED):
        takes = 2
    else:
        takes = 1
    return fault, params, takes


def corrected_counts(rx, outer, inner, llr, engines, max_iter):
    """corrected_bits after each inner half of the frames, decoded to max_iter without stopping."""
    result = decode(rx, outer, inner, llr, engines, max_iter, keep_iterations=True)
    hard = (np.asarray(llr, dtype=np.int64) < 0).astype(np.uint8)
    counts = np.zeros((len(llr), max_iter), dtype=np.int64)
    for number, record in enumerate(result.per_iteration):
        counts[record["frames"], number] = np.sum(record["z_hat"] != hard[record["frames"]], axis=1)
    return counts


def draw_phase(rng, engines, folder, number, draw_seed, work_left):
    """Draw one configuration, its jobs and their faults, write the vectors and expected results, return the work."""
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

    # Slots of the jobs, the receive slot first, and a role for every other slot
    slots = {}
    rates = {}
    used = sorted(int(s) for s in rng.choice(SLOTS, int(rng.integers(1, SLOTS)), replace=False))
    rx_slot = int(rng.choice(used))
    for s in [rx_slot] + [s for s in used if s != rx_slot]:
        slots[s], rates[s] = draw_slot(rng, engines, False, draw_seed + 7 * s + 31 * number)
        say("phase %d: slot %d%s: %s" % (number, s, " (receive)" if s == rx_slot else "",
                                          slot_text(slots[s], rates[s])))
    rx = slots[rx_slot]
    spare = {}
    for s in range(SLOTS):
        if s not in used:
            spare[s] = str(rng.choice(SPARE_ROLES))
            say("phase %d: slot %d is spare, %s" % (number, s, spare[s]))

    # Receive path: channels, weights and one event on one channel
    enable_a, enable_b = [(1, 1), (1, 0), (0, 1)][int(rng.choice(3, p=[0.5, 0.25, 0.25]))]
    weight_a = int(rng.integers(4, 16)) if enable_a else int(rng.integers(0, 16))
    weight_b = int(rng.integers(4, 16)) if enable_b else int(rng.integers(0, 16))
    peak = 64 * (weight_a * enable_a + weight_b * enable_b)
    event = str(rng.choice(["none", "slip", "invert"], p=[0.6, 0.2, 0.2]))
    event_channel = int(rng.integers(0, 2))
    gap_a = int(rng.choice([0, 5, 10, 30]))
    gap_b = int(rng.choice([0, 5, 10, 30]))
    say("phase %d: channels A %d B %d, weights %d and %d, gaps %d%% and %d%%" %
        (number, enable_a, enable_b, weight_a, weight_b, gap_a, gap_b))

    # Jobs and their faults, in groups posted back to back
    sq_log2 = int(rng.integers(2, 5))
    cq_log2 = int(rng.integers(2, 5))
    group_max = min(3, (1 << min(sq_log2, cq_log2)) - 1)
    count = int(rng.integers(3, 9))
    jobs = []
    work = PREAMBLE * decode_work(rx, engines, 1)
    uncertain = 0
    for _ in range(count):
        if rng.random() < 0.55:
            max_iter = int(rng.integers(1, 9)) if rng.random() < 0.85 else int(rng.integers(9, 17))
            cost = decode_work(rx, engines, max_iter)
            if work + cost > work_left:
                max_iter = max(1, (work_left - work) * max_iter // cost)
                cost = decode_work(rx, engines, max_iter)
                if work + cost > work_left and jobs:
                    break
            job = dict(opcode=OP_DECODE, slot=rx_slot, max_iter=max_iter, stop=int(rng.integers(0, 4)))
            words = (rx.k - rx.crc_len + 63) // 64
            estimate = cost
        else:
            slot = int(rng.choice(used))
            job = dict(opcode=OP_ENCODE, slot=slot, max_iter=int(rng.integers(0, 32)), stop=int(rng.integers(0, 4)))
            words = (slots[slot].k - slots[slot].crc_len + 63) // 64
            cost = slots[slot].n + 64
            estimate = 2 * cost + 200
        work += cost
        job["fault"], job["params"], job["takes"] = draw_fault(rng, job, rx_slot, used, spare, words, uncertain)
        uncertain += job["takes"] == 2
        if job["fault"] in (FAULT_ABORT, FAULT_ABORT_IDLE):
            roll = rng.random()
            if roll < 0.3:
                job["params"][0] = int(rng.integers(0, 61))
            elif roll < 0.85:
                job["params"][0] = int(rng.integers(60, max(61, estimate)))
            else:
                job["params"][0] = int(rng.integers(estimate, estimate * 3 // 2 + 1))
        jobs.append(job)

    # Groups, with the memory settings and a slot commit drawn for each
    group = 0
    commit_slots = [s for s in used if s != rx_slot] + [s for s, role in spare.items() if role != "uncommitted"]
    for index, job in enumerate(jobs):
        job["memory"] = draw_memory(rng) if group == 0 else [-1] * 5
        group += 1
        last = index == len(jobs) - 1
        job["group_end"] = int(last or group >= group_max or rng.random() < 0.4)
        job["gap"] = int(rng.choice([0, 50, 500, 3000])) if job["group_end"] else 0
        if job["group_end"]:
            group = 0
        job["commit"] = [-1, 0]
        if commit_slots and rng.random() < 0.3:
            job["commit"] = [int(rng.choice(commit_slots)), int(rng.integers(0, 4000))]

    # Frames each DECODE job may take
    always = 0
    maybe = 0
    for job in jobs:
        job["frames"] = [always, always + maybe] if job["opcode"] == OP_DECODE and job["takes"] else [-1, -1]
        always += job["takes"] == 1
        maybe += job["takes"] == 2
    frames = always + maybe
    say("phase %d: rings of %d and %d entries, %d jobs, %d frames on the receive path" %
        (number, 1 << sq_log2, 1 << cq_log2, len(jobs), frames))

    # Event position: a frame, and for a slip a position inside its payload
    event_frame = int(rng.integers(0, frames)) if frames and event != "none" else -1
    if event_frame < 0:
        event = "none"
    frame_len = 64 + rx.n
    slip_offset = int(rng.integers(64 + 16, frame_len - 16)) if event == "slip" else 0
    slip_shift = int(rng.choice([-1, 1])) * int(rng.integers(1, 8)) if event == "slip" else 0
    if event == "slip":
        say("phase %d: channel %s slips by %d at symbol %d of frame %d" %
            (number, "AB"[event_channel], slip_shift, slip_offset, event_frame))
    elif event == "invert":
        say("phase %d: channel %s inverted from frame %d on" % (number, "AB"[event_channel], event_frame))

    data, ebn0, erasure, erased_a, erased_b, seen, frame_inverted = draw_stream(
        rng, folder, rx, outer, inner, frames, (enable_a, enable_b), (event, event_channel, event_frame),
        draw_seed, number)

    # Tables and settings for the testbench, in hex
    items = [("nu_outer", outer_nu), ("nu_inner", inner_nu), ("rx_slot", rx_slot), ("enable_a", enable_a),
             ("enable_b", enable_b), ("weight_a", weight_a), ("weight_b", weight_b), ("gap_a", gap_a),
             ("gap_b", gap_b), ("marker_hi", MARKER >> 32), ("marker_lo", MARKER & 0xffffffff),
             ("acquire", int(0.6 * peak)), ("track", int(0.5 * peak)), ("misses", 3), ("sq_log2", sq_log2),
             ("cq_log2", cq_log2), ("jobs", len(jobs)), ("frames", frames), ("preamble", PREAMBLE),
             ("frame_len", frame_len), ("fast_latency", FAST_LATENCY)]
    if event == "slip":
        items += [("slip_channel", event_channel), ("slip_frame", event_frame), ("slip_offset", slip_offset),
                  ("slip_shift_biased", slip_shift + 16)]
    if event == "invert":
        items += [("invert_channel", event_channel), ("invert_frame", event_frame)]
    settings = dict(slots)
    for s, role in spare.items():
        items.append(("spare%d" % s, SPARE_ROLES.index(role)))
        if role != "uncommitted":
            settings[s] = odd_slot(engines) if role == "odd" else invalid_slot()
    for s, slot in sorted(settings.items()):
        items += [("slot%d_k" % s, slot.k), ("slot%d_period" % s, slot.period), ("slot%d_mask" % s, slot.mask),
                  ("slot%d_f1" % s, slot.f1), ("slot%d_f2" % s, slot.f2),
                  ("slot%d_crc_len" % s, qpp.CRC_CODES[slot.crc_len]), ("slot%d_crc_poly" % s, slot.crc_poly),
                  ("slot%d_scale" % s, slot.scale), ("slot%d_rule" % s, slot.algorithm),
                  ("slot%d_n" % s, slot.n)]
    write(os.path.join(folder, "case.txt"), ["%s %x" % item for item in items])
    write(os.path.join(folder, "outer.hex"), ["%03x" % edge_value(*row) for row in outer_rows])
    write(os.path.join(folder, "inner.hex"), ["%03x" % edge_value(*row) for row in inner_rows])

    # Expected results of every job, a DECODE job's for each frame it may take
    lines = []
    for j, job in enumerate(jobs):
        text = "phase %d job %d: %s slot %d max_iter %d stop %d, %s" % (
            number, j, "DECODE" if job["opcode"] == OP_DECODE else "ENCODE", job["slot"], job["max_iter"],
            job["stop"], FAULT_NAMES[job["fault"]])
        if job["fault"] == FAULT_DESC:
            text += " naming check %d (opcode 0x%02x, slot %d, max_iter %d, address offset %d on %s)" % (
                job["params"][0], job.get("opcode_field", job["opcode"]), job.get("slot_field", job["slot"]),
                job["max_iter"], job["params"][2], ("out_addr", "in_addr")[job["params"][1]])
        elif job["fault"] != FAULT_NONE:
            text += " %s" % job["params"]
        if job["memory"][0] >= 0:
            text += ", group memory latency %d/%d ready %d%% valid %d%% modulator %d%%" % tuple(job["memory"])
        if job["commit"][0] >= 0:
            text += ", slot %d committed %d cycles into the group" % tuple(job["commit"])
        if job["opcode"] == OP_DECODE and job["fault"] == FAULT_DESC and job["frames"][0] >= 0:
            text += "; releases frame %d" % job["frames"][0]
        elif job["opcode"] == OP_DECODE and job["frames"][0] >= 0:
            first, last = job["frames"]
            candidates = list(range(first, last + 1))
            llr = []
            for f in candidates:
                row = PREAMBLE + f
                value = channel.combine(seen[0][row, 64:], seen[1][row, 64:], weight_a, weight_b,
                                        erased_a[row, 64:], erased_b[row, 64:], bool(enable_a), bool(enable_b))
                llr.append(-value if frame_inverted[row] else value)
            result = decode(rx, outer, inner, np.array(llr), engines, job["max_iter"], bool(job["stop"] & 1),
                            bool(job["stop"] & 2))
            # Count corrected bits after every inner half where the job may stop early
            counts = np.zeros((len(candidates), 0), dtype=np.int64)
            if job["fault"] in (FAULT_ABORT, FAULT_ABORT_QUEUED, FAULT_BUS_WRITE):
                counts = corrected_counts(rx, outer, inner, np.array(llr), engines, job["max_iter"])
                for c in range(len(candidates)):
                    assert counts[c, result.iters_used[c] - 1] == result.corrected_bits[c]
            for c, f in enumerate(candidates):
                check = int(not (event == "slip" and f == event_frame))
                row = PREAMBLE + f
                words = crc.pack_words(result.decisions[c:c + 1, :rx.k - rx.crc_len])[0]
                write(os.path.join(folder, "job%d_frame%d.hex" % (j, f)), ["%016x" % int(w) for w in words])
                write(os.path.join(folder, "job%d_frame%d.txt" % (j, f)),
                      ["%d %d %d %d %d" % (check, int(result.status[c]), int(result.iters_used[c]),
                                           int(result.corrected_bits[c]), int(frame_inverted[row])),
                       " ".join("%d" % v for v in counts[c])])
                errors = int(np.sum(result.decisions[c, :rx.k - rx.crc_len] != data[row]))
                text += "; frame %d at Eb/N0 %.2f dB%s: model status %d, %d iterations, %d corrected, %d bit errors" % (
                    f, ebn0[row], "" if check else " (slipped)", int(result.status[c]), int(result.iters_used[c]),
                    int(result.corrected_bits[c]), errors)
        elif job["opcode"] == OP_ENCODE:
            slot = slots[job["slot"]]
            source = rng.integers(0, 2, (1, slot.k - slot.crc_len)).astype(np.uint8)
            bits = encoder.frame_bits(encoder.encode(slot, outer, inner, source)["z"], MARKER)[0]
            write(os.path.join(folder, "source%d.hex" % j), ["%016x" % int(w) for w in crc.pack_words(source)[0]])
            write(os.path.join(folder, "frame%d.txt" % j), ["%d" % b for b in bits])
            text += "; model frame of %d bits" % len(bits)
        fields = [job.get("opcode_field", job["opcode"]), job.get("slot_field", job["slot"]), job["max_iter"],
                  job["stop"], job["group_end"], job["gap"], job["fault"]]
        fields += job["params"] + job["frames"] + job["memory"] + job["commit"] + [job["opcode"]]
        lines.append(" ".join("%d" % v for v in fields))
        say(text)
    write(os.path.join(folder, "jobs.txt"), lines)
    return work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("seed", type=int, help="draw seed, the run's SEED plus the test's offset")
    parser.add_argument("out")
    args = parser.parse_args()
    engines = BUILDS[args.build]
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng([args.seed, engines, 0xE44])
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
