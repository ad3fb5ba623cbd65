#!/usr/bin/env python3

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_safety_counts import read_events  # noqa: E402

# REGISTER MAP
ID, STATUS, COMMAND, FATAL_CAUSE, DRAIN_LIMIT = 0x00000, 0x00004, 0x00008, 0x0000C, 0x00010
WDT_OPEN, WDT_CLOSE, WDT_CTRL, WDT_KICK, WDT_COUNT = 0x00020, 0x00024, 0x00028, 0x0002C, 0x00030
LOG_COUNT, LOG_LOST, LOG_POP = 0x00040, 0x00044, 0x00048
LOG_INFO, LOG_ADDR, LOG_STAMP_LO, LOG_STAMP_HI = 0x00050, 0x00054, 0x00058, 0x0005C
COUNTERS, UNITS, CLASSES = 0x00100, 9, 4
ITCM_WINDOW, DTCM_WINDOW, WINDOW_BYTES = 0x40000, 0x50000, 0x10000

NAMES = {
    ID: "ID", STATUS: "STATUS", COMMAND: "COMMAND", FATAL_CAUSE: "FATAL_CAUSE", DRAIN_LIMIT: "DRAIN_LIMIT",
    WDT_OPEN: "WDT_OPEN", WDT_CLOSE: "WDT_CLOSE", WDT_CTRL: "WDT_CTRL", WDT_KICK: "WDT_KICK",
    WDT_COUNT: "WDT_COUNT", LOG_COUNT: "LOG_COUNT", LOG_LOST: "LOG_LOST", LOG_POP: "LOG_POP",
    LOG_INFO: "LOG_INFO", LOG_ADDR: "LOG_ADDR", LOG_STAMP_LO: "LOG_STAMP_LO", LOG_STAMP_HI: "LOG_STAMP_HI",
}
for unit in range(UNITS):
    for error_class in range(CLASSES):
        NAMES[COUNTERS + 16 * unit + 4 * error_class] = f"COUNTER({unit},{error_class})"

WRITE_ONLY = {COMMAND, WDT_KICK, LOG_POP}
READ_WRITE = {DRAIN_LIMIT, WDT_OPEN, WDT_CLOSE, WDT_CTRL}
LOCKED = {WDT_OPEN, WDT_CLOSE, WDT_CTRL}
READ_ONLY = set(NAMES) - WRITE_ONLY - READ_WRITE

# VALUES
ID_VALUE = 0x47530100
COMMAND_KEY, CMD_RUN, CMD_RESET = 0xA5C3, 1, 2
WDT_KEY = 0x4B1C0DE5
DRAIN_LIMIT_RESET = 4096
INIT_CYCLES = 16384
QUIESCE_CYCLES = 5  # shortest controlled reset, stores_idle high in drain cycle 1
STATUS_RUN, STATUS_FATAL, STATUS_INIT, STATUS_RESETTING, STATUS_WDT_LOCK = 1, 2, 4, 8, 16
WORD = 0xFFFFFFFF
STROBE_WORD = 0xF

OUTSIDE_MODEL = ("error", "inject", "rollback")


class OutsideModel(Exception):
    pass


def in_window(address):
    return ITCM_WINDOW <= address < DTCM_WINDOW + WINDOW_BYTES


def name_of(address):
    if in_window(address):
        window = "ITCM" if address < DTCM_WINDOW else "DTCM"
        return f"{window}_WINDOW+0x{address & (WINDOW_BYTES - 1):04x}"
    return NAMES.get(address, f"unmapped 0x{address:05x}")


