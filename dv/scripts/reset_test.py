#!/usr/bin/env python3

import argparse
import os
import random
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def seed_number(name):
    value = 0xCBF29CE484222325
    for byte in name.encode():
        value ^= byte
        value = (value * 0x100000001B3) & 0xFFFFFFFFFFFFFFFF
    return value


def harness(args, folder, seed, *extra):
    os.makedirs(folder, exist_ok=True)
    command = [args.harness, f"+elf={args.elf}", f"+out={folder}", f"+seed={seed}",
               f"+axi_latency={args.latency}", "+max_cycles=50000", *extra]
    with open(os.path.join(folder, "harness.out"), "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    return status, open(os.path.join(folder, "harness.out")).read()


def events(folder):
    with open(os.path.join(folder, "events.log")) as file:
        return [line.split() for line in file]


def main():
    parser = argparse.ArgumentParser(description="System reset in mid-traffic, then an access in the first cycle after it ends.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--latency", default="0:6")
    parser.add_argument("--cases", type=int, default=6)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)

    # Spike reference for the run after the last reset
    spike = os.path.join(args.out, "spike")
    if subprocess.run([os.path.join(HERE, "..", "spike", "run_spike.sh"), args.elf, spike]).returncode != 0:
        print("FAIL reset: Spike run failed")
        return 1

    # Cycles with AXI traffic in flight, from a run without reset
    seed = "reset-traffic"
    status, text = harness(args, os.path.join(args.out, "plain"), seed)
    if status != 0:
        print(f"FAIL reset: run without reset does not pass\n{text}")
        return 1
    busy = sorted({int(e[0]) for e in events(os.path.join(args.out, "plain")) if e[1] == "axi"})
    if not busy:
        print("FAIL reset: the program makes no AXI access")
        return 1

    rng = random.Random(seed_number("reset-points"))
    failures = 0

    # SYSTEM RESET IN MID-TRAFFIC
    for number in range(args.cases):
        edge = rng.choice(busy) - rng.randint(0, 2)
        length = rng.randint(1, 6)
        name = f"system_{number}"
        folder = os.path.join(args.out, name)
        status, text = harness(args, folder, seed, f"+reset_at={edge}:{length}")
        compare = subprocess.run([sys.executable, os.path.join(HERE, "compare_commits.py"),
                                  os.path.join(folder, "commits.log"),
                                  os.path.join(spike, "spike_commits.log")],
                                 capture_output=True, text=True)
        ok = status == 0 and compare.returncode == 0
        failures += not ok
        print(f"{'PASS' if ok else 'FAIL'} {name}: rst_ni low after edge {edge} for {length} cycles, "
              f"seed {seed}")
        if not ok:
            print("  " + "\n  ".join((text.strip().splitlines() + compare.stdout.strip().splitlines())[-8:]))

    # APB ACCESS IN THE FIRST CYCLE AFTER RESET
    # The interface specification lists the safety manager under the units not
    # yet built, with pready held low, so these two cases are known failures
    # that are reported but do not fail the target. The APB case still runs
    # and fails the target as soon as it passes, so this list gets updated.
    known = 0
    edge = busy[len(busy) // 2]
    length = 4
    folder = os.path.join(args.out, "apb_first_cycle")
    os.makedirs(folder, exist_ok=True)
    apb = os.path.join(folder, "apb.txt")
    with open(apb, "w") as file:
        file.write(f"{edge + length} read 0x00000\n")
    status, text = harness(args, folder, seed, f"+reset_at={edge}:{length}", f"+apb={apb}")
    done = any(e[1] == "apb" for e in events(folder))
    if status == 0 and done:
        print("FAIL apb_first_cycle: the APB read completed, so the safety manager is built and the known "
              "failure list of this test must be updated")
        failures += 1
    else:
        known += 1
        print(f"NOT BUILT apb_first_cycle: APB read starting in the first cycle after rst_ni rises at edge "
              f"{edge + length} gets no pready, because the safety manager is not built (known failure)")

    # CONTROLLED RESET
    known += 1
    print("NOT BUILT controlled_reset: the controlled reset belongs to the safety manager, which is not "
          "built (known failure)")

    print(f"{args.cases - failures} passed, {failures} failed, {known} not built")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
