#!/usr/bin/env python3

import argparse
import collections
import concurrent.futures
import copy
import os
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from compare_commits import (Tally, caught, compare, first_difference, folder_events, fresh,  # noqa: E402
                             model_problems, plain, planted_copy, read_tcm, run_checked, run_harness, run_spike,
                             symbols, tcm_control, tcm_fetches, text_of)

HOLD_LENGTHS = (1, 2, 3, 8)
STRAP_TO_CORE_RUN = 2  # strap driven after edge e is registered at edge e + 1, so core_run is low from cycle e + 2
FETCH_TO_COMMIT = 6  # D three cycles after the fetch request, then X, M and W
ITCM_BASE = 0x10000000
IN_FLIGHT = 16  # instructions that the parcel queue, F2 and D to W can hold, with some margin
WINDOW_LEAD = 4  # hold edges before the first fetch of hold_begin
FEWEST_STRADDLING = 14
NEVER = 1 << 40
WFI = 0x10500073
TOHOST = 0x80000000
AXI_CHANNELS = ("aw", "w", "b", "ar", "r")


# TRACES

def options(args):
    return (f"+seed={args.seed}", f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}", "+tcm_trace")


def commits_of(events):
    return [(cycle, int(item["pc"], 16), int(item["instr"], 16), "rd" in item)
            for cycle, kind, item in events if kind == "commit"]


def axi_channels(events):
    return {channel: [item["text"].split(maxsplit=2)[2] for _, kind, item in events
                      if kind == "axi" and item["ch"] == channel] for channel in AXI_CHANNELS}


def core_run_changes(folder):
    return [(cycle, level) for cycle, signal, level in tcm_control(read_tcm(folder)) if signal == "core_run"]


def wide(instr):
    return instr & 3 == 3


def word_of(address):
    return (address - ITCM_BASE) // 4


class Reference:
    """The fault-free run of the seed, and the hold edges taken from it"""

    def __init__(self, folder, begin, end):
        self.folder = folder
        events = folder_events(folder)
        self.commits = text_of(folder, "commits.log").splitlines()
        self.axi = axi_channels(events)
        self.cycles = [cycle for cycle, *_ in commits_of(events)]
        self.fetches = tcm_fetches(read_tcm(folder))
        self.core_run = core_run_changes(folder)
        fetch = next(cycle for cycle, word in self.fetches if word == word_of(begin))
        last = next(cycle for cycle, pc, *_ in commits_of(events) if pc == end)
        self.window = range(fetch - WINDOW_LEAD, last + 1)
        self.straddling = sorted({pc for cycle, pc, instr, _ in commits_of(events)
                                  if begin <= pc < end and wide(instr) and pc % 4 == 2})

    def fetched(self, first, last):
        return any(first <= cycle <= last for cycle, _ in self.fetches)


# CHECKS

def checked_problems(args, folder):
    """The checks of the common runner on a forked run: harness verdict, reference model and Spike"""
    text = text_of(folder, "harness.out").splitlines()
    problems = [line for line in text if line.startswith("FAIL")][:3]
    if not text or not text[-1].startswith("PASS "):
        problems.append("the harness did not end the run with PASS")
    problems += model_problems(args.elf, folder)
    if run_spike(args.elf, folder, events=os.path.join(folder, "events.log")).returncode != 0:
        return problems + ["Spike run failed"]
    report, passed = compare(os.path.join(folder, "commits.log"), os.path.join(folder, "spike_commits.log"))
    return problems + ([] if passed else ["Spike: " + " | ".join(report[:3])])


def up_to_tohost(lines):
    """Commits up to the TOHOST store, after which the core spins until the harness sees the write"""
    end = next((i for i, line in enumerate(lines) if f" mem 0x{TOHOST:08x} " in line), len(lines) - 1)
    return lines[:end + 1]


def stream_problems(reference, folder, events, timed):
    problems = []
    difference = first_difference(up_to_tohost(reference.commits),
                                  up_to_tohost(text_of(folder, "commits.log").splitlines()))
    if difference:
        problems.append(f"commit stream: {difference}")
    seen = axi_channels(events)
    for channel in AXI_CHANNELS:
        difference = first_difference(reference.axi[channel], seen[channel])
        if difference:
            problems.append(f"AXI {channel}: {difference}")
    early = next(((expected, cycle) for expected, (cycle, *_) in zip(reference.cycles, commits_of(events))
                  if cycle < expected), None)
    if timed and early:
        problems.append(f"commit at {early[1]}, before its fault-free cycle {early[0]}")
    return problems


