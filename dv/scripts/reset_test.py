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
import compare_commits  # noqa: E402

RESET_PC = 0x10000000
SM_ID, SM_STATUS, SM_COMMAND, SM_DRAIN_LIMIT = 0x00000, 0x00004, 0x00008, 0x00010
SM_WDT_OPEN, SM_WDT_CLOSE, SM_WDT_CTRL, SM_WDT_KICK = 0x00020, 0x00024, 0x00028, 0x0002C
SM_ID_VALUE = 0x47530100
COMMAND_RESET = 0xA5C30002
WDT_KEY = 0x4B1C0DE5
STATUS_RESETTING = 1 << 3
FATAL_CAUSE_DRAIN = 1 << 17
DRAIN_LIMIT = 4
INIT_DONE = 16384  # cycles of power-on initialization after the release
DTCM_PATH = "gs_subsystem.u_dtcm.g_bank[{}].u_ram.mem[{}]"
AXI_DEVICE = 0x80000000
TRAFFIC_STATUS_READS = 160  # back-to-back STATUS reads from the start of a controlled reset

# Traffic program: the run marker load, its increment and its store
MARKER_PCS = (0x10000004, 0x10000006, 0x10000008)
UPSET_REGISTER = "gs_subsystem.u_core.u_execute.u_xm_valid_q"


def seed_number(name):
    value = 0xCBF29CE484222325
    for byte in name.encode():
        value ^= byte
        value = (value * 0x100000001B3) & 0xFFFFFFFFFFFFFFFF
    return value


class Run:
    def __init__(self, folder, status, text):
        self.folder = folder
        self.status = status
        self.text = text
        self.events = check_safety_counts.read_events(os.path.join(folder, "events.log"))

    def kind(self, name):
        return [(cycle, item) for cycle, kind, item in self.events if kind == name]

    def failures(self):
        return [line for line in self.text if line.startswith("FAIL cycle")]


