#!/usr/bin/env python3

import argparse
import os
import random
import shutil
import subprocess
import sys

from check_safety_counts import (AXI_DEVICE_BASE, BANK_PATH, CLASSES, CORRECTED, FATAL, FATAL_WATCHDOG, ITCM_BASE,
                                 LOG_DEPTH, RESET_PC, REVISIT_BOUND, STATUS_FATAL, STATUS_LOCK, TCM_PATH,
                                 UNIT_CHECKPOINT, UNIT_SAFETY, UNITS, WDT_CLOSE, WDT_COUNT, WDT_CTRL, WDT_KEY, WDT_KICK,
                                 WDT_OPEN, Tally, dump_start, fresh, read_dump, read_events, run_harness, write_upsets)

HERE = os.path.dirname(os.path.abspath(__file__))

# Event kinds that an upset run must repeat exactly
COMPARED_KINDS = {"commit", "devret", "trap", "rollback", "axi", "tt", "fatal", "irq", "end", "check"}

REGFILE = "gs_subsystem.u_core.u_regfile.word_q[{}]"
JOURNAL = "gs_subsystem.u_core.u_checkpoint.journal_q[*]"
REGFILE_PREFIX, BANK_PREFIX, JOURNAL_PREFIX = (name.split("[")[0] + "[" for name in (REGFILE, BANK_PATH, JOURNAL))

UNIT_FRONTEND, UNIT_DECODE, UNIT_SCRUBBER = 0, 1, 6
LOG_VALID = 1 << 31
WORD_BITS, JOURNAL_BITS = 39, 45
STORE_BUFFER_ENTRIES = 16


# RUNS AND LOGS

def read_lines(folder, name="events.log"):
    with open(os.path.join(folder, name)) as file:
        return file.readlines()


def folder_events(folder):
    return read_events(os.path.join(folder, "events.log"))


def dump_values(folder):
    """Registers read by the APB dump, keyed by name and log entry, and the dump's first edge."""
    path = os.path.join(folder, "apb_dump.log")
    values = {}
    for read in read_dump(path):
        values.setdefault((read["reg"], read["entry"]), read["data"])
    return values, dump_start(path)


def harness_run(args, elf, folder, *extra):
    run = run_harness(args.harness, folder, elf, f"+seed={args.seed}", f"+axi_latency={args.latency}",
                      f"+max_cycles={args.max_cycles}", *extra)

    # The harness exits with status 1 when a run ends at its APB dump. Only the
    # FAIL lines of such a run count.
    dumped = any(option.startswith("+apb_dump_at=") for option in extra)
    return run.failures() + ([] if run.status == 0 or dumped else [f"harness run failed, see {folder}"])


def run_checked(args, elf, folder):
    """A fault-free run checked by the harness, the reference model and Spike."""
    command = [os.path.join(HERE, "run_top_test.sh"), args.harness, elf, folder, f"+seed={args.seed}",
               f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}"]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print(result.stdout.rstrip())
    return result.returncode == 0


def upset_run(args, elf, folder, upsets, *extra):
    return harness_run(args, elf, folder, f"+inject={write_upsets(folder, upsets)}", *extra)


def double(cycle, path, bits=(3, 17)):
    return [(cycle, path, "-", bit) for bit in bits]


