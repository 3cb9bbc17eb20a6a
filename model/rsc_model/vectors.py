# Test vector writer for the testbenches

import argparse
import os
import re
import sys

import numpy as np

from . import channel, codes, crc, encoder, qpp
from .decoder import decode
from .map_siso import MAX_LOG_MAP, run_stream
from .siso import DEPTH, StepEngine
from .trellis import edge_fields, edge_value, renumber

BUILDS = {"large": 8, "small": 2}
STATUS_NAMES = {0: "OK", 1: "CRC_FAIL"}


def split_list(text):
    """Split an option list at commas or plus signs (plus survives comma-joined command lines)."""
    return [item for item in re.split(r"[,+]", text or "") if item]


def progress(message):
    print(message, flush=True)


def write_lines(path, values, fmt="%d"):
    with open(path, "w") as handle:
        for value in values:
            handle.write((fmt % value) + "\n")


def write_cfg(path, items):
    with open(path, "w") as handle:
        for key, value in items:
            if isinstance(value, (list, tuple, np.ndarray)):
                value = ",".join(str(int(v)) for v in value)
            handle.write("%s=%s\n" % (key, value))


def edge_list(name):
    rows, nu, _ = codes.table(name)
    return ",".join("0x%03x" % edge_value(*row) for row in rows)


# SISO engine vectors

def siso_inputs(profile, mode, trellis, steps, rng):
    if profile == "random":
        return rng.integers(-31, 32, steps), rng.integers(-31, 32, steps)
    if profile == "maxmag":
        return 31 * rng.choice([-1, 1], steps), 31 * rng.choice([-1, 1], steps)
    if profile == "erasures":
        return np.zeros(steps, dtype=np.int64), np.zeros(steps, dtype=np.int64)
    if profile == "ties":
        return rng.choice([-1, 0, 0, 1], steps), rng.choice([-1, 0, 0, 1], steps)
    if profile == "codeword":
        next_state, out, _, _ = trellis.encoder_tables()
        state = 0
        bits_a = np.zeros(steps, dtype=np.int64)
        bits_b = np.zeros(steps, dtype=np.int64)
        for s in range(steps):
            u = int(rng.integers(0, 2))
            c = int(out[state, u])
            bits_a[s] = u if mode == "inner" else (c >> 1) & 1
            bits_b[s] = c & 1
            state = next_state[state, u]
        noisy_a = channel.modulate(bits_a) * rng.uniform(0.0, 1.0, steps) + 0.6 * rng.standard_normal(steps)
        noisy_b = channel.awgn(channel.modulate(bits_b), 1.0, 0.5, rng)
        return (np.clip(channel.quantise(noisy_a), -31, 31), np.clip(channel.quantise(noisy_b), -31, 31))
    raise ValueError("unknown profile %s" % profile)


def cmd_siso(args):
    name = args.code or codes.default_code(args.mode, args.nu)
    rows, nu, is_inner = codes.table(name)
    if args.nu is not None and args.nu != nu:
        sys.exit("code %s has nu %d, not %d" % (name, nu, args.nu))
    if is_inner != (args.mode == "inner"):
        sys.exit("code %s is not an %s code" % (name, args.mode))
    trellis = codes.trellis(name)
    rng = np.random.default_rng(args.seed)
    algorithm = qpp.ALGORITHMS[args.algorithm]
    lines = []
    expected = []
    progress("siso: %s code %s, %d window(s) of %d steps, profile %s" %
             (args.mode, name, args.windows, args.steps, args.profile))
    for window in range(args.windows):
        a, b = siso_inputs(args.profile, args.mode, trellis, args.steps, rng)
        if algorithm == MAX_LOG_MAP:
            expected.extend(map_window(trellis, args, a, b, window * args.steps))
        for k in range(args.steps):
            last = int(args.last and k == args.steps - 1)
            while k and rng.random() < args.bubbles:
                lines.append((0, 0, 0, 0, 0, 0, 0))
            lines.append((1, int(k == 0), args.known, last, 0, int(a[k]), int(b[k])))
        if args.last:
            lines.extend([(0, 0, 0, 0, 1, 0, 0)] * (DEPTH - 1))
    if algorithm != MAX_LOG_MAP:
        engine = StepEngine(trellis, args.mode, algorithm, args.scale)
        for line in lines:
            expected.extend(engine.clock(*line))
    os.makedirs(args.out, exist_ok=True)
    write_cfg(os.path.join(args.out, "cfg.txt"), [
        ("mode", args.mode), ("mode_bit", int(args.mode == "outer")), ("code", name), ("nu", nu),
        ("rule", args.algorithm), ("rule_bit", algorithm), ("scale", args.scale),
        ("trellis", "0x" + trellis.packed_hex()), ("edges", edge_list(name)),
        ("steps", args.steps), ("windows", args.windows), ("bubbles", args.bubbles), ("known", args.known), ("last", args.last),
        ("profile", args.profile), ("seed", args.seed), ("lines", len(lines)), ("outputs", len(expected))])
    write_lines(os.path.join(args.out, "steps.txt"), lines, "%d %d %d %d %d %d %d")
    write_lines(os.path.join(args.out, "expected.txt"), expected, "%d %d %d %d %d %d")
    progress("siso: wrote %d step lines and %d outputs to %s" % (len(lines), len(expected), args.out))


