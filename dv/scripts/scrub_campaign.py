#!/usr/bin/env python3

import argparse
import os
import random
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import check_safety_counts  # noqa: E402

TCM_WORDS = 16384
INIT_CYCLES = 16384
CODE_BITS = 39
TCM_PATH = "gs_subsystem.u_{}tcm.g_bank[{}].u_ram.mem[{}]"
COMPARED = ("commit", "devret", "trap", "rollback", "axi", "tt", "fatal", "irq", "end")


def seed_number(name):
    value = 0xCBF29CE484222325
    for byte in name.encode():
        value ^= byte
        value = (value * 0x100000001B3) & 0xFFFFFFFFFFFFFFFF
    return value


def run(args, folder, *extra):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    command = [args.harness, f"+elf={args.elf}", f"+out={folder}", f"+seed={args.seed}",
               f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}", "+apb_dump", *extra]
    with open(os.path.join(folder, "harness.out"), "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    return status, open(os.path.join(folder, "harness.out")).read().strip().splitlines()


def compared_lines(folder, until):
    """Lines that must repeat cycle for cycle, up to the end of the program (the dump follows)."""
    lines = []
    with open(os.path.join(folder, "events.log")) as file:
        for line in file:
            parts = line.split(maxsplit=2)
            if len(parts) >= 2 and parts[1] in COMPARED and int(parts[0]) <= until:
                lines.append(line.rstrip("\n"))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Single-bit TCM errors at a fixed rate against the fault-free run.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="scrub-campaign")
    parser.add_argument("--latency", default="0:6")
    parser.add_argument("--every", type=int, default=1000, help="cycles between two injected errors")
    parser.add_argument("--cycles", type=int, default=2000000, help="cycles of the run that take errors")
    parser.add_argument("--max-cycles", type=int, default=3000000)
    parser.add_argument("--ahead", action="store_true",
                        help="place every error in a word the walk reads before the program ends")
    parser.add_argument("--intake", type=int, default=check_safety_counts.INTAKE_EDGES)
    parser.add_argument("--flag-delay", type=int, default=check_safety_counts.FLAG_EDGES)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)

    # FAULT-FREE RUN
    plain = os.path.join(args.out, "plain")
    status, text = run(args, plain)
    if status != 0:
        print("FAIL scrub campaign: fault-free run failed\n  " + "\n  ".join(text[-6:]))
        return 1
    events = check_safety_counts.read_events(os.path.join(plain, "events.log"))
    release = max(cycle for cycle, kind, item in events if kind == "reset" and item.get("level") == "1")
    tohost = min(cycle for cycle, kind, item in events
                 if kind == "axi" and item.get("ch") == "aw" and item.get("addr") == "0x80000000")

    # ERROR SCHEDULE
    # Every error goes to a word that took none before, so no word ever
    # holds two errors and every one of them stays correctable.
    rng = random.Random(seed_number(args.seed))
    first = release + 1 + INIT_CYCLES + args.every
    last = min(first + args.cycles - args.every, tohost - 16)
    cycles = list(range(first, last + 1, args.every))
    if args.ahead:
        # Each error goes a few words ahead of the walk, so the walk meets it before the program ends.
        walk = release + 1 + INIT_CYCLES
        reach = (tohost - walk) // 16 - 2
        words, used = [], set()
        for cycle in cycles:
            choices = [side * TCM_WORDS + word for side in (0, 1)
                       for word in range((cycle - walk) // 16 + 2, reach) if side * TCM_WORDS + word not in used]
            if not choices:
                break
            words.append(rng.choice(choices))
            used.add(words[-1])
        cycles = cycles[:len(words)]
    else:
        words = rng.sample(range(2 * TCM_WORDS), len(cycles))
    schedule = os.path.join(args.out, "inject.txt")
    with open(schedule, "w") as file:
        for cycle, word in zip(cycles, words):
            side, address = ("i", word) if word < TCM_WORDS else ("d", word - TCM_WORDS)
            path = TCM_PATH.format(side, address >> 11, address & 0x7FF)
            file.write(f"{cycle} {path} - {rng.randrange(CODE_BITS)}\n")
    if not cycles:
        print(f"FAIL scrub campaign: the run ends at {tohost}, before the first error at {first}")
        return 1
    if not args.ahead and len(cycles) < args.cycles // args.every:
        print(f"FAIL scrub campaign: the run reaches TOHOST at {tohost}, so only {len(cycles)} of "
              f"{args.cycles // args.every} errors fit")
        return 1

    # RUN WITH ERRORS
    upset = os.path.join(args.out, "errors")
    status, text = run(args, upset, f"+inject={schedule}")
    problems = []
    if status != 0:
        problems.append("harness run failed: " + " | ".join(text[-3:]))
    reference = compared_lines(plain, tohost)
    seen = compared_lines(upset, tohost)
    if reference != seen:
        for index, (a, b) in enumerate(zip(reference, seen)):
            if a != b:
                problems.append(f"first difference from the fault-free run at line {index}: '{b}', expected '{a}'")
                break
        else:
            problems.append(f"{len(seen)} compared lines, fault-free run has {len(reference)}")

    # ONLY CORRECTED REPORTS, NO ROLLBACK, NO FATAL
    reports = {}
    applied = 0
    for cycle, kind, item in check_safety_counts.read_events(os.path.join(upset, "events.log")):
        if kind == "inject":
            applied += 1
        elif kind == "error":
            key = (check_safety_counts.UNITS[int(item["unit"])], check_safety_counts.CLASSES[int(item["class"])])
            reports[key] = reports.get(key, 0) + 1
            if int(item["class"]) != check_safety_counts.CORRECTED:
                problems.append(f"{key[1]} report from {key[0]} at {cycle} (addr {item['addr']})")
        elif kind in ("rollback", "fatal"):
            problems.append(f"{kind} at {cycle}")
    if applied != len(cycles):
        problems.append(f"{applied} errors applied of {len(cycles)} scheduled")

    # APB COUNTERS AGAINST THE INJECTION RECORD
    try:
        count_problems, total = check_safety_counts.check(upset, args.intake, args.flag_delay, quiet=True)
        problems += count_problems
    except (OSError, ValueError, KeyError) as error:
        problems.append(f"count check: {error}")
        total = 0

    summary = ", ".join(f"{unit}/{error_class} {count}" for (unit, error_class), count in sorted(reports.items()))
    print(f"{len(cycles)} single-bit TCM errors every {args.every} cycles from cycle {first} to {cycles[-1]}, "
          f"run of {tohost} cycles to TOHOST, {total} events counted ({summary or 'no report'})")
    for problem in problems[:20]:
        print(f"  {problem}")
    print(f"{'PASS' if not problems else 'FAIL'} scrub campaign {args.seed}: {len(problems)} problems")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
