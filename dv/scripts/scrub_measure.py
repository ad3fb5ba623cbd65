#!/usr/bin/env python3

import argparse
import os
import shutil
import subprocess
import sys

TCM_WORDS = 16384
INIT_CYCLES = 16384
RESET_PC = 0x10000000
SM_COMMAND = 0x00008
COMMAND_RESET = 0xA5C30002


def read_release(folder):
    """Edge after which rst_ni rose for the last time."""
    release = None
    with open(os.path.join(folder, "events.log")) as file:
        for line in file:
            parts = line.split()
            if len(parts) >= 3 and parts[1] == "reset" and parts[2] == "level=1":
                release = int(parts[0])
    return release


def read_slots(folder):
    slots = {"i": [], "d": []}
    with open(os.path.join(folder, "tcm.log")) as file:
        for number, line in enumerate(file, 1):
            parts = line.split()
            if len(parts) == 5 and parts[1] == "c":
                continue
            if len(parts) != 5 or parts[1] not in slots or parts[3] not in ("r", "w"):
                raise ValueError(f"tcm.log:{number}: unparsed line: {line.strip()}")
            slots[parts[1]].append((int(parts[0]), parts[2], parts[3], int(parts[4])))
    return slots


def analyse(slots, walk_start, end, window):
    """Walk order, slot share and revisit intervals of the scrubber slots of one TCM."""
    problems = []
    scrub = [slot for slot in slots if slot[1] == "scrub"]
    reads = [(cycle, address) for cycle, _, kind, address in scrub if kind == "r"]

    # WALK ORDER FROM WORD 0
    expected = 0
    for cycle, address in reads:
        if address != expected:
            problems.append(f"walk read word {address} at {cycle}, expected word {expected}")
            break
        expected = (expected + 1) % TCM_WORDS

    # SLOTS PER SCRUB WINDOW
    # The windows are the scrubber's own, 16 cycles from the end of the
    # initialization. Any 16 consecutive cycles can hold two grants, one
    # late in a window and one early in the next, so that count is printed
    # but not checked.
    cycles = [slot[0] for slot in scrub]
    per_window = {}
    for cycle in cycles:
        per_window[(cycle - walk_start) // window] = per_window.get((cycle - walk_start) // window, 0) + 1
    largest = max(per_window.values(), default=0)
    sliding = 0
    first = 0
    for last in range(len(cycles)):
        while cycles[last] - cycles[first] >= window:
            first += 1
        sliding = max(sliding, last - first + 1)
    windows = (end - walk_start) // window
    if windows > 2 and len(per_window) < windows - 1:
        problems.append(f"{windows - len(per_window)} of {windows} scrub windows without a granted slot")

    # REVISITS
    seen = {}
    longest, longest_word = 0, None
    for cycle, address in reads:
        since = seen.get(address, walk_start)
        if cycle - since > longest:
            longest, longest_word = cycle - since, address
        seen[address] = cycle
    unvisited_for = max((end - seen.get(address, walk_start) for address in range(TCM_WORDS)), default=0)
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    return {
        "problems": problems,
        "slots": len(scrub),
        "reads": len(reads),
        "writes": len(scrub) - len(reads),
        "largest": largest,
        "sliding": sliding,
        "share": len(scrub) / max(end - walk_start, 1),
        "longest": longest,
        "longest_word": longest_word,
        "open": unvisited_for,
        "mean_gap": sum(gaps) / len(gaps) if gaps else 0.0,
        "max_gap": max(gaps) if gaps else 0,
    }


def main():
    parser = argparse.ArgumentParser(description="Scrubber revisit interval and port share from the TCM port trace.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="scrub-measure")
    parser.add_argument("--latency", default="0:6")
    parser.add_argument("--max-cycles", type=int, default=2000000)
    parser.add_argument("--bound", type=int, default=1 << 19, help="longest revisit interval allowed")
    parser.add_argument("--window", type=int, default=16, help="one scrubber slot allowed per this many cycles")
    parser.add_argument("--full", action="store_true",
                        help="require two visits of every word, so the revisit interval is measured, not projected")
    parser.add_argument("--controlled-resets", type=int, default=0,
                        help="COMMAND resets spread over the run, which the walk must carry on across")
    parser.add_argument("--reset-every", type=int, default=5000)
    args = parser.parse_args()

    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    command = [args.harness, f"+elf={args.elf}", f"+out={args.out}", f"+seed={args.seed}",
               f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}", "+tcm_trace"]
    if args.controlled_resets:
        # The release is at edge 8 in every run without a system reset.
        schedule = os.path.join(args.out, "resets.apb")
        with open(schedule, "w") as file:
            for number in range(1, args.controlled_resets + 1):
                file.write(f"{9 + INIT_CYCLES + number * args.reset_every + 7 * number} write "
                           f"0x{SM_COMMAND:05x} 0x{COMMAND_RESET:08x}\n")
        command.append(f"+apb={schedule}")
    with open(os.path.join(args.out, "harness.out"), "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    text = open(os.path.join(args.out, "harness.out")).read().strip().splitlines()
    if status != 0:
        print("FAIL scrub measure: harness run failed\n  " + "\n  ".join(text[-6:]))
        return 1
    if not os.path.isfile(os.path.join(args.out, "tcm.log")):
        print("FAIL scrub measure: no tcm.log, the scrubber monitor is not in the harness build")
        return 1

    release = read_release(args.out)
    if args.controlled_resets:
        commands, restarts = 0, 0
        with open(os.path.join(args.out, "events.log")) as file:
            for line in file:
                parts = line.split()
                if parts[1] == "apb" and "addr=0x00008" in parts and "slverr=0" in parts:
                    commands += 1
                elif parts[1] == "commit" and parts[2] == f"pc=0x{RESET_PC:08x}":
                    restarts += 1
        if commands != args.controlled_resets or restarts != args.controlled_resets + 1:
            print(f"FAIL scrub measure: {commands} controlled resets accepted and {restarts} starts at the reset PC, "
                  f"expected {args.controlled_resets} and {args.controlled_resets + 1}")
            return 1
        print(f"{commands} controlled resets, every {args.reset_every} cycles from the end of the initialization")
    end = int(text[-1].split("cycles=")[1].split()[0])
    walk_start = release + 1 + INIT_CYCLES
    try:
        slots = read_slots(args.out)
    except ValueError as error:
        print(f"FAIL scrub measure: {error}")
        return 1

    failures = 0
    for side, name in (("i", "ITCM"), ("d", "DTCM")):
        result = analyse(slots[side], walk_start, end, args.window)
        problems = list(result["problems"])
        if result["reads"] == 0:
            problems.append("no walk read in the run")
        if result["largest"] > 1:
            problems.append(f"{result['largest']} scrubber slots in one scrub window of {args.window} cycles")
        started = (end - walk_start) // args.window + 1
        if result["slots"] > started:
            problems.append(f"{result['slots']} scrubber slots in {started} scrub windows")
        # A pass at the measured read rate, plus a whole window of grant offset
        projected = round(TCM_WORDS * (end - walk_start) / max(result["reads"], 1)) + args.window
        if args.full:
            if result["reads"] < 2 * TCM_WORDS:
                problems.append(f"only {result['reads']} walk reads, two passes need {2 * TCM_WORDS}")
            worst = max(result["longest"], result["open"])
            if worst >= args.bound:
                problems.append(f"word {result['longest_word']} revisited after {result['longest']} cycles, "
                                f"longest open interval {result['open']}, bound {args.bound}")
        elif projected >= args.bound:
            problems.append(f"the read rate projects a revisit interval of {projected} cycles, bound {args.bound}")
        failures += bool(problems)
        print(f"{'PASS' if not problems else 'FAIL'} {name}: {result['reads']} walk reads, {result['writes']} "
              f"write-backs, at most {result['largest']} slot(s) per scrub window ({result['sliding']} in any "
              f"{args.window} cycles), share {result['share']:.5f}, slot gap "
              f"mean {result['mean_gap']:.2f} max {result['max_gap']} cycles, "
              + (f"longest revisit {result['longest']} cycles (word {result['longest_word']}), "
                 f"longest open {result['open']} cycles" if args.full else
                 f"projected revisit {projected} cycles")
              + f", bound {args.bound}")
        for problem in problems[:5]:
            print(f"  {problem}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
