#!/usr/bin/env python3

import argparse
import os
import random
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
RUN_TOP_TEST = os.path.join(HERE, "run_top_test.sh")

# Event kinds that an upset run must repeat exactly
COMPARED_KINDS = {"commit", "devret", "trap", "rollback", "axi", "tt", "fatal", "irq", "end", "check"}

REGFILE = "gs_subsystem.u_core.u_regfile.word_q[{}]"
BANK = "gs_subsystem.u_core.u_checkpoint.bank_q[{}][{}]"
JOURNAL = "gs_subsystem.u_core.u_checkpoint.journal_q[*]"
REGFILE_PREFIX, BANK_PREFIX, JOURNAL_PREFIX = (name.split("[")[0] + "[" for name in (REGFILE, BANK, JOURNAL))
UNIT_DECODE, UNIT_CHECKPOINT = 1, 5
ERR_CORRECTED = 0

# Codeword widths of the arrays
WORD_BITS, JOURNAL_BITS = 39, 45

# Registers that ecc_single.S writes once before its loop and reads in every iteration
CONSTANT_REGISTERS = list(range(18, 28))
LOOP_REGISTERS = [5, 6, 7, 11, 12, 13, 14, 28, 29, 30]

# Report windows after the upset edge. A bank word is read by the walker
# within 64 cycles of its upset and reported one cycle later. A journal entry
# drains within the 8 entries ahead of it and is reported one cycle later.
BANK_WINDOW = 1 + 64
JOURNAL_WINDOW = 1 + 8 + 1


def read_events(path):
    events = []
    with open(path) as file:
        for number, line in enumerate(file, 1):
            parts = line.split()
            if len(parts) < 2 or not parts[0].isdigit():
                raise ValueError(f"{path}:{number}: unparsed line: {line.strip()}")
            fields = dict(part.split("=", 1) for part in parts[2:] if "=" in part)
            events.append((int(parts[0]), parts[1], fields))
    return events


