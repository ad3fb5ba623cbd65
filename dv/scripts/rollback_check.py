#!/usr/bin/env python3

import argparse
import json
import os
import shutil
import subprocess
import sys

RESET_PC = 0x10000000
TOHOST = 0x80000000
AXI_MEMORY = 0x40000000
AXI_DEVICE = 0x80000000
LOCAL_DEVICE = 0x03000000
LOCAL_SIZE = 0x10000
RESTORE_WINDOW = 128
UNIT_DECODE = 1
MRET = 0x30200073
SPIKE_RETRIES = 6
RUN_SPIKE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "spike", "run_spike.sh")

# mcycle, mcycleh, cycle, cycleh, time, timeh, minstret, minstreth, instret, instreth
MASKED_CSRS = {0xB00, 0xB80, 0xC00, 0xC80, 0xC01, 0xC81, 0xB02, 0xB82, 0xC02, 0xC82}


def fields(tokens):
    values = {}
    for token in tokens:
        if "=" in token:
            key, value = token.split("=", 1)
            values[key] = value
    return values


def number(text):
    return int(text, 0)


def read_events(path):
    events = []
    with open(path) as file:
        for line in file:
            tokens = line.split()
            if len(tokens) < 2 or not tokens[0].isdigit():
                continue
            event = fields(tokens[2:])
            event["cycle"] = int(tokens[0])
            event["kind"] = tokens[1]
            event["text"] = line.rstrip("\n")
            events.append(event)
    # A trap in the cycle of a rollback is applied on top of the restored state
    for index in range(len(events) - 1):
        first, second = events[index], events[index + 1]
        if first["kind"] == "trap" and second["kind"] == "rollback" and first["cycle"] == second["cycle"]:
            events[index], events[index + 1] = second, first
    return events


def instruction_class(instr):
    """plain, load, store, system or divide, for the restore time samples"""
    if instr & 3 != 3:
        quadrant, funct3 = instr & 3, (instr >> 13) & 7
        if (quadrant, funct3) in ((0, 2), (2, 2)):
            return "load"
        if (quadrant, funct3) in ((0, 6), (2, 6)):
            return "store"
        if quadrant == 2 and funct3 == 4 and (instr >> 2) & 31 == 0 and (instr >> 12) & 1:
            return "system"
        return "plain"
    opcode = instr & 0x7F
    if opcode == 0x03:
        return "load"
    if opcode == 0x23:
        return "store"
    if opcode in (0x73, 0x0F):
        return "system"
    if opcode == 0x33 and instr >> 25 == 1 and (instr >> 12) & 7 >= 4:
        return "divide"
    return "plain"


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def successor(commit, registers):
    """PC that follows a committed instruction, None after mret, whose target is mepc"""
    pc, instr = commit["pc"], commit["instr"]
    bit = lambda n: (instr >> n) & 1  # noqa: E731
    value = lambda r: registers[r] & 0xFFFFFFFF  # noqa: E731
    if instr & 3 != 3:
        quadrant, funct3 = instr & 3, (instr >> 13) & 7
        if quadrant == 1 and funct3 in (1, 5):  # c.jal, c.j
            offset = bit(12) << 11 | bit(11) << 4 | ((instr >> 9) & 3) << 8 | bit(8) << 10 | bit(7) << 6 | \
                bit(6) << 7 | ((instr >> 3) & 7) << 1 | bit(2) << 5
            return (pc + signed(offset, 12)) & 0xFFFFFFFF
        if quadrant == 1 and funct3 in (6, 7):  # c.beqz, c.bnez
            offset = bit(12) << 8 | ((instr >> 10) & 3) << 3 | ((instr >> 5) & 3) << 6 | \
                ((instr >> 3) & 3) << 1 | bit(2) << 5
            taken = (value(((instr >> 7) & 7) + 8) == 0) == (funct3 == 6)
            return (pc + signed(offset, 9)) & 0xFFFFFFFF if taken else pc + 2
        if quadrant == 2 and funct3 == 4 and (instr >> 2) & 31 == 0 and (instr >> 7) & 31:  # c.jr, c.jalr
            return value((instr >> 7) & 31) & ~1
        return pc + 2
    opcode = instr & 0x7F
    first, second = value((instr >> 15) & 31), value((instr >> 20) & 31)
    if opcode == 0x6F:
        offset = bit(31) << 20 | ((instr >> 12) & 0xFF) << 12 | bit(20) << 11 | ((instr >> 21) & 0x3FF) << 1
        return (pc + signed(offset, 21)) & 0xFFFFFFFF
    if opcode == 0x67:
        return (first + signed(instr >> 20, 12)) & 0xFFFFFFFE
    if opcode == 0x63:
        offset = bit(31) << 12 | bit(7) << 11 | ((instr >> 25) & 0x3F) << 5 | ((instr >> 8) & 0xF) << 1
        taken = {0: first == second, 1: first != second, 4: signed(first, 32) < signed(second, 32),
                 5: signed(first, 32) >= signed(second, 32), 6: first < second, 7: first >= second}
        return (pc + signed(offset, 13)) & 0xFFFFFFFF if taken[(instr >> 12) & 7] else pc + 4
    return None if instr == MRET else pc + 4