def map_window(trellis, args, a, b, offset):
    """Outputs of the max-log-MAP engine over one window, a stream that ends at its last step."""
    terminated = bool(args.last) and args.mode == "outer"
    result = run_stream(trellis, args.mode, args.scale, a[None], b[None], args.steps, bool(args.known), terminated)
    return [(offset + s,) + tuple(int(result[name][0, s]) for name in ("hm", "hc1", "hc0", "ext_a", "ext_b"))
            for s in range(args.steps)]


# Slot and trellis derivations

def slot_items(slot, engines):
    derived = qpp.derive(slot, engines)
    items = [("k", slot.k), ("punct_period", slot.period), ("punct_mask", "0x%04x" % slot.mask),
             ("qpp_f1", slot.f1), ("qpp_f2", slot.f2), ("crc_len", slot.crc_len),
             ("crc_len_code", qpp.CRC_CODES[slot.crc_len]), ("crc_poly", "0x%08x" % slot.crc_poly),
             ("scale", slot.scale), ("rule", slot.algorithm), ("s", engines)]
    for key in ("valid", "s_divides_n", "n", "w", "enc_delta0", "enc_dd", "qpp_bank_pi", "qpp_off_pi",
                "qpp_bank_delta", "qpp_off_delta", "qpp_bank_dd", "qpp_off_dd", "rd_step", "rd_phase",
                "own_step"):
        items.append((key, derived[key]))
    items.append(("crc_cols", ",".join("0x%08x" % v for v in derived["crc_cols"])))
    return items


def slot_from_args(args):
    crc_len = qpp.CRC_LENGTHS[args.crc]
    if args.period is not None:
        slot = qpp.Slot(k=args.k, period=args.period, mask=int(args.mask, 0), crc_len=crc_len,
                        crc_poly=crc.POLY_DEFAULT.get(crc_len, 0), scale=args.scale,
                        algorithm=qpp.ALGORITHMS[args.algorithm])
    else:
        slot = qpp.slot_for(args.k, args.rate, crc_len, scale=args.scale, algorithm=qpp.ALGORITHMS[args.algorithm],
                                seed=args.seed)
    if args.poly is not None:
        slot.crc_poly = int(args.poly, 0)
    if args.f1 is not None:
        slot.f1 = args.f1
    if args.f2 is not None:
        slot.f2 = args.f2
    return slot


def cmd_slot(args):
    slot = slot_from_args(args)
    engines = BUILDS[args.build]
    os.makedirs(args.out, exist_ok=True)
    write_cfg(os.path.join(args.out, "cfg.txt"), slot_items(slot, engines))
    progress("slot: K %d N %d S %d written to %s" % (slot.k, slot.n, engines, args.out))


