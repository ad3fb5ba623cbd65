#!/usr/bin/env python3

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_safety_counts import read_events  # noqa: E402


def kind_of(instr):
    word = int(instr, 16)
    if word & 3 != 3:
        return "other"
    opcode, funct3 = word & 0x7F, (word >> 12) & 7
    if opcode == 0x23:
        return "store"
    if opcode == 0x73 and funct3 in (1, 5) and 0x3B0 <= word >> 20 <= 0x3BF:
        return "pmp"
    return "other"


def main():
    parser = argparse.ArgumentParser(description="Interrupts that met an instruction waiting in W: the "
                                                 "instruction commits only after the handler, from mepc.")
    parser.add_argument("events")
    parser.add_argument("--min-store", type=int, required=True)
    parser.add_argument("--min-pmp", type=int, required=True)
    args = parser.parse_args()
    try:
        events = read_events(args.events)
    except (OSError, ValueError) as error:
        print(f"FAIL {args.events}: {error}")
        return 1
    commits = [(cycle, item) for cycle, kind, item in events if kind == "commit"]
    problems, met = [], {"store": 0, "pmp": 0, "other": 0}
    position = 0
    for cycle, kind, item in events:
        if kind != "trap" or item.get("interrupt") != "1":
            continue
        while position < len(commits) and commits[position][0] <= cycle:
            position += 1
        before = commits[position - 1][0] if position else 0
        epc = item["epc"]
        after = next((entry for entry in commits[position:] if entry[1]["pc"] == epc), None)
        if after is None:
            problems.append(f"trap at edge {cycle}: the instruction at mepc {epc} never commits")
            continue
        # W held the instruction for at least two edges when the line won.
        if cycle - before >= 2:
            met[kind_of(after[1]["instr"])] += 1
    if met["store"] < args.min_store or met["pmp"] < args.min_pmp:
        problems.append(f"interrupts on a waiting store {met['store']} (need {args.min_store}), on a waiting PMP "
                        f"write {met['pmp']} (need {args.min_pmp})")
    for problem in problems[:10]:
        print(f"  {problem}")
    print(f"{'FAIL' if problems else 'PASS'} {args.events}: interrupts met a waiting store {met['store']} times, "
          f"a waiting PMP write {met['pmp']} times, other instructions {met['other']} times")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
