#!/usr/bin/env python3
"""Frame writer test vectors from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import channel, codes, crc, encoder, qpp  # noqa: E402
from rsc_model.trellis import edge_value  # noqa: E402
from rsc_tb_common import BUILDS, MARKER, write, wire  # noqa: E402
from rsc_tb_trace import write_trace  # noqa: E402

MARKER_LEN = 64
LEAD_ZEROS = 300
WINDOW = 8
MAX_ITER = 6
STOP = 1
KIND_FRAME = 1
KIND_LOSS = 2
DRAWS = 40

# Noise-free frames at magnitude 12 on channel A, against the thresholds of the flag and loss cases
CLEAN = dict(k=128, magnitude=12, acquire=400, track=250)

# K of slot 0 and slot 1 for a receive slot change in mid-frame, with frames at a moderate Eb/N0 and q_scale 8
SLOT_CHANGE = {"slot_change_long": (288, 300), "slot_change_short": (288, 276)}
SLOT_CHANGE_EBN0 = 3.0
SLOT_CHANGE_SHORT_BY = 3

EARLY_BY = 5
LOSS_DELAYS = (9, 12, 16, 20, 21)

CASES = ("early_flywheel", "early_invert", "slot_change_long", "slot_change_short", "late_loss", "slip_loss")


def say(text):
    print("sync vectors: " + text, flush=True)


class Trial:
    """One stream on channel A with the records that the receive path must queue for it."""

    def __init__(self, name, slots, rng, misses):
        self.name = name
        self.slots = slots
        self.rng = rng
        self.misses = misses
        self.stream = []
        self.records = []
        self.marker_ends = []
        self.miss_windows = []
        self.search_spans = []
        self.switch_at = None
        self.switch_slot = 0
        self.stats = dict(frames=0, flywheel=0, slips=0, losses=0)

    def zeros(self, count):
        self.stream += [0] * count

    def marker(self, magnitude, inverted=False):
        bits = encoder.marker_bits(MARKER)
        sign = -1 if inverted else 1
        self.stream += list(sign * magnitude * (1 - 2 * bits.astype(np.int64)))
        self.marker_ends.append(len(self.stream) - 1)

    def codeword(self, slot_number, symbols_of):
        slot = self.slots[slot_number]
        data = self.rng.integers(0, 2, (1, slot.k - slot.crc_len)).astype(np.uint8)
        z = encoder.encode(slot, OUTER, INNER, data)["z"][0]
        return symbols_of(z), data[0]

    def record(self, slot_number, chan, data, offset=0, inverted=False, flywheel=False):
        self.records.append(dict(kind=KIND_FRAME, slot=slot_number, chan=np.asarray(chan, dtype=np.int64),
                                 data=data, offset=offset, inverted=int(inverted), flywheel=int(flywheel)))
        self.stats["frames"] += 1
        self.stats["flywheel"] += int(flywheel)
        self.stats["slips"] += int(offset != 0)

    def loss(self):
        self.records.append(dict(kind=KIND_LOSS, slot=0))
        self.stats["losses"] += 1


def clean_symbols(magnitude):
    return lambda z: list(magnitude * (1 - 2 * z.astype(np.int64)))


def noisy_symbols(rng, ebn0, rate):
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (ebn0 / 10.0) * rate))

    def symbols(z):
        sent = channel.modulate(z)
        return list(channel.quantise(sent + sigma * rng.standard_normal(sent.shape)))
    return symbols


def combined(symbols):
    return channel.combine(np.asarray(symbols, dtype=np.int64), None, enable_b=False)


def full_frame(trial, magnitude, symbols_of, slot_number=0, inverted=False):
    """Marker and a whole codeword, returning the frame's stored LLRs and data."""
    trial.marker(magnitude, inverted)
    sym, data = trial.codeword(slot_number, symbols_of)
    sign = -1 if inverted else 1
    trial.stream += [sign * s for s in sym]
    return combined(sym), data


def clean_trial(name, slots, rng, misses):
    trial = Trial(name, slots, rng, misses)
    trial.zeros(LEAD_ZEROS)
    return trial