def cmd_trellis(args):
    if args.code:
        rows, nu, inner = codes.table(args.code)
    else:
        rows = [edge_fields(int(v, 0)) for v in split_list(args.edges)]
        nu, inner = args.nu, args.table == "inner"
    trellis = renumber(rows, nu, inner)
    os.makedirs(args.out, exist_ok=True)
    write_cfg(os.path.join(args.out, "cfg.txt"), [
        ("table", "inner" if inner else "outer"), ("nu", nu),
        ("edges", ",".join("0x%03x" % edge_value(*row) for row in rows)),
        ("valid", int(trellis.valid)), ("trellis", "0x" + trellis.packed_hex())]
        + ([("class", trellis.kind)] if trellis.general else []))
    progress("trellis: valid %d %s, written to %s" % (trellis.valid, trellis.reason or trellis.kind, args.out))


# Full decode vectors

def general_items(inner, result):
    """Configuration lines of a general inner code: its class and Phi_W at the states 2^k."""
    if not inner.general:
        return []
    return [("inner_class", inner.kind), ("phi_w", result.per_iteration[0]["phi"])]


def cmd_decode(args):
    engines = BUILDS[args.build]
    slot = slot_from_args(args)
    outer = codes.trellis(args.outer)
    inner = codes.trellis(args.inner)
    if slot.n % engines:
        sys.exit("S = %d does not divide N = %d" % (engines, slot.n))
    stops = set(split_list(args.stop)) - {"none"}
    rng = np.random.default_rng(args.seed)
    data = rng.integers(0, 2, (1, slot.k - slot.crc_len)).astype(np.uint8)
    progress("decode: K %d N %d rate %s build %s, Eb/N0 %.2f dB" % (slot.k, slot.n, args.rate, args.build, args.ebn0))
    enc = encoder.encode(slot, outer, inner, data)
    rate = (slot.k - slot.crc_len) / slot.n
    received = channel.awgn(channel.modulate(enc["z"]), args.ebn0, rate, rng)
    chan = channel.combine(channel.quantise(received), None, enable_b=False)
    if args.erase:
        chan[:] = 0
    if args.erase_range:
        first, length = (int(x) for x in args.erase_range.split(":"))
        chan[:, first:first + length] = 0
    result = decode(slot, outer, inner, chan, engines, args.max_iter, "crc" in stops, "stable" in stops,
                    keep_iterations=True)
    os.makedirs(args.out, exist_ok=True)
    derived = slot_items(slot, engines)
    write_cfg(os.path.join(args.out, "cfg.txt"), derived + [
        ("build", args.build), ("max_iter", args.max_iter), ("stop_mask", int("crc" in stops) | 2 * int("stable" in stops)),
        ("outer_code", args.outer), ("outer_nu", outer.nu), ("outer_trellis", "0x" + outer.packed_hex()),
        ("outer_edges", edge_list(args.outer)), ("inner_code", args.inner), ("inner_nu", inner.nu),
        ("inner_trellis", "0x" + inner.packed_hex()), ("inner_edges", edge_list(args.inner)),
        ("ebn0", args.ebn0), ("seed", args.seed), ("data_bits", slot.k - slot.crc_len)] + general_items(inner, result))
    write_lines(os.path.join(args.out, "data.txt"), data[0])
    write_lines(os.path.join(args.out, "data_words.txt"), crc.pack_words(data)[0], "%016x")
    write_lines(os.path.join(args.out, "info.txt"), enc["u"][0])
    write_lines(os.path.join(args.out, "code.txt"), enc["z"][0])
    write_lines(os.path.join(args.out, "chan.txt"), chan[0])
    if inner.general:
        first = result.per_iteration[0]
        write_lines(os.path.join(args.out, "e_first.txt"), first["e_first"][0])
        write_lines(os.path.join(args.out, "boundary.txt"),
                    ["%d %d %d" % row for row in zip(range(engines), first["ends"][0], first["starts"][0])], "%s")
    for number, record in enumerate(result.per_iteration, start=1):
        write_lines(os.path.join(args.out, "e_i2o_%d.txt" % number), record["e_i2o"][0])
        write_lines(os.path.join(args.out, "e_o2i_%d.txt" % number), record["e_o2i"][0])
        write_lines(os.path.join(args.out, "dec_%d.txt" % number), record["decisions"][0])
    final_data = result.decisions[:, :slot.k - slot.crc_len]
    write_lines(os.path.join(args.out, "out_words.txt"), crc.pack_words(final_data)[0], "%016x")
    errors = int(np.sum(final_data != data))
    write_cfg(os.path.join(args.out, "result.txt"), [
        ("iters_used", int(result.iters_used[0])), ("status", int(result.status[0])),
        ("status_name", STATUS_NAMES[int(result.status[0])]), ("corrected_bits", int(result.corrected_bits[0])),
        ("bit_errors", errors)])
    progress("decode: iters_used %d status %s corrected_bits %d bit errors %d" %
             (result.iters_used[0], STATUS_NAMES[int(result.status[0])], result.corrected_bits[0], errors))