# REFERENCE MODEL
# S(e) is the state after edge e. The harness logs a transfer at the edge R
# that sampled pready. A register read returns S(R - 2), because prdata and
# pslverr are registered at the end of the setup cycle, and a write takes
# effect at R itself.
class SafetyManager:
    def __init__(self, boot_run):
        self.boot_run = boot_run
        self.release = None
        self.reset(None)

    def reset(self, release):
        self.release = release
        self.run_seen = False
        self.drain_limit = DRAIN_LIMIT_RESET
        self.wdt_open = 0
        self.wdt_close = 0
        self.wdt_ctrl = 0
        self.wdt_restart = None  # edge after which WDT_COUNT is zero
        self.sequence_start = None  # edge of an accepted controlled-reset command
        # Only the window writes the TCMs while the core is held, so a word
        # it has not written reads zero after the initialization.
        self.tcm = {}

    def init_done(self, edge):
        return self.release is not None and edge - self.release >= INIT_CYCLES

    def resetting(self, edge):
        return self.sequence_start is not None and 0 <= edge - self.sequence_start < QUIESCE_CYCLES

    def released(self):
        return self.boot_run or self.run_seen

    def enabled(self):
        return bool(self.wdt_ctrl & 1)

    def wdt_count(self, edge):
        return (edge - self.wdt_restart) & WORD if self.enabled() else 0

    def status(self, edge):
        return ((STATUS_RUN if self.released() else 0) | (STATUS_INIT if self.init_done(edge) else 0) |
                (STATUS_RESETTING if self.resetting(edge) else 0) | (STATUS_WDT_LOCK if self.enabled() else 0))

    def late_fault_before(self, edge):
        return self.enabled() and self.wdt_restart + self.wdt_close < edge

    def window_refused(self, edge, address, strb):
        return self.released() or not self.init_done(edge) or address & 3 != 0 or strb != STROBE_WORD

    def mapped(self, address):
        return address in NAMES

    def read(self, edge_done, address):
        # pslverr and prdata, prdata None where the specification leaves it free
        edge = edge_done - 2
        if in_window(address):
            if self.window_refused(edge, address, STROBE_WORD):
                return True, None
            return False, self.tcm.get(address, 0)
        if not self.mapped(address):
            return True, None
        values = {
            ID: ID_VALUE,
            STATUS: self.status(edge),
            DRAIN_LIMIT: self.drain_limit,
            WDT_OPEN: self.wdt_open,
            WDT_CLOSE: self.wdt_close,
            WDT_CTRL: self.wdt_ctrl,
            WDT_COUNT: self.wdt_count(edge),
        }
        # The log and every counter stay empty in a run without error reports.
        return False, values.get(address, 0)

    def write(self, edge_done, address, data, strb):
        # pslverr, and the write applied when it is accepted
        edge = edge_done - 2
        if in_window(address):
            if self.window_refused(edge, address, strb):
                return True
            self.tcm[address] = data
            return False
        if not self.mapped(address) or strb != STROBE_WORD or address in READ_ONLY:
            return True
        if address in LOCKED and self.enabled():
            return True

        # COMMAND
        if address == COMMAND:
            key, middle, command = data >> 16, (data >> 2) & 0x3FFF, data & 3
            if key != COMMAND_KEY or middle != 0 or command not in (CMD_RUN, CMD_RESET):
                return True
            if command == CMD_RESET and self.resetting(edge):
                return True
            if command == CMD_RUN:
                self.run_seen = True
            else:
                self.sequence_start = edge_done
            return False

        # WATCHDOG
        if address == WDT_KICK:
            if data != WDT_KEY or not self.enabled():
                return True

            # A kick is judged on WDT_COUNT in its access cycle, S(R - 1).
            if self.wdt_count(edge_done - 1) < self.wdt_open:
                raise OutsideModel(f"early kick at WDT_COUNT {self.wdt_count(edge_done - 1)}, the fault is not "
                                   "modelled")
            self.wdt_restart = edge_done
            return False
        if address == WDT_CTRL:
            self.wdt_ctrl = data & 3
            if self.enabled():
                self.wdt_restart = edge_done
        elif address == WDT_OPEN:
            self.wdt_open = data
        elif address == WDT_CLOSE:
            self.wdt_close = data
        elif address == DRAIN_LIMIT:
            self.drain_limit = data
        return False


# INPUT FILES
class Line:
    def __init__(self, number, case, cycle, write, address, data, strb):
        self.number = number
        self.case = case
        self.cycle = cycle
        self.write = write
        self.address = address
        self.data = data
        self.strb = strb


def read_schedule(path):
    lines, case = [], "start"
    with open(path) as file:
        for number, text in enumerate(file, 1):
            heading = re.match(r"^#\s*([A-Z][A-Z0-9 ,-]*)$", text.strip())
            if heading:
                case = "-".join(heading.group(1).lower().replace(",", " ").split())
                continue
            fields = text.split("#", 1)[0].split()
            if not fields:
                continue
            strb = None
            if len(fields) == 5 and fields[4].startswith("strb="):
                strb = int(fields.pop()[5:], 0)
            if not (len(fields) == 3 and fields[1] == "read" and strb is None or
                    len(fields) == 4 and fields[1] == "write"):
                raise ValueError(f"{path}:{number}: expected <edge> read <addr> or <edge> write <addr> <data> "
                                 "[strb=<mask>]")
            lines.append(Line(number, case, int(fields[0], 0), fields[1] == "write", int(fields[2], 0),
                              int(fields[3], 0) if len(fields) == 4 else 0, strb))
    return lines


