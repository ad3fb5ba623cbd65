#!/usr/bin/env python3

import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import reset_test  # noqa: E402
from check_safety_counts import read_events  # noqa: E402

INIT_CYCLES = 16384
ID, STATUS, COMMAND, FATAL_CAUSE, DRAIN_LIMIT = 0x00000, 0x00004, 0x00008, 0x0000C, 0x00010
WDT_CLOSE, WDT_CTRL, WDT_KICK, WDT_COUNT = 0x00024, 0x00028, 0x0002C, 0x00030
LOG_COUNT, LOG_LOST, LOG_INFO, LOG_ADDR = 0x00040, 0x00044, 0x00050, 0x00054
COUNTER_SAFETY_FATAL = 0x00100 + 16 * 8 + 4 * 2
ID_VALUE = 0x47530100
WDT_KEY = 0x4B1C0DE5
COMMAND_RESET = 0xA5C30002
STATUS_RUN, STATUS_FATAL, STATUS_INIT, STATUS_LOCK = 1, 2, 4, 16
FATAL_WATCHDOG = 1 << 16
LOG_ENTRY_WATCHDOG = (1 << 31) | (2 << 8) | 8  # valid, ERR_FATAL, UNIT_SAFETY
DRAIN_LIMIT_RESET = 4096
TIME_READ_PC = "0x1000000e"  # first timebase read of the timebase program
RECORD = 0x2000E100  # run marker, then TB and MTIME of each run
X31_READ_PC = "0x10000030"  # first read of x31 in the first-interval program
REGFILE_X31 = "gs_subsystem.u_core.u_regfile.word_q[31]"


class Case:
    def __init__(self, name, folder):
        self.name = name
        self.folder = folder
        self.problems = []
        self.detail = ""


def run_harness(args, case, elf, seed, latency, schedule, *extra, checked=True):
    """One run, through the common top-level runner (harness, model, Spike) when checked."""
    if os.path.isdir(case.folder):
        shutil.rmtree(case.folder)
    os.makedirs(case.folder)
    options = [f"+seed={seed}", f"+axi_latency={latency}", "+max_cycles=200000", "+tcm_trace", *extra]
    if schedule:
        options.append(f"+apb={reset_test.write_schedule(case.folder, schedule)}")
    if checked:
        command = [os.path.join(HERE, "run_top_test.sh"), args.harness, elf, case.folder, *options]
    else:
        command = [args.harness, f"+elf={elf}", f"+out={case.folder}", *options]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        case.problems.append("run failed: " + " | ".join(result.stdout.strip().splitlines()[-4:]))
    return read_events(os.path.join(case.folder, "events.log"))


def spike_check(args, case, elf, spike_logs={}):
    """Commits before and after every system reset against Spike from the reset PC.

    The common runner hands the whole events.log to Spike and the model, which
    follow one run from reset only, so a run with a reset after its first
    commit is compared here, as the reset test does.
    """
    if elf not in spike_logs:
        spike_logs[elf] = reset_test.spike_log(args, elf, os.path.basename(elf)[:-4])
    if spike_logs[elf] is None:
        case.problems.append("Spike run failed")
        return
    logs = sorted(name for name in os.listdir(case.folder) if name.startswith("commits.") and
                  name.endswith(".log"))
    for name in logs:
        # A device load still owed its value when rst_ni fell ends the log
        # before the reset without a value.
        commits = [commit for commit in reset_test.compare_commits.parse(os.path.join(case.folder, name))
                   if not commit["pending"]]
        mismatch = reset_test.compare_from(commits, spike_logs[elf])
        if mismatch:
            case.problems.append(f"{name} against Spike: {mismatch}")
    case.detail += f" {len(logs)} commit logs against Spike;"


def tcm_trace(folder):
    changes, fetches = [], []
    with open(os.path.join(folder, "tcm.log")) as file:
        for line in file:
            parts = line.split()
            if parts[1] == "c":
                changes.append((int(parts[0]), parts[2], int(parts[3])))
            elif parts[1:4] == ["i", "core", "r"]:
                fetches.append((int(parts[0]), int(parts[4])))
    return changes, fetches


