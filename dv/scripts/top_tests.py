#!/usr/bin/env python3

import argparse
import collections
import concurrent.futures
import os
import random
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import campaign  # noqa: E402
import compare_commits as checks  # noqa: E402
import rework_checks as rework  # noqa: E402
from check_safety_counts import *  # noqa: E402,F401,F403

# Run marker load, increment and store of the traffic program, with the values of its second run
RUN_MARKERS = {0x10000004: 1, 0x10000006: 2, 0x10000008: 2}
UPSET_REGISTER = "gs_subsystem.u_core.u_execute.u_xm_valid_q"
STATUS_READS = 160  # back-to-back STATUS reads from the start of a controlled reset
RESET_DRAIN_LIMIT = 4
TRAFFIC_LATENCY = "30:40"
RV_PREFIX = os.environ.get("RV_PREFIX", "riscv64-unknown-elf-")


def segment_mismatch(commits, spike, markers=None):
    # A segment ends at a reset, and its CSR reads are compared in full
    return spike_mismatch(commits, spike, tohost=False, masked=(), markers=markers)


def failed_run(run):
    return run.failures() + ([] if run.status == 0 else run.text[-1:])


def axi_counts(events, keep=lambda cycle: True):
    counts = {channel: 0 for channel in ("aw", "w", "b", "ar", "r")}
    for cycle, kind, item in events:
        if kind == "axi" and keep(cycle):
            counts[item["ch"]] += 1
    return counts


def axi_settled(counts):
    return counts["aw"] == counts["w"] == counts["b"] and counts["ar"] == counts["r"]


# RESET TEST

def traffic_points(run):
    # Edges where each mid-traffic condition holds, from the handshakes
    writes_open, reads_open, stores_waiting = 0, 0, 0
    points = {"axi_outstanding": [], "buffer_full": [], "device_read": [], "quiet": []}
    pending_device = []
    commits = [cycle for cycle, _ in run.kind("commit")]
    first_axi = min(cycle for cycle, _ in run.kind("axi"))
    if commits and first_axi - commits[0] > 200:
        points["quiet"].append(commits[0] + 100)
    for cycle, kind, item in run.events:
        if kind == "commit" and "addr" in item and int(item["addr"], 16) >= AXI_MEMORY_BASE:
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
            if int(item["addr"], 16) >= AXI_DEVICE_BASE:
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
    # A walk read of a DTCM word that the traffic program does not use
    if not os.path.isfile(os.path.join(run.folder, "tcm.log")):
        return None
    for cycle, side, owner, kind, address in read_tcm(run.folder):
        if side == "d" and owner == "scrub" and kind == "r" and 64 <= int(address) < 0x3000:
            return int(cycle), int(address)
    return None


def stores_kept(committed, written, reset_cycle, what):
    # Writes are the committed stores in order, less a tail of the interval open at the reset
    before = [word for cycle, word in committed if cycle <= reset_cycle]
    after = [word for cycle, word in committed if cycle > reset_cycle]
    position = 0
    while position < len(written) and position < len(before) and written[position] == before[position]:
        position += 1
    problems = []
    if len(before) - position > 16:
        problems.append(f"{len(before) - position} committed {what} stores before the reset never reached it")
    if written[position:] != after[:len(written) - position]:
        problems.append(f"{what} writes after the reset are not the stores committed after it, in order")
    return problems, len(before) - position


def stores_after_reset(run, reset_cycle):
    committed = [(cycle, int(item["addr"], 16)) for cycle, item in run.kind("commit")
                 if "addr" in item and int(item["addr"], 16) >= AXI_MEMORY_BASE]
    written = [int(item["addr"], 16) for _, item in run.kind("axi") if item["ch"] == "aw"]
    problems, dropped = stores_kept(committed, written, reset_cycle, "AXI")
    if not axi_settled(axi_counts(run.events)):
        problems.append(f"AXI transfers left half done: {axi_counts(run.events)}")
    if not os.path.isfile(os.path.join(run.folder, "tcm.log")):
        return problems + ["no tcm.log, so the DTCM writes cannot be checked"], dropped
    committed = [(cycle, (int(item["addr"], 16) - DTCM_BASE) >> 2) for cycle, item in run.kind("commit")
                 if "addr" in item and int(item["addr"], 16) >> 16 == DTCM_BASE >> 16]
    written = [int(parts[4]) for parts in read_tcm(run.folder) if parts[1:4] == ["d", "core", "w"]]
    return problems + stores_kept(committed, written, reset_cycle, "DTCM")[0], dropped


def control_trace(run, start, command):
    # Quiesce, the 4-cycle ctrl_reset pulse and the first fetch
    if not os.path.isfile(os.path.join(run.folder, "tcm.log")):
        return ["no tcm.log, so quiesce and ctrl_reset cannot be checked"], None
    lines = [parts for parts in read_tcm(run.folder) if int(parts[0]) >= start]
    changes, fetches = tcm_control(lines), tcm_fetches(lines)
    scrub_slots = {int(parts[0]) for parts in lines if parts[1:3] == ["i", "scrub"]}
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

    # The first fetch takes the port ahead of a scrub slot, so it never moves
    first = next(((cycle, word) for cycle, word in fetches if cycle >= fall), None)
    if first != (fall, 0):
        taken = ", where a scrub slot took the port" if fall in scrub_slots else ""
        problems.append(f"first fetch after the reset {first}, expected word 0 at edge {fall}{taken}")
    return problems, (rise, pulse[0], fall)


def status_trace(run, first_edge):
    # STATUS reads of a controlled reset take no wait state and see bit 3 set for one unbroken stretch
    transfers = [(cycle, item) for cycle, item in run.kind("apb") if cycle > first_edge]
    reads = [(cycle, int(item["data"], 16)) for cycle, item in transfers
             if item.get("addr") == "0x00004" and item.get("write") == "0"][:STATUS_READS]
    if len(reads) < STATUS_READS:
        return [f"only {len(reads)} STATUS reads completed"], None

    # The stream and the kicks in it run back to back, so every transfer takes two edges
    problems = []
    stream = [cycle for cycle, _ in transfers if cycle <= reads[-1][0]]
    for a, b in zip(stream, stream[1:]):
        if b - a != 2:
            problems.append(f"APB transfers completed at {a} and {b}: a register access waited")
            break
    bits = "".join("1" if value & STATUS_RESETTING else "0" for _, value in reads)
    stripped = bits.strip("0")
    if not stripped or "0" in stripped:
        return problems + [f"STATUS bit 3 over the reset reads {bits[:80]}"], None
    return problems, reads[bits.rindex("1")][0]


def first_read_after(run, edge, problems):
    first = [(cycle, item) for cycle, item in run.kind("apb") if cycle > edge]
    if not first or first[0][0] != edge + 2 or int(first[0][1]["data"], 16) != ID_VALUE:
        problems.append(f"ID read started in the first cycle after the reset: {first[:1]}")


