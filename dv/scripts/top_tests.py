#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import compare_commits  # noqa: E402
from check_safety_counts import *  # noqa: E402,F401,F403

# Run marker load, increment and store of the traffic program
MARKER_PCS = (0x10000004, 0x10000006, 0x10000008)
UPSET_REGISTER = "gs_subsystem.u_core.u_execute.u_xm_valid_q"
STATUS_READS = 160  # back-to-back STATUS reads from the start of a controlled reset
RESET_DRAIN_LIMIT = 4
TRAFFIC_LATENCY = "30:40"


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
    extra += [f"+apb={write_schedule(folder + '.apb', sorted(schedule, key=lambda line: line[0]))}",
              f"+inject={write_upsets(folder, upsets)}", "+apb_dump", "+tcm_trace"]
    run = run_harness(args.harness, folder, context["elf"], context["seed"], f"+axi_latency={TRAFFIC_LATENCY}",
                      "+max_cycles=400000", *extra)
    problems = failed_run(run)
    commits = compare_commits.parse(os.path.join(folder, "commits.log"))
    detail = f"reset at edge {edge}, seed {args.seed}"

    if reset == "system":
        mismatch = compare_from(commits, context["spike"])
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
            mismatch = compare_from(commits[index:], context["spike"], MARKER_PCS, marker=1)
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
        store_problems, dropped = stores_after_reset(run, start)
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
    run = run_harness(args.harness, folder, elf, f"+seed={args.seed}", f"+axi_latency={TRAFFIC_LATENCY}",
                      "+max_cycles=400000", f"+apb={write_schedule(folder + '.apb', schedule)}",
                      f"+apb_dump_at={edge + 300}", "+tcm_trace")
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


def test_reset(args):
    tally = Tally("test-top-reset")
    traffic_elf = args.traffic_elf or os.path.join(os.path.dirname(args.elf), "reset_traffic.elf")
    fresh(args.out)
    smoke_spike = spike_log(args.elf, os.path.join(args.out, "spike_smoke"))
    traffic_spike = spike_log(traffic_elf, os.path.join(args.out, "spike_traffic"))
    if smoke_spike is None or traffic_spike is None:
        print("FAIL reset: Spike run failed")
        return 1
    seed = f"+seed={args.seed}"

    # RUNS WITHOUT RESET
    plain = run_harness(args.harness, os.path.join(args.out, "plain"), args.elf, seed,
                        f"+axi_latency={args.latency}", "+max_cycles=400000")
    traffic = run_harness(args.harness, os.path.join(args.out, "traffic_plain"), traffic_elf, seed,
                          f"+axi_latency={TRAFFIC_LATENCY}", "+max_cycles=400000", "+tcm_trace")
    for run, name in ((plain, "smoke"), (traffic, "traffic")):
        if run.status != 0:
            print(f"FAIL reset: {name} run without reset does not pass\n  " + "\n  ".join(run.text[-5:]))
            return 1
    if not traffic.kind("load"):
        print("FAIL reset: the build has no power-on initialization, so no scrubber or safety manager")
        return 1
    busy = sorted({cycle for cycle, _ in plain.kind("axi")})
    release = max(traffic.releases())
    context = {"points": traffic_points(traffic), "scrub": scrub_point(traffic), "release": release, "seed": seed,
               "first_commit": min(cycle for cycle, _ in traffic.kind("commit")) - release, "elf": traffic_elf,
               "spike": traffic_spike, "latencies": [], "restarts": []}
    for name, cycles in context["points"].items():
        if not cycles:
            print(f"FAIL reset: the traffic program never reaches the condition {name}")
            return 1
    rng = random.Random(seed_number("reset-points"))

    # SYSTEM RESET IN MID-TRAFFIC OF THE SMOKE PROGRAM
    for number in range(args.cases):
        edge = rng.choice(busy) - rng.randint(0, 2)
        length = rng.randint(1, 6)
        folder = os.path.join(args.out, f"system_{number}")
        schedule = write_schedule(folder + ".apb", [(edge + length, False, ID, 0)])
        run = run_harness(args.harness, folder, args.elf, seed, f"+axi_latency={args.latency}", "+max_cycles=400000",
                          f"+reset_at={edge}:{length}", f"+apb={schedule}")
        problems = failed_run(run)
        mismatch = compare_from(compare_commits.parse(os.path.join(folder, "commits.log")), smoke_spike)
        if mismatch:
            problems.append(mismatch)
        first_read_after(run, edge + length, problems)
        tally(f"system_{number}", problems, f"rst_ni low after edge {edge} for {length} cycles, ID read from edge "
              f"{edge + length}, seed {args.seed}")

    # MID-TRAFFIC CASES OF THE TRAFFIC PROGRAM
    context["window_load"] = run_harness(args.harness, os.path.join(args.out, "traffic_apb_load"), traffic_elf, seed,
                                         f"+axi_latency={TRAFFIC_LATENCY}", "+max_cycles=400000", "+load=apb")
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
    return tally.finish()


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

    def run(self, args, elf, seed, latency, schedule, *extra, checked=False):
        # A checked run goes through the common runner (harness, model, Spike)
        fresh(self.folder)
        options = [f"+seed={seed}", f"+axi_latency={latency}", "+max_cycles=200000", "+tcm_trace", *extra]
        if schedule:
            options.append(f"+apb={write_schedule(self.folder + '.apb', sorted(schedule, key=lambda line: line[0]))}")
        if checked:
            command = [os.path.join(HERE, "run_top_test.sh"), args.harness, elf, self.folder, *options]
        else:
            command = [args.harness, f"+elf={elf}", f"+out={self.folder}", *options]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            self.problems.append("run failed: " + " | ".join(result.stdout.strip().splitlines()[-4:]))
        self.run_result = Run(self.folder, result.returncode, [])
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
            commits = [commit for commit in compare_commits.parse(os.path.join(self.folder, name))
                       if not commit["pending"]]
            mismatch = compare_from(commits, spike_logs[elf])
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
    upsets = write_upsets(case.folder, [(inject_at, REGFILE_X31, "-", bit) for bit in (3, 17)])
    run = case.run(args, args.first_interval, seed, "0:6", schedule, f"+inject={upsets}", *extra)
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