def run_harness(args, elf, folder, *extra):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    command = [args.harness, f"+elf={elf}", f"+out={folder}", f"+seed={args.seed}",
               f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}", *extra]
    with open(os.path.join(folder, "harness.out"), "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode


def run_checked(args, elf, folder, *extra):
    """A run checked by the harness, the reference model and Spike."""
    command = [RUN_TOP_TEST, args.harness, elf, folder, f"+seed={args.seed}", f"+axi_latency={args.latency}",
               f"+max_cycles={args.max_cycles}", *extra]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print(result.stdout.rstrip())
    return result.returncode


def traces(folder):
    compared = []
    with open(os.path.join(folder, "events.log")) as file:
        for line in file:
            parts = line.split()
            if len(parts) >= 2 and parts[1] in COMPARED_KINDS:
                compared.append(line)
    with open(os.path.join(folder, "commits.log")) as file:
        commits = file.readlines()
    with open(os.path.join(folder, "tt.log")) as file:
        timetags = file.readlines()
    return compared, commits, timetags


def trace_difference(golden, seen):
    for name, expected, actual in zip(("events.log", "commits.log", "tt.log"), golden, seen):
        for index, (left, right) in enumerate(zip(expected, actual)):
            if left != right:
                return f"{name} differs at compared line {index + 1}: expected '{left.strip()}', seen '{right.strip()}'"
        if len(expected) != len(actual):
            return f"{name} has {len(actual)} compared lines, the fault-free run {len(expected)}"
    return None


def symbol_address(nm, elf, name):
    output = subprocess.run([nm, elf], stdout=subprocess.PIPE, text=True, check=True).stdout
    for line in output.splitlines():
        parts = line.split()
        if len(parts) == 3 and parts[2] == name:
            return int(parts[0], 16)
    raise ValueError(f"{elf}: no symbol {name}")


def report(name, problems, summary):
    for problem in problems[:10]:
        print(f"  {name}: {problem}")
    print(f"{'FAIL' if problems else 'PASS'} {name}: {summary}")
    return not problems


# SINGLE-BIT ARRAY ERRORS

def draw_array_upsets(rng, first, last, spacing):
    upsets = []
    last_bit = {}

    def fresh_bit(path, width):
        bit = rng.randrange(width)
        while bit == last_bit.get(path):
            bit = rng.randrange(width)
        last_bit[path] = bit
        return bit

    kinds = ("regfile", "bank", "journal")
    for index, cycle in enumerate(range(first, last, spacing)):
        kind = kinds[index % len(kinds)]
        if kind == "regfile":
            path = REGFILE.format(rng.choice(CONSTANT_REGISTERS))
            upsets.append((cycle, path, fresh_bit(path, WORD_BITS)))
        elif kind == "bank":
            path = BANK.format(rng.randrange(2), rng.choice(CONSTANT_REGISTERS + LOOP_REGISTERS))
            upsets.append((cycle, path, fresh_bit(path, WORD_BITS)))
        else:
            upsets.append((cycle, JOURNAL, rng.randrange(JOURNAL_BITS)))
    return upsets


def write_upsets(path, upsets):
    with open(path, "w") as file:
        file.writelines(f"{cycle} {target} - {bit}\n" for cycle, target, bit in upsets)


def expected_report(path, spacing):
    """Unit, address and window of the one correction report an upset of this word must give."""
    if path.startswith(REGFILE_PREFIX):
        return UNIT_DECODE, int(path.rsplit("[", 1)[1].rstrip("]")), spacing - 1
    if path.startswith(BANK_PREFIX):
        bank, register = (int(part.rstrip("]")) for part in path[len(BANK_PREFIX):].split("["))
        return UNIT_CHECKPOINT, bank << 5 | register, BANK_WINDOW
    if path.startswith(JOURNAL_PREFIX):
        return UNIT_CHECKPOINT, 0x100 + int(path.rsplit("[", 1)[1].rstrip("]")), JOURNAL_WINDOW
    raise ValueError(f"no report rule for {path}")


def correction_problems(events, spacing):
    problems = []
    upsets = [(cycle, item["path"]) for cycle, kind, item in events if kind == "inject"]
    reports = [(cycle, int(item["unit"]), int(item["class"]), int(item["addr"], 16))
               for cycle, kind, item in events if kind == "error"]
    matched = set()
    for cycle, path in upsets:
        unit, address, window = expected_report(path, spacing)
        found = [index for index, (at, report_unit, _, report_address) in enumerate(reports)
                 if cycle < at <= cycle + window and report_unit == unit and report_address == address]
        if len(found) != 1:
            problems.append(f"upset of {path} after edge {cycle}: {len(found)} reports of unit {unit} "
                            f"address 0x{address:x} within {window} cycles, expected 1")
        for index in found:
            if reports[index][2] != ERR_CORRECTED:
                problems.append(f"upset of {path} after edge {cycle}: reported with class {reports[index][2]}")
        matched.update(found)
    for index, (at, unit, error_class, address) in enumerate(reports):
        if index not in matched:
            problems.append(f"report at edge {at} (unit {unit}, class {error_class}, address 0x{address:x}) "
                            f"has no upset")
    if len(upsets) == 0:
        problems.append("no upset was applied")
    return problems


def evaluate_upset_run(folder, golden, spacing, expected_upsets):
    problems = []
    events = read_events(os.path.join(folder, "events.log"))
    applied = sum(1 for _, kind, _ in events if kind == "inject")
    if applied != expected_upsets:
        problems.append(f"{applied} upsets applied of {expected_upsets}")
    difference = trace_difference(golden, traces(folder))
    if difference:
        problems.append(difference)
    problems += correction_problems(events, spacing)
    return problems


def ecc_single(args):
    golden_folder = os.path.join(args.out, "fault_free")
    if run_checked(args, args.elf, golden_folder) != 0:
        return report("ecc-single", ["fault-free run failed"], "no upset run")
    golden = traces(golden_folder)

    # UPSET WINDOW
    loop = symbol_address(args.nm, args.elf, "loop")
    loop_commits = [cycle for cycle, kind, item in read_events(os.path.join(golden_folder, "events.log"))
                    if kind == "commit" and int(item["pc"], 16) == loop]
    if len(loop_commits) < 2:
        return report("ecc-single", ["the loop does not run in the fault-free run"], "no upset run")
    first, last = loop_commits[0] + 50, loop_commits[-1] - args.spacing
    rng = random.Random(args.seed)
    upsets = draw_array_upsets(rng, first, last, args.spacing)

    # UPSET RUN
    schedule = os.path.join(args.out, "upsets.inject")
    write_upsets(schedule, upsets)
    folder = os.path.join(args.out, "upsets")
    problems = []
    if run_harness(args, args.elf, folder, f"+inject={schedule}") != 0:
        problems.append(f"harness run failed, see {folder}/harness.out")
    problems += evaluate_upset_run(folder, golden, args.spacing, len(upsets))
    counts = {kind: sum(1 for _, path, _ in upsets if kind in path) for kind in ("regfile", "bank_q", "journal")}
    passed = report("ecc-single", problems, f"{len(upsets)} single-bit upsets (register file {counts['regfile']}, "
                    f"checkpoint banks {counts['bank_q']}, journal {counts['journal']}) from edge {first} to {last}, "
                    f"traces equal to the fault-free run and one correction report each")

    # PLANTED CONTROLS
    # A second bit in the first register file upset leaves an uncorrectable
    # word, and a deleted report stands for a correction that was never
    # reported. Both must be caught.
    caught = []
    regfile_first = next(index for index, (_, path, _) in enumerate(upsets) if path.startswith(REGFILE_PREFIX))
    cycle, path, bit = upsets[regfile_first]
    doubled = upsets + [(cycle, path, (bit + 11) % WORD_BITS)]
    control_schedule = os.path.join(args.out, "control_double.inject")
    write_upsets(control_schedule, sorted(doubled))
    control = os.path.join(args.out, "control_double")
    run_harness(args, args.elf, control, f"+inject={control_schedule}")
    found = evaluate_upset_run(control, golden, args.spacing, len(doubled))
    caught.append(report("control-double-bit", [] if found else ["a double-bit register file word was not noticed"],
                         f"{path} bits {bit} and {(bit + 11) % WORD_BITS} after edge {cycle}: "
                         f"{found[0] if found else 'nothing found'}"))

    control = os.path.join(args.out, "control_unreported")
    if os.path.isdir(control):
        shutil.rmtree(control)
    shutil.copytree(folder, control)
    with open(os.path.join(folder, "events.log")) as file:
        lines = file.readlines()
    dropped = next(index for index, line in enumerate(lines)
                   if line.split()[1] == "error" and f"unit={UNIT_DECODE} " in line)
    with open(os.path.join(control, "events.log"), "w") as file:
        file.writelines(lines[:dropped] + lines[dropped + 1:])
    found = correction_problems(read_events(os.path.join(control, "events.log")), args.spacing)
    caught.append(report("control-unreported", [] if found else ["a missing correction report was not noticed"],
                         f"report '{lines[dropped].strip()}' deleted: {found[0] if found else 'nothing found'}"))
    return passed and all(caught)


# WINDOWED WATCHDOG

WDT_OPEN, WDT_CLOSE, WDT_CTRL, WDT_KICK, WDT_COUNT = 0x20, 0x24, 0x28, 0x2C, 0x30
WDT_KEY = 0x4B1C0DE5
UNIT_SAFETY, ERR_FATAL = 8, 2
FATAL_CAUSE_WATCHDOG = 1 << 16
STATUS_FATAL, STATUS_LOCKED = 1 << 1, 1 << 4
LOG_VALID = 1 << 31
RESET_PC = 0x10000000


class Watchdog:
    """The watchdog of the safety manager specification, stepped on the APB completions of a run."""

    def __init__(self):
        self.open = self.close = self.ctrl = 0
        self.zero = None  # first cycle with WDT_COUNT zero
        self.stopped = False
        self.faults = []  # (cycle, kind)
        self.kicks = []   # (cycle, WDT_COUNT, verdict)

    def enabled(self):
        return bool(self.ctrl & 1)

    def advance(self, cycle):
        """Late faults in cycles before this one."""
        while self.enabled() and not self.stopped and self.zero + self.close < cycle:
            self.fault(self.zero + self.close, "late")

    def fault(self, cycle, kind):
        self.faults.append((cycle, kind))
        if self.ctrl & 2:
            self.zero = cycle + 1
        else:
            self.stopped = True

    def count(self, cycle):
        return 0 if not self.enabled() or self.stopped else cycle - self.zero

    def transfer(self, cycle, write, address, data):
        """Expected error response and read data of a transfer that completes at this edge."""
        setup = cycle - 1
        self.advance(setup)
        if not write:
            values = {WDT_OPEN: self.open, WDT_CLOSE: self.close, WDT_CTRL: self.ctrl, WDT_COUNT: self.count(setup)}
            return 0, values.get(address)
        self.advance(cycle)
        if address in (WDT_OPEN, WDT_CLOSE, WDT_CTRL):
            if self.enabled():
                return 1, None
            if address == WDT_OPEN:
                self.open = data
            elif address == WDT_CLOSE:
                self.close = data
            else:
                self.ctrl = data & 3
                if self.enabled():
                    self.zero = cycle + 1
            return 0, None
        if address == WDT_KICK:
            if data != WDT_KEY or not self.enabled():
                return 1, None
            if self.stopped:
                self.kicks.append((cycle, None, "stopped"))
                return 0, None
            count = cycle - self.zero
            if count < self.open:
                self.kicks.append((cycle, count, "early"))
                self.fault(cycle, "early")
            else:
                self.kicks.append((cycle, count, "good"))
                self.zero = cycle + 1
            return 0, None
        return None, None


def read_dump(path):
    reads = []
    with open(path) as file:
        lines = [line.split() for line in file if line.strip()]
    if not lines or lines[0][0] != "start" or lines[-1] != ["end"]:
        raise ValueError(f"{path}: dump incomplete")
    for parts in lines[1:-1]:
        item = dict(part.split("=", 1) for part in parts)
        reads.append((item["reg"], item.get("entry"), int(item["data"], 16), int(item["slverr"])))
    return reads


def watchdog_problems(folder, fatal_action, required, late_required=False):
    problems = []
    events = read_events(os.path.join(folder, "events.log"))
    dump_start = int(open(os.path.join(folder, "apb_dump.log")).readline().split("=")[1])
    watchdog = Watchdog()

    # SCHEDULED TRANSFERS
    for cycle, kind, item in events:
        if kind != "apb" or cycle > dump_start:
            continue
        write, address, data, error = (item["write"] == "1", int(item["addr"], 16), int(item["data"], 16),
                                       int(item["slverr"]))
        expected_error, expected_data = watchdog.transfer(cycle, write, address, data)
        if expected_error is None:
            problems.append(f"transfer to 0x{address:05x} at edge {cycle} is outside this test")
        elif error != expected_error:
            problems.append(f"transfer to 0x{address:05x} at edge {cycle}: pslverr {error}, expected {expected_error}")
        elif expected_data is not None and data != expected_data:
            problems.append(f"read of 0x{address:05x} at edge {cycle}: 0x{data:x}, expected 0x{expected_data:x}")
    watchdog.advance(dump_start)
    faults = len(watchdog.faults)
    dump_end = max(cycle for cycle, kind, _ in events if kind == "apb")
    watchdog.advance(dump_end)
    if len(watchdog.faults) != faults:
        problems.append(f"a fault falls inside the APB dump (edges {dump_start} to {dump_end}), move the dump")
    verdicts = {(verdict, count) for _, count, verdict in watchdog.kicks}
    for case in required:
        if case not in verdicts:
            problems.append(f"case not reached: kick {case[0]} at WDT_COUNT {case[1]}")
    if late_required and not any(kind == "late" for _, kind in watchdog.faults):
        problems.append("case not reached: late fault")

    # FATAL OUTPUT
    rises = [cycle for cycle, kind, item in events if kind == "fatal" and item["level"] == "1"]
    expected_rises = [watchdog.faults[0][0] + 1] if fatal_action and watchdog.faults else []
    if rises != expected_rises:
        problems.append(f"fatal_o rose at {rises}, expected {expected_rises}")

    # RESTART AFTER EACH CONTROLLED RESET
    if not fatal_action:
        commits = [(cycle, int(item["pc"], 16)) for cycle, kind, item in events if kind == "commit"]
        for fault, _ in watchdog.faults:
            quiet = [cycle for cycle, _ in commits if fault + 1 < cycle <= fault + 6]
            restart = [cycle for cycle, pc in commits if fault + 6 < cycle <= fault + 64 and pc == RESET_PC]
            if quiet or not restart:
                problems.append(f"fault at edge {fault}: commits at {quiet} while quiesced, reset PC commits at "
                                f"{restart[:1]}")

    # COUNTERS AND LOG
    dump = read_dump(os.path.join(folder, "apb_dump.log"))
    values = {(name, entry): data for name, entry, data, _ in dump}
    faults = len(watchdog.faults)
    expected = {("FATAL_CAUSE", None): FATAL_CAUSE_WATCHDOG if fatal_action and faults else 0,
                ("LOG_LOST", None): 0}
    for unit in range(9):
        for error_class in range(4):
            expected[(f"COUNTER_{unit}_{error_class}", None)] = \
                faults if (unit, error_class) == (UNIT_SAFETY, ERR_FATAL) else 0
    for key, value in expected.items():
        if values.get(key) != value:
            problems.append(f"{key[0]} reads {values.get(key)}, expected {value}")
    status = values.get(("STATUS", None), 0)
    if status & (STATUS_FATAL | STATUS_LOCKED) != (STATUS_FATAL if fatal_action and faults else 0) | STATUS_LOCKED:
        problems.append(f"STATUS reads 0x{status:x}")
    entries = sorted({int(entry) for name, entry, _, _ in dump if entry is not None})
    if len(entries) != min(faults, 16):
        problems.append(f"{len(entries)} log entries, expected {faults}")
    # TB is zero in the first cycle with rst_ni high, and a fault at edge n
    # is taken in the cycle that starts at edge n - 1.
    release = max(cycle for cycle, kind, item in events if kind == "reset" and item["level"] == "1")
    for entry, (fault, _) in zip(entries, watchdog.faults):
        info = values.get(("LOG_INFO", str(entry)))
        if info != LOG_VALID | ERR_FATAL << 8 | UNIT_SAFETY or values.get(("LOG_ADDR", str(entry))) != 0:
            problems.append(f"log entry {entry}: LOG_INFO 0x{info or 0:x}, expected a fatal event of the safety unit")
        stamp = values.get(("LOG_STAMP_HI", str(entry)), 0) << 32 | values.get(("LOG_STAMP_LO", str(entry)), 0)
        if stamp != fault - 1 - release:
            problems.append(f"log entry {entry}: stamp {stamp}, expected {fault - 1 - release} for the fault at "
                            f"edge {fault}")
    return problems, watchdog


def watchdog(args):
    passed = True
    cases = (("window_fatal", True, {("good", 200), ("good", 400), ("early", 199), ("stopped", None)}, False),
             ("window_reset", False, {("good", 250), ("early", 150), ("good", 350)}, True))
    for name, fatal_action, required, late_required in cases:
        schedule = os.path.join(args.cases, f"{name}.apb")
        folder = os.path.join(args.out, name)
        run_harness(args, args.elf, folder, f"+apb={schedule}", f"+apb_dump_at={args.dump_at}")
        problems = []
        with open(os.path.join(folder, "harness.out")) as file:
            problems += [line.strip() for line in file if line.startswith("FAIL cycle")]
        events = read_events(os.path.join(folder, "events.log"))
        if not any(kind == "end" and item.get("status") == "dumped" for _, kind, item in events):
            problems.append("the run did not end with the APB dump")
            passed = report(name, problems, "no verdict") and passed
            continue
        found, model = watchdog_problems(folder, fatal_action, required, late_required)
        problems += found
        passed = report(name, problems, f"{len(model.kicks)} kicks, faults "
                        f"{', '.join(f'{kind} at {cycle}' for cycle, kind in model.faults)}") and passed

    # PLANTED CONTROL
    # The early kick moved to WDT_COUNT equal to WDT_OPEN stands for a
    # watchdog that takes it as good. The fault the design raised must then
    # disagree with the prediction.
    source = os.path.join(args.out, "window_fatal")
    control = os.path.join(args.out, "control_early_as_good")
    if os.path.isdir(control):
        shutil.rmtree(control)
    shutil.copytree(source, control)
    with open(os.path.join(source, "events.log")) as file:
        lines = file.readlines()
    _, model = watchdog_problems(source, True, set())
    early = next(cycle for cycle, _, verdict in model.kicks if verdict == "early")
    edited = [line.replace(f"{early} apb", f"{early + 1} apb", 1) if line.startswith(f"{early} apb") else line
              for line in lines]
    with open(os.path.join(control, "events.log"), "w") as file:
        file.writelines(edited)
    found, _ = watchdog_problems(control, True, set())
    passed = report("control-early-as-good", [] if found else ["a missed early fault was not noticed"],
                    f"early kick at edge {early} moved one cycle later: {found[0] if found else 'nothing found'}") \
        and passed
    return passed


# PMP REGIONS AND MEMORY MAP

def pmp_regions(args):
    folder = os.path.join(args.out, "pmp_regions")
    passed = report("pmp-regions", [] if run_checked(args, args.elf, folder) == 0 else ["run failed"],
                    "harness, reference model and Spike")

    # PLANTED CONTROL
    # The load that region 12 must refuse is shown as committed, as if the
    # higher-numbered region 13 had decided. The model must reject the log.
    with open(os.path.join(folder, "events.log")) as file:
        lines = file.readlines()
    fault = next(index for index, line in enumerate(lines)
                 if " trap " in line and f"tval=0x{args.refused:08x}" in line and "cause=0x00000005" in line)
    cycle, _, *fields = lines[fault].split()
    pc = dict(field.split("=") for field in fields)["epc"]
    instruction = next(line.split()[3] for line in lines if f" commit pc={pc} " in line)
    lines[fault] = f"{cycle} commit pc={pc} {instruction} priv=0 rd=13 data=0x00000000\n"
    control = os.path.join(args.out, "control_priority")
    copy_run(folder, control, lines)
    return model_rejects("control-priority", args.elf, control, f"load of 0x{args.refused:08x} at {pc} shown as "
                         f"committed") and passed


def copy_run(source, control, lines):
    if os.path.isdir(control):
        shutil.rmtree(control)
    shutil.copytree(source, control)
    with open(os.path.join(control, "events.log"), "w") as file:
        file.writelines(lines)


def model_rejects(name, elf, folder, edit):
    model = os.environ.get("GS_REF_MODEL", "")
    result = subprocess.run([model, "--quiet", elf, "--events", os.path.join(folder, "events.log")],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    mismatches = [line for line in result.stdout.splitlines() if line.startswith("MISMATCH")]
    caught = result.returncode == 1 and mismatches
    return report(name, [] if caught else [f"model status {result.returncode}, no mismatch"],
                  f"{edit}: {mismatches[0] if mismatches else 'nothing found'}")


# INTERRUPT PRIORITY

def irq_priority(args):
    folder = os.path.join(args.out, "irq_priority")
    problems = [] if run_checked(args, args.elf, folder) == 0 else ["run failed"]
    with open(os.path.join(folder, "events.log")) as file:
        lines = file.readlines()
    traps = [index for index, line in enumerate(lines) if " trap interrupt=1 " in line]
    causes = [lines[index].split()[3] for index in traps]
    expected = [f"cause=0x{0x80000010 + line:08x}" for line in range(32)]
    if causes != expected:
        problems.append(f"interrupt causes {causes[:4]}..., expected lines 0 to 31 in order")
    passed = report("irq-priority", problems, f"{len(traps)} interrupts with every line pending")

    # PLANTED CONTROL
    # Lines 3 and 4 taken in the wrong order must disagree with the model.
    if len(traps) < 5:
        return False
    first, second = traps[3], traps[4]
    edited = list(lines)
    edited[first] = lines[first].replace(causes[3], causes[4])
    edited[second] = lines[second].replace(causes[4], causes[3])
    control = os.path.join(args.out, "control_order")
    copy_run(folder, control, edited)
    return model_rejects("control-order", args.elf, control, "lines 3 and 4 swapped") and passed


# DIVIDER LATENCY

# A divide occupies X for this many cycles for every operand (execute specification)
DIVIDE_CYCLES = 34


def is_divide(instruction):
    return instruction & 0x7F == 0x33 and instruction >> 25 == 1 and (instruction >> 12) & 7 >= 4


def divide_gaps(lines):
    """Commit gaps of every divide that directly follows another divide."""
    gaps, previous = [], None
    for line in lines:
        parts = line.split()
        if len(parts) < 4 or parts[1] != "commit":
            continue
        cycle, divide = int(parts[0]), is_divide(int(parts[3].split("=")[1], 16))
        if divide and previous and previous[1]:
            gaps.append((cycle, cycle - previous[0]))
        previous = (cycle, divide)
    return gaps


def divide_problems(lines, expected_count):
    gaps = divide_gaps(lines)
    problems = [f"divide at edge {cycle} commits {gap} cycles after the one before it, expected {DIVIDE_CYCLES}"
                for cycle, gap in gaps if gap != DIVIDE_CYCLES]
    if len(gaps) != expected_count:
        problems.append(f"{len(gaps)} divides behind a divide, expected {expected_count}")
    return problems


def div_latency(args):
    folder = os.path.join(args.out, "div_latency")
    problems = [] if run_checked(args, args.elf, folder) == 0 else ["run failed"]
    with open(os.path.join(folder, "events.log")) as file:
        lines = file.readlines()
    problems += divide_problems(lines, args.divides - 1)
    passed = report("div-latency", problems, f"{args.divides} divides, each {DIVIDE_CYCLES} cycles behind the last")

    # PLANTED CONTROL
    # One divide in the middle of the chain committed a cycle late stands for
    # an operand-dependent latency.
    late = divide_gaps(lines)[len(divide_gaps(lines)) // 2][0]
    edited = [line.replace(f"{late} commit", f"{late + 1} commit", 1) if line.startswith(f"{late} commit") else line
              for line in lines]
    found = divide_problems(edited, args.divides - 1)
    return report("control-late-divide", [] if found else ["a late divide was not noticed"],
                  f"divide at edge {late} moved one cycle later: {found[0] if found else 'nothing found'}") and passed


# UNCORRECTABLE ITCM WORDS

ITCM = "gs_subsystem.u_itcm.g_bank[{}].u_ram.mem[{}]"
ITCM_BASE = 0x10000000
UNIT_FRONTEND, UNIT_SCRUBBER = 0, 6
INSTRUCTION_ACCESS_FAULT = 1

# Every TCM word is read by the walk within this many cycles (requirements, memory scrubbing)
REVISIT_BOUND = 1 << 19


def itcm_path(address):
    word = (address - ITCM_BASE) // 4
    return ITCM.format(word >> 11, word & 0x7FF)


def itcm_fatal_problems(folder, golden_commits, address, upset, check_mtval):
    problems = []
    events = read_events(os.path.join(folder, "events.log"))

    # FIRST FATAL REPORT AND FATAL_O
    fatal_reports = [(cycle, int(item["unit"]), int(item["addr"], 16)) for cycle, kind, item in events
                     if kind == "error" and int(item["class"]) == ERR_FATAL]
    rises = [cycle for cycle, kind, item in events if kind == "fatal" and item["level"] == "1"]
    if not fatal_reports:
        return [f"no fatal report after the upset of 0x{address:08x} at edge {upset}"], None
    cycle, unit, reported = fatal_reports[0]
    if reported != address or unit not in (UNIT_FRONTEND, UNIT_SCRUBBER) or cycle - upset > REVISIT_BOUND:
        problems.append(f"first fatal report at edge {cycle}: unit {unit}, address 0x{reported:08x}")
    if rises != [cycle + 1]:
        problems.append(f"fatal_o rose at {rises}, expected [{cycle + 1}] after the report at edge {cycle}")

    # NOTHING FROM THE BAD WORD COMMITS
    # Instructions fetched before the upset still commit after it, so the
    # rule starts at the report of the first read after the upset. A loop of
    # fewer than seven cycles would need a finer rule.
    commits = [line for line in open(os.path.join(folder, "events.log")) if " commit " in line]
    for line in commits:
        parts = line.split()
        pc, instruction = int(parts[2].split("=")[1], 16), int(parts[3].split("=")[1], 16)
        end = pc + (4 if instruction & 3 == 3 else 2)
        if int(parts[0]) > cycle and pc < address + 4 and end > address:
            problems.append(f"instruction at 0x{pc:08x} with a parcel from the bad word commits at edge {parts[0]}")
    if commits != golden_commits[:len(commits)]:
        index = next(i for i, (left, right) in enumerate(zip(commits, golden_commits)) if left != right) \
            if any(left != right for left, right in zip(commits, golden_commits)) else len(golden_commits)
        problems.append(f"commit {index + 1} differs from the fault-free run: "
                        f"'{commits[index].strip() if index < len(commits) else 'none'}'")

    # FATAL_CAUSE
    # The walk also finds the word if the run goes on long enough, and every
    # unit that reports it sets its own bit.
    dump = read_dump(os.path.join(folder, "apb_dump.log"))
    causes = [data for name, _, data, _ in dump if name == "FATAL_CAUSE"]
    dump_start = int(open(os.path.join(folder, "apb_dump.log")).readline().split("=")[1])
    expected = 0
    for at, report_unit, _ in fatal_reports:
        expected |= 1 << report_unit if at < dump_start else 0
    if causes != [expected] or not expected & 1 << unit:
        problems.append(f"FATAL_CAUSE reads {causes}, expected 0x{expected:x} from the fatal reports")

    # TRAP OF THE BAD INSTRUCTION
    # The writeback specification gives mtval the fetch address.
    if check_mtval:
        for at, kind, item in events:
            if kind == "trap" and at > upset and item["interrupt"] == "0":
                pc, tval = int(item["epc"], 16), int(item["tval"], 16)
                if int(item["cause"], 16) != INSTRUCTION_ACCESS_FAULT or tval not in (pc, address):
                    problems.append(f"trap at edge {at}: cause {item['cause']}, mepc 0x{pc:08x}, mtval 0x{tval:08x}, "
                                    f"expected cause 1 with the fetch address")
    return problems, (cycle, unit)


def itcm_fatal(args):
    passed = True
    fetch_dump, walk_dump = args.upset_at + args.fetch_window, args.spin_upset_at + args.walk_window
    goldens = {}
    for elf, dump_at in ((args.elf, fetch_dump), (args.spin, walk_dump)):
        folder = os.path.join(args.out, "fault_free_" + os.path.basename(elf).split(".")[0])
        run_harness(args, elf, folder, f"+apb_dump_at={dump_at}")
        goldens[elf] = [line for line in open(os.path.join(folder, "events.log")) if " commit " in line]

    # WORDS OF THE LOOP
    # One word holds a whole 32-bit instruction, the other only the second
    # parcel of one that starts two bytes before it.
    loop = symbol_address(args.nm, args.elf, "loop")
    body, seen = [], 0
    for line in goldens[args.elf]:
        pc, instruction = (int(field.split("=")[1], 16) for field in line.split()[2:4])
        seen += pc == loop
        if seen == 1:
            body.append((pc, instruction & 3 == 3))
    fetched = next(pc for pc, wide in body if wide and pc % 4 == 0)
    crossing = next(pc + 2 for pc, wide in body if wide and pc % 4 == 2)
    args.fetched = fetched
    cases = [("fetched_word", args.elf, fetched, args.upset_at, fetch_dump),
             ("second_parcel", args.elf, crossing, args.upset_at, fetch_dump),
             ("walked_word", args.spin, args.walked, args.spin_upset_at, walk_dump)]
    for name, elf, address, upset, dump_at in cases:
        schedule = os.path.join(args.out, f"{name}.inject")
        write_upsets(schedule, [(upset, itcm_path(address), 3), (upset, itcm_path(address), 20)])
        folder = os.path.join(args.out, name)
        run_harness(args, elf, folder, f"+inject={schedule}", f"+apb_dump_at={dump_at}")
        problems, first = itcm_fatal_problems(folder, goldens[elf], address, upset, args.mtval)
        passed = report(name, problems, f"ITCM word 0x{address:08x} with two bad bits after edge {upset}" +
                        (f", reported by unit {first[1]} at edge {first[0]}" if first else "")) and passed

    # PLANTED CONTROL
    # The word is shown as committed again after the upset, as if the bad
    # instruction had executed.
    if not args.mtval:
        source = os.path.join(args.out, "fetched_word")
        with open(os.path.join(source, "events.log")) as file:
            lines = file.readlines()
        good = next(line for line in goldens[args.elf] if f"pc=0x{args.fetched:08x} " in line)
        last = max(index for index, line in enumerate(lines) if " commit " in line)
        at = int(lines[last].split()[0]) + 1
        lines.insert(last + 1, f"{at} commit" + good.split(" commit", 1)[1])
        control = os.path.join(args.out, "control_bad_commit")
        copy_run(source, control, lines)
        found, _ = itcm_fatal_problems(control, goldens[args.elf], args.fetched, args.upset_at, False)
        passed = report("control-bad-commit", [] if found else ["a committed bad instruction was not noticed"],
                        f"commit of 0x{args.fetched:08x} added at edge {at}: {found[0] if found else 'nothing found'}") \
            and passed
    return passed


# ROLLBACK WITH A DEVICE READ OUTSTANDING AND A FULL STORE BUFFER

STORE_BUFFER_ENTRIES = 16
AXI_DEVICE_BASE = 0x80000000


def rollback_full_problems(folder, golden, device_pc, capacity):
    problems = []
    events = read_events(os.path.join(folder, "events.log"))
    rollbacks = [(cycle, int(item["pc"], 16)) for cycle, kind, item in events if kind == "rollback"]
    if len(rollbacks) != 1:
        return [f"{len(rollbacks)} rollbacks, expected 1"]
    rollback, target = rollbacks[0]
    if target != device_pc + 4:
        problems.append(f"rollback to 0x{target:08x}, expected the instruction after the device load")

    # STATE AT THE ROLLBACK
    load = next(cycle for cycle, kind, item in events if kind == "commit" and int(item["pc"], 16) == device_pc)
    reads = [cycle for cycle, kind, item in events
             if kind == "axi" and item["ch"] == "ar" and int(item["addr"], 16) >= AXI_DEVICE_BASE]
    answers = [cycle for cycle, kind, item in events if kind == "axi" and item["ch"] == "r"]
    if not reads or not reads[0] < rollback or not any(answer > rollback for answer in answers):
        problems.append(f"no device read outstanding at the rollback at edge {rollback}")
    held = [int(item["addr"], 16) for cycle, kind, item in events
            if kind == "commit" and "addr" in item and load < cycle < rollback]
    issued = {int(item["addr"], 16) for cycle, kind, item in events
              if kind == "axi" and item["ch"] == "aw" and cycle < rollback}
    if len(held) != capacity or issued & set(held):
        problems.append(f"{len(held)} stores committed behind the device load, {len(issued & set(held))} of them "
                        f"on AXI before the rollback, expected a full buffer of {capacity}")

    # REPLAY AND BUS
    def after(lines, start):
        return [line.split(" ", 1)[1] for line in lines if line.split()[1] == "commit" and int(line.split()[0]) > start]

    with open(os.path.join(folder, "events.log")) as file:
        lines = file.readlines()
    golden_load = next(int(line.split()[0]) for line in golden if f" commit pc=0x{device_pc:08x} " in line)
    if after(lines, rollback) != after(golden, golden_load):
        problems.append("the commits after the rollback differ from the fault-free run after the device load")
    for channel in ("aw", "w", "ar"):
        seen = [line.split(" ", 2)[2].split(" prot")[0] for line in lines if f" axi ch={channel} " in line]
        expected = [line.split(" ", 2)[2].split(" prot")[0] for line in golden if f" axi ch={channel} " in line]
        if seen != expected:
            problems.append(f"AXI {channel} transfers differ from the fault-free run ({len(seen)} against "
                            f"{len(expected)})")
    return problems


def rollback_full(args):
    golden_folder = os.path.join(args.out, "fault_free")
    if run_checked(args, args.elf, golden_folder) != 0:
        return report("rollback-full", ["fault-free run failed"], "no upset run")
    with open(os.path.join(golden_folder, "events.log")) as file:
        golden = file.readlines()
    device_pc = symbol_address(args.nm, args.elf, "device_read")
    load = next(int(line.split()[0]) for line in golden if f" commit pc=0x{device_pc:08x} " in line)

    # UPSET RUN
    schedule = os.path.join(args.out, "upsets.inject")
    write_upsets(schedule, [(load + 2, REGFILE.format(24), 3), (load + 2, REGFILE.format(24), 17)])
    folder = os.path.join(args.out, "upsets")
    problems = []
    if run_harness(args, args.elf, folder, f"+inject={schedule}") != 0:
        problems.append(f"harness run failed, see {folder}/harness.out")
    model = subprocess.run([os.environ.get("GS_REF_MODEL", ""), "--quiet", args.elf, "--events",
                            os.path.join(folder, "events.log")], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                           text=True)
    if model.returncode != 0:
        problems.append(f"model: {model.stdout.strip().splitlines()[-1] if model.stdout.strip() else 'no output'}")
    problems += rollback_full_problems(folder, golden, device_pc, STORE_BUFFER_ENTRIES)
    passed = report("rollback-full", problems, f"x24 with two bad bits after edge {load + 2}, rollback with the "
                    f"device read outstanding and {STORE_BUFFER_ENTRIES} stores held")

    # PLANTED CONTROL
    # A held store written to AXI before the rollback must be caught.
    with open(os.path.join(folder, "events.log")) as file:
        lines = file.readlines()
    at = next(index for index, line in enumerate(lines) if line.split()[1] == "rollback")
    cycle = lines[at].split()[0]
    store = next(line for line in lines[:at] if " commit " in line and " addr=0x4" in line)
    address, data = store.split("addr=")[1].split()[0], store.split("data=")[1].split()[0]
    lines[at:at] = [f"{cycle} axi ch=aw addr={address} size=2 prot=1\n", f"{cycle} axi ch=w data={data} strb=0xf\n"]
    control = os.path.join(args.out, "control_discarded_store")
    copy_run(folder, control, lines)
    found = rollback_full_problems(control, golden, device_pc, STORE_BUFFER_ENTRIES)
    return report("control-discarded-store", [] if found else ["a discarded store on AXI was not noticed"],
                  f"store to {address} written before the rollback: {found[0] if found else 'nothing found'}") \
        and passed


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
LOG_DEPTH = 16


def log_overflow_problems(folder, upsets):
    problems = []
    events = read_events(os.path.join(folder, "events.log"))
    applied = [(cycle, item["path"]) for cycle, kind, item in events if kind == "inject"]
    if applied != [(cycle, path) for cycle, path, _ in upsets]:
        problems.append(f"{len(applied)} upsets applied of {len(upsets)}")
    dump = read_dump(os.path.join(folder, "apb_dump.log"))
    values = {(name, entry): data for name, entry, data, _ in dump}
    units = [UNIT_REGISTERS.index(path) for _, path, _ in upsets]

    # COUNTERS AND LOSS
    expected = {(f"COUNTER_{unit}_{error_class}", None): units.count(unit) if error_class == ERR_CORRECTED else 0
                for unit in range(9) for error_class in range(4)}
    expected[("LOG_LOST", None)] = max(0, len(units) - LOG_DEPTH)
    for key, value in expected.items():
        if values.get(key) != value:
            problems.append(f"{key[0]} reads {values.get(key)}, expected {value}")
    counts = [data for name, _, data, _ in dump if name == "LOG_COUNT"]
    if not counts or counts[0] != min(len(units), LOG_DEPTH):
        problems.append(f"LOG_COUNT reads {counts[:1]}, expected {min(len(units), LOG_DEPTH)}")

    # ENTRIES IN ARRIVAL ORDER
    # An upset after edge n raises its flag in the cycle that starts at edge
    # n + 1, and TB is zero in the first cycle with rst_ni high.
    release = max(cycle for cycle, kind, item in events if kind == "reset" and item["level"] == "1")
    for entry, (cycle, path, _) in enumerate(upsets[:LOG_DEPTH]):
        info = values.get(("LOG_INFO", str(entry)))
        if info != LOG_VALID | ERR_CORRECTED << 8 | UNIT_REGISTERS.index(path):
            problems.append(f"log entry {entry}: LOG_INFO 0x{info or 0:x}, expected unit {UNIT_REGISTERS.index(path)}")
        stamp = values.get(("LOG_STAMP_HI", str(entry)), 0) << 32 | values.get(("LOG_STAMP_LO", str(entry)), 0)
        if stamp != cycle + 1 - release:
            problems.append(f"log entry {entry}: stamp {stamp}, expected {cycle + 1 - release}")
    return problems


def log_overflow(args):
    upsets = [(args.start + args.spacing * index, UNIT_REGISTERS[index % len(UNIT_REGISTERS)], index % 3)
              for index in range(args.upsets)]
    schedule = os.path.join(args.out, "upsets.inject")
    with open(schedule, "w") as file:
        file.writelines(f"{cycle} {path} {'abc'[replica]} 0\n" for cycle, path, replica in upsets)
    folder = os.path.join(args.out, "log_overflow")
    dump_at = upsets[-1][0] + 200
    run_harness(args, args.elf, folder, f"+inject={schedule}", f"+apb_dump_at={dump_at}")
    problems = []
    with open(os.path.join(folder, "harness.out")) as file:
        problems += [line.strip() for line in file if line.startswith("FAIL cycle")]
    problems += log_overflow_problems(folder, upsets)
    passed = report("log-overflow", problems, f"{len(upsets)} replica upsets, one unit after the other, "
                    f"{LOG_DEPTH} logged and {len(upsets) - LOG_DEPTH} lost")

    # PLANTED CONTROL
    # An event dropped without a count in LOG_LOST must be caught.
    control = os.path.join(args.out, "control_uncounted_loss")
    if os.path.isdir(control):
        shutil.rmtree(control)
    shutil.copytree(folder, control)
    with open(os.path.join(folder, "apb_dump.log")) as file:
        lines = file.readlines()
    lost = max(args.upsets - LOG_DEPTH, 1)
    lines = [line.replace(f"data=0x{lost:08x}", f"data=0x{lost - 1:08x}") if "reg=LOG_LOST" in line else line
             for line in lines]
    with open(os.path.join(control, "apb_dump.log"), "w") as file:
        file.writelines(lines)
    found = log_overflow_problems(control, upsets)
    return report("control-uncounted-loss", [] if found else ["an uncounted loss was not noticed"],
                  f"LOG_LOST {lost} edited to {lost - 1}: {found[0] if found else 'nothing found'}") and passed


# CHECKPOINT INTERVALS

# An interval closes at its 64th commit and is committed one or two cycles
# later, when its end marker drains (checkpoint specification).
INTERVAL_COMMITS = 64
RELEASE_LAG = 3


def interval_problems(folder, golden_pcs, device_pc):
    events = read_events(os.path.join(folder, "events.log"))
    rollbacks = [(cycle, int(item["pc"], 16)) for cycle, kind, item in events if kind == "rollback"]
    if len(rollbacks) != 1:
        return [f"{len(rollbacks)} rollbacks, expected 1"], None
    rollback, target = rollbacks[0]
    load = next(cycle for cycle, kind, item in events if kind == "commit" and int(item["pc"], 16) == device_pc)
    done = sum(1 for cycle, kind, _ in events if kind == "commit" and load < cycle < rollback)
    if target not in golden_pcs:
        return [f"rollback to 0x{target:08x}, which is not in the block"], None
    kept = golden_pcs.index(target)
    problems = []
    if kept % INTERVAL_COMMITS or not 0 <= done - kept < INTERVAL_COMMITS + RELEASE_LAG:
        problems.append(f"rollback after {done} commits of the block returns to commit {kept}, expected the last "
                        f"multiple of {INTERVAL_COMMITS} at least {RELEASE_LAG} commits back")
    return problems, (done, kept)


def intervals(args):
    golden_folder = os.path.join(args.out, "fault_free")
    if run_checked(args, args.elf, golden_folder) != 0:
        return report("intervals", ["fault-free run failed"], "no upset run")
    device_pc = symbol_address(args.nm, args.elf, "device_read")
    golden = read_events(os.path.join(golden_folder, "events.log"))
    load = next(cycle for cycle, kind, item in golden if kind == "commit" and int(item["pc"], 16) == device_pc)
    golden_pcs = [int(item["pc"], 16) for cycle, kind, item in golden if kind == "commit" and cycle > load]
    passed = True
    for delay in args.delays:
        folder = os.path.join(args.out, f"delay_{delay}")
        schedule = folder + ".inject"
        write_upsets(schedule, [(load + delay, REGFILE.format(24), 3), (load + delay, REGFILE.format(24), 17)])
        problems = []
        if run_harness(args, args.elf, folder, f"+inject={schedule}") != 0:
            problems.append(f"harness run failed, see {folder}/harness.out")
        model = subprocess.run([os.environ.get("GS_REF_MODEL", ""), "--quiet", args.elf, "--events",
                                os.path.join(folder, "events.log")], stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
        if model.returncode != 0:
            problems.append(f"model: {model.stdout.strip().splitlines()[-1] if model.stdout.strip() else 'no output'}")
        found, counts = interval_problems(folder, golden_pcs, device_pc)
        problems += found
        passed = report(f"interval-{delay}", problems, f"x24 with two bad bits {delay} cycles after the device load" +
                        (f", rollback after {counts[0]} commits to commit {counts[1]}" if counts else "")) and passed

    # PLANTED CONTROL
    # A restore one commit past the interval boundary must be caught.
    source = os.path.join(args.out, f"delay_{args.delays[-1]}")
    with open(os.path.join(source, "events.log")) as file:
        lines = file.readlines()
    at = next(index for index, line in enumerate(lines) if line.split()[1] == "rollback")
    target = int(lines[at].split("pc=")[1], 16)
    moved = golden_pcs[golden_pcs.index(target) + 1]
    lines[at] = lines[at].replace(f"pc=0x{target:08x}", f"pc=0x{moved:08x}")
    control = os.path.join(args.out, "control_off_boundary")
    copy_run(source, control, lines)
    found, _ = interval_problems(control, golden_pcs, device_pc)
    return report("control-off-boundary", [] if found else ["a restore off the boundary was not noticed"],
                  f"rollback target moved to 0x{moved:08x}: {found[0] if found else 'nothing found'}") and passed


def main():
    parser = argparse.ArgumentParser(description="Top-level checks of requirements that no other test reaches.")
    commands = parser.add_subparsers(dest="command", required=True)
    ecc = commands.add_parser("ecc-single", help="single-bit errors in the register file, journal and banks")
    ecc.add_argument("--spacing", type=int, default=300, help="cycles between two upsets")
    wdt = commands.add_parser("watchdog", help="windowed watchdog schedules on a running core")
    wdt.add_argument("--cases", required=True, help="folder of the APB schedules")
    wdt.add_argument("--dump-at", type=int, default=19000, help="edge of the APB dump that ends each run")
    pmp = commands.add_parser("pmp-regions", help="PMP regions 0 to 15 and the memory map edges")
    pmp.add_argument("--refused", type=lambda text: int(text, 0), default=0x2000A040,
                     help="address that region 12 refuses and region 13 would grant")
    irq = commands.add_parser("irq-priority", help="every interrupt line pending at once")
    div = commands.add_parser("div-latency", help="divides with corner operands back to back")
    div.add_argument("--divides", type=int, default=52, help="divide instructions in the program")
    itcm = commands.add_parser("itcm-fatal", help="double-bit errors in ITCM words")
    itcm.add_argument("--spin", required=True, help="program that never fetches the walked word")
    itcm.add_argument("--walked", type=lambda text: int(text, 0), default=0x10001000,
                      help="ITCM word that the spin program never fetches")
    itcm.add_argument("--upset-at", type=int, default=30000)
    itcm.add_argument("--spin-upset-at", type=int, default=17000)
    itcm.add_argument("--fetch-window", type=int, default=2000, help="cycles from the upset to the APB dump")
    itcm.add_argument("--walk-window", type=int, default=1 << 15, help="the same for the walked word")
    itcm.add_argument("--mtval", action="store_true", help="also check mtval of the trap")
    full = commands.add_parser("rollback-full", help="rollback with a device read outstanding and a full buffer")
    log = commands.add_parser("log-overflow", help="more events than log entries")
    log.add_argument("--upsets", type=int, default=20)
    log.add_argument("--start", type=int, default=17000)
    log.add_argument("--spacing", type=int, default=20, help="cycles between two upsets")
    interval = commands.add_parser("intervals", help="rollback targets in a block without early closes")
    interval.add_argument("--delays", type=int, nargs="+", default=[40, 100, 170, 250, 330],
                          help="cycles from the device load to the upset")
    for command in (ecc, wdt, pmp, irq, div, itcm, full, log, interval):
        command.add_argument("--harness", required=True)
        command.add_argument("--elf", required=True)
        command.add_argument("--nm", default="riscv64-unknown-elf-nm")
        command.add_argument("--out", required=True)
        command.add_argument("--seed", required=True)
        command.add_argument("--latency", default="0:6")
        command.add_argument("--max-cycles", type=int, default=1000000)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    passed = {"ecc-single": ecc_single, "watchdog": watchdog, "pmp-regions": pmp_regions, "irq-priority": irq_priority, "div-latency": div_latency, "itcm-fatal": itcm_fatal, "rollback-full": rollback_full, "log-overflow": log_overflow, "intervals": intervals}[args.command](args)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
