#!/usr/bin/env python3

import argparse
import bisect
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from compare_commits import *  # noqa: E402,F401,F403

COUNTER_MAX = (1 << 16) - 1
LOST_MAX = (1 << 32) - 1
LOG_DEPTH = 16
LOG_OFFERED = 2  # events of one cycle offered to the log
INTAKE_EDGES = 1  # a report sampled at edge n reaches the counters at edge n + 1
FLAG_EDGES = 2  # an upset after edge n is a registered unit flag sampled at edge n + 2
SETUP_EDGES = 1  # a read answers with the register as it was in its setup cycle
REVISIT_BOUND = 1 << 19
REPORT_QUEUE_EDGES = 8  # four queued bus errors leave within this many edges
REGFILE_REPORT_EDGES = 2  # a register file word upset after edge n is reported at edge n + 2 at the earliest

# Checkpoint specification. An upset after edge c is present from cycle c + 1.
# A journal entry is applied at most JOURNAL_ENTRIES cycles later, unless a
# device load entry waiting for its data holds the drain, and is reported in
# the cycle after. The walker reads a bank word within WALKER_CYCLES cycles.
JOURNAL_ENTRIES = 8
WALKER_CYCLES = 64
JOURNAL_REPORT_EDGES = 1 + JOURNAL_ENTRIES + 1
BANK_REPORT_EDGES = 1 + WALKER_CYCLES
JOURNAL_REPORT_ADDR = 0x100  # plus the journal slot

# Unit flag of a voted register, by instance path. The writeback stage owns
# the CSRs, so its registers report under the CSR unit. The three flag
# registers report their own disagreement under the safety manager.
# u_wfi_parked_q is W state kept in gs_core itself, outside u_writeback, and
# reports under the CSR unit with the rest of W.
UNIT_OF_PATH = (
    (r"^gs_subsystem\.u_core\.u_(stage|unit)_flags\.", 8),
    (r"^gs_subsystem\.u_system_flags\.", 8),
    (r"^gs_subsystem\.u_core\.u_frontend\.", 0),
    (r"^gs_subsystem\.u_core\.u_decode\.", 1),
    (r"^gs_subsystem\.u_core\.u_regfile\.", 1),
    (r"^gs_subsystem\.u_core\.u_execute\.", 2),
    (r"^gs_subsystem\.u_core\.u_lsu\.", 3),
    (r"^gs_subsystem\.u_core\.u_writeback\.", 4),
    (r"^gs_subsystem\.u_core\.u_wfi_parked_q$", 4),
    (r"^gs_subsystem\.u_core\.u_checkpoint\.", 5),
    (r"^gs_subsystem\.u_scrub\w*\.", 6),
    (r"^gs_subsystem\.u_(timebase|tb|tt)\w*\.", 7),
    (r"^gs_subsystem\.u_safety\w*\.", 8),
    (r"^gs_subsystem\.u_itcm\.", 0),
    (r"^gs_subsystem\.u_dtcm\.", 3),
)

TCM_WORD = re.compile(r"^gs_subsystem\.u_([id])tcm\.g_bank\[(\d+)\]\.u_ram\.mem\[(\d+)\]$")
REGFILE_WORD = re.compile(r"^gs_subsystem\.u_core\.u_regfile\.word_q\[(\d+)\]$")
JOURNAL_WORD = re.compile(r"^gs_subsystem\.u_core\.u_checkpoint\.journal_q\[(\d+)\]$")
BANK_WORD = re.compile(r"^gs_subsystem\.u_core\.u_checkpoint\.bank_q\[(\d+)\]\[(\d+)\]$")


def unit_of(path):
    for pattern, unit in UNIT_OF_PATH:
        if re.match(pattern, path):
            return unit
    return None


def predicted_problems(folder, expected=None):
    """Count check problems of a run folder and the number of events predicted, which must equal expected if given"""
    try:
        problems, total = check(folder, quiet=True)
    except (OSError, ValueError, KeyError) as error:
        return [f"count check: {error}"], None
    if expected is not None and total != expected:
        problems.append(f"{total} events predicted, expected {expected}")
    return problems, total