def masked(instr):
    return instr & 3 == 3 and instr & 0x7F == 0x73 and (instr >> 12) & 7 != 0 and (instr >> 20) in MASKED_CSRS


def commit_key(commit, values=True):
    key = [commit["pc"], commit["instr"], commit["priv"], commit.get("store")]
    if values and not masked(commit["instr"]):
        key.append(commit.get("rd"))
    return tuple(key)


def read_spike(path):
    commits = []
    with open(path) as file:
        for text in file:
            tokens = text.split()
            if len(tokens) < 5 or tokens[0] != "core":
                continue
            pc = int(tokens[3], 16)
            instr = int(tokens[4].strip("()"), 16)
            commit = {"pc": pc, "instr": instr, "priv": int(tokens[2]), "rd": None, "store": None}
            rest = tokens[5:]
            i = 0
            while i < len(rest):
                if rest[i].startswith("x") and rest[i][1:].isdigit() and i + 1 < len(rest):
                    if rest[i] != "x0":
                        commit["rd"] = (int(rest[i][1:]), int(rest[i + 1], 16))
                    i += 2
                elif rest[i] == "mem" and i + 2 < len(rest) and rest[i + 2].startswith("0x"):
                    size = (len(rest[i + 2]) - 2) // 2
                    address = int(rest[i + 1], 16)
                    commit["store"] = (address, int(rest[i + 2], 16), size)
                    i += 3
                else:
                    i += 2
            commits.append(commit)
    start = next((i for i, c in enumerate(commits) if c["pc"] == RESET_PC), None)
    return commits[start:] if start is not None else []


