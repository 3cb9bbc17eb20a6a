#!/usr/bin/env python3
"""Receive path test streams"""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "model"))

from rsc_model import channel  # noqa: E402
from rsc_model.encoder import MARKER_DEFAULT, marker_bits  # noqa: E402

BUILDS = {"large": 8, "small": 2}
MARKER_LEN = 64
PREAMBLE = 200
TAIL = 300
RATE = 0.5

# Operating point of the slip trials: the Eb/N0 at which the fixed-point model's BER is 1e-4
# (K = 2,048, rate 1/2, make model)
SLIP_EBN0_DB = 2.02
SLIP_TRIALS = 1000

# Combined correlation of a noiseless marker at q_scale 8 and weights of 8, 64 symbols of 16
EXACT_MARKER_CORR = 1024

# Per-channel symbol step of a marker laid over its copy one symbol later
TIE_AMPLITUDE = 8

DEFAULTS = {
    "k": 64,
    "frames": 8,
    "ebn0": 4.0,
    "q_scale": 8.0,
    "erase": 0.0,
    "weights": (8, 8),
    "enable": (1, 1),
    "thr_acq": 640,
    "thr_track": 560,
    "thr_chan": 300,
    "fly_max": 3,
    "gap": (0, 0),
    "stalls": [],
    "slips": [],
    "invert_from": (None, None),
    "bad_markers": [],
    "tie_both": [],
    "tie_a": [],
    "parity": None,
    "consumer_delay": 0,
    "consumer_jitter": 0,
    "reset_frame": None,
    "trials": 0,
    "pause": 0,
    "slot": 1,
    "generation": 0x5A,
    # Cases of the stream model (see stream_records): receive slots as slot: (K, generation), changes of the
    # receive slot as (frame, new slot) in the middle of that frame, polarity toggles of both channels from the
    # first symbol of a frame's marker, and D zero symbols inserted in front of a frame's marker
    "model": "legacy",
    "slots": None,
    "changes": [],
    "invert_at": [],
    "late": [],
}

# Pairs between the end of the window that decides a marker and the accepted pair at which the decision is
# made: the deskew tap (94 after reset) and the correlator's adder tree (3)
DECISION_LAG = 97
# Distance in pairs that a receive configuration change keeps from every decision
CHANGE_MARGIN = 60

# Sizes of the late markers and the large slips, beyond the lock window of 8 up to one past the last size the
# fault report names
LOSS_SIZES = [9, 12, 16, 20, 21]