def count_problems(folder):
    return predicted_problems(folder)[0]


# WINDOWED WATCHDOG

WATCHDOG_REGISTERS = (WDT_OPEN, WDT_CLOSE, WDT_CTRL, WDT_KICK, WDT_COUNT)


class Watchdog:
    """The watchdog of the safety manager specification, stepped on the APB completions of a run.

    A fault with action fatal stops it, so later kicks change nothing."""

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
            values = {WDT_OPEN: self.open, WDT_CLOSE: self.close, WDT_CTRL: self.ctrl, WDT_KICK: 0, WDT_COUNT: count}
            return 0, values.get(address)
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


# PREDICTION

class Expectation:
    def __init__(self, events, intake, flag_delay):
        self.problems = []
        self.notes = []
        releases = [cycle for cycle, kind, item in events if kind == "reset" and item.get("level") == "1"]
        self.start = releases[-1] if releases else 0
        self.end = max(cycle for cycle, _, _ in events)
        live = [(cycle, kind, item) for cycle, kind, item in events if cycle > self.start]
        # (cycle taken, rank in the cycle, unit, class, addr, source, cycle of arrival). The rank
        # follows the log order of one cycle (watchdog fault, drain time-out, reports, TMR flags).
        self.arrivals = []

        # DESIGN REPORTS
        for line, (cycle, kind, item) in enumerate(live):
            if kind == "error":
                unit, error_class = int(item["unit"]), int(item["class"])
                self.arrivals.append((cycle + intake, (2, unit, line), unit, error_class, int(item["addr"], 16),
                                      "report", cycle))

        # REPLICA UPSETS
        # One flag cycle per unit and upset cycle
        flagged = set()
        for cycle, kind, item in live:
            if kind != "inject" or item.get("replica") not in ("a", "b", "c"):
                continue
            unit = unit_of(item["path"])
            if unit is None:
                self.problems.append(f"no unit rule for the upset register {item['path']}")
                continue
            flagged.add((cycle + flag_delay, unit))
        for cycle, unit in sorted(flagged):
            self.arrivals.append((cycle + intake, (3, unit, 0), unit, CORRECTED, 0, "flag", cycle))

        # WATCHDOG FAULTS
        for cycle, action in self.watchdog_faults(live):
            self.arrivals.append((cycle + intake, (0, 0, 0), UNIT_SAFETY, FATAL, 0, "watchdog", cycle))
            if action == 0:
                self.fatal_watchdog = cycle

        # DRAIN TIME-OUTS
        for cycle in self.drain_timeouts(live):
            self.arrivals.append((cycle + intake, (1, 0, 0), UNIT_SAFETY, FATAL, 0, "drain", cycle))
            self.drain_timeout = cycle
        self.arrivals.sort(key=lambda arrival: (arrival[0], arrival[1]))
        self.check_reports(live)

    fatal_watchdog = None
    drain_timeout = None

    def drain_timeouts(self, live):
        # A controlled reset times out when an AXI write response is owed in
        # every drain cycle up to DRAIN_LIMIT. Other causes of a late drain
        # cannot be seen at the ports and are not predicted.
        limit, timeouts = DRAIN_LIMIT_RESET, []
        for cycle, kind, item in live:
            if kind != "apb" or item.get("write") != "1" or item.get("slverr") != "0":
                continue
            if int(item["addr"], 16) == DRAIN_LIMIT:
                limit = int(item["data"], 16)
            elif int(item["addr"], 16) == COMMAND and int(item["data"], 16) == COMMAND_RESET:
                last = cycle + max(limit, 1)
                addresses = sum(1 for at, kind, item in live if kind == "axi" and item["ch"] == "aw" and at <= cycle)
                responses = [at for at, kind, item in live if kind == "axi" and item["ch"] == "b"]
                owed_until = responses[addresses - 1] if addresses and len(responses) >= addresses else None
                if addresses and (owed_until is None or owed_until > last) and \
                        len([at for at in responses if at <= cycle]) < addresses:
                    timeouts.append(last)
        return timeouts

    def watchdog_faults(self, live):
        # Accepted writes only, so the model follows the design on locked registers and wrong keys
        watchdog = Watchdog()
        for cycle, kind, item in live:
            if kind == "apb" and item.get("write") == "1" and item.get("slverr") == "0" and "aborted" not in item:
                watchdog.transfer(cycle, True, int(item["addr"], 16), int(item["data"], 16))
        watchdog.advance(self.end + 1)
        self.notes += [f"early kick at {cycle}" for cycle, _, verdict in watchdog.kicks if verdict == "early"]
        return [(cycle, watchdog.ctrl >> 1 & 1) for cycle, _ in watchdog.faults]

    def check_reports(self, live):
        # Every report needs a cause in the injection record or on AXI
        injected = {}
        for cycle, kind, item in live:
            if kind == "inject" and item.get("replica") == "-":
                injected.setdefault(item["path"], []).append(cycle)
        # A register file upset right after the edge of a write to its word is overwritten in the write-behind cycle
        written = {}
        for cycle, kind, item in live:
            if kind in ("commit", "devret") and int(item.get("rd", "0")):
                written.setdefault(int(item["rd"]), set()).add(cycle)
        tcm_words = {}
        for path, cycles in injected.items():
            match = TCM_WORD.match(path)
            if match:
                side, bank, index = match.groups()
                address = (ITCM_BASE if side == "i" else DTCM_BASE) + 4 * (int(bank) * 2048 + int(index))
                tcm_words[address] = cycles

        # Bus errors are AXI error responses to stores and device reads, and
        # local device errors. A memory read error is a precise fault, not a report.
        bus_errors = []
        reads = []
        for cycle, kind, item in live:
            if kind == "axi" and item.get("ch") == "ar":
                reads.append(int(item["addr"], 16))
            failed = kind == "axi" and item.get("ch") in ("b", "r") and item.get("resp", "0") != "0"
            if kind == "axi" and item.get("ch") == "r":
                address = reads.pop(0) if reads else None
                failed = failed and (address is None or address >= AXI_DEVICE_BASE)
            if failed or (kind == "ldevrsp" and item.get("err") == "1"):
                bus_errors.append(cycle)
        bus_reports = 0
        for cycle, kind, item in live:
            if kind != "error":
                continue
            unit, error_class, address = int(item["unit"]), int(item["class"]), int(item["addr"], 16)
            if error_class == BUS:
                bus_reports += 1
                continue
            if address in tcm_words:
                if min(tcm_words[address]) > cycle:
                    self.problems.append(f"report at {cycle} for TCM word 0x{address:08x} before its upset")
                continue
            # The word is read at edge n + 1 and its report leaves the report register one edge later
            upsets = sorted(cycle for path, cycles in injected.items()
                            if REGFILE_WORD.match(path) and int(REGFILE_WORD.match(path).group(1)) == address
                            for cycle in cycles if cycle not in written.get(address, ()))
            if unit == 1 and upsets:
                if upsets[0] + REGFILE_REPORT_EDGES > cycle:
                    self.problems.append(f"report at {cycle} for register x{address} sooner than "
                                         f"{REGFILE_REPORT_EDGES} edges after its upset at {upsets[0]}")
                continue
            if unit == UNIT_CHECKPOINT:
                continue
            if error_class == ROLLED_BACK and injected:
                continue
            self.problems.append(f"report at {cycle} (unit {UNITS[unit]}, class {CLASSES[error_class]}, "
                                 f"addr 0x{address:08x}) has no upset or AXI error behind it")

        self.problems += checkpoint_report_problems(live)

        # A response in the last cycles of the trace can still wait in the report queue
        settled = sum(1 for cycle in bus_errors if cycle <= self.end - REPORT_QUEUE_EDGES)
        if not settled <= bus_reports <= len(bus_errors):
            self.problems.append(f"{bus_reports} bus error reports for {len(bus_errors)} error responses to "
                                 f"stores and device reads")

        # TCM WORDS THAT MUST BE REPORTED
        stores = [(cycle, int(item["addr"], 16) & ~3) for cycle, kind, item in live
                  if kind == "commit" and "addr" in item]
        reported = {int(item["addr"], 16) for _, kind, item in live if kind == "error"}
        for address, cycles in tcm_words.items():
            first = min(cycles)
            if first + REVISIT_BOUND > self.end or address in reported:
                continue
            if any(word == address and cycle >= first - 64 for cycle, word in stores):
                continue
            self.problems.append(f"TCM word 0x{address:08x} upset at {first} was never reported in "
                                 f"{self.end - first} cycles")

    def counters_at(self, cycle):
        counts = {}
        for taken, _, unit, error_class, _, _, _ in self.arrivals:
            if taken < cycle:
                counts[(unit, error_class)] = counts.get((unit, error_class), 0) + 1
        return {key: min(value, COUNTER_MAX) for key, value in counts.items()}

    def fatal_cause_at(self, cycle):
        # FATAL_CAUSE follows a fatal event in the next cycle, without the intake stage
        cause = 0
        for _, _, unit, error_class, _, source, arrival in self.arrivals:
            if arrival < cycle and error_class == FATAL and source == "report":
                cause |= 1 << unit
        if self.fatal_watchdog is not None and self.fatal_watchdog < cycle:
            cause |= FATAL_WATCHDOG
        if self.drain_timeout is not None and self.drain_timeout < cycle:
            cause |= FATAL_DRAIN
        return cause