def reset_case(args, tally, reset, condition, context):
    name = f"{reset}_{condition}"
    folder = os.path.join(args.out, name)
    points, scrub, window_load, release = (context[key] for key in ("points", "scrub", "window_load", "release"))
    extra, schedule, upsets = [], [], []
    if condition == "scrub_writeback":
        if scrub is None:
            return tally(name, ["no DTCM walk read in the traffic run (tcm.log missing or empty)"], "not run")
        edge, word = scrub[0] + 2, scrub[1]
        upsets.append((scrub[0] - 8, TCM_PATH.format("d", word >> 11, word & 0x7FF), "-", 5))
    elif condition == "apb_access":
        edge = points["axi_outstanding"][len(points["axi_outstanding"]) // 3]
    else:
        edge = points[condition][len(points[condition]) // 2]
    if condition == "apb_access" and reset == "system":
        # Window writes wait for the TCM, so the reset meets one in its access phase
        window_writes = [cycle for cycle, item in window_load.kind("apb")
                         if item.get("write") == "1" and int(item["addr"], 16) >= ITCM_WINDOW]
        if len(window_writes) < 20 or window_load.status != 0:
            return tally(name, ["the traffic program does not load over the window"], "not run")
        extra.append("+load=apb")
        edge = window_writes[10] - 2

    # An upset before the reset, which the counters must keep over a controlled reset
    upsets.append((edge - 100, UPSET_REGISTER, "b", 0))

    if reset == "system":
        length = 3
        extra.append(f"+reset_at={edge}:{length}")
        schedule.append((edge + length, False, ID, 0))
        start = edge
    elif reset == "command":
        schedule.append((edge - 3, True, COMMAND, COMMAND_RESET))
        start = edge - 1
    else:
        enable = release + 200
        close = edge - 1 - (enable + 6)
        schedule += [(enable, True, WDT_OPEN, 0), (enable + 2, True, WDT_CLOSE, close), (enable + 4, True, WDT_CTRL, 3)]
        schedule += [(cycle, True, WDT_KICK, WDT_KEY) for cycle in range(edge + 40, edge + 200000, max(close // 2, 64))]
        start = edge - 1
    if reset != "system":
        schedule += [(start + 1 + 2 * k, False, STATUS, 0) for k in range(STATUS_READS)]
    run = harness(args, folder, context["elf"], "+apb_dump", "+tcm_trace", *extra, upsets=upsets, schedule=schedule,
                  latency=TRAFFIC_LATENCY)
    problems = failed_run(run)
    commits = commit_stream(os.path.join(folder, "commits.log"))
    detail = f"reset at edge {edge}, seed {args.seed}"

    if reset == "system":
        mismatch = segment_mismatch(commits, context["spike"])
        if mismatch:
            problems.append(f"after the reset: {mismatch}")
        if condition == "apb_access":
            # The window write held through the reset is refused, because init_done is low again
            first = [(cycle, item) for cycle, item in run.kind("apb") if cycle > edge + length]
            if not first or first[0][0] != edge + length + 1 or first[0][1]["slverr"] != "1":
                problems.append(f"window write held through the reset: {first[:1]}, expected an error "
                                f"response in the first cycle after it")
        else:
            first_read_after(run, edge + length, problems)
        last = run.releases()[-1]
        commits_after = [cycle for cycle, _ in run.kind("commit") if cycle > last]
        if not commits_after or commits_after[0] - last != context["first_commit"] and condition != "apb_access":
            problems.append(f"first commit {commits_after[:1]} after the release at {last}, "
                            f"{context['first_commit']} cycles in the run without reset")
    else:
        index = next((number for number, (cycle, item) in enumerate(run.kind("commit"))
                      if cycle > start and int(item["pc"], 16) == RESET_PC), None)
        if index is None:
            problems.append("the core never runs again from the reset PC")
        else:
            restart = run.kind("commit")[index][0]
            mismatch = segment_mismatch(commits[index:], context["spike"], RUN_MARKERS)
            if mismatch:
                problems.append(f"after the reset: {mismatch}")
            status_problems, end = status_trace(run, start)
            commands = [cycle for cycle, item in run.kind("apb") if cycle >= start - 2
                        and item.get("addr") == "0x00008" and item.get("slverr") == "0"]
            control_problems, control = control_trace(run, start - 2, commands[0] if reset == "command" else None)
            problems += status_problems + control_problems
            if control:
                detail += f", quiesce at {control[0]}, ctrl_reset at {control[1]}, run at {control[2]}"
                context["latencies"].append(restart - control[2])
            if end is not None:
                context["restarts"].append(restart - end)
                detail += f", STATUS bit 3 last read set at {end}, reset PC commits at {restart}"
        # W commits nothing while quiesce is high, so a store committed in the
        # cycle before the rise is still one of the stores before the reset
        # (a watchdog expiry raises quiesce one cycle after a COMMAND reset would)
        quiesce_rise = control[0] if reset != "system" and index is not None and control else None
        store_problems, dropped = stores_after_reset(run, start if quiesce_rise is None else quiesce_rise - 1)
        problems += store_problems
        detail += f", {dropped} stores of the open interval dropped"
        if condition == "scrub_writeback":
            rewritten = [parts for parts in read_tcm(folder) if parts[1:] == ["d", "scrub", "w", str(scrub[1])]]
            if len(rewritten) != 1:
                problems.append(f"{len(rewritten)} write-backs of DTCM word {scrub[1]} after the reset, expected 1")
    tally(name, problems + count_problems(folder), detail)


def drain_timeout_case(args, tally, traffic, elf, release):
    # With DRAIN_LIMIT at 4 and an AXI write response more than 20 cycles away,
    # stores_idle stays low through the drain, so the reset turns into a fatal error.
    name = "command_drain_timeout"
    folder = os.path.join(args.out, name)
    addresses = [cycle for cycle, item in traffic.kind("axi") if item["ch"] == "aw"]
    responses = [cycle for cycle, item in traffic.kind("axi") if item["ch"] == "b"]
    late = [(a, b) for a, b in zip(addresses, responses) if b - a > 24 and a > release + INIT_CYCLES]
    if not late:
        return tally(name, ["no AXI write response more than 24 cycles after its address"], "not run")
    edge = late[len(late) // 2][0] + 2
    schedule = [(release + 100, True, DRAIN_LIMIT, RESET_DRAIN_LIMIT), (edge - 2, True, COMMAND, COMMAND_RESET)]
    run = harness(args, folder, elf, f"+apb_dump_at={edge + 300}", "+tcm_trace", schedule=schedule,
                  latency=TRAFFIC_LATENCY)
    problems = run.failures()
    if run.rises() != [edge + RESET_DRAIN_LIMIT + 1]:
        problems.append(f"fatal_o rose at {run.rises()}, expected edge {edge + RESET_DRAIN_LIMIT + 1}")
    commits = [cycle for cycle, _ in run.kind("commit") if cycle > edge + 1]
    if commits:
        problems.append(f"{len(commits)} commits after the drain started, the first at {commits[0]}")
    after = [(cycle, signal, str(level)) for cycle, signal, level in tcm_control(read_tcm(folder)) if cycle > edge]
    if after[:1] != [(edge + 1, "quiesce", "1")] or any(item[1] in ("ctrl_reset", "quiesce") for item in after[1:]):
        problems.append(f"run control after the command: {after[:4]}, expected quiesce high for good")
    dump = read_dump(os.path.join(folder, "apb_dump.log"))
    status = [read["data"] for read in dump if read["reg"] == "STATUS"]
    causes = [read["data"] for read in dump if read["reg"] == "FATAL_CAUSE"]
    if causes != [FATAL_DRAIN] or not status or status[0] & 0xA != 0xA:
        problems.append(f"FATAL_CAUSE {causes} and STATUS {status}, expected bit 17 and bits 1 and 3")
    tally(name, problems + count_problems(folder),
          f"COMMAND reset completing at edge {edge} with DRAIN_LIMIT {RESET_DRAIN_LIMIT}, seed {args.seed}")


def test_reset(args, tally):
    traffic_elf = args.traffic_elf or os.path.join(os.path.dirname(args.elf), "reset_traffic.elf")
    fresh(args.out)
    smoke_spike = spike_log(args.elf, os.path.join(args.out, "spike_smoke"))
    traffic_spike = spike_log(traffic_elf, os.path.join(args.out, "spike_traffic"))
    if smoke_spike is None or traffic_spike is None:
        return tally("spike", ["Spike run failed"])

    # RUNS WITHOUT RESET
    plain = harness(args, os.path.join(args.out, "plain"))
    traffic = harness(args, os.path.join(args.out, "traffic_plain"), traffic_elf, "+tcm_trace", latency=TRAFFIC_LATENCY)
    for run, name in ((plain, "smoke"), (traffic, "traffic")):
        if run.status != 0:
            return tally(f"{name}_plain", ["run without reset does not pass"] + run.text[-5:])
    if not traffic.kind("load"):
        return tally("power_on", ["the build has no power-on initialization, so no scrubber or safety manager"])
    busy = sorted({cycle for cycle, _ in plain.kind("axi")})
    release = max(traffic.releases())
    context = {"points": traffic_points(traffic), "scrub": scrub_point(traffic), "release": release,
               "first_commit": min(cycle for cycle, _ in traffic.kind("commit")) - release, "elf": traffic_elf,
               "spike": traffic_spike, "latencies": [], "restarts": []}
    for name, cycles in context["points"].items():
        if not cycles:
            return tally(name, ["the traffic program never reaches the condition"])
    rng = random.Random(seed_number("reset-points"))

    # SYSTEM RESET IN MID-TRAFFIC OF THE SMOKE PROGRAM
    for number in range(args.cases):
        edge = rng.choice(busy) - rng.randint(0, 2)
        length = rng.randint(1, 6)
        folder = os.path.join(args.out, f"system_{number}")
        run = harness(args, folder, args.elf, f"+reset_at={edge}:{length}", schedule=[(edge + length, False, ID, 0)])
        problems = failed_run(run)
        mismatch = segment_mismatch(commit_stream(os.path.join(folder, "commits.log")), smoke_spike)
        if mismatch:
            problems.append(mismatch)
        first_read_after(run, edge + length, problems)
        tally(f"system_{number}", problems, f"rst_ni low after edge {edge} for {length} cycles, ID read from edge "
              f"{edge + length}, seed {args.seed}")

    # MID-TRAFFIC CASES OF THE TRAFFIC PROGRAM
    context["window_load"] = harness(args, os.path.join(args.out, "traffic_apb_load"), traffic_elf, "+load=apb",
                                     latency=TRAFFIC_LATENCY)
    for reset in ("system", "command", "watchdog"):
        for condition in ("quiet", "axi_outstanding", "buffer_full", "device_read", "apb_access", "scrub_writeback"):
            reset_case(args, tally, reset, condition, context)
    drain_timeout_case(args, tally, traffic, traffic_elf, release)

    restarts, latencies = context["restarts"], context["latencies"]
    if restarts:
        print(f"controlled reset: reset PC commits {min(restarts)} to {max(restarts)} cycles after the last "
              f"STATUS read with bit 3 set")

    # The restart latency must not depend on the scrub phase or the reset kind
    if latencies:
        spread = sorted(set(latencies))
        tally("controlled_restart_latency", [] if len(spread) == 1 else [f"latencies {spread}"],
              f"reset PC commits {spread} cycles after quiesce falls, {len(latencies)} controlled resets")


# SPEC RESET TEST

TIME_READ_PC = "0x1000000e"  # first timebase read of the timebase program
RECORD = 0x2000E100  # run marker, then TB and MTIME of each run
X31_READ_PC = "0x10000030"  # first read of x31 in the first-interval program
REGFILE_X31 = "gs_subsystem.u_core.u_regfile.word_q[31]"
COUNTER_SAFETY_FATAL = COUNTERS + 16 * UNIT_SAFETY + 4 * FATAL
LOG_ENTRY_WATCHDOG = (1 << 31) | (FATAL << 8) | UNIT_SAFETY


class Case:
    def __init__(self, args, name):
        self.name = name
        self.folder = os.path.join(args.out, name)
        self.problems = []
        self.detail = ""

    def run(self, args, elf, seed, latency, schedule, *extra, **settings):
        self.run_result = harness(args, self.folder, elf, "+tcm_trace", *extra, schedule=schedule, seed=seed,
                                  latency=latency, **settings)
        if self.run_result.status != 0:
            self.problems.append("run failed: " + " | ".join(self.run_result.text[-4:]))
        self.control = tcm_control(read_tcm(self.folder)) if os.path.isfile(
            os.path.join(self.folder, "tcm.log")) else []
        return self.run_result

    def fetches(self):
        return tcm_fetches(read_tcm(self.folder))

    def against_spike(self, args, elf, spike_logs={}):
        # The common runner follows one run from reset only, so every commit
        # log of a run with a reset after its first commit is compared here.
        if elf not in spike_logs:
            spike_logs[elf] = spike_log(elf, os.path.join(args.out, "spike_" + os.path.basename(elf)[:-4]))
        if spike_logs[elf] is None:
            self.problems.append("Spike run failed")
            return
        logs = sorted(name for name in os.listdir(self.folder) if name.startswith("commits.") and name.endswith(".log"))
        for name in logs:
            # A device load still owed its value when rst_ni fell ends the log
            commits = [commit for commit in commit_stream(os.path.join(self.folder, name))
                       if not commit["pending"]]
            mismatch = segment_mismatch(commits, spike_logs[elf])
            if mismatch:
                self.problems.append(f"{name} against Spike: {mismatch}")
        self.detail += f" {len(logs)} commit logs against Spike;"

    def expect_reads(self, expected):
        # (edge of completion, address, data), each without an error
        results = {(cycle, int(item["addr"], 16)): item for cycle, item in self.run_result.kind("apb")
                   if item.get("write") == "0"}
        for edge, address, data in expected:
            item = results.get((edge, address))
            if item is None:
                self.problems.append(f"read of 0x{address:05x} did not complete at edge {edge}")
            elif item["slverr"] != "0" or int(item["data"], 16) != data:
                self.problems.append(f"read of 0x{address:05x} at edge {edge}: data {item['data']} slverr "
                                     f"{item['slverr']}, expected 0x{data:08x} without error")

    def check_release(self, run_edges):
        # Fetch and core_run after every system reset, at init_done or at the RUN command
        fetches = self.fetches()
        rises = [cycle for cycle, signal, level in self.control if signal == "core_run" and level == 1]
        releases = self.run_result.releases()
        for index, release in enumerate(releases):
            end = releases[index + 1] if index + 1 < len(releases) else None
            expected = run_edges[index] if run_edges[index] is not None else release + 1 + INIT_CYCLES

            # The first fetch after a reset or a hold gets the port ahead of a
            # walk slot, and the first walk slot opens in the cycle the strap
            # releases the core.
            first = next(((cycle, word) for cycle, word in fetches if cycle > release and (end is None or cycle < end)),
                         None)
            if first != (expected, 0):
                self.problems.append(f"release at edge {release}: first fetch {first}, expected word 0 at edge "
                                     f"{expected}")
            rise = next((cycle for cycle in rises if cycle > release and (end is None or cycle < end)), None)
            if rise != expected:
                self.problems.append(f"release at edge {release}: core_run rose at {rise}, expected {expected}")
            self.detail += f" release {release} fetch {first[0] if first else None};"


def case_strap(args, smoke_plain):
    # Strap high, a one-cycle system reset in mid-traffic, ID read in the first cycle after it
    case = Case(args, "release_strap_one_cycle")
    busy = sorted({cycle for cycle, _ in smoke_plain.kind("axi")})
    edge = busy[len(busy) // 2]
    case.run(args, args.smoke, "spec-reset-strap", "0:6", [(edge + 1, False, ID, 0)], f"+reset_at={edge}:1")
    case.against_spike(args, args.smoke)
    case.expect_reads([(edge + 3, ID, ID_VALUE)])
    case.check_release([None, None])
    case.detail += f" rst_ni low at edge {edge + 1} only"
    return case


def case_run_command(args):
    # With the strap low the program goes in over the window and the RUN command releases the core
    case = Case(args, "release_run_command")
    run = case.run(args, args.smoke, "spec-reset-run", "0:6", [], "+load=apb")
    loads = [int(item["run"]) for _, item in run.kind("load")]
    if len(loads) != 1:
        case.problems.append(f"{len(loads)} window loads with RUN, expected 1")
        return case
    case.check_release([loads[0] + 1])
    case.detail += f" RUN completed at edge {loads[0]}"
    return case


def case_fatal(args, smoke_plain):
    # Watchdog fatal while the program runs, then a system reset that clears it
    case = Case(args, "fatal_then_system_reset")
    release = smoke_plain.releases()[0]
    commits = [cycle for cycle, _ in smoke_plain.kind("commit")]
    fault = (commits[0] + commits[-1]) // 2
    enable = release + 1 + INIT_CYCLES - 200  # WDT_CTRL completes here
    close = fault - enable - 1  # WDT_COUNT is 0 in the cycle after the enable
    reset_edge, length = fault + 200, 2
    after = reset_edge + length
    schedule = [(enable - 4, True, WDT_CLOSE, close), (enable - 2, True, WDT_CTRL, 1)]
    schedule += [(fault + 20 + 2 * k, False, address, 0) for k, address in
                 enumerate((STATUS, FATAL_CAUSE, WDT_COUNT, LOG_COUNT, LOG_INFO, LOG_ADDR, COUNTER_SAFETY_FATAL))]
    schedule += [(fault + 34, True, WDT_KICK, WDT_KEY), (fault + 36, False, WDT_COUNT, 0)]
    schedule += [(after + 2 * k, False, address, 0) for k, address in
                 enumerate((FATAL_CAUSE, STATUS, WDT_CTRL, LOG_COUNT, COUNTER_SAFETY_FATAL, DRAIN_LIMIT, LOG_LOST))]
    run = case.run(args, args.smoke, "spec-reset-fatal", "0:6", schedule, f"+reset_at={reset_edge}:{length}")
    case.against_spike(args, args.smoke)

    # WRITES AND THE KICK AFTER THE FAULT
    writes = [(cycle, int(item["addr"], 16), item["slverr"]) for cycle, item in run.kind("apb")
              if item.get("write") == "1"]
    if writes != [(enable - 2, WDT_CLOSE, "0"), (enable, WDT_CTRL, "0"), (fault + 36, WDT_KICK, "0")]:
        case.problems.append(f"writes completed {writes}")
    case.expect_reads([
        (fault + 22, STATUS, STATUS_RUN | STATUS_FATAL | STATUS_INIT | STATUS_LOCK),
        (fault + 24, FATAL_CAUSE, FATAL_WATCHDOG), (fault + 26, WDT_COUNT, 0), (fault + 28, LOG_COUNT, 1),
        (fault + 30, LOG_INFO, LOG_ENTRY_WATCHDOG), (fault + 32, LOG_ADDR, 0),
        (fault + 34, COUNTER_SAFETY_FATAL, 1), (fault + 38, WDT_COUNT, 0),
        (after + 2, FATAL_CAUSE, 0), (after + 4, STATUS, STATUS_RUN), (after + 6, WDT_CTRL, 0),
        (after + 8, LOG_COUNT, 0), (after + 10, COUNTER_SAFETY_FATAL, 0),
        (after + 12, DRAIN_LIMIT, DRAIN_LIMIT_RESET), (after + 14, LOG_LOST, 0)])

    # FATAL_O FROM THE CYCLE AFTER THE LATE FAULT UNTIL THE RESET
    if run.rises() != [fault + 1]:
        case.problems.append(f"fatal_o rose at {run.rises()}, expected edge {fault + 1} only")
    tohost = [cycle for cycle, item in run.kind("commit") if item.get("addr") == "0x80000000"]
    if any(cycle < reset_edge for cycle in tohost):
        case.problems.append(f"TOHOST committed at {tohost[0]}, before the system reset, with fatal_o high")
    falls = [cycle for cycle, signal, level in case.control
             if signal == "core_run" and level == 0 and cycle < reset_edge]
    if falls != [fault + 1]:
        case.problems.append(f"core_run fell at {falls}, expected edge {fault + 1}")
    case.check_release([None, None])
    case.detail += f" late fault in cycle {fault}, rst_ni low after edge {reset_edge} for {length}"
    return case


def case_ctrl_reset(args, traffic_plain, condition):
    # A COMMAND reset with AXI transfers owed leaves nothing owed when ctrl_reset rises
    case = Case(args, f"ctrl_reset_{condition}")
    points = traffic_points(traffic_plain)[condition]
    if not points:
        case.problems.append(f"the traffic program never reaches {condition}")
        return case
    edge = points[len(points) // 2]
    schedule = [(edge - 2, True, COMMAND, COMMAND_RESET)] + [(edge + 2 * k, False, STATUS, 0) for k in range(120)]
    run = case.run(args, args.traffic, "spec-reset-ctrl", TRAFFIC_LATENCY, schedule)
    pulse = [cycle for cycle, signal, _ in case.control if signal == "ctrl_reset" and cycle > edge][:2]
    fall = next((cycle for cycle, signal, level in case.control if signal == "quiesce" and level == 0 and cycle > edge),
                None)
    if len(pulse) != 2 or fall is None:
        case.problems.append(f"no controlled reset after the command at edge {edge}: ctrl_reset {pulse}, "
                             f"quiesce fall {fall}")
        return case
    for cycle, item in run.kind("axi"):
        if pulse[0] <= cycle < fall:
            case.problems.append(f"AXI {item['ch']} handshake at edge {cycle}, inside the reset "
                                 f"({pulse[0]} to {fall - 1})")
    counts = axi_counts(run.events, lambda cycle: cycle < pulse[0])
    if not axi_settled(counts):
        case.problems.append(f"AXI transfers owed when ctrl_reset rose at edge {pulse[0]}: {counts}")
    owed = axi_counts(run.events, lambda cycle: cycle <= edge)
    if owed["aw"] == owed["b"] and owed["ar"] == owed["r"]:
        case.problems.append(f"nothing owed on AXI when the command completed at edge {edge}: {owed}")

    # STATUS STREAM THROUGH THE SEQUENCE
    reads = [(cycle, item) for cycle, item in run.kind("apb") if cycle > edge and item["addr"] == "0x00004"]
    if len(reads) != 120 or any(item["slverr"] != "0" for _, item in reads) or \
            any(b - a != 2 for (a, _), (b, _) in zip(reads, reads[1:])):
        case.problems.append(f"{len(reads)} STATUS reads, expected 120 back to back without error")
    case.detail = (f" command completes at edge {edge}, ctrl_reset {pulse[0]} to {pulse[1] - 1}, run at {fall},"
                   f" owed at the command {owed}")
    return case


def case_timebase(args, seed):
    # Time runs on across a COMMAND reset between two timebase reads and two time-tag edges
    case = Case(args, seed.replace("spec-reset-", "ctrl_reset_").replace("-", "_"))
    command = 8 + 1 + INIT_CYCLES + 800
    run = case.run(args, args.timebase, seed, "0:6", [(command - 2, True, COMMAND, COMMAND_RESET)])
    reads = [cycle for cycle, item in run.kind("commit") if item["pc"] == TIME_READ_PC]
    stored = {int(item["addr"], 16): int(item["data"], 16) for _, item in run.kind("commit")
              if item.get("addr", "").startswith("0x2000e1")}
    edges = [(cycle, item["level"]) for cycle, item in run.kind("tt")]
    if len(reads) != 2 or not {RECORD + 8, RECORD + 12, RECORD + 16, RECORD + 20} <= stored.keys():
        case.problems.append(f"timebase reads committed at {reads}, records {sorted(stored)}: the program "
                             "did not run twice")
        return case
    if not reads[0] < command < reads[1]:
        case.problems.append(f"timebase reads at {reads}, the controlled reset is not between them")
    time = (stored[RECORD + 8], stored[RECORD + 16])
    mtime = (stored[RECORD + 12], stored[RECORD + 20])
    elapsed = reads[1] - reads[0]
    if time[1] - time[0] != elapsed or mtime[1] - mtime[0] != elapsed:
        case.problems.append(f"TB read {time[0]} then {time[1]}, MTIME {mtime[0]} then {mtime[1]}, "
                             f"{elapsed} cycles apart: the controlled reset moved time")
    release = run.releases()[0]
    if abs(time[0] - (reads[0] - release)) > 8:
        case.problems.append(f"TB read {time[0]} at edge {reads[0]}, release at {release}: TB does not count "
                             "from the release")

    # OUTPUT 0 RISES 1200 AFTER THE FIRST READ AND FALLS 800 AFTER THE SECOND
    if [level for _, level in edges] != ["1", "0"]:
        case.problems.append(f"time-tag edges {edges}, expected one rise and one fall on output 0")
    else:
        lag = (edges[0][0] - (time[0] + 1200), edges[1][0] - (time[1] + 800))
        if lag[0] != lag[1] or not edges[0][0] > command:
            case.problems.append(f"edge at {edges[0][0]} for TB {time[0] + 1200} and at {edges[1][0]} for TB "
                                 f"{time[1] + 800}: queue entry moved by the controlled reset")
        case.detail += f" TB lag {lag}"
    case.detail += f" reads at {reads}, TB {time}, command completes at {command}"
    return case


def case_first_interval(args, kind, seed):
    # A double-bit error in a register nothing has written since a reset rolls back to interval 0
    case = Case(args, seed.replace("spec-", "").replace("-", "_"))
    reset_edge = 8 + 1 + INIT_CYCLES + 1000
    if kind == "system":
        length = 2
        restart = reset_edge + length + 1 + INIT_CYCLES
        extra, schedule = [f"+reset_at={reset_edge}:{length}"], []
    else:
        restart = reset_edge + 6
        extra, schedule = [], [(reset_edge - 2, True, COMMAND, COMMAND_RESET)]
    inject_at = restart + 24
    run = case.run(args, args.first_interval, seed, "0:6", schedule, *extra,
                   upsets=[(inject_at, REGFILE_X31, "-", bit) for bit in (3, 17)])
    rollbacks = [(cycle, item["pc"]) for cycle, item in run.kind("rollback")]
    readers = [(cycle, item.get("data")) for cycle, item in run.kind("commit")
               if item["pc"] == X31_READ_PC and cycle > reset_edge]
    restarts = [cycle for cycle, word in case.fetches() if word == 0 and cycle > reset_edge]
    if not restarts or not readers or not restarts[0] < inject_at < readers[0][0] - 4:
        case.problems.append(f"upset at edge {inject_at} is not between the restart fetch {restarts[:1]} and the "
                             f"first read of x31 {readers[:1]}")
    if len(run.kind("inject")) != 2:
        case.problems.append(f"{len(run.kind('inject'))} upsets applied, expected 2")
    if len(rollbacks) != 1 or rollbacks[0][1] != "0x10000000" or rollbacks[0][0] < inject_at:
        case.problems.append(f"rollbacks {rollbacks}, expected one to the reset PC after edge {inject_at}")
    if not readers or readers[-1][1] != "0x00000000":
        case.problems.append(f"x31 read after the rollback gives {readers[-1:]}, expected zero")
    case.detail = f" {kind} reset at edge {reset_edge}, x31 upset at edge {inject_at}, rollbacks {rollbacks}"
    return case


def test_spec_reset(args, tally):
    fresh(args.out)

    # RUNS WITHOUT RESET
    smoke_case, traffic_case = Case(args, "smoke_plain"), Case(args, "traffic_plain")
    smoke_plain = smoke_case.run(args, args.smoke, "spec-reset-strap", "0:6", [], checked=True)
    traffic_plain = traffic_case.run(args, args.traffic, "spec-reset-ctrl", TRAFFIC_LATENCY, [])
    for case in (smoke_case, traffic_case):
        if case.problems:
            return tally(case.name, case.problems)

    cases = [case_strap(args, smoke_plain), case_run_command(args), case_fatal(args, smoke_plain)]
    cases += [case_timebase(args, "spec-reset-timebase"), case_timebase(args, "spec-reset-timebase-late")]
    cases += [case_first_interval(args, "system", "spec-first-interval-system"),
              case_first_interval(args, "system", "spec-first-interval-system-late"),
              case_first_interval(args, "controlled", "spec-first-interval-controlled")]
    cases += [case_ctrl_reset(args, traffic_plain, condition)
              for condition in ("axi_outstanding", "device_read", "buffer_full")]
    for case in cases:
        tally(case.name, case.problems, case.detail.strip())


# WINDOW WRITE TEST

WINDOW_FIRST_WORD, WINDOW_WORDS = 192, 16  # DTCM words the program stores to
WINDOW_VALUE = 0xC0FFEE00
SECOND_WRITE_DELAY = 100  # a second write once the released stores have drained
READ_DELAY = 200
WATCHDOG_SETUP = [(100, True, WDT_OPEN, 0x100000), (110, True, WDT_CLOSE, 0x200000), (120, True, WDT_CTRL, 1)]
WRITE_OFFSETS = range(-4, 11)  # first window write from the scrub read
KICK_LEADS = range(2, 14, 2)  # kick before the earliest window write of the sweep


def window_run(args, folder, schedule, max_cycles):
    run = run_harness(args.harness, folder, args.elf, f"+seed={args.seed}", "+axi_latency=0:0",
                      f"+max_cycles={max_cycles}", f"+apb={write_schedule(folder + '.apb', schedule)}", "+tcm_trace")
    accesses = [(int(parts[0]), parts[2], parts[3], int(parts[4])) for parts in read_tcm(folder)
                if len(parts) == 5 and parts[1] == "d" and parts[4].isdigit()]
    return run, accesses


def window_case(args, word, kick, start):
    # Early kick for the fatal error, a window write of the word, a second one
    # after the drains, and a window read of the word after both
    folder = os.path.join(args.out, f"word_{word}_kick_{kick}_write_{start}")
    value = WINDOW_VALUE | (start & 0xFF)
    address = DTCM_WINDOW + 4 * word
    second = value ^ 0xFF000000
    schedule = WATCHDOG_SETUP + [(kick, True, WDT_KICK, WDT_KEY), (start, True, address, value),
                                 (start + SECOND_WRITE_DELAY, True, address, second),
                                 (start + READ_DELAY, False, address, 0)]
    run, accesses = window_run(args, folder, schedule, start + READ_DELAY + 100)
    accesses = [(cycle, port, kind) for cycle, port, kind, number in accesses if number == word]
    problems = [] if run.rises() else ["no fatal error"]

    # The harness sends its schedule in file order and starts a transfer in
    # the edge the one before it completes, so a kick that has not completed
    # by the listed edge holds the window write back to its own completion.
    kicks = [cycle for cycle, item in run.kind("apb") if int(item["addr"], 16) == WDT_KICK]
    started = max(start, kicks[0]) if kicks else None
    if not kicks:
        problems.append("no watchdog kick completed")

    window = [(cycle, item) for cycle, item in run.kind("apb") if int(item["addr"], 16) == address]
    writes = [(cycle, item) for cycle, item in window if item["write"] == "1"]
    reads = [(cycle, item) for cycle, item in window if item["write"] == "0"]
    if len(writes) != 2 or len(reads) != 1:
        problems.append(f"{len(writes)} window writes and {len(reads)} window reads completed, expected two and one")
        return (word, kick, start), None, problems, None, started
    write_done, refused = writes[0][0], writes[0][1]["slverr"] == "1"
    second_done, second_write = writes[1]
    if second_write["slverr"] == "1":
        problems.append(f"window write at edge {second_done} refused after the released stores drained")
    elif reads[0][1]["slverr"] == "1":
        problems.append("window read refused")
    elif int(reads[0][1]["data"], 16) != second:
        problems.append(f"window write of 0x{second:08x} answered OKAY at edge {second_done}, "
                        f"window read returns {reads[0][1]['data']}")

    # The case sought is a drain to the word after the scrubber read it and
    # before the window write completed, whether the write was refused or not
    grant = write_done - 1
    scrub_reads = [cycle for cycle, port, kind in accesses if port == "scrub" and kind == "r" and cycle < grant]
    meeting = None
    if scrub_reads:
        drains = [cycle for cycle, port, kind in accesses if port == "core" and kind == "w"
                  and scrub_reads[-1] < cycle < write_done]
        if drains:
            meeting = (scrub_reads[-1], drains[-1], grant, refused)

    # Every accepted write reaches the port at its grant, and no store drains to the word after it
    for done, item in writes:
        if item["slverr"] == "1":
            continue
        if not any(cycle == done - 1 and port == "scrub" and kind == "w" for cycle, port, kind in accesses):
            problems.append(f"no write of the word on the DTCM port at edge {done - 1}")
        late = [cycle for cycle, port, kind in accesses if port == "core" and kind == "w" and cycle >= done - 1]
        if late:
            problems.append(f"a drain to the word at edge {late[0]}, after the window write granted at {done - 1}")
    timing = (run.rises()[0] if run.rises() else None, write_done, refused)
    return (word, kick, start), timing, problems, meeting, started


def repeated_starts(results):
    # Runs of one word and kick must start their first window write at
    # distinct edges, each at the edge it lists
    first = {}
    problems = []
    for (word, kick, start), _, _, _, started in results:
        if started is None:
            continue
        if started != start:
            problems.append(f"word {word} kick {kick}: window write listed at edge {start} started at {started}")
        if (word, kick, started) in first:
            problems.append(f"word {word} kick {kick}: window writes listed at edges {first[word, kick, started]} "
                            f"and {start} both started at {started}")
        first.setdefault((word, kick, started), start)
    return problems


def test_window_write(args):
    tally = Tally("test-top-window-write")
    fresh(args.out)

    # PROBE
    # A run without the fatal error gives the scrub reads of the words with a
    # drain to them within the next twelve cycles, the span in which the
    # scrubber takes a window request.
    _, accesses = window_run(args, os.path.join(args.out, "probe"), WATCHDOG_SETUP, 21000)
    candidates = []
    for cycle, port, kind, word in accesses:
        if port == "scrub" and kind == "r" and WINDOW_FIRST_WORD <= word < WINDOW_FIRST_WORD + WINDOW_WORDS and any(
                number == word and who == "core" and what == "w" and cycle < later <= cycle + 11
                for later, who, what, number in accesses):
            candidates.append((cycle, word))
    if not candidates:
        tally("probe", ["no scrub read of a stored word with a drain to it right after"])
        return tally.finish()
    candidates = candidates[:2]
    print("probe: scrub reads with a drain to the same word after them: " +
          ", ".join(f"word {word} at edge {cycle}" for cycle, word in candidates))

    # SWEEP
    # The window write starts from four edges before the scrub read to ten
    # after, so the grant falls before, between and after the drains. The
    # kick moves from two to twelve edges before the earliest write, so it
    # has completed by every listed start.
    cases = [(word, read + WRITE_OFFSETS[0] - lead, read + offset) for read, word in candidates
             for lead in KICK_LEADS for offset in WRITE_OFFSETS]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda case: window_case(args, *case), cases))
    landed = refused = 0
    for (word, kick, start), timing, problems, meeting, _ in results:
        landed += meeting is not None
        refused += bool(timing and timing[2])
        where = f"fatal at edge {timing[0]}, write done at edge {timing[1]}" if timing else ""
        if meeting:
            where += f", scrub read at {meeting[0]}, drain at {meeting[1]}, window write done at {meeting[2] + 1}"
        if problems:
            tally(f"word {word} kick {kick} write {start}", [f"{'; '.join(problems)} ({where})"])
        else:
            tally.passed += 1
    starts = {(word, kick, started) for (word, kick, _), _, _, _, started in results if started is not None}
    print(f"{len(results)} runs, {len(starts)} distinct window write starts, {landed} with a drain between the "
          f"scrub read and the end of the window write, {refused} writes refused")
    if not landed:
        tally("sweep", ["no run put a drain between the scrub read of the word and the first window write"])
    tally("sweep starts", repeated_starts(results), f"{len(starts)} of {len(results)} listed starts reached")

    # CONTROL
    # A kick one edge after the first listed start holds that write back to
    # the start listed three edges later, which the start check must report.
    read, word = candidates[0]
    start = read + WRITE_OFFSETS[0]
    control = [(word, start + 1, start), (word, start + 1, start + 3)]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        planted = list(pool.map(lambda case: window_case(args, *case), control))
    caught = [line for line in repeated_starts(planted) if "both started" in line]
    tally("control late kick", [] if caught else ["the start check did not report two writes started at one edge"],
          caught[0] if caught else "")
    return tally.finish()


# CHECKPOINT FATAL BOUND TEST

# The report of a bank word with two bad bits sets fatal_o in the next cycle
# (safety manager specification)
FATAL_BOUND = BANK_REPORT_EDGES + 1
NUM_REGS, BANK_WORDS = 32, 64
T0 = 5
PHASE_WORD = 31  # never written by the program


def bank_path(word):
    return BANK_PATH.format(word // NUM_REGS, word % NUM_REGS)


def bank_run(args, name, upsets):
    dump = [f"+apb_dump_at={max(upset[0] for upset in upsets) + 200}"] if upsets else []
    return harness(args, os.path.join(args.out, name), None, *dump, upsets=upsets)


def checkpoint_reports(run, error_class, word):
    return [cycle for cycle, item in run.kind("error") if int(item["unit"]) == UNIT_CHECKPOINT
            and int(item["class"]) == error_class and int(item["addr"], 16) == word]


def fatal_after_bank_error(run, upset, word, problems):
    # fatal_o within the bound, in the cycle after the unit's report of the word
    if [item.get("status") for _, item in run.kind("end")] != ["dumped"]:
        problems.append(f"run ended with {[item.get('status') for _, item in run.kind('end')]}, expected the dump "
                        "after the fatal error")
    reports = checkpoint_reports(run, FATAL, word)
    rises = run.rises()
    if not rises:
        problems.append("fatal_o never rose")
        return None
    if rises[0] - upset > FATAL_BOUND or rises[0] <= upset:
        problems.append(f"fatal_o rose {rises[0] - upset} cycles after the upset, bound {FATAL_BOUND}")
    if reports and rises[0] != reports[0] + 1:
        problems.append(f"fatal_o rose at {rises[0]}, report at {reports[0]}, expected the next cycle")
    return rises[0] - upset


def test_ckpt_fatal_bound(args, tally):
    fresh(args.out)

    # RUN WITHOUT UPSETS
    # The drain writes t0 in every cycle of the run of commits below
    plain = bank_run(args, "plain", [])
    if plain.status != 0:
        return tally("plain", ["run without upsets does not pass"] + plain.text[-5:])
    writes = sorted(cycle for cycle, item in plain.kind("commit") if item.get("rd") == str(T0))
    stretch = []
    for cycle in writes:
        stretch = stretch + [cycle] if stretch and cycle == stretch[-1] + 1 else [cycle]
        if len(stretch) >= 1000:
            break
    if len(stretch) < 1000:
        return tally("plain", ["no run of 1,000 cycles with a t0 write in each"])

    # WALKER PHASE
    # The walker reports word w in report cycles congruent to w + phase
    start = stretch[0] + 100
    phase_run = bank_run(args, "phase", [(start, bank_path(PHASE_WORD), "-", bit) for bit in (3, 17)])
    found = checkpoint_reports(phase_run, FATAL, PHASE_WORD)
    if not found:
        return tally("phase", [f"no report of word {PHASE_WORD} for the walker phase"])
    phase = (found[0] - PHASE_WORD) % BANK_WORDS

    worst = 0
    t0_words = [T0, T0 + NUM_REGS]
    for point in range(args.points):
        # OVERWRITE REPORT
        # Single-bit errors in both bank words of t0. The drain overwrites one
        # of them in the next cycle and reports it. The walker must not reach
        # either word first, and the word it reads then must not be a t0 word.
        base = stretch[0] + 200 + point * 180
        for cycle in range(base, base + BANK_WORDS):
            near = {(report_cycle - phase) % BANK_WORDS for report_cycle in range(cycle, cycle + 5)}
            if T0 not in near and T0 + NUM_REGS not in near:
                break
        single = [(cycle, bank_path(word), "-", 7 + word % 16) for word in t0_words]
        run = bank_run(args, f"overwrite_{point}", single)
        overwrite = sorted(at for word in t0_words for at in checkpoint_reports(run, CORRECTED, word))
        if not overwrite or overwrite[0] > cycle + 4:
            tally(f"point_{point}", [f"no overwrite report of t0 within 4 cycles of {cycle}: {overwrite[:2]}"])
            continue
        meet = overwrite[0]
        target = (meet - phase) % BANK_WORDS
        if target in t0_words:
            tally(f"point_{point}", [f"walker reads t0 word {target} at the overwrite report"])
            continue

        # WALKER MEETS THE OVERWRITE REPORT
        # The double-bit error lands just after the walker last read the word,
        # so the walker finds it 64 cycles later in the overwrite report cycle.
        upset = meet - 1 - BANK_WORDS
        run = bank_run(args, f"meet_{point}", single + [(upset, bank_path(target), "-", 11),
                                                        (upset, bank_path(target), "-", 30)])
        problems = run.failures()
        if sorted(at for word in t0_words for at in checkpoint_reports(run, CORRECTED, word))[:1] != [meet]:
            problems.append(f"overwrite report of t0 moved from cycle {meet}")
        fatal_reports = checkpoint_reports(run, FATAL, target)
        if not fatal_reports or (fatal_reports[0] - meet) % BANK_WORDS != 0 or fatal_reports[0] < meet:
            problems.append(f"word {target} reported at {fatal_reports[:1]}, expected a walker report at {meet} "
                            f"or a later pass")
        latency = fatal_after_bank_error(run, upset, target, problems)
        worst = max(worst, latency or 0)
        tally(f"point_{point}", problems + count_problems(run.folder), f"word {target} upset at {upset}, t0 words at "
              f"{cycle}, overwrite report at {meet}, fatal_o {latency} cycles after the upset", limit=10)

    print(f"checkpoint bank double-bit error to fatal_o with the walker beside an overwrite report: worst "
          f"{worst} cycles over {args.points} points, bound {FATAL_BOUND}")


# SAFETY COUNTS TEST

def dumped(run, register):
    path = os.path.join(run.folder, "apb_dump.log")
    return [read["data"] for read in (read_dump(path) if os.path.isfile(path) else []) if read["reg"] == register]


def test_safety_counts(args, tally):
    fresh(args.out)
    rng = random.Random(seed_number(args.seed))

    # RUN WITHOUT UPSETS
    plain = harness(args, os.path.join(args.out, "plain"), None, "+apb_dump")
    if plain.status != 0:
        return tally("plain", ["run without upsets does not pass"] + plain.text[-5:])
    commits = [cycle for cycle, _ in plain.kind("commit")]
    tohost = min(cycle for cycle, item in plain.kind("axi")
                 if item.get("ch") == "aw" and item.get("addr") == "0x80000000")
    first, last = commits[0] + 4, tohost - 8
    problems, _ = predicted_problems(plain.folder, 0)
    tally("no_upsets", problems, f"every counter and the log empty, seed {args.seed}", limit=10)

    listing = subprocess.run([args.harness, "+list_tmr"], capture_output=True, text=True).stdout.split("\n")
    by_unit = {}
    for parts in (line.split() for line in listing):
        if len(parts) == 2 and unit_of(parts[0]) is not None:
            by_unit.setdefault(unit_of(parts[0]), []).append((parts[0], int(parts[1])))
    if not by_unit:
        return tally("flags", ["no voted register with a unit rule in +list_tmr"])

    # REPLICA UPSETS, MORE EVENTS THAN THE LOG HOLDS
    # Distinct cycles give one flag each. Two upsets of one unit in one cycle
    # give one event, two units in one cycle give two, and successive cycles two.
    units = sorted(by_unit)
    special = last - 30
    cycles = sorted(rng.sample(range(first, last - 40, 3), 24))
    pairs = [(special, units[0]), (special, units[0]), (special + 8, units[0]), (special + 8, units[-1]),
             (special + 16, units[1]), (special + 17, units[1])]
    upsets, expected = [], set()
    for cycle, unit in [(cycle, None) for cycle in cycles] + pairs:
        unit = rng.choice(units) if unit is None else unit
        path, width = rng.choice(by_unit[unit])
        upsets.append((cycle, path, rng.choice("abc"), rng.randrange(width)))
        expected.add((cycle, unit))
    folder = os.path.join(args.out, "flags")
    run = harness(args, folder, None, "+apb_dump", upsets=upsets)
    problems = [] if run.status == 0 else ["harness run failed"] + run.text[-3:]
    problems += predicted_problems(folder, len(expected))[0]
    tally("flags", problems, f"{len(upsets)} replica upsets in {len(expected)} unit flag cycles over units {units}, "
          "the log overflows", limit=10)

    # VOTED REGISTERS OF GS_CORE ITSELF
    # The draws above rarely reach these few bits, so bit 0 of every replica
    # is upset here. No draw is taken, so the cases below keep their seeds.
    own = [parts[0] for parts in (line.split() for line in listing)
           if len(parts) == 2 and re.match(r"^gs_subsystem\.u_core\.[^.]+$", parts[0])]
    replicas = [(path, replica) for path in own for replica in "abc"]
    upsets = [(first + 4 * number, path, replica, 0) for number, (path, replica) in enumerate(replicas)]
    problems = [] if own else ["no voted register of gs_core itself in +list_tmr"]
    if own:
        run = harness(args, os.path.join(args.out, "core_own"), None, "+apb_dump", upsets=upsets)
        problems += [] if run.status == 0 else ["harness run failed"] + run.text[-3:]
        problems += predicted_problems(run.folder, len(upsets))[0]
    tally("core_own", problems, f"bit 0 of each replica of {', '.join(path.rsplit('.', 1)[-1] for path in own)} "
          "upset in its own cycle, one event each", limit=10)

    # SINGLE-BIT TCM ERRORS THAT THE WALK OR A FETCH MEETS
    walk = plain.releases()[-1] + 1 + INIT_CYCLES
    words = [("i", 4), ("i", 9), ("d", 2), ("d", 6)]
    upsets = [(walk + 2, TCM_PATH.format(side, word >> 11, word & 0x7FF), "-", rng.randrange(39))
              for side, word in words]
    folder = os.path.join(args.out, "tcm_single")
    run = harness(args, folder, None, "+apb_dump", upsets=upsets)
    problems = [] if run.status == 0 else ["harness run failed"] + run.text[-3:]
    for side, word in words:
        address = (ITCM_BASE if side == "i" else DTCM_BASE) + 4 * word
        found = [item for _, item in run.kind("error") if int(item["addr"], 16) == address]
        if not found or any(int(item["class"]) != CORRECTED for item in found):
            problems.append(f"word 0x{address:08x}: reports {found}, expected corrected reports only")
    count_list, total = predicted_problems(folder)
    tally("tcm_single", problems + count_list, f"single-bit errors in ITCM words 4 and 9, DTCM words 2 and 6 at the "
          f"start of the walk, {total} events", limit=10)

    # WATCHDOG FAULT WITH ACTION FATAL
    # A late fault stops the watchdog, so the kicks that follow change nothing
    close = 150
    schedule = [(first, True, WDT_OPEN, 0), (first + 2, True, WDT_CLOSE, close), (first + 4, True, WDT_CTRL, 1)]
    schedule += [(kick, True, WDT_KICK, WDT_KEY) for kick in range(first + close + 60, first + close + 400, 50)]
    run = harness(args, os.path.join(args.out, "watchdog_fatal"), None, f"+apb_dump_at={first + close + 500}",
                  schedule=schedule)
    problems = run.failures()
    enabled = [at for at, item in run.kind("apb") if item.get("addr") == "0x00028"]
    if not enabled or run.rises() != [enabled[0] + 1 + close + 1]:
        problems.append(f"fatal_o rose at {run.rises()}, enable completed at {enabled[:1]}, expected the edge after "
                        f"WDT_COUNT reaches {close}")
    problems += predicted_problems(run.folder, 1)[0]
    if dumped(run, "FATAL_CAUSE") != [FATAL_WATCHDOG]:
        problems.append(f"FATAL_CAUSE reads {dumped(run, 'FATAL_CAUSE')}, expected bit 16 alone")
    tally("watchdog_fatal", problems, f"WDT_CLOSE {close}, action fatal, kicks after the fault", limit=10)

    # CHECKPOINT BANK DOUBLE-BIT ERRORS TO FATAL_O
    latencies = []
    for number in range(args.bank_runs):
        bank, register = rng.randrange(2), rng.randrange(1, 32)
        cycle = rng.randrange(first, last)
        bits = rng.sample(range(39), 2)
        folder = os.path.join(args.out, f"bank_{number}")
        run = harness(args, folder, None, f"+apb_dump_at={cycle + 200}",
                      upsets=[(cycle, BANK_PATH.format(bank, register), "-", bit) for bit in bits])
        problems = run.failures()
        latency = fatal_after_bank_error(run, cycle, bank << 5 | register, problems)
        if latency is not None:
            latencies.append(latency)
        if not checkpoint_reports(run, FATAL, bank << 5 | register):
            problems.append("no ERR_FATAL report of the checkpoint unit for the word")
        problems += count_problems(folder)
        status = dumped(run, "STATUS")
        if not status or not status[0] & STATUS_FATAL:
            problems.append(f"STATUS after the fatal error reads {status[:1]}, bit 1 clear")
        if dumped(run, "FATAL_CAUSE") != [1 << UNIT_CHECKPOINT]:
            problems.append(f"FATAL_CAUSE reads {dumped(run, 'FATAL_CAUSE')}, expected bit {UNIT_CHECKPOINT} alone")
        tally(f"bank_{number}", problems, f"bank {bank} register {register} bits {bits} at cycle {cycle}, "
              f"fatal_o {latency if latency is not None else '-'} cycles later", limit=10)
    if latencies:
        print(f"checkpoint bank double-bit error to fatal_o: {min(latencies)} to {max(latencies)} cycles over "
              f"{len(latencies)} runs, bound {FATAL_BOUND}")


# APB LOAD TEST

def load_run(args, name, elf, *extra, **settings):
    run = harness(args, os.path.join(args.out, name), elf, "+load=apb", *extra, **settings)
    problems = [] if run.status == 0 else ["harness run failed"] + run.text[-4:]
    spike = os.path.join(run.folder, "spike")
    if run_spike(elf, spike).returncode:
        return run, problems + ["commits against Spike: Spike run failed"]
    report, passed = compare(os.path.join(run.folder, "commits.log"), os.path.join(spike, "spike_commits.log"))
    if not passed:
        problems.append(f"commits against Spike: {report[0]}")
    return run, problems


def test_apb_load(args, tally):
    fresh(args.out)

    # FIRST RUN GIVES THE CYCLE OF THE RUN COMMAND
    probe = harness(args, os.path.join(args.out, "timing"), None, "+load=apb")
    loads = [item for _, item in probe.kind("load")]
    if probe.status != 0 or not loads:
        return tally("apb_load timing run", ["harness run failed or no load over the window"] + probe.text[-4:])
    release, run_edge = int(loads[-1]["release"]), int(loads[-1]["run"])
    first_word = next(int(item["data"], 16) for _, item in probe.kind("apb")
                      if "aborted" not in item and item["write"] == "1" and int(item["addr"], 16) == ITCM_WINDOW)

    # DTCM word 0x3000 takes two bad bits and word 0x3001 one, after the
    # initialization and long before the walk reaches them.
    upset_cycle = release + INIT_CYCLES + 20
    upsets = [(upset_cycle, TCM_PATH.format("d", 6, word), "-", bit) for word, bit in ((0, 3), (0, 17), (1, 9))]

    # PROGRAM WITH WINDOW PROBES
    # Each probe has a known answer, placed before the initialization ends,
    # during the load and while the core runs.
    probes = [
        (release + 20, False, ITCM_WINDOW, 0, "window read before init_done", True, 0),
        (release + 30, True, COMMAND, 0xA5C40001, "RUN with a wrong key", True, None),
        (release + 40, True, ID, 0, "write to the read-only ID", True, None),
        (release + 50, False, 0x00014, 0, "read of an unmapped offset", True, 0),
        (release + 60, False, ID, 0, "ID read", False, ID_VALUE),
        (release + INIT_CYCLES + 40, False, ITCM_WINDOW + 2, 0, "unaligned window read", True, 0),
        (release + INIT_CYCLES + 60, False, DTCM_WINDOW + 4 * 0x3000, 0, "window read of an uncorrectable word",
         True, 0),
        (release + INIT_CYCLES + 90, False, DTCM_WINDOW + 4 * 0x3001, 0, "window read of a corrected word",
         False, 0),
        (release + INIT_CYCLES + 120, False, ITCM_WINDOW, 0, "window read of a loaded word", False, first_word),
        (run_edge + 200, True, DTCM_WINDOW + 0x100, 0x12345678, "window write while the core runs", True, None),
        (run_edge + 210, False, ITCM_WINDOW, 0, "window read while the core runs", True, 0),
        (run_edge + 220, False, STATUS, 0, "STATUS while running", False, STATUS_RUN | STATUS_INIT),
    ]
    run, problems = load_run(args, "apb_load", args.elf, "+apb_dump", upsets=upsets,
                             schedule=[probe[:4] for probe in probes])

    # PROBE ANSWERS
    results = [(cycle, item) for cycle, item in run.kind("apb") if "aborted" not in item]
    for edge, write, address, data, name, error, expected in probes:
        answer = [item for cycle, item in results if cycle >= edge + 2 and int(item["addr"], 16) == address
                  and item["write"] == str(int(write))]
        if not answer:
            problems.append(f"{name}: no completed transfer")
            continue
        if int(answer[0]["slverr"]) != int(error):
            problems.append(f"{name}: pslverr {answer[0]['slverr']}, expected {int(error)}")
        if not write and expected is not None and int(answer[0]["data"], 16) != expected:
            problems.append(f"{name}: prdata {answer[0]['data']}, expected 0x{expected:08x}")
    tally("apb_load", problems + count_problems(run.folder), f"program and table loaded over the window, RUN at "
          f"edge {run_edge}, {len(probes)} probes, seed {args.seed}")

    # SMOKE PROGRAM, THEN A SYSTEM RESET THAT LOADS IT AGAIN
    run, problems = load_run(args, "smoke", args.smoke)
    tally("apb_load_smoke", problems)
    if run.kind("load"):
        edge = int(run.kind("load")[-1][1]["run"]) + 60
        run, problems = load_run(args, "smoke_reset", args.smoke, f"+reset_at={edge}:4")
        if len(run.kind("load")) != 2:
            problems.append(f"{len(run.kind('load'))} loads over the window, expected 2")
        tally("apb_load_reset", problems, f"system reset after edge {edge} for 4 cycles")


# ROLLBACK TEST

T1, S2, S4, S5, S6, S8, S9 = 6, 18, 20, 21, 22, 24, 25  # registers of the rollback program
DEVICE_MASK = 0x30  # address bits 4 and 5, which keep a corrupted base in the device region
LOAD_FAULT = 5
IRQ_SET = 0x80000008
FIRST_DELAY, SECTIONS = 8, 48  # the interrupt program requests its line with delay FIRST_DELAY + section
UPSET_AFTER_REQUEST = 12
ENTRY_EDGES = 2  # a line driven after edge e is high in cycle e + 1, trap in cycle e + 2
IRQ_RESTORE_UPSETS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "rollback",
                                  "irq_restore_ctrl_loop.inject")
IRQ_OFFSETS = (0, 1, 2, 3, 8, 16, 24, 31, 32, 33, 34, 35)


def rollback_at(lines):
    return next(i for i, line in enumerate(lines) if " rollback " in line)


def retarget(lines, at, pc):
    target = lines[at].split("pc=")[1].split()[0]
    lines[at] = lines[at].replace(f"pc={target}", pc)


def edit_replay_data(lines):
    """register value of the first commit after the rollback"""
    at = next(i for i in range(rollback_at(lines), len(lines)) if " commit " in lines[i] and " rd=" in lines[i])
    data = lines[at].split(" data=")[1].split()[0]
    lines[at] = lines[at].replace(f" data={data}", f" data=0x{int(data, 16) ^ 0x100:08x}")


def edit_rollback_pc(lines):
    """rollback PC moved to the commit before the true target"""
    at = rollback_at(lines)
    target = lines[at].split("pc=")[1].split()[0]
    commits = [line for line in lines[:at] if " commit " in line]
    index = max(i for i, line in enumerate(commits) if f" pc={target} " in line)
    retarget(lines, at, "pc=" + commits[index - 1].split("pc=")[1].split()[0])


def edit_interrupt_late(lines):
    """first interrupt trap after the rollback moved behind the commit that follows it"""
    trap = next(i for i in range(rollback_at(lines), len(lines)) if " trap " in lines[i] and "interrupt=1" in lines[i])
    lines.insert(next(i for i in range(trap, len(lines)) if " commit " in lines[i]), lines.pop(trap))


def edit_trap_on_rollback(lines):
    """timer trap to the rollback target in the rollback cycle, as the design took it before the restored enables
    counted"""
    at = rollback_at(lines)
    cycle, target = lines[at].split()[0], lines[at].split("pc=")[1].split()[0]
    lines.insert(at, f"{cycle} trap interrupt=1 cause=0x80000007 epc={target} tval=0x00000000")


def edit_rollback_dropped(lines):
    """rollback removed, so the discarded interval stays in the stream"""
    del lines[rollback_at(lines)]


def edit_refetch_pc(lines):
    """rollback PC set to the last commit before it, while the replay starts at the true target"""
    at = rollback_at(lines)
    retarget(lines, at, "pc=" + next(line for line in reversed(lines[:at]) if " commit " in line).split("pc=")[1].split()[0])


def latest_boundary(load_pc):
    """DTCM rollback moved to the boundary just before its load, as when the interval had just opened"""
    def edit(lines):
        at = rollback_at(lines)
        retarget(lines, at, f"pc=0x{load_pc:08x}")
        load = next(i for i in range(at, len(lines)) if f" commit pc=0x{load_pc:08x} " in lines[i])
        lines[at + 1:load] = [line for line in lines[at + 1:load] if " commit " not in line]
    edit.__name__ = "latest_boundary"
    return edit


def load_fault_in_replay(load_pc, address):
    """first replayed commit of a load turned into a load access fault"""
    def edit(lines):
        load = next(i for i in range(rollback_at(lines), len(lines)) if f" commit pc=0x{load_pc:08x} " in lines[i])
        lines[load] = f"{lines[load].split()[0]} trap interrupt=0 cause=0x{LOAD_FAULT:08x} epc=0x{load_pc:08x} " \
            f"tval=0x{address:08x}"
    edit.__name__ = "load_fault_on_clean_word"
    return edit


def edit_fault_address(lines):
    """mtval of the first load access fault moved to the next word"""
    at = next(i for i, line in enumerate(lines) if " trap " in line and " cause=0x00000005 " in line)
    tval = lines[at].split("tval=")[1].split()[0]
    lines[at] = lines[at].replace(f"tval={tval}", f"tval=0x{int(tval, 16) + 4:08x}")


def device_read_lines(lines):
    """line numbers of the AR and R handshakes of the last device read"""
    requests, pairs = [], []
    for i, line in enumerate(lines):
        if " axi ch=ar " in line:
            requests.append(i)
        elif " axi ch=r " in line and requests:
            request = requests.pop(0)
            if int(lines[request].split("addr=")[1].split()[0], 16) >= TOHOST:
                pairs.append((request, i))
    return pairs[-1]


def edit_device_value(lines):
    """one bit of the last device read beat flipped"""
    at = device_read_lines(lines)[1]
    data = lines[at].split(" data=")[1].split()[0]
    lines[at] = lines[at].replace(f" data={data}", f" data=0x{int(data, 16) ^ 0x100:08x}")


def edit_device_read_twice(lines):
    """last device read made a second time on AXI"""
    request, response = device_read_lines(lines)
    lines.insert(response + 1, lines[response])
    lines.insert(request + 1, lines[request])


def upset_before_reader(events, reader_pc, register, offset):
    """double-bit error of a register at the third older commit of its reader plus offset"""
    commits = [e for e in events if e["kind"] == "commit"]
    reader = next(i for i, e in enumerate(commits) if int(e["pc"], 16) == reader_pc)
    cycle = commits[reader - 3]["cycle"] + offset

    def edit(lines):
        at = next(i for i, line in enumerate(lines) if line.split()[0].isdigit() and int(line.split()[0]) > cycle)
        for bit in (3, 17):
            lines.insert(at, f"{cycle} inject path={REGFILE.format(register)} replica=- bit={bit}")
    edit.__name__ = f"upset_x{register}_{'minus' if offset < 0 else 'plus'}{abs(offset)}"
    return edit, cycle


def successor_misses(events):
    """Commit pairs without a trap between whose second PC is not the successor of the first"""
    registers, before, previous, misses, count = [0] * 32, None, None, [], 0
    for event in events:
        if event["kind"] == "trap":
            previous = None
        if event["kind"] == "devret" and int(event["rd"]):
            registers[int(event["rd"])] = int(event["data"], 16)
        if event["kind"] != "commit":
            continue
        commit = {"pc": int(event["pc"], 16), "instr": int(event["instr"], 16)}
        if previous is not None:
            expected = checks.successor(previous, before)
            count += expected is not None
            if expected is not None and expected != commit["pc"]:
                misses.append(f"0x{previous['instr']:x} at 0x{previous['pc']:08x} gives 0x{expected:08x}, "
                              f"next commit at 0x{commit['pc']:08x}")
        before = list(registers)
        if "rd" in event and int(event["rd"]) and event.get("devload") != "1":
            registers[int(event["rd"])] = int(event["data"], 16)
        previous = commit
    return count, misses


def test_rollback(args, report):
    fresh(args.out)
    label = symbols(args.nm, args.elf)
    spike_folder = os.path.join(args.out, "spike")
    if run_spike(args.elf, spike_folder).returncode != 0:
        return report("spike", ["Spike run failed"])
    spike = checks.commit_stream(os.path.join(spike_folder, "spike_commits.log"), from_reset=True)
    restore = set()

    def run(folder, seed, latency, upsets=(), elf=None, **settings):
        harness(args, folder, elf, upsets=upsets, seed=seed, latency=latency, **settings)
        return events_of(folder)

    def model_problems(elf, events_path):
        return checks.run_model(args.model, elf, events_path)[1]

    def plain(seed, latency):
        events = run(os.path.join(args.out, seed, "fault_free"), seed, latency)
        if not any(e["kind"] == "end" and e["status"] == "pass" for e in events):
            raise RuntimeError(f"fault-free run of seed {seed} does not pass")
        return events

    def commit_cycle(events, pc):
        return next(e["cycle"] for e in events if e["kind"] == "commit" and int(e["pc"], 16) == pc)

    def case(name, seed, latency, upsets, extra=None):
        folder = os.path.join(args.out, seed, name)
        events = run(folder, seed, latency, upsets)
        result = checks.check(folder, args.elf, spike=True, model=args.model)
        problems = result["problems"] + ([] if result["rollbacks"] else ["no rollback"]) + \
            (extra(events, result) if extra else [])
        restore.update(result["restore"])
        where = ", ".join(f"cycle {c} to {pc}" for c, pc in result["rollback_list"]) or "no rollback"
        report(name, problems, f"(seed {seed}) {where}")

    def never_on_axi(address):
        def check(events, result):
            bad = [e for e in events if e["kind"] == "axi" and e["ch"] in ("ar", "aw") and int(e["addr"], 16) == address]
            return [f"corrupted address 0x{address:08x} on AXI at cycle {bad[0]['cycle']}"] if bad else []
        return check

    def planted_copy(source, edit):
        # These edits change the lines in place and need no account of themselves
        def apply(lines):
            lines = [line.rstrip("\n") for line in lines]
            edit(lines)
            return [line + "\n" for line in lines], edit.__name__

        folder = os.path.join(args.out, "planted", edit.__name__)
        checks.planted_copy(source, folder, apply)
        return folder

    # REGISTER FILE OPERAND
    seed = "rollback-operand"
    events = plain(seed, "0:6")
    case("regfile_operand", seed, "0:6", double(commit_cycle(events, label["operand_use"]) - 4, REGFILE.format(S2)))

    # BEFORE THE FIRST CHECKPOINT COMMITS
    seed = "rollback-first-interval"
    events = plain(seed, "0:6")
    case("before_first_checkpoint", seed, "0:6", double(commit_cycle(events, label["early_use"]) - 4, REGFILE.format(T1)),
         lambda ev, res: [] if res["rollback_list"] and res["rollback_list"][0][1] == f"0x{RESET_PC:08x}"
         else ["rollback target is not the reset PC"])

    # DTCM LOAD DATA
    # The word is upset while the load reads it and restored after, so the
    # replayed load reads it clean, as after an upset of the read data.
    seed = "rollback-dtcm"
    events = plain(seed, "0:6")
    load = commit_cycle(events, label["dtcm_load"])
    dtcm_word = DTCM_BASE + 0x200
    path = dtcm_path(0x200 // 4)
    case("dtcm_load_data", seed, "0:6", double(load - 5, path) + double(load + 1, path))

    # PERSISTENT DTCM ERROR
    # The word stays bad, so the replayed load takes the load access fault.
    # The program has no trap handler, and the run ends in a fetch fault loop.
    persistent = os.path.join(args.out, seed, "dtcm_persistent")
    events = run(persistent, seed, "0:6", double(load - 5, path), max_cycles=load + 2000)
    at = next((i for i, e in enumerate(events) if e["kind"] == "rollback"), None)
    after = None if at is None else next((e for e in events[at:] if e["kind"] == "trap" or e["kind"] == "commit"
                                          and int(e["pc"], 16) == label["dtcm_load"]), None)
    problems = [] if after and after["kind"] == "trap" and int(after["cause"], 16) == LOAD_FAULT and \
        int(after["epc"], 16) == label["dtcm_load"] and int(after["tval"], 16) == dtcm_word else \
        [f"replayed load: expected a load access fault at 0x{label['dtcm_load']:08x} with mtval 0x{dtcm_word:08x}, "
         f"seen {after['text'] if after else 'nothing'}"]
    problems += model_problems(args.elf, os.path.join(persistent, "events.log"))
    run_events = checks.Run(events)
    problems += [p for p in [checks.spike_difference(run_events, persistent, args.elf,
                                                     len(run_events.commits()) + 200)] if p]
    report("dtcm_persistent", problems, f"(seed {seed}) load access fault after the rollback")

    # JOURNAL ENTRY
    seed = "rollback-journal"
    events = plain(seed, "0:6")
    case("journal_entry", seed, "0:6", double(commit_cycle(events, label["journal_zone"]) + 4, JOURNAL, (5, 40)))

    # CYCLE OF A CHECKPOINT COMMIT
    # The interval of the AXI store commits shortly before the store leaves on
    # AXI, so the upset is swept over the cycles before its write handshake.
    seed = "rollback-checkpoint-commit"
    events = plain(seed, "0:0")
    store = commit_cycle(events, label["ckpt_zone"] - 4)
    handshake = next(e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "aw" and e["cycle"] > store)
    for offset in range(8):
        case(f"checkpoint_commit_minus{offset}", seed, "0:0", double(handshake - offset, REGFILE.format(S4)))

    # BASE REGISTER OF A DEVICE LOAD AND STORE
    # A device load reads its base long before it issues from W, so the upset goes in early.
    seed = "rollback-device-base"
    events = plain(seed, "0:6")
    corrupted = never_on_axi((TOHOST ^ DEVICE_MASK) + 0x14)
    case("device_load_base", seed, "0:6",
         double(commit_cycle(events, label["dev_load_use"]) - 12, REGFILE.format(S5), (4, 5)), corrupted)
    case("device_store_base", seed, "0:6",
         double(commit_cycle(events, label["dev_store_use"]) - 4, REGFILE.format(S6), (4, 5)), corrupted)

    # DEVICE READ OUTSTANDING, STORE BUFFER FULL
    def outstanding(events, result):
        if not result["rollback_list"]:
            return []
        at = result["rollback_list"][0][0]
        reads = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "ar" and int(e["addr"], 16) >= TOHOST]
        answers = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "r"]
        if any(r < at and (all(not r <= a < at for a in answers) or any(a > at for a in answers)) for r in reads):
            return []
        return [f"no AXI device read outstanding at the rollback in cycle {at}"]

    seed = "rollback-device-outstanding"
    events = plain(seed, "30:40")
    case("device_read_outstanding", seed, "30:40", double(commit_cycle(events, label["dev_read"]) + 2,
                                                          REGFILE.format(S8)), outstanding)

    # PMP WRITE, THEN A ROLLBACK
    seed = "rollback-pmp"
    events = plain(seed, "0:6")
    pmp = commit_cycle(events, label["pmp_write"])
    case("pmp_then_regfile", seed, "0:6", double(pmp - 1, REGFILE.format(S9)))
    case("pmp_own_journal_entry", seed, "0:6", double(pmp - 1, JOURNAL, (7, 33)))

    # CHECKPOINT BANK, FATAL STOP
    # The safety manager stops the core once fatal_o rises, so the run ends in
    # the cycle watchdog. It passes when the report and fatal_o come within the
    # bound and every commit before the stop is one of Spike's.
    seed = "rollback-bank"
    events = plain(seed, "0:6")
    first = min(e["cycle"] for e in events if e["kind"] == "commit")
    latencies = []
    for bank, register, offset in ((0, 8, 10), (1, 9, 40), (0, 31, 70), (1, 0, 100), (1, 20, 130), (0, 18, 160)):
        cycle = first + offset
        events = run(os.path.join(args.out, seed, f"bank_{bank}_{register}"), seed, "0:6",
                     double(cycle, BANK_PATH.format(bank, register)), max_cycles=cycle + 2000)
        reports = [e["cycle"] - cycle for e in events if e["kind"] == "error" and int(e["unit"]) == UNIT_CHECKPOINT
                   and int(e["class"]) == FATAL and int(e["addr"], 16) == bank << 5 | register and e["cycle"] > cycle]
        rises = [e["cycle"] - cycle for e in events if e["kind"] == "fatal" and e["level"] == "1"]
        end = next((e["status"] for e in events if e["kind"] == "end"), "none")
        problems = [] if reports and reports[0] <= FATAL_BOUND else \
            [f"fatal report {reports[0]} cycles after the upset, bound {FATAL_BOUND}" if reports else
             f"no fatal report for bank {bank} register {register}"]
        latencies += reports[:1] if not problems else []
        if not rises or rises[0] > FATAL_BOUND:
            problems.append(f"fatal_o {'never rose' if not rises else f'rose {rises[0]} cycles after the upset'}, "
                            f"bound {FATAL_BOUND}")
        if end != "timeout":
            problems.append(f"run ended with {end}, expected the stop after fatal_o")
        commits = [c for c in checks.Run(events).commits() if not (c["store"] and c["store"][0] == TOHOST)]
        wrong = next((i for i, c in enumerate(commits)
                      if i >= len(spike) or checks.commit_key(c) != checks.commit_key(spike[i])), None)
        if wrong is not None:
            problems.append(f"commit {wrong} at 0x{commits[wrong]['pc']:08x} is not Spike's")
        report(f"bank_{bank}_{register}", problems, f"(seed {seed}) upset at cycle {cycle}, {len(commits)} commits "
               f"before the stop")
    if latencies:
        print(f"checkpoint bank fatal report latency: {min(latencies)} to {max(latencies)} cycles, bound {FATAL_BOUND}")

    # INTERRUPT DURING A ROLLBACK
    # The upset goes in at a fixed distance from the request of each section,
    # so the request delay alone moves the rise across the restore window.
    seed = "rollback-interrupt"
    irq_elf = args.irq_elf
    irq_plain = os.path.join(args.out, seed, "fault_free")
    events = run(irq_plain, seed, "0:0", elf=irq_elf)
    problems = model_problems(irq_elf, os.path.join(irq_plain, "events.log"))
    requests = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "aw" and int(e["addr"], 16) == IRQ_SET]
    if not any(e["kind"] == "end" and e["status"] == "pass" for e in events) or problems or len(requests) != SECTIONS:
        report("interrupt fault-free run", problems or ["run does not pass"], f"(seed {seed}) {len(requests)} requests")
        requests = []

    def irq_case(section):
        upset = requests[section] + UPSET_AFTER_REQUEST
        folder = os.path.join(args.out, seed, f"interrupt_section{section}")
        events = run(folder, seed, "0:0", double(upset, REGFILE.format(S2)), elf=irq_elf)
        result = checks.check(folder, irq_elf, spike=True, model=args.model)
        problems = list(result["problems"])
        rollbacks = [e for e in events if e["kind"] == "rollback"]
        if len(rollbacks) != 1:
            return folder, None, problems + [f"{len(rollbacks)} rollbacks, expected one"]
        at, target = rollbacks[0]["cycle"], int(rollbacks[0]["pc"], 16)
        rise = next((e["cycle"] for e in events if e["kind"] == "irq" and e["level"] == "1"
                     and e["cycle"] > requests[section]), None)
        trap = next((e for e in events if e["kind"] == "trap" and e["interrupt"] == "1" and rise is not None
                     and e["cycle"] >= rise), None)
        if trap is None:
            return folder, None, problems + ["no interrupt trap after the line rose"]
        first_commit = next((e["cycle"] for e in events if e["kind"] == "commit" and e["cycle"] > at), 0)
        if trap["cycle"] != rise + ENTRY_EDGES:
            problems.append(f"trap at cycle {trap['cycle']}, line driven after edge {rise}, expected "
                            f"{rise + ENTRY_EDGES}")
        if not at <= trap["cycle"] < first_commit:
            problems.append(f"trap at cycle {trap['cycle']} outside the restore window {at} to {first_commit}")
        if int(trap["epc"], 16) != target:
            problems.append(f"mepc {trap['epc']}, expected the rollback target 0x{target:08x}")
        return folder, trap["cycle"] - at, problems

    offsets, folder = [], None
    if requests:
        # The longest delay puts the rise after the replay, which gives the upset-to-rollback time
        probe = run(os.path.join(args.out, seed, "probe"), seed, "0:0",
                    double(requests[-1] + UPSET_AFTER_REQUEST, REGFILE.format(S2)), elf=irq_elf)
        rolled = next((e["cycle"] for e in probe if e["kind"] == "rollback"), None)
        if rolled is None:
            report("interrupt cases", ["the probe upset gives no rollback"], "")
        for wanted in IRQ_OFFSETS if rolled is not None else []:
            section = wanted + UPSET_AFTER_REQUEST + rolled - requests[-1] - UPSET_AFTER_REQUEST - ENTRY_EDGES - \
                FIRST_DELAY
            if not 0 <= section < SECTIONS:
                report(f"interrupt_offset{wanted}", [f"no section with delay {FIRST_DELAY + section}"], "")
                continue
            folder, offset, problems = irq_case(section)
            offsets.append(offset)
            report(f"interrupt_offset{wanted}", problems, f"(seed {seed}, delay {FIRST_DELAY + section}) trap "
                   f"{offset} cycles after the rollback" + ("" if offset == wanted else f", planned {wanted}"))

        # The model must reject a replay that no restore point explains
        for edit in (edit_replay_data, edit_rollback_pc) if folder else []:
            edited = planted_copy(folder, edit)
            found = model_problems(irq_elf, os.path.join(edited, "events.log"))
            report(f"model rejects {edit.__name__}", [] if any("rollback target" in p for p in found) else
                   ["the model does not report the rollback target"], (found or ["no problem found"])[0][:160])
    print(f"interrupt trap offsets from the rollback, cycles: {sorted(o for o in offsets if o is not None)}")

    # PLANTED FAULTS
    # Each edit of a copy of a passing run must fail the check it aims at.
    outstanding_run = os.path.join(args.out, "rollback-device-outstanding", "device_read_outstanding")
    spike_cases = [(edit, folder, irq_elf) for edit in (edit_replay_data, edit_interrupt_late, edit_rollback_dropped)
                   if offsets] + [(edit, outstanding_run, args.elf) for edit in (edit_device_value, edit_device_read_twice)]
    for edit, source, elf in spike_cases:
        result = checks.check(planted_copy(source, edit), elf, spike=True)
        problem = next((p for p in result["problems"] if p.startswith("Spike")), "no Spike difference")
        report(f"Spike on the edited stream rejects {edit.__name__}", [] if not result["spike"] else [problem],
               problem[:160])

    # A DTCM rollback reports the load address, not a PC, so the latest
    # restore point is found from the last commit and its successor.
    dtcm_run = os.path.join(args.out, "rollback-dtcm", "dtcm_load_data")
    edit = latest_boundary(label["dtcm_load"])
    result = checks.check(planted_copy(dtcm_run, edit), args.elf, spike=True)
    report("DTCM rollback to the boundary just before its load is accepted",
           result["problems"] or ([] if result["discarded"] == [0] else [f"discarded {result['discarded']}"]),
           (result["problems"] or [f"discarded {result['discarded']}"])[0][:160])
    for fault in (edit_refetch_pc, edit_replay_data):
        def both(lines, fault=fault):
            edit(lines)
            fault(lines)
        both.__name__ = f"latest_boundary_{fault.__name__}"
        result = checks.check(planted_copy(dtcm_run, both), args.elf, spike=True)
        report(f"check rejects {both.__name__}", [] if result["problems"] else ["no problem found"],
               (result["problems"] or ["no problem found"])[0][:160])

    # The load access fault is right only while the word is still bad
    for source, fault in ((dtcm_run, load_fault_in_replay(label["dtcm_load"], dtcm_word)),
                          (persistent, edit_fault_address)):
        copy = planted_copy(source, fault)
        found = model_problems(args.elf, os.path.join(copy, "events.log"))
        report(f"model rejects {fault.__name__}", [] if found else ["model passes"], (found or ["passes"])[0][:160])
    run_events = checks.Run(events_of(copy))
    problem = checks.spike_difference(run_events, copy, args.elf, len(run_events.commits()) + 200)
    report("Spike refuses a load access fault at another address", [] if problem and "GS_SPIKE FAIL" in problem
           else ["Spike follows it"], problem or "no Spike difference")

    for source in (os.path.join(args.out, "rollback-dtcm", "fault_free"), irq_plain):
        count, misses = successor_misses(events_of(source))
        report(f"successor PC of {count} commits in {source}", misses[:1] if count else ["no commit"],
               misses[0] if misses else f"{count} commits")

    raw = os.path.join(args.out, "planted", "raw_trace")
    status = run_spike(args.elf, raw, os.path.join(outstanding_run, "events.log"))
    refusal = next((line.strip() for line in text_of(raw, "spike.out").splitlines() if "has a rollback" in line), "")
    report("Spike refuses a trace with a rollback", [] if status.returncode and refusal else ["Spike follows it"],
           refusal)

    # A reader must roll back when its third older commit follows the upset,
    # and may commit when it does not. The later compressed reader of s2 then
    # holds the error.
    source = os.path.join(args.out, "rollback-operand", "fault_free")
    for offset in (-1, 0):
        edit, cycle = upset_before_reader(events_of(source), label["operand_use"], S2, offset)
        folder = planted_copy(source, edit)
        result = subprocess.run([args.model, args.elf, "--events", os.path.join(folder, "events.log"), "--quiet"],
                                capture_output=True, text=True)
        missed = [line for line in result.stdout.splitlines() if "rollback before" in line]
        at_reader = any(f"before 0x{label['operand_use']:08x} reads x{S2}," in line for line in missed)
        caught = result.returncode != 0 and (at_reader if offset < 0 else not at_reader and bool(missed))
        report(f"model with x{S2} upset after edge {cycle} ({edit.__name__})", [] if caught else ["not caught"],
               missed[0] if missed else "no missed rollback reported")

    # INTERRUPT AT A ROLLBACK THAT RESTORES MIE CLEAR
    # A campaign run of ctrl_loop, replayed with its seed, AXI latency, PPS
    # train and journal upset. The mret that leaves the timer handler commits
    # in the cycle before the journal rollback, which restores a point inside
    # that handler with the timer still pending. The trap must wait for the
    # replayed mret.
    seed = "ctrl_loop"
    folder = os.path.join(args.out, seed, "journal_irq_restore")
    harness(args, folder, args.ctrl_loop_elf, f"+pps={args.pps}", "+apb_dump", f"+inject={IRQ_RESTORE_UPSETS}",
            seed=seed, latency="0:6")
    events = events_of(folder)
    result = checks.check(folder, args.ctrl_loop_elf, spike=True, model=args.model, train=args.pps)
    problems = result["problems"] + ([] if result["rollbacks"] else ["no rollback"])
    restore.update(result["restore"])
    rollback = next((e for e in events if e["kind"] == "rollback"), None)
    if rollback:
        at, target = rollback["cycle"], int(rollback["pc"], 16)
        on_top = [e for e in events if e["kind"] == "trap" and e["cycle"] == at]
        mret = next((e["cycle"] for e in events if e["kind"] == "commit" and e["cycle"] > at
                     and int(e["instr"], 16) == checks.MRET), None)
        trap = next((e for e in events if e["kind"] == "trap" and e["interrupt"] == "1" and e["cycle"] > at), None)
        if on_top:
            problems.append(f"trap {on_top[0]['cause']} with mepc {on_top[0]['epc']} on top of the rollback "
                            f"in cycle {at}")
        if mret is None or trap is None or trap["cycle"] != mret + 1 or int(trap["epc"], 16) == target:
            problems.append(f"first interrupt after the rollback {trap['text'] if trap else 'missing'}, expected "
                            f"the cycle after the replayed mret (cycle {mret})")
    report("journal_irq_restore", problems, f"(seed {seed}) " + (f"rollback in cycle {rollback['cycle']} to "
                                                                  f"{rollback['pc']}" if rollback else "no rollback"))
    if rollback:
        edited = planted_copy(folder, edit_trap_on_rollback)
        result = checks.check(edited, args.ctrl_loop_elf, spike=True, model=args.model, train=args.pps)
        found = [p for p in result["problems"] if p.startswith(("reference model", "Spike"))]
        report("model and Spike reject edit_trap_on_rollback", [] if len(found) == 2 else
               [f"rejected by {len(found)} of the model and Spike"], "; ".join(p[:120] for p in found))

    print(f"rollback to first commit, cycles: {sorted(restore)}")
    if len(restore) != 1:
        report("restore time", ["restore time is not one value"], "")


# REQUIREMENT CHECKS

REGFILE_PREFIX, BANK_PREFIX, JOURNAL_PREFIX = (name.split("[")[0] + "[" for name in (REGFILE, BANK_PATH, JOURNAL))
LOG_VALID = 1 << 31
STORE_BUFFER_ENTRIES = 16


# RUNS AND LOGS

def dump_values(folder):
    """Registers read by the APB dump, keyed by name and log entry, and the dump's first edge."""
    path = os.path.join(folder, "apb_dump.log")
    values = {}
    for read in read_dump(path):
        values.setdefault((read["reg"], read["entry"]), read["data"])
    return values, dump_start(path)


def run_problems(args, folder, elf=None, *options, **settings):
    run = harness(args, folder, elf, *options, **settings)

    # The harness exits with status 1 when a run ends at its APB dump. Only the
    # FAIL lines of such a run count.
    dumped = any(option.startswith("+apb_dump_at=") for option in options)
    return run.failures() + ([] if run.status == 0 or dumped else [f"harness run failed, see {folder}"])


def checked(args, folder, elf=None):
    run = harness(args, folder, elf, checked=True)
    print("\n".join(run.text))
    return run.status == 0


def fault_free(args, tally, name):
    """Folder of the checked run that the upset runs are compared with, None when it fails"""
    folder = os.path.join(args.out, "fault_free")
    if checked(args, folder):
        return folder
    tally(name, ["fault-free run failed"], "no upset run")


def first_commit(events, pc):
    return next(cycle for cycle, kind, item in events if kind == "commit" and int(item["pc"], 16) == pc)


def release_edge(events):
    return max(cycle for cycle, kind, item in events if kind == "reset" and item["level"] == "1")


def symbol_address(args, name):
    return symbols(args.nm, args.elf)[name]


# SINGLE-BIT ARRAY ERRORS

# Registers that ecc_single.S writes once before its loop and reads in every iteration
CONSTANT_REGISTERS = list(range(18, 28))
LOOP_REGISTERS = [5, 6, 7, 11, 12, 13, 14, 28, 29, 30]


def draw_array_upsets(rng, first, last, spacing):
    upsets, last_bit = [], {}
    for index, cycle in enumerate(range(first, last, spacing)):
        if index % 3 == 2:
            upsets.append((cycle, JOURNAL, "-", rng.randrange(JOURNAL_BITS)))
            continue
        path = REGFILE.format(rng.choice(CONSTANT_REGISTERS)) if index % 3 == 0 else \
            BANK_PATH.format(rng.randrange(2), rng.choice(CONSTANT_REGISTERS + LOOP_REGISTERS))
        # A word upset again gets another bit, so a missed write-back leaves two.
        bit = rng.choice([bit for bit in range(WORD_BITS) if bit != last_bit.get(path)])
        last_bit[path] = bit
        upsets.append((cycle, path, "-", bit))
    return upsets


def expected_report(path, spacing):
    """Unit, address and window of the one correction report that an upset of this word must give."""
    index = int(path.rsplit("[", 1)[1].rstrip("]"))
    if path.startswith(REGFILE_PREFIX):
        return UNIT_DECODE, index, spacing - 1
    if path.startswith(BANK_PREFIX):
        return UNIT_CHECKPOINT, int(path[len(BANK_PREFIX)]) << 5 | index, BANK_REPORT_EDGES
    if path.startswith(JOURNAL_PREFIX):
        return UNIT_CHECKPOINT, JOURNAL_REPORT_ADDR + index, JOURNAL_REPORT_EDGES
    raise ValueError(f"no report rule for {path}")


def correction_problems(folder, spacing):
    events = folder_events(folder)
    upsets = [(cycle, item["path"]) for cycle, kind, item in events if kind == "inject"]
    reports = [(cycle, int(item["unit"]), int(item["class"]), int(item["addr"], 16))
               for cycle, kind, item in events if kind == "error"]
    problems = [] if upsets else ["no upset was applied"]
    matched = set()
    for cycle, path in upsets:
        unit, address, window = expected_report(path, spacing)
        found = [index for index, (at, report_unit, _, report_address) in enumerate(reports)
                 if cycle < at <= cycle + window and (report_unit, report_address) == (unit, address)]
        classes = [reports[index][2] for index in found]
        if classes != [CORRECTED]:
            problems.append(f"upset of {path} after edge {cycle}: reports of class {classes} from unit {unit} at "
                            f"address 0x{address:x} within {window} cycles, expected one corrected report")
        matched.update(found)
    problems += [f"report at edge {at} (unit {unit}, class {error_class}, address 0x{address:x}) has no upset"
                 for index, (at, unit, error_class, address) in enumerate(reports) if index not in matched]
    return problems + checkpoint_report_problems(events)


def ecc_single(args, tally):
    write_behind(args, tally)
    golden_folder = fault_free(args, tally, "ecc-single")
    if not golden_folder:
        return
    golden = traces(golden_folder)
    loop = symbol_address(args, "loop")
    loop_commits = [cycle for cycle, kind, item in folder_events(golden_folder)
                    if kind == "commit" and int(item["pc"], 16) == loop]
    first, last = loop_commits[0] + 50, loop_commits[-1] - args.spacing
    upsets = draw_array_upsets(random.Random(args.seed), first, last, args.spacing)

    def problems_of(folder, count):
        applied = sum(1 for _, kind, _ in folder_events(folder) if kind == "inject")
        return ([] if applied == count else [f"{applied} upsets applied of {count}"]) + \
            trace_difference(golden, traces(folder)) + correction_problems(folder, args.spacing)

    folder = os.path.join(args.out, "upsets")
    problems = run_problems(args, folder, upsets=upsets) + problems_of(folder, len(upsets))
    counts = [sum(1 for _, path, _, _ in upsets if path.startswith(prefix))
              for prefix in (REGFILE_PREFIX, BANK_PREFIX, JOURNAL_PREFIX)]
    tally("ecc-single", problems, f"{len(upsets)} single-bit upsets (register file {counts[0]}, "
          f"checkpoint banks {counts[1]}, journal {counts[2]}) from edge {first} to {last}")

    # PLANTED CONTROLS
    # A second bit in the first register file upset leaves an uncorrectable
    # word, and a deleted report stands for a correction never reported.
    cycle, path, _, bit = upsets[0]
    doubled = sorted(upsets + [(cycle, path, "-", (bit + 11) % WORD_BITS)])
    folder_doubled = os.path.join(args.out, "control_double_bit")
    run_problems(args, folder_doubled, upsets=doubled)
    caught(tally, "double-bit", problems_of(folder_doubled, len(doubled)),
           f"{path} bits {bit} and {(bit + 11) % WORD_BITS} after edge {cycle}")

    def delete_report(lines):
        index = next(index for index, line in enumerate(lines) if f" error unit={UNIT_DECODE} " in line)
        return lines[:index] + lines[index + 1:], f"report '{lines[index].strip()}' deleted"

    control(args, tally, "unreported", folder, delete_report, lambda folder: correction_problems(folder, args.spacing))

    # A journal report moved past its window, and a W rollback report placed
    # between a journal upset and its report, which drops the entry unreported
    def journal_report(lines):
        index = next(index for index, line in enumerate(lines)
                     if f" error unit={UNIT_CHECKPOINT} " in line and " addr=0x0000010" in line)
        return index, int(lines[index].split()[0])

    def late_report(lines):
        index, cycle = journal_report(lines)
        upset = max(int(line.split()[0]) for line in lines[:index] if " inject " in line and "journal_q" in line)
        moved = f"{upset + JOURNAL_REPORT_EDGES + 1} " + lines[index].split(" ", 1)[1]
        rest = lines[:index] + lines[index + 1:]
        at = next(number for number, line in enumerate(rest) if int(line.split()[0]) > upset + JOURNAL_REPORT_EDGES + 1)
        return rest[:at] + [moved] + rest[at:], f"report '{lines[index].strip()}' moved to edge {moved.split()[0]}"

    def dropped_report(lines):
        index, cycle = journal_report(lines)
        inserted = f"{cycle - 2} error unit={UNIT_DECODE} class={ROLLED_BACK} addr=0x{RESET_PC:08x}\n"
        at = next(number for number, line in enumerate(lines) if int(line.split()[0]) > cycle - 2)
        return lines[:at] + [inserted] + lines[at:], f"W rollback report '{inserted.strip()}' before '{lines[index].strip()}'"

    def journal_rules(folder):
        return checkpoint_report_problems(folder_events(folder))

    control(args, tally, "late-journal-report", folder, late_report, journal_rules)
    control(args, tally, "dropped-journal-report", folder, dropped_report, journal_rules)


# SINGLE-BIT ERRORS UNDER DTCM LOADS

# lecc_load_<n>_<load>_<offset>_<store>_<store offset>_<consumer>_<distance> in load_ecc.S
ECC_LOAD_LABEL = re.compile(r"lecc_load_(\d+)_(lbu?|lhu?|lw)_(\d)_(none|sb|sh)_(\d)_(\w+?)_(\d)$")
LOAD_BYTES = {"lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4, "sb": 1, "sh": 2}

# Bits flipped in the cases of one load form and offset, in program order,
# counted from bit 0 of the loaded lanes. None takes the next check bit.
LANE_BITS = {"lb": (7, 0, 2, 4, 6, 7), "lbu": (1, 3, 5, 6, 0, None), "lh": (15, 0, 3, 7, 9, 12),
             "lhu": (15, 1, 6, 10, 13, None), "lw": (31, 23, 15, 7, None, None, 16, 8, 0, None)}
UPSET_LEAD = 2  # edges from the upset to the port read of the load


class LoadCase:
    def __init__(self, match, pc, word):
        _, self.load, offset, self.store, store_offset, self.consumer, distance = match.groups()
        self.name = match.group(0)
        self.pc, self.word = pc, word
        self.offset, self.distance = int(offset), int(distance)
        self.loaded = set(range(self.offset, self.offset + LOAD_BYTES[self.load]))
        self.stored = set() if self.store == "none" else \
            set(range(int(store_offset), int(store_offset) + LOAD_BYTES[self.store]))
        self.read = self.commit = self.store_commit = self.bit = None


def load_cases(args):
    label = symbols(args.nm, args.elf)
    cases = []
    for name, pc in sorted(label.items(), key=lambda item: item[1]):
        match = ECC_LOAD_LABEL.fullmatch(name)
        if match:
            word = label[f"lecc_word_{match.group(1)}"]
            cases.append(LoadCase(match, pc, (word - DTCM_BASE) >> 2))
    return cases


def choose_bits(cases):
    """Flip bits per case. A case with a store takes a bit of a loaded lane that the store leaves to the DTCM."""
    turns, checks_used = {}, 0
    for index, case in enumerate(cases):
        if case.stored:
            lanes = sorted(case.loaded - case.stored)
            case.bit = 8 * lanes[index % len(lanes)] + (7, 3, 0, 5)[index % 4]
            continue
        key = (case.load, case.offset)
        turn = turns.get(key, 0)
        turns[key] = turn + 1
        relative = LANE_BITS[case.load][turn % len(LANE_BITS[case.load])]
        if relative is None:
            case.bit = 32 + checks_used % (WORD_BITS - 32)
            checks_used += 1
        else:
            case.bit = 8 * case.offset + relative


def coverage_problems(cases):
    problems = []
    data = {case.bit for case in cases if case.bit < 32 and case.bit // 8 in case.loaded}
    problems += [f"data bit {bit} is never flipped in a loaded lane" for bit in range(32) if bit not in data]
    problems += [f"check bit {bit} is never flipped" for bit in range(32, WORD_BITS)
                 if bit not in {case.bit for case in cases}]
    forms = {(case.load, case.offset, case.consumer, case.distance) for case in cases if not case.stored}
    for load, offsets in (("lb", range(4)), ("lbu", range(4)), ("lh", (0, 2)), ("lhu", (0, 2)), ("lw", (0,))):
        consumers = ("alu", "br", "sd") + (("ld", "st") if load == "lw" else ())
        problems += [f"no {load} at offset {offset} with a {consumer} consumer at distance {distance}"
                     for offset in offsets for consumer in consumers for distance in (1, 3)
                     if (load, offset, consumer, distance) not in forms]
    for word_load in (True, False):
        if not any(case.stored and (case.load == "lw") == word_load for case in cases):
            problems.append(f"no {'word' if word_load else 'sub-word'} load with lanes from a store")
    return problems


def place_upsets(cases, folder):
    """Port read and commit of every case in the fault-free run, and the problems that keep an upset from
    reaching exactly its load. The first DTCM access of a case word must be a read before the load commits, and
    no drain may write the word before then, so that the read is the load's own."""
    commits = {int(item["pc"], 16): cycle for cycle, kind, item in folder_events(folder) if kind == "commit"}
    first, written = {}, {}
    for parts in read_tcm(folder):
        if parts[1] == "d" and parts[2] in ("core", "scrub"):
            first.setdefault(int(parts[4]), (int(parts[0]), parts[2], parts[3]))
            if parts[3] == "w":
                written.setdefault(int(parts[4]), int(parts[0]))
    stores = {}
    for cycle, kind, item in folder_events(folder):
        if kind == "commit" and "addr" in item:
            stores.setdefault((int(item["addr"], 16) - DTCM_BASE) >> 2, []).append(cycle)
    problems = []
    for case in cases:
        case.commit = commits.get(case.pc)
        case.store_commit = max((cycle for cycle in stores.get(case.word, []) if cycle < (case.commit or 0)),
                                default=None)
        if case.stored and case.store_commit is None:
            problems.append(f"{case.name}: no store to word {case.word} commits before the load")
        access = first.get(case.word)
        if case.commit is None or access is None:
            problems.append(f"{case.name}: load never committed or its word never read")
            continue
        case.read = access[0]
        if access[1:] != ("core", "r") or case.read >= case.commit or written.get(case.word, case.commit) < case.commit:
            problems.append(f"{case.name}: first access of word {case.word} is a {access[1]} {access[2]} at edge "
                            f"{case.read}, first write at edge {written.get(case.word)}, the load commits at "
                            f"{case.commit}")
    return problems


def write_back_problems(golden, folder, cases):
    """The corrected word goes back to the DTCM after the load. A drain of a store to the word may take its place."""
    def writes(run):
        found = collections.Counter()
        for parts in read_tcm(run):
            if parts[1:4] == ["d", "core", "w"]:
                found[int(parts[4])] += 1
        return found

    before, after = writes(golden), writes(folder)
    problems = []
    for case in cases:
        added = after[case.word] - before[case.word]
        if added != 1 and not (case.stored and added == 0):
            problems.append(f"{case.name}: {added} more writes of word {case.word} than in the fault-free run, "
                            f"expected {'at most ' if case.stored else ''}one")
    return problems


def load_report_problems(folder, cases):
    """One corrected load-store unit report of every upset word, between the load's port read and its commit"""
    reports = [(cycle, int(item["unit"]), int(item["class"]), int(item["addr"], 16))
               for cycle, kind, item in folder_events(folder) if kind == "error"]
    matched, problems = set(), []
    for case in cases:
        address = DTCM_BASE + 4 * case.word
        found = [index for index, (_, unit, _, at) in enumerate(reports) if unit == UNIT_LSU and at == address]
        timely = [reports[index] for index in found
                  if reports[index][2] == CORRECTED and case.read < reports[index][0] <= case.commit]
        if len(found) != 1 or len(timely) != 1:
            problems.append(f"{case.name}: reports of word 0x{address:08x} {[reports[i] for i in found]}, expected "
                            f"one corrected report after edge {case.read} and by edge {case.commit}")
        matched.update(found)
    problems += [f"report at edge {at} (unit {unit}, class {error_class}, address 0x{address:08x}) has no upset"
                 for index, (at, unit, error_class, address) in enumerate(reports) if index not in matched]
    return problems


def load_ecc(args, tally):
    cases = load_cases(args)
    if not cases:
        return tally("load-ecc", [f"no lecc_load label in {args.elf}"])
    choose_bits(cases)
    problems = coverage_problems(cases)

    golden_folder = os.path.join(args.out, "fault_free")
    if harness(args, golden_folder, None, "+apb_dump", "+tcm_trace", checked=True).status != 0:
        return tally("load-ecc", problems + [f"fault-free run failed, see {golden_folder}"])
    problems += place_upsets(cases, golden_folder) + count_problems(golden_folder)
    if problems:
        return tally("load-ecc", problems, "no upset run")
    golden = traces(golden_folder, apb_dump=True)
    upsets = [(case.read - UPSET_LEAD, dtcm_path(case.word), "-", case.bit) for case in cases]

    # Spike and the model check the upset run, which must also repeat the
    # fault-free run cycle for cycle
    folder = os.path.join(args.out, "upsets")
    run = harness(args, folder, None, "+apb_dump", "+tcm_trace", upsets=upsets, checked=True)
    applied = sum(1 for _, kind, _ in folder_events(folder) if kind == "inject")
    problems = ([] if run.status == 0 else [line for line in run.text if line.startswith("FAIL")][:3] or
                [f"upset run failed, see {folder}"])
    problems += [] if applied == len(upsets) else [f"{applied} upsets applied of {len(upsets)}"]
    problems += trace_difference(golden, traces(folder, apb_dump=True)) + load_report_problems(folder, cases)
    problems += predicted_problems(folder, len(upsets))[0] + write_back_problems(golden_folder, folder, cases)

    # A store that commits after the load's port read was in W while the load was in M
    in_w = sum(1 for case in cases if case.stored and case.store_commit > case.read)
    in_buffer = sum(1 for case in cases if case.stored and case.store_commit <= case.read)
    if not in_w or not in_buffer:
        problems.append(f"{in_w} loads with lanes from the store in W and {in_buffer} from the store buffer, "
                        f"expected some of each")
    tally("load-ecc", problems, f"{len(cases)} loads with a single-bit error each, {in_w} with lanes from the store "
          f"in W and {in_buffer} from the store buffer, {len({case.bit for case in cases})} bit positions")

    # PLANTED CONTROLS
    # A second bit in the first case word leaves it uncorrectable, so its load
    # rolls back, and a deleted report stands for a correction never reported.
    cycle, path, _, bit = upsets[0]
    doubled = [(cycle, path, "-", (bit + 13) % WORD_BITS)] + upsets
    folder_doubled = os.path.join(args.out, "control_double_bit")
    harness(args, folder_doubled, None, "+apb_dump", "+tcm_trace", upsets=doubled)
    caught(tally, "double-bit", trace_difference(golden, traces(folder_doubled, apb_dump=True)),
           f"{path} bits {bit} and {(bit + 13) % WORD_BITS} after edge {cycle}")

    def delete_report(lines):
        index = next(index for index, line in enumerate(lines) if f" error unit={UNIT_LSU} " in line)
        return lines[:index] + lines[index + 1:], f"report '{lines[index].strip()}' deleted"

    control(args, tally, "unreported", folder, delete_report, lambda copy: load_report_problems(copy, cases))


# WRITE-BEHIND CYCLE

# A register write taken at edge c reaches the array word at edge c + 1, and
# reads in the cycle between come from the write-behind register. An upset of
# the word right after edge c is therefore overwritten, and one right after
# edge c + 1 stays until its next read.
WRITE_BEHIND_REGISTER, DEVICE_LOAD_REGISTER = 20, 23  # s4 and s7 of write_behind.S
BEHIND_READER = 4  # the fourth instruction after the write is in D in the cycle after its commit edge


def write_behind_round(commits, label):
    """Indexes of the write and the next reader in the first round after the first whose write and four younger
    instructions commit at consecutive edges, so that wb_behind_read reads in the write-behind cycle"""
    writes = [index for index, commit in enumerate(commits) if int(commit["pc"], 16) == label["wb_write"]]
    for index in writes[1:]:
        window = commits[index:index + BEHIND_READER + 1]
        if len(window) == BEHIND_READER + 1 and int(window[-1]["pc"], 16) == label["wb_behind_read"] and \
                all(commit["cycle"] == window[0]["cycle"] + step for step, commit in enumerate(window)):
            reader = next(later for later in range(index, len(commits))
                          if int(commits[later]["pc"], 16) == label["wb_next_read"])
            return index, reader
    return None, None


def write_behind(args, tally):
    elf, seed = args.write_behind_elf, "write-behind"
    label = symbols(args.nm, elf)
    golden_folder = os.path.join(args.out, "write_behind", "fault_free")
    run = harness(args, golden_folder, elf, "+apb_dump", checked=True, seed=seed)
    if run.status != 0:
        print("\n".join(run.text))
        return tally("write-behind", ["fault-free run failed"], "no upset run")
    commits = [e for e in events_of(golden_folder) if e["kind"] == "commit"]
    write, reader = write_behind_round(commits, label)
    if write is None:
        return tally("write-behind", ["no round in which wb_behind_read is in D in the cycle after the write"])
    edge, reader_cycle = commits[write]["cycle"], commits[reader]["cycle"]
    devret = next(e["cycle"] for e in events_of(golden_folder)
                  if e["kind"] == "devret" and int(e["rd"]) == DEVICE_LOAD_REGISTER)
    device_reader = next(e["cycle"] for e in commits if int(e["pc"], 16) == label["wb_device_read"])
    golden = traces(golden_folder, apb_dump=True)

    # Name, register, upset edge, bits, edge of the next reader's commit, rollback edges and reports
    s4, s7 = WRITE_BEHIND_REGISTER, DEVICE_LOAD_REGISTER
    cases = (("double-behind", s4, edge, (5, 30), reader_cycle, [], []),
             ("double-after", s4, edge + 1, (5, 30), reader_cycle, [reader_cycle],
              [(ROLLED_BACK, label["wb_next_read"])]),
             ("single-behind", s4, edge, (5,), reader_cycle, [], []),
             ("single-after", s4, edge + 1, (5,), reader_cycle, [], [(CORRECTED, s4)]),
             ("device-double-behind", s7, devret, (2, 21), device_reader, [], []),
             ("device-double-after", s7, devret + 1, (2, 21), device_reader, [device_reader],
              [(ROLLED_BACK, label["wb_device_read"])]))
    for name, register, upset, bits, reader_cycle, rollbacks, reports in cases:
        folder = os.path.join(args.out, "write_behind", name.replace("-", "_"))
        path = REGFILE.format(register)
        harness(args, folder, elf, "+apb_dump", upsets=[(upset, path, "-", bit) for bit in bits], seed=seed)
        result = checks.check(folder, elf, spike=True, model=os.environ.get("GS_REF_MODEL"))
        events = events_of(folder)
        problems = result["problems"] + count_problems(folder)
        applied = [e["cycle"] for e in events if e["kind"] == "inject"]
        if applied != [upset] * len(bits):
            problems.append(f"upsets applied at {applied}, expected {len(bits)} at edge {upset}")
        if [cycle for cycle, _ in result["rollback_list"]] != rollbacks:
            problems.append(f"rollbacks {result['rollback_list']}, expected at edges {rollbacks}")
        if not rollbacks:
            problems += trace_difference(golden, traces(folder, apb_dump=True))
        seen = [(int(e["class"]), int(e["addr"], 16)) for e in events
                if e["kind"] == "error" and int(e["unit"]) == UNIT_DECODE and upset < e["cycle"] <= reader_cycle]
        others = [e["cycle"] for e in events if e["kind"] == "error" and (int(e["unit"]) != UNIT_DECODE or
                                                                          not upset < e["cycle"] <= reader_cycle)]
        if seen != reports or others:
            problems.append(f"decode reports {seen} up to the reader at {reader_cycle}, expected {reports}, and "
                            f"other reports at {others}")
        tally(f"write-behind-{name}", problems, f"bits {list(bits)} of x{register} after edge {upset}, written at "
              f"edge {edge if register == s4 else devret}, next reader commits at {reader_cycle}")

    # PLANTED CONTROLS
    # The two bits of the first run moved one edge later in its log stay in
    # the word, so the model must report the missed rollback of the next
    # reader. The bit of the last run moved one edge earlier is overwritten,
    # so its correction report has no upset behind it.
    def moved_to(cycle):
        def edit(lines):
            moved = [f"{cycle} {line.split(' ', 1)[1]}" if " inject " in line else line for line in lines]
            return moved, f"upsets of x{WRITE_BEHIND_REGISTER} moved to edge {cycle}"
        return edit

    control(args, tally, "write-behind-later", os.path.join(args.out, "write_behind", "double_behind"),
            moved_to(edge + 1), lambda folder: checks.model_problems(elf, folder))
    control(args, tally, "write-behind-earlier", os.path.join(args.out, "write_behind", "single_after"),
            moved_to(edge), count_problems)


# WINDOWED WATCHDOG

def watchdog_problems(folder, fatal_action, required=(), late_required=False):
    problems = []
    events = folder_events(folder)
    values, dump_edge = dump_values(folder)
    watchdog = Watchdog()

    # SCHEDULED TRANSFERS
    for cycle, kind, item in events:
        if kind != "apb" or cycle > dump_edge:
            continue
        address, data = int(item["addr"], 16), int(item["data"], 16)
        error, expected = watchdog.transfer(cycle, item["write"] == "1", address, data)
        if error is None:
            problems.append(f"transfer to 0x{address:05x} at edge {cycle} is outside this test")
        elif int(item["slverr"]) != error or expected not in (None, data):
            problems.append(f"transfer to 0x{address:05x} at edge {cycle}: pslverr {item['slverr']} data 0x{data:x}, "
                            f"expected pslverr {error}" + (f" data 0x{expected:x}" if expected is not None else ""))
    watchdog.advance(dump_edge)
    faults = list(watchdog.faults)
    watchdog.advance(max(cycle for cycle, kind, _ in events if kind == "apb"))
    if watchdog.faults != faults:
        problems.append(f"a fault falls inside the APB dump from edge {dump_edge}, move the dump")
    verdicts = {(verdict, count) for _, count, verdict in watchdog.kicks}
    problems += [f"case not reached: kick {verdict} at WDT_COUNT {count}" for verdict, count in required
                 if (verdict, count) not in verdicts]
    if late_required and not any(kind == "late" for _, kind in faults):
        problems.append("case not reached: late fault")

    # FATAL OUTPUT AND RESTARTS
    rises = [cycle for cycle, kind, item in events if kind == "fatal" and item["level"] == "1"]
    expected_rises = [faults[0][0] + 1] if fatal_action and faults else []
    if rises != expected_rises:
        problems.append(f"fatal_o rose at {rises}, expected {expected_rises}")
    commits = [(cycle, int(item["pc"], 16)) for cycle, kind, item in events if kind == "commit"]
    for fault, _ in [] if fatal_action else faults:
        quiet = [cycle for cycle, _ in commits if fault + 1 < cycle <= fault + 6]
        restart = [cycle for cycle, pc in commits if fault + 6 < cycle <= fault + 64 and pc == RESET_PC]
        if quiet or not restart:
            problems.append(f"fault at edge {fault}: commits at {quiet} while quiesced, reset PC commits at "
                            f"{restart[:1]}")

    # COUNTERS AND LOG
    # TB is zero in the first cycle with rst_ni high, and a fault at edge n
    # is taken in the cycle that starts at edge n - 1.
    expected = {(f"COUNTER_{unit}_{error_class}", None): len(faults) if (unit, error_class) == (UNIT_SAFETY, FATAL)
                else 0 for unit in range(len(UNITS)) for error_class in range(len(CLASSES))}
    expected[("FATAL_CAUSE", None)] = FATAL_WATCHDOG if fatal_action and faults else 0
    expected[("LOG_LOST", None)] = 0
    expected[("LOG_COUNT", None)] = min(len(faults), LOG_DEPTH)
    release = release_edge(events)
    for entry, (fault, _) in enumerate(faults[:LOG_DEPTH]):
        expected[("LOG_INFO", str(entry))] = LOG_VALID | FATAL << 8 | UNIT_SAFETY
        expected[("LOG_ADDR", str(entry))] = 0
        expected[("LOG_STAMP_LO", str(entry))] = fault - 1 - release
        expected[("LOG_STAMP_HI", str(entry))] = 0
    problems += [f"{name}{' entry ' + entry if entry else ''} reads {values.get((name, entry))}, expected {value}"
                 for (name, entry), value in expected.items() if values.get((name, entry)) != value]
    status = values.get(("STATUS", None), 0) & (STATUS_FATAL | STATUS_LOCK)
    if status != (STATUS_FATAL if fatal_action and faults else 0) | STATUS_LOCK:
        problems.append(f"STATUS fatal and lock bits read 0x{status:x}")
    return problems, watchdog


def watchdog(args, tally):
    cases = (("window_fatal", True, {("good", 200), ("good", 400), ("early", 199), ("stopped", None)}, False),
             ("window_reset", False, {("good", 250), ("early", 150), ("good", 350)}, True))
    for name, fatal_action, required, late_required in cases:
        folder = os.path.join(args.out, name)
        problems = run_problems(args, folder, args.elf, f"+apb={os.path.join(args.cases, name + '.apb')}",
                               f"+apb_dump_at={args.dump_at}")
        if not any(kind == "end" and item.get("status") == "dumped" for _, kind, item in folder_events(folder)):
            tally(name, problems + ["the run did not end with the APB dump"], "no verdict")
            continue
        found, model = watchdog_problems(folder, fatal_action, required, late_required)
        tally(name, problems + found, f"{len(model.kicks)} kicks, faults "
              f"{', '.join(f'{kind} at {cycle}' for cycle, kind in model.faults)}")

    # PLANTED CONTROL
    # The early kick moved to WDT_COUNT equal to WDT_OPEN stands for a
    # watchdog that takes it as good.
    def move_early_kick(lines):
        early = next(cycle for cycle, _, verdict in watchdog_problems(source, True)[1].kicks if verdict == "early")
        return [line.replace(f"{early} apb", f"{early + 1} apb", 1) if line.startswith(f"{early} apb ") else line
                for line in lines], f"early kick at edge {early} moved one cycle later"

    source = os.path.join(args.out, "window_fatal")
    control(args, tally, "early-as-good", source, move_early_kick, lambda folder: watchdog_problems(folder, True)[0])


# PMP REGIONS, INTERRUPT PRIORITY AND DIVIDER LATENCY

# The load that region 12 refuses is shown as committed, as if the
# higher-numbered region 13 had decided.
def grant_refused_load(args, lines):
    index = next(index for index, line in enumerate(lines) if " trap " in line and
                 f"tval=0x{args.refused:08x}" in line and "cause=0x00000005" in line)
    pc = lines[index].split("epc=")[1].split()[0]
    instruction = next(line.split()[3] for line in lines if f" commit pc={pc} " in line)
    lines[index] = f"{lines[index].split()[0]} commit pc={pc} {instruction} priv=0 rd=13 data=0x00000000\n"
    return lines, f"load of 0x{args.refused:08x} at {pc} shown as committed"


def interrupt_causes(folder):
    return [line.split()[3] for line in read_lines(folder) if " trap interrupt=1 " in line]


def priority_problems(args, folder):
    causes = interrupt_causes(folder)
    if causes != [f"cause=0x{0x80000010 + line:08x}" for line in range(32)]:
        return [f"interrupt causes {causes[:4]}..., expected lines 0 to 31 in order"]
    return []


def swap_lines(args, lines):
    traps = [index for index, line in enumerate(lines) if " trap interrupt=1 " in line]
    causes = [lines[index].split()[3] for index in traps[3:5]]
    lines[traps[3]], lines[traps[4]] = lines[traps[3]].replace(*causes), lines[traps[4]].replace(*causes[::-1])
    return lines, "lines 3 and 4 taken in the other order"


def divide_problems(args, folder):
    """Every divide that directly follows another must commit DIVIDE_CYCLES after it."""
    gaps, previous = [], (None, False)
    for cycle, kind, item in folder_events(folder):
        if kind == "commit":
            divide = is_divide(int(item["instr"], 16))
            if divide and previous[1]:
                gaps.append((cycle, cycle - previous[0]))
            previous = (cycle, divide)
    problems = [f"divide at edge {cycle} commits {gap} cycles after the one before it, expected {DIVIDE_CYCLES}"
                for cycle, gap in gaps if gap != DIVIDE_CYCLES]
    count = args.divides - 1
    return problems + ([] if len(gaps) == count else [f"{len(gaps)} divides behind a divide, expected {count}"])


# A divide in the middle of the chain one cycle late stands for an
# operand-dependent latency.
def delay_divide(args, lines):
    divides = [index for index, line in enumerate(lines)
               if " commit " in line and is_divide(int(line.split("instr=")[1].split()[0], 16))]
    index = divides[len(divides) // 2]
    cycle = int(lines[index].split()[0])
    lines[index] = lines[index].replace(f"{cycle} ", f"{cycle + 1} ", 1)
    return lines, f"divide at edge {cycle} moved one cycle later"


# Rule of the run beside the harness, model and Spike, summary, planted
# control, and whether the rule or the model must catch it
ONE_RUN_TESTS = {
    "pmp-regions": (lambda args, folder: [], lambda args, folder: "harness, reference model and Spike",
                    "priority", grant_refused_load, False),
    "irq-priority": (priority_problems,
                     lambda args, folder: f"{len(interrupt_causes(folder))} interrupts with every line pending",
                     "order", swap_lines, False),
    "div-latency": (divide_problems,
                    lambda args, folder: f"{args.divides} divides, each {DIVIDE_CYCLES} cycles behind the last",
                    "late-divide", delay_divide, True),
}


def one_run(args, tally):
    rule, summary, name, edit, by_rule = ONE_RUN_TESTS[args.test]
    folder = os.path.join(args.out, args.test.replace("-", "_"))
    problems = [] if checked(args, folder) else ["run failed"]
    tally(args.test, problems + rule(args, folder), summary(args, folder))
    control(args, tally, name, folder, lambda lines: edit(args, lines),
            lambda copy: rule(args, copy) if by_rule else model_problems(args.elf, copy))


# UNCORRECTABLE ITCM WORDS

def itcm_fatal_problems(folder, golden_commits, address, upset, check_mtval):
    problems = []
    events = folder_events(folder)

    # FIRST FATAL REPORT AND FATAL_O
    reports = [(cycle, int(item["unit"]), int(item["addr"], 16)) for cycle, kind, item in events
               if kind == "error" and int(item["class"]) == FATAL]
    if not reports:
        return [f"no fatal report after the upset of 0x{address:08x} at edge {upset}"], None
    cycle, unit, reported = reports[0]
    if reported != address or unit not in (UNIT_FRONTEND, UNIT_SCRUBBER) or cycle - upset > REVISIT_BOUND:
        problems.append(f"first fatal report at edge {cycle}: unit {unit}, address 0x{reported:08x}")
    rises = [at for at, kind, item in events if kind == "fatal" and item["level"] == "1"]
    if rises != [cycle + 1]:
        problems.append(f"fatal_o rose at {rises}, expected [{cycle + 1}] after the report at edge {cycle}")

    # NOTHING FROM THE BAD WORD COMMITS
    # Instructions fetched before the upset still commit after it, so the
    # rule starts at the report of the first read after the upset. A loop of
    # fewer than seven cycles would need a finer rule.
    commits = [line for line in read_lines(folder) if " commit " in line]
    for at, kind, item in events:
        pc = int(item.get("pc", "0"), 16)
        size = 4 if int(item.get("instr", "3"), 16) & 3 == 3 else 2
        if kind == "commit" and at > cycle and pc < address + 4 and pc + size > address:
            problems.append(f"instruction at 0x{pc:08x} with a parcel from the bad word commits at edge {at}")
    differ = [index for index, (left, right) in enumerate(zip(commits, golden_commits)) if left != right]
    if differ or len(commits) > len(golden_commits):
        index = differ[0] if differ else len(golden_commits)
        problems.append(f"commit {index + 1} differs from the fault-free run: '{commits[index].strip()}'")

    # FATAL_CAUSE
    # Every unit that reports the word before the dump sets its own bit.
    values, dump_edge = dump_values(folder)
    expected = 0
    for at, report_unit, _ in reports:
        expected |= 1 << report_unit if at < dump_edge else 0
    if values.get(("FATAL_CAUSE", None)) != expected:
        problems.append(f"FATAL_CAUSE reads {values.get(('FATAL_CAUSE', None))}, expected 0x{expected:x}")

    # TRAP OF THE BAD INSTRUCTION
    # The writeback specification gives mtval the fetch address.
    for at, kind, item in events if check_mtval else []:
        if kind == "trap" and at > upset and item["interrupt"] == "0":
            pc, tval = int(item["epc"], 16), int(item["tval"], 16)
            if int(item["cause"], 16) != 1 or tval not in (pc, address):
                problems.append(f"trap at edge {at}: cause {item['cause']}, mepc 0x{pc:08x}, mtval 0x{tval:08x}, "
                                f"expected cause 1 with the fetch address")
    return problems, (cycle, unit)


def itcm_fatal(args, tally):
    fetch_dump, walk_dump = args.upset_at + args.fetch_window, args.spin_upset_at + args.walk_window
    goldens, golden_problems = {}, {}
    for elf, dump_at in ((args.elf, fetch_dump), (args.spin, walk_dump)):
        folder = os.path.join(args.out, "fault_free_" + os.path.basename(elf).split(".")[0])
        golden_problems[elf] = [f"fault-free run: {problem}"
                                for problem in run_problems(args, folder, elf, f"+apb_dump_at={dump_at}")]
        goldens[elf] = [line for line in read_lines(folder) if " commit " in line]

    # WORDS OF THE LOOP
    # One word holds a whole 32-bit instruction, the other only the second
    # parcel of one that starts two bytes before it.
    loop, body, seen = symbol_address(args, "loop"), [], 0
    for line in goldens[args.elf]:
        pc, instruction = (int(field.split("=")[1], 16) for field in line.split()[2:4])
        seen += pc == loop
        if seen == 1 and instruction & 3 == 3:
            body.append(pc)
    fetched = next(pc for pc in body if pc % 4 == 0)
    crossing = next(pc + 2 for pc in body if pc % 4 == 2)

    for name, elf, address, upset, dump_at in (("fetched_word", args.elf, fetched, args.upset_at, fetch_dump),
                                               ("second_parcel", args.elf, crossing, args.upset_at, fetch_dump),
                                               ("walked_word", args.spin, args.walked, args.spin_upset_at, walk_dump)):
        word = (address - ITCM_BASE) // 4
        folder = os.path.join(args.out, name)
        problems = run_problems(args, folder, elf, f"+apb_dump_at={dump_at}",
                                upsets=double(upset, TCM_PATH.format("i", word >> 11, word & 0x7FF), (3, 20)))
        found, first = itcm_fatal_problems(folder, goldens[elf], address, upset, args.mtval)
        tally(name, golden_problems[elf] + problems + found,
              f"ITCM word 0x{address:08x} with two bad bits after edge {upset}" +
              (f", reported by unit {first[1]} at edge {first[0]}" if first else ""))
    if args.mtval:
        return

    # PLANTED CONTROL
    # The bad word is shown as committed again, as if it had executed.
    def commit_bad_word(lines):
        good = next(line for line in goldens[args.elf] if f"pc=0x{fetched:08x} " in line)
        last = max(index for index, line in enumerate(lines) if " commit " in line)
        at = int(lines[last].split()[0]) + 1
        lines.insert(last + 1, f"{at} commit" + good.split(" commit", 1)[1])
        return lines, f"commit of 0x{fetched:08x} added at edge {at}"

    control(args, tally, "bad-commit", os.path.join(args.out, "fetched_word"), commit_bad_word,
            lambda folder: itcm_fatal_problems(folder, goldens[args.elf], fetched, args.upset_at, False)[0])


# ROLLBACKS

def rollback_full_problems(folder, golden, device_pc):
    events = folder_events(folder)
    rollbacks = [(cycle, int(item["pc"], 16)) for cycle, kind, item in events if kind == "rollback"]
    if len(rollbacks) != 1:
        return [f"{len(rollbacks)} rollbacks, expected 1"]
    rollback, target = rollbacks[0]
    problems = [] if target == device_pc + 4 else [f"rollback to 0x{target:08x}, expected the device load's interval"]

    # STATE AT THE ROLLBACK
    # Nothing drains while the device read is on the bus, so every store
    # committed behind the device load is still held.
    load = first_commit(events, device_pc)
    reads = [cycle for cycle, kind, item in events
             if kind == "axi" and item["ch"] == "ar" and int(item["addr"], 16) >= AXI_DEVICE_BASE]
    answers = [cycle for cycle, kind, item in events if kind == "axi" and item["ch"] == "r"]
    if not reads or reads[0] >= rollback or not any(answer > rollback for answer in answers):
        problems.append(f"no device read outstanding at the rollback at edge {rollback}")
    held = {int(item["addr"], 16) for cycle, kind, item in events
            if kind == "commit" and "addr" in item and load < cycle < rollback}
    issued = {int(item["addr"], 16) for cycle, kind, item in events
              if kind == "axi" and item["ch"] == "aw" and cycle < rollback}
    if len(held) != STORE_BUFFER_ENTRIES or issued & held:
        problems.append(f"{len(held)} stores committed behind the device load, {len(issued & held)} of them on AXI "
                        f"before the rollback, expected a full buffer of {STORE_BUFFER_ENTRIES}")

    # REPLAY AND BUS
    def after(lines, start):
        return [line.split(" ", 1)[1] for line in lines if " commit " in line and int(line.split()[0]) > start]

    lines = read_lines(folder)
    golden_load = next(int(line.split()[0]) for line in golden if f" commit pc=0x{device_pc:08x} " in line)
    if after(lines, rollback) != after(golden, golden_load):
        problems.append("the commits after the rollback differ from the fault-free run after the device load")
    for channel in ("aw", "w", "ar"):
        seen, expected = ([line.split(" ", 2)[2] for line in source if f" axi ch={channel} " in line]
                          for source in (lines, golden))
        if seen != expected:
            problems.append(f"AXI {channel} transfers differ from the fault-free run ({len(seen)} against "
                            f"{len(expected)})")
    return problems


def rollback_full(args, tally):
    golden_folder = fault_free(args, tally, "rollback-full")
    if not golden_folder:
        return
    golden = read_lines(golden_folder)
    device_pc = symbol_address(args, "device_read")
    upset = first_commit(folder_events(golden_folder), device_pc) + 2
    folder = os.path.join(args.out, "upsets")
    problems = run_problems(args, folder, upsets=double(upset, REGFILE.format(24)))
    problems += model_problems(args.elf, folder) + rollback_full_problems(folder, golden, device_pc)
    tally("rollback-full", problems, f"x24 with two bad bits after edge {upset}, rollback with the device "
          f"read outstanding and {STORE_BUFFER_ENTRIES} stores held")

    # PLANTED CONTROL
    def write_held_store(lines):
        at = next(index for index, line in enumerate(lines) if " rollback " in line)
        cycle = lines[at].split()[0]
        store = next(line for line in lines[:at] if " commit " in line and " addr=0x4" in line)
        address, data = store.split("addr=")[1].split()[0], store.split("data=")[1].split()[0]
        lines[at:at] = [f"{cycle} axi ch=aw addr={address} size=2 prot=1\n", f"{cycle} axi ch=w data={data} strb=0xf\n"]
        return lines, f"held store to {address} written before the rollback"

    control(args, tally, "discarded-store", folder, write_held_store,
            lambda folder: rollback_full_problems(folder, golden, device_pc))


# ROLLBACK WINDOWS
# rollback_window.S runs under one fixed AXI latency per run, so its device
# accesses repeat from run to run of a seed. Each of them must appear exactly
# once: two FIFO reads, the SCRATCH store and its read-back, the ACCESS_COUNT
# read and TOHOST.
FIFO, SCRATCH, ACCESS_COUNT = AXI_DEVICE_BASE + 0x10, AXI_DEVICE_BASE + 0x14, AXI_DEVICE_BASE + 0x18
WINDOW_DEVICE_ACCESSES = {("ar", FIFO): 2, ("aw", SCRATCH): 1, ("ar", SCRATCH): 1, ("ar", ACCESS_COUNT): 1,
                          ("aw", TOHOST): 1}
SECOND_FIFO_VALUE = 0x10000001 + 0x01010101
BEFORE_STORE = (18, 19, 20, 21)  # s2 to s5, read in program order before the device store
STORE_DATA = 7  # t2, read only by the device store
AFTER_STORE = (22, 24, 25, 26, 27, 13, 14, 15)  # s6, s8 to s11, a3 to a5, read after it
WAITING_DATA = 8  # s0, read only by the store that waits in W behind the full buffer
BANK_CHECK_DATA = 4  # tp, read only at bank_check
BANK_CHECK_UPSET = 40  # cycles from the replay's first commit to the upset of tp
DEVICE_LOAD_RD = 12  # a2
JOURNAL_SLOTS, RETURN_PROBE_LATENCY = 8, 16

# Checkpoint specification, "Journal and drain": the device store closes its
# interval into an empty journal, so its end entry is decoded in the next
# cycle and sits in the slot in the cycle after. "A closed interval commits in
# the cycle its clean end entry is in the slot", and a request in the decode
# cycle drops it. An entry written in cycle w is first present in w+1 and,
# written into an empty journal with an error, rolls back in w+2. Any other
# journal error rolls back 1 to 8 cycles after it is first present.
# "Rollback and restore": the rollback starts in the cycle W requests it, the
# copy takes 33 cycles with the rollback cycle, decode issues in the last of
# them and a plain instruction commits three stages later.
END_MARKER_DECODE, END_MARKER_SLOT = 1, 2
REQUEST_TO_ROLLBACK, JOURNAL_TO_ROLLBACK = 0, 2
JOURNAL_LATENCY = range(1, 9)

# "Device loads": a filled device load entry is decoded in the cycle after
# devret at the earliest and applied, with its bank write, in the cycle
# after that. The decode stage waits at that entry, so no later.
BANK_WRITE_AFTER_DEVRET = 2
RESTORE_CYCLES, DECODE_TO_COMMIT = 33, 3
FIRST_COMMIT = RESTORE_CYCLES + DECODE_TO_COMMIT
RESTORE_LIMIT = 128


def window_problems(folder, elf, rollbacks=1):
    """Spike on the edited stream, the model, the number of rollbacks and every device access exactly once"""
    result = checks.check(folder, elf, spike=True, model=os.environ.get("GS_REF_MODEL"))
    events = events_of(folder)
    problems = list(result["problems"])
    if result["rollbacks"] != rollbacks:
        problems.append(f"{result['rollbacks']} rollbacks, expected {rollbacks}")
    seen = collections.Counter((e["ch"], int(e["addr"], 16)) for e in events if e["kind"] == "axi"
                               and e["ch"] in ("ar", "aw") and int(e["addr"], 16) >= AXI_DEVICE_BASE)
    for key in sorted(set(seen) | set(WINDOW_DEVICE_ACCESSES)):
        if seen[key] != WINDOW_DEVICE_ACCESSES.get(key, 0):
            problems.append(f"{seen[key]} {key[0]} handshakes to 0x{key[1]:08x}, expected "
                            f"{WINDOW_DEVICE_ACCESSES.get(key, 0)}")
    if result["duplicated_device"]:
        problems.append(f"reference model: {result['duplicated_device']} device accesses duplicated")
    return result, events, problems


def window_runs(args, cases, rollbacks=1):
    """Runs of (name, upsets, latency[, seed]) side by side, each with its result, events and problems"""
    def one(case):
        name, upsets, latency, seed = (*case, args.seed)[:4]
        folder = os.path.join(args.out, name)
        harness(args, folder, upsets=upsets, seed=seed, latency=latency)
        return (folder, *window_problems(folder, args.elf, rollbacks))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        return list(pool.map(one, cases))


def windowed(function):
    """The test after a checked fault-free run, given the program's symbols and the commits of that run"""
    def test(args, tally):
        folder = os.path.join(args.out, "fault_free")
        run = harness(args, folder, checked=True)
        if run.status != 0:
            print("\n".join(run.text))
            return tally("fault-free run", ["run failed"], f"seed {args.seed}, latency {args.latency}")
        function(args, tally, symbols(args.nm, args.elf), [e for e in events_of(folder) if e["kind"] == "commit"])
    return test


def commits_between(commits, first, last):
    return [e for e in commits if first <= int(e["pc"], 16) < last]


def rollback_of(events):
    return next(((e["cycle"], int(e["pc"], 16)) for e in events if e["kind"] == "rollback"), (None, None))


def journal_positions(args, tally, label, commits):
    stream = commits_between(commits, label["journal_stream"], label["device_fill"])
    fill = commits_between(commits, label["device_fill"], label["readers_before"])
    after_load = int(fill[1]["pc"], 16)
    store = next(e["cycle"] for e in commits if int(e["pc"], 16) == label["device_store"])

    # A commit writes its entry at its own edge, and an upset listed one
    # cycle earlier goes into the next entry written, right after that edge.
    cases = [(f"stream_{i}", double(stream[4 + i]["cycle"] - 1, JOURNAL), args.latency) for i in range(JOURNAL_SLOTS)]
    cases += [(f"behind_device_load_{k}", double(fill[k]["cycle"] - 1, JOURNAL), args.latency)
              for k in range(1, JOURNAL_SLOTS)]
    cases.append(("end_marker", double(store - 1, JOURNAL), args.latency))

    # Entries that drain in the cycles around the device store's end marker
    at = next(i for i, e in enumerate(commits) if e["cycle"] == store)
    cases += [(f"around_end_marker_{j:+d}", double(commits[at + j]["cycle"] - 1, JOURNAL), args.latency)
              for j in (-2, -1, 1, 2, 3)]
    runs = window_runs(args, cases)
    slots, behind = set(), {}
    for folder, result, events, problems in runs:
        name = os.path.basename(folder)
        injected = [e for e in events if e["kind"] == "inject"]
        slot = int(injected[0]["path"].split("[")[-1].rstrip("]")) if injected else None
        rollback, target = rollback_of(events)
        if name.startswith("stream") and rollback is not None and injected:
            slots.add(slot)
            if rollback - injected[0]["cycle"] != JOURNAL_TO_ROLLBACK:
                problems.append(f"rollback {rollback - injected[0]['cycle']} cycles after the upset edge, expected "
                                f"{JOURNAL_TO_ROLLBACK}")

        # The error is first present in the cycle after the upset edge
        if name.startswith(("end_marker", "around")) and rollback is not None and injected and \
                rollback - injected[0]["cycle"] - 1 not in JOURNAL_LATENCY:
            problems.append(f"rollback {rollback - injected[0]['cycle'] - 1} cycles after the error is first "
                            f"present, expected {JOURNAL_LATENCY.start} to {JOURNAL_LATENCY.stop - 1}")
        if name.startswith("behind"):
            returned = next((e["cycle"] for e in events if e["kind"] == "devret"), None)
            behind[name] = slot
            if not injected or returned is None or injected[0]["cycle"] >= returned:
                problems.append("upset not placed behind the device load slot before its data returned")
            if target is not None and target != after_load:
                problems.append(f"rollback to 0x{target:08x}, expected the device load's interval at "
                                f"0x{after_load:08x}")
        where = f"slot {slot}, rollback at {rollback} to 0x{target:08x}" if rollback else f"slot {slot}, no rollback"
        if rollback and injected:
            where += f", {rollback - injected[0]['cycle']} cycles after the upset edge"
        tally(f"journal-{name}", problems, where)
    tally("journal-slots-at-head", [f"slots {sorted(set(range(JOURNAL_SLOTS)) - slots)} never hit at the head"]
          if slots != set(range(JOURNAL_SLOTS)) else [], f"slots {sorted(slots)}")
    tally("journal-positions-behind", [] if len(set(behind.values())) == JOURNAL_SLOTS - 1 else
          [f"behind the device load slot only slots {sorted(set(behind.values()))}"],
          f"{len(set(behind.values()))} positions behind the device load slot")

    # PLANTED CONTROL
    def drop_upsets(lines):
        return [line for line in lines if " inject " not in line], "journal upsets removed from the record"

    control(args, tally, "rollback-without-upset", os.path.join(args.out, "stream_0"), drop_upsets,
            lambda folder: model_problems(args.elf, folder))


def reader_cases(args, label, commits, slot_offsets=None):
    """The device store's commit cycle and one case a reader of the window, for the readers whose rollback at W
    falls at the given offsets from the cycle the end entry is in the slot"""
    store = next(e["cycle"] for e in commits if int(e["pc"], 16) == label["device_store"])
    readers = commits_between(commits, label["readers_before"], label["readers_after"] + 2 * len(AFTER_STORE))
    registers = BEFORE_STORE + (STORE_DATA,) + AFTER_STORE
    if len(readers) != len(registers):
        return store, [], [f"{len(readers)} reader commits, expected {len(registers)}"]

    # The register is upset well before its only reader reads it in decode
    cases = [(reader, (f"x{register}_at_{reader['cycle'] - store:+d}",
                       double(reader["cycle"] - 8, REGFILE.format(register)), args.latency))
             for register, reader in zip(registers, readers)
             if slot_offsets is None or reader["cycle"] - store - END_MARKER_SLOT in slot_offsets]
    return store, cases, []


def device_store_replayed(events, label, rollback):
    return any(e["kind"] == "commit" and int(e["pc"], 16) == label["device_store"] and e["cycle"] > rollback
               for e in events)


def end_marker(args, tally, label, commits):
    store, cases, problems = reader_cases(args, label, commits)
    if problems:
        return tally("end-marker readers", problems, "")
    offsets = set()
    for (folder, result, events, problems), (reader, _) in zip(window_runs(args, [c for _, c in cases]), cases):
        rollback, target = rollback_of(events)
        if rollback is not None and rollback != reader["cycle"] + REQUEST_TO_ROLLBACK:
            problems.append(f"rollback at {rollback}, expected {REQUEST_TO_ROLLBACK} cycles after the reader reaches W "
                            f"in {reader['cycle']}")
        if rollback is not None:
            offsets.add(rollback - store - END_MARKER_SLOT)
        replayed = rollback is not None and device_store_replayed(events, label, rollback)
        tally(f"end-marker-{os.path.basename(folder)}", problems,
              f"rollback {rollback - store - END_MARKER_SLOT:+d} from the end entry in the slot, to 0x{target:08x}, "
              f"device store {'replayed' if replayed else 'released'}" if rollback else "no rollback")
    # From two cycles before the decode of the end entry to three after the slot
    wanted = set(range(END_MARKER_DECODE - END_MARKER_SLOT - 2, 4))
    missing = sorted(wanted - offsets)
    tally("end-marker-window", [f"no rollback at {missing} from the slot cycle"] if missing else [],
          f"offsets from the slot cycle {sorted(offsets)}")

    # PLANTED CONTROL
    def store_twice(lines):
        at = next(i for i, line in enumerate(lines) if f" axi ch=aw addr=0x{SCRATCH:08x} " in line)
        beat = next(i for i in range(at, len(lines)) if " axi ch=w " in lines[i])
        return lines[:beat + 1] + [lines[at], lines[beat]] + lines[beat + 1:], "device store written twice on AXI"

    source = os.path.join(args.out, cases[len(BEFORE_STORE) + 2][1][0])
    control(args, tally, "device-store-twice", source, store_twice,
            lambda folder: window_problems(folder, args.elf)[2])


def end_marker_target(args, tally, label, commits):
    """Checkpoint specification, "Rollback and restore": a closed interval commits in the cycle its clean end entry
    is in the slot, so a rollback that W requests in that cycle or later takes it as the target and the device
    store's release stands. A request in the decode cycle or before drops the interval, so the store is replayed."""
    store, cases, problems = reader_cases(args, label, commits, range(END_MARKER_DECODE - END_MARKER_SLOT - 2, 4))
    if problems:
        return tally("end-marker-target readers", problems, "")

    def target_problems(folder):
        events = events_of(folder)
        rollback, target = rollback_of(events)
        if rollback is None:
            return ["no rollback"]
        committed = rollback >= store + END_MARKER_SLOT
        replayed = device_store_replayed(events, label, rollback)
        problems = []
        if committed != (target > label["device_store"]):
            problems.append(f"rollback to 0x{target:08x}, expected a target {'after' if committed else 'before'} "
                            f"the device store at 0x{label['device_store']:08x}")
        if committed == replayed:
            problems.append(f"device store {'replayed' if replayed else 'released'}, expected "
                            f"{'released' if committed else 'replayed'}")
        return problems

    for folder, result, events, problems in window_runs(args, [c for _, c in cases]):
        rollback, target = rollback_of(events)
        problems += target_problems(folder)
        tally(f"end-marker-target-{os.path.basename(folder)}", problems,
              f"rollback {rollback - store - END_MARKER_SLOT:+d} from the end entry in the slot, to 0x{target:08x}"
              if rollback else "no rollback")

    # PLANTED CONTROL
    def drop_replay(lines):
        at = next(i for i, line in enumerate(lines) if " rollback " in line)
        replay = next(i for i in range(at, len(lines)) if f" commit pc=0x{label['device_store']:08x} " in lines[i])
        return lines[:replay] + lines[replay + 1:], "replayed device store removed, as if its release stood"

    control(args, tally, "store-released-before-decode", os.path.join(args.out, cases[0][1][0]), drop_replay,
            target_problems)


def return_value_problems(events, return_use):
    """The first commit of return_use after the rollback must hold the returned device value"""
    rollback, _ = rollback_of(events)
    use = next((e for e in events if e["kind"] == "commit" and int(e["pc"], 16) == return_use
                and rollback is not None and e["cycle"] > rollback), None)
    if use is None:
        return ["no commit of the device load's reader after the rollback"]
    if int(use["data"], 16) != SECOND_FIFO_VALUE:
        return [f"reader of x{DEVICE_LOAD_RD} after the restore got {use['data']}, expected "
                f"0x{SECOND_FIFO_VALUE:08x}"]
    return []


def device_return(args, tally, label, commits):
    # s0 is upset before any AXI traffic, so the upset cycle holds at every latency
    upset = double(commits_between(commits, label["journal_stream"], label["device_fill"])[0]["cycle"],
                   REGFILE.format(WAITING_DATA))

    def timing(events):
        """rollback, return handshake and devret cycles of the second FIFO read"""
        fifo = [i for i, e in enumerate([e for e in events if e["kind"] == "axi" and e["ch"] == "ar"])
                if int(e["addr"], 16) == FIFO]
        answers = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "r"]
        returned = answers[fifo[1]] if len(fifo) > 1 and len(answers) > fifo[1] else None
        written = next((e["cycle"] for e in events if e["kind"] == "devret" and int(e["rd"]) == DEVICE_LOAD_RD), None)
        return rollback_of(events)[0], returned, written

    probe = window_runs(args, [("probe", upset, f"{RETURN_PROBE_LATENCY}:{RETURN_PROBE_LATENCY}")])[0]
    rollback, returned, written = timing(probe[2])
    if None in (rollback, returned, written):
        return tally("device-return probe", probe[3] + ["no rollback, device return or devret"], "")

    # The rollback moves about one cycle earlier against the return for every
    # cycle of latency, but the slave's backpressure moves the return by up
    # to two more, so the latencies reach three cycles past the window on
    # either side and each runs on four seeds.
    last = written - returned + BANK_WRITE_AFTER_DEVRET
    latencies = sorted({RETURN_PROBE_LATENCY + (rollback - returned) - d for d in range(-3, last + 4)})
    # A second rollback, well after the replay, restores the load's register
    # from the bank.
    upset += double(rollback + FIRST_COMMIT + BANK_CHECK_UPSET, REGFILE.format(BANK_CHECK_DATA))
    cases = [(f"{seed}_latency_{latency}", upset, f"{latency}:{latency}", seed)
             for seed in [args.seed] + [f"{args.seed}-{n}" for n in ("second", "third", "fourth")]
             for latency in latencies if latency > 0]
    after_load = next(int(e["pc"], 16) for e in commits if int(e["pc"], 16) > label["device_return"])
    covered = set()
    for folder, result, events, problems in window_runs(args, cases, rollbacks=2):
        rollback, returned, written = timing(events)
        problems += return_value_problems(events, label["return_use"])
        second = [int(e["pc"], 16) for e in events if e["kind"] == "rollback"][1:]
        if second and second[0] <= label["return_use"]:
            problems.append(f"second rollback to 0x{second[0]:08x}, not past the device load's reader")
        if None in (rollback, returned, written):
            tally(f"device-return-{os.path.basename(folder)}", problems + ["no rollback or device return"], "")
            continue
        offset, window_end = rollback - returned, written - returned + BANK_WRITE_AFTER_DEVRET
        if 0 <= offset <= window_end:
            covered.add(offset)
            problems += full_buffer_problems(events, label["device_return"], rollback)
            target = rollback_of(events)[1]
            if target != after_load:
                problems.append(f"rollback to 0x{target:08x}, expected the device load's interval at "
                                f"0x{after_load:08x}")
        tally(f"device-return-{os.path.basename(folder)}", problems,
              f"rollback {offset:+d} from the return, devret {written - returned:+d}")
    wanted = set(range(0, last + 1))
    tally("device-return-window", [f"no rollback at {sorted(wanted - covered)} from the return"]
          if wanted - covered else [], f"offsets in the window {sorted(covered)}, bank write at {last:+d}")

    # PLANTED CONTROL
    def stale_value(lines):
        at = max(i for i, line in enumerate(lines) if f" commit pc=0x{label['return_use']:08x} " in line)
        data = lines[at].split(" data=")[1].split()[0]
        lines[at] = lines[at].replace(f" data={data}", f" data=0x{int(data, 16) ^ 0x100:08x}")
        return lines, "reader of the device load after the restore sees a stale value"

    source = next((os.path.join(args.out, case[0]) for case in cases), None)
    if source:
        control(args, tally, "stale-return-value", source, stale_value,
                lambda folder: return_value_problems(events_of(folder), label["return_use"]))


def full_buffer_problems(events, device_pc, rollback):
    load = next(e["cycle"] for e in events if e["kind"] == "commit" and int(e["pc"], 16) == device_pc)
    held = {int(e["addr"], 16) for e in events if e["kind"] == "commit" and "addr" in e and load < e["cycle"] < rollback
            and AXI_MEMORY_BASE <= int(e["addr"], 16) < AXI_DEVICE_BASE}
    issued = {int(e["addr"], 16) for e in events if e["kind"] == "axi" and e["ch"] == "aw" and e["cycle"] < rollback}
    if len(held) != STORE_BUFFER_ENTRIES or held & issued:
        return [f"{len(held)} stores held at the rollback, {len(held & issued)} already on AXI, expected a full "
                f"buffer of {STORE_BUFFER_ENTRIES}"]
    return []


def restore_time(args, tally, label, commits):
    stream = commits_between(commits, label["journal_stream"], label["device_fill"])
    fill = commits_between(commits, label["device_fill"], label["readers_before"])
    store = next(e for e in commits if int(e["pc"], 16) == label["device_store"])
    before = commits_between(commits, label["readers_before"], label["device_store"])[-1]
    after = commits_between(commits, label["readers_after"], label["readers_after"] + 4)
    cases = [("journal_head", double(stream[6]["cycle"] - 1, JOURNAL), args.latency),
             ("journal_end_marker", double(store["cycle"] - 1, JOURNAL), args.latency),
             ("journal_behind_device_load", double(fill[3]["cycle"] - 1, JOURNAL), args.latency),
             ("regfile_before_store", double(before["cycle"] - 8, REGFILE.format(BEFORE_STORE[-1])), args.latency),
             ("regfile_device_store", double(store["cycle"] - 8, REGFILE.format(STORE_DATA)), args.latency),
             ("regfile_end_decode", double(after[0]["cycle"] - 8, REGFILE.format(AFTER_STORE[0])), args.latency),
             ("regfile_end_slot", double(after[1]["cycle"] - 8, REGFILE.format(AFTER_STORE[1])), args.latency),
             ("device_load_kept", double(stream[0]["cycle"], REGFILE.format(WAITING_DATA)),
              f"{RETURN_PROBE_LATENCY}:{RETURN_PROBE_LATENCY}")]
    times = set()
    for folder, result, events, problems in window_runs(args, cases):
        samples = result["restore"]
        times.update(samples)
        if not samples:
            problems.append("no plain first commit after the rollback")
        problems += [f"first commit {s} cycles after the rollback, expected {FIRST_COMMIT}" for s in samples
                     if s != FIRST_COMMIT]

        # Both journal entries go into an empty journal
        injected, rollback = next((e["cycle"] for e in events if e["kind"] == "inject"), None), rollback_of(events)[0]
        if folder.endswith(("journal_head", "journal_end_marker")) and None not in (injected, rollback) and \
                rollback - injected != JOURNAL_TO_ROLLBACK:
            problems.append(f"rollback {rollback - injected} cycles after the journal upset edge, expected "
                            f"{JOURNAL_TO_ROLLBACK}")
        tally(f"restore-{os.path.basename(folder)}", problems, f"first commit {samples} cycles after the rollback")
    tally("restore-time", [] if times == {FIRST_COMMIT} and max(times) <= RESTORE_LIMIT else
          [f"first commits {sorted(times)} cycles after the rollback, expected {FIRST_COMMIT} in every case, limit "
           f"{RESTORE_LIMIT}"], f"{sorted(times)}")

    # PLANTED CONTROL
    def early_rollback(lines):
        at = next(i for i, line in enumerate(lines) if " rollback " in line)
        cycle = int(lines[at].split()[0])
        lines[at] = lines[at].replace(f"{cycle} ", f"{cycle - 1} ", 1)
        return lines, "rollback moved one cycle before the first commit's restore"

    control(args, tally, "restore-one-longer", os.path.join(args.out, "journal_head"), early_rollback,
            lambda folder: [s for s in checks.check(folder, args.elf)["restore"] if s != FIRST_COMMIT])


# An interval closes at its 64th commit, at a PMP write and around a device
# load, and is committed one or two cycles later, when its end marker drains
# (checkpoint specification).
INTERVAL_COMMITS, RELEASE_LAG = 64, 3


def is_pmp_write(instruction):
    return instruction & 0x7F == 0x73 and (instruction >> 12) & 3 != 0 and 0x3A0 <= instruction >> 20 <= 0x3BF


def interval_starts(block):
    """Commit numbers of the block at which an interval starts, by the closing rules alone."""
    starts, count = [0], 0
    for number, (_, instruction, device) in enumerate(block):
        if device and count:
            starts.append(number)
            count = 0
        count += 1
        if count == INTERVAL_COMMITS or device or is_pmp_write(instruction):
            starts.append(number + 1)
            count = 0
    return starts


def interval_problems(folder, block, device_pc):
    events = folder_events(folder)
    pcs = [pc for pc, _, _ in block]
    rollbacks = [(cycle, int(item["pc"], 16)) for cycle, kind, item in events if kind == "rollback"]
    if len(rollbacks) != 1 or rollbacks[0][1] not in pcs:
        return [f"rollbacks {rollbacks}, expected one into the block"], None
    rollback, target = rollbacks[0]
    load = first_commit(events, device_pc)
    done = sum(1 for cycle, kind, _ in events if kind == "commit" and load < cycle < rollback)
    kept = pcs.index(target)
    starts = [start for start in interval_starts(block) if start <= done]
    allowed = [start for start in starts if start == starts[-1] or done - starts[starts.index(start) + 1] < RELEASE_LAG]
    if kept not in allowed[-2:]:
        return [f"rollback after {done} commits of the block returns to commit {kept}, expected the interval start "
                f"{allowed[-1]}"], (done, kept)
    return [], (done, kept)


def intervals(args, tally):
    golden_folder = fault_free(args, tally, "intervals")
    if not golden_folder:
        return
    device_pc = symbol_address(args, "device_read")
    golden = folder_events(golden_folder)
    load = first_commit(golden, device_pc)
    block = [(int(item["pc"], 16), int(item["instr"], 16), "devload" in item)
             for cycle, kind, item in golden if kind == "commit" and cycle > load]
    for delay in args.delays:
        folder = os.path.join(args.out, f"delay_{delay}")
        problems = run_problems(args, folder, upsets=double(load + delay, REGFILE.format(24)))
        found, counts = interval_problems(folder, block, device_pc)
        problems += model_problems(args.elf, folder) + found
        tally(f"interval-{delay}", problems, f"x24 with two bad bits {delay} cycles after the device load" +
              (f", rollback after {counts[0]} commits to commit {counts[1]}" if counts else ""))

    # PLANTED CONTROL
    def move_target(lines):
        at = next(index for index, line in enumerate(lines) if " rollback " in line)
        target = int(lines[at].split("pc=")[1], 16)
        moved = block[[pc for pc, _, _ in block].index(target) + 1][0]
        lines[at] = lines[at].replace(f"pc=0x{target:08x}", f"pc=0x{moved:08x}")
        return lines, f"rollback target moved to 0x{moved:08x}"

    control(args, tally, "off-boundary", os.path.join(args.out, f"delay_{args.delays[-1]}"), move_target,
            lambda folder: interval_problems(folder, block, device_pc)[0])


# LOG OVERFLOW

# One voted register per unit, in unit order (safety manager specification, error intake)
UNIT_REGISTERS = ["gs_subsystem.u_core.u_frontend.u_btb.g_entry[0].u_entry_q",
                  "gs_subsystem.u_core.u_decode.u_pkt_q",
                  "gs_subsystem.u_core.u_execute.u_div.u_count_q",
                  "gs_subsystem.u_core.u_lsu.u_bus.u_axi_master.u_rd_ptrs_q",
                  "gs_subsystem.u_core.u_writeback.u_arch_pc_q",
                  "gs_subsystem.u_core.u_checkpoint.u_dev_rd_q",
                  "gs_subsystem.u_scrubber.u_dtcm_lane.u_event_q",
                  "gs_subsystem.u_timebase.g_channel[0].u_channel.g_slot[0].u_entry_q",
                  "gs_subsystem.u_safety.u_apb.u_answer_q"]


def log_overflow_problems(folder, upsets):
    events = folder_events(folder)
    applied = [(cycle, item["path"]) for cycle, kind, item in events if kind == "inject"]
    problems = [] if applied == [(cycle, path) for cycle, path, _, _ in upsets] else \
        [f"{len(applied)} upsets applied of {len(upsets)}"]
    values, _ = dump_values(folder)
    units = [UNIT_REGISTERS.index(path) for _, path, _, _ in upsets]
    expected = {(f"COUNTER_{unit}_{error_class}", None): units.count(unit) if error_class == CORRECTED else 0
                for unit in range(len(UNITS)) for error_class in range(len(CLASSES))}
    expected[("LOG_LOST", None)] = max(0, len(units) - LOG_DEPTH)
    expected[("LOG_COUNT", None)] = min(len(units), LOG_DEPTH)

    # ENTRIES IN ARRIVAL ORDER
    # An upset after edge n raises its flag in the cycle that starts at edge
    # n + 1, and TB is zero in the first cycle with rst_ni high.
    release = release_edge(events)
    for entry, ((cycle, _, _, _), unit) in enumerate(zip(upsets[:LOG_DEPTH], units)):
        expected[("LOG_INFO", str(entry))] = LOG_VALID | CORRECTED << 8 | unit
        expected[("LOG_STAMP_LO", str(entry))] = cycle + 1 - release
        expected[("LOG_STAMP_HI", str(entry))] = 0
    return problems + [f"{name}{' entry ' + entry if entry else ''} reads {values.get((name, entry))}, expected {value}"
                       for (name, entry), value in expected.items() if values.get((name, entry)) != value]


def log_overflow(args, tally):
    upsets = [(args.start + args.spacing * index, UNIT_REGISTERS[index % len(UNIT_REGISTERS)], "abc"[index % 3], 0)
              for index in range(args.upsets)]
    folder = os.path.join(args.out, "log_overflow")
    problems = run_problems(args, folder, None, f"+apb_dump_at={upsets[-1][0] + 200}", upsets=upsets)
    tally("log-overflow", problems + log_overflow_problems(folder, upsets),
          f"{len(upsets)} replica upsets, one unit after the other, {min(len(upsets), LOG_DEPTH)} logged")

    # PLANTED CONTROL
    def lower_loss(lines):
        for index, line in enumerate(lines):
            if "reg=LOG_LOST" in line:
                lost = int(line.split("data=")[1].split()[0], 16)
                lines[index] = line.replace(f"data=0x{lost:08x}", f"data=0x{max(lost - 1, 0):08x}")
        return lines, "LOG_LOST lowered by one in the dump"

    control(args, tally, "uncounted-loss", folder, lower_loss, lambda folder: log_overflow_problems(folder, upsets),
            "apb_dump.log")


# WINDOW RACE TEST

# A fault in cycle p of the kick that completes at edge p raises fatal_o from
# p + 1 (safety manager specification), and a transfer started at edge e sets
# up in the cycle ending at e + 1 and is first in its access phase at e + 2.
KICK_TO_FATAL = 3
# The journal holds 8 entries and drains one a cycle through a decode and an
# apply stage, so the closed interval is released at most 10 cycles after the
# last commit. Its last drain frees its entry in the next cycle, and we allow
# one more for the idle flag.
RACE_JOURNAL_ENTRIES = 8
RACE_IDLE_BOUND = RACE_JOURNAL_ENTRIES + 2 + 2
# The core is drained in a cycle when core_quiet is high in it and in the
# cycle before, and core_run is low in it
QUIET_CYCLES, STOPPED_CYCLES = 2, 1
# With D never held, the front end is empty at most eight cycles after its
# last ITCM request, and a wfi loaded into D then reaches W three cycles later
FETCH_TO_W = 8 + 3
RACE_PROBES_BEFORE, RACE_PROBES_AFTER = 4, 150  # write and read pairs before and after the kick
RACE_LATE = 2000  # edges from the kick to the final write and reads
RACE_PROBE_CYCLES = 20000
RACE_PROBE_STALL = 500  # cycles without a commit at the end of a probe run that show its core stalled
RACE_VALUE, RACE_FINAL = 0xC0DE0000, 0xF17A1000
RACE_WORDS = (199, 200, 201)
# Nap programs and where their sweep must find the wfi at the fatal error
NAP_PATTERNS = (("nap", ("in W", "in flight")), ("nap_wake", ("in W", "in flight")),
                ("nap_wake_early", ("in W", "in flight")), ("nap_trap", ("flushed by the trap",)),
                ("nap_trap_late", ("in W", "in flight")))
NAP_OFFSETS = range(5, 19)  # fatal_o edges from the first commit of the line request
WFI = 0x10500073
WRITE_TEST_WORDS = (192, 193, 194)
WRITE_TEST_KICKS = (19471, 19473, 19475)  # the three failing runs of test-top-window-write
WRITE_TEST_START = 19477


class RaceCase:
    def __init__(self, name, elf, seed, latency, words, schedule, fatal, probe, upsets=(), silent=False,
                 side="d", initial=None, wfi=None):
        self.name, self.elf, self.seed, self.latency, self.words = name, elf, seed, latency, words
        self.schedule, self.fatal, self.upsets = schedule, fatal, list(upsets)
        self.probe = probe  # (edge, pc, instr) of every commit of the same run without the fatal error
        self.silent = silent  # an AXI write is never answered, so the window must stay closed
        self.side = side  # TCM of the raced words, "d" or "i"
        self.initial = initial or {}  # program word of each raced ITCM word
        self.wfi = wfi  # (pc of the swept wfi, end of the loop) in the nap programs


def race_train(words, edge, first, count, base=DTCM_WINDOW):
    # Window writes of the middle word from one edge on, back to back, each followed by a read of it
    address = base + 4 * words[1]
    train = []
    for number in range(first, first + count):
        train += [(edge, True, address, RACE_VALUE | number), (edge, False, address, 0)]
    return train


def race_late(words, edge, base=DTCM_WINDOW):
    # An unaligned write and read, which the open window must still refuse
    address = base + 4 * words[1]
    return [(edge, True, address, RACE_FINAL), (edge, True, address + 2, ~RACE_FINAL & 0xFFFFFFFF),
            (edge, False, address + 1, 0)] + [(edge, False, base + 4 * word, 0) for word in words]


def race_schedule(words, kick, start, gap, base=DTCM_WINDOW):
    # Probes before the kick must be refused, the kick sets fatal_o, and the
    # probes after it run on until well after the stores have drained
    return WATCHDOG_SETUP + race_train(words, start, 0, RACE_PROBES_BEFORE, base) + \
        [(kick, True, WDT_KICK, WDT_KEY)] + race_train(words, kick + gap, RACE_PROBES_BEFORE, RACE_PROBES_AFTER, base) + \
        race_late(words, kick + RACE_LATE, base)


def window_word(address):
    return ("i", (address - ITCM_WINDOW) // 4) if address < DTCM_WINDOW else ("d", (address - DTCM_WINDOW) // 4)


def race_run(args, case):
    folder = os.path.join(args.out, case.name)
    last = max(edge for edge, _, _, _ in case.schedule)
    # The end-of-run dump waits behind the listed transfers and ends the run after them
    options = [f"+seed={case.seed}", f"+axi_latency={case.latency}", f"+max_cycles={last + 4000}",
               f"+apb={write_schedule(folder + '.apb', case.schedule)}", f"+apb_dump_at={last + 1}", "+tcm_trace"]
    if case.upsets:
        options.append(f"+inject={write_upsets(folder, case.upsets)}")
    return run_harness(args.harness, folder, case.elf, *options)


def level_at(changes, edge):
    level = 0
    for cycle, value in changes:
        if cycle > edge:
            break
        level = value
    return level


def race_problems(folder, case):
    """Every window access against the drained rule of the load window, and
    every accepted one against the stores and commits of the core"""
    events = folder_events(folder)
    problems = [line for line in text_of(folder, "harness.out").splitlines() if line.startswith("FAIL cycle")]
    tcm = read_tcm(folder)
    control = tcm_control(tcm)
    idle = [(cycle, level) for cycle, name, level in control if name == "stores_idle"]
    run = [(cycle, level) for cycle, name, level in control if name == "core_run"]
    release = [(cycle, level) for cycle, name, level in control if name == "release_valid"]
    close = [(cycle, level) for cycle, name, level in control if name == "close_req"]
    port = [(int(parts[0]), parts[2], parts[3], int(parts[4])) for parts in tcm if parts[1] == "d"]
    ports = {"d": port, "i": [(int(parts[0]), parts[2], parts[3], int(parts[4])) for parts in tcm if parts[1] == "i"]}
    commits = [(cycle, item) for cycle, kind, item in events if kind == "commit"]
    rises = [cycle for cycle, kind, item in events if kind == "fatal" and item["level"] == "1"]
    facts = {}
    if len(rises) != 1:
        return problems + [f"fatal_o rose at {rises}, expected once"], "", facts
    fatal = rises[0]

    # TRANSFERS
    # The harness starts a listed transfer at its edge or at the completion of the one before
    done = [(cycle, item) for cycle, kind, item in events if kind == "apb"][:len(case.schedule)]
    if len(done) != len(case.schedule) or "status=dumped" not in events[-1][2]["text"]:
        return problems + [f"{len(done)} APB transfers completed, {len(case.schedule)} listed"], \
            f"fatal_o at {fatal}", facts
    transfers, previous = [], 0
    for (listed, write, address, data), (cycle, item) in zip(case.schedule, done):
        started = max(listed, previous)
        previous = cycle
        if int(item["addr"], 16) != address or (item["write"] == "1") != write:
            return problems + [f"APB completion at edge {cycle} is not the listed transfer to 0x{address:05x}"], \
                f"fatal_o at {fatal}", facts
        transfers.append((started, cycle, write, address, data, item))
    if case.fatal == "kick":
        kick = next(cycle for started, cycle, _, address, _, _ in transfers if address == WDT_KICK)
        if fatal != kick + 1:
            problems.append(f"fatal_o rose at edge {fatal}, the early kick completed at {kick}")

    # CORE STOPPED
    falls = [cycle for cycle, level in run if level == 0 and cycle > 8]
    if falls != [fatal] or run[-1][1]:
        problems.append(f"core_run fell at {falls} and ends at {run[-1][1]}, expected low from the fatal_o edge "
                        f"{fatal} on")
    fetches = [cycle for cycle, _ in tcm_fetches(tcm)]
    late_fetches = [cycle for cycle in fetches if cycle >= fatal]
    if late_fetches:
        problems.append(f"{len(late_fetches)} ITCM fetches with core_run low, the first at edge {late_fetches[0]}")
    woken = [cycle for cycle, item in commits if int(item["instr"], 16) == WFI and cycle >= fatal]
    if woken:
        problems.append(f"wfi committed at edge {woken[0]}, after the fatal error at {fatal}")

    # CORE ACTIVITY
    # core_quiet is not traced. It is low in a cycle in which W commits or
    # rolls back, or traps with an instruction in the pipeline, and
    # stores_idle is low while the core uses the DTCM, AXI or the device port.
    retired = [(cycle, kind) for cycle, kind, _ in events if kind in ("commit", "trap", "rollback")]
    moving = [cycle for cycle, owner, _, _ in port if owner == "core"] + \
        [cycle for cycle, kind, _ in events if kind in ("axi", "ldev", "ldevrsp")]
    requests = tcm_fetches(tcm)
    sizes = {int(pc, 16): 2 if int(instr, 16) & 3 != 3 else 4 for _, pc, instr in case.probe}

    def occupied(cycle, item):
        # A trap with W empty commits nothing and, with fetch stopped, only
        # flushes the pipeline (writeback specification, Interrupts and
        # Quiesce and controlled reset), so it leaves core_quiet of a stopped
        # core high (microarchitecture, stopping the core). The oldest
        # instruction in flight is the one at mepc. It can be there only if
        # every ITCM word it spans was requested after the word of the last
        # commit, which was requested at the earliest in the first request
        # of that word since the last trap, rollback or rise of core_run. Its
        # size comes from the run without the fatal error.
        earlier = [(edge, entry) for edge, entry in commits if edge < cycle]
        if cycle < fatal or level_at(run, cycle) or not earlier or \
                any(kind == "rollback" and earlier[-1][0] <= edge <= cycle for edge, kind in retired):
            return True
        last_edge, last = earlier[-1]
        restart = max([0] + [edge for edge, kind in retired if kind != "commit" and edge < last_edge] +
                      [edge for edge, level in run if level and edge < last_edge])
        last_word = (int(last["pc"], 16) - ITCM_BASE) // 4
        fetched = [edge for edge, word in requests if word == last_word and restart <= edge < last_edge]
        start = int(item["epc"], 16)
        spanned = {(start - ITCM_BASE) // 4, (start + sizes.get(start, 2) - 2 - ITCM_BASE) // 4}
        return not fetched or all(any(word == number and fetched[0] <= edge <= cycle for edge, word in requests)
                                  for number in spanned)

    killing = [cycle for cycle, kind, item in events if kind == "trap" and occupied(cycle, item)]
    busy = sorted({cycle for cycle, kind in retired if kind != "trap"} | set(killing) | set(moving))
    settled = idle[-1][0] if idle and idle[-1][1] else None  # stores_idle high from here on

    # A wfi is held in W only if it is the next instruction after the last
    # commit, and the ports do not show when it got there. Where the run
    # without the fatal error stalls after the same commit, the instruction
    # it waits on is not known and is taken as a wfi.
    held = False
    if retired and retired[-1][1] == "commit":
        count = len(commits)
        differ = [cycle for (cycle, item), (_, pc, _) in zip(commits, case.probe) if item["pc"] != pc]
        if differ or count > len(case.probe):
            problems.append(f"the commits differ from the run without the fatal error from edge {differ[:1]}")
            held = True
        elif count == len(case.probe):
            held = True
            if case.probe[-1][0] > RACE_PROBE_CYCLES - RACE_PROBE_STALL:
                problems.append(f"the run without the fatal error ends at commit {count}, before the next one")
        else:
            held = int(case.probe[count][2], 16) == WFI

    # WFI ON ITS WAY TO W
    # W raises close_req while a wfi waits there (microarchitecture,
    # checkpoints), so its first rise after the last commit is the arrival.
    # A wfi fetched before the fatal error reaches W unless a trap flushes it.
    arrival = next((cycle for cycle, level in close if level and commits and cycle >= commits[-1][0]), None) \
        if held else None
    traps = [cycle for cycle, kind, _ in events if kind == "trap"]
    if arrival is not None and fetches and arrival > max(fetches) + FETCH_TO_W:
        problems.append(f"the wfi reached W at edge {arrival}, after the last ITCM request at {max(fetches)} + "
                        f"{FETCH_TO_W}")
    facts["wfi"] = None
    if case.wfi is not None:
        pc, end = case.wfi
        word = (pc + 2 - ITCM_BASE) // 4  # the word that holds its second half
        fetched = [cycle for cycle, number in tcm_fetches(tcm) if number == word and cycle < fatal]
        woke = [cycle for cycle, item in commits if int(item["instr"], 16) == WFI]
        if woke and woke[0] < fatal:
            facts["wfi"] = "woken before the fatal error"
        elif [cycle for cycle in traps if cycle < fatal]:
            facts["wfi"] = "trapped before the fatal error"
        elif not fetched:
            facts["wfi"] = "not fetched"
        elif arrival is None:
            late_traps = [cycle for cycle in traps if cycle >= fatal]
            facts["wfi"] = f"flushed by the trap at edge {late_traps[0]}" if late_traps else "lost"
            if not late_traps:
                problems.append(f"the wfi fetched at edge {fetched[-1]} never reached W, and no trap flushed it")
        else:
            facts["wfi"] = "in W" if arrival <= fatal else f"in flight, in W at +{arrival - fatal}"
        behind = [cycle for cycle, item in commits if pc < int(item["pc"], 16) < end]
        if not woke and not traps and behind:
            problems.append(f"{len(behind)} commits behind the wfi, which never committed, the first at edge "
                            f"{behind[0]}")

    # OPENING BOUND
    # Drained at the latest once core_run is low, two cycles have passed
    # without a commit, rollback, port use or trap that finds an instruction
    # in flight, and stores_idle has been high for two. A wfi that may still
    # be on its way to W leaves the cycles up to its latest arrival
    # undecided. Once close_req shows it in W, it counts as quiet from its
    # second cycle there with core_run low.
    opens = None
    if settled is not None:
        opens = max(fatal + STOPPED_CYCLES - 1, busy[-1] + QUIET_CYCLES, settled + QUIET_CYCLES - 1)
    decided = opens
    parked = max(arrival, fatal) if arrival is not None else None  # first cycle in W with fetch stopped
    if opens is not None and arrival is not None:
        decided = max(opens, parked + QUIET_CYCLES)
    elif opens is not None and held:
        decided = max(opens, max(fetches) + FETCH_TO_W + QUIET_CYCLES)
    undecided = f", edges {opens} to {decided - 1} undecided because a wfi may still be on its way to W" \
        if opens is not None and decided > opens and arrival is None else ""
    undecided += f", the wfi in W from edge {arrival}" if arrival is not None else ""

    # REFUSALS
    # Refused in the first access cycle when the core is released without a
    # fatal error, not drained, or the address is unaligned
    window = [transfer for transfer in transfers if transfer[3] >= ITCM_WINDOW]
    accepted, facts["window"] = [], []
    for started, cycle, write, address, data, item in window:
        first = started + 2
        reasons = []
        if first < fatal:
            reasons.append("before the fatal error")
        stopped = range(first - STOPPED_CYCLES + 1, first + 1)
        if first >= fatal and any(level_at(run, edge) for edge in stopped):
            reasons.append(f"core_run high in edges {stopped[0]} to {first}")
        low = [edge for edge in range(first - QUIET_CYCLES + 1, first + 1) if not level_at(idle, edge)]
        if low:
            reasons.append(f"stores_idle low at {low}")
        active = [edge for edge in busy if first - QUIET_CYCLES < edge <= first]
        if active:
            reasons.append(f"commit, trap, rollback or port use at {active}")
        if address & 3:
            reasons.append("unaligned")
        if arrival is not None and first < parked + QUIET_CYCLES:
            reasons.append(f"the wfi parked in W only from edge {parked}")
        seen = item["slverr"] == "1"
        what = f"window {'write' if write else 'read'} of 0x{address:05x} in its first access cycle at edge {first}"
        if seen and cycle != first:
            problems.append(f"{what} refused at edge {cycle}, after its first access cycle")
        if not seen and reasons:
            problems.append(f"{what} accepted, expected refused: {', '.join(reasons)}")
        elif seen and not reasons and decided is not None and first >= decided:
            problems.append(f"{what} refused, expected accepted from edge {decided} (fatal_o from {fatal}, last "
                            f"commit or port use at {busy[-1]}, stores_idle high from {settled}{undecided})")
        facts["window"].append((first, cycle, address, not seen))
        if not seen:
            accepted.append((first, cycle, write, *window_word(address), data, item))
    facts.update(opens=decided, held=held, arrival=arrival, fatal=fatal)

    # ORDER
    # Once a window access is accepted the core has stopped for good, so no
    # commit, store drain or AXI write comes in its first access cycle or later
    if case.silent:
        opened_idle = [cycle for cycle, level in idle if level and cycle >= fatal]
        if opened_idle or accepted:
            problems.append(f"with an AXI write never answered, stores_idle rose at {opened_idle[:1]} and "
                            f"{len(accepted)} window accesses were accepted after the fatal error")
        return problems, f"fatal_o at {fatal}, {len(window)} window accesses refused", facts
    if accepted:
        opened = accepted[0][0]
        late_commits = [cycle for cycle, _ in commits if cycle >= opened]
        late_drains = [(cycle, word) for cycle, owner, kind, word in port if owner == "core" and kind == "w"
                       and cycle >= opened]
        late_axi = [cycle for cycle, kind, item in events if kind == "axi" and item["ch"] in ("aw", "w")
                    and cycle >= opened]
        late_releases = [cycle for cycle, level in release if level and cycle >= opened]
        late_releases = [opened] if level_at(release, opened) else late_releases
        where = f"the window access accepted in its first access cycle at edge {opened}"
        if late_commits:
            problems.append(f"{len(late_commits)} commits from {where}, the first at edge {late_commits[0]}")
        if late_drains:
            problems.append(f"store drains to DTCM words {sorted({word for _, word in late_drains})} from {where}, "
                            f"the first at edge {late_drains[0][0]}")
        if late_axi:
            problems.append(f"AXI writes from {where}, the first at edge {late_axi[0]}")
        if late_releases:
            problems.append(f"releases from {where}, the first at edge {late_releases[0]}")
        if not release:
            problems.append("no release_valid in tcm.log, so releases cannot be ordered")
    else:
        problems.append("no window access accepted")

    # STORES IDLE AFTER THE DRAIN
    activity = [cycle for cycle, _ in commits] + [cycle for cycle, owner, _, _ in port if owner == "core"] + \
        [cycle for cycle, kind, _ in events if kind == "axi"]
    last_activity = max([fatal] + [cycle for cycle in activity if cycle >= fatal])
    end = max(cycle for cycle, _, _ in events)
    closed = [cycle for cycle in range(last_activity + RACE_IDLE_BOUND, end) if not level_at(idle, cycle)]
    if closed:
        problems.append(f"stores_idle low at edge {closed[0]}, {closed[0] - last_activity} edges after the last "
                        f"commit, drain or AXI handshake at {last_activity} (bound {RACE_IDLE_BOUND})")

    # WORD CONTENTS
    # Every accepted window write is newer than every store of the core, so a
    # word written over the window holds the last such write. Otherwise the
    # k-th core drain to it is its k-th committed store.
    # Every core drain has its committed store, so no store behind a held
    # wfi or in an interval that was never released drains
    stores = {word: [int(item["data"], 16) for _, item in commits if "addr" in item
                     and int(item["addr"], 16) == DTCM_BASE + 4 * word] for word in case.words}
    for word in case.words if case.side == "d" else ():
        drains = [edge for edge, owner, kind, number in port if owner == "core" and kind == "w" and number == word]
        committed = [cycle for cycle, item in commits if "addr" in item
                     and int(item["addr"], 16) & ~3 == DTCM_BASE + 4 * word]
        if len(drains) > len(committed):
            problems.append(f"{len(drains)} core drains to word {word}, only {len(committed)} committed stores")
        elif arrival is not None and len(drains) < len(committed):
            problems.append(f"{len(drains)} core drains to word {word} of {len(committed)} committed stores, "
                            f"though the wfi in W closed their interval")
    accepted = [(first, cycle, write, word, data, item) for first, cycle, write, side, word, data, item in accepted
                if side == case.side]
    port = ports[case.side]
    grants = {(cycle - 1, word): data for _, cycle, write, word, data, _ in accepted if write}
    for _, cycle, write, word, _, item in accepted:
        if write:
            if not any(edge == cycle - 1 and owner == "scrub" and kind == "w" and number == word
                       for edge, owner, kind, number in port):
                problems.append(f"window write of word {word} completed at edge {cycle} without reaching the port")
            continue
        reads = [edge for edge, owner, kind, number in port if owner == "scrub" and kind == "r" and number == word
                 and edge < cycle]
        if not reads:
            problems.append(f"window read of word {word} completed at edge {cycle} without a port read")
            continue
        value, drains, written = case.initial.get(word, 0), 0, None
        for edge, owner, kind, number in port:
            if edge >= reads[-1] or number != word or kind != "w":
                continue
            if owner == "core" and case.side == "i":
                problems.append(f"core write of ITCM word {word} at edge {edge}")
            elif owner == "core":
                value = stores[word][drains] if drains < len(stores[word]) else None
                drains += 1
            elif (edge, word) in grants:
                written = grants[edge, word]
        seen = int(item["data"], 16)
        if value is None:
            problems.append(f"word {word}: {drains} core drains, {len(stores[word])} committed stores")
            continue
        value = value if written is None else written
        if seen != value:
            problems.append(f"window read of word {word} completed at edge {cycle} returns 0x{seen:08x}, expected "
                            f"0x{value:08x} " + ("from the last accepted window write" if written is not None else
                                                 f"from the last of {drains} drains of its stores"))
    final = [item for _, cycle, write, word, _, item in accepted
             if not write and word == case.words[1] and cycle > fatal + RACE_LATE - 300]
    if not final or int(final[-1]["data"], 16) != RACE_FINAL:
        problems.append(f"final read of word {case.words[1]}: {final[-1:]}, expected 0x{RACE_FINAL:08x}")
    detail = f"fatal_o at {fatal}, {len(accepted)} of {len(window)} window accesses accepted"
    detail += f", wfi {facts['wfi']}" if facts["wfi"] else ""
    detail += f", the first at edge {accepted[0][0]}" if accepted else ""
    return problems, f"{detail}, open by {decided}{undecided}", facts


def nap_ahead(commits, wfi):
    # First commit of the instruction ahead of the wfi
    ahead = max(int(item["pc"], 16) for _, item in commits if int(item["pc"], 16) < wfi)
    return next(cycle for cycle, item in commits if int(item["pc"], 16) == ahead)


def elf_words(elf, words):
    # ITCM words as the program loads them, zero past its end
    path = elf + ".text.bin"
    subprocess.run([RV_PREFIX + "objcopy", "-O", "binary", "-j", ".text", elf, path], check=True)
    with open(path, "rb") as file:
        image = file.read().ljust(4 * (max(words) + 1), b"\0")
    return {word: int.from_bytes(image[4 * word:4 * word + 4], "little") for word in words}


def race_probe(args, probes, elf, seed, latency):
    # A run without the kick gives the commits that the fatal error cuts short
    if (elf, seed, latency) not in probes:
        folder = os.path.join(args.out, f"probe_{seed}_{latency.replace(':', '_')}")
        run = run_harness(args.harness, folder, elf, f"+seed={seed}", f"+axi_latency={latency}",
                          f"+max_cycles={RACE_PROBE_CYCLES}", f"+apb={write_schedule(folder + '.apb', WATCHDOG_SETUP)}")
        probes[elf, seed, latency] = run.kind("commit")
    return probes[elf, seed, latency]


def race_cases(args):
    elfs = dict(item.split("=", 1) for item in args.elfs)
    probes, cases = {}, []

    def program(elf, seed, latency):
        return [(cycle, item["pc"], item["instr"]) for cycle, item in race_probe(args, probes, elf, seed, latency)]

    if args.cases == "nap":
        return nap_cases(args, elfs, probes, program)

    # STORE PATTERNS
    # The fatal error moves over the store commits to the word and the commits
    # around them, so it meets every fill of the buffer and an interval still open
    for pattern, latency, span in (("full", "0:0", range(-12, 12)), ("part", "0:0", range(-32, 32, 4)),
                                   ("sparse", "0:0", range(-7, 7)), ("device", "30:40", range(-24, 24, 3))):
        seed = f"window-race-{pattern}"
        commits = race_probe(args, probes, elfs[pattern], seed, latency)
        anchor = next(cycle for cycle, item in commits if cycle > 17500 and
                      int(item.get("addr", "0"), 16) == DTCM_BASE + 4 * RACE_WORDS[1])
        for offset in span:
            kick = anchor + offset - KICK_TO_FATAL
            cases.append(RaceCase(f"{pattern}_fatal_{offset:+d}".replace("+", "p").replace("-", "m"), elfs[pattern],
                                  seed, latency, RACE_WORDS,
                                  race_schedule(RACE_WORDS, kick, kick - 40, 2 + (offset & 1)), "kick",
                                  program(elfs[pattern], seed, latency)))

    # WFI IN W
    # The line wakes the wfi after the fatal error, or never
    for pattern in ("sleep", "still"):
        seed = f"window-race-{pattern}"
        commits = race_probe(args, probes, elfs[pattern], seed, "0:0")
        wfi = [cycle for cycle, item in commits if int(item["instr"], 16) == WFI]
        sets = [cycle for cycle, item in commits if int(item.get("addr", "0"), 16) == IRQ_SET]
        if not sets:
            raise ValueError(f"{pattern}: the program writes no IRQ_SET")
        first = sets[0]
        offsets = (12, 80, 160, 240, 290, 300, 305, 310) if pattern == "sleep" else (12, 200, 900)
        for offset in offsets:
            kick = first + offset - KICK_TO_FATAL
            cases.append(RaceCase(f"{pattern}_fatal_{offset}", elfs[pattern], seed, "0:0", RACE_WORDS,
                                  race_schedule(RACE_WORDS, kick, kick - 40, 2 + (offset & 1)), "kick",
                                  program(elfs[pattern], seed, "0:0")))
        if pattern == "sleep" and not wfi:
            raise ValueError("the sleep program's wfi never commits without the fatal error")

    # UNCORRECTABLE ITCM WORD
    # The word is fetched again in the next pass of the loop, and the older
    # instructions still in the pipeline commit after the fatal error
    commits = race_probe(args, probes, elfs["full"], "window-race-full", "0:0")
    loop = sorted({int(item["pc"], 16) for cycle, item in commits if 17500 < cycle < 17700})
    for index in range(0, len(loop), max(1, len(loop) // 6)):
        address = loop[index] & ~3
        word = (address - ITCM_BASE) // 4
        upset = 17600 + 7 * index
        schedule = WATCHDOG_SETUP + race_train(RACE_WORDS, upset - 10, 0, RACE_PROBES_AFTER) + \
            race_late(RACE_WORDS, upset + RACE_LATE)
        cases.append(RaceCase(f"itcm_word_0x{address:08x}", elfs["full"], "window-race-full", "0:0", RACE_WORDS,
                              schedule, "itcm", program(elfs["full"], "window-race-full", "0:0"),
                              double(upset, TCM_PATH.format("i", word >> 11, word & 0x7FF), (3, 20))))

    cases += itcm_cases(args, elfs, probes, program, "full", "loop", range(-12, 12, 4))

    # AXI WRITE NEVER ANSWERED
    # The buffer stops draining at the silent write and the core stalls on
    # the full buffer. Only rst_ni opens the window after a fatal error then.
    commits = race_probe(args, probes, elfs["silent"], "window-race-silent", "0:0")
    anchor = commits[-1][0]
    for offset in (10, 100, 400):
        kick = anchor + offset - KICK_TO_FATAL
        cases.append(RaceCase(f"silent_fatal_{offset}", elfs["silent"], "window-race-silent", "0:0", RACE_WORDS,
                              race_schedule(RACE_WORDS, kick, kick - 40, 2), "kick",
                              program(elfs["silent"], "window-race-silent", "0:0"), silent=True))

    # KNOWN CASE
    # The window write program, seed and kicks of the three failing runs of
    # test-top-window-write, with the probes on word 193
    for kick in WRITE_TEST_KICKS:
        schedule = race_schedule(WRITE_TEST_WORDS, kick, kick - 40, WRITE_TEST_START - kick)
        cases.append(RaceCase(f"window_write_word_193_kick_{kick}", args.window_write_elf, "window-write", "0:0",
                              WRITE_TEST_WORDS, schedule, "kick",
                              program(args.window_write_elf, "window-write", "0:0")))
    return cases


def itcm_cases(args, elfs, probes, program, pattern, anchor_symbol, offsets):
    # Writes to the words of the loop that the core may still fetch, from
    # before the fatal error on. Once drained it fetches and commits nothing.
    seed = f"window-race-{pattern}"
    names = symbols(args.nm, elfs[pattern])
    middle = (names[anchor_symbol] - ITCM_BASE) // 4
    words = (middle - 1, middle, middle + 1)
    initial = elf_words(elfs[pattern], words)
    commits = race_probe(args, probes, elfs[pattern], seed, "0:0")
    anchor = next(cycle for cycle, item in commits if cycle > 17500 and (int(item["pc"], 16) - ITCM_BASE) // 4
                  == middle) if pattern == "full" else nap_ahead(commits, names["nap_wfi"])
    cases = []
    for offset in offsets:
        kick = anchor + offset - KICK_TO_FATAL
        cases.append(RaceCase(f"itcm_{pattern}_fatal_{offset:+d}".replace("+", "p").replace("-", "m"),
                              elfs[pattern], seed, "0:0", words,
                              race_schedule(words, kick, kick - 40, 2 + (offset & 1), ITCM_WINDOW), "kick",
                              program(elfs[pattern], seed, "0:0"), side="i", initial=initial,
                              wfi=(names["nap_wfi"], names["handler"]) if pattern == "nap" else None))
    return cases


def nap_cases(args, elfs, probes, program):
    cases = []
    # WFI ON ITS WAY TO W
    # The fatal error moves cycle by cycle from before the fetch of the wfi to
    # after its arrival in W, counted from the commit of the line request,
    # because a trap of the nap_trap program takes the stores ahead of the wfi
    for pattern, _ in NAP_PATTERNS:
        seed = f"window-race-{pattern}"
        names = symbols(args.nm, elfs[pattern])
        wfi = (names["nap_wfi"], names["handler"])
        commits = race_probe(args, probes, elfs[pattern], seed, "0:0")
        request = next(cycle for cycle, item in commits if int(item.get("addr", "0"), 16) == IRQ_SET)
        for offset in NAP_OFFSETS:
            kick = request + offset - KICK_TO_FATAL
            cases.append(RaceCase(f"{pattern}_fatal_{offset:+d}".replace("+", "p").replace("-", "m"), elfs[pattern],
                                  seed, "0:0", RACE_WORDS, race_schedule(RACE_WORDS, kick, kick - 40, 2), "kick",
                                  program(elfs[pattern], seed, "0:0"), wfi=wfi))

    return cases + itcm_cases(args, elfs, probes, program, "nap", "nap_wfi", range(-9, 4, 3))


def race_case(args, case):
    run = race_run(args, case)
    if run.status not in (0, 1) or not os.path.isfile(os.path.join(run.folder, "tcm.log")):
        return case, [f"harness exit {run.status}: {run.text[-1:]}"], "", {}
    try:
        problems, detail, facts = race_problems(run.folder, case)
    except (OSError, ValueError, KeyError, IndexError) as error:
        problems, detail, facts = [f"check did not run: {error!r}"], "", {}
    return case, problems, detail, facts


def flip_window(lines, accesses, answer):
    # Give the listed window accesses the other answer in a copy of events.log
    edited = list(lines)
    for _, cycle, address, _ in accesses:
        index = next(index for index, line in enumerate(edited) if line.startswith(f"{cycle} apb ")
                     and f" addr=0x{address:05x} " in line)
        edited[index] = edited[index].replace(f" slverr={1 - answer}", f" slverr={answer}")
    return edited


def test_window_race(args):
    tally = Tally(f"test-top-window-{args.cases}")
    fresh(args.out)
    cases = race_cases(args)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda case: race_case(args, case), cases))
    for case, problems, detail, _ in results:
        tally(case.name, problems, detail)
    if args.cases == "nap":
        nap_controls(args, tally, results)
        return tally.finish()

    # CONTROLS
    # Copies of a passing run with a known failure planted: a store that
    # commits or drains after the first accepted access, and the first
    # acceptance moved past the opening bound or before the drained cycle
    source, facts = next(((case, facts) for case, problems, _, facts in results if not problems
                          and case.fatal == "kick" and not case.silent and not facts["held"]), (None, None))
    if source is None:
        tally("controls", ["no passing run without a wfi to plant the failures into"])
        return tally.finish()
    folder = os.path.join(args.out, source.name)
    aligned = [access for access in facts["window"] if access[2] & 3 == 0]
    opened = next(first for first, _, _, accepted in aligned if accepted)
    bound = next(first for first, _, _, _ in aligned if first >= facts["opens"])
    refused = [access for access in aligned if access[0] < opened][-1]

    def late_drain(lines):
        lines = lines + [f"{opened + 8} d core w {source.words[1]}\n"]
        return sorted(lines, key=lambda line: int(line.split()[0])), f"drain to word {source.words[1]} at {opened + 8}"

    def late_commit(lines):
        # The last store to the word commits again right after the first accepted access completes
        address = f"addr=0x{DTCM_BASE + 4 * source.words[1]:08x}"
        store = [line for line in lines if " commit " in line and address in line]
        at = next(index for index, line in enumerate(lines) if int(line.split()[0]) > opened + 1)
        line = f"{opened + 1} commit" + store[-1].split(" commit", 1)[1]
        return lines[:at] + [line] + lines[at:], f"store commit at edge {opened + 1}"

    def late_open(lines):
        late = [access for access in aligned if access[3] and access[0] <= bound]
        return flip_window(lines, late, 1), f"accesses up to edge {bound} refused, opening bound {facts['opens']}"

    def early_open(lines):
        return flip_window(lines, [refused], 0), f"access at edge {refused[0]} accepted, first acceptance at {opened}"

    def found(text):
        return lambda copy: [problem for problem in race_problems(copy, source)[0] if text in problem]

    control(args, tally, "late-drain", folder, late_drain, found("store drains to DTCM words"), "tcm.log")
    control(args, tally, "late-commit", folder, late_commit, found("commits from the window access accepted"))
    control(args, tally, "late-open", folder, late_open, found(f"at edge {bound} refused, expected accepted"))
    control(args, tally, "early-open", folder, early_open, found(f"at edge {refused[0]} accepted, expected refused"))

    def late_release(lines):
        lines = lines + [f"{opened + 3} c release_valid 1 -\n", f"{opened + 4} c release_valid 0 -\n"]
        return sorted(lines, key=lambda line: int(line.split()[0])), f"release at edge {opened + 3}"

    control(args, tally, "late-release", folder, late_release, found("releases from the window access"), "tcm.log")
    itcm_controls(args, tally, results)
    return tally.finish()


def wfi_positions(results):
    # Each nap program must have had its wfi in W at the fatal error in one
    # run and still on its way there in another
    problems, lines = [], []
    for pattern, needed in NAP_PATTERNS:
        runs = [(case.name.split("_fatal_")[1], facts.get("wfi")) for case, facts in results
                if case.name.startswith(pattern + "_fatal_")]
        lines.append(f"{pattern}: " + ", ".join(f"{offset} {where}" for offset, where in runs))
        problems += [f"{pattern}: no run with the wfi {where} at the fatal error" for where in needed
                     if not any(seen and where in seen for _, seen in runs)]
    return problems, lines


def nap_controls(args, tally, results):
    # A nap run with the wfi in W: a drain without its store, a lost drain,
    # the close_req rise moved past the fetch bound, moved after the first
    # acceptance or removed, a commit behind the wfi, and a commit or a trap
    # that kills the wfi in the first accepted access cycle, each of which
    # must be reported
    naps = [(case, facts) for case, _, _, facts in results if case.wfi is not None and case.side == "d"]
    problems, lines = wfi_positions(naps)
    tally("wfi-positions", problems, "; ".join(lines))
    missing, _ = wfi_positions([(case, dict(facts, wfi="in W")) for case, facts in naps])
    caught(tally, "wfi-positions", missing, "every nap run marked in W")
    source, facts = next(((case, facts) for case, problems, _, facts in results if not problems and
                          case.wfi is not None and case.side == "d" and facts["arrival"] is not None
                          and any(accepted for _, _, _, accepted in facts["window"])), (None, None))
    if source is None:
        tally("nap-controls", ["no passing nap run with the wfi in W to plant the failures into"])
        return
    folder = os.path.join(args.out, source.name)
    arrival = facts["arrival"]
    rise = f"{arrival} c close_req 1 -\n"
    last_fetch = max(cycle for cycle, _ in tcm_fetches(read_tcm(folder)))
    opened = next(first for first, _, _, accepted in facts["window"] if accepted)

    def moved(edge):
        def edit(lines):
            lines = [line for line in lines if line != rise] + ([f"{edge} c close_req 1 -\n"] if edge else [])
            return sorted(lines, key=lambda line: int(line.split()[0])), \
                f"close_req rise moved from edge {arrival} to {edge}" if edge else f"close_req rise at {arrival} removed"
        return edit

    def behind(lines):
        store = next(line for line in lines if " commit " in line and " addr=" in line)
        pc = f"pc=0x{source.wfi[0] + 4:08x}"
        line = f"{facts['fatal'] + 2} commit" + store.split(" commit", 1)[1].replace(store.split()[2], pc, 1)
        at = next(index for index, text in enumerate(lines) if int(text.split()[0]) > facts["fatal"] + 2)
        return lines[:at] + [line] + lines[at:], f"store commit behind the wfi at edge {facts['fatal'] + 2}"

    def extra_drain(lines):
        lines = lines + [f"{facts['fatal'] - 1} d core w {source.words[1]}\n"]
        return sorted(lines, key=lambda line: int(line.split()[0])), f"drain without a store at {facts['fatal'] - 1}"

    def lost_drain(lines):
        drain = [line for line in lines if line.split()[1:] == ["d", "core", "w", str(source.words[1])]][-1]
        return [line for line in lines if line is not drain], f"last drain to word {source.words[1]} removed"

    def at_open(kind):
        def edit(lines):
            if kind == "trap":
                line = f"{opened} trap interrupt=1 cause=0x80000015 epc=0x{source.wfi[0]:08x} tval=0x00000000\n"
            else:
                line = f"{opened} commit" + [text for text in lines if " commit " in text][-1].split(" commit", 1)[1]
            at = next(index for index, text in enumerate(lines) if int(text.split()[0]) > opened)
            return lines[:at] + [line] + lines[at:], f"{kind} at edge {opened}, the first accepted access cycle"
        return edit

    def found(text):
        return lambda copy: [problem for problem in race_problems(copy, source)[0] if text in problem]

    control(args, tally, "extra-drain", folder, extra_drain, found("core drains to word"), "tcm.log")
    control(args, tally, "lost-drain", folder, lost_drain, found("though the wfi in W closed"), "tcm.log")
    control(args, tally, "wfi-late", folder, moved(last_fetch + FETCH_TO_W + 1), found("after the last ITCM request"),
            "tcm.log")
    control(args, tally, "wfi-early-accept", folder, moved(opened - 1), found("the wfi parked in W only from edge"),
            "tcm.log")
    control(args, tally, "wfi-lost", folder, moved(None), found("never reached W"), "tcm.log")
    control(args, tally, "wfi-behind", folder, behind, found("commits behind the wfi"))
    refused = f"at edge {opened} accepted, expected refused"
    control(args, tally, "commit-at-open", folder, at_open("commit"), found(refused))
    control(args, tally, "trap-at-open", folder, at_open("trap"), found(refused))


def itcm_controls(args, tally, results):
    # An ITCM fetch and a core ITCM write after the first accepted access,
    # and a wrong value in the last accepted read of the middle word
    source, facts = next(((case, facts) for case, problems, _, facts in results if not problems and case.side == "i"
                          and any(accepted for _, _, _, accepted in facts["window"])), (None, None))
    if source is None:
        tally("itcm-controls", ["no passing ITCM run to plant the failures into"])
        return
    folder = os.path.join(args.out, source.name)
    opened = next(first for first, _, _, accepted in facts["window"] if accepted)
    middle = ITCM_WINDOW + 4 * source.words[1]
    read = [cycle for _, cycle, address, accepted in facts["window"] if accepted and address == middle][-1]

    def late_fetch(lines):
        lines = lines + [f"{opened + 2} i core r {source.words[1]}\n"]
        return sorted(lines, key=lambda line: int(line.split()[0])), f"fetch of word {source.words[1]} at {opened + 2}"

    def core_write(lines):
        lines = lines + [f"{opened} i core w {source.words[1]}\n"]
        return sorted(lines, key=lambda line: int(line.split()[0])), f"core write of word {source.words[1]} at {opened}"

    def wrong_read(lines):
        index = [index for index, line in enumerate(lines) if line.startswith(f"{read} apb ")
                 and f" addr=0x{middle:05x} " in line][-1]
        data = lines[index].split(" data=")[1].split()[0]
        edited = list(lines)
        edited[index] = lines[index].replace(f" data={data}", f" data=0x{int(data, 16) ^ 1:08x}")
        return edited, f"read of word {source.words[1]} completing at edge {read} returns {data} with bit 0 flipped"

    def found(text):
        return lambda copy: [problem for problem in race_problems(copy, source)[0] if text in problem]

    control(args, tally, "itcm-fetch", folder, late_fetch, found("ITCM fetches with core_run low"), "tcm.log")
    control(args, tally, "itcm-write", folder, core_write, found("core write of ITCM word"), "tcm.log")
    control(args, tally, "itcm-read", folder, wrong_read, found(f"window read of word {source.words[1]} completed"))


# COMMANDS

def tallied(args):
    os.makedirs(args.out, exist_ok=True)
    tally = Tally(args.tally + ("-mtval" if getattr(args, "mtval", False) else ""))
    args.function(args, tally)
    return tally.finish()


ELF = ("--elf", {"required": True})
JOBS = ("--jobs", {"type": int, "default": 3})
ADDRESS = {"type": lambda text: int(text, 0)}
MODEL = ("--model", {"required": True})
PROGRAMS = ("--program", {"action": "append", "required": True, "help": "name=elf"})
APB_DUMP = ("--apb-dump", {"action": "store_true", "help": "check the APB counters and log after TOHOST"})
PPS = ("--pps", {"default": "0:0", "help": "PPS train of every run, <period>:<phase>"})
REWORK = [ELF, ("--source", {"help": "program source, for the planted copy"}),
          ("--cc", {"default": "riscv64-unknown-elf-gcc"}), ("--cflags", {"default": ""}),
          ("--crt0", {"default": "dv/tests/cases/common/crt0.S"}),
          ("--load", {"choices": ("apb",), "help": "program: load the program over the APB window"})]

# Command, name of its tally (none for a command that keeps its own), test, seed, AXI latency and cycle
# limit of its runs, further arguments
TESTS = (
    ("reset", "test-top-reset", test_reset, "reset-traffic", "0:6", 400000,
     [ELF, ("--traffic-elf", {"help": "traffic program, next to the smoke program by default"}),
      ("--cases", {"type": int, "default": 6})]),
    ("spec-reset", "test-spec-reset", test_spec_reset, None, "0:6", 200000,
     [(name, {"required": True}) for name in ("--smoke", "--traffic", "--timebase", "--first-interval")]),
    ("window-write", None, test_window_write, "window-write", "0:0", None, [ELF, JOBS]),
    ("ckpt-fatal-bound", "test-top-ckpt-fatal-bound", test_ckpt_fatal_bound, "ckpt-fatal-bound", "0:6", 100000,
     [ELF, ("--points", {"type": int, "default": 4})]),
    ("safety-counts", "test-top-safety-counts", test_safety_counts, "safety-counts", "0:6", 100000,
     [ELF, ("--bank-runs", {"type": int, "default": 8})]),
    ("apb-load", "test-top-apb-load", test_apb_load, "apb-load", "0:6", 200000,
     [ELF, ("--smoke", {"required": True})]),
    ("rollback", "test-top-rollback", test_rollback, None, "0:6", 100000,
     [ELF, ("--irq-elf", {"required": True, "help": "program for the interrupt during a restore"}),
      MODEL, ("--ctrl-loop-elf", {"required": True, "help": "control loop of the replayed campaign run"}),
      ("--pps", {"required": True, "help": "PPS train of the replayed campaign run"})]),
    ("ecc-single", "test-top-ecc-single", ecc_single, "ecc-single", "0:6", 1000000,
     [ELF, ("--spacing", {"type": int, "default": 300, "help": "cycles between two upsets"}),
      ("--write-behind-elf", {"required": True, "help": "program for the upsets around a write-behind cycle"})]),
    ("load-ecc", "test-top-load-ecc", load_ecc, "load-ecc", "0:6", 200000, [ELF]),
    ("watchdog", "test-top-watchdog", watchdog, "watchdog", "0:6", 1000000,
     [ELF, ("--cases", {"required": True, "help": "folder of the APB schedules"}),
      ("--dump-at", {"type": int, "default": 19000, "help": "edge of the APB dump that ends each run"})]),
    ("pmp-regions", "test-top-pmp-regions", one_run, "pmp-regions", "0:6", 1000000,
     [ELF, ("--refused", {**ADDRESS, "default": 0x2000A040,
                          "help": "address that region 12 refuses and region 13 would grant"})]),
    ("irq-priority", "test-top-irq-priority", one_run, "irq-priority", "0:6", 1000000, [ELF]),
    ("div-latency", "test-top-div-latency", one_run, "div-latency", "0:6", 1000000,
     [ELF, ("--divides", {"type": int, "default": 52, "help": "divide instructions in the program"})]),
    ("itcm-fatal", "test-top-itcm-fatal", itcm_fatal, "itcm-fatal", "0:6", 1000000,
     [ELF, ("--spin", {"required": True, "help": "program that never fetches the walked word"}),
      ("--walked", {**ADDRESS, "default": 0x10001000}), ("--upset-at", {"type": int, "default": 30000}),
      ("--spin-upset-at", {"type": int, "default": 17000}),
      ("--fetch-window", {"type": int, "default": 2000, "help": "cycles from the upset to the APB dump"}),
      ("--walk-window", {"type": int, "default": 1 << 15, "help": "the same for the walked word"}),
      ("--mtval", {"action": "store_true", "help": "also check mtval of the trap"})]),
    ("rollback-full", "test-top-rollback-full", rollback_full, "rollback-full", "0:6", 1000000, [ELF]),
    *((name, f"test-top-{name}", windowed(function), name, "0:6", 1000000, [ELF, JOBS])
      for name, function in (("journal-positions", journal_positions), ("end-marker", end_marker),
                             ("end-marker-target", end_marker_target), ("device-return", device_return),
                             ("restore-time", restore_time))),
    ("intervals", "test-top-intervals", intervals, "intervals", "0:6", 1000000,
     [ELF, ("--delays", {"type": int, "nargs": "+", "default": [40, 90, 130, 200, 280, 360],
                         "help": "cycles from the device load to the upset"})]),
    ("log-overflow", "test-top-log-overflow", log_overflow, "log-overflow", "0:6", 1000000,
     [ELF, ("--upsets", {"type": int, "default": 20}), ("--start", {"type": int, "default": 17000}),
      ("--spacing", {"type": int, "default": 20, "help": "cycles between two upsets"})]),
    ("window-race", None, test_window_race, None, "0:0", None,
     [("--jobs", {"type": int, "default": 2}),
      ("--window-write-elf", {"required": True, "help": "program of test-top-window-write"}),
      ("--cases", {"choices": ("race", "nap"), "default": "race",
                   "help": "the store patterns, or the nap sweeps with the wfi on its way to W"}),
      ("elfs", {"nargs": "+", "help": "<pattern>=<elf> for every store pattern"})]),

    # Rework checks
    *((name, name, function, None, "0:6", 500000, REWORK)
      for name, function in (("program", rework.program), ("drains", rework.drains), ("regfile", rework.regfile),
                             ("rollback-drain", rework.rollback), ("scrub", rework.scrub),
                             ("load-use", rework.load_use))),

    # Campaigns
    ("campaign-upsets", None, campaign.upsets, None, "0:3", 2000000,
     [MODEL, PROGRAMS, ("--runs", {"type": int, "required": True, "help": "random single upsets in all"}),
      ("--corner-cases", {"action": "store_true"}),
      ("--corner-program", {"help": "program for the corner cases, default the first"}),
      ("--jobs", {"type": int, "default": os.cpu_count()}),
      ("--target", {"type": float, "default": 1.0, "help": "share of identical runs required"}), APB_DUMP, PPS]),
    ("campaign-rollback", None, campaign.rollback, None, "0:6", 2000000,
     [MODEL, PROGRAMS, ("--runs", {"type": int, "default": 2000}), ("--jobs", {"type": int, "default": 4}),
      ("--target", {"type": float, "default": 0.995}), APB_DUMP, PPS]),
    ("ckpt-stalls", None, campaign.stalls, None, "0:6", 2000000,
     [ELF, ("--target", {"type": float, "default": 0.04})]),
    ("campaign-scrub", None, campaign.scrub, None, "0:6", 3000000,
     [ELF, ("--every", {"type": int, "default": 1000, "help": "cycles between two errors"}),
      ("--cycles", {"type": int, "default": 2000000, "help": "cycles of the run that take errors"}),
      ("--ahead", {"action": "store_true", "help": "place every error where the walk reads it in the run"}), PPS]),
    ("scrub-walk", None, campaign.scrub_walk, None, "0:6", 2000000,
     [ELF, ("--bound", {"type": int, "default": 1 << 19, "help": "longest revisit interval allowed"}),
      ("--window", {"type": int, "default": 16, "help": "cycles per scrubber slot"}),
      ("--full", {"action": "store_true", "help": "measure two whole passes instead of projecting one"}),
      ("--controlled-resets", {"type": int, "default": 0, "help": "COMMAND resets the walk must carry on across"}),
      ("--reset-every", {"type": int, "default": 5000}), PPS]),
)


def main():
    parser = argparse.ArgumentParser(description="Top-level tests and campaigns on the harness")
    commands = parser.add_subparsers(dest="test", required=True)
    for name, tally, function, seed, latency, max_cycles, arguments in TESTS:
        sub = commands.add_parser(name)
        sub.set_defaults(function=function, tally=tally)
        sub.add_argument("--harness", required=True)
        sub.add_argument("--out", required=True)
        sub.add_argument("--seed", default=seed)
        sub.add_argument("--latency", default=latency)
        sub.add_argument("--max-cycles", type=int, default=max_cycles)
        sub.add_argument("--nm", default=RV_PREFIX + "nm")
        for flag, options in arguments:
            sub.add_argument(flag, **options)
    args = parser.parse_args()
    return tallied(args) if args.tally else args.function(args)


if __name__ == "__main__":
    sys.exit(main())
