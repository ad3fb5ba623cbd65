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

INIT_CYCLES = 16384
BANK = "gs_subsystem.u_core.u_checkpoint.bank_q[{}][{}]"
TCM = "gs_subsystem.u_{}tcm.g_bank[{}].u_ram.mem[{}]"
UNIT_CHECKPOINT, FATAL = 5, 2
FATAL_CAUSE_CHECKPOINT = 1 << UNIT_CHECKPOINT
STATUS_FATAL = 1 << 1
FATAL_CAUSE_WATCHDOG = 1 << 16
SM_WDT_OPEN, SM_WDT_CLOSE, SM_WDT_CTRL, SM_WDT_KICK = 0x00020, 0x00024, 0x00028, 0x0002C
WDT_KEY = 0x4B1C0DE5

# A bank word with two bad bits is reported at most 64 cycles after the first
# cycle it is present (checkpoint specification), and the report sets fatal_o
# in the next cycle (safety manager specification). The upset is applied
# after edge c, so it is present in the cycle ending at edge c + 1.
FATAL_BOUND = 1 + 64 + 1


def seed_number(name):
    value = 0xCBF29CE484222325
    for byte in name.encode():
        value ^= byte
        value = (value * 0x100000001B3) & 0xFFFFFFFFFFFFFFFF
    return value


