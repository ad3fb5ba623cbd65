#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
RUN_SPIKE = os.path.join(HERE, "..", "spike", "run_spike.sh")
RUN_TOP_TEST = os.path.join(HERE, "run_top_test.sh")

LINE = re.compile(r"core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
TIMEBASE_SUMMARY = re.compile(r"timebase: (\d+) reads, .* \((\d+) late\), (\d+) tt edges match, (\d+) PPS edges, "
                              r"(\d+) steps")
DEVICE_SUMMARY = re.compile(r"devices: (\d+) accesses on AXI and the local port, (\d+) duplicated")

# MEMORY MAP
RESET_PC = 0x10000000
ITCM_BASE, DTCM_BASE = 0x10000000, 0x20000000
AXI_MEMORY_BASE, AXI_DEVICE_BASE = 0x40000000, 0x80000000
TOHOST = AXI_DEVICE_BASE
STEP_LO, STEP_HI, STEP_CTRL = 0x008, 0x00C, 0x010  # local port offsets of the timebase step registers
TCM_WORDS = 16384
INIT_CYCLES = 16384
WORD_BITS, JOURNAL_BITS = 39, 45
RESTORE_WINDOW = 128
MRET = 0x30200073
SPIKE_RETRIES = 6

# mcycle, mcycleh, cycle, cycleh, time, timeh
MASKED_CSRS = {0xB00, 0xB80, 0xC00, 0xC80, 0xC01, 0xC81}
# The same and the retire counters, which a rollback moves apart from Spike
ROLLBACK_CSRS = MASKED_CSRS | {0xB02, 0xB82, 0xC02, 0xC82}

# UPSET TARGETS
REGFILE = "gs_subsystem.u_core.u_regfile.word_q[{}]"
JOURNAL = "gs_subsystem.u_core.u_checkpoint.journal_q[*]"
TCM_PATH = "gs_subsystem.u_{}tcm.g_bank[{}].u_ram.mem[{}]"
BANK_PATH = "gs_subsystem.u_core.u_checkpoint.bank_q[{}][{}]"

# SAFETY MANAGER
UNITS = ("frontend", "decode", "execute", "lsu", "csr", "checkpoint", "scrubber", "timebase", "safety")
CLASSES = ("corrected", "rolled_back", "fatal", "bus")
UNIT_FRONTEND, UNIT_DECODE, UNIT_LSU, UNIT_CHECKPOINT, UNIT_SCRUBBER, UNIT_SAFETY = 0, 1, 3, 5, 6, 8
CORRECTED, ROLLED_BACK, FATAL, BUS = 0, 1, 2, 3
ID, STATUS, COMMAND, FATAL_CAUSE, DRAIN_LIMIT = 0x00, 0x04, 0x08, 0x0C, 0x10
WDT_OPEN, WDT_CLOSE, WDT_CTRL, WDT_KICK, WDT_COUNT = 0x20, 0x24, 0x28, 0x2C, 0x30
LOG_COUNT, LOG_LOST, LOG_POP = 0x40, 0x44, 0x48
LOG_INFO, LOG_ADDR, LOG_STAMP_LO, LOG_STAMP_HI = 0x50, 0x54, 0x58, 0x5C
COUNTERS = 0x100
ITCM_WINDOW, DTCM_WINDOW = 0x40000, 0x50000
ID_VALUE = 0x47530100
WDT_KEY = 0x4B1C0DE5
COMMAND_RESET = 0xA5C30002
DRAIN_LIMIT_RESET = 4096
STATUS_RUN, STATUS_FATAL, STATUS_INIT, STATUS_RESETTING, STATUS_LOCK = 1, 2, 4, 8, 16
FATAL_WATCHDOG, FATAL_DRAIN = 1 << 16, 1 << 17
STROBE_WORD = 0xF
LOG_REGISTERS = {LOG_COUNT: "LOG_COUNT", LOG_LOST: "LOG_LOST", LOG_INFO: "LOG_INFO", LOG_ADDR: "LOG_ADDR",
                 LOG_STAMP_LO: "LOG_STAMP_LO", LOG_STAMP_HI: "LOG_STAMP_HI"}

# Event kinds that an upset run must repeat cycle for cycle
COMPARED_KINDS = {"commit", "devret", "trap", "rollback", "axi", "tt", "fatal", "irq", "end", "check"}


# RUN FOLDERS
def fresh(folder):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)


def read_lines(folder, name="events.log"):
    with open(os.path.join(folder, name)) as file:
        return file.readlines()


def text_of(folder, name):
    with open(os.path.join(folder, name)) as file:
        return file.read()