# Two frames, a missing marker, then the next marker EARLY_BY symbols early, which closes the flywheel frame
def early_flywheel(slots, rng):
    m = CLEAN["magnitude"]
    of = clean_symbols(m)
    n = slots[0].n
    trial = clean_trial("t0", slots, rng, 3)
    for _ in range(2):
        trial.record(0, *full_frame(trial, m, of))
    trial.zeros(MARKER_LEN)
    trial.miss_windows.append(len(trial.stream) - 1)
    sym, data = trial.codeword(0, of)
    trial.stream += sym[:n - EARLY_BY]
    trial.record(0, np.concatenate([combined(sym[:n - EARLY_BY]), np.zeros(EARLY_BY, dtype=np.int64)]), data,
                 offset=-EARLY_BY, flywheel=True)
    for _ in range(2):
        trial.record(0, *full_frame(trial, m, of))
    full_frame(trial, m, of)
    return [trial]


# A frame EARLY_BY symbols short closed by an inverted marker, the stream inverted from that marker on
def early_invert(slots, rng):
    m = CLEAN["magnitude"]
    of = clean_symbols(m)
    n = slots[0].n
    trial = clean_trial("t0", slots, rng, 3)
    for _ in range(2):
        trial.record(0, *full_frame(trial, m, of))
    trial.marker(m)
    sym, data = trial.codeword(0, of)
    trial.stream += sym[:n - EARLY_BY]
    trial.record(0, np.concatenate([combined(sym[:n - EARLY_BY]), np.zeros(EARLY_BY, dtype=np.int64)]), data,
                 offset=-EARLY_BY)
    for _ in range(2):
        trial.record(0, *full_frame(trial, m, of, inverted=True), inverted=True)
    full_frame(trial, m, of, inverted=True)
    return [trial]


# RX_SLOT changed halfway through a frame that then ends SLOT_CHANGE_SHORT_BY symbols early
def slot_change(slots, rng, noise):
    n0 = slots[0].n
    short = SLOT_CHANGE_SHORT_BY
    ofs = [noisy_symbols(noise, SLOT_CHANGE_EBN0, (s.k - s.crc_len) / s.n) for s in slots]
    trial = Trial("t0", slots, rng, 3)
    trial.zeros(LEAD_ZEROS)
    for _ in range(3):
        trial.record(0, *full_frame(trial, 8, ofs[0]))
    trial.marker(8)
    sym, data = trial.codeword(0, ofs[0])
    trial.switch_at = len(trial.stream) + n0 // 2
    trial.switch_slot = 1
    trial.stream += sym[:n0 - short]
    trial.record(0, np.concatenate([combined(sym[:n0 - short]), np.zeros(short, dtype=np.int64)]), data,
                 offset=-short)
    chan, data = full_frame(trial, 8, ofs[1], slot_number=1)
    trial.record(1, chan, data)
    full_frame(trial, 8, ofs[1], slot_number=1)
    return [trial]


# With MISSES 1, put `delay` zero symbols after a frame, so the miss declares loss and search takes the late marker
def late_loss(slots, rng):
    m = CLEAN["magnitude"]
    of = clean_symbols(m)
    trials = []
    for delay in LOSS_DELAYS:
        trial = clean_trial("d%d" % delay, slots, rng, 1)
        for _ in range(3):
            trial.record(0, *full_frame(trial, m, of))
        nominal = len(trial.stream) + MARKER_LEN - 1
        trial.zeros(delay)
        trial.miss_windows.append(nominal)
        trial.search_spans.append((nominal + WINDOW + 1, nominal + delay - 1))
        trial.loss()
        for _ in range(2):
            trial.record(0, *full_frame(trial, m, of))
        full_frame(trial, m, of)
        trials.append(trial)
    return trials