class Run:
    def __init__(self, events, choices=None):
        self.events = events
        self.choices = choices or {}  # rollback number -> rank among the consistent boundaries
        self.kept = []          # edited stream, commits and traps in order
        self.discarded = []     # commits dropped by rollbacks
        self.dropped = set()    # indices in events of the commits and traps dropped by rollbacks
        self.rollbacks = []
        self.problems = []
        self.restore_samples = []  # (offset, class of the first commit)
        self.build()

    def commit_from(self, event, at):
        commit = {"pc": number(event["pc"]), "instr": number(event["instr"]), "priv": int(event["priv"]),
                  "rd": None, "store": None, "cycle": event["cycle"], "devload": event.get("devload") == "1",
                  "event": at}
        if "rd" in event and int(event["rd"]) != 0:
            commit["rd"] = (int(event["rd"]), number(event["data"]))
        if "addr" in event:
            strobe = number(event["strb"])
            lane = next(bit for bit in range(4) if strobe >> bit & 1)
            size = bin(strobe).count("1")
            value = number(event["data"]) & ((1 << (8 * size)) - 1)
            commit["store"] = ((number(event["addr"]) & ~3) | lane, value, size)
        return commit

    @staticmethod
    def next_pc(items, index):
        """PC that follows the first `index` commits of items, or None when unknown"""
        return items[index]["pc"] if index < len(items) else None

    def build(self):
        pending_devload = []
        open_rollback = None
        for at, event in enumerate(self.events):
            kind = event["kind"]
            if kind == "commit":
                commit = self.commit_from(event, at)
                if commit["devload"]:
                    pending_devload.append(commit)
                self.kept.append(commit)
                if open_rollback is not None:
                    open_rollback["after"].append(commit)
                    if "first_commit" not in open_rollback:
                        open_rollback["first_commit"] = event["cycle"]
                        if not open_rollback["trap_between"]:
                            self.restore_samples.append((event["cycle"] - open_rollback["cycle"],
                                                         instruction_class(commit["instr"])))
                            self.refetch(open_rollback, commit["pc"], "the first commit")
            elif kind == "devret":
                if pending_devload:
                    commit = pending_devload.pop(0)
                    if int(event["rd"]) != 0:
                        commit["rd"] = (int(event["rd"]), number(event["data"]))
            elif kind == "trap":
                self.kept.append({"trap": True, "cycle": event["cycle"], "epc": number(event["epc"]),
                                  "interrupt": event["interrupt"] == "1", "event": at})
                if open_rollback is not None and "first_commit" not in open_rollback:
                    if not open_rollback["trap_between"]:
                        self.refetch(open_rollback, number(event["epc"]), "mepc of the first trap")
                    open_rollback["trap_between"] = True
                    open_rollback["trap_cycle"] = event["cycle"]
                    open_rollback["trap_epc"] = number(event["epc"])
            elif kind == "rollback":
                if open_rollback is not None:
                    self.settle(open_rollback)
                open_rollback = {"cycle": event["cycle"], "pc": number(event["pc"]), "after": [],
                                 "trap_between": False, "start": len(self.kept), "w_pc": None,
                                 "number": len(self.rollbacks)}
                self.rollbacks.append(open_rollback)
            elif kind == "error" and event["class"] == "1" and int(event["unit"]) == UNIT_DECODE and \
                    open_rollback is not None and event["cycle"] == open_rollback["cycle"]:
                # A register file rollback reports the PC of the instruction in
                # W, a DTCM rollback the load address instead.
                open_rollback["w_pc"] = number(event["addr"])
            elif kind == "reset":
                if event.get("level") == "0" and self.kept:
                    self.problems.append("a system reset in mid-run is outside the rollback check")
        if open_rollback is not None:
            self.settle(open_rollback)

    def refetch(self, rollback, pc, what):
        if pc != rollback["pc"]:
            self.problems.append(f"rollback at cycle {rollback['cycle']} to 0x{rollback['pc']:08x}: {what} after "
                                 f"it is at 0x{pc:08x}")

    @staticmethod
    def latest_next_pc(before):
        """Next PC after every commit and trap so far, None when the stream does not tell it"""
        if not before:
            return RESET_PC
        if "trap" in before[-1]:
            return None
        registers = [0] * 32
        for item in before[:-1]:
            if "trap" not in item and item["rd"]:
                registers[item["rd"][0]] = item["rd"][1]
        return successor(before[-1], registers)

    def settle(self, rollback):
        """Drops the commits back to the restore point of one rollback."""
        start = rollback["start"]
        before = self.kept[:start]
        after = self.kept[start:]
        commits_before = [i for i, item in enumerate(before) if "trap" not in item]
        last_device = max((i for i, item in enumerate(before) if item.get("devload")), default=-1)
        replay = []
        for item in after:
            if "trap" in item:
                break
            replay.append(item)
        candidates = []
        # Boundaries from the latest back to the window, keeping any issued device load
        for back in range(0, min(RESTORE_WINDOW, len(commits_before)) + 1):
            boundary = commits_before[-back] if back else len(before)
            if boundary <= last_device:
                break
            following = before[boundary:]
            if following:
                next_pc = following[0]["epc"] if "trap" in following[0] else following[0]["pc"]
            else:
                next_pc = rollback["w_pc"] if rollback["w_pc"] is not None else self.latest_next_pc(before)
            # An unknown next PC (after mret or a trap) leaves the candidate to Spike
            if next_pc is not None and next_pc != rollback["pc"]:
                continue
            dropped = [item for item in following if "trap" not in item]
            overlap = min(len(dropped), len(replay))
            consistent = all(commit_key(dropped[i], not dropped[i]["devload"]) ==
                             commit_key(replay[i], not replay[i]["devload"]) for i in range(overlap))
            candidates.append((boundary, len(dropped), overlap, consistent))

        # The boundary whose dropped commits the replay repeats at the greatest
        # length comes first, because a short repeat can be chance (one commit
        # at the rollback PC that writes the same value). An empty overlap
        # proves nothing, so ties keep the latest boundary. Spike settles what
        # is left by a rerun with another rank.
        best = None
        ranked = sorted((c for c in candidates if c[3]), key=lambda c: -c[2])
        rollback["alternatives"] = len(ranked)
        if ranked:
            best = ranked[min(self.choices.get(rollback["number"], 0), len(ranked) - 1)][:2]
        elif candidates:
            best = candidates[0][:2]
        if best is None:
            self.problems.append(f"rollback at cycle {rollback['cycle']} to 0x{rollback['pc']:08x}: no commit "
                                 f"boundary with that next PC within {RESTORE_WINDOW} commits")
            return
        boundary, dropped_count = best
        rollback["discarded"] = dropped_count
        self.discarded.extend(item for item in before[boundary:] if "trap" not in item)
        self.dropped.update(item["event"] for item in before[boundary:])
        self.kept = before[:boundary] + after
        rollback["start_boundary"] = boundary

    def commits(self):
        return [item for item in self.kept if "trap" not in item]

    def design_trace(self, path):
        """events.log as Spike must follow it, without the dropped commits and traps

        A device load issues at commit and the restore point never lies before
        it, so every device read at the ports belongs to a load of the edited
        stream and keeps its place.
        """
        with open(path, "w") as out:
            for at, event in enumerate(self.events):
                if at not in self.dropped and event["kind"] != "rollback":
                    out.write(event["text"] + "\n")


