#!/usr/bin/env python3

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_safety_counts import read_events  # noqa: E402

AXI_MEMORY_BASE, AXI_DEVICE_BASE = 0x40000000, 0x80000000
TOHOST = 0x80000000


def axi_stores(events):
    """Committed AXI stores in order, paired with their AW, W and B handshakes."""
    stores = [{"commit": cycle, "addr": int(item["addr"], 16)} for cycle, kind, item in events
              if kind == "commit" and "addr" in item and int(item["addr"], 16) >= AXI_MEMORY_BASE]
    handshakes = {"aw": [], "w": [], "b": []}
    for cycle, kind, item in events:
        if kind == "axi" and item.get("ch") in handshakes:
            handshakes[item["ch"]].append((cycle, item))
    problems = []
    if len(handshakes["aw"]) != len(stores):
        problems.append(f"{len(stores)} AXI stores committed, {len(handshakes['aw'])} AW handshakes")
    for store, (cycle, item) in zip(stores, handshakes["aw"]):
        if int(item["addr"], 16) & ~3 != store["addr"] & ~3:
            problems.append(f"AW at edge {cycle} to {item['addr']}, the store committed at edge "
                            f"{store['commit']} is to 0x{store['addr']:08x}")
            break
        store["aw"] = cycle
    for store, (cycle, _) in zip(stores, handshakes["b"]):
        store["b"] = cycle
    # The run ends when the TOHOST write reaches the slave, before its response.
    for store in stores:
        if "b" not in store and store["addr"] != TOHOST:
            problems.append(f"store to 0x{store['addr']:08x} committed at edge {store['commit']} has no write "
                            "response")
    return stores, problems


def check(events):
    stores, problems = axi_stores(events)
    reads = [(cycle, int(item["addr"], 16)) for cycle, kind, item in events
             if kind == "axi" and item.get("ch") == "ar" and AXI_MEMORY_BASE <= int(item["addr"], 16) < AXI_DEVICE_BASE]
    met = unissued = 0
    for cycle, address in reads:
        word = address & ~3
        # A store committed by the edge after the AR is older than the load,
        # because a load commits only after its read data.
        older = [store for store in stores if store["addr"] & ~3 == word and store["commit"] <= cycle + 1]

        # Only a store already on AW waits for its response. A store still in
        # the buffer gives its bytes by forwarding, and the read may go.
        issued = [store for store in older if store.get("aw", cycle) < cycle]
        unissued += any(store.get("aw", cycle) >= cycle for store in older)
        for store in issued:
            if store.get("b", cycle) >= cycle:
                problems.append(f"AR to 0x{address:08x} at edge {cycle}, the older store committed at edge "
                                f"{store['commit']} was on AW at edge {store['aw']} and got its write response "
                                f"at edge {store.get('b', 'never')}")
        if older and max(older, key=lambda store: store["commit"]).get("aw", cycle) < cycle:
            met += 1
    return problems, met, unissued, len(reads)


def main():
    parser = argparse.ArgumentParser(description="AXI memory reads against the write responses of older stores "
                                                 "to the same word.")
    parser.add_argument("--min-met", type=int, required=True,
                        help="fewest reads whose youngest older store to their word is already on AW")
    parser.add_argument("events", nargs="+")
    args = parser.parse_args()
    failed = 0
    for path in args.events:
        try:
            problems, met, unissued, reads = check(read_events(path))
        except (OSError, ValueError, KeyError) as error:
            problems, met, unissued, reads = [f"{error}"], 0, 0, 0
        if met < args.min_met:
            problems.append(f"only {met} reads behind a store to their word on the bus, {args.min_met} needed")
        for problem in problems[:10]:
            print(f"  {problem}")
        print(f"{'FAIL' if problems else 'PASS'} {path}: {reads} AXI memory reads, {met} behind a store to "
              f"their word on the bus, {unissued} with an older store to their word not yet on AW (not checked)")
        failed += bool(problems)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
