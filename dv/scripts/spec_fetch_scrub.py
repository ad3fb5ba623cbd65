#!/usr/bin/env python3

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_safety_counts import read_events  # noqa: E402

INIT_CYCLES = 16384
WINDOW = 16


def main():
    parser = argparse.ArgumentParser(description="ITCM walk slots against core fetches: the slot gives way to "
                                                 "a fetch and to nothing else.")
    parser.add_argument("--run", required=True, help="run folder with events.log and tcm.log")
    parser.add_argument("--min-moved", type=int, required=True,
                        help="fewest walk slots that must have given way to a fetch")
    args = parser.parse_args()
    problems = []
    try:
        events = read_events(os.path.join(args.run, "events.log"))
        releases = [cycle for cycle, kind, item in events if kind == "reset" and item["level"] == "1"]
        scrub, core = {}, set()
        with open(os.path.join(args.run, "tcm.log")) as file:
            for line in file:
                parts = line.split()
                if parts[1] != "i":
                    continue
                cycle = int(parts[0])
                if parts[2] == "scrub":
                    scrub.setdefault(cycle, parts[3])
                elif parts[3] == "r":
                    core.add(cycle)
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL {args.run}: {error}")
        return 1
    if len(releases) != 1 or not scrub:
        print(f"FAIL {args.run}: {len(releases)} releases and {len(scrub)} ITCM walk slots, expected one "
              "release and a walk")
        return 1

    # The first window starts in cycle 16,384 after the release, which the
    # trace numbers as the edge that ends it.
    start = releases[0] + 1 + INIT_CYCLES
    last = max(max(scrub), max(core, default=0))
    windows = moved = 0
    offsets = {}
    for window in range(start, last - WINDOW, WINDOW):
        slots = [cycle for cycle in range(window, window + WINDOW) if cycle in scrub]
        windows += 1
        if len(slots) != 1:
            problems.append(f"window from edge {window}: {len(slots)} walk slots")
            continue
        offset = slots[0] - window
        offsets[offset] = offsets.get(offset, 0) + 1
        if offset:
            moved += 1
        waited = [cycle for cycle in range(window, slots[0]) if cycle not in core]
        if waited:
            problems.append(f"window from edge {window}: walk slot at +{offset}, but no fetch held the port at "
                            f"edges {waited[:4]}")
    if moved < args.min_moved:
        problems.append(f"{moved} walk slots gave way to a fetch, {args.min_moved} needed")
    for problem in problems[:10]:
        print(f"  {problem}")
    spread = ", ".join(f"+{offset}: {count}" for offset, count in sorted(offsets.items()))
    print(f"{'FAIL' if problems else 'PASS'} {args.run}: {windows} ITCM walk windows, {moved} slots moved by a "
          f"fetch ({spread})")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