def compare_spike(commits, spike):
    end = next((i for i, c in enumerate(commits) if c["store"] and c["store"][0] == TOHOST), None)
    if end is None:
        return "no committed store to TOHOST"
    for index in range(end):
        mine = commits[index]
        theirs = spike[index] if index < len(spike) else None
        if theirs is None:
            return f"commit {index} at 0x{mine['pc']:08x}: Spike ended"
        if commit_key(mine) != commit_key(theirs):
            return (f"commit {index} (cycle {mine['cycle']}): expected pc 0x{theirs['pc']:08x} "
                    f"instr 0x{theirs['instr']:x} rd {theirs['rd']} store {theirs['store']}, seen pc "
                    f"0x{mine['pc']:08x} instr 0x{mine['instr']:x} rd {mine['rd']} store {mine['store']}")
    return None


def axi_writes(events):
    addresses, beats, writes = [], [], []
    for event in events:
        if event["kind"] != "axi":
            continue
        if event["ch"] == "aw":
            addresses.append((event["cycle"], number(event["addr"])))
        elif event["ch"] == "w":
            beats.append((number(event["data"]), number(event["strb"])))
    for (cycle, address), (data, strobe) in zip(addresses, beats):
        lanes = {(address & ~3) + lane: (data >> (8 * lane)) & 0xFF for lane in range(4) if strobe >> lane & 1}
        writes.append((cycle, address, lanes))
    return writes


def store_lanes(store):
    address, value, size = store
    return {address + i: (value >> (8 * i)) & 0xFF for i in range(size)}


