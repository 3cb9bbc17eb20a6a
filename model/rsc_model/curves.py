# Fixed-point against floating-point BER

import argparse
import math
import multiprocessing
import os
import signal
import sys
import time

import numpy as np

from . import channel, codes, decoder, encoder, qpp

TARGET_BER = 1e-4
LOSS_LIMIT_DB = 0.1


def run_batch(task):
    """Decode one batch of frames in both modes on the same data and noise; return bit and error counts."""
    ebn0, seed, settings = task
    slot = qpp.slot_for(settings["k"], "1/2", 0, scale=settings["scale"], algorithm=settings["algorithm"], seed=1)
    outer = codes.trellis(settings["outer"])
    inner = codes.trellis(settings["inner"])
    rng = np.random.default_rng([seed, int(round(ebn0 * 1000))])
    data = rng.integers(0, 2, (settings["frames"], slot.k)).astype(np.uint8)
    z = encoder.encode(slot, outer, inner, data)["z"]
    received = channel.awgn(channel.modulate(z), ebn0, slot.k / slot.n, rng)
    fixed_llr = channel.combine(channel.quantise(received, settings["q_scale"]), None, enable_b=False)
    schedule = decoder.Schedule(slot, settings["engines"])
    fixed = decoder.decode(slot, outer, inner, fixed_llr, settings["engines"], settings["iterations"],
                           schedule=schedule, later=settings["later"])
    floating = decoder.decode(slot, outer, inner, received * settings["q_scale"], settings["engines"],
                              settings["iterations"], fixed=False, schedule=schedule, later=settings["later"])
    wrong_fixed = fixed.decisions != data
    wrong_float = floating.decisions != data
    counts = (data.size, int(wrong_fixed.sum()), int(wrong_float.sum()), int(wrong_fixed.any(axis=1).sum()),
              int(wrong_float.any(axis=1).sum()))

    # decode the same frames in fixed point on one engine
    if settings["whole"]:
        whole = decoder.decode(slot, outer, inner, fixed_llr, 1, settings["iterations"])
        wrong_whole = whole.decisions != data
        return counts + (int(wrong_whole.sum()), int(wrong_whole.any(axis=1).sum()))
    return counts + (0, 0)


def crossing(points, column):
    """Eb/N0 where a BER column falls through the target, interpolated in log BER, or None."""
    for (x0, b0), (x1, b1) in zip(points, points[1:]):
        y0, y1 = b0[column], b1[column]
        if y0 >= TARGET_BER > y1:
            # take half an error for a point without errors, which keeps the log finite
            y1 = max(y1, 0.5 / b1["bits"])
            l0, l1, lt = math.log10(y0), math.log10(y1), math.log10(TARGET_BER)
            return min(x0 + (x1 - x0) * (l0 - lt) / (l0 - l1), x1)
    return None


