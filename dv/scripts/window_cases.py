#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_safety_counts import count_problems  # noqa: E402
from compare_commits import (COMMAND, COMMAND_RESET, DRAIN_LIMIT, DTCM_BASE, DTCM_WINDOW, FATAL_CAUSE,  # noqa: E402
                             FATAL_DRAIN, STATUS, STATUS_FATAL, STATUS_RESETTING, Tally, commit_stream,
                             folder_events, model_problems, read_dump, run_harness, run_spike, spike_mismatch,
                             symbols, write_schedule)

UNIT_SAFETY_FATAL = "COUNTER_8_2"
LOG_SAFETY_FATAL = 0x80000208  # valid, class ERR_FATAL, unit UNIT_SAFETY

# Drain time-out
HELD_WORD = 0x40001100
WINDOW_WORD_VALUE = 0x600DF00D  # window_word of drain_window.S
COMMAND_AFTER_WRITE = 40  # edges from the AW handshake of the held write to the DRAIN_LIMIT write
RELEASE_AFTER_COMMAND = 200  # edges from the COMMAND reset to the write response
READ_EVERY = 50
READS_AFTER_RELEASE = 10
# The window race test bounds stores_idle to 12 cycles after the last AXI
# handshake, and the drained rule needs core_quiet in two cycles after it.
OPEN_BOUND = 14

# Strap hold
ROUNDS = 8
HOLD_AFTER_MARKER = 4  # the DTCM store two instructions behind the marker is fetched by then
HOLD_LENGTH = 90
HOLD_READS = range(8, 49, 10)  # window reads, edges after the strap falls
HOLD_WRITE = 60
HOLD_READ_BACK = 70
WORD_OFFSET = 0x40
WINDOW_WRITE = 0xAB000000

# PPS
PPS_COUNT, PPS_CAPTURE_LO, PPS_CAPTURE_HI = 0x14, 0x18, 0x1C
PPS_FALL = 16600
PPS_SETTLE = 40  # edges after the fall before the first rise
PPS_HELD = 3  # pps_i driven after edge c is sampled at k = c + 1, and the count is held from cycle k + 2


def options(args, *extra):
    return (f"+seed={args.seed}", f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}", *extra)


def kind(events, name):
    return [(cycle, item) for cycle, event_kind, item in events if event_kind == name]


def apb(events, address):
    return [(cycle, int(item["slverr"]), int(item["data"], 16)) for cycle, item in kind(events, "apb")
            if int(item["addr"], 16) == address and item["write"] == "0"]


def release_edge(events):
    return next(cycle for cycle, item in kind(events, "reset") if item["level"] == "1")


def spike_problems(elf, folder, markers=None, tohost=True):
    if run_spike(elf, folder, events=os.path.join(folder, "events.log")).returncode != 0:
        return ["Spike run failed"]
    mismatch = spike_mismatch(commit_stream(os.path.join(folder, "commits.log")),
                              commit_stream(os.path.join(folder, "spike_commits.log"), from_reset=True),
                              tohost=tohost, markers=markers)
    return [f"Spike: {mismatch}"] if mismatch else []


# DRAIN TIME-OUT OF A RUNNING CORE