# Top-level frame streams

def frame_list(text, frames):
    """Parse 'all', '' or a comma-separated list of frame numbers."""
    if not text:
        return set()
    if text == "all":
        return set(range(frames))
    return {int(x) for x in split_list(text)}


def slip_list(text):
    """Parse 'frame:offset,...' into a dict; the slip happens inside the frame before the given one."""
    result = {}
    for item in split_list(text):
        frame, offset = item.split(":")
        result[int(frame)] = int(offset)
    return result


def idle_symbols(count, sigma, rng, low):
    return np.clip(channel.quantise(sigma * rng.standard_normal(count)), low, 31)


def cmd_frame(args):
    engines = BUILDS[args.build]
    slot = slot_from_args(args)
    outer = codes.trellis(args.outer)
    inner = codes.trellis(args.inner)
    if slot.n % engines:
        sys.exit("S = %d does not divide N = %d" % (engines, slot.n))
    rng = np.random.default_rng(args.seed)
    frames = args.frames
    n = slot.n
    marker = int(args.marker, 16)
    rate = (slot.k - slot.crc_len) / n
    data = rng.integers(0, 2, (frames, slot.k - slot.crc_len)).astype(np.uint8)
    enc = encoder.encode(slot, outer, inner, data)
    bits = encoder.frame_bits(enc["z"], marker)
    progress("frame: %d frames, K %d N %d, build %s" % (frames, slot.k, n, args.build))

    # build each channel stream with its own noise, inversions and slips
    streams = {}
    damaged = set()
    for name, ebn0, invert_text, slip_text, erase_text in (
            ("a", args.ebn0_a, args.invert_a, args.slip_a, args.erase_a),
            ("b", args.ebn0_b, args.invert_b, args.slip_b, args.erase_b)):
        inverted = frame_list(invert_text, frames)
        slips = slip_list(slip_text)
        sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (ebn0 / 10.0) * rate))
        symbols = list(idle_symbols(args.gap, sigma, rng, args.sym_min))
        starts = []
        aligned = []
        for f in range(frames):
            received = channel.awgn(channel.modulate(bits[f]), ebn0, rate, rng)
            if f in inverted:
                received = -received
            frame = np.clip(channel.quantise(received), args.sym_min, 31)
            aligned.append(frame.copy())
            stream_frame = list(frame)
            if f + 1 in slips:
                offset = slips[f + 1]
                cut = 64 + n // 2
                if offset > 0:
                    stream_frame[cut:cut] = list(idle_symbols(offset, sigma, rng, args.sym_min))
                else:
                    del stream_frame[cut:cut - offset]
                damaged.add(f)
            starts.append(len(symbols))
            symbols.extend(stream_frame)
        symbols.extend(idle_symbols(args.tail, sigma, rng, args.sym_min))
        symbols = np.array(symbols, dtype=np.int64)
        erased = np.zeros(len(symbols), dtype=bool)
        if erase_text.startswith("burst:"):
            _, first, length = erase_text.split(":")
            erased[int(first):int(first) + int(length)] = True
        elif erase_text:
            erased = rng.random(len(symbols)) < float(erase_text)
        streams[name] = {"symbols": symbols, "erased": erased, "starts": starts, "aligned": aligned,
                         "inverted": inverted, "slips": slips}

    # combine aligned, polarity-corrected frames as the receive path must
    good = [f for f in range(frames) if f not in damaged]
    llr = np.zeros((len(good), n), dtype=np.int64)
    for row, f in enumerate(good):
        values = {}
        flags = {}
        for name in ("a", "b"):
            stream = streams[name]
            value = stream["aligned"][f][64:]
            if f in stream["inverted"]:
                value = channel.invert(value)
            values[name] = value
            start = stream["starts"][f] + 64
            flags[name] = stream["erased"][start:start + n]
        llr[row] = channel.combine(values["a"], values["b"], args.weight_a, args.weight_b, flags["a"], flags["b"],
                                   bool(args.en_a), bool(args.en_b))
    stops = set(split_list(args.stop)) - {"none"}
    result = decode(slot, outer, inner, llr, engines, args.max_iter, "crc" in stops, "stable" in stops)

    # write streams, per-frame expectations and configuration
    os.makedirs(args.out, exist_ok=True)
    for name in ("a", "b"):
        stream = streams[name]
        write_lines(os.path.join(args.out, "chan_%s.txt" % name),
                    zip(stream["symbols"], stream["erased"].astype(int)), "%d %d")
    records = []
    for f in range(frames):
        slip_a = streams["a"]["slips"].get(f, 0)
        slip_b = streams["b"]["slips"].get(f, 0)
        row = (f, streams["a"]["starts"][f], streams["b"]["starts"][f], int(f in damaged),
               int(f in streams["a"]["inverted"]), int(f in streams["b"]["inverted"]), slip_a, slip_b)
        write_lines(os.path.join(args.out, "data_words_%d.txt" % f), crc.pack_words(data[f:f + 1])[0], "%016x")
        write_lines(os.path.join(args.out, "code_%d.txt" % f), enc["z"][f])
        if f in damaged:
            records.append(row + (-1, -1, -1))
            continue
        index = good.index(f)
        decided = result.decisions[index:index + 1, :slot.k - slot.crc_len]
        write_lines(os.path.join(args.out, "llr_%d.txt" % f), llr[index])
        write_lines(os.path.join(args.out, "out_words_%d.txt" % f), crc.pack_words(decided)[0], "%016x")
        records.append(row + (int(result.iters_used[index]), int(result.status[index]),
                              int(result.corrected_bits[index])))
    write_lines(os.path.join(args.out, "frames.txt"), records, "%d %d %d %d %d %d %d %d %d %d %d")
    write_cfg(os.path.join(args.out, "cfg.txt"), slot_items(slot, engines) + [
        ("build", args.build), ("max_iter", args.max_iter),
        ("stop_mask", int("crc" in stops) | 2 * int("stable" in stops)),
        ("outer_code", args.outer), ("outer_nu", outer.nu), ("outer_trellis", "0x" + outer.packed_hex()),
        ("outer_edges", edge_list(args.outer)), ("inner_code", args.inner), ("inner_nu", inner.nu),
        ("inner_trellis", "0x" + inner.packed_hex()), ("inner_edges", edge_list(args.inner)),
        ("marker", "0x%016x" % marker), ("frames", frames), ("gap", args.gap), ("tail", args.tail),
        ("en_a", args.en_a), ("en_b", args.en_b), ("weight_a", args.weight_a), ("weight_b", args.weight_b),
        ("ebn0_a", args.ebn0_a), ("ebn0_b", args.ebn0_b), ("invert_a", args.invert_a or "-"),
        ("invert_b", args.invert_b or "-"), ("slip_a", args.slip_a or "-"), ("slip_b", args.slip_b or "-"),
        ("erase_a", args.erase_a or "-"), ("erase_b", args.erase_b or "-"), ("sym_min", args.sym_min),
        ("seed", args.seed), ("symbols_a", len(streams["a"]["symbols"])), ("symbols_b", len(streams["b"]["symbols"]))])
    for record in records:
        progress("frame %d: start %d/%d damaged %d iters %d status %d corrected %d" %
                 (record[0], record[1], record[2], record[3], record[8], record[9], record[10]))


