#!/usr/bin/env python3
"""Expected extrinsics and decisions of one decode job, for the top-level extrinsic monitor."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rsc_model import qpp  # noqa: E402
from rsc_model.decoder import decode  # noqa: E402
from rsc_model.trellis import M_MAX, NU_WIDTH, Trellis, classify  # noqa: E402

CRC_BITS = {0: 0, 1: 16, 2: 24, 3: 32}


def write_lines(path, values):
    with open(path, "w") as handle:
        handle.write("\n".join("%d" % int(v) for v in values) + "\n")


def write_trace(folder, slot, outer, inner, chan, engines, max_iter, stop_mask):
    """Decode one frame of channel LLRs and write every half, the decisions and the results."""
    os.makedirs(folder, exist_ok=True)
    chan = np.asarray(chan, dtype=np.int64)[np.newaxis, :]
    result = decode(slot, outer, inner, chan, engines, max_iter, bool(stop_mask & 1), bool(stop_mask & 2),
                    keep_iterations=True)
    derived = qpp.derive(slot, engines)
    items = [("n", slot.n), ("w", derived["w"]), ("k", slot.k), ("iters", int(result.iters_used[0])),
             ("status", int(result.status[0])), ("corrected", int(result.corrected_bits[0]))]
    items += [("own_step_%d" % t, step) for t, step in enumerate(derived["own_step"])]
    with open(os.path.join(folder, "trace.txt"), "w") as handle:
        handle.write("".join("%s %d\n" % item for item in items))
    write_lines(os.path.join(folder, "chan.txt"), chan[0])
    for number, record in enumerate(result.per_iteration, start=1):
        write_lines(os.path.join(folder, "e_i2o_%d.txt" % number), record["e_i2o"][0])
        write_lines(os.path.join(folder, "e_o2i_%d.txt" % number), record["e_o2i"][0])
        write_lines(os.path.join(folder, "dec_%d.txt" % number), record["decisions"][0])
    return result


def unpack_trellis(value):
    """Trellis from the value of rsc_pkg::trellis_t, as the job port carries it."""
    lab_c = value & ((1 << (4 * M_MAX)) - 1)
    value >>= 4 * M_MAX
    lab_m = value & ((1 << (2 * M_MAX)) - 1)
    value >>= 2 * M_MAX
    tie = value & ((1 << M_MAX) - 1)
    value >>= M_MAX
    nu = value & ((1 << NU_WIDTH) - 1)
    trellis = Trellis(nu=nu, valid=bool(value >> NU_WIDTH))
    for q in range(M_MAX):
        trellis.tie_pred1[q] = (tie >> q) & 1
        for j in (0, 1):
            trellis.lab_m[q, j] = (lab_m >> (2 * q + j)) & 1
            trellis.lab_c[q, j] = (lab_c >> (4 * q + 2 * j)) & 3
    return trellis


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: rsc_tb_trace.py FOLDER (with job.txt and chan_read.txt)")
    folder = sys.argv[1]
    fields = {}
    with open(os.path.join(folder, "job.txt")) as handle:
        for line in handle:
            key, value = line.split()
            fields[key] = int(value, 16) if key in ("outer", "inner") else int(value)
    with open(os.path.join(folder, "chan_read.txt")) as handle:
        chan = [int(line) for line in handle if line.strip()]
    slot = qpp.Slot(k=fields["k"], period=fields["period"], mask=fields["mask"], f1=fields["f1"], f2=fields["f2"],
                    crc_len=CRC_BITS[fields["crc_len"]], crc_poly=fields["crc_poly"], scale=fields["scale"],
                    algorithm=fields["rule"])
    if len(chan) != slot.n:
        sys.exit("chan_read.txt has %d values, N is %d" % (len(chan), slot.n))
    outer = unpack_trellis(fields["outer"])
    inner = classify(unpack_trellis(fields["inner"]))
    if not inner.valid:
        sys.exit("the job's inner trellis is not a valid inner code: %s" % inner.reason)
    print("trace: K %d N %d S %d, max_iter %d, stop %d" % (slot.k, slot.n, fields["s"], fields["max_iter"],
                                                            fields["stop"]), flush=True)
    result = write_trace(folder, slot, outer, inner, chan, fields["s"], fields["max_iter"], fields["stop"])
    print("trace: iters_used %d status %d corrected %d, written to %s" %
          (result.iters_used[0], result.status[0], result.corrected_bits[0], folder), flush=True)


if __name__ == "__main__":
    main()