def drain_case(args, limit, write_edge):
    folder = os.path.join(args.out, f"limit{limit}")
    word = symbols(args.nm, args.elf)["window_word"]
    window = DTCM_WINDOW + word - DTCM_BASE
    start = write_edge + COMMAND_AFTER_WRITE
    release = start + RELEASE_AFTER_COMMAND
    schedule = [(start, True, DRAIN_LIMIT, limit), (start + 4, True, COMMAND, COMMAND_RESET),
                (start + 80, False, STATUS, 0), (start + 82, False, FATAL_CAUSE, 0)]
    reads = range(start + 10, release + READS_AFTER_RELEASE * READ_EVERY, READ_EVERY)
    schedule += [(edge, False, window, 0) for edge in reads]
    dump = reads[-1] + READ_EVERY
    schedule.append((dump - 10, False, STATUS, 0))
    os.makedirs(folder, exist_ok=True)
    path = write_schedule(folder + ".apb", sorted(schedule))
    run_harness(args.harness, folder, args.elf, *options(args, f"+b_hold={HELD_WORD:08x}:{release}",
                                                         f"+apb={path}", f"+apb_dump_at={dump}"))
    events = folder_events(folder)
    problems = [line for line in open(os.path.join(folder, "harness.out")) if line.startswith("FAIL cycle")]

    # TIME-OUT
    command = [cycle for cycle, item in kind(events, "apb") if int(item["addr"], 16) == COMMAND]
    if len(command) != 1:
        return [f"COMMAND reset completed {len(command)} times"], folder
    drain_cycle = command[0] - 1 + max(limit, 1)
    rises = [cycle for cycle, item in kind(events, "fatal") if item["level"] == "1"]
    if rises != [drain_cycle + 2]:
        problems.append(f"fatal_o rise recorded at edges {rises}, expected high from cycle {drain_cycle + 1}, "
                        f"recorded at edge {drain_cycle + 2}")
    status = [(cycle, data) for cycle, slverr, data in apb(events, STATUS)]
    held = STATUS_FATAL | STATUS_RESETTING
    if len(status) != 3 or any(data & held != held for _, data in status):
        problems.append(f"STATUS reads {[(cycle, hex(data)) for cycle, data in status]}, bits 1 and 3 expected")
    causes = [data for _, _, data in apb(events, FATAL_CAUSE)]
    if causes[:1] != [FATAL_DRAIN]:
        problems.append(f"FATAL_CAUSE {[hex(cause) for cause in causes]}, expected 0x{FATAL_DRAIN:x}")
    dumped = {read["reg"]: read["data"] for read in read_dump(os.path.join(folder, "apb_dump.log"))}
    if dumped.get(UNIT_SAFETY_FATAL) != 1 or dumped.get("FATAL_CAUSE") != FATAL_DRAIN:
        problems.append(f"dump: {UNIT_SAFETY_FATAL} {dumped.get(UNIT_SAFETY_FATAL)}, FATAL_CAUSE "
                        f"{dumped.get('FATAL_CAUSE')}, expected one drain time-out")
    stamps = [(read["entry"], read["reg"], read["data"]) for read in read_dump(os.path.join(folder, "apb_dump.log"))
              if read["entry"] is not None]
    entries = [data for _, reg, data in stamps if reg == "LOG_INFO"]
    stamp = [data for _, reg, data in stamps if reg == "LOG_STAMP_LO"]
    expected_stamp = drain_cycle - release_edge(events)
    if entries != [LOG_SAFETY_FATAL] or stamp != [expected_stamp]:
        problems.append(f"log {[hex(entry) for entry in entries]} stamped {stamp}, expected one ERR_FATAL entry "
                        f"of UNIT_SAFETY stamped {expected_stamp}")
    problems += count_problems(folder)

    # The core stops in the spin loop, so Spike is compared up to the last commit
    problems += spike_problems(args.elf, folder, tohost=False)

    # WINDOW AFTER THE RESPONSE
    answers = [cycle for cycle, item in kind(events, "axi") if item["ch"] == "b"]
    if len(answers) != 1 or answers[0] <= release:
        return problems + [f"write responses at {answers}, expected one after edge {release}"], folder
    answer = answers[0]
    value = WINDOW_WORD_VALUE
    early = [cycle for edge, (cycle, slverr, _) in zip(reads, apb(events, window)) if edge < answer and not slverr]
    if early:
        problems.append(f"window reads completing at {early} accepted before the write response at {answer}")
    closed = [(edge, cycle, slverr, data) for edge, (cycle, slverr, data) in zip(reads, apb(events, window))
              if edge >= answer + OPEN_BOUND and (slverr or data != value)]
    if closed:
        edge, cycle, slverr, data = closed[0]
        problems.append(f"{len(closed)} window reads set up from edge {answer + OPEN_BOUND} on failed, the first "
                        f"set up at edge {edge} completed at {cycle} with pslverr {slverr} and 0x{data:08x}, "
                        f"expected 0x{value:08x} ({OPEN_BOUND} edges after the write response at {answer})")
    if len(apb(events, window)) != len(reads):
        problems.append(f"{len(apb(events, window))} window reads completed of {len(reads)}")
    return problems, folder


def drain_timeout(args, tally):
    probe = os.path.join(args.out, "probe")
    run_harness(args.harness, probe, args.elf, *options(args, f"+b_hold={HELD_WORD:08x}:{1 << 40}"))
    writes = [cycle for cycle, item in kind(folder_events(probe), "axi")
              if item["ch"] == "aw" and int(item["addr"], 16) == HELD_WORD]
    if len(writes) != 1:
        return tally("probe", [f"{len(writes)} writes to 0x{HELD_WORD:08x}, expected 1"])
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda limit: drain_case(args, limit, writes[0]), args.limits))
    for limit, (problems, folder) in zip(args.limits, results):
        tally(f"limit{limit}", problems, f"DRAIN_LIMIT {limit}, held write at edge {writes[0]}, run in {folder}")



# STRAP HOLD WITH AN OPEN INTERVAL