def check_axi(run):
    """Every AXI write is a store of the edited stream, once and in order."""
    expected = [c for c in run.commits() if c["store"] and c["store"][0] >= AXI_MEMORY]
    discarded = [store_lanes(c["store"]) for c in run.discarded if c["store"] and c["store"][0] >= AXI_MEMORY]
    seen = axi_writes(run.events)
    leaked, problems, next_expected = 0, [], 0
    for cycle, address, lanes in seen:
        if next_expected < len(expected) and store_lanes(expected[next_expected]["store"]) == lanes:
            next_expected += 1
            continue
        if lanes in discarded:
            leaked += 1
            problems.append(f"AXI write at cycle {cycle} to 0x{address:08x} is a store of a discarded interval")
        else:
            want = expected[next_expected]["store"] if next_expected < len(expected) else None
            problems.append(f"AXI write at cycle {cycle} to 0x{address:08x} {lanes} does not match the next "
                            f"store of the edited stream {want}")
    missing = [c for c in expected[next_expected:] if c["store"][0] != TOHOST]
    tohost_reached = any(lanes and min(lanes) == TOHOST for _, _, lanes in seen)
    if missing and tohost_reached:
        problems.append(f"{len(missing)} stores of the edited stream never reached AXI, first at "
                        f"0x{missing[0]['pc']:08x}")
    return leaked, problems


def device_store(store):
    return store is not None and (store[0] >= AXI_DEVICE or LOCAL_DEVICE <= store[0] < LOCAL_DEVICE + LOCAL_SIZE)


def check_devices(run):
    """Device reads and writes at the AXI and local ports equal those of the edited stream."""
    local = [e for e in run.events if e["kind"] == "ldev"]
    reads = sum(1 for e in run.events if e["kind"] == "axi" and e["ch"] == "ar" and number(e["addr"]) >= AXI_DEVICE) + \
        sum(1 for e in local if e["write"] == "0")
    writes = sum(1 for e in run.events if e["kind"] == "axi" and e["ch"] == "aw" and number(e["addr"]) >= AXI_DEVICE) + \
        sum(1 for e in local if e["write"] == "1")
    commits = run.commits()
    expected_reads = sum(1 for c in commits if c["devload"])
    expected_writes = sum(1 for c in commits if device_store(c["store"]))
    duplicated = max(0, reads - expected_reads) + max(0, writes - expected_writes)
    problems = []
    if reads != expected_reads:
        problems.append(f"{reads} device reads on AXI and the local port, {expected_reads} device loads in the "
                        f"edited stream")
    if writes != expected_writes:
        problems.append(f"{writes} device writes on AXI and the local port, {expected_writes} device stores in the "
                        f"edited stream")
    return duplicated, problems


def masked_events(source, target):
    """Copy of events.log with write data outside the strobes cleared, which AXI leaves free."""
    with open(source) as text, open(target, "w") as out:
        for line in text:
            tokens = line.split()
            if len(tokens) > 4 and tokens[1] == "axi" and tokens[2] == "ch=w":
                data, strobe = int(tokens[3][5:], 16), int(tokens[4][5:], 16)
                keep = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
                tokens[3] = f"data=0x{data & keep:08x}"
                line = " ".join(tokens) + "\n"
            out.write(line)


def spike_difference(run, folder, elf):
    """First difference between the edited stream and Spike following it, None when they match"""
    trace = os.path.join(folder, "events.spike.log")
    run.design_trace(trace)
    out = os.path.join(folder, "spike")
    status = subprocess.run([RUN_SPIKE, elf, out], env={**os.environ, "GS_SPIKE_EVENTS": trace},
                            capture_output=True, text=True)
    commits = os.path.join(out, "spike_commits.log")
    difference = compare_spike(run.commits(), read_spike(commits) if os.path.exists(commits) else [])
    if status.returncode == 0:
        # A campaign keeps thousands of run folders, so only a mismatch keeps the Spike files
        if difference is None:
            shutil.rmtree(out)
            os.remove(trace)
        return difference
    notes = []
    if os.path.exists(os.path.join(out, "spike.out")):
        with open(os.path.join(out, "spike.out")) as file:
            notes = [line.strip() for line in file if any(word in line for word in ("FAIL", "TOHOST", "error"))]
    reason = notes[0] if notes else (status.stderr.strip().splitlines() or [f"status {status.returncode}"])[-1]
    return f"Spike run failed ({reason})" + (f", then {difference}" if difference else "")