def test_spec_reset(args):
    fresh(args.out)

    # RUNS WITHOUT RESET
    smoke_case, traffic_case = Case(args, "smoke_plain"), Case(args, "traffic_plain")
    smoke_plain = smoke_case.run(args, args.smoke, "spec-reset-strap", "0:6", [], checked=True)
    traffic_plain = traffic_case.run(args, args.traffic, "spec-reset-ctrl", TRAFFIC_LATENCY, [])
    for case in (smoke_case, traffic_case):
        if case.problems:
            print(f"FAIL {case.name}: " + "; ".join(case.problems))
            return 1

    cases = [case_strap(args, smoke_plain), case_run_command(args), case_fatal(args, smoke_plain)]
    cases += [case_timebase(args, "spec-reset-timebase"), case_timebase(args, "spec-reset-timebase-late")]
    cases += [case_first_interval(args, "system", "spec-first-interval-system"),
              case_first_interval(args, "system", "spec-first-interval-system-late"),
              case_first_interval(args, "controlled", "spec-first-interval-controlled")]
    cases += [case_ctrl_reset(args, traffic_plain, condition)
              for condition in ("axi_outstanding", "device_read", "buffer_full")]
    tally = Tally("test-spec-reset")
    for case in cases:
        tally(case.name, case.problems, case.detail.strip())
    return tally.finish()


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

# A bank word with two bad bits is reported at most 64 cycles after the first
# cycle it is present (checkpoint specification), and the report sets fatal_o
# in the next cycle (safety manager specification). The upset is applied
# after edge c, so it is present in the cycle ending at edge c + 1.
FATAL_BOUND = 1 + 64 + 1
NUM_REGS, BANK_WORDS = 32, 64
T0 = 5
PHASE_WORD = 31  # never written by the program