def fields(parts):
    return dict(part.split("=", 1) for part in parts if "=" in part)


def read_events(path, rollback_first=True):
    events = []
    with open(path) as file:
        for number, line in enumerate(file, 1):
            tokens = line.split()
            if not tokens:
                continue
            if len(tokens) < 2 or not tokens[0].isdigit():
                raise ValueError(f"{path}:{number}: unparsed line: {line.strip()}")
            event = fields(tokens[2:])
            event.update(cycle=int(tokens[0]), kind=tokens[1], text=line.rstrip("\n"))
            events.append(event)

    # A trap in the cycle of a rollback is applied on top of the restored state
    for index in range(len(events) - 1 if rollback_first else 0):
        first, second = events[index], events[index + 1]
        if first["kind"] == "trap" and second["kind"] == "rollback" and first["cycle"] == second["cycle"]:
            events[index], events[index + 1] = second, first
    return events


def events_of(folder):
    return read_events(os.path.join(folder, "events.log"))


def event_tuples(path):
    return [(event["cycle"], event["kind"], event) for event in read_events(path, rollback_first=False)]


def folder_events(folder):
    return event_tuples(os.path.join(folder, "events.log"))


def read_dump(path):
    reads = []
    with open(path) as file:
        lines = [line.split() for line in file if line.strip()]
    if not lines or lines[0][0] != "start" or lines[-1] != ["end"]:
        raise ValueError(f"{path}: dump incomplete (no start or end line)")
    for parts in lines[1:-1]:
        item = fields(parts)
        if not {"cycle", "reg", "data", "slverr"} <= item.keys():
            raise ValueError(f"{path}: unparsed line: {' '.join(parts)}")
        reads.append({"cycle": int(item["cycle"]), "reg": item["reg"], "entry": item.get("entry"),
                      "data": int(item["data"], 16), "slverr": int(item["slverr"])})
    return reads


def dump_start(path):
    with open(path) as file:
        parts = file.readline().split()
    if len(parts) != 2 or parts[0] != "start" or not parts[1].startswith("cycle="):
        raise ValueError(f"{path}: no start line")
    return int(parts[1].split("=", 1)[1])


def read_tcm(folder):
    with open(os.path.join(folder, "tcm.log")) as file:
        return [line.split() for line in file]


def tcm_control(lines):
    return [(int(parts[0]), parts[2], int(parts[3])) for parts in lines if parts[1] == "c"]


def tcm_fetches(lines):
    return [(int(parts[0]), int(parts[4])) for parts in lines if parts[1:4] == ["i", "core", "r"]]


def write_schedule(path, transfers):
    with open(path, "w") as file:
        for edge, write, address, data in transfers:
            file.write(f"{edge} write 0x{address:05x} 0x{data:08x}\n" if write else f"{edge} read 0x{address:05x}\n")
    return path


def write_upsets(folder, upsets):
    path = folder + ".inject"
    with open(path, "w") as file:
        file.writelines(f"{cycle} {target} {replica} {bit}\n" for cycle, target, replica, bit in upsets)
    return path


def double(cycle, path, bits=(3, 17)):
    return [(cycle, path, "-", bit) for bit in bits]


def dtcm_path(word):
    return TCM_PATH.format("d", (word >> 11) & 7, word & 0x7FF)


def seed_number(name):
    """64-bit FNV-1a, the hash the harness uses for its seeds"""
    value = 0xCBF29CE484222325
    for byte in name.encode():
        value = ((value ^ byte) * 0x100000001B3) & 0xFFFFFFFFFFFFFFFF
    return value


def symbols(nm, elf):
    output = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
    return {parts[2]: int(parts[0], 16) for parts in map(str.split, output.splitlines()) if len(parts) == 3}


# HARNESS
class HarnessRun:
    def __init__(self, folder, status, text):
        self.folder = folder
        self.status = status
        self.text = text
        self._events = None

    @property
    def events(self):
        if self._events is None:
            self._events = folder_events(self.folder)
        return self._events

    def kind(self, name):
        return [(cycle, item) for cycle, kind, item in self.events if kind == name]

    def failures(self):
        return [line for line in self.text if line.startswith("FAIL cycle")]

    def releases(self):
        return [cycle for cycle, item in self.kind("reset") if item["level"] == "1"]

    def rises(self):
        return [cycle for cycle, item in self.kind("fatal") if item["level"] == "1"]