def read_points(path, whole):
    """Rows of an earlier curves.txt, keyed by Eb/N0."""
    points = {}
    for line in open(path):
        if line.startswith("#") or line.split()[0] == "ebn0_db":
            continue
        fields = line.split()
        if len(fields) != (12 if whole else 9):
            raise SystemExit("curves: %s does not have the columns of this run" % path)
        bits, frames = int(fields[1]), int(fields[6])
        row = {"bits": bits, "frames": frames, "errors_fixed": int(fields[2]), "errors_float": int(fields[4]),
               "frames_fixed": int(fields[7]), "frames_float": int(fields[8]), "errors_whole": 0, "frames_whole": 0}
        if whole:
            row["errors_whole"] = int(fields[9])
            row["frames_whole"] = int(fields[11])
        for column in ("fixed", "float", "whole"):
            row[column] = row["errors_" + column] / bits
        points[float(fields[0])] = row
    return points


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m rsc_model.curves")
    parser.add_argument("--k", type=int, default=2048)
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--bits", type=float, default=1e6)
    parser.add_argument("--errors", type=int, default=100)
    parser.add_argument("--max-bits", type=float, default=4e6)
    parser.add_argument("--start", type=float, default=2.0)
    parser.add_argument("--step", type=float, default=0.05)
    parser.add_argument("--low", type=float, default=0.0)
    parser.add_argument("--stop", type=float, default=5.0)
    parser.add_argument("--points", default=None, help="comma-separated Eb/N0 list instead of start/step/stop")
    parser.add_argument("--frames", type=int, default=48, help="frames per batch")
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--scale", type=int, default=12)
    parser.add_argument("--algorithm", choices=sorted(qpp.ALGORITHMS), default="hagenauer",
                        help="slot algorithm; results other than hagenauer go to curves_ALGORITHM.txt")
    parser.add_argument("--outer", default=codes.DEFAULT_OUTER)
    parser.add_argument("--inner", default=codes.DEFAULT_INNER)
    parser.add_argument("--whole-frame", action="store_true",
                        help="also decode on one engine and report the distance of the segment schedule")
    parser.add_argument("--later", choices=[decoder.WARMUP, decoder.BOUNDARY], default=decoder.WARMUP,
                        help="inner halves after the first of a general inner code")
    parser.add_argument("--include", default=None,
                        help="curves.txt of an earlier run with the same settings whose points join this one")
    parser.add_argument("--out", default="build/model")
    args = parser.parse_args(argv)

    # turn SIGTERM into an exit so the pool stops its workers with the run
    signal.signal(signal.SIGTERM, lambda *_: sys.exit(1))

    settings = {"k": args.k, "scale": args.scale, "algorithm": qpp.ALGORITHMS[args.algorithm], "outer": args.outer,
                "inner": args.inner, "frames": args.frames,
                "q_scale": 8.0, "engines": 8 if args.build == "large" else 2, "iterations": args.iterations,
                "whole": args.whole_frame, "later": args.later}
    columns = ["fixed", "float"] + (["whole"] if args.whole_frame else [])
    os.makedirs(args.out, exist_ok=True)
    print("curves: K %d rate 1/2, %s + %s, %s, %d iterations, scale %d/16, %s build, %d workers" %
          (args.k, args.outer, args.inner, args.algorithm, args.iterations, args.scale, args.build, args.workers),
          flush=True)
    if codes.trellis(args.inner).general:
        print("curves: general inner code, later inner halves by %s" % args.later, flush=True)

    measured = {}
    if args.include:
        measured.update(read_points(args.include, args.whole_frame))
        print("curves: %d points from %s" % (len(measured), args.include), flush=True)
    started = time.time()
    with multiprocessing.Pool(args.workers) as pool:

        def measure(ebn0):
            bits = errors_fixed = errors_float = frames_fixed = frames_float = errors_whole = frames_whole = 0
            seed = 0
            while True:
                tasks = [(ebn0, seed + i, settings) for i in range(args.workers)]
                seed += args.workers
                for counts in pool.imap_unordered(run_batch, tasks):
                    count, fixed, floating, frame_fixed, frame_float, whole, frame_whole = counts
                    bits += count
                    errors_fixed += fixed
                    errors_float += floating
                    frames_fixed += frame_fixed
                    frames_float += frame_float
                    errors_whole += whole
                    frames_whole += frame_whole
                print("  %.2f dB: %d bits, fixed %d errors, float %d errors%s (%.0f s)" %
                      (ebn0, bits, errors_fixed, errors_float,
                       ", whole frame %d errors" % errors_whole if args.whole_frame else "", time.time() - started),
                      flush=True)
                enough = bits >= args.bits and min(errors_fixed, errors_float) >= args.errors
                if enough or bits >= args.max_bits:
                    break
            measured[ebn0] = {"bits": bits, "fixed": errors_fixed / bits, "float": errors_float / bits,
                              "whole": errors_whole / bits, "errors_fixed": errors_fixed,
                              "errors_float": errors_float, "errors_whole": errors_whole,
                              "frames": bits // settings["k"], "frames_fixed": frames_fixed, "frames_float": frames_float,
                              "frames_whole": frames_whole}
            return measured[ebn0]

        if args.points:
            for ebn0 in (float(x) for x in args.points.split(",")):
                measure(ebn0)
        else:
            # walk down until both curves are above the target, then up until both are below it
            ebn0 = round(args.start, 3)
            row = measure(ebn0)
            while min(row[c] for c in columns) < TARGET_BER and ebn0 - args.step >= args.low:
                ebn0 = round(ebn0 - args.step, 3)
                row = measure(ebn0)
            ebn0 = max(measured)
            row = measured[ebn0]
            while max(row[c] for c in columns) >= TARGET_BER and ebn0 + args.step <= args.stop:
                ebn0 = round(ebn0 + args.step, 3)
                row = measure(ebn0)
    results = sorted(measured.items())

    fixed_db = crossing(results, "fixed")
    float_db = crossing(results, "float")
    name = "curves.txt" if args.algorithm == "hagenauer" else "curves_%s.txt" % args.algorithm
    path = os.path.join(args.out, name)
    with open(path, "w") as handle:
        handle.write("# K %d rate 1/2, %s + %s, %s, %d iterations, scale %d/16, S = %d\n" %
                     (args.k, args.outer, args.inner, args.algorithm, args.iterations, args.scale,
                      settings["engines"]))
        if codes.trellis(args.inner).general:
            handle.write("# general inner code, later inner halves by %s\n" % args.later)
        whole_head = " %10s %12s %10s" % ("err_whole", "ber_whole", "fe_whole") if args.whole_frame else ""
        handle.write("%8s %10s %10s %12s %10s %12s %8s %10s %10s%s\n" %
                     ("ebn0_db", "bits", "err_fixed", "ber_fixed", "err_float", "ber_float", "frames", "fe_fixed",
                      "fe_float", whole_head))
        for ebn0, row in results:
            whole_row = (" %10d %12.4e %10d" % (row["errors_whole"], row["whole"], row["frames_whole"])
                         if args.whole_frame else "")
            handle.write("%8.2f %10d %10d %12.4e %10d %12.4e %8d %10d %10d%s\n" %
                         (ebn0, row["bits"], row["errors_fixed"], row["fixed"], row["errors_float"], row["float"],
                          row["frames"], row["frames_fixed"], row["frames_float"], whole_row))
        lines = []
        if fixed_db is None or float_db is None:
            lines.append("BER %.0e not crossed by both curves" % TARGET_BER)
            verdict = False
        else:
            loss = fixed_db - float_db
            lines.append("fixed-point Eb/N0 at BER %.0e: %.3f dB" % (TARGET_BER, fixed_db))
            lines.append("floating-point Eb/N0 at BER %.0e: %.3f dB" % (TARGET_BER, float_db))
            lines.append("fixed-point loss: %.3f dB (limit %.1f dB)" % (loss, LOSS_LIMIT_DB))
            verdict = loss <= LOSS_LIMIT_DB

        # report the whole-frame decode beside the segment schedule
        if args.whole_frame:
            whole_db = crossing(results, "whole")
            if whole_db is None or fixed_db is None:
                lines.append("BER %.0e not crossed by the whole-frame and the segment decode" % TARGET_BER)
            else:
                lines.append("whole-frame (S = 1) fixed-point Eb/N0 at BER %.0e: %.3f dB" % (TARGET_BER, whole_db))
                lines.append("segment schedule (S = %d) distance from the whole-frame decode: %.3f dB" %
                             (settings["engines"], fixed_db - whole_db))
        for line in lines:
            handle.write("# " + line + "\n")
            print(line)
    print("results written to %s" % path)
    print("%s fixed-point loss" % ("PASS" if verdict else "FAIL"))
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