def bank_path(word):
    return BANK_PATH.format(word // NUM_REGS, word % NUM_REGS)


def bank_run(args, name, upsets):
    folder = os.path.join(args.out, name)
    extra = []
    if upsets:
        extra = [f"+inject={write_upsets(folder, upsets)}", f"+apb_dump_at={max(upset[0] for upset in upsets) + 200}"]
    return run_harness(args.harness, folder, args.elf, f"+seed={args.seed}", "+axi_latency=0:6",
                       "+max_cycles=100000", *extra)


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


def test_ckpt_fatal_bound(args):
    tally = Tally("test-top-ckpt-fatal-bound")
    fresh(args.out)

    # RUN WITHOUT UPSETS
    # The drain writes t0 in every cycle of the run of commits below
    plain = bank_run(args, "plain", [])
    if plain.status != 0:
        print("FAIL ckpt fatal bound: run without upsets does not pass\n  " + "\n  ".join(plain.text[-5:]))
        return 1
    writes = sorted(cycle for cycle, item in plain.kind("commit") if item.get("rd") == str(T0))
    stretch = []
    for cycle in writes:
        stretch = stretch + [cycle] if stretch and cycle == stretch[-1] + 1 else [cycle]
        if len(stretch) >= 1000:
            break
    if len(stretch) < 1000:
        print("FAIL ckpt fatal bound: no run of 1,000 cycles with a t0 write in each")
        return 1

    # WALKER PHASE
    # The walker reports word w in report cycles congruent to w + phase
    start = stretch[0] + 100
    phase_run = bank_run(args, "phase", [(start, bank_path(PHASE_WORD), "-", bit) for bit in (3, 17)])
    found = checkpoint_reports(phase_run, FATAL, PHASE_WORD)
    if not found:
        print(f"FAIL ckpt fatal bound: no report of word {PHASE_WORD} for the walker phase")
        return 1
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
    return tally.finish()


# SAFETY COUNTS TEST

def counts_run(args, name, *extra):
    return run_harness(args.harness, os.path.join(args.out, name), args.elf, f"+seed={args.seed}",
                       "+axi_latency=0:6", "+max_cycles=100000", *extra)


def dumped(run, register):
    path = os.path.join(run.folder, "apb_dump.log")
    return [read["data"] for read in (read_dump(path) if os.path.isfile(path) else []) if read["reg"] == register]


def predicted_problems(folder, expected=None):
    try:
        problems, total = check(folder, quiet=True)
    except (OSError, ValueError, KeyError) as error:
        return [f"count check: {error}"], None
    if expected is not None and total != expected:
        problems.append(f"{total} events predicted, expected {expected}")
    return problems, total


def test_safety_counts(args):
    tally = Tally("test-top-safety-counts")
    fresh(args.out)
    rng = random.Random(seed_number(args.seed))

    # RUN WITHOUT UPSETS
    plain = counts_run(args, "plain", "+apb_dump")
    if plain.status != 0:
        print("FAIL safety counts: run without upsets does not pass\n  " + "\n  ".join(plain.text[-5:]))
        return 1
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
        print("FAIL safety counts: no voted register with a unit rule in +list_tmr")
        return 1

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
    run = counts_run(args, "flags", f"+inject={write_upsets(folder, upsets)}", "+apb_dump")
    problems = [] if run.status == 0 else ["harness run failed"] + run.text[-3:]
    problems += predicted_problems(folder, len(expected))[0]
    tally("flags", problems, f"{len(upsets)} replica upsets in {len(expected)} unit flag cycles over units {units}, "
          "the log overflows", limit=10)

    # SINGLE-BIT TCM ERRORS THAT THE WALK OR A FETCH MEETS
    walk = plain.releases()[-1] + 1 + INIT_CYCLES
    words = [("i", 4), ("i", 9), ("d", 2), ("d", 6)]
    upsets = [(walk + 2, TCM_PATH.format(side, word >> 11, word & 0x7FF), "-", rng.randrange(39))
              for side, word in words]
    folder = os.path.join(args.out, "tcm_single")
    run = counts_run(args, "tcm_single", f"+inject={write_upsets(folder, upsets)}", "+apb_dump")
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
    schedule = write_schedule(os.path.join(args.out, "watchdog_fatal.apb"), schedule)
    run = counts_run(args, "watchdog_fatal", f"+apb={schedule}", f"+apb_dump_at={first + close + 500}")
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
        upsets = write_upsets(folder, [(cycle, BANK_PATH.format(bank, register), "-", bit) for bit in bits])
        run = counts_run(args, f"bank_{number}", f"+inject={upsets}", f"+apb_dump_at={cycle + 200}")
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
    return tally.finish()


# APB LOAD TEST

def load_run(args, name, elf, *extra):
    run = run_harness(args.harness, os.path.join(args.out, name), elf, f"+seed={args.seed}",
                      f"+axi_latency={args.latency}", "+max_cycles=200000", "+load=apb", *extra)
    problems = [] if run.status == 0 else ["harness run failed"] + run.text[-4:]
    spike = os.path.join(run.folder, "spike")
    if subprocess.run([os.path.join(HERE, "..", "spike", "run_spike.sh"), elf, spike], capture_output=True).returncode:
        return run, problems + ["commits against Spike: Spike run failed"]
    compare = subprocess.run([sys.executable, os.path.join(HERE, "compare_commits.py"),
                              os.path.join(run.folder, "commits.log"), os.path.join(spike, "spike_commits.log")],
                             capture_output=True, text=True)
    if compare.returncode:
        problems.append(f"commits against Spike: {compare.stdout.strip().splitlines()[-1]}")
    return run, problems


def test_apb_load(args):
    tally = Tally("test-top-apb-load")
    fresh(args.out)

    # FIRST RUN GIVES THE CYCLE OF THE RUN COMMAND
    probe = run_harness(args.harness, os.path.join(args.out, "timing"), args.elf, f"+seed={args.seed}",
                        f"+axi_latency={args.latency}", "+max_cycles=200000", "+load=apb")
    loads = [item for _, item in probe.kind("load")]
    if probe.status != 0 or not loads:
        tally("apb_load timing run", ["harness run failed or no load over the window"] + probe.text[-4:])
        return tally.finish()
    release, run_edge = int(loads[-1]["release"]), int(loads[-1]["run"])
    first_word = next(int(item["data"], 16) for _, item in probe.kind("apb")
                      if "aborted" not in item and item["write"] == "1" and int(item["addr"], 16) == ITCM_WINDOW)

    # DTCM word 0x3000 takes two bad bits and word 0x3001 one, after the
    # initialization and long before the walk reaches them.
    upset_cycle = release + INIT_CYCLES + 20
    upsets = [(upset_cycle, TCM_PATH.format("d", 6, word), "-", bit) for word, bit in ((0, 3), (0, 17), (1, 9))]
    upsets = write_upsets(os.path.join(args.out, "window_errors"), upsets)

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
    schedule = write_schedule(os.path.join(args.out, "probes.txt"), [probe[:4] for probe in probes])
    run, problems = load_run(args, "apb_load", args.elf, f"+apb={schedule}", f"+inject={upsets}", "+apb_dump")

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
    return tally.finish()


def main():
    parser = argparse.ArgumentParser(description="Top-level tests that drive the harness run by run.")
    commands = parser.add_subparsers(dest="test", required=True)

    def command(name, function, seed, elf=True):
        sub = commands.add_parser(name)
        sub.set_defaults(function=function)
        sub.add_argument("--harness", required=True)
        sub.add_argument("--out", required=True)
        sub.add_argument("--seed", default=seed)
        if elf:
            sub.add_argument("--elf", required=True)
        return sub

    reset = command("reset", test_reset, "reset-traffic")
    reset.add_argument("--traffic-elf", help="traffic program, next to the smoke program by default")
    reset.add_argument("--latency", default="0:6")
    reset.add_argument("--cases", type=int, default=6)
    spec = command("spec-reset", test_spec_reset, None, elf=False)
    for name in ("--smoke", "--traffic", "--timebase", "--first-interval"):
        spec.add_argument(name, required=True)
    command("window-write", test_window_write, "window-write").add_argument("--jobs", type=int, default=3)
    command("ckpt-fatal-bound", test_ckpt_fatal_bound, "ckpt-fatal-bound").add_argument("--points", type=int, default=4)
    command("safety-counts", test_safety_counts, "safety-counts").add_argument("--bank-runs", type=int, default=8)
    load = command("apb-load", test_apb_load, "apb-load")
    load.add_argument("--smoke", required=True)
    load.add_argument("--latency", default="0:6")
    args = parser.parse_args()
    return args.function(args)


if __name__ == "__main__":
    sys.exit(main())