def run_harness(harness, folder, elf, *options):
    fresh(folder)
    with open(os.path.join(folder, "harness.out"), "w") as out:
        status = subprocess.run([harness, f"+elf={elf}", f"+out={folder}", *options], stdout=out,
                                stderr=subprocess.STDOUT).returncode
    return HarnessRun(folder, status, text_of(folder, "harness.out").strip().splitlines())


def harness(args, folder, elf=None, *options, upsets=(), schedule=(), checked=False, **settings):
    """A run under the test's seed, AXI latency and cycle limit, which settings can override. A checked run goes
    through the common runner, which adds the reference model and Spike."""
    seed, latency, max_cycles = (settings[key] if key in settings else getattr(args, key)
                                 for key in ("seed", "latency", "max_cycles"))
    fresh(folder)
    if upsets:
        options += (f"+inject={write_upsets(folder, upsets)}",)
    if schedule:
        options += (f"+apb={write_schedule(folder + '.apb', sorted(schedule, key=lambda line: line[0]))}",)
    options = (f"+seed={seed}", f"+axi_latency={latency}", f"+max_cycles={max_cycles}", *options)
    if not checked:
        return run_harness(args.harness, folder, elf or args.elf, *options)
    status, output = run_checked(args.harness, elf or args.elf, folder, *options)
    return HarnessRun(folder, status, output.strip().splitlines())