def held_cycles(events):
    """Cycles from each device load commit to its data return, in which its entry holds the journal drain"""
    issues = [cycle for cycle, kind, item in events if kind == "commit" and item.get("devload") == "1"]
    returns = [cycle for cycle, kind, _ in events if kind == "devret"]
    end = max(cycle for cycle, _, _ in events)
    return [(issue, returns[index] if index < len(returns) else end) for index, issue in enumerate(issues)]


def checkpoint_report_problems(events):
    """Checkpoint unit reports against the journal and bank upsets behind them. A journal report must come
    within JOURNAL_REPORT_EDGES of its upset, and none may come for an entry that a rollback requested by W
    drops before its decode."""
    journal, bank = {}, {}
    for cycle, kind, item in events:
        if kind != "inject" or item.get("replica") != "-":
            continue
        entry, word = JOURNAL_WORD.match(item["path"]), BANK_WORD.match(item["path"])
        if entry:
            journal.setdefault(JOURNAL_REPORT_ADDR + int(entry.group(1)), []).append(cycle)
        elif word:
            bank.setdefault(int(word.group(1)) << 5 | int(word.group(2)), []).append(cycle)
    w_rollbacks = [cycle for cycle, kind, item in events if kind == "error" and int(item["class"]) == ROLLED_BACK
                   and int(item["unit"]) != UNIT_CHECKPOINT]
    waits = held_cycles(events)
    problems = []
    for cycle, kind, item in events:
        if kind != "error" or int(item["unit"]) != UNIT_CHECKPOINT:
            continue
        address, error_class = int(item["addr"], 16), int(item["class"])
        what = f"checkpoint report at {cycle} (class {CLASSES[error_class]}, addr 0x{address:03x})"
        if address in bank:
            if not any(upset < cycle for upset in bank[address]):
                problems.append(f"{what} comes before any upset of its bank word")
            continue
        if address not in journal:
            problems.append(f"{what} has no upset of its journal entry or bank word")
            continue

        # The entry is decoded two cycles before its report. A W rollback from
        # its first present cycle to that decode drops it unreported, except a
        # device load entry, whose double-bit error is fatal.
        upsets = [upset for upset in journal[address] if upset < cycle <= upset + JOURNAL_REPORT_EDGES +
                  sum(max(0, min(data + 1, cycle) - max(issue, upset)) for issue, data in waits)]
        if not upsets:
            problems.append(f"{what} comes more than {JOURNAL_REPORT_EDGES} cycles after every upset of the entry "
                            f"{journal[address][:3]}")
            continue
        dropped = [rollback for rollback in w_rollbacks if upsets[-1] < rollback <= cycle - 2]
        if dropped and error_class != FATAL:
            problems.append(f"{what} is for an entry upset after edge {upsets[-1]} that the W rollback at "
                            f"{dropped[0]} dropped before its decode")
    return problems