def harness(args, folder, *extra):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    command = [args.harness, f"+elf={args.elf}", f"+out={folder}", f"+seed={args.seed}", "+axi_latency=0:6",
               "+max_cycles=100000", *extra]
    with open(os.path.join(folder, "harness.out"), "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    return status, open(os.path.join(folder, "harness.out")).read().strip().splitlines()


def write_upsets(folder, upsets):
    path = folder + ".inject"
    with open(path, "w") as file:
        file.writelines(f"{cycle} {target} {replica} {bit}\n" for cycle, target, replica, bit in upsets)
    return path


def main():
    parser = argparse.ArgumentParser(description="APB counters and log against upsets and array errors, and the "
                                                 "fatal output for checkpoint bank errors.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="safety-counts")
    parser.add_argument("--bank-runs", type=int, default=8)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    rng = random.Random(seed_number(args.seed))
    failures = 0

    def report(name, problems, detail):
        nonlocal failures
        failures += bool(problems)
        print(f"{'PASS' if not problems else 'FAIL'} {name}: {detail}")
        for problem in problems[:10]:
            print(f"  {problem}")

    # RUN WITHOUT UPSETS
    status, text = harness(args, os.path.join(args.out, "plain"), "+apb_dump")
    if status != 0:
        print("FAIL safety counts: run without upsets does not pass\n  " + "\n  ".join(text[-5:]))
        return 1
    events = check_safety_counts.read_events(os.path.join(args.out, "plain", "events.log"))
    commits = [cycle for cycle, kind, _ in events if kind == "commit"]
    tohost = min(cycle for cycle, kind, item in events
                 if kind == "axi" and item.get("ch") == "aw" and item.get("addr") == "0x80000000")
    first, last = commits[0] + 4, tohost - 8
    problems, total = check_safety_counts.check(os.path.join(args.out, "plain"), quiet=True)
    if total != 0:
        problems.append(f"{total} events in a run without upsets")
    report("no_upsets", problems, f"every counter and the log empty, seed {args.seed}")

    registers = []
    listing = subprocess.run([args.harness, "+list_tmr"], capture_output=True, text=True).stdout.split("\n")
    for line in listing:
        parts = line.split()
        if len(parts) == 2 and check_safety_counts.unit_of(parts[0]) is not None:
            registers.append((parts[0], int(parts[1])))
    if not registers:
        print("FAIL safety counts: no voted register with a unit rule in +list_tmr")
        return 1

    # REPLICA UPSETS: MORE EVENTS THAN THE LOG HOLDS
    # Distinct cycles give one flag each. Two upsets of one unit in one cycle
    # give one event, two units in one cycle give two, and successive cycles two.
    by_unit = {}
    for path, width in registers:
        by_unit.setdefault(check_safety_counts.unit_of(path), []).append((path, width))
    units = sorted(by_unit)
    cycles = sorted(rng.sample(range(first, last - 40, 3), 24))
    upsets, expected = [], set()
    for cycle in cycles:
        unit = rng.choice(units)
        path, width = rng.choice(by_unit[unit])
        upsets.append((cycle, path, rng.choice("abc"), rng.randrange(width)))
        expected.add((cycle, unit))
    special = last - 30
    pairs = [(special, units[0]), (special, units[0]), (special + 8, units[0]), (special + 8, units[-1]),
             (special + 16, units[1]), (special + 17, units[1])]
    for cycle, unit in pairs:
        path, width = rng.choice(by_unit[unit])
        upsets.append((cycle, path, rng.choice("abc"), rng.randrange(width)))
        expected.add((cycle, unit))
    folder = os.path.join(args.out, "flags")
    status, text = harness(args, folder, f"+inject={write_upsets(folder, upsets)}", "+apb_dump")
    problems = [] if status == 0 else ["harness run failed"] + text[-3:]
    try:
        count_problems, total = check_safety_counts.check(folder, quiet=True)
        problems += count_problems
        if total != len(expected):
            problems.append(f"{total} events predicted, {len(expected)} distinct unit and cycle pairs upset")
    except (OSError, ValueError, KeyError) as error:
        problems.append(f"count check: {error}")
    report("flags", problems, f"{len(upsets)} replica upsets in {len(expected)} unit flag cycles over units "
           f"{units}, the log overflows")

    # SINGLE-BIT TCM ERRORS THAT THE WALK OR A FETCH MEETS IN THE RUN
    walk = [cycle for cycle, kind, item in events if kind == "reset" and item.get("level") == "1"][-1] + 1 + \
        INIT_CYCLES
    words = [("i", 4), ("i", 9), ("d", 2), ("d", 6)]
    upsets = [(walk + 2, TCM.format(side, word >> 11, word & 0x7FF), "-", rng.randrange(39)) for side, word in words]
    folder = os.path.join(args.out, "tcm_single")
    status, text = harness(args, folder, f"+inject={write_upsets(folder, upsets)}", "+apb_dump")
    problems = [] if status == 0 else ["harness run failed"] + text[-3:]
    run_events = check_safety_counts.read_events(os.path.join(folder, "events.log"))
    for side, word in words:
        address = (0x10000000 if side == "i" else 0x20000000) + 4 * word
        found = [item for _, kind, item in run_events if kind == "error" and int(item["addr"], 16) == address]
        if not found or any(int(item["class"]) != 0 for item in found):
            problems.append(f"word 0x{address:08x}: reports {found}, expected corrected reports only")
    try:
        count_problems, total = check_safety_counts.check(folder, quiet=True)
        problems += count_problems
    except (OSError, ValueError, KeyError) as error:
        problems.append(f"count check: {error}")
    report("tcm_single", problems, f"single-bit errors in ITCM words 4 and 9, DTCM words 2 and 6 at the start "
           f"of the walk, {total} events")

    # WATCHDOG FAULT WITH ACTION FATAL
    # A late fault stops the watchdog, so the kicks that follow change nothing.
    enable = first
    close = 150
    schedule = os.path.join(args.out, "watchdog_fatal.apb")
    with open(schedule, "w") as file:
        file.write(f"{enable} write 0x{SM_WDT_OPEN:05x} 0x0\n{enable + 2} write 0x{SM_WDT_CLOSE:05x} 0x{close:x}\n"
                   f"{enable + 4} write 0x{SM_WDT_CTRL:05x} 0x1\n")
        for kick in range(enable + close + 60, enable + close + 400, 50):
            file.write(f"{kick} write 0x{SM_WDT_KICK:05x} 0x{WDT_KEY:08x}\n")
    folder = os.path.join(args.out, "watchdog_fatal")
    status, text = harness(args, folder, f"+apb={schedule}", f"+apb_dump_at={enable + close + 500}")
    problems = [line for line in text if line.startswith("FAIL cycle")]
    run_events = check_safety_counts.read_events(os.path.join(folder, "events.log"))
    enabled = [at for at, kind, item in run_events if kind == "apb" and item.get("addr") == "0x00028"]
    rises = [at for at, kind, item in run_events if kind == "fatal" and item.get("level") == "1"]
    if not enabled or rises != [enabled[0] + 1 + close + 1]:
        problems.append(f"fatal_o rose at {rises}, enable completed at {enabled[:1]}, expected the edge after "
                        f"WDT_COUNT reaches {close}")
    try:
        count_problems, total = check_safety_counts.check(folder, quiet=True)
        problems += count_problems
        if total != 1:
            problems.append(f"{total} events predicted, expected the one fault")
    except (OSError, ValueError, KeyError) as error:
        problems.append(f"count check: {error}")
    dump = check_safety_counts.read_dump(os.path.join(folder, "apb_dump.log")) \
        if os.path.isfile(os.path.join(folder, "apb_dump.log")) else []
    causes = [read["data"] for read in dump if read["reg"] == "FATAL_CAUSE"]
    if causes != [FATAL_CAUSE_WATCHDOG]:
        problems.append(f"FATAL_CAUSE reads {causes}, expected bit 16 alone")
    report("watchdog_fatal", problems, f"WDT_CLOSE {close}, action fatal, kicks after the fault")

    # CHECKPOINT BANK DOUBLE-BIT ERRORS TO FATAL_O
    latencies = []
    for number in range(args.bank_runs):
        bank, register = rng.randrange(2), rng.randrange(1, 32)
        cycle = rng.randrange(first, last)
        bits = rng.sample(range(39), 2)
        target = BANK.format(bank, register)
        folder = os.path.join(args.out, f"bank_{number}")
        status, text = harness(args, folder, f"+inject={write_upsets(folder, [(cycle, target, '-', b) for b in bits])}",
                               f"+apb_dump_at={cycle + 200}")
        problems = [line for line in text if line.startswith("FAIL cycle")]
        run_events = check_safety_counts.read_events(os.path.join(folder, "events.log"))
        rises = [at for at, kind, item in run_events if kind == "fatal" and item.get("level") == "1"]
        ends = [item.get("status") for _, kind, item in run_events if kind == "end"]
        if ends != ["dumped"]:
            problems.append(f"run ended with {ends}, expected the dump after the fatal error")
        if not rises:
            problems.append("fatal_o never rose")
        else:
            latencies.append(rises[0] - cycle)
            if rises[0] - cycle > FATAL_BOUND or rises[0] <= cycle:
                problems.append(f"fatal_o rose {rises[0] - cycle} cycles after the upset, bound {FATAL_BOUND}")
        reports = [at for at, kind, item in run_events if kind == "error" and int(item["unit"]) == UNIT_CHECKPOINT
                   and int(item["class"]) == FATAL and int(item["addr"], 16) == (bank << 5 | register)]
        if not reports:
            problems.append("no ERR_FATAL report of the checkpoint unit for the word")
        elif rises and rises[0] != reports[0] + 1:
            problems.append(f"fatal_o rose at {rises[0]}, report at {reports[0]}, expected the next cycle")
        try:
            count_problems, _ = check_safety_counts.check(folder, quiet=True)
            problems += count_problems
        except (OSError, ValueError, KeyError) as error:
            problems.append(f"count check: {error}")
        dump = check_safety_counts.read_dump(os.path.join(folder, "apb_dump.log")) \
            if os.path.isfile(os.path.join(folder, "apb_dump.log")) else []
        status_reads = [read["data"] for read in dump if read["reg"] == "STATUS"]
        if not status_reads or not status_reads[0] & STATUS_FATAL:
            problems.append(f"STATUS after the fatal error reads {status_reads[:1]}, bit 1 clear")
        causes = [read["data"] for read in dump if read["reg"] == "FATAL_CAUSE"]
        if causes != [FATAL_CAUSE_CHECKPOINT]:
            problems.append(f"FATAL_CAUSE reads {causes}, expected bit {UNIT_CHECKPOINT} alone")
        report(f"bank_{number}", problems, f"bank {bank} register {register} bits {bits} at cycle {cycle}, "
               f"fatal_o {latencies[-1] if rises else '-'} cycles later")
    if latencies:
        print(f"checkpoint bank double-bit error to fatal_o: {min(latencies)} to {max(latencies)} cycles over "
              f"{len(latencies)} runs, bound {FATAL_BOUND}")
    print(f"test-top-safety-counts: {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