def hold_schedule(falls):
    window = DTCM_WINDOW + WORD_OFFSET
    schedule = []
    for round_number, fall in enumerate(falls):
        schedule += [(fall + edge, False, window, 0) for edge in HOLD_READS]
        schedule += [(fall + HOLD_WRITE, True, window, WINDOW_WRITE + round_number + 1),
                     (fall + HOLD_READ_BACK, False, window, 0)]
    return schedule


def held_run(args, folder, falls):
    os.makedirs(args.out, exist_ok=True)
    extra = [f"+apb={write_schedule(folder + '.apb', hold_schedule(falls))}"] if falls else []
    if falls:
        extra.append("+strap_low=" + ",".join(f"{fall}:{HOLD_LENGTH}" for fall in falls))
    run_harness(args.harness, folder, args.elf, *options(args, "+tcm_trace", *extra))
    return folder_events(folder)


def commit_of(events, pc):
    return [(cycle, item) for cycle, item in kind(events, "commit") if int(item["pc"], 16) == pc]


def strap_hold(args, tally):
    names = symbols(args.nm, args.elf)
    falls = []
    for round_number in range(ROUNDS + 1):
        folder = os.path.join(args.out, f"holds{round_number}")
        events = held_run(args, folder, falls)
        if round_number == ROUNDS:
            break
        markers = commit_of(events, names[f"marker_{round_number}"])
        if len(markers) != 1:
            return tally("placement", [f"marker {round_number} committed {len(markers)} times"], folder)
        falls.append(markers[0][0] + HOLD_AFTER_MARKER)

    # ROUNDS
    window = DTCM_WINDOW + WORD_OFFSET
    reads = apb(events, window)
    writes = [(cycle, int(item["slverr"])) for cycle, item in kind(events, "apb")
              if int(item["addr"], 16) == window and item["write"] == "1"]
    expected_marks = {}
    for round_number, fall in enumerate(falls):
        problems = []
        rise = fall + HOLD_LENGTH
        stored = commit_of(events, names[f"store_{round_number}"])
        written = WINDOW_WRITE + round_number + 1
        write = [(cycle, slverr) for cycle, slverr in writes if fall < cycle <= rise]
        if [slverr for _, slverr in write] != [0]:
            problems.append(f"window write of 0x{written:08x} answered {write}, expected accepted once")
        split = write[0][0] if write else rise
        inside = [read for read in reads if fall < read[0] < split]
        accepted = [read for read in inside if not read[1]]
        if len(stored) != 1 or stored[0][0] >= fall + HOLD_READS[0]:
            problems.append(f"DTCM store committed at {[cycle for cycle, _ in stored]}, expected once before the "
                            f"first window read at edge {fall + HOLD_READS[0]}")
        if not accepted:
            problems.append(f"every window read of the hold refused {[cycle for cycle, *_ in inside]}")
        stale = [(cycle, data) for cycle, _, data in accepted if data != 0x1000 + round_number]
        if stale:
            problems.append(f"{len(stale)} of {len(accepted)} accepted window reads before the write returned "
                            f"{sorted({hex(data) for _, data in stale})}, the first completing at {stale[0][0]}, "
                            f"expected the committed store 0x{0x1000 + round_number:08x}")
        back = [(cycle, slverr, data) for cycle, slverr, data in reads if split < cycle <= rise]
        if [(slverr, data) for _, slverr, data in back] != [(0, written)]:
            problems.append(f"read back {back}, expected 0x{written:08x}")
        loaded = commit_of(events, names[f"load_{round_number}"])
        value = [int(item["data"], 16) for _, item in loaded]
        if value != [written]:
            problems.append(f"program loaded {[hex(number) for number in value]} at {[c for c, _ in loaded]}, "
                            f"expected 0x{written:08x}")
        expected_marks[names[f"load_{round_number}"]] = written
        expected_marks[names[f"report_{round_number}"]] = written
        tally(f"round{round_number}", problems, f"strap low after edge {fall} for {HOLD_LENGTH} edges")

    # WHOLE RUN
    problems = [line.strip() for line in open(os.path.join(folder, "harness.out")) if line.startswith("FAIL")]
    problems += model_problems(args.elf, folder)
    problems += spike_problems(args.elf, folder, markers=expected_marks)
    tally("run", problems, f"harness, reference model and Spike on {folder}, loads of the word against the window "
                           "writes")


# PPS HIGH ACROSS THE POWER-UP RESET