def releases(events):
    return [cycle for cycle, kind, item in events if kind == "reset" and item["level"] == "1"]


def apb_results(events):
    return [(cycle, item) for cycle, kind, item in events if kind == "apb"]


def expect_reads(case, events, expected):
    """expected: (edge of completion, address, data); each read must complete there without an error."""
    results = {(cycle, int(item["addr"], 16)): item for cycle, item in apb_results(events)
               if item.get("write") == "0"}
    for edge, address, data in expected:
        item = results.get((edge, address))
        if item is None:
            case.problems.append(f"read of 0x{address:05x} did not complete at edge {edge}")
        elif item["slverr"] != "0" or int(item["data"], 16) != data:
            case.problems.append(f"read of 0x{address:05x} at edge {edge}: data {item['data']} slverr "
                                 f"{item['slverr']}, expected 0x{data:08x} without error")


def check_release(case, events, run_edges):
    """Fetch and core_run after every system reset: init_done, then the strap or the RUN command."""
    changes, fetches = tcm_trace(case.folder)
    rises = [cycle for cycle, name, level in changes if name == "core_run" and level == 1]
    for index, release in enumerate(releases(events)):
        end = releases(events)[index + 1] if index + 1 < len(releases(events)) else None
        expected = run_edges[index] if run_edges[index] is not None else release + 1 + INIT_CYCLES

        # The first fetch after a reset or a hold gets the port ahead of a
        # walk slot, and the first walk slot opens in the cycle the strap
        # releases the core.
        fetch = expected
        first = next(((cycle, word) for cycle, word in fetches if cycle > release and (end is None or cycle < end)),
                     None)
        if first != (fetch, 0):
            case.problems.append(f"release at edge {release}: first fetch {first}, expected word 0 at edge "
                                 f"{fetch}")
        rise = next((cycle for cycle in rises if cycle > release and (end is None or cycle < end)), None)
        if rise != expected:
            case.problems.append(f"release at edge {release}: core_run rose at {rise}, expected {expected}")
        case.detail += f" release {release} fetch {first[0] if first else None};"


# CASES