def follow_spike(events, folder, elf):
    """Edited stream that Spike follows, and the difference when none does

    When more than one boundary explains a rollback, the next ranks are tried
    one rollback at a time, at most SPIKE_RETRIES runs in all.
    """
    run = Run(events)
    first = spike_difference(run, folder, elf)
    if first is None:
        return run, None
    retries = [{r["number"]: rank} for r in run.rollbacks for rank in range(1, r.get("alternatives", 0))]
    for choices in retries[:SPIKE_RETRIES]:
        other = Run(events, choices)
        if spike_difference(other, folder, elf) is None:
            return other, None
    if retries:
        spike_difference(run, folder, elf)
    return run, first


def check(folder, elf, spike=False, model=None):
    events = read_events(os.path.join(folder, "events.log"))
    if spike:
        run, difference = follow_spike(events, folder, elf)
    else:
        run, difference = Run(events), None
    result = {"rollbacks": len(run.rollbacks), "problems": list(run.problems)}
    end = next((e for e in events if e["kind"] == "end"), None)
    result["end"] = end["status"] if end else "none"
    result["restore"] = sorted({offset for offset, kind in run.restore_samples if kind == "plain"})
    result["restore_other"] = sorted({(offset, kind) for offset, kind in run.restore_samples if kind != "plain"})
    result["discarded"] = [r.get("discarded") for r in run.rollbacks]
    result["fatal"] = [(e["cycle"], e["addr"]) for e in events if e["kind"] == "error" and e["class"] == "2"]
    if end is None or end["status"] != "pass":
        result["problems"].append(f"run ended with {result['end']}")
    if spike:
        result["spike"] = difference is None
        if difference:
            result["problems"].append("Spike: " + difference)
    if model is not None:
        masked_copy = os.path.join(folder, "events.masked.log")
        masked_events(os.path.join(folder, "events.log"), masked_copy)
        status = subprocess.run([model, elf, "--events", masked_copy, "--quiet"], capture_output=True, text=True)
        result["model"] = status.returncode == 0
        if status.returncode != 0:
            result["problems"].append("reference model: " + " | ".join(status.stdout.strip().splitlines()[-3:]))
    result["leaked_stores"], problems = check_axi(run)
    result["problems"] += problems
    result["duplicated_device"], problems = check_devices(run)
    result["problems"] += problems
    if len(result["restore"]) > 1:
        result["problems"].append(f"restore times differ within the run: {result['restore']}")
    result["ranks"] = {str(number): rank for number, rank in run.choices.items()}
    result["rollback_list"] = [(r["cycle"], f"0x{r['pc']:08x}", r.get("discarded"), r.get("trap_cycle"),
                                r.get("trap_epc")) for r in run.rollbacks]
    result["stats"] = next(({k: int(v) for k, v in e.items() if k in ("cycles", "ckpt_stall")}
                            for e in events if e["kind"] == "stats"), None)
    return result


def main():
    parser = argparse.ArgumentParser(description="Check a harness run with rollbacks against Spike or the "
                                                 "reference model, the AXI writes and the device accesses.")
    parser.add_argument("folder", help="run folder with events.log")
    parser.add_argument("--elf", required=True, help="program of the run")
    parser.add_argument("--spike", action="store_true", help="run Spike on the edited stream and compare")
    parser.add_argument("--model", help="gs_ref_model binary, checks the run event by event")
    parser.add_argument("--expect-rollbacks", type=int, default=None)
    args = parser.parse_args()
    result = check(args.folder, args.elf, args.spike, args.model)
    if args.expect_rollbacks is not None and result["rollbacks"] < args.expect_rollbacks:
        result["problems"].append(f"{result['rollbacks']} rollbacks, expected at least {args.expect_rollbacks}")
    print(json.dumps(result))
    return 1 if result["problems"] else 0


if __name__ == "__main__":
    sys.exit(main())
