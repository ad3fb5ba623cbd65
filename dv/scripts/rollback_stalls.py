#!/usr/bin/env python3

import argparse
import os
import shutil
import subprocess
import sys


def main():
    parser = argparse.ArgumentParser(description="Share of cycles in which W waits only for the checkpoint unit.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="ckpt-stalls")
    parser.add_argument("--latency", default="0:6")
    parser.add_argument("--target", type=float, default=0.04)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    with open(os.path.join(args.out, "harness.out"), "w") as out:
        status = subprocess.run([args.harness, f"+elf={args.elf}", f"+out={args.out}", f"+seed={args.seed}",
                                 f"+axi_latency={args.latency}", "+max_cycles=2000000"],
                                stdout=out, stderr=subprocess.STDOUT).returncode
    stats = None
    with open(os.path.join(args.out, "events.log")) as file:
        for line in file:
            tokens = line.split()
            if len(tokens) > 1 and tokens[1] == "stats":
                stats = dict(token.split("=") for token in tokens[2:])
    if status != 0 or stats is None or int(stats["cycles"]) == 0:
        print(f"FAIL measure-ckpt-stalls: the run of {args.elf} did not pass or recorded no cycles")
        return 1
    cycles, stalls = int(stats["cycles"]), int(stats["ckpt_stall"])
    share = stalls / cycles
    verdict = "PASS" if share < args.target else "FAIL"
    print(f"{verdict} checkpoint stalls: {stalls} of {cycles} cycles ({100 * share:.2f}%), "
          f"target under {100 * args.target:.1f}%")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
