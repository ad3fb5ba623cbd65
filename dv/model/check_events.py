#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from compare_commits import event_tuples  # noqa: E402

AXI_MEM_BASE = 0x40000000
AXI_DEV_BASE = 0x80000000
TOHOST = 0x80000000
WFI = 0x10500073
LINE_CAUSE = 0x80000010


def number(fields, key):
    return int(fields[key], 0)


def is_fence(instr):
    return instr & 0x707F == 0x000F


class AxiWrites:
    """Committed stores to AXI addresses paired with their AW, W and B handshakes in order."""

    def __init__(self, events):
        self.errors = []
        stores = [(cycle, number(f, "addr"), number(f, "data"))
                  for cycle, kind, f in events if kind == "commit" and "strb" in f and number(f, "addr") >= AXI_MEM_BASE]
        handshakes = {"aw": [], "w": [], "b": []}
        for cycle, kind, f in events:
            if kind == "axi" and f.get("ch") in handshakes:
                handshakes[f["ch"]].append((cycle, f))
        self.writes = []
        for index, (commit_cycle, address, data) in enumerate(stores):
            write = {"commit": commit_cycle, "addr": address, "data": data, "aw": None, "w": None, "b": None}
            if index < len(handshakes["aw"]):
                aw_cycle, aw = handshakes["aw"][index]
                if number(aw, "addr") & ~3 != address & ~3:
                    self.errors.append(f"store {index} at cycle {commit_cycle} to 0x{address:08x} "
                                       f"pairs with AW 0x{number(aw, 'addr'):08x} at cycle {aw_cycle}")
                write["aw"] = aw_cycle
            for channel in ("w", "b"):
                if index < len(handshakes[channel]):
                    write[channel] = handshakes[channel][index][0]
            if write["aw"] is None and address != TOHOST:
                self.errors.append(f"store at cycle {commit_cycle} to 0x{address:08x} never reached AW")
            self.writes.append(write)
        if len(handshakes["aw"]) > len(stores):
            self.errors.append(f"{len(handshakes['aw'])} AW handshakes for {len(stores)} committed stores")


def check_wfi_order(events, minimum):
    writes = AxiWrites(events)
    errors = list(writes.errors)
    checked = 0
    rises = [cycle for cycle, kind, f in events if kind == "irq" and f.get("level") == "1"]
    for cycle, kind, f in events:
        if kind != "commit" or number(f, "instr") != WFI:
            continue
        before = [rise for rise in rises if rise <= cycle]
        if not before:
            errors.append(f"WFI at cycle {cycle} woke with no line risen")
            continue
        rise = before[-1]
        checked += 1
        for write in writes.writes:
            if write["commit"] >= rise or write["addr"] >= AXI_DEV_BASE:
                continue
            if write["b"] is None or write["b"] > rise:
                errors.append(f"store to 0x{write['addr']:08x} committed at cycle {write['commit']}: write response "
                              f"at cycle {write['b']}, after the wake line rose at cycle {rise} (WFI at {cycle})")
    return errors, checked


def check_fence_order(events, minimum):
    writes = AxiWrites(events)
    errors = list(writes.errors)
    checked = 0
    fences = [cycle for cycle, kind, f in events if kind == "commit" and is_fence(number(f, "instr"))]
    for fence in fences:
        older = [w for w in writes.writes if w["commit"] < fence and w["addr"] < AXI_DEV_BASE]
        doorbells = [w for w in writes.writes if w["commit"] > fence and w["addr"] >= AXI_DEV_BASE]
        if not doorbells:
            continue
        doorbell = doorbells[0]
        if doorbell["aw"] is None or doorbell["w"] is None:
            errors.append(f"device write after the FENCE at cycle {fence} never reached the bus")
            continue
        checked += 1 if older else 0
        for write in older:
            if write["b"] is None or write["b"] >= min(doorbell["aw"], doorbell["w"]):
                errors.append(f"store to 0x{write['addr']:08x} before the FENCE at cycle {fence}: write response at "
                              f"cycle {write['b']}, device write AW {doorbell['aw']} W {doorbell['w']}")
    return errors, checked


def check_axi_order(events, minimum):
    writes = AxiWrites(events)
    errors = list(writes.errors)

    # The run ends when the TOHOST write reaches the slave, before its response
    errors += [f"store to 0x{w['addr']:08x} committed at cycle {w['commit']} has no write response"
               for w in writes.writes if w["b"] is None and w["addr"] != TOHOST]
    reads = met = unissued = 0
    for cycle, kind, f in events:
        if kind != "axi" or f.get("ch") != "ar" or not AXI_MEM_BASE <= number(f, "addr") < AXI_DEV_BASE:
            continue
        reads += 1
        address = number(f, "addr")

        # A store committed by the edge after the AR is older than the load,
        # because a load commits only after its read data. Only a store already
        # on AW waits for its response. A store still in the buffer gives its
        # bytes by forwarding, and the read may go.
        older = [w for w in writes.writes if w["addr"] & ~3 == address & ~3 and w["commit"] <= cycle + 1]
        issued = [w for w in older if w["aw"] is not None and w["aw"] < cycle]
        unissued += len(issued) < len(older)
        for w in issued:
            if w["b"] is None or w["b"] >= cycle:
                errors.append(f"AR to 0x{address:08x} at cycle {cycle}, the older store committed at cycle "
                              f"{w['commit']} was on AW at cycle {w['aw']} and got its write response at cycle "
                              f"{w['b']}")
        met += bool(older) and max(older, key=lambda w: w["commit"]) in issued
    print(f"{reads} AXI memory reads, {met} behind a store to their word on the bus, {unissued} with an older store "
          "to their word not yet on AW (not checked)")
    return errors, met