def add_slot_args(parser):
    parser.add_argument("--k", type=int, default=256)
    parser.add_argument("--rate", choices=sorted(qpp.RATES), default="1/2")
    parser.add_argument("--period", type=int, default=None)
    parser.add_argument("--mask", default=None)
    parser.add_argument("--f1", type=int, default=None)
    parser.add_argument("--f2", type=int, default=None)
    parser.add_argument("--crc", choices=sorted(qpp.CRC_LENGTHS), default="16")
    parser.add_argument("--poly", default=None)
    parser.add_argument("--scale", type=int, default=12)
    parser.add_argument("--algorithm", "--rule", choices=sorted(qpp.ALGORITHMS), default="hagenauer")
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m rsc_model.vectors")
    sub = parser.add_subparsers(dest="command", required=True)

    p = sub.add_parser("siso")
    p.add_argument("--mode", choices=["inner", "outer"], required=True)
    p.add_argument("--nu", type=int, default=None)
    p.add_argument("--code", default=None)
    p.add_argument("--algorithm", "--rule", choices=sorted(qpp.ALGORITHMS), default="hagenauer")
    p.add_argument("--scale", type=int, default=12)
    p.add_argument("--steps", type=int, default=100)
    p.add_argument("--windows", type=int, default=1)
    p.add_argument("--bubbles", type=float, default=0.0, help="probability of an idle clock before a step")
    p.add_argument("--known", type=int, choices=[0, 1], default=1)
    p.add_argument("--last", type=int, choices=[0, 1], default=1)
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--profile", choices=["random", "maxmag", "erasures", "ties", "codeword"], default="random")
    p.add_argument("--out", required=True)
    p.set_defaults(func=cmd_siso)

    p = sub.add_parser("decode")
    add_slot_args(p)
    p.add_argument("--outer", default=codes.DEFAULT_OUTER)
    p.add_argument("--inner", default=codes.DEFAULT_INNER)
    p.add_argument("--ebn0", type=float, default=3.0)
    p.add_argument("--max-iter", type=int, default=8)
    p.add_argument("--stop", default="crc,stable")
    p.add_argument("--erase", action="store_true")
    p.add_argument("--erase-range", default="", help="first:length of channel LLRs set to 0")
    p.set_defaults(func=cmd_decode)

    p = sub.add_parser("frame")
    add_slot_args(p)
    p.add_argument("--outer", default=codes.DEFAULT_OUTER)
    p.add_argument("--inner", default=codes.DEFAULT_INNER)
    p.add_argument("--frames", type=int, default=4)
    p.add_argument("--gap", type=int, default=100)
    p.add_argument("--tail", type=int, default=200)
    p.add_argument("--marker", default="%016x" % encoder.MARKER_DEFAULT)
    p.add_argument("--max-iter", type=int, default=8)
    p.add_argument("--stop", default="crc,stable")
    p.add_argument("--en-a", type=int, choices=[0, 1], default=1)
    p.add_argument("--en-b", type=int, choices=[0, 1], default=1)
    p.add_argument("--weight-a", type=int, default=8)
    p.add_argument("--weight-b", type=int, default=8)
    p.add_argument("--ebn0-a", type=float, default=3.0)
    p.add_argument("--ebn0-b", type=float, default=3.0)
    p.add_argument("--invert-a", default="")
    p.add_argument("--invert-b", default="")
    p.add_argument("--slip-a", default="")
    p.add_argument("--slip-b", default="")
    p.add_argument("--erase-a", default="")
    p.add_argument("--erase-b", default="")
    p.add_argument("--sym-min", type=int, choices=[-32, -31], default=-31)
    p.set_defaults(func=cmd_frame)

    p = sub.add_parser("slot")
    add_slot_args(p)
    p.set_defaults(func=cmd_slot)

    p = sub.add_parser("trellis")
    p.add_argument("--code", default=None)
    p.add_argument("--edges", default=None)
    p.add_argument("--nu", type=int, default=2)
    p.add_argument("--table", choices=["outer", "inner"], default="outer")
    p.add_argument("--out", required=True)
    p.set_defaults(func=cmd_trellis)

    args = parser.parse_args(argv)
    if args.command == "siso" and args.code is None and args.nu is None:
        parser.error("siso needs --code or --nu")
    args.func(args)


if __name__ == "__main__":
    main()
