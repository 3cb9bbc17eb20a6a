#!/usr/bin/env python3
"""Decode vectors for the datapath testbench."""

import argparse
import os
import subprocess
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=["large", "small"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args, model_args = parser.parse_known_args()

    # Run the reference model
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    env = dict(os.environ)
    env["PYTHONPATH"] = os.path.join(root, "model") + os.pathsep + env.get("PYTHONPATH", "")
    os.makedirs(args.out, exist_ok=True)
    command = [sys.executable, "-m", "rsc_model.vectors", "decode", "--build", args.build,
               "--seed", str(args.seed), "--out", args.out] + model_args
    print("dp_vectors: " + " ".join(command[1:]), flush=True)
    subprocess.run(command, env=env, check=True)

    # Flatten the configuration for the testbench, one hex value per line
    cfg = {}
    with open(os.path.join(args.out, "cfg.txt")) as handle:
        for line in handle:
            if "=" in line:
                key, value = line.strip().split("=", 1)
                cfg[key] = value
    with open(os.path.join(args.out, "result.txt")) as handle:
        for line in handle:
            if "=" in line:
                key, value = line.strip().split("=", 1)
                cfg["result_" + key] = value

    def number(text):
        return int(text, 0)

    lanes = int(cfg["s"])
    scalars = ["k", "punct_period", "punct_mask", "crc_len_code", "crc_poly", "scale", "rule", "n",
               "w", "qpp_off_pi", "qpp_off_delta", "qpp_bank_dd", "qpp_off_dd", "max_iter",
               "stop_mask", "outer_trellis", "inner_trellis", "result_iters_used",
               "result_status", "result_corrected_bits"]
    lists = ["qpp_bank_pi", "qpp_bank_delta", "rd_step", "rd_phase", "own_step"]
    lines = []
    for key in scalars:
        lines.append("%x" % number(cfg[key]))
    for key in lists:
        values = [number(v) for v in cfg[key].split(",")]
        if len(values) != lanes:
            raise SystemExit("dp_vectors: %s has %d lanes, expected %d" % (key, len(values), lanes))
        lines += ["%x" % v for v in values]
    columns = [number(v) for v in cfg["crc_cols"].split(",")]
    lines += ["%x" % v for v in columns]
    with open(os.path.join(args.out, "tb_cfg.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("dp_vectors: wrote %s/tb_cfg.txt, K %s N %s W %s, expect %s iterations, status %s"
          % (args.out, cfg["k"], cfg["n"], cfg["w"], cfg["result_iters_used"],
             cfg["result_status_name"]), flush=True)


if __name__ == "__main__":
    main()