def harness(args, folder, elf, seed, latency, *extra):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    command = [args.harness, f"+elf={elf}", f"+out={folder}", f"+seed={seed}", f"+axi_latency={latency}",
               "+max_cycles=400000", *extra]
    with open(os.path.join(folder, "harness.out"), "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    return Run(folder, status, open(os.path.join(folder, "harness.out")).read().strip().splitlines())


def write_schedule(folder, lines):
    path = os.path.join(folder + ".apb")
    with open(path, "w") as file:
        for edge, write, address, data in sorted(lines, key=lambda line: line[0]):
            file.write(f"{edge} write 0x{address:05x} 0x{data:08x}\n" if write else f"{edge} read 0x{address:05x}\n")
    return path


def spike_log(args, elf, name):
    folder = os.path.join(args.out, "spike_" + name)
    if subprocess.run([os.path.join(HERE, "..", "spike", "run_spike.sh"), elf, folder],
                      capture_output=True).returncode != 0:
        return None
    commits = compare_commits.parse(os.path.join(folder, "spike_commits.log"))
    start = next((i for i, commit in enumerate(commits) if commit["pc"] == RESET_PC), None)
    return None if start is None else commits[start:]


def compare_from(commits, spike, marker=None):
    """Commits against Spike from the start; the marker lines carry the given run count instead."""
    for index, commit in enumerate(commits):
        if any(address == 0x80000000 for address, _ in commit["stores"]):
            return None
        if index >= len(spike):
            return f"commit {index} beyond the end of the Spike log"
        expected = spike[index]
        if commit["pc"] != expected["pc"] or commit["instr"] != expected["instr"]:
            return f"commit {index}: pc 0x{commit['pc']:08x}, Spike 0x{expected['pc']:08x}"
        if marker is not None and commit["pc"] in MARKER_PCS:
            value = marker + (0 if commit["pc"] == MARKER_PCS[0] else 1)
            seen = list(commit["registers"].values()) + [int(v, 16) for _, v in commit["stores"]]
            if seen != [value]:
                return f"run marker at 0x{commit['pc']:08x} is {seen}, expected {value}"
            continue
        if commit["registers"] != expected["registers"] or commit["stores"] != expected["stores"]:
            return f"commit {index} at 0x{commit['pc']:08x}: {compare_commits.describe(commit)}, " \
                   f"Spike {compare_commits.describe(expected)}"
    return None


# TRAFFIC POINTS OF A RUN WITHOUT RESET

def traffic_points(run):
    """Edges where each mid-traffic condition holds, from the handshakes of a run."""
    writes_open, reads_open, stores_waiting = 0, 0, 0
    points = {"axi_outstanding": [], "buffer_full": [], "device_read": [], "quiet": []}
    pending_device = []
    commits = [cycle for cycle, _ in run.kind("commit")]
    first_axi = min(cycle for cycle, _ in run.kind("axi"))
    if commits and first_axi - commits[0] > 200:
        points["quiet"].append(commits[0] + 100)
    for cycle, kind, item in run.events:
        if kind == "commit" and "addr" in item and int(item["addr"], 16) >= 0x40000000:
            stores_waiting += 1
        if kind != "axi":
            continue
        channel = item["ch"]
        if channel == "aw":
            writes_open += 1
            stores_waiting -= 1
        elif channel == "b":
            writes_open -= 1
        elif channel == "ar":
            reads_open += 1
            if int(item["addr"], 16) >= AXI_DEVICE:
                pending_device.append(cycle)
        elif channel == "r":
            reads_open -= 1
            if pending_device:
                start = pending_device.pop(0)
                if cycle - start > 8:
                    points["device_read"].append((start + cycle) // 2)
        if writes_open > 0 and reads_open > 0:
            points["axi_outstanding"].append(cycle)
        if stores_waiting >= 15:
            points["buffer_full"].append(cycle)
    return points


def scrub_point(run):
    """A walk read of a DTCM word that the traffic program does not use."""
    path = os.path.join(run.folder, "tcm.log")
    if not os.path.isfile(path):
        return None
    with open(path) as file:
        for line in file:
            cycle, side, owner, kind, address = line.split()
            if side == "d" and owner == "scrub" and kind == "r" and 64 <= int(address) < 0x3000:
                return int(cycle), int(address)
    return None


# CHECKS AFTER A CONTROLLED RESET

def axi_complete(run):
    counts = {channel: 0 for channel in ("aw", "w", "b", "ar", "r")}
    for _, item in run.kind("axi"):
        counts[item["ch"]] += 1
    if not (counts["aw"] == counts["w"] == counts["b"] and counts["ar"] == counts["r"]):
        return [f"AXI transfers left half done: {counts}"]
    return []


def stores_on_axi(run, reset_cycle):
    """AXI writes are the committed AXI stores in order, less a tail of the interval open at the reset."""
    problems = []
    committed = [(cycle, int(item["addr"], 16), int(item["data"], 16)) for cycle, item in run.kind("commit")
                 if "addr" in item and int(item["addr"], 16) >= 0x40000000]
    written = [int(item["addr"], 16) for _, item in run.kind("axi") if item["ch"] == "aw"]
    before = [store for store in committed if store[0] <= reset_cycle]
    after = [store for store in committed if store[0] > reset_cycle]
    position = 0
    for address in written:
        if position < len(before) and before[position][1] == address:
            position += 1
            continue
        break
    dropped = len(before) - position
    if dropped > 16:
        problems.append(f"{dropped} committed stores before the reset never reached AXI, more than a buffer holds")
    rest = written[position:]
    if [store[1] for store in after[:len(rest)]] != rest:
        problems.append("AXI writes after the reset are not the stores committed after it, in order")
    return problems, dropped


def stores_in_dtcm(run, reset_cycle):
    """DTCM port writes are the committed DTCM stores in order, less a tail of the interval open at the reset."""
    path = os.path.join(run.folder, "tcm.log")
    if not os.path.isfile(path):
        return ["no tcm.log, so the DTCM writes cannot be checked"]
    committed = [(cycle, (int(item["addr"], 16) - 0x20000000) >> 2) for cycle, item in run.kind("commit")
                 if "addr" in item and int(item["addr"], 16) >> 16 == 0x2000]
    with open(path) as file:
        written = [int(parts[4]) for parts in (line.split() for line in file) if parts[1:4] == ["d", "core", "w"]]
    before = [word for cycle, word in committed if cycle <= reset_cycle]
    after = [word for cycle, word in committed if cycle > reset_cycle]
    position = 0
    while position < len(written) and position < len(before) and written[position] == before[position]:
        position += 1
    problems = []
    if len(before) - position > 16:
        problems.append(f"{len(before) - position} committed DTCM stores before the reset never reached the DTCM")
    if written[position:] != after[:len(written) - position]:
        problems.append("DTCM writes after the reset are not the stores committed after it, in order")
    return problems


def control_trace(run, start, command):
    """Quiesce, the 4-cycle ctrl_reset pulse and the first fetch, from the run control lines of tcm.log."""
    path = os.path.join(run.folder, "tcm.log")
    if not os.path.isfile(path):
        return ["no tcm.log, so quiesce and ctrl_reset cannot be checked"], None
    changes, fetches, scrub_slots = [], [], set()
    with open(path) as file:
        for line in file:
            parts = line.split()
            if int(parts[0]) < start:
                continue
            if parts[1] == "c":
                changes.append((int(parts[0]), parts[2], int(parts[3])))
            elif parts[1:4] == ["i", "core", "r"]:
                fetches.append((int(parts[0]), int(parts[4])))
            elif parts[1:3] == ["i", "scrub"]:
                scrub_slots.add(int(parts[0]))
    rise = next((cycle for cycle, name, level in changes if name == "quiesce" and level == 1), None)
    fall = next((cycle for cycle, name, level in changes if name == "quiesce" and level == 0
                 and rise is not None and cycle > rise), None)
    pulse = [cycle for cycle, name, _ in changes if name == "ctrl_reset"][:2]
    if rise is None or fall is None or len(pulse) != 2:
        return [f"quiesce from {rise} to {fall}, ctrl_reset changes {pulse}"], None
    problems = []
    if command is not None and rise != command + 1:
        problems.append(f"quiesce high from edge {rise}, the command completed at {command}")
    if pulse[1] - pulse[0] != 4 or pulse[0] <= rise or fall != pulse[1]:
        problems.append(f"ctrl_reset high from edge {pulse[0]} to {pulse[1] - 1}, quiesce from {rise} to {fall - 1}")
    held = [cycle for cycle, _ in fetches if rise <= cycle < fall]
    if held:
        problems.append(f"{len(held)} ITCM fetches while quiesce is high, the first at edge {held[0]}")
    # The first fetch takes the port ahead of a scrub slot, so it never moves.
    first = next(((cycle, word) for cycle, word in fetches if cycle >= fall), None)
    if first != (fall, 0):
        taken = ", where a scrub slot took the port" if fall in scrub_slots else ""
        problems.append(f"first fetch after the reset {first}, expected word 0 at edge {fall}{taken}")
    return problems, (rise, pulse[0], fall)


def restart_index(run, reset_cycle):
    for index, (cycle, item) in enumerate(run.kind("commit")):
        if cycle > reset_cycle and int(item["pc"], 16) == RESET_PC:
            return index, cycle
    return None, None


def status_trace(run, first_edge):
    """STATUS reads of a controlled reset: no wait state, and bit 3 set for one unbroken stretch."""
    problems = []
    transfers = [(cycle, item) for cycle, item in run.kind("apb") if cycle > first_edge]
    reads = [(cycle, int(item["data"], 16)) for cycle, item in transfers
             if item.get("addr") == "0x00004" and item.get("write") == "0"][:TRAFFIC_STATUS_READS]
    if len(reads) < TRAFFIC_STATUS_READS:
        return [f"only {len(reads)} STATUS reads completed"], None

    # The stream and the kicks in it run back to back, so every transfer takes two edges.
    stream = [cycle for cycle, _ in transfers if cycle <= reads[-1][0]]
    for a, b in zip(stream, stream[1:]):
        if b - a != 2:
            problems.append(f"APB transfers completed at {a} and {b}: a register access waited")
            break
    bits = "".join("1" if value & STATUS_RESETTING else "0" for _, value in reads)
    stripped = bits.strip("0")
    if not stripped or "0" in stripped:
        problems.append(f"STATUS bit 3 over the reset reads {bits[:80]}")
        return problems, None
    end = reads[bits.rindex("1")][0]
    return problems, end


def main():
    parser = argparse.ArgumentParser(description="Each reset alone and in mid-traffic, with an access in the first "
                                                 "cycle after it ends.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True, help="smoke program")
    parser.add_argument("--traffic-elf", help="traffic program, next to the smoke program by default")
    parser.add_argument("--out", required=True)
    parser.add_argument("--latency", default="0:6")
    parser.add_argument("--cases", type=int, default=6)
    args = parser.parse_args()
    traffic_elf = args.traffic_elf or os.path.join(os.path.dirname(args.elf), "reset_traffic.elf")
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    results = []

    def report(name, problems, detail):
        results.append(not problems)
        print(f"{'PASS' if not problems else 'FAIL'} {name}: {detail}")
        for problem in problems[:8]:
            print(f"  {problem}")

    smoke_spike = spike_log(args, args.elf, "smoke")
    traffic_spike = spike_log(args, traffic_elf, "traffic")
    if smoke_spike is None or traffic_spike is None:
        print("FAIL reset: Spike run failed")
        return 1

    # RUNS WITHOUT RESET
    seed = "reset-traffic"
    plain = harness(args, os.path.join(args.out, "plain"), args.elf, seed, args.latency)
    traffic = harness(args, os.path.join(args.out, "traffic_plain"), traffic_elf, seed, "30:40", "+tcm_trace")
    for run, name in ((plain, "smoke"), (traffic, "traffic")):
        if run.status != 0:
            print(f"FAIL reset: {name} run without reset does not pass\n  " + "\n  ".join(run.text[-5:]))
            return 1
    busy = sorted({cycle for cycle, _ in plain.kind("axi")})
    points = traffic_points(traffic)
    initialization = bool(traffic.kind("load"))
    release = max(cycle for cycle, item in traffic.kind("reset") if item["level"] == "1")
    first_commit = min(cycle for cycle, _ in traffic.kind("commit")) - release
    for name, cycles in points.items():
        if not cycles:
            print(f"FAIL reset: the traffic program never reaches the condition {name}")
            return 1
    rng = random.Random(seed_number("reset-points"))

    # SYSTEM RESET IN MID-TRAFFIC OF THE SMOKE PROGRAM
    for number in range(args.cases):
        edge = rng.choice(busy) - rng.randint(0, 2)
        length = rng.randint(1, 6)
        name = f"system_{number}"
        folder = os.path.join(args.out, name)
        schedule = write_schedule(folder, [(edge + length, False, SM_ID, 0)])
        run = harness(args, folder, args.elf, seed, args.latency, f"+reset_at={edge}:{length}",
                      f"+apb={schedule}")
        problems = run.failures() + ([] if run.status == 0 else run.text[-1:])
        commits = compare_commits.parse(os.path.join(folder, "commits.log"))
        mismatch = compare_from(commits, smoke_spike)
        if mismatch:
            problems.append(mismatch)
        first = [(cycle, item) for cycle, item in run.kind("apb") if cycle > edge + length]
        if not first or first[0][0] != edge + length + 2 or int(first[0][1]["data"], 16) != SM_ID_VALUE:
            problems.append(f"ID read started in the first cycle after the reset: {first[:1]}")
        report(name, problems, f"rst_ni low after edge {edge} for {length} cycles, ID read from edge "
               f"{edge + length}, seed {seed}")

    # MID-TRAFFIC CASES OF THE TRAFFIC PROGRAM
    conditions = ("quiet", "axi_outstanding", "buffer_full", "device_read", "apb_access", "scrub_writeback")
    scrub = scrub_point(traffic)
    window_load = harness(args, os.path.join(args.out, "traffic_apb_load"), traffic_elf, seed, "30:40", "+load=apb")
    window_writes = [cycle for cycle, item in window_load.kind("apb")
                     if item.get("write") == "1" and int(item["addr"], 16) >= 0x40000]
    restarts, latencies = [], []
    for reset in ("system", "command", "watchdog"):
        for condition in conditions:
            name = f"{reset}_{condition}"
            folder = os.path.join(args.out, name)
            if not initialization:
                report(name, ["the build has no power-on initialization, so no scrubber or safety manager"],
                       "not run")
                continue
            extra, schedule, upsets = [], [], []
            if condition == "scrub_writeback":
                if scrub is None:
                    report(name, ["no DTCM walk read in the traffic run (tcm.log missing or empty)"], "not run")
                    continue
                edge = scrub[0] + 2
                word = scrub[1]
                upsets.append(f"{scrub[0] - 8} {DTCM_PATH.format(word >> 11, word & 0x7FF)} - 5")
            elif condition == "apb_access":
                edge = points["axi_outstanding"][len(points["axi_outstanding"]) // 3]
            else:
                edge = points[condition][len(points[condition]) // 2]
            if condition == "apb_access" and reset == "system":
                # Window writes wait for the TCM, so the reset meets one in its access phase.
                if len(window_writes) < 20 or window_load.status != 0:
                    report(name, ["the traffic program does not load over the window"], "not run")
                    continue
                extra.append("+load=apb")
                edge = window_writes[10] - 2

            # An upset before the reset, which the counters must keep over a controlled reset
            upsets.append(f"{edge - 100} {UPSET_REGISTER} b 0")

            if reset == "system":
                length = 3
                extra.append(f"+reset_at={edge}:{length}")
                schedule.append((edge + length, False, SM_ID, 0))
                start = edge
            elif reset == "command":
                schedule.append((edge - 3, True, SM_COMMAND, COMMAND_RESET))
                start = edge - 1
            else:
                enable = release + 200
                close = edge - 1 - (enable + 6)
                schedule += [(enable, True, SM_WDT_OPEN, 0), (enable + 2, True, SM_WDT_CLOSE, close),
                             (enable + 4, True, SM_WDT_CTRL, 3)]
                schedule += [(cycle, True, SM_WDT_KICK, WDT_KEY)
                             for cycle in range(edge + 40, edge + 200000, max(close // 2, 64))]
                start = edge - 1
            if reset != "system":
                schedule += [(start + 1 + 2 * k, False, SM_STATUS, 0) for k in range(TRAFFIC_STATUS_READS)]
            inject = os.path.join(folder + ".inject")
            with open(inject, "w") as file:
                file.write("\n".join(upsets) + "\n")
            extra += [f"+apb={write_schedule(folder, schedule)}", f"+inject={inject}", "+apb_dump", "+tcm_trace"]
            run = harness(args, folder, traffic_elf, seed, "30:40", *extra)
            problems = run.failures() + ([] if run.status == 0 else run.text[-1:])
            commits = compare_commits.parse(os.path.join(folder, "commits.log"))
            detail = f"reset at edge {edge}, seed {seed}"

            if reset == "system":
                mismatch = compare_from(commits, traffic_spike)
                if mismatch:
                    problems.append(f"after the reset: {mismatch}")
                first = [(cycle, item) for cycle, item in run.kind("apb") if cycle > edge + length]
                if condition == "apb_access":
                    # The window write held through the reset is refused, because init_done is low again.
                    if not first or first[0][0] != edge + length + 1 or first[0][1]["slverr"] != "1":
                        problems.append(f"window write held through the reset: {first[:1]}, expected an error "
                                        f"response in the first cycle after it")
                elif not first or first[0][0] != edge + length + 2 or int(first[0][1]["data"], 16) != SM_ID_VALUE:
                    problems.append(f"ID read started in the first cycle after the reset: {first[:1]}")
                releases = [cycle for cycle, item in run.kind("reset") if item["level"] == "1"]
                commits_after = [cycle for cycle, _ in run.kind("commit") if cycle > releases[-1]]
                if not commits_after or commits_after[0] - releases[-1] != first_commit and \
                        condition != "apb_access":
                    problems.append(f"first commit {commits_after[:1]} after the release at {releases[-1]}, "
                                    f"{first_commit} cycles in the run without reset")
            else:
                index, restart = restart_index(run, start)
                if index is None:
                    problems.append("the core never runs again from the reset PC")
                else:
                    mismatch = compare_from(commits[index:], traffic_spike, marker=1)
                    if mismatch:
                        problems.append(f"after the reset: {mismatch}")
                    status_problems, end = status_trace(run, start)
                    problems += status_problems
                    commands = [cycle for cycle, item in run.kind("apb") if cycle >= start - 2
                                and item.get("addr") == "0x00008" and item.get("slverr") == "0"]
                    control_problems, control = control_trace(run, start - 2,
                                                              commands[0] if reset == "command" else None)
                    problems += control_problems
                    if control:
                        detail += f", quiesce at {control[0]}, ctrl_reset at {control[1]}, run at {control[2]}"
                        latencies.append(restart - control[2])
                    if end is not None:
                        restarts.append(restart - end)
                        detail += f", STATUS bit 3 last read set at {end}, reset PC commits at {restart}"
                store_problems, dropped = stores_on_axi(run, start)
                problems += store_problems + axi_complete(run) + stores_in_dtcm(run, start)
                detail += f", {dropped} stores of the open interval dropped"
            if condition == "scrub_writeback" and reset != "system":
                with open(os.path.join(folder, "tcm.log")) as file:
                    rewritten = [line for line in file if line.split()[1:] == ["d", "scrub", "w", str(scrub[1])]]
                if len(rewritten) != 1:
                    problems.append(f"{len(rewritten)} write-backs of DTCM word {scrub[1]} after the reset, "
                                    f"expected 1")
            try:
                count_problems, _ = check_safety_counts.check(folder, quiet=True)
                problems += count_problems
            except (OSError, ValueError, KeyError) as error:
                problems.append(f"count check: {error}")
            report(name, problems, detail)

    # DRAIN TIME-OUT
    # With DRAIN_LIMIT at 4 and an AXI write response more than 20 cycles away,
    # stores_idle stays low through the drain, so the reset turns into a fatal error.
    name = "command_drain_timeout"
    folder = os.path.join(args.out, name)
    addresses = [cycle for cycle, item in traffic.kind("axi") if item["ch"] == "aw"]
    responses = [cycle for cycle, item in traffic.kind("axi") if item["ch"] == "b"]
    late = [(a, b) for a, b in zip(addresses, responses) if b - a > 24 and a > release + INIT_DONE]
    if not initialization or not late:
        report(name, ["no AXI write response more than 24 cycles after its address"], "not run")
    else:
        edge = late[len(late) // 2][0] + 2
        schedule = [(release + 100, True, SM_DRAIN_LIMIT, DRAIN_LIMIT), (edge - 2, True, SM_COMMAND, COMMAND_RESET)]
        run = harness(args, folder, traffic_elf, seed, "30:40", f"+apb={write_schedule(folder, schedule)}",
                      f"+apb_dump_at={edge + 300}", "+tcm_trace")
        problems = run.failures()
        rises = [cycle for cycle, item in run.kind("fatal") if item["level"] == "1"]
        if rises != [edge + DRAIN_LIMIT + 1]:
            problems.append(f"fatal_o rose at {rises}, expected edge {edge + DRAIN_LIMIT + 1}")
        commits = [cycle for cycle, _ in run.kind("commit") if cycle > edge + 1]
        if commits:
            problems.append(f"{len(commits)} commits after the drain started, the first at {commits[0]}")
        with open(os.path.join(folder, "tcm.log")) as file:
            control = [line.split()[:4] for line in file if line.split()[1] == "c"]
        after = [(int(cycle), name_, level) for cycle, _, name_, level in control if int(cycle) > edge]
        if after[:1] != [(edge + 1, "quiesce", "1")] or any(item[1] in ("ctrl_reset", "quiesce") for item in after[1:]):
            problems.append(f"run control after the command: {after[:4]}, expected quiesce high for good")
        dump = check_safety_counts.read_dump(os.path.join(folder, "apb_dump.log"))
        status = [read["data"] for read in dump if read["reg"] == "STATUS"]
        causes = [read["data"] for read in dump if read["reg"] == "FATAL_CAUSE"]
        if causes != [FATAL_CAUSE_DRAIN] or not status or status[0] & 0xA != 0xA:
            problems.append(f"FATAL_CAUSE {causes} and STATUS {status}, expected bit 17 and bits 1 and 3")
        try:
            count_problems, _ = check_safety_counts.check(folder, quiet=True)
            problems += count_problems
        except (OSError, ValueError, KeyError) as error:
            problems.append(f"count check: {error}")
        report(name, problems, f"COMMAND reset completing at edge {edge} with DRAIN_LIMIT {DRAIN_LIMIT}, seed {seed}")

    if restarts:
        print(f"controlled reset: reset PC commits {min(restarts)} to {max(restarts)} cycles after the last "
              f"STATUS read with bit 3 set")
    # The restart latency must not depend on the scrub phase or the reset kind
    if latencies:
        spread = sorted(set(latencies))
        report("controlled_restart_latency", [] if len(spread) == 1 else [f"latencies {spread}"],
               f"reset PC commits {spread} cycles after quiesce falls, {len(latencies)} controlled resets")
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