def register_name(address):
    if address == FATAL_CAUSE:
        return "FATAL_CAUSE"
    unit, offset = divmod(address - COUNTERS, 16)
    if 0 <= unit < len(UNITS) and offset % 4 == 0 and offset < 4 * len(CLASSES):
        return f"COUNTER_{unit}_{offset // 4}"
    return LOG_REGISTERS.get(address)


def bus_transfers(events, start, dump_cycles):
    # Counter and log reads outside the dump, in the form of the dump, and the
    # LOG_POP writes that completed without an error
    reads, pops, problems = [], [], []
    for cycle, kind, item in events:
        if kind != "apb" or cycle <= start:
            continue
        address, error = int(item["addr"], 16), item["slverr"] == "1"
        if item["write"] == "1":
            if int(item.get("strb", "0xf"), 16) != STROBE_WORD and not error:
                problems.append(f"write of 0x{address:05x} with pstrb {item['strb']} at {cycle} completed "
                                "without an error")
            if address == LOG_POP and not error:
                pops.append(cycle)
            continue
        name = register_name(address)
        if name and cycle not in dump_cycles:
            reads.append({"cycle": cycle, "reg": name, "entry": None, "data": int(item["data"], 16),
                          "slverr": int(error)})
    return reads, pops, problems


def check_saturation(expectation, reads, unit, error_class, step_over):
    # The counter must pass 0xFFFF, be read below it and twice at it with events taken in between
    problems = []
    taken = sorted(arrival[0] for arrival in expectation.arrivals if arrival[2:4] == (unit, error_class))
    name = f"COUNTER({UNITS[unit]}, {CLASSES[error_class]})"
    if len(taken) <= COUNTER_MAX:
        return [f"{name} takes {len(taken)} events, it never saturates"], ""
    crossing = taken[COUNTER_MAX - 1]
    before = sum(1 for cycle in taken if cycle < crossing)
    step = sum(1 for cycle in taken if cycle == crossing)
    if step_over and before + step <= COUNTER_MAX:
        problems.append(f"{name} reaches 0xFFFF at edge {crossing} by {step} event from {before}, no step past it")
    raw = [sum(1 for cycle in taken if cycle < read["cycle"] - SETUP_EDGES)
           for read in reads if read["reg"] == f"COUNTER_{unit}_{error_class}"]
    held = [count for count in raw if count > COUNTER_MAX]
    if not any(count < COUNTER_MAX for count in raw):
        problems.append(f"{name} is never read below 0xFFFF")
    if len(held) < 2 or held[-1] == held[0]:
        problems.append(f"{name} is read {len(held)} times past saturation, without events in between")
    detail = (f"{name} takes {len(taken)} events, reaches 0xFFFF at edge {crossing} with {step} events on "
              f"{before}, read {len(raw)} times, {len(held)} of them past saturation")
    return problems, detail