def restart_problems(reference, folder, edge, length, events, counts):
    problems = []
    commits = commits_of(events)
    fall, rise = edge + STRAP_TO_CORE_RUN, edge + STRAP_TO_CORE_RUN + length
    seen = core_run_changes(folder)
    if seen != reference.core_run + [(fall, 0), (rise, 1)]:
        problems.append(f"core_run changes {seen[len(reference.core_run):]}, expected low at {fall}, high at {rise}")
    trace = read_tcm(folder)
    fetches = tcm_fetches(trace)
    during = [cycle for cycle, _ in fetches if fall <= cycle < rise]
    if during:
        problems.append(f"fetch at {during[0]} while core_run is low")

    # RESTART CYCLE
    # A fetch that the fault-free run made during the hold is due in the
    # restart cycle. A wfi that would have committed during the hold waits
    # in W for the release instead, which keeps the parcel queue fuller.
    wfi_held = any(fall <= expected < rise and instr == WFI
                   for expected, (_, _, instr, _) in zip(reference.cycles, commits))
    restart = next(((cycle, word) for cycle, word in fetches if cycle >= rise), None)
    if reference.fetched(fall, rise) and not wfi_held and (restart is None or restart[0] != rise):
        problems.append(f"first fetch after the hold {restart}, expected in the restart cycle {rise}")
    if restart is None or restart[0] != rise or wfi_held:
        return problems

    # HELD INSTRUCTION
    # A restart word fetched again holds the lone first parcel of a 32-bit
    # instruction in its upper half, and that instruction is the first to
    # need it. It may lie on a path that a redirect leaves. An instruction
    # that commits sooner than a fetch in the restart cycle allows was
    # fetched before the hold.
    word = restart[1]
    upper = ITCM_BASE + 4 * word + 2
    later = [(index, commit) for index, commit in enumerate(commits) if commit[0] >= fall][:IN_FLIGHT]
    later = [(index, commit) for index, commit in later if commit[0] >= rise + FETCH_TO_COMMIT]
    lone = next((last for cycle, last in reversed(fetches) if cycle < fall), None) == word
    held = next(((index, commit) for index, commit in later if (
        commit[1] == upper and wide(commit[2]) if lone else
        word_of(commit[1]) == word or wide(commit[2]) and word_of(commit[1] + 2) == word)), None)
    if held is None:
        counts["restart word left by a redirect"] += 1
        return problems

    # It commits six cycles after the restart, one more when it starts in the
    # upper half of the word, and one more again when the refused scrub slot
    # takes the next cycle from its second word. Its fault-free cycle wins
    # when that is later, unless it waits for something itself. A register
    # write also waits for a cycle without a device return.
    index, (cycle, pc, instr, writes) = held
    straddle = pc == upper and wide(instr)
    scrub = any(parts[1:3] == ["i", "scrub"] and int(parts[0]) == rise + 1 for parts in trace)
    counts["lone parcel fetched again"] += lone
    counts["restart in an upper half"] += straddle
    if not plain(instr):
        return problems
    counts["restarts timed"] += 1
    wanted = max(rise + FETCH_TO_COMMIT + straddle + (straddle and scrub), reference.cycles[index])
    returns = {at for at, kind, _ in events if kind == "devret"}
    while writes and wanted in returns:
        wanted += 1
    if cycle != wanted:
        problems.append(f"0x{pc:08x} after the restart at {rise} committed at {cycle}, expected {wanted} "
                        f"(fault-free {reference.cycles[index]})")
    return problems


def hold_problems(args, reference, folder, edge, length, counts):
    if not os.path.isfile(os.path.join(folder, "harness.out")):
        return ["forked run left no harness.out"]
    events = folder_events(folder)
    problems = checked_problems(args, folder) + stream_problems(reference, folder, events, args.timed)
    if args.timed:
        problems += restart_problems(reference, folder, edge, length, events, counts)
    return problems


# PLANTED CONTROLS

def edit_commit(lines, pc):
    """The first commits.log line of pc with its register value inverted"""
    at = next(i for i, line in enumerate(lines) if f" 0x{pc:08x} " in line and " x" in line)
    value = lines[at].split()[-1]
    lines[at] = lines[at].replace(value, f"0x{~int(value, 16) & 0xFFFFFFFF:08x}")
    return lines, f"line {at + 1} of commits.log"


def edit_device_read(lines):
    at = next(i for i, line in enumerate(lines) if " axi ch=ar addr=0x8" in line)
    return lines[:at + 1] + lines[at:], f"device read at line {at + 1} of events.log made twice"


def edit_restart_fetch(rise):
    def edit(lines):
        at = next(i for i, line in enumerate(lines) if line.startswith(f"{rise} i core r "))
        lines[at] = lines[at].replace(f"{rise} ", f"{rise + 1} ", 1)
        return lines, f"restart fetch moved from {rise} to {rise + 1}"
    return edit


def restarted(folder, edge, length):
    rise = edge + STRAP_TO_CORE_RUN + length
    return any(parts[:4] == [str(rise), "i", "core", "r"] for parts in read_tcm(folder))