# With MISSES 3, repeat `delay` symbols inside a frame. Two misses capture flywheel frames, the third declares loss
# and search takes the late marker.
def slip_loss(slots, rng):
    m = CLEAN["magnitude"]
    of = clean_symbols(m)
    n = slots[0].n
    trials = []
    for delay in LOSS_DELAYS:
        trial = clean_trial("d%d" % delay, slots, rng, 3)
        for _ in range(2):
            trial.record(0, *full_frame(trial, m, of))

        # Repeat `delay` symbols in the middle of the frame, which keeps its first N
        trial.marker(m)
        start = len(trial.stream)
        sym, data = trial.codeword(0, of)
        half = n // 2
        slipped = sym[:half] + sym[half:half + delay] + sym[half:]
        trial.stream += slipped
        trial.record(0, combined(slipped[:n]), data)

        # Two frames whose markers come `delay` symbols after the expected end, each miss capturing a flywheel frame
        for _ in range(2):
            full_frame(trial, m, of)
        for miss in range(2):
            nominal = start + (miss + 1) * (n + MARKER_LEN) - 1
            trial.miss_windows.append(nominal)
            trial.record(0, combined(trial.stream[nominal + 1:nominal + 1 + n]), None, flywheel=True)

        # The third miss declares loss, search takes that late marker, the next one locks and a last one closes it
        nominal = start + 3 * (n + MARKER_LEN) - 1
        trial.miss_windows.append(nominal)
        trial.search_spans.append((nominal + WINDOW + 1, nominal + delay - 1))
        trial.loss()
        for _ in range(2):
            trial.record(0, *full_frame(trial, m, of))
        full_frame(trial, m, of)
        trials.append(trial)
    return trials


def correlation(stream):
    bits = encoder.marker_bits(MARKER).astype(np.int64)
    taps = 1 - 2 * bits
    llr = combined(stream)
    return np.correlate(llr, taps, mode="valid"), MARKER_LEN - 1


def purpose_failures(trial, acquire, track):
    """Hits that would make the synchronizer decide otherwise than the case expects."""
    corr, first = correlation(trial.stream)
    magnitude = np.abs(corr)

    def at(position):
        return magnitude[position - first]
    failures = []
    for nominal in trial.miss_windows:
        strongest = max(at(p) for p in range(nominal - WINDOW, nominal + WINDOW + 1))
        if strongest >= track:
            failures.append("window at %d reaches %d" % (nominal, strongest))
    for begin, end in trial.search_spans:
        for p in range(begin, end + 1):
            if at(p) >= acquire:
                failures.append("search at %d reaches %d" % (p, at(p)))
    for end in trial.marker_ends:
        strongest = max(at(p) for p in range(end - WINDOW, end + WINDOW + 1) if p != end)
        if strongest >= at(end):
            failures.append("marker at %d not the strongest in its window" % end)
    return failures


def decode_record(folder, index, record, slot, engines):
    result = write_trace(os.path.join(folder, "trace%d" % index), slot, OUTER, INNER, record["chan"], engines,
                         MAX_ITER, STOP)
    words = crc.pack_words(result.decisions[:, :slot.k - slot.crc_len])[0]
    write(os.path.join(folder, "job%d.hex" % index), ["%016x" % int(w) for w in words])
    errors = "-"
    if record["data"] is not None:
        errors = int(np.sum(result.decisions[0, :slot.k - slot.crc_len] != record["data"]))
    return int(result.status[0]), int(result.iters_used[0]), int(result.corrected_bits[0]), errors


def write_trial(out, trial, settings, engines):
    folder = os.path.join(out, trial.name)
    os.makedirs(folder, exist_ok=True)
    lines = []
    for index, record in enumerate(trial.records):
        if record["kind"] == KIND_LOSS:
            lines.append("%d 0 %d %d %d 0 0 0 0 0" % (KIND_LOSS, MAX_ITER, STOP, 2))
            say("%s record %d: loss" % (trial.name, index))
            continue
        slot = trial.slots[record["slot"]]
        status, iters, corrected, errors = decode_record(folder, index, record, slot, engines)
        lines.append("%d %d %d %d %d %d %d %d %d %d" % (KIND_FRAME, record["slot"], MAX_ITER, STOP, status, iters,
                                                       corrected, record["offset"], record["inverted"],
                                                       record["flywheel"]))
        say("%s record %d: slot %d, offset %d, inverted %d, flywheel %d, model status %d, %d iterations, "
            "%d corrected, %s bit errors" % (trial.name, index, record["slot"], record["offset"],
                                              record["inverted"], record["flywheel"], status, iters, corrected,
                                              errors))
    items = list(settings) + [("misses", trial.misses), ("records", len(trial.records)),
                              ("symbols", len(trial.stream)), ("switch_slot", trial.switch_slot)]
    if trial.switch_at is not None:
        items.append(("switch_at", trial.switch_at))
    items += [("stat_%s" % key, value) for key, value in trial.stats.items()]
    write(os.path.join(folder, "case.txt"), ["%s %d" % item for item in items])
    write(os.path.join(folder, "chan_a.hex"), wire(trial.stream))
    write(os.path.join(folder, "jobs.txt"), lines)
    write(os.path.join(folder, "outer.hex"), ["%03x" % edge_value(*row) for row in OUTER_ROWS])
    write(os.path.join(folder, "inner.hex"), ["%03x" % edge_value(*row) for row in INNER_ROWS])
    say("%s: %d symbols, %d records, misses %d" % (trial.name, len(trial.stream), len(trial.records), trial.misses))