def instruction_kind(instr):
    if instr & 3 != 3:
        return "other"
    opcode, funct3 = instr & 0x7F, (instr >> 12) & 7
    if opcode == 0x23:
        return "store"
    if opcode == 0x73 and funct3 in (1, 5) and 0x3B0 <= instr >> 20 <= 0x3BF:
        return "pmp"
    return "other"


def check_irq_wait(events, minimum, min_pmp):
    """An instruction that an interrupt meets waiting in W commits after the handler, from mepc"""
    errors, met = [], {"store": 0, "pmp": 0, "other": 0}
    commits = [(cycle, f) for cycle, kind, f in events if kind == "commit"]
    position = 0
    for cycle, kind, f in events:
        if kind != "trap" or f.get("interrupt") != "1":
            continue
        while position < len(commits) and commits[position][0] <= cycle:
            position += 1
        before = commits[position - 1][0] if position else 0
        after = next((entry for entry in commits[position:] if entry[1]["pc"] == f["epc"]), None)
        if after is None:
            errors.append(f"trap at cycle {cycle}: the instruction at mepc {f['epc']} never commits")
            continue

        # W held the instruction for at least two edges when the line won
        if cycle - before >= 2:
            met[instruction_kind(number(after[1], "instr"))] += 1
    print(f"interrupts met a waiting store {met['store']} times, a waiting PMP write {met['pmp']} times, other "
          f"instructions {met['other']} times")
    if met["pmp"] < min_pmp:
        errors.append(f"interrupts on a waiting PMP write {met['pmp']}, at least {min_pmp} needed")
    return errors, met["store"]


def check_irq_latency(events, minimum):
    errors = []
    latencies = {}
    rise = {}
    rises = 0
    for cycle, kind, f in events:
        if kind == "irq":
            line = number(f, "line")
            if f.get("level") == "1":
                rise[line] = cycle
                rises += 1
            else:
                rise.pop(line, None)
        elif kind == "trap" and f.get("interrupt") == "1":
            cause = number(f, "cause")
            line = cause - LINE_CAUSE
            if not 0 <= line < 32:
                errors.append(f"trap at cycle {cycle} with cause 0x{cause:08x}, not a line")
                continue
            if line not in rise:
                errors.append(f"trap at cycle {cycle} for line {line}, which is low")
                continue
            # The model checks the entry cycle, so the latency is only counted here
            latency = cycle - rise.pop(line)
            latencies[latency] = latencies.get(latency, 0) + 1
    traps = sum(latencies.values())
    if traps != rises:
        errors.append(f"{rises} line rises but {traps} traps")
    summary = ", ".join(f"{count} at {latency}" for latency, count in sorted(latencies.items()))
    print(f"interrupt entry, edges from the line drive to the trap: {summary or 'none'}")
    return errors, traps


def main():
    parser = argparse.ArgumentParser(description="ordering and timing checks on a harness events.log")
    parser.add_argument("check", choices=["wfi-order", "fence-order", "irq-latency", "axi-order", "irq-wait"])
    parser.add_argument("events")
    parser.add_argument("--min-count", type=int, default=1,
                        help="fewest WFIs, FENCEs, traps, AXI memory reads behind a store to their word on the bus, "
                             "or interrupts on a waiting store checked for a pass")
    parser.add_argument("--min-pmp", type=int, default=0, help="irq-wait: fewest interrupts on a waiting PMP write")
    options = parser.parse_args()

    try:
        events = event_tuples(options.events)
    except (OSError, ValueError) as error:
        print(f"FAIL {options.check}: {error}")
        return 1
    if not any(kind == "end" for _, kind, _ in events):
        print(f"FAIL {options.check}: the run has no end event")
        return 1

    if options.check == "wfi-order":
        errors, checked = check_wfi_order(events, options.min_count)
    elif options.check == "fence-order":
        errors, checked = check_fence_order(events, options.min_count)
    elif options.check == "axi-order":
        errors, checked = check_axi_order(events, options.min_count)
    elif options.check == "irq-wait":
        errors, checked = check_irq_wait(events, options.min_count, options.min_pmp)
    else:
        errors, checked = check_irq_latency(events, options.min_count)

    for error in errors[:10]:
        print(f"MISMATCH {error}")
    if checked < options.min_count:
        errors.append("too few cases")
        print(f"FAIL {options.check}: {checked} cases checked, at least {options.min_count} needed")
        return 1
    if errors:
        print(f"FAIL {options.check}: {len(errors)} errors in {checked} cases")
        return 1
    print(f"PASS {options.check}: {checked} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