def controls(args, tally, reference, source, edge, length, straddling):
    events = folder_events(source)
    out = os.path.join(args.out, args.seed)

    # A hold that is never released must end at the cycle watchdog
    folder = os.path.join(out, "control_never_released")
    never = run_harness(args.harness, os.path.join(out, "control_parent"), args.elf, *options(args),
                        f"+fork_list={write_fork_list(out, [(folder, reference.window.start, NEVER)])}")
    text = text_of(folder, "harness.out") if os.path.isfile(os.path.join(folder, "harness.out")) else ""
    watchdog = [line for line in text.splitlines() if "cycle watchdog expired" in line]
    tally("control-never-released", [] if watchdog and never.status == 0 else ["the cycle watchdog did not expire"],
          watchdog[0] if watchdog else "no watchdog line")

    # The expected stream edited by one instruction
    reference_copy = copy.copy(reference)
    reference_copy.commits, what = edit_commit(list(reference.commits), straddling)
    found = stream_problems(reference_copy, source, events, args.timed)
    caught(tally, "expected-stream", found, what)

    # Planted copies of the held run
    folder = os.path.join(out, "control_spike")
    what = planted_copy(source, folder, lambda lines: edit_commit(lines, straddling), "commits.log")
    report, passed = compare(os.path.join(folder, "commits.log"), os.path.join(folder, "spike_commits.log"))
    caught(tally, "spike", [] if passed else report, what)
    folder = os.path.join(out, "control_device_read")
    what = planted_copy(source, folder, edit_device_read)
    caught(tally, "device-read", stream_problems(reference, folder, folder_events(folder), args.timed), what)
    if args.timed:
        folder = os.path.join(out, "control_restart")
        what = planted_copy(source, folder, edit_restart_fetch(edge + STRAP_TO_CORE_RUN + length), "tcm.log")
        found = restart_problems(reference, folder, edge, length, folder_events(folder), collections.Counter())
        caught(tally, "restart-fetch", found, what)


def write_fork_list(out, cases):
    path = os.path.join(out, f"fork_list_{len(cases)}.txt")
    with open(path, "w") as file:
        file.writelines(f"{folder} +strap_low={edge}:{length}\n" for folder, edge, length in cases)
    return path


def main():
    parser = argparse.ArgumentParser(description="Core held on the boot strap in mid-program")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--latency", default="0:0")
    parser.add_argument("--timed", action="store_true", help="check the restart cycle and the held instruction")
    parser.add_argument("--max-cycles", type=int, default=40000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--lengths", type=int, nargs="+", default=HOLD_LENGTHS)
    parser.add_argument("--keep", action="store_true", help="keep the folders of passing held runs")
    parser.add_argument("--nm", default=os.environ.get("RV_PREFIX", "riscv64-unknown-elf-") + "nm")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    tally = Tally(f"test-top-run-hold {args.seed}")
    out = os.path.join(args.out, args.seed)

    # FAULT-FREE RUN
    names = symbols(args.nm, args.elf)
    args.symbols = (names["hold_begin"], names["hold_end"])
    base = os.path.join(out, "fault_free")
    fresh(base)
    status, text = run_checked(args.harness, args.elf, base, *options(args))
    if status != 0:
        tally("fault-free run", text.strip().splitlines()[-4:])
        return tally.finish()
    reference = Reference(base, *args.symbols)
    straddling = reference.straddling
    tally("straddling", [] if len(straddling) >= FEWEST_STRADDLING else [f"at least {FEWEST_STRADDLING} wanted"],
          f"{len(straddling)} 32-bit instructions start at an address with bit 1 set in the window")

    # HELD RUNS
    cases = [(os.path.join(out, f"hold{length}_at{edge}"), edge, length)
             for length in args.lengths for edge in reference.window]
    parent = run_harness(args.harness, os.path.join(out, "parent"), args.elf, *options(args),
                         f"+fork_list={write_fork_list(out, cases)}", f"+fork_jobs={args.jobs}")
    if parent.status != 0 or text_of(parent.folder, "commits.log") != text_of(base, "commits.log"):
        tally("parent run", ["the run that forks the held runs differs from the fault-free run"])
    counts = collections.Counter()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda case: hold_problems(args, reference, *case, counts), cases))
    for (folder, edge, length), problems in zip(cases, results):
        tally(os.path.basename(folder), problems, f"strap low after edge {edge} for {length}")
    print(f"window {reference.window.start} to {reference.window.stop - 1}, " +
          ", ".join(f"{name} {count}" for name, count in sorted(counts.items())))
    if args.timed:
        tally("lone parcel", [] if counts["lone parcel fetched again"] else ["no hold dropped a lone parcel"])

    # CONTROLS
    # On a passing run that was held for the longest length and restarted at once
    source = next((case for case, problems in zip(cases, results)
                   if not problems and case[2] == max(args.lengths) and restarted(*case)), None)
    if source is None:
        tally("controls", ["no passing held run to plant faults in"])
    else:
        controls(args, tally, reference, *source, straddling[0])
    for (folder, _, _), problems in zip(cases, results):
        if not problems and not args.keep:
            shutil.rmtree(folder)
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