OUTER = codes.trellis(codes.DEFAULT_OUTER)
INNER = codes.trellis(codes.DEFAULT_INNER)
OUTER_ROWS, OUTER_NU, _ = codes.table(codes.DEFAULT_OUTER)
INNER_ROWS, INNER_NU, _ = codes.table(codes.DEFAULT_INNER)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES)
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("seed", type=int)
    parser.add_argument("out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    engines = BUILDS[args.build]

    # Slots of the case
    if args.case in SLOT_CHANGE:
        ks = SLOT_CHANGE[args.case]
        acquire, track = int(0.6 * 64 * 8), int(0.5 * 64 * 8)
    else:
        ks = (CLEAN["k"],)
        acquire, track = CLEAN["acquire"], CLEAN["track"]
    slots = [qpp.slot_for(k, "1/2", 16, seed=args.seed + 17 * number) for number, k in enumerate(ks)]
    for number, slot in enumerate(slots):
        if not slot.legal() or slot.n % engines:
            sys.exit("slot %d is not legal for S = %d (N = %d)" % (number, engines, slot.n))
        say("slot %d: K %d, N %d, f1 %d f2 %d, CRC-16" % (number, slot.k, slot.n, slot.f1, slot.f2))

    # Draw until every miss and search span stays below its threshold and every marker is its window's peak
    for draw in range(DRAWS):
        rng = np.random.default_rng([args.seed, engines, 31, draw])
        noise = np.random.default_rng([args.seed, engines, 37, draw])
        if args.case == "early_flywheel":
            trials = early_flywheel(slots, rng)
        elif args.case == "early_invert":
            trials = early_invert(slots, rng)
        elif args.case in SLOT_CHANGE:
            trials = slot_change(slots, rng, noise)
        elif args.case == "late_loss":
            trials = late_loss(slots, rng)
        else:
            trials = slip_loss(slots, rng)
        failures = [(t.name, f) for t in trials for f in purpose_failures(t, acquire, track)]
        if not failures:
            break
        say("draw %d refused: %s %s" % ((draw,) + failures[0]))
    else:
        sys.exit("no draw of %d meets the case's purpose" % DRAWS)

    settings = [("nu_outer", OUTER_NU), ("nu_inner", INNER_NU), ("marker_hi", MARKER >> 32),
                ("marker_lo", MARKER & 0xffffffff), ("acquire", acquire), ("track", track), ("slots", len(slots))]
    for number, slot in enumerate(slots):
        settings += [("slot%d_k" % number, slot.k), ("slot%d_period" % number, slot.period),
                     ("slot%d_mask" % number, slot.mask), ("slot%d_f1" % number, slot.f1),
                     ("slot%d_f2" % number, slot.f2), ("slot%d_crc_len" % number, qpp.CRC_CODES[slot.crc_len]),
                     ("slot%d_crc_poly" % number, slot.crc_poly), ("slot%d_scale" % number, slot.scale),
                     ("slot%d_rule" % number, slot.algorithm), ("slot%d_n" % number, slot.n)]
    for trial in trials:
        write_trial(args.out, trial, settings, engines)
    write(os.path.join(args.out, "trials.txt"), [t.name for t in trials])
    say("%s: %d trials written to %s" % (args.case, len(trials), args.out))


if __name__ == "__main__":
    main()