def case_strap(args, smoke_plain):
    """Strap high, a one-cycle system reset in mid-traffic, ID read in the first cycle after it."""
    case = Case("release_strap_one_cycle", os.path.join(args.out, "release_strap_one_cycle"))
    busy = sorted({cycle for cycle, kind, _ in smoke_plain if kind == "axi"})
    edge = busy[len(busy) // 2]
    events = run_harness(args, case, args.smoke, "spec-reset-strap", "0:6", [(edge + 1, False, ID, 0)],
                         f"+reset_at={edge}:1", checked=False)
    spike_check(args, case, args.smoke)
    expect_reads(case, events, [(edge + 3, ID, ID_VALUE)])
    check_release(case, events, [None, None])
    case.detail += f" rst_ni low at edge {edge + 1} only"
    return case


def case_run_command(args):
    """Strap low: the program goes in over the window and the RUN command releases the core."""
    case = Case("release_run_command", os.path.join(args.out, "release_run_command"))
    events = run_harness(args, case, args.smoke, "spec-reset-run", "0:6", [], "+load=apb")
    loads = [int(item["run"]) for _, kind, item in events if kind == "load"]
    if len(loads) != 1:
        case.problems.append(f"{len(loads)} window loads with RUN, expected 1")
        return case
    check_release(case, events, [loads[0] + 1])
    case.detail += f" RUN completed at edge {loads[0]}"
    return case


def case_fatal(args, smoke_plain):
    """Watchdog fatal while the program runs, then a system reset that clears it."""
    case = Case("fatal_then_system_reset", os.path.join(args.out, "fatal_then_system_reset"))
    release = releases(smoke_plain)[0]
    commits = [cycle for cycle, kind, _ in smoke_plain if kind == "commit"]
    fault = (commits[0] + commits[-1]) // 2
    enable = release + 1 + INIT_CYCLES - 200  # WDT_CTRL completes here
    close = fault - enable - 1  # WDT_COUNT is 0 in the cycle after the enable
    reset_edge, length = fault + 200, 2
    after = reset_edge + length
    schedule = [(enable - 4, True, WDT_CLOSE, close), (enable - 2, True, WDT_CTRL, 1),
                (fault + 20, False, STATUS, 0), (fault + 22, False, FATAL_CAUSE, 0),
                (fault + 24, False, WDT_COUNT, 0), (fault + 26, False, LOG_COUNT, 0),
                (fault + 28, False, LOG_INFO, 0), (fault + 30, False, LOG_ADDR, 0),
                (fault + 32, False, COUNTER_SAFETY_FATAL, 0), (fault + 34, True, WDT_KICK, WDT_KEY),
                (fault + 36, False, WDT_COUNT, 0),
                (after, False, FATAL_CAUSE, 0), (after + 2, False, STATUS, 0), (after + 4, False, WDT_CTRL, 0),
                (after + 6, False, LOG_COUNT, 0), (after + 8, False, COUNTER_SAFETY_FATAL, 0),
                (after + 10, False, DRAIN_LIMIT, 0), (after + 12, False, LOG_LOST, 0)]
    events = run_harness(args, case, args.smoke, "spec-reset-fatal", "0:6", schedule,
                         f"+reset_at={reset_edge}:{length}", checked=False)
    spike_check(args, case, args.smoke)

    # THE WRITES AND THE KICK AFTER THE FAULT COMPLETE WITHOUT AN ERROR
    writes = [(cycle, int(item["addr"], 16), item["slverr"]) for cycle, item in apb_results(events)
              if item.get("write") == "1"]
    if writes != [(enable - 2, WDT_CLOSE, "0"), (enable, WDT_CTRL, "0"), (fault + 36, WDT_KICK, "0")]:
        case.problems.append(f"writes completed {writes}")
    expect_reads(case, events, [
        (fault + 22, STATUS, STATUS_RUN | STATUS_FATAL | STATUS_INIT | STATUS_LOCK),
        (fault + 24, FATAL_CAUSE, FATAL_WATCHDOG), (fault + 26, WDT_COUNT, 0), (fault + 28, LOG_COUNT, 1),
        (fault + 30, LOG_INFO, LOG_ENTRY_WATCHDOG), (fault + 32, LOG_ADDR, 0),
        (fault + 34, COUNTER_SAFETY_FATAL, 1), (fault + 38, WDT_COUNT, 0),
        (after + 2, FATAL_CAUSE, 0), (after + 4, STATUS, STATUS_RUN), (after + 6, WDT_CTRL, 0),
        (after + 8, LOG_COUNT, 0), (after + 10, COUNTER_SAFETY_FATAL, 0),
        (after + 12, DRAIN_LIMIT, DRAIN_LIMIT_RESET), (after + 14, LOG_LOST, 0)])

    # FATAL_O FROM THE CYCLE AFTER THE LATE FAULT, NEVER AGAIN AFTER THE RESET
    rises = [cycle for cycle, kind, item in events if kind == "fatal" and item["level"] == "1"]
    if rises != [fault + 1]:
        case.problems.append(f"fatal_o rose at {rises}, expected edge {fault + 1} only")
    tohost = [cycle for cycle, kind, item in events if kind == "commit" and item.get("addr") == "0x80000000"]
    if any(cycle < reset_edge for cycle in tohost):
        case.problems.append(f"TOHOST committed at {tohost[0]}, before the system reset, with fatal_o high")
    changes, _ = tcm_trace(case.folder)
    falls = [cycle for cycle, name, level in changes if name == "core_run" and level == 0 and cycle < reset_edge]
    if falls != [fault + 1]:
        case.problems.append(f"core_run fell at {falls}, expected edge {fault + 1}")
    check_release(case, events, [None, None])
    case.detail += f" late fault in cycle {fault}, rst_ni low after edge {reset_edge} for {length}"
    return case


def case_ctrl_reset(args, traffic_plain_folder, condition):
    """COMMAND reset with AXI transfers owed: nothing is left owed when ctrl_reset rises."""
    name = f"ctrl_reset_{condition}"
    case = Case(name, os.path.join(args.out, name))
    plain = reset_test.Run(traffic_plain_folder, 0, [])
    points = reset_test.traffic_points(plain)[condition]
    if not points:
        case.problems.append(f"the traffic program never reaches {condition}")
        return case
    edge = points[len(points) // 2]
    schedule = [(edge - 2, True, COMMAND, COMMAND_RESET)]
    schedule += [(edge + 2 * k, False, STATUS, 0) for k in range(120)]
    events = run_harness(args, case, args.traffic, "spec-reset-ctrl", "30:40", schedule, checked=False)
    changes, _ = tcm_trace(case.folder)
    pulse = [cycle for cycle, name_, _ in changes if name_ == "ctrl_reset" and cycle > edge][:2]
    fall = next((cycle for cycle, name_, level in changes if name_ == "quiesce" and level == 0 and cycle > edge),
                None)
    if len(pulse) != 2 or fall is None:
        case.problems.append(f"no controlled reset after the command at edge {edge}: ctrl_reset {pulse}, "
                             f"quiesce fall {fall}")
        return case
    counts = {channel: 0 for channel in ("aw", "w", "b", "ar", "r")}
    for cycle, kind, item in events:
        if kind != "axi":
            continue
        if pulse[0] <= cycle < fall:
            case.problems.append(f"AXI {item['ch']} handshake at edge {cycle}, inside the reset "
                                 f"({pulse[0]} to {fall - 1})")
        if cycle < pulse[0]:
            counts[item["ch"]] += 1
    if not (counts["aw"] == counts["w"] == counts["b"] and counts["ar"] == counts["r"]):
        case.problems.append(f"AXI transfers owed when ctrl_reset rose at edge {pulse[0]}: {counts}")
    owed = {channel: 0 for channel in counts}
    for cycle, kind, item in events:
        if kind == "axi" and cycle <= edge:
            owed[item["ch"]] += 1
    if owed["aw"] == owed["b"] and owed["ar"] == owed["r"]:
        case.problems.append(f"nothing owed on AXI when the command completed at edge {edge}: {owed}")

    # STATUS STREAM THROUGH THE SEQUENCE
    reads = [(cycle, item) for cycle, item in apb_results(events) if cycle > edge and item["addr"] == "0x00004"]
    if len(reads) != 120 or any(item["slverr"] != "0" for _, item in reads) or \
            any(b - a != 2 for (a, _), (b, _) in zip(reads, reads[1:])):
        case.problems.append(f"{len(reads)} STATUS reads, expected 120 back to back without error")
    case.detail = (f" command completes at edge {edge}, ctrl_reset {pulse[0]} to {pulse[1] - 1}, run at {fall},"
                   f" owed at the command {owed}")
    return case


def case_timebase(args, seed):
    """COMMAND reset between two timebase reads and two time-tag edges: time runs on as if nothing happened."""
    name = seed.replace("spec-reset-", "ctrl_reset_").replace("-", "_")
    case = Case(name, os.path.join(args.out, name))
    command = 8 + 1 + INIT_CYCLES + 800
    events = run_harness(args, case, args.timebase, seed, "0:6",
                         [(command - 2, True, COMMAND, COMMAND_RESET)], checked=False)
    reads = [cycle for cycle, kind, item in events if kind == "commit" and item["pc"] == TIME_READ_PC]
    stored = {int(item["addr"], 16): int(item["data"], 16) for _, kind, item in events
              if kind == "commit" and item.get("addr", "").startswith("0x2000e1")}
    edges = [(cycle, item["level"]) for cycle, kind, item in events if kind == "tt"]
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
    release = releases(events)[0]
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
    """Double-bit error in a register nothing has written since a reset: the rollback goes to interval 0."""
    name = seed.replace("spec-", "").replace("-", "_")
    case = Case(name, os.path.join(args.out, name))
    first_fetch = 8 + 1 + INIT_CYCLES
    if kind == "system":
        reset_edge, length = first_fetch + 1000, 2
        restart = reset_edge + length + 1 + INIT_CYCLES
        extra, schedule = [f"+reset_at={reset_edge}:{length}"], []
    else:
        reset_edge = first_fetch + 1000
        restart = reset_edge + 6
        extra, schedule = [], [(reset_edge - 2, True, COMMAND, COMMAND_RESET)]
    inject_at = restart + 24
    os.makedirs(case.folder, exist_ok=True)
    inject = os.path.join(args.out, name + ".inject")
    with open(inject, "w") as file:
        file.write("".join(f"{inject_at} {REGFILE_X31} - {bit}\n" for bit in (3, 17)))
    events = run_harness(args, case, args.first_interval, seed, "0:6", schedule,
                         f"+inject={inject}", *extra, checked=False)
    rollbacks = [(cycle, item["pc"]) for cycle, kind_, item in events if kind_ == "rollback"]
    injected = [cycle for cycle, kind_, _ in events if kind_ == "inject"]
    readers = [(cycle, item.get("data")) for cycle, kind_, item in events
               if kind_ == "commit" and item["pc"] == X31_READ_PC and cycle > reset_edge]
    changes, fetches = tcm_trace(case.folder)
    restarts = [cycle for cycle, word in fetches if word == 0 and cycle > reset_edge]
    if not restarts or not readers or not restarts[0] < inject_at < readers[0][0] - 4:
        case.problems.append(f"upset at edge {inject_at} is not between the restart fetch {restarts[:1]} and the "
                             f"first read of x31 {readers[:1]}")
    if len(injected) != 2:
        case.problems.append(f"{len(injected)} upsets applied, expected 2")
    if len(rollbacks) != 1 or rollbacks[0][1] != "0x10000000" or rollbacks[0][0] < inject_at:
        case.problems.append(f"rollbacks {rollbacks}, expected one to the reset PC after edge {inject_at}")
    if not readers or readers[-1][1] != "0x00000000":
        case.problems.append(f"x31 read after the rollback gives {readers[-1:]}, expected zero")
    case.detail = f" {kind} reset at edge {reset_edge}, x31 upset at edge {inject_at}, rollbacks {rollbacks}"
    return case


def main():
    parser = argparse.ArgumentParser(description="System and controlled reset rules of the interface "
                                                 "specification at the top level.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--smoke", required=True)
    parser.add_argument("--traffic", required=True)
    parser.add_argument("--timebase", required=True)
    parser.add_argument("--first-interval", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)

    # RUNS WITHOUT RESET
    smoke_case = Case("smoke_plain", os.path.join(args.out, "smoke_plain"))
    smoke_plain = run_harness(args, smoke_case, args.smoke, "spec-reset-strap", "0:6", [])
    traffic_case = Case("traffic_plain", os.path.join(args.out, "traffic_plain"))
    run_harness(args, traffic_case, args.traffic, "spec-reset-ctrl", "30:40", [], checked=False)
    for case in (smoke_case, traffic_case):
        if case.problems:
            print(f"FAIL {case.name}: " + "; ".join(case.problems))
            return 1

    cases = [case_strap(args, smoke_plain), case_run_command(args), case_fatal(args, smoke_plain)]
    cases += [case_timebase(args, "spec-reset-timebase"), case_timebase(args, "spec-reset-timebase-late")]
    cases += [case_first_interval(args, "system", "spec-first-interval-system"),
              case_first_interval(args, "system", "spec-first-interval-system-late"),
              case_first_interval(args, "controlled", "spec-first-interval-controlled")]
    for condition in ("axi_outstanding", "device_read", "buffer_full"):
        cases.append(case_ctrl_reset(args, traffic_case.folder, condition))
    for case in cases:
        print(f"{'FAIL' if case.problems else 'PASS'} {case.name}:{case.detail}")
        for problem in case.problems[:8]:
            print(f"  {problem}")
    failed = sum(bool(case.problems) for case in cases)
    print(f"spec-reset: {len(cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