def pps_case(args, rise):
    folder = os.path.join(args.out, f"rise{rise}")
    run_harness(args.harness, folder, args.elf,
                *options(args, f"+pps_levels=0:1,{PPS_FALL}:0,{rise}:1"))
    events = folder_events(folder)
    problems = [line.strip() for line in open(os.path.join(folder, "harness.out")) if line.startswith("FAIL")]
    problems += model_problems(args.elf, folder)
    problems += spike_problems(args.elf, folder)

    # READS FROM THE PORT
    # A local device access recorded at edge E was accepted in cycle E - 1
    # and returns the register as it is in that cycle.
    timebase_zero = release_edge(events)
    held = rise + PPS_HELD
    reads, offset = [], None
    for cycle, event_kind, item in events:
        if event_kind == "ldev" and item["write"] == "0":
            offset = (cycle - 1, int(item["offset"], 16))
        elif event_kind == "ldevrsp" and offset:
            reads.append((*offset, int(item["data"], 16)))
            offset = None
    first = reads[:3]
    if [(register, data) for _, register, data in first] != [(PPS_COUNT, 0), (PPS_CAPTURE_LO, 0), (PPS_CAPTURE_HI, 0)]:
        problems.append(f"first reads {[(cycle, hex(register), hex(data)) for cycle, register, data in first]}, "
                        f"expected PPS_COUNT and PPS_CAPTURE zero with pps_i high since before the reset")
    counts = [(cycle, data) for cycle, register, data in reads if register == PPS_COUNT]
    wrong = [(cycle, data) for cycle, data in counts if data != (cycle >= held)]
    if wrong:
        problems.append(f"PPS_COUNT reads {wrong[:3]}, expected 0 before cycle {held} and 1 from it")
    capture = [data for _, register, data in reads if register == PPS_CAPTURE_LO][-1:]
    if capture != [rise + 2 - timebase_zero]:
        problems.append(f"last PPS_CAPTURE_LO {capture}, expected TB of edge cycle {rise + 2} = {rise + 2 - timebase_zero}")
    sides = {cycle - held for cycle, _ in counts if cycle - held in (-1, 0)}
    return problems, sides, folder


def pps_reset(args, tally):
    # The program's timing does not depend on pps_i until the count moves, so
    # the poll reads of a run without the second rise place the rises: one
    # with the count step on a read, and one with the step a cycle after one.
    probe = os.path.join(args.out, "probe")
    run_harness(args.harness, probe, args.elf, *options(args, f"+pps_levels=0:1,{PPS_FALL}:0"))
    polls = [cycle - 1 for cycle, item in kind(folder_events(probe), "ldev")
             if item["write"] == "0" and int(item["offset"], 16) == PPS_COUNT and cycle > PPS_FALL + PPS_SETTLE]
    if len(polls) < 2:
        return tally("probe", [f"{len(polls)} PPS_COUNT reads after edge {PPS_FALL + PPS_SETTLE}"])
    rises = (polls[0] - PPS_HELD, polls[1] - PPS_HELD + 1)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda rise: pps_case(args, rise), rises))
    sides = set()
    for rise, (problems, seen, folder) in zip(rises, results):
        sides |= seen
        tally(f"rise{rise}", problems, f"pps_i high from before the reset, low after edge {PPS_FALL}, high again "
                                       f"after edge {rise}, run in {folder}")
    tally("edge-cycle", [] if sides == {-1, 0} else [f"reads cover {sorted(sides)} around the count step"],
          "PPS_COUNT read in the cycle before the count step and in its first cycle")


# COMMANDS

TESTS = {
    "drain-timeout": (drain_timeout, "test-top-drain-window", "drain-window", "0:0", 40000),
    "strap-hold": (strap_hold, "test-top-strap-window", "strap-window", "0:6", 40000),
    "pps-reset": (pps_reset, "test-top-pps-reset", "pps-reset", "0:6", 40000),
}


def main():
    parser = argparse.ArgumentParser(description="Load window and PPS cases at the ports")
    parser.add_argument("test", choices=TESTS)
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed")
    parser.add_argument("--latency")
    parser.add_argument("--max-cycles", type=int)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limits", type=int, nargs="+", default=[0, 1, 17, 64], help="DRAIN_LIMIT values")
    parser.add_argument("--nm", default=os.environ.get("RV_PREFIX", "riscv64-unknown-elf-") + "nm")
    args = parser.parse_args()
    function, name, seed, latency, max_cycles = TESTS[args.test]
    args.seed = args.seed or seed
    args.latency = args.latency or latency
    args.max_cycles = args.max_cycles or max_cycles
    args.out = os.path.abspath(args.out)
    os.makedirs(args.out, exist_ok=True)
    tally = Tally(name)
    function(args, tally)
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