def log_model(arrivals, pops):
    # The first two events of a cycle are offered, a pop at the same edge is
    # applied first, and every other event is lost.
    timeline = sorted([(cycle, (0,), None) for cycle in pops] +
                      [(arrival[0], (1,) + arrival[1], arrival) for arrival in arrivals],
                      key=lambda item: (item[0], item[1]))
    states = []  # (cycle, entries, lost) after every change
    entries, lost = [], 0
    offered = {}
    for cycle, _, arrival in timeline:
        if arrival is None:
            if entries:
                entries = entries[1:]
        else:
            offered[cycle] = offered.get(cycle, 0) + 1
            if offered[cycle] <= LOG_OFFERED and len(entries) < LOG_DEPTH:
                entries = entries + [arrival]
            else:
                lost += 1
        states.append((cycle, entries, lost))
    return states


def state_before(states, cycle):
    entries, lost = [], 0
    for at, state_entries, state_lost in states:
        if at >= cycle:
            break
        entries, lost = state_entries, state_lost
    return entries, lost


STEP_SETTLE = 8  # cycles after a step lands in which a stamp may still show the old offset


def check(folder, intake=INTAKE_EDGES, flag_delay=FLAG_EDGES, quiet=False, bus=False, saturated=None,
          step_over=False):
    problems = []
    events = folder_events(folder)
    dump = read_dump(os.path.join(folder, "apb_dump.log"))
    expectation = Expectation(events, intake, flag_delay)
    problems += expectation.problems
    reads, pops = dump, [read["cycle"] for read in dump if read["reg"] == "LOG_POP"]
    if bus:
        bus_reads, pops, bus_problems = bus_transfers(events, expectation.start, {read["cycle"] for read in dump})
        reads = sorted(dump + bus_reads, key=lambda read: read["cycle"])
        problems += bus_problems
    for read in reads:
        if read["slverr"]:
            problems.append(f"error response on {read['reg']} at {read['cycle']}")

    # COUNTERS AND FATAL_CAUSE
    for read in reads:
        name = read["reg"]
        if name.startswith("COUNTER_"):
            unit, error_class = (int(value) for value in name.split("_")[1:])
            expected = expectation.counters_at(read["cycle"] - SETUP_EDGES).get((unit, error_class), 0)
            if read["data"] != expected:
                problems.append(f"COUNTER({UNITS[unit]}, {CLASSES[error_class]}) reads {read['data']} at "
                                f"{read['cycle']}, expected {expected}")
        elif name == "FATAL_CAUSE":
            expected = expectation.fatal_cause_at(read["cycle"] - SETUP_EDGES)
            if read["data"] != expected:
                problems.append(f"FATAL_CAUSE reads 0x{read['data']:x}, expected 0x{expected:x}")
    counter_reads = sum(1 for read in dump if read["reg"].startswith("COUNTER_"))
    if counter_reads != len(UNITS) * len(CLASSES):
        problems.append(f"{counter_reads} counters in the dump, expected {len(UNITS) * len(CLASSES)}")

    # LOG
    states = log_model(expectation.arrivals, pops)
    entry_fields = {}
    for read in reads:
        name = read["reg"]
        if name in ("LOG_COUNT", "LOG_LOST"):
            entries, lost = state_before(states, read["cycle"] - SETUP_EDGES)
            expected = len(entries) if name == "LOG_COUNT" else min(lost, LOST_MAX)
            if read["data"] != expected:
                problems.append(f"{name} reads {read['data']} at {read['cycle']}, expected {expected}")
        elif name in ("LOG_INFO", "LOG_ADDR", "LOG_STAMP_LO", "LOG_STAMP_HI"):
            entries, _ = state_before(states, read["cycle"] - SETUP_EDGES)
            head = entries[0] if entries else None
            if name == "LOG_INFO":
                expected = (1 << 31 | head[3] << 8 | head[2]) if head else 0
                if read["data"] & 0x8000030F != expected:
                    problems.append(f"LOG_INFO of entry {read['entry']} reads 0x{read['data']:08x}, "
                                    f"expected 0x{expected:08x} ({head[5] if head else 'empty'})")
            elif name == "LOG_ADDR" and head and read["data"] != head[4]:
                problems.append(f"LOG_ADDR of entry {read['entry']} reads 0x{read['data']:08x}, "
                                f"expected 0x{head[4]:08x}")
            elif not head and read["data"] != 0:
                problems.append(f"{name} reads 0x{read['data']:08x} with the log empty")
            if head and read["entry"] is not None:
                entry_fields.setdefault(read["entry"], {"cycle": head[6]})[name] = read["data"]

    # Stamps follow the timebase, which counts cycles between phase steps, so
    # within one run every stamp taken after a step sits at one distance from
    # (step value - landing edge), and every stamp before the first step at one
    # offset from its cycle.
    stamped = [(entry["cycle"], (entry["LOG_STAMP_HI"] << 32 | entry["LOG_STAMP_LO"]) - entry["cycle"])
               for entry in entry_fields.values() if "LOG_STAMP_LO" in entry and "LOG_STAMP_HI" in entry]
    pulses = [cycle for cycle, kind, item in events if kind == "pps" and item.get("level") == "1"]
    writes = [(cycle, int(item["offset"], 16), int(item["data"], 16)) for cycle, kind, item in events
              if kind == "ldev" and item.get("write") == "1" and int(item.get("strb", "0"), 16) == STROBE_WORD]
    resets = [cycle for cycle, kind, _ in events if kind == "reset"]
    steps = [(edge, value - edge) for edge, value in phase_steps(pulses, writes, resets)]
    before, after = set(), None
    for cycle, offset in stamped:
        index = bisect.bisect_right(steps, (cycle, float("inf")))
        if index == 0:
            before.add(offset)
            continue
        if cycle - steps[index - 1][0] < STEP_SETTLE and index == 1:
            continue
        segments = [steps[index - 1][1]]
        if cycle - steps[index - 1][0] < STEP_SETTLE:
            segments.append(steps[index - 2][1])
        choices = {offset - start for start in segments}
        after = choices if after is None else after & choices
    if len(before) > 1 or after is not None and not after:
        problems.append(f"log stamps do not follow the timebase at the event cycles "
                        f"(offsets {sorted(offset for _, offset in stamped)[:4]})")

    if saturated:
        saturation_problems, detail = check_saturation(expectation, reads, *saturated, step_over)
        problems += saturation_problems
        if detail and not quiet:
            print(detail)

    total = len(expectation.arrivals)
    if not quiet:
        by_class = {}
        for arrival in expectation.arrivals:
            by_class[(arrival[2], arrival[3])] = by_class.get((arrival[2], arrival[3]), 0) + 1
        print(f"{total} events after the last reset: " +
              (", ".join(f"{UNITS[u]}/{CLASSES[k]} {n}" for (u, k), n in sorted(by_class.items())) or "none"))
    return problems, total