def case_params(name, rng):
    p = dict(DEFAULTS)
    if name == "rx_clean":
        p.update(k=512, frames=6, erase=0.02)
    elif name == "rx_weights":
        p.update(frames=6, q_scale=16.0, weights=(13, 6), erase=0.05, thr_acq=1300, thr_track=1100, thr_chan=700)
    elif name == "rx_single":
        p.update(frames=6, enable=(1, 0), weights=(8, 3), gap=(10, 30), thr_acq=320, thr_track=280)
    elif name == "rx_inverted":
        p.update(frames=6, invert_from=(0, 0))
    elif name == "rx_stall":
        p.update(frames=8, gap=(30, 20), stalls=[(0, 3, 30, 50), (1, 5, 10, 40), (0, 6, -20, 25)], pause=1)
    elif name == "rx_slip_both":
        p.update(frames=14, slips=[(2, "both", -3), (5, "both", 5), (8, "both", -7), (11, "both", 1)])
    elif name == "rx_slip_one":
        p.update(frames=17, slips=[(2, "b", -4), (5, "a", 6), (8, "b", 2), (11, "a", -7), (14, "b", -8)])
    elif name == "rx_invert_one":
        p.update(frames=8, invert_from=(None, 3))
    elif name == "rx_loss":
        p.update(frames=14, bad_markers=[2, 6, 7, 8])
    elif name == "rx_backpressure":
        p.update(frames=8, consumer_delay=1500, gap=(5, 5))
    elif name == "rx_swap":
        p.update(frames=12, consumer_delay=200, consumer_jitter=120)
    elif name == "rx_tie":
        p.update(frames=10, tie_both=[3, 6], tie_a=[4, 8])
    elif name == "rx_invert_exact":
        p.update(frames=8, invert_from=(None, 3), ebn0=40.0, thr_acq=EXACT_MARKER_CORR,
                 thr_track=EXACT_MARKER_CORR, thr_chan=EXACT_MARKER_CORR // 2)
    elif name == "rx_parity":
        p.update(frames=6, parity=(2, 5))
    elif name == "rx_reset":
        p.update(frames=8, reset_frame=3)
    elif name == "rx_early_flywheel":
        # Flywheel frames closed by an early marker: one after a single miss, one after two, and one at the
        # window's edge
        p.update(model="stream", frames=16, bad_markers=[3, 7, 8, 12],
                 slips=[(3, "both", -5), (8, "both", -8), (12, "both", -1)])
    elif name == "rx_early_invert":
        # Short frames whose closing marker starts an inverted stretch, a normal one again, and a flywheel frame
        # closed the same way
        p.update(model="stream", frames=16, invert_at=[3, 7, 11], bad_markers=[10],
                 slips=[(2, "both", -5), (6, "both", -3), (10, "both", -6), (13, "both", -2)])
    elif name == "rx_slot_change_long":
        # Receive slot changed in the middle of frame 3 to a slot of longer N, frame 3 sent 3 symbols short
        p.update(model="stream", frames=8, slot=0, slots={0: (288, 0x33), 1: (300, 0xC4)},
                 changes=[(3, 1)], slips=[(3, "both", -3, 3 * 584 // 4)])
    elif name == "rx_slot_change_short":
        # As rx_slot_change_long, to a slot of shorter N
        p.update(model="stream", frames=8, slot=0, slots={0: (288, 0x33), 1: (276, 0xC4)},
                 changes=[(3, 1)], slips=[(3, "both", -3, 3 * 584 // 4)])
    elif name == "rx_late_loss":
        # flywheel_max 1: a marker late by D misses the window, declares loss and is acquired by search
        p.update(model="stream", frames=18, fly_max=1, late=[(2 + 3 * i, d) for i, d in enumerate(LOSS_SIZES)])
    elif name == "rx_slip_loss":
        # flywheel_max 3: the stream gains or loses D symbols, three misses declare loss, search reacquires
        slips = []
        for i, d in enumerate(LOSS_SIZES):
            slips.append((2 + 12 * i, "both", d))
            slips.append((8 + 12 * i, "both", -d))
        p.update(model="stream", frames=12 * len(LOSS_SIZES) + 4, slips=slips)
    elif name == "sync_slip":
        p.update(frames=3 * SLIP_TRIALS, ebn0=SLIP_EBN0_DB, trials=SLIP_TRIALS)
        relative = 0
        slips = []
        for t in range(SLIP_TRIALS):
            frame = 3 * t + 1
            amount = int(rng.integers(1, 8))
            kind = ["both", "a", "b"][int(rng.integers(0, 3))]
            sign = 1 if rng.integers(0, 2) else -1
            if kind != "both":
                # Keep the skew between the channels within the deskew range
                step = sign * amount * (1 if kind == "a" else -1)
                if abs(relative + step) > 8:
                    sign = -sign
                    step = -step
                relative += step
            slips.append((frame, kind, sign * amount))
        p["slips"] = slips
    else:
        sys.exit("unknown case %s" % name)
    return p


class Stream:
    """Received symbols of one channel, each tagged with its transmit position (-1 when inserted)."""

    def __init__(self, symbols, erased):
        self.pos = np.arange(len(symbols))
        self.sym = np.asarray(symbols, dtype=np.int64)
        self.erased = np.asarray(erased, dtype=bool)
        self.inv = None

    def apply_slips(self, slips):
        pos, sym, erased = [], [], []
        last = 0
        for at, amount, noise in sorted(slips, key=lambda item: item[0]):
            pos.append(self.pos[last:at])
            sym.append(self.sym[last:at])
            erased.append(self.erased[last:at])
            if amount < 0:
                last = at - amount
            else:
                pos.append(np.full(amount, -1))
                sym.append(noise)
                erased.append(np.zeros(amount, dtype=bool))
                last = at
        pos.append(self.pos[last:])
        sym.append(self.sym[last:])
        erased.append(self.erased[last:])
        self.pos = np.concatenate(pos)
        self.sym = np.concatenate(sym)
        self.erased = np.concatenate(erased)

    def index_of(self, tx_pos):
        if self.inv is None:
            self.inv = np.full(int(self.pos.max()) + 1, -1)
            kept = np.nonzero(self.pos >= 0)[0]
            self.inv[self.pos[kept]] = kept
        index = int(self.inv[tx_pos])
        assert index >= 0, "transmit position %d was dropped" % tx_pos
        return index


def build(p, seed, out_dir, s):
    rng = np.random.default_rng(seed)
    frames = p["frames"]
    total_frames = frames + 1

    # Receive slots and the frame length of each transmitted frame: a frame is sent with the N of the slot that
    # is active when its marker is decided, and a change in the middle of a frame applies from the next marker
    slots = p["slots"] or {p["slot"]: (p["k"], p["generation"])}
    slot_n = {slot: 2 * (k_slot + 4) for slot, (k_slot, _) in slots.items()}
    for slot, n_slot in slot_n.items():
        if n_slot % s:
            sys.exit("N = %d of slot %d is not a multiple of S = %d" % (n_slot, slot, s))
    n = slot_n[p["slot"]]
    w = n // s
    change_to = dict(p["changes"])
    frame_slot = []
    current = p["slot"]
    for f in range(total_frames + 1):
        frame_slot.append(current)
        current = change_to.get(f, current)
    frame_n = [slot_n[slot] for slot in frame_slot]
    if p["model"] == "legacy" and len(set(frame_n)) != 1:
        sys.exit("the legacy model takes one N")

    # Transmit bits: preamble, frames and a closing marker with its frame
    marker = marker_bits(MARKER_DEFAULT)
    starts = [PREAMBLE]
    for f in range(total_frames):
        starts.append(starts[-1] + MARKER_LEN + frame_n[f])
    length = starts[total_frames] + TAIL
    bits = rng.integers(0, 2, length).astype(np.uint8)
    for f in range(total_frames + 1):
        if f in p["bad_markers"] or starts[f] + MARKER_LEN > length:
            continue
        bits[starts[f]:starts[f] + MARKER_LEN] = marker

    # Noisy symbols per channel, inverted from a frame's midpoint where asked
    streams = []
    for c in range(2):
        analog = channel.awgn(channel.modulate(bits), p["ebn0"], RATE, rng)
        inv = p["invert_from"][c]
        if inv is not None:
            first = 0 if inv == 0 else starts[inv] + MARKER_LEN + n // 2
            analog[first:] = -analog[first:]
        for f in p["invert_at"]:
            analog[starts[f]:] = -analog[starts[f]:]
        symbols = channel.quantise(analog, p["q_scale"])
        erased = rng.random(length) < p["erase"]

        # Sum the marker with its copy one symbol later, so the correlation ties at offsets 0 and 1
        signs = channel.modulate(marker).astype(np.int64)
        smeared = TIE_AMPLITUDE * (np.append(signs, 0) + np.insert(signs, 0, 0))
        for f in p["tie_both"] + (p["tie_a"] if c == 0 else []):
            symbols[starts[f]:starts[f] + MARKER_LEN + 1] = smeared
            erased[starts[f]:starts[f] + MARKER_LEN + 1] = False
        streams.append(Stream(symbols, erased))

    # Slips inside a frame's data, dropping or inserting symbols
    slip_at = {}
    per_channel = ([], [])
    for item in p["slips"]:
        frame, kind, amount = item[:3]
        if len(item) > 3:
            at = starts[frame] + MARKER_LEN + item[3]
        elif p.get("draw", p["model"]) == "legacy":
            at = starts[frame] + MARKER_LEN + int(rng.integers(8, n - 16))
        else:
            # Keep a drop inside the frame's data
            at = starts[frame] + MARKER_LEN + int(rng.integers(8, frame_n[frame] - 16 - abs(amount)))
        slip_at[frame] = (kind, amount)
        for c in range(2):
            if kind == "both" or kind == "ab"[c]:
                noise = None
                if amount > 0:
                    noise = channel.quantise(channel.awgn(channel.modulate(rng.integers(0, 2, amount)), p["ebn0"],
                                                          RATE, rng), p["q_scale"])
                per_channel[c].append((at, amount, noise))
    # Zero symbols in front of a marker on both channels, so that it comes late
    for frame, amount in p["late"]:
        for c in range(2):
            per_channel[c].append((starts[frame], amount, np.zeros(amount, dtype=np.int64)))
    for c in range(2):
        streams[c].apply_slips(per_channel[c])

    # Even out the channel lengths so that neither source ends early
    longest = max(len(stream.sym) for stream in streams)
    for stream in streams:
        extra = longest - len(stream.sym)
        if extra:
            stream.pos = np.concatenate([stream.pos, np.full(extra, -1)])
            stream.sym = np.concatenate([stream.sym, rng.integers(-8, 8, extra)])
            stream.erased = np.concatenate([stream.erased, np.zeros(extra, dtype=bool)])

    # Receive configuration changes, at the channel A symbol in the middle of the frame's data
    changes = []
    for frame, slot in p["changes"]:
        at = streams[0].index_of(starts[frame] + MARKER_LEN + frame_n[frame] // 2)
        changes.append((at, slot))

    if p["model"] == "stream":
        records = stream_records(p, streams, starts, frames, slots, slot_n, changes)
        info = {"n": n, "w": w, "starts": starts, "streams": streams, "length": length, "changes": changes,
                "slots": slots, "slot_n": slot_n, "s": s}
        return records, info

    # Expected records from the synchronizer rules
    weights = p["weights"]
    enable = p["enable"]
    inverted_from = []
    for c in range(2):
        inv = p["invert_from"][c]
        inverted_from.append(None if inv is None else (0 if inv == 0 else starts[inv] + MARKER_LEN + n // 2))

    def combined(index_a, index_b, count, correct, inverted):
        a = streams[0].sym[index_a:index_a + count]
        b = streams[1].sym[index_b:index_b + count]
        if correct[0]:
            a = channel.invert(a)
        if correct[1]:
            b = channel.invert(b)
        value = channel.combine(a, b, weights[0], weights[1], streams[0].erased[index_a:index_a + count],
                                streams[1].erased[index_b:index_b + count], bool(enable[0]), bool(enable[1]))
        return [int(v) for v in (-value if inverted else value)]

    first_frame = 0 if p["reset_frame"] is None else p["reset_frame"]
    records = []
    state = "search"
    misses = 0
    correct = [False, False]
    polarity = False
    open_frame = None
    damaged = set(slip_at.keys())
    for c in range(2):
        if p["invert_from"][c] not in (None, 0):
            damaged.add(p["invert_from"][c])

    def close(frame, slip):
        kind = slip_at.get(frame, (None, 0))[0]
        record = {"loss": 0, "frame": frame, "inverted": int(frame_polarity[frame]),
                  "flywheel": int(frame_flywheel[frame]), "slip": slip, "content": None}
        if p["trials"] and frame in damaged:
            record["slip"] = None
        elif frame in damaged and kind == "both":
            start_a = streams[0].index_of(starts[frame] + MARKER_LEN)
            start_b = streams[1].index_of(starts[frame] + MARKER_LEN)
            end_a = streams[0].index_of(starts[frame + 1])
            size = end_a - start_a
            data = combined(start_a, start_b, min(size, n), frame_correct[frame], frame_polarity[frame])
            record["content"] = data + [0] * (n - len(data))
            record["slip"] = size - n
        elif frame in damaged:
            record["slip"] = None
        else:
            start_a = streams[0].index_of(starts[frame] + MARKER_LEN)
            start_b = streams[1].index_of(starts[frame] + MARKER_LEN)
            record["content"] = combined(start_a, start_b, n, frame_correct[frame], frame_polarity[frame])
        records.append(record)

    frame_polarity = {}
    frame_flywheel = {}
    frame_correct = {}
    for f in range(first_frame, total_frames):
        good = f not in p["bad_markers"]
        if good:
            # Correct the channel that disagrees with the frame polarity, then take the combined one
            actual = [inverted_from[c] is not None and starts[f] >= inverted_from[c] for c in range(2)]
            effective = [actual[c] != correct[c] for c in range(2)]
            if all(enable) and effective[0] != effective[1] and state in ("lock", "flywheel"):
                for c in range(2):
                    if effective[c] != polarity:
                        correct[c] = not correct[c]
                effective = [actual[c] != correct[c] for c in range(2)]
            polarity = effective[0] if enable[0] else effective[1]

        # Step the state machine at this marker
        prev = open_frame
        open_frame = None
        loss = False
        if state == "search":
            if good:
                state = "verify"
                open_frame = f
        elif good:
            state = "lock"
            misses = 0
            open_frame = f
        elif state == "verify":
            state = "search"
        else:
            misses += 1
            if misses >= max(p["fly_max"], 1):
                state = "search"
                misses = 0
                loss = True
            else:
                state = "flywheel"
                open_frame = f

        if prev is not None:
            both = prev in slip_at and slip_at[prev][0] == "both"
            close(prev, slip_at[prev][1] if both else 0)
        if loss:
            records.append({"loss": 1, "frame": f})
        if open_frame is not None:
            frame_polarity[f] = polarity
            frame_flywheel[f] = not good
            frame_correct[f] = list(correct)

    info = {"n": n, "w": w, "starts": starts, "streams": streams, "length": length, "changes": changes,
            "slots": slots, "slot_n": slot_n, "s": s}
    for record in records:
        record.update(slot=p["slot"], generation=p["generation"], n=n)
    return records, info


def stream_records(p, streams, starts, frames, slots, slot_n, changes):
    """Expected records from the synchronizer rules, followed along the received stream.

    Used for cases whose channels carry the same symbol positions (slips, late markers and inversions on both
    channels), so that the combined stream is indexed like either channel. Every marker that was sent and not
    dropped is a hit wherever it lies, its sign is the polarity of the stream at its first symbol, and nothing
    else is a hit. Expected positions, windows and frame lengths are counted in received symbols.
    """
    if not np.array_equal(streams[0].pos, streams[1].pos):
        sys.exit("the stream model needs both channels at the same positions")
    if p["reset_frame"] is not None or p["trials"] or p["invert_from"][0] != p["invert_from"][1] or p["tie_a"]:
        sys.exit("the stream model does not follow resets, trials, one-channel inversions or ties")
    base_polarity = p["invert_from"][0] == 0
    if p["invert_from"][0] not in (None, 0):
        sys.exit("the stream model takes inversions from a marker (invert_at)")

    def polarity_at(frame):
        return base_polarity != (sum(1 for f in p["invert_at"] if f <= frame) % 2 == 1)

    # Markers present in the received stream, up to the last one the legacy model decides (marker `frames`)
    hits = []
    for f in range(frames + 1):
        if f in p["bad_markers"]:
            continue
        hits.append((streams[0].index_of(starts[f]), polarity_at(f), f))
    limit = streams[0].index_of(starts[frames])
    fly_max = max(p["fly_max"], 1)
    decisions = []

    def active(window_end):
        # Slot latched by a decision made at the end of the window (in marker start positions)
        at = window_end + MARKER_LEN + DECISION_LAG
        decisions.append(at)
        slot = p["slot"]
        for change_at, new_slot in changes:
            if change_at <= at:
                slot = new_slot
        return slot

    def capture(start, slot, polarity, flywheel, frame):
        return {"start": start, "slot": slot, "generation": slots[slot][1], "n": slot_n[slot],
                "inverted": polarity, "flywheel": flywheel, "frame": frame}

    def combined(index, count, inverted):
        a = streams[0].sym[index:index + count]
        b = streams[1].sym[index:index + count]
        value = channel.combine(a, b, p["weights"][0], p["weights"][1], streams[0].erased[index:index + count],
                                streams[1].erased[index:index + count], bool(p["enable"][0]),
                                bool(p["enable"][1]))
        return [int(v) for v in (-value if inverted else value)]

    records = []

    def close(frame, slip):
        # An early marker leaves N + d symbols and -d erasures, a late one or a miss the first N symbols
        count = frame["n"] + min(slip, 0)
        content = combined(frame["start"], count, frame["inverted"]) + [0] * (frame["n"] - count)
        records.append({"loss": 0, "frame": frame["frame"], "inverted": int(frame["inverted"]),
                        "flywheel": int(frame["flywheel"]), "slip": slip, "content": content,
                        "slot": frame["slot"], "generation": frame["generation"], "n": frame["n"]})

    state = "search"
    search_from = 0
    misses = 0
    polarity = base_polarity
    current = None
    while True:
        if state == "search":
            # The first hit at or after the restart; its window holds no other marker
            found = [hit for hit in hits if hit[0] >= search_from]
            if not found or found[0][0] > limit:
                break
            start, polarity, f = found[0]
            current = capture(start + MARKER_LEN, active(start + 8), polarity, False, f)
            state = "verify"
            continue
        expected = current["start"] + current["n"]
        if expected > limit + 8:
            break
        found = [hit for hit in hits if abs(hit[0] - expected) <= 8]
        if found:
            start, polarity, f = found[0]
            close(current, start - expected)
            current = capture(start + MARKER_LEN, active(expected + 8), polarity, False, f)
            state = "lock"
            misses = 0
        elif state == "verify":
            close(current, 0)
            current = None
            state = "search"
            search_from = expected + 9
        else:
            misses += 1
            close(current, 0)
            slot = active(expected + 8)
            if misses >= fly_max:
                records.append({"loss": 1, "frame": current["frame"] + 1, "slot": slot,
                                "generation": slots[slot][1], "n": 0})
                current = None
                state = "search"
                misses = 0
                search_from = expected + 9
            else:
                current = capture(expected + MARKER_LEN, slot, polarity, True, current["frame"] + 1)
                state = "flywheel"

    # Keep every configuration change clear of the decisions
    for change_at, _ in changes:
        for at in decisions:
            if abs(change_at - at) < CHANGE_MARGIN:
                sys.exit("configuration change at pair %d is within %d pairs of a decision at %d"
                         % (change_at, CHANGE_MARGIN, at))
    return records


def write_case(name, p, records, info, out_dir, rng):
    os.makedirs(out_dir, exist_ok=True)
    n = info["n"]
    streams = info["streams"]

    # Source files: idle cycles before each symbol, then the symbol with bit 6 marking an erasure
    for c, stream in enumerate(streams):
        gaps = np.zeros(len(stream.sym), dtype=np.int64)
        if p["gap"][c]:
            mask = rng.random(len(stream.sym)) < p["gap"][c] / 100.0
            gaps[mask] = rng.integers(1, 5, int(mask.sum()))
        for ch, frame, offset, cycles in p["stalls"]:
            if ch == c:
                gaps[stream.index_of(info["starts"][frame] + offset)] += cycles
        if not p["enable"][c]:
            values = rng.integers(-32, 32, len(stream.sym))
            flags = rng.random(len(stream.sym)) < 0.5
        else:
            values = stream.sym
            flags = stream.erased
        with open(os.path.join(out_dir, "chan_%s.txt" % "ab"[c]), "w") as handle:
            for gap, value, flag in zip(gaps, values, flags):
                handle.write("%x %02x\n" % (min(int(gap), 255), (int(value) & 0x3F) | (0x40 if flag else 0)))

    # Reset point: a symbol index of channel A before the first expected frame's marker
    reset_at = 0xFFFFFFFF
    if p["reset_frame"] is not None:
        reset_at = streams[0].index_of(info["starts"][p["reset_frame"]]) - 120

    cfg = [
        ("n", n), ("w", info["w"]), ("marker_hi", MARKER_DEFAULT >> 32), ("marker_lo", MARKER_DEFAULT & 0xFFFFFFFF),
        ("thr_acq", p["thr_acq"]), ("thr_track", p["thr_track"]), ("thr_chan", p["thr_chan"]),
        ("fly_max", p["fly_max"]), ("enable", p["enable"][0] | (p["enable"][1] << 1)),
        ("weight_a", p["weights"][0]), ("weight_b", p["weights"][1]), ("slot", p["slot"]),
        ("generation", info["slots"][p["slot"]][1]), ("consumer_delay", p["consumer_delay"]),
        ("consumer_jitter", p["consumer_jitter"]), ("reset_at", reset_at), ("trials", p["trials"]),
        ("pause", p["pause"]),
        ("parity_record", 0xFFFFFFFF if p["parity"] is None else p["parity"][0]),
        ("parity_word", 0 if p["parity"] is None else p["parity"][1]),
        ("records", len(records)), ("symbols", len(streams[0].sym)),
    ]
    # Receive configuration changes: after change_at accepted pairs, rx_enable low, the receive slot with its
    # generation, N and W changed, rx_enable high again
    for at, slot in info["changes"]:
        n_slot = info["slot_n"][slot]
        cfg += [("change_at", at), ("change_slot", slot), ("change_gen", info["slots"][slot][1]),
                ("change_n", n_slot), ("change_w", n_slot // info["s"])]
    with open(os.path.join(out_dir, "cfg.txt"), "w") as handle:
        for key, value in cfg:
            handle.write("%s %x\n" % (key, value))

    # Expected records: kind, frame, checked, inverted, flywheel, slip known, slip, slot, generation, N, then N
    # LLRs if checked
    with open(os.path.join(out_dir, "expect.txt"), "w") as handle:
        for record in records:
            if record["loss"]:
                handle.write("L %x 0 0 0 0 0 %x %x 0\n" % (record["frame"], record["slot"], record["generation"]))
                continue
            checked = record["content"] is not None
            slip = record["slip"]
            fields = (record["frame"], int(checked), record["inverted"], record["flywheel"], int(slip is not None),
                      (slip or 0) & 0xFFFF, record["slot"], record["generation"], record["n"])
            handle.write("F %x %x %x %x %x %x %x %x %x\n" % fields)
            if checked:
                handle.write(" ".join("%02x" % (v & 0x3F) for v in record["content"]) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--build", default="small", choices=sorted(BUILDS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--ebn0", type=float, help="override the case's Eb/N0 in dB")
    parser.add_argument("--model", choices=["legacy", "stream"],
                        help="override the case's expected-record model, to compare the two")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed + 7919)
    params = case_params(args.case, rng)
    if args.ebn0 is not None:
        params["ebn0"] = args.ebn0
    if args.model is not None:
        # Keep the case's own stream, so the models see the same symbols
        params["draw"] = params["model"]
        params["model"] = args.model
    print("gen_frames: case %s build %s seed %d" % (args.case, args.build, args.seed), flush=True)
    records, info = build(params, args.seed, args.out, BUILDS[args.build])
    write_case(args.case, params, records, info, args.out, rng)
    frames = sum(1 for r in records if not r["loss"])
    print("gen_frames: %d symbols per channel, N = %d, %d frame and %d loss records written to %s"
          % (info["length"], info["n"], frames, len(records) - frames, args.out), flush=True)


if __name__ == "__main__":
    main()