# CHECK
def check(name, schedule, events, boot_run):
    model = SafetyManager(boot_run)
    problems, notes = [], []
    next_line = 0
    idle_from = None  # edge whose step may start the next transfer
    previous_done = 0  # edge of the last schedule transfer
    first_after_reset = True
    in_reset = True
    reset_edge = None  # edge after which rst_ni went low
    checked = {"schedule": 0, "other": 0}
    back_to_back = gaps = 0
    delayed = []

    def where(line, edge):
        case = f"case {line.case} (line {line.number})" if line else "loader or dump transfer"
        return f"{name} {case} edge {edge}"

    for cycle, kind, item in events:
        if kind in OUTSIDE_MODEL:
            problems.append(f"{name} edge {cycle}: '{kind}' event, the run must be free of error reports")
            break
        if kind == "fatal" and item.get("level") == "1":
            problems.append(f"{name} edge {cycle}: fatal_o rose, no fatal error is expected")
            continue
        if kind == "reset":
            in_reset = item.get("level") == "0"
            if in_reset:
                reset_edge = cycle
            else:
                model.reset(cycle)
                idle_from = cycle
                first_after_reset = True
            continue
        if kind != "apb":
            continue
        if not {"write", "addr", "data", "strb", "slverr"} <= item.keys():
            problems.append(f"{name} edge {cycle}: unparsed APB event {item}")
            continue
        write, address = item["write"] == "1", int(item["addr"], 16)
        data, strb, slverr = int(item["data"], 16), int(item["strb"], 16), item["slverr"] == "1"
        if in_reset and cycle != reset_edge or idle_from is None:
            problems.append(f"{name} edge {cycle}: transfer completed with rst_ni low")
            continue
        held_over_reset = not in_reset and cycle - 2 < model.release

        # OWNER AND TIMING
        line = None
        if next_line < len(schedule):
            candidate = schedule[next_line]
            if (candidate.write, candidate.address) == (write, address) and \
                    (not write or candidate.data == data) and candidate.cycle <= cycle - 2:
                line = candidate
                next_line += 1
        # Writes without a strb token and the loader's and the dump's writes drive 4'hF, reads drive zero.
        driven = line.strb if line and line.strb is not None else STROBE_WORD if write else 0
        if strb != driven:
            problems.append(f"{where(line, cycle)}: pstrb 0x{strb:x} driven, expected 0x{driven:x}")
        if held_over_reset:
            if cycle != model.release + 1:
                problems.append(f"{where(line, cycle)}: {name_of(address)} held over the reset completed "
                                f"{cycle - model.release} edges after the release, expected 1")
        elif line:
            start = max(line.cycle, idle_from)
            if not in_window(address) and cycle != start + 2:
                problems.append(f"{where(line, cycle)}: {name_of(address)} took {cycle - start} edges from its "
                                f"setup step {start}, expected 2")
            if start > idle_from:
                gaps += 1
            elif not first_after_reset:
                back_to_back += 1
            if start > max(line.cycle, previous_done, model.release):
                delayed.append(str(line.number))
        if line:
            previous_done = cycle
        checked["schedule" if line else "other"] += 1
        idle_from = cycle
        first_after_reset = False

        # EXPECTED ANSWER
        try:
            if model.late_fault_before(cycle - 1):
                raise OutsideModel("WDT_COUNT reached WDT_CLOSE, the late fault is not modelled")
            if held_over_reset:
                expected_error, expected_data = True, None
            elif write:
                expected_error, expected_data = model.write(cycle, address, data, strb), None
            else:
                expected_error, expected_data = model.read(cycle, address)
        except OutsideModel as error:
            problems.append(f"{where(line, cycle)}: {name_of(address)}: outside the model: {error}")
            break
        access = f"write 0x{data:08x}" if write else "read"
        if slverr != expected_error:
            problems.append(f"{where(line, cycle)}: {access} {name_of(address)}: pslverr expected "
                            f"{int(expected_error)}, seen {int(slverr)}")
        elif expected_data is not None and not slverr and data != expected_data:
            problems.append(f"{where(line, cycle)}: {access} {name_of(address)}: prdata expected "
                            f"0x{expected_data:08x}, seen 0x{data:08x}")

    # COMPLETENESS
    last = max((cycle for cycle, _, _ in events), default=0)
    if model.late_fault_before(last):
        problems.append(f"{name}: WDT_COUNT reached WDT_CLOSE before edge {last}, the late fault is not modelled")
    for line in schedule[next_line:next_line + 5]:
        problems.append(f"{name} case {line.case} (line {line.number}): {'write' if line.write else 'read'} "
                        f"{name_of(line.address)} due at edge {line.cycle} never completed")
    if not back_to_back or not gaps:
        problems.append(f"{name}: {back_to_back} back-to-back transfers and {gaps} after an idle gap, the schedule "
                        "needs both")
    if delayed:
        notes.append(f"schedule lines {', '.join(delayed)} started late behind loader or dump transfers")
    summary = (f"{checked['schedule']} of {len(schedule)} schedule transfers and {checked['other']} loader and "
               f"dump transfers checked, {back_to_back} back to back, {gaps} after an idle gap")
    return problems, notes, summary


def main():
    parser = argparse.ArgumentParser(description="Safety manager register map at the top level against a model "
                                                 "of its specification.")
    parser.add_argument("--name", required=True, help="schedule name in the report")
    parser.add_argument("--schedule", required=True)
    parser.add_argument("--events", required=True)
    parser.add_argument("--boot-run", type=int, choices=(0, 1), required=True)
    args = parser.parse_args()
    try:
        schedule = read_schedule(args.schedule)
        events = read_events(args.events)
    except (OSError, ValueError) as error:
        print(f"FAIL {args.name}: {error}")
        return 1
    if not schedule:
        print(f"FAIL {args.name}: empty schedule {args.schedule}")
        return 1
    problems, notes, summary = check(args.name, schedule, events, bool(args.boot_run))
    for note in notes:
        print(f"note {args.name}: {note}")
    for problem in problems[:40]:
        print(f"FAIL {problem}")
    if len(problems) > 40:
        print(f"FAIL {args.name}: {len(problems) - 40} more")
    print(f"{'FAIL' if problems else 'PASS'} {args.name}: {summary}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