def model_problems(elf, folder):
    result = subprocess.run([os.environ.get("GS_REF_MODEL", ""), "--quiet", elf, "--events",
                             os.path.join(folder, "events.log")], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    lines = result.stdout.strip().splitlines()
    mismatches = [line for line in lines if line.startswith("MISMATCH")]
    return [] if result.returncode == 0 else mismatches[:1] or [f"model: {lines[-1] if lines else 'no output'}"]


def traces(folder):
    compared = [line for line in read_lines(folder) if line.split()[1] in COMPARED_KINDS]
    return compared, read_lines(folder, "commits.log"), read_lines(folder, "tt.log")


def trace_difference(golden, seen):
    for name, expected, actual in zip(("events.log", "commits.log", "tt.log"), golden, seen):
        for index, (left, right) in enumerate(zip(expected, actual)):
            if left != right:
                return [f"{name} differs at compared line {index + 1}: expected '{left.strip()}', "
                        f"seen '{right.strip()}'"]
        if len(expected) != len(actual):
            return [f"{name} has {len(actual)} compared lines, the fault-free run {len(expected)}"]
    return []


def first_commit(events, pc):
    return next(cycle for cycle, kind, item in events if kind == "commit" and int(item["pc"], 16) == pc)


def release_edge(events):
    return max(cycle for cycle, kind, item in events if kind == "reset" and item["level"] == "1")


def symbol_address(args, name):
    output = subprocess.run([args.nm, args.elf], stdout=subprocess.PIPE, text=True, check=True).stdout
    for line in output.splitlines():
        parts = line.split()
        if len(parts) == 3 and parts[2] == name:
            return int(parts[0], 16)
    raise ValueError(f"{args.elf}: no symbol {name}")


def control(args, tally, name, source, edit, check, log="events.log"):
    """A copy of a run with one log edited by the planted fault, which the check must catch."""
    folder = os.path.join(args.out, "control_" + name.replace("-", "_"))
    fresh(folder)
    shutil.copytree(source, folder, dirs_exist_ok=True)
    lines, what = edit(read_lines(source, log))
    with open(os.path.join(folder, log), "w") as file:
        file.writelines(lines)
    found = check(folder)
    tally(f"control-{name}", [] if found else ["the planted fault was not caught"],
          f"{what}: {found[0] if found else 'nothing found'}")


# SINGLE-BIT ARRAY ERRORS

# Registers that ecc_single.S writes once before its loop and reads in every iteration
CONSTANT_REGISTERS = list(range(18, 28))
LOOP_REGISTERS = [5, 6, 7, 11, 12, 13, 14, 28, 29, 30]

# Report windows after the upset edge. The walker reads a bank word within 64
# cycles of its upset, a journal entry drains behind at most 8 others, and
# each report follows one cycle later (checkpoint specification).
BANK_WINDOW, JOURNAL_WINDOW = 1 + 64, 1 + 8 + 1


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
        return UNIT_CHECKPOINT, int(path[len(BANK_PREFIX)]) << 5 | index, BANK_WINDOW
    if path.startswith(JOURNAL_PREFIX):
        return UNIT_CHECKPOINT, 0x100 + index, JOURNAL_WINDOW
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
    return problems


def ecc_single(args, tally):
    golden_folder = os.path.join(args.out, "fault_free")
    if not run_checked(args, args.elf, golden_folder):
        return tally("ecc-single", ["fault-free run failed"], "no upset run")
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
    problems = upset_run(args, args.elf, folder, upsets) + problems_of(folder, len(upsets))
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
    upset_run(args, args.elf, folder_doubled, doubled)
    found = problems_of(folder_doubled, len(doubled))
    tally("control-double-bit", [] if found else ["the planted fault was not caught"],
          f"{path} bits {bit} and {(bit + 11) % WORD_BITS} after edge {cycle}: "
          f"{found[0] if found else 'nothing found'}")

    def delete_report(lines):
        index = next(index for index, line in enumerate(lines) if f" error unit={UNIT_DECODE} " in line)
        return lines[:index] + lines[index + 1:], f"report '{lines[index].strip()}' deleted"

    control(args, tally, "unreported", folder, delete_report, lambda folder: correction_problems(folder, args.spacing))


# WINDOWED WATCHDOG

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

    def transfer(self, cycle, write, address, data):
        """Expected error response and read data of a transfer that completes at this edge."""
        setup = cycle - 1
        self.advance(setup)
        if not write:
            count = 0 if not self.enabled() or self.stopped else setup - self.zero
            return 0, {WDT_OPEN: self.open, WDT_CLOSE: self.close, WDT_CTRL: self.ctrl, WDT_COUNT: count}.get(address)
        self.advance(cycle)
        if address in (WDT_OPEN, WDT_CLOSE, WDT_CTRL):
            if self.enabled():
                return 1, None
            if address == WDT_CTRL:
                self.ctrl = data & 3
                self.zero = cycle + 1
            elif address == WDT_OPEN:
                self.open = data
            else:
                self.close = data
            return 0, None
        if address != WDT_KICK:
            return None, None
        if data != WDT_KEY or not self.enabled():
            return 1, None
        count = None if self.stopped else cycle - self.zero
        verdict = "stopped" if self.stopped else "early" if count < self.open else "good"
        self.kicks.append((cycle, count, verdict))
        if verdict == "early":
            self.fault(cycle, "early")
        elif verdict == "good":
            self.zero = cycle + 1
        return 0, None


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
        problems = harness_run(args, args.elf, folder, f"+apb={os.path.join(args.cases, name + '.apb')}",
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

def pmp_regions(args, tally):
    folder = os.path.join(args.out, "pmp_regions")
    tally("pmp-regions", [] if run_checked(args, args.elf, folder) else ["run failed"],
          "harness, reference model and Spike")

    # PLANTED CONTROL
    # The load that region 12 refuses is shown as committed, as if the
    # higher-numbered region 13 had decided.
    def grant(lines):
        index = next(index for index, line in enumerate(lines) if " trap " in line and
                     f"tval=0x{args.refused:08x}" in line and "cause=0x00000005" in line)
        pc = lines[index].split("epc=")[1].split()[0]
        instruction = next(line.split()[3] for line in lines if f" commit pc={pc} " in line)
        lines[index] = f"{lines[index].split()[0]} commit pc={pc} {instruction} priv=0 rd=13 data=0x00000000\n"
        return lines, f"load of 0x{args.refused:08x} at {pc} shown as committed"

    control(args, tally, "priority", folder, grant, lambda folder: model_problems(args.elf, folder))


def irq_priority(args, tally):
    folder = os.path.join(args.out, "irq_priority")
    problems = [] if run_checked(args, args.elf, folder) else ["run failed"]
    causes = [line.split()[3] for line in read_lines(folder) if " trap interrupt=1 " in line]
    if causes != [f"cause=0x{0x80000010 + line:08x}" for line in range(32)]:
        problems.append(f"interrupt causes {causes[:4]}..., expected lines 0 to 31 in order")
    tally("irq-priority", problems, f"{len(causes)} interrupts with every line pending")

    # PLANTED CONTROL
    def swap(lines):
        traps = [index for index, line in enumerate(lines) if " trap interrupt=1 " in line]
        first, second = lines[traps[3]], lines[traps[4]]
        lines[traps[3]], lines[traps[4]] = first.replace(causes[3], causes[4]), second.replace(causes[4], causes[3])
        return lines, "lines 3 and 4 taken in the other order"

    control(args, tally, "order", folder, swap, lambda folder: model_problems(args.elf, folder))


# A divide occupies X for this many cycles for every operand (execute specification)
DIVIDE_CYCLES = 34


def is_divide(instruction):
    return instruction & 0x7F == 0x33 and instruction >> 25 == 1 and (instruction >> 12) & 7 >= 4


def divide_problems(folder, count):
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
    return problems + ([] if len(gaps) == count else [f"{len(gaps)} divides behind a divide, expected {count}"])


def div_latency(args, tally):
    folder = os.path.join(args.out, "div_latency")
    problems = ([] if run_checked(args, args.elf, folder) else ["run failed"]) + \
        divide_problems(folder, args.divides - 1)
    tally("div-latency", problems, f"{args.divides} divides, each {DIVIDE_CYCLES} cycles behind the last")

    # PLANTED CONTROL
    # A divide in the middle of the chain one cycle late stands for an
    # operand-dependent latency.
    def delay(lines):
        divides = [index for index, line in enumerate(lines)
                   if " commit " in line and is_divide(int(line.split("instr=")[1].split()[0], 16))]
        index = divides[len(divides) // 2]
        cycle = int(lines[index].split()[0])
        lines[index] = lines[index].replace(f"{cycle} ", f"{cycle + 1} ", 1)
        return lines, f"divide at edge {cycle} moved one cycle later"

    control(args, tally, "late-divide", folder, delay, lambda folder: divide_problems(folder, args.divides - 1))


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
                                for problem in harness_run(args, elf, folder, f"+apb_dump_at={dump_at}")]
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
        problems = upset_run(args, elf, folder, double(upset, TCM_PATH.format("i", word >> 11, word & 0x7FF), (3, 20)),
                             f"+apb_dump_at={dump_at}")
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
    golden_folder = os.path.join(args.out, "fault_free")
    if not run_checked(args, args.elf, golden_folder):
        return tally("rollback-full", ["fault-free run failed"], "no upset run")
    golden = read_lines(golden_folder)
    device_pc = symbol_address(args, "device_read")
    upset = first_commit(folder_events(golden_folder), device_pc) + 2
    folder = os.path.join(args.out, "upsets")
    problems = upset_run(args, args.elf, folder, double(upset, REGFILE.format(24)))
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
    golden_folder = os.path.join(args.out, "fault_free")
    if not run_checked(args, args.elf, golden_folder):
        return tally("intervals", ["fault-free run failed"], "no upset run")
    device_pc = symbol_address(args, "device_read")
    golden = folder_events(golden_folder)
    load = first_commit(golden, device_pc)
    block = [(int(item["pc"], 16), int(item["instr"], 16), "devload" in item)
             for cycle, kind, item in golden if kind == "commit" and cycle > load]
    for delay in args.delays:
        folder = os.path.join(args.out, f"delay_{delay}")
        problems = upset_run(args, args.elf, folder, double(load + delay, REGFILE.format(24)))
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
    problems = upset_run(args, args.elf, folder, upsets, f"+apb_dump_at={upsets[-1][0] + 200}")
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


def main():
    parser = argparse.ArgumentParser(description="Top-level checks of requirements that no other test reaches.")
    commands = parser.add_subparsers(dest="command", required=True)

    def command(name, function, summary):
        sub = commands.add_parser(name, help=summary)
        sub.set_defaults(function=function)
        sub.add_argument("--harness", required=True)
        sub.add_argument("--elf", required=True)
        sub.add_argument("--nm", default="riscv64-unknown-elf-nm")
        sub.add_argument("--out", required=True)
        sub.add_argument("--seed", required=True)
        sub.add_argument("--latency", default="0:6")
        sub.add_argument("--max-cycles", type=int, default=1000000)
        return sub

    ecc = command("ecc-single", ecc_single, "single-bit errors in the register file, journal and banks")
    ecc.add_argument("--spacing", type=int, default=300, help="cycles between two upsets")
    wdt = command("watchdog", watchdog, "windowed watchdog schedules on a running core")
    wdt.add_argument("--cases", required=True, help="folder of the APB schedules")
    wdt.add_argument("--dump-at", type=int, default=19000, help="edge of the APB dump that ends each run")
    pmp = command("pmp-regions", pmp_regions, "PMP regions 0 to 15 and the memory map edges")
    pmp.add_argument("--refused", type=lambda text: int(text, 0), default=0x2000A040,
                     help="address that region 12 refuses and region 13 would grant")
    command("irq-priority", irq_priority, "every interrupt line pending at once")
    div = command("div-latency", div_latency, "divides with corner operands back to back")
    div.add_argument("--divides", type=int, default=52, help="divide instructions in the program")
    itcm = command("itcm-fatal", itcm_fatal, "double-bit errors in ITCM words")
    itcm.add_argument("--spin", required=True, help="program that never fetches the walked word")
    itcm.add_argument("--walked", type=lambda text: int(text, 0), default=0x10001000)
    itcm.add_argument("--upset-at", type=int, default=30000)
    itcm.add_argument("--spin-upset-at", type=int, default=17000)
    itcm.add_argument("--fetch-window", type=int, default=2000, help="cycles from the upset to the APB dump")
    itcm.add_argument("--walk-window", type=int, default=1 << 15, help="the same for the walked word")
    itcm.add_argument("--mtval", action="store_true", help="also check mtval of the trap")
    command("rollback-full", rollback_full, "rollback with a device read outstanding and a full buffer")
    interval = command("intervals", intervals, "rollback targets in a block without early closes")
    interval.add_argument("--delays", type=int, nargs="+", default=[40, 90, 130, 200, 280, 360],
                          help="cycles from the device load to the upset")
    log = command("log-overflow", log_overflow, "more events than log entries")
    log.add_argument("--upsets", type=int, default=20)
    log.add_argument("--start", type=int, default=17000)
    log.add_argument("--spacing", type=int, default=20, help="cycles between two upsets")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    tally = Tally(f"test-top-{args.command}" + ("-mtval" if getattr(args, "mtval", False) else ""))
    args.function(args, tally)
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
