#!/usr/bin/env python3
"""ENCODE job vectors for the encoder testbench, expected frames from the reference model."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "model"))

from rsc_model import codes, crc, encoder, qpp  # noqa: E402

BUILDS = {"large": 8, "small": 2}
CRC_NAMES = ["none", "16", "24", "32"]
RATE_NAMES = ["1/2", "2/3", "3/4", "4/5"]
OUTER_CODES = ["ff_2", "ff75_lsb", "ff_8", "ff_16", "rsc_1_5_7", "ff75_msb", "rsc_16", "rsc_16_msb"]
INNER_CODES = ["acc", "rec_7", "rec_7_t", "rec_8", "rec_16", "rec_8_n", "rec_16_n"]

# Events the testbench applies to a job
EV_NONE = 0
EV_ABORT_STREAM = 1
EV_ABORT_FILL = 2
EV_BUS_ERR = 3
EV_PARITY = 4
EV_RESET = 5

ST_OK = 0
ST_PARITY = 3
ST_BUS_ERR = 4
ST_ABORTED = 5
ST_NONE = 255

PAGE = 4096


def progress(message):
    print("enc_vectors: " + message, flush=True)


class Job:
    def __init__(self, k, rate, crc_name, outer, inner, rng, engines):
        self.crc_len = qpp.CRC_LENGTHS[crc_name]
        self.slot = qpp.slot_for(k, rate, self.crc_len, seed=int(rng.integers(0, 1000)))
        self.rate = rate
        self.outer_name = outer
        self.inner_name = inner
        self.outer = codes.trellis(outer)
        self.inner = codes.trellis(inner)
        self.derived = qpp.derive(self.slot, engines)
        self.data = rng.integers(0, 2, (1, k - self.crc_len)).astype(np.uint8)
        self.words = crc.pack_words(self.data)[0]
        self.marker = int(rng.integers(0, 1 << 62)) * 4 + int(rng.integers(0, 4))
        enc = encoder.encode(self.slot, self.outer, self.inner, self.data)
        self.frame = encoder.frame_bits(enc["z"], self.marker)[0]
        self.pi = qpp.pi(np.arange(self.slot.n), self.slot.f1, self.slot.f2, self.slot.n)
        self.in_addr = 0
        self.event = EV_NONE
        self.arg0 = 0
        self.arg1 = 0
        self.status = ST_OK
        self.gap = 0

    def place(self, index, rng, near_page_end=False):
        """Put the data in its own 64 KB region, sometimes just before a 4 KB boundary."""
        base = 0x10000 * (index + 1)
        if near_page_end:
            self.in_addr = base + PAGE - 8 * int(rng.integers(1, 8))
        else:
            self.in_addr = base + 8 * int(rng.integers(0, 64))

    def values(self):
        slot = self.slot
        head = [slot.k, slot.period, slot.mask, qpp.CRC_CODES[self.crc_len], slot.crc_poly, slot.n,
                self.derived["enc_delta0"], self.derived["enc_dd"], self.in_addr, self.outer.packed(),
                self.inner.packed(), len(self.words), self.marker, self.event, self.arg0, self.arg1,
                self.status, self.gap]
        return head + list(self.derived["crc_cols"])

    def describe(self):
        return "K %d rate %s CRC %d N %d outer %s inner %s at 0x%x" % (
            self.slot.k, self.rate, self.crc_len, self.slot.n, self.outer_name, self.inner_name, self.in_addr)


def k_range(rng, crc_len, low=64, high=300):
    return int(rng.integers(max(low, crc_len + 1), high + 1))


def rotated_codes(index):
    """Outer and inner code of the job at an index, both lists taken in turn."""
    return OUTER_CODES[index % len(OUTER_CODES)], INNER_CODES[index % len(INNER_CODES)]


def case_rates(rng, engines):
    """Every rate with every CRC length, the codes rotating, small blocks."""
    jobs = []
    index = 0
    for rate in RATE_NAMES:
        for crc_name in CRC_NAMES:
            crc_len = qpp.CRC_LENGTHS[crc_name]
            k = k_range(rng, crc_len)
            job = Job(k, rate, crc_name, *rotated_codes(index), rng, engines)
            job.place(index, rng, near_page_end=(index % 3 == 1))
            job.gap = 0 if index % 4 == 2 else int(rng.integers(1, 30))
            jobs.append(job)
            index += 1

    # Block edges: the smallest K, data ending on a word boundary, one data bit past it
    for k, crc_name in ((64, "none"), (64, "32"), (64 + 16, "16"), (65 + 24, "24"), (128 + 32, "32")):
        job = Job(k, RATE_NAMES[index % 4], crc_name, *rotated_codes(index), rng, engines)
        job.place(index, rng, near_page_end=(index % 2 == 0))
        job.gap = int(rng.integers(0, 3))
        jobs.append(job)
        index += 1
    return jobs


def case_codes(rng, engines):
    """Every outer code with every inner code, a longer block that crosses a 4 KB boundary."""
    jobs = []
    index = 0
    for outer in OUTER_CODES:
        for inner in INNER_CODES[index % 2::2]:
            rate = RATE_NAMES[index % 4]
            crc_name = CRC_NAMES[index % 4]
            job = Job(k_range(rng, qpp.CRC_LENGTHS[crc_name], 200, 1200), rate, crc_name, outer, inner, rng,
                      engines)
            job.place(index, rng, near_page_end=True)
            job.gap = int(rng.integers(0, 10))
            jobs.append(job)
            index += 1
    return jobs


def case_large(rng, engines):
    """The largest blocks of every rate."""
    jobs = []
    largest = {"1/2": 8192, "2/3": 8188, "3/4": 8192, "4/5": 8188}
    setups = [("1/2", "32", "ff75_lsb", "acc"), ("2/3", "24", "ff_16", "rec_16"),
              ("3/4", "16", "rsc_1_5_7", "rec_7"), ("4/5", "none", "ff_8", "rec_8")]
    for index, (rate, crc_name, outer, inner) in enumerate(setups):
        job = Job(largest[rate], rate, crc_name, outer, inner, rng, engines)
        job.place(index, rng, near_page_end=(index % 2 == 1))
        job.gap = int(rng.integers(0, 5))
        jobs.append(job)
    return jobs


def case_errors(rng, engines):
    """Abort in the frame and in the fill, read errors, parity errors, each followed by a clean job."""
    jobs = []

    def add(k, rate, crc_name, event=EV_NONE, arg0=0, arg1=0, status=ST_OK):
        index = len(jobs)
        job = Job(k, rate, crc_name, *rotated_codes(index), rng, engines)
        job.place(index, rng, near_page_end=(index % 2 == 1))
        job.event = event
        job.arg0 = arg0
        job.arg1 = arg1
        job.status = status
        job.gap = int(rng.integers(0, 8))
        jobs.append(job)
        return job

    # Abort mid-frame, with the stop after a given number of accepted beats
    for beats in (1, 40, 64, 65, 300):
        job = add(400, RATE_NAMES[beats % 4], "16", EV_ABORT_STREAM, beats, 0, ST_ABORTED)
        assert beats < len(job.frame)
        add(100, "1/2", "none")

    # Abort while the block is read, in cycles after the start
    for cycles in (0, 30, 60, 400):
        add(1500, "2/3", "32", EV_ABORT_FILL, cycles, 0, ST_ABORTED)
        add(96, "3/4", "24")

    # Read errors on the first word, a middle word and the last word
    for which in ("first", "middle", "last"):
        job = add(2000, "1/2", "32", EV_BUS_ERR, 0, 3 if which == "middle" else 2, ST_BUS_ERR)
        words = len(job.words)
        job.arg0 = {"first": 0, "middle": words // 2, "last": words - 1}[which]
        add(120, "4/5", "16")

    # Parity errors, a data bit and the parity bit of a late word
    for position in (3, 8):
        job = add(600, "2/3", "24", EV_PARITY, 0, position, ST_PARITY)
        job.arg0 = int(job.pi[job.slot.n - 3])
        add(200, "1/2", "32")
    return jobs


def case_reset(rng, engines):
    """Reset in the frame and in the fill, the next job starting in the first cycle after reset."""
    jobs = []
    for index, (beats, cycles) in enumerate(((150, 0), (0, 50), (1000, 0))):
        job = Job(700, RATE_NAMES[index], "16", OUTER_CODES[index], INNER_CODES[index], rng, engines)
        job.place(2 * index, rng)
        job.event = EV_RESET
        job.arg0 = beats
        job.arg1 = cycles
        job.status = ST_NONE
        jobs.append(job)
        job = Job(300, RATE_NAMES[index + 1], "32", OUTER_CODES[index + 1], INNER_CODES[index + 1], rng, engines)
        job.place(2 * index + 1, rng)
        jobs.append(job)
    return jobs


CASES = {"rates": case_rates, "codes": case_codes, "large": case_large, "errors": case_errors,
         "reset": case_reset}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--build", default="large", choices=sorted(BUILDS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    jobs = CASES[args.case](rng, BUILDS[args.build])
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "jobs.txt"), "w") as handle:
        handle.write("%d\n" % len(jobs))
    for index, job in enumerate(jobs):
        progress("job %d: %s, event %d" % (index, job.describe(), job.event))
        with open(os.path.join(args.out, "job_%d_cfg.txt" % index), "w") as handle:
            for value in job.values():
                handle.write("%x\n" % value)
        with open(os.path.join(args.out, "job_%d_data.txt" % index), "w") as handle:
            for word in job.words:
                handle.write("%016x\n" % int(word))
        with open(os.path.join(args.out, "job_%d_frame.txt" % index), "w") as handle:
            for bit in job.frame:
                handle.write("%d\n" % int(bit))
    progress("wrote %d jobs of case %s to %s" % (len(jobs), args.case, args.out))


if __name__ == "__main__":
    main()