def run_checked(harness, elf, folder, *options):
    """A run checked by the harness, the reference model and Spike, with the runner's output"""
    result = subprocess.run([RUN_TOP_TEST, harness, elf, folder, *options], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    return result.returncode, result.stdout


def list_registers(harness):
    out = subprocess.run([harness, "+list_tmr"], capture_output=True, text=True, check=True).stdout
    return [(path, int(width)) for path, width in (line.split() for line in out.splitlines())]


def traces(folder, apb_dump=False):
    """Compared events, commits.log and tt.log of a run. The APB dump after TOHOST takes longer when the log holds
    more entries, so with it every trace ends at the TOHOST write of a passing run."""
    if not all(os.path.isfile(os.path.join(folder, name)) for name in ("events.log", "commits.log", "tt.log")):
        return None
    events = [line.rstrip("\n") for line in read_lines(folder) if line.split(maxsplit=2)[1:2] and
              line.split(maxsplit=2)[1] in COMPARED_KINDS]
    commits, tt = text_of(folder, "commits.log").splitlines(), text_of(folder, "tt.log").splitlines()
    cut = next((i for i, line in enumerate(events) if f" ch=aw addr=0x{TOHOST:08x} " in line), None)
    if not apb_dump or cut is None or not any(line.split()[1] == "end" and "status=pass" in line for line in events):
        return events, commits, tt
    last = int(events[cut].split()[0])
    stop = next((i for i, line in enumerate(commits) if f" mem 0x{TOHOST:08x} " in line), len(commits) - 1)
    return events[:cut + 1], commits[:stop + 1], [line for line in tt if int(line.split()[0]) <= last]


def first_difference(expected, seen):
    for left, right in zip(expected, seen):
        if left != right:
            return f"expected '{left}', seen '{right}'"
    if len(expected) == len(seen):
        return None
    index = min(len(expected), len(seen))
    return f"missing '{expected[index]}'" if len(expected) > len(seen) else f"extra '{seen[index]}'"


def trace_difference(golden, seen):
    if seen is None:
        return ["run left no trace files"]
    for name, expected, actual in zip(("events.log", "commits.log", "tt.log"), golden, seen):
        difference = first_difference(expected, actual)
        if difference:
            return [f"{name} differs from the fault-free run: {difference}"]
    return []


# REFERENCE MODEL AND SPIKE
def run_model(model, elf, events, timebase=True, late_allowed=False):
    """Problems the reference model finds in an events file and the tt.log beside it, and its timebase figures"""
    status = subprocess.run([model or "", elf, "--events", events, "--quiet"], capture_output=True, text=True)
    lines = status.stdout.strip().splitlines()
    match = TIMEBASE_SUMMARY.search(status.stdout)
    figures = dict(zip(("reads", "late", "edges", "pulses", "steps"), map(int, match.groups()))) if match else {}
    devices = DEVICE_SUMMARY.search(status.stdout)
    if devices:
        figures["device_accesses"], figures["duplicated"] = map(int, devices.groups())
    problems = [] if status.returncode == 0 else ["reference model: " + " | ".join(lines[:1] + lines[-1:])]
    if timebase and not match:
        problems.append("reference model printed no timebase summary")
    elif timebase and figures["late"] and not late_allowed:
        problems.append(f"reference model: {figures['late']} time-tag entries fire after their time")
    return figures, problems


def model_problems(elf, folder, model=None):
    return run_model(model or os.environ.get("GS_REF_MODEL"), elf, os.path.join(folder, "events.log"),
                     timebase=False)[1]


def run_spike(elf, folder, events=None, limit=None):
    environment = {**os.environ, "GS_SPIKE_EVENTS": events} if events else None
    return subprocess.run([RUN_SPIKE, elf, folder] + ([str(limit)] if limit else []), capture_output=True, text=True,
                          env=environment)


def spike_log(elf, folder):
    """Spike's commits from the reset PC, None when Spike fails"""
    if run_spike(elf, folder).returncode != 0:
        return None
    return commit_stream(os.path.join(folder, "spike_commits.log"), from_reset=True) or None


# COMMIT LOGS
def parse(path):
    commits = []
    with open(path) as file:
        for number, text in enumerate(file, 1):
            match = LINE.match(text.rstrip("\n"))
            if not match:
                continue
            priv, pc, instr, rest = match.groups()
            tokens = rest.split()
            registers, stores, pending = {}, [], False
            i = 0
            while i < len(tokens):
                token = tokens[i]
                if re.fullmatch(r"x\d+", token) and i + 1 < len(tokens):
                    if token != "x0":
                        registers[int(token[1:])] = int(tokens[i + 1], 16)
                    i += 2
                elif token == "mem":
                    # A store has an address and a value, a load only an address
                    if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                        stores.append((int(tokens[i + 1], 16), tokens[i + 2]))
                        i += 3
                    else:
                        i += 2
                elif token == "pending":
                    pending = True
                    i += 1
                else:
                    i += 2  # CSR write, which the trace does not carry
            commits.append({"line": number, "priv": int(priv), "pc": int(pc, 16), "instr": instr,
                            "registers": registers, "stores": stores, "pending": pending})
    return commits


def commit_stream(path, from_reset=False):
    """Commits of a --log-commits file in the form of the rollback stream. Spike's boot ROM runs first, so its
    log is taken from the reset PC."""
    commits = parse(path) if os.path.exists(path) else []
    start = next((i for i, c in enumerate(commits) if c["pc"] == RESET_PC), len(commits)) if from_reset else 0
    return [{"pc": c["pc"], "instr": int(c["instr"], 16), "priv": c["priv"], "line": c["line"],
             "pending": c["pending"], "rd": next(iter(c["registers"].items()), None),
             "store": next(((a, int(v, 16), (len(v) - 2) // 2) for a, v in c["stores"]), None)}
            for c in commits[start:]]


def reads_csr(instr, csrs):
    return instr & 3 == 3 and instr & 0x7F == 0x73 and (instr >> 12) & 7 != 0 and (instr >> 20) in csrs


def describe(commit):
    if commit is None:
        return "nothing"
    register = f" x{commit['rd'][0]}=0x{commit['rd'][1]:08x}" if commit["rd"] else ""
    store = " mem 0x{:08x} 0x{:0{}x}".format(commit["store"][0], commit["store"][1], 2 * commit["store"][2]) \
        if commit["store"] else ""
    width = 8 if commit["instr"] & 3 == 3 else 4
    return f"priv {commit['priv']} pc 0x{commit['pc']:08x} (0x{commit['instr']:0{width}x}){register}{store}"


def tohost_index(commits):
    return next((i for i, c in enumerate(commits) if c["store"] and c["store"][0] == TOHOST), None)


def differences(mine, theirs, masked=MASKED_CSRS, whole=False, markers=None, limit=1):
    """Commits of a stream, up to its TOHOST store, that differ from Spike's, as (index, what differs, commit, Spike's
    commit). A read of a masked CSR is compared by its register only. With whole, Spike must end where the stream
    does. A run marker (markers maps its PC to its value) writes the run count in place of Spike's value."""
    mine = mine[:tohost_index(mine)]
    found = []
    for index in range(max(len(mine), len(theirs)) if whole else len(mine)):
        commit = mine[index] if index < len(mine) else None
        expected = theirs[index] if index < len(theirs) else None
        if commit is None or expected is None:
            return found + [(index, ["missing commit"], commit, expected)]
        problems = [field for field in ("priv", "pc", "instr") if commit[field] != expected[field]]
        if commit.get("pending"):
            problems.append("device load value never returned")
        if markers and commit["pc"] in markers:
            seen = [value for value in ((commit["rd"] or (0, None))[1], (commit["store"] or (0, None))[1])
                    if value is not None]
            if seen != [markers[commit["pc"]]]:
                problems.append(f"run marker {seen}, expected {markers[commit['pc']]}")
        else:
            if not reads_csr(expected["instr"], masked) and commit["rd"] != expected["rd"]:
                problems.append("register write")
            if reads_csr(expected["instr"], masked) and (commit["rd"] or (0,))[0] != (expected["rd"] or (0,))[0]:
                problems.append("register written")
            if commit["store"] != expected["store"]:
                problems.append("store")
        if problems:
            found.append((index, problems, commit, expected))
            if len(found) >= limit:
                break
    return found


def spike_mismatch(commits, spike, tohost=True, **options):
    """The first difference from Spike as one line, None when there is none. Without tohost a stream that stops
    early is compared up to its last commit."""
    if tohost and tohost_index(commits) is None:
        return "no committed store to TOHOST"
    for index, problems, commit, expected in differences(commits, spike, **options):
        where = f" (cycle {commit['cycle']})" if commit and "cycle" in commit else ""
        return f"commit {index}{where}: {', '.join(problems)}, expected {describe(expected)}, seen {describe(commit)}"
    return None


def compare(harness_log, spike_log, max_report=10):
    """Report lines of a harness commit log against Spike's, and whether they match"""
    dut, ref = commit_stream(harness_log), commit_stream(spike_log, from_reset=True)
    if not ref:
        return [f"FAIL {spike_log}: no commit at the reset PC"], False
    end = tohost_index(dut)
    if end is None:
        return [f"FAIL {harness_log}: no committed store to TOHOST"], False
    report = []
    for index, problems, mine, theirs in differences(dut, ref, whole=True, limit=max_report):
        where = f"harness line {mine['line']}" if mine else "harness end"
        report += [f"FAIL commit {index} ({where}): {', '.join(problems)}", f"  expected {describe(theirs)}",
                   f"  seen     {describe(mine)}"]
    if report:
        return report, False
    return [f"PASS {end} commits match, TOHOST store at harness line {dut[end]['line']}"], True


# ROLLBACK STREAM
def plain(instr):
    """Neither a load, a store, a system instruction nor a divide, which can reach W later after a restore"""
    if instr & 3 != 3:
        quadrant, funct3 = instr & 3, (instr >> 13) & 7
        jalr = quadrant == 2 and funct3 == 4 and (instr >> 2) & 31 == 0 and (instr >> 12) & 1
        return (quadrant, funct3) not in ((0, 2), (2, 2), (0, 6), (2, 6)) and not jalr
    opcode = instr & 0x7F
    divide = opcode == 0x33 and instr >> 25 == 1 and (instr >> 12) & 7 >= 4
    return opcode not in (0x03, 0x23, 0x73, 0x0F) and not divide


# A divide occupies X for this many cycles for every operand (execute specification)
DIVIDE_CYCLES = 34


def is_divide(instruction):
    return instruction & 0x7F == 0x33 and instruction >> 25 == 1 and (instruction >> 12) & 7 >= 4


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def successor(commit, registers):
    """PC after a committed instruction, None after mret"""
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


def commit_key(commit, values=True):
    key = [commit["pc"], commit["instr"], commit["priv"], commit.get("store")]
    if values and not reads_csr(commit["instr"], ROLLBACK_CSRS):
        key.append(commit.get("rd"))
    return tuple(key)


class Run:
    """Commit stream of a run with every rollback applied, each restore point chosen among the boundaries whose
    dropped commits the replay repeats (choices gives another rank for a rollback number)"""

    def __init__(self, events, choices=None):
        self.events = events
        self.choices = choices or {}
        self.kept = []  # commits and traps of the edited stream
        self.discarded = []
        self.dropped = set()  # event indices of the dropped commits and traps
        self.rollbacks = []
        self.problems = []
        self.restore_samples = []  # (cycles to the first commit, whether that commit is plain)
        self.build()

    def build(self):
        pending_devload = []
        rollback = None
        for at, event in enumerate(self.events):
            kind = event["kind"]
            if kind == "commit":
                commit = self.commit_from(event, at)
                if commit["devload"]:
                    pending_devload.append(commit)
                self.kept.append(commit)
                if rollback is not None:
                    rollback["after"].append(commit)
                    if "first_commit" not in rollback:
                        rollback["first_commit"] = event["cycle"]
                        if not rollback["trap_between"]:
                            self.restore_samples.append((event["cycle"] - rollback["cycle"],
                                                         plain(commit["instr"])))
                            self.refetch(rollback, commit["pc"], "the first commit")
            elif kind == "devret" and pending_devload:
                commit = pending_devload.pop(0)
                if int(event["rd"]):
                    commit["rd"] = (int(event["rd"]), int(event["data"], 0))
            elif kind == "trap":
                epc = int(event["epc"], 0)
                self.kept.append({"trap": True, "cycle": event["cycle"], "epc": epc,
                                  "interrupt": event["interrupt"] == "1", "event": at})
                if rollback is not None and "first_commit" not in rollback:
                    if not rollback["trap_between"]:
                        self.refetch(rollback, epc, "mepc of the first trap")
                    rollback.update(trap_between=True, trap_cycle=event["cycle"], trap_epc=epc)
            elif kind == "rollback":
                if rollback is not None:
                    self.settle(rollback)
                rollback = {"cycle": event["cycle"], "pc": int(event["pc"], 0), "after": [], "trap_between": False,
                            "start": len(self.kept), "w_pc": None, "number": len(self.rollbacks)}
                self.rollbacks.append(rollback)
            elif kind == "error" and event["class"] == "1" and int(event["unit"]) == UNIT_DECODE and \
                    rollback is not None and event["cycle"] == rollback["cycle"]:
                # A register file rollback reports the PC in W, a DTCM rollback the load address
                rollback["w_pc"] = int(event["addr"], 0)
            elif kind == "reset" and event.get("level") == "0" and self.kept:
                self.problems.append("a system reset in mid-run is outside the rollback check")
        if rollback is not None:
            self.settle(rollback)

    @staticmethod
    def commit_from(event, at):
        commit = {"pc": int(event["pc"], 0), "instr": int(event["instr"], 0), "priv": int(event["priv"]),
                  "rd": None, "store": None, "cycle": event["cycle"], "devload": event.get("devload") == "1",
                  "event": at}
        if "rd" in event and int(event["rd"]):
            commit["rd"] = (int(event["rd"]), int(event["data"], 0))
        if "addr" in event:
            strobe = int(event["strb"], 0)
            lane = next(bit for bit in range(4) if strobe >> bit & 1)
            size = bin(strobe).count("1")
            commit["store"] = ((int(event["addr"], 0) & ~3) | lane, int(event["data"], 0) & ((1 << 8 * size) - 1),
                               size)
        return commit

    def refetch(self, rollback, pc, what):
        if pc != rollback["pc"]:
            self.problems.append(f"rollback at cycle {rollback['cycle']} to 0x{rollback['pc']:08x}: {what} after "
                                 f"it is at 0x{pc:08x}")

    @staticmethod
    def latest_next_pc(before):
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
        start = rollback["start"]
        before, after = self.kept[:start], self.kept[start:]
        commits_before = [i for i, item in enumerate(before) if "trap" not in item]
        last_device = max((i for i, item in enumerate(before) if item.get("devload")), default=-1)
        replay = []
        for item in after:
            if "trap" in item:
                break
            replay.append(item)

        # Boundaries from the latest back, never before an issued device load
        candidates = []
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

        # The longest repeat ranks first, because a short one can be chance (one
        # commit at the rollback PC that writes the same value). Ties keep the
        # latest boundary, and Spike settles the rest by a rerun with another rank.
        ranked = sorted((c for c in candidates if c[3]), key=lambda c: -c[2])
        rollback["alternatives"] = len(ranked)
        if ranked:
            best = ranked[min(self.choices.get(rollback["number"], 0), len(ranked) - 1)]
        elif candidates:
            best = candidates[0]
        else:
            self.problems.append(f"rollback at cycle {rollback['cycle']} to 0x{rollback['pc']:08x}: no commit "
                                 f"boundary with that next PC within {RESTORE_WINDOW} commits")
            return
        boundary, rollback["discarded"] = best[:2]
        self.discarded.extend(item for item in before[boundary:] if "trap" not in item)
        self.dropped.update(item["event"] for item in before[boundary:])
        self.kept = before[:boundary] + after

    def commits(self):
        return [item for item in self.kept if "trap" not in item]

    def design_trace(self, path):
        """events.log without the dropped commits and traps, for Spike to follow. A restore point never lies
        before a device load, so every device read at the ports keeps its place."""
        with open(path, "w") as out:
            for at, event in enumerate(self.events):
                if at not in self.dropped and event["kind"] != "rollback":
                    out.write(event["text"] + "\n")


def spike_difference(run, folder, elf, limit=None):
    """First difference between the edited stream and Spike following it, None when they match"""
    trace = os.path.join(folder, "events.spike.log")
    run.design_trace(trace)
    out = os.path.join(folder, "spike")
    status = run_spike(elf, out, trace, limit)
    notes = []
    if os.path.exists(os.path.join(out, "spike.out")):
        with open(os.path.join(out, "spike.out")) as file:
            notes = [line.strip() for line in file if any(word in line for word in ("FAIL", "TOHOST", "error"))]
    spike = commit_stream(os.path.join(out, "spike_commits.log"), from_reset=True)
    if limit:
        # A run that stops without TOHOST is compared up to its last commit
        failed = next((note for note in notes if "GS_SPIKE FAIL" in note), None)
        commits = run.commits()
        if failed or len(spike) < len(commits):
            return failed or f"Spike made {len(spike)} commits, the run {len(commits)}"
        return spike_mismatch(commits, spike, tohost=False, masked=ROLLBACK_CSRS)
    difference = spike_mismatch(run.commits(), spike, masked=ROLLBACK_CSRS)
    if status.returncode == 0:
        # A campaign keeps thousands of run folders, so only a mismatch keeps the Spike files
        if difference is None:
            shutil.rmtree(out)
            os.remove(trace)
        return difference
    reason = notes[0] if notes else (status.stderr.strip().splitlines() or [f"status {status.returncode}"])[-1]
    return f"Spike run failed ({reason})" + (f", then {difference}" if difference else "")


def follow_spike(events, folder, elf):
    """Edited stream that Spike follows, trying the next ranks one rollback at a time, or the first difference"""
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


# PORTS
def store_lanes(store):
    address, value, size = store
    return {address + i: (value >> (8 * i)) & 0xFF for i in range(size)}


def check_axi(run):
    """Every AXI write is a store of the edited stream, once and in order"""
    expected = [c for c in run.commits() if c["store"] and c["store"][0] >= AXI_MEMORY_BASE]
    discarded = [store_lanes(c["store"]) for c in run.discarded if c["store"] and c["store"][0] >= AXI_MEMORY_BASE]
    addresses = [(e["cycle"], int(e["addr"], 0)) for e in run.events if e["kind"] == "axi" and e["ch"] == "aw"]
    beats = [(int(e["data"], 0), int(e["strb"], 0)) for e in run.events if e["kind"] == "axi" and e["ch"] == "w"]
    seen = [(cycle, address, {(address & ~3) + lane: (data >> (8 * lane)) & 0xFF for lane in range(4)
                              if strobe >> lane & 1}) for (cycle, address), (data, strobe) in zip(addresses, beats)]
    leaked, problems, following = 0, [], 0
    for cycle, address, lanes in seen:
        if following < len(expected) and store_lanes(expected[following]["store"]) == lanes:
            following += 1
        elif lanes in discarded:
            leaked += 1
            problems.append(f"AXI write at cycle {cycle} to 0x{address:08x} is a store of a discarded interval")
        else:
            want = expected[following]["store"] if following < len(expected) else None
            problems.append(f"AXI write at cycle {cycle} to 0x{address:08x} {lanes} does not match the next "
                            f"store of the edited stream {want}")
    missing = [c for c in expected[following:] if c["store"][0] != TOHOST]
    if missing and any(lanes and min(lanes) == TOHOST for _, _, lanes in seen):
        problems.append(f"{len(missing)} stores of the edited stream never reached AXI, first at "
                        f"0x{missing[0]['pc']:08x}")
    return leaked, problems


# PPS TRAIN
def masked_events(source, target):
    """Copy of events.log with the AXI write data outside the strobes cleared, which AXI leaves free"""
    with open(source) as text, open(target, "w") as out:
        for line in text:
            tokens = line.split()
            if len(tokens) > 4 and tokens[1] == "axi" and tokens[2] == "ch=w":
                data, strobe = int(tokens[3][5:], 16), int(tokens[4][5:], 16)
                keep = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
                tokens[3] = f"data=0x{data & keep:08x}"
                line = " ".join(tokens) + "\n"
            out.write(line)


def phase_steps(pulses, writes, resets):
    """(edge, value) of every phase step from the PPS pulse cycles, the full-word local port writes
    (cycle, offset, data) and the reset edges. A step armed up to two cycles after a pulse still takes
    it, because the pulse is synchronized first, and it lands two edges after the pulse."""
    actions = [(pulse + 3, 0, pulse + 2, 0) for pulse in pulses]
    actions += [(cycle, 1, offset, data) for cycle, offset, data in writes]
    actions += [(cycle, -1, 0, 0) for cycle in resets]
    value, armed, steps = [0, 0], 0, []
    for _, order, first, second in sorted(actions, key=lambda action: action[:2]):
        if order == 0 and armed:
            steps.append((first, value[1] << 32 | value[0]))
        if order == 1 and first in (STEP_LO, STEP_HI):
            value[first == STEP_HI] = second
        armed = (second & 1 if first == STEP_CTRL else armed) if order == 1 else 0
    return steps


def train_problem(events, train):
    """The pulses seen at pps_i against the +pps option <period>:<phase>, None when they agree"""
    period, phase = (int(field) for field in train.split(":")[:2])
    end = max((e["cycle"] for e in events if e["kind"] == "end"), default=None)
    if end is None:
        return "events.log has no end line"
    seen = [e["cycle"] for e in events if e["kind"] == "pps" and e["level"] == "1"]
    wanted = list(range(phase, end, period)) if period else []
    if seen == wanted[:len(seen)] and len(wanted) - len(seen) <= 1:
        return None
    where = next((f"expected a pulse after edge {w}, seen {s}" for w, s in zip(wanted, seen) if w != s),
                 f"{len(seen)} pulses, {len(wanted)} programmed")
    return f"PPS train differs from +pps={train}: {where}"


def check(folder, elf, spike=False, model=None, train=None):
    """Rollbacks, restore times, Spike, the model and its device count, the PPS train and AXI writes of one run"""
    events = events_of(folder)
    run, difference = follow_spike(events, folder, elf) if spike else (Run(events), None)
    end = next((e for e in events if e["kind"] == "end"), None)
    result = {"rollbacks": len(run.rollbacks), "problems": list(run.problems), "end": end["status"] if end else "none",
              "restore": sorted({offset for offset, simple in run.restore_samples if simple}),
              "discarded": [r.get("discarded") for r in run.rollbacks],
              "fatal": [(e["cycle"], e["addr"]) for e in events if e["kind"] == "error" and e["class"] == "2"],
              "rollback_list": [(r["cycle"], f"0x{r['pc']:08x}") for r in run.rollbacks], "spike": difference is None,
              "duplicated_device": 0}
    if result["end"] != "pass":
        result["problems"].append(f"run ended with {result['end']}")
    if difference:
        result["problems"].append("Spike: " + difference)
    if model:
        masked_copy = os.path.join(folder, "events.masked.log")
        masked_events(os.path.join(folder, "events.log"), masked_copy)
        result["timebase"], problems = run_model(model, elf, masked_copy)
        result["problems"] += problems

        # The model prints no device figures after a divergence, which it has already reported
        result["duplicated_device"] = result["timebase"].get("duplicated", 0)
        if "duplicated" not in result["timebase"] and not problems:
            result["problems"].append("reference model printed no device summary")
    if train:
        result["problems"] += [problem for problem in [train_problem(events, train)] if problem]
    result["leaked_stores"], problems = check_axi(run)
    result["problems"] += problems
    if len(result["restore"]) > 1:
        result["problems"].append(f"restore times differ within the run: {result['restore']}")
    return result


# RESULTS
class Tally:
    def __init__(self, target):
        self.target = target
        self.passed = self.failed = 0

    def __call__(self, name, problems, detail="", limit=8):
        self.passed += not problems
        self.failed += bool(problems)
        print(f"{'FAIL' if problems else 'PASS'} {name}{': ' + detail if detail else ''}")
        for problem in problems[:limit]:
            print(f"  {problem}")

    def finish(self):
        print(f"{self.target}: {self.passed} passed, {self.failed} failed")
        return 1 if self.failed or not self.passed else 0


def caught(tally, name, found, what):
    tally(f"control-{name}", [] if found else ["the planted fault was not caught"],
          f"{what}: {found[0] if found else 'nothing found'}")


def planted_copy(source, folder, edit, log="events.log"):
    """A copy of a run folder with one log edited, and what the edit says it planted"""
    fresh(folder)
    shutil.copytree(source, folder, dirs_exist_ok=True)
    lines, what = edit(read_lines(source, log))
    with open(os.path.join(folder, log), "w") as file:
        file.writelines(lines)
    return what


def control(args, tally, name, source, edit, check, log="events.log"):
    """A copy of a run with one log edited by the planted fault, which the check must catch."""
    folder = os.path.join(args.out, "control_" + name.replace("-", "_"))
    what = planted_copy(source, folder, edit, log)
    caught(tally, name, check(folder), what)


def main():
    parser = argparse.ArgumentParser(description="Compare a harness commits.log with a Spike --log-commits log.")
    parser.add_argument("harness", help="commits.log from the harness")
    parser.add_argument("spike", help="commit log from Spike")
    parser.add_argument("--max-report", type=int, default=10)
    args = parser.parse_args()
    report, passed = compare(args.harness, args.spike, args.max_report)
    print("\n".join(report))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