def main():
    parser = argparse.ArgumentParser(description="Compare the APB dump of a run with its injection record.")
    parser.add_argument("folder")
    parser.add_argument("--intake", type=int, default=INTAKE_EDGES,
                        help="edges from a report sampled at the monitor to the counter update")
    parser.add_argument("--flag-delay", type=int, default=FLAG_EDGES,
                        help="edges from an upset to the sample of its registered unit flag")
    parser.add_argument("--expect-events", type=int, default=None,
                        help="fail unless the run takes exactly this many events")
    parser.add_argument("--bus", action="store_true",
                        help="also check the counter and log reads in events.log, and take the pops from there")
    parser.add_argument("--saturated", metavar="UNIT,CLASS",
                        help="fail unless this counter saturates and is read before and twice after")
    parser.add_argument("--step-over", action="store_true",
                        help="with --saturated, the cycle that saturates the counter must take it past 0xFFFF")
    args = parser.parse_args()
    saturated = tuple(int(value) for value in args.saturated.split(",")) if args.saturated else None
    try:
        problems, total = check(args.folder, args.intake, args.flag_delay, bus=args.bus, saturated=saturated,
                                step_over=args.step_over)
    except (OSError, ValueError, KeyError) as error:
        print(f"FAIL {args.folder}: {error}")
        return 1
    if args.expect_events is not None and total != args.expect_events:
        problems.append(f"{total} events taken, expected {args.expect_events}")
    for problem in problems[:20]:
        print(f"  {problem}")
    print(f"{'PASS' if not problems else 'FAIL'} {args.folder}: {len(problems)} mismatches")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
