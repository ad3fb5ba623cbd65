#!/usr/bin/env python3

import argparse
import collections
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_safety_counts import *  # noqa: E402,F401,F403

TOHOST = AXI_DEVICE_BASE
WINDOW_CYCLES = 16


def verdict(name, problems, summary, limit=10):
    for problem in problems[:limit]:
        print(f"  {problem}")
    print(f"{'FAIL' if problems else 'PASS'} {name}: {summary}")
    return 1 if problems else 0


# AXI ORDER

def axi_stores(events):
    # Committed AXI stores in order, paired with their AW and B handshakes
    stores = [{"commit": cycle, "addr": int(item["addr"], 16)} for cycle, kind, item in events
              if kind == "commit" and "addr" in item and int(item["addr"], 16) >= AXI_MEMORY_BASE]
    handshakes = {"aw": [], "w": [], "b": []}
    for cycle, kind, item in events:
        if kind == "axi" and item.get("ch") in handshakes:
            handshakes[item["ch"]].append((cycle, item))
    problems = []
    if len(handshakes["aw"]) != len(stores):
        problems.append(f"{len(stores)} AXI stores committed, {len(handshakes['aw'])} AW handshakes")
    for store, (cycle, item) in zip(stores, handshakes["aw"]):
        if int(item["addr"], 16) & ~3 != store["addr"] & ~3:
            problems.append(f"AW at edge {cycle} to {item['addr']}, the store committed at edge "
                            f"{store['commit']} is to 0x{store['addr']:08x}")
            break
        store["aw"] = cycle
    for store, (cycle, _) in zip(stores, handshakes["b"]):
        store["b"] = cycle

    # The run ends when the TOHOST write reaches the slave, before its response
    for store in stores:
        if "b" not in store and store["addr"] != TOHOST:
            problems.append(f"store to 0x{store['addr']:08x} committed at edge {store['commit']} has no write "
                            "response")
    return stores, problems


def axi_order(events):
    stores, problems = axi_stores(events)
    reads = [(cycle, int(item["addr"], 16)) for cycle, kind, item in events
             if kind == "axi" and item.get("ch") == "ar" and AXI_MEMORY_BASE <= int(item["addr"], 16) < AXI_DEVICE_BASE]
    met = unissued = 0
    for cycle, address in reads:
        # A store committed by the edge after the AR is older than the load,
        # because a load commits only after its read data.
        older = [store for store in stores if store["addr"] & ~3 == address & ~3 and store["commit"] <= cycle + 1]

        # Only a store already on AW waits for its response. A store still in
        # the buffer gives its bytes by forwarding, and the read may go.
        issued = [store for store in older if store.get("aw", cycle) < cycle]
        unissued += any(store.get("aw", cycle) >= cycle for store in older)
        for store in issued:
            if store.get("b", cycle) >= cycle:
                problems.append(f"AR to 0x{address:08x} at edge {cycle}, the older store committed at edge "
                                f"{store['commit']} was on AW at edge {store['aw']} and got its write response "
                                f"at edge {store.get('b', 'never')}")
        if older and max(older, key=lambda store: store["commit"]).get("aw", cycle) < cycle:
            met += 1
    return problems, met, unissued, len(reads)


def check_axi_order(args):
    failed = 0
    for path in args.events:
        try:
            problems, met, unissued, reads = axi_order(read_events(path))
        except (OSError, ValueError, KeyError) as error:
            problems, met, unissued, reads = [f"{error}"], 0, 0, 0
        if met < args.min_met:
            problems.append(f"only {met} reads behind a store to their word on the bus, {args.min_met} needed")
        failed |= verdict(path, problems, f"{reads} AXI memory reads, {met} behind a store to their word on the "
                          f"bus, {unissued} with an older store to their word not yet on AW (not checked)")
    return failed


# INTERRUPT ON A WAITING INSTRUCTION

def instruction_kind(instr):
    word = int(instr, 16)
    if word & 3 != 3:
        return "other"
    opcode, funct3 = word & 0x7F, (word >> 12) & 7
    if opcode == 0x23:
        return "store"
    if opcode == 0x73 and funct3 in (1, 5) and 0x3B0 <= word >> 20 <= 0x3BF:
        return "pmp"
    return "other"


def check_irq_wait(args):
    # An instruction that an interrupt meets waiting in W commits after the handler, from mepc
    try:
        events = read_events(args.events)
    except (OSError, ValueError) as error:
        return verdict(args.events, [str(error)], "unreadable")
    commits = [(cycle, item) for cycle, kind, item in events if kind == "commit"]
    problems, met = [], {"store": 0, "pmp": 0, "other": 0}
    position = 0
    for cycle, kind, item in events:
        if kind != "trap" or item.get("interrupt") != "1":
            continue
        while position < len(commits) and commits[position][0] <= cycle:
            position += 1
        before = commits[position - 1][0] if position else 0
        after = next((entry for entry in commits[position:] if entry[1]["pc"] == item["epc"]), None)
        if after is None:
            problems.append(f"trap at edge {cycle}: the instruction at mepc {item['epc']} never commits")
            continue

        # W held the instruction for at least two edges when the line won
        if cycle - before >= 2:
            met[instruction_kind(after[1]["instr"])] += 1
    if met["store"] < args.min_store or met["pmp"] < args.min_pmp:
        problems.append(f"interrupts on a waiting store {met['store']} (need {args.min_store}), on a waiting PMP "
                        f"write {met['pmp']} (need {args.min_pmp})")
    return verdict(args.events, problems, f"interrupts met a waiting store {met['store']} times, a waiting PMP write "
                   f"{met['pmp']} times, other instructions {met['other']} times")


# ITCM WALK SLOTS AGAINST FETCHES

def check_fetch_scrub(args):
    # The walk slot gives way to a fetch and to nothing else
    try:
        releases = [cycle for cycle, kind, item in read_events(os.path.join(args.run, "events.log"))
                    if kind == "reset" and item["level"] == "1"]
        scrub, core = {}, set()
        for parts in read_tcm(args.run):
            if parts[1] == "i" and parts[2] == "scrub":
                scrub.setdefault(int(parts[0]), parts[3])
            elif parts[1] == "i" and parts[3] == "r":
                core.add(int(parts[0]))
    except (OSError, ValueError, KeyError, IndexError) as error:
        return verdict(args.run, [str(error)], "unreadable")
    if len(releases) != 1 or not scrub:
        return verdict(args.run, [f"{len(releases)} releases and {len(scrub)} ITCM walk slots"],
                       "expected one release and a walk")

    # The first window starts in cycle 16,384 after the release, which the
    # trace numbers as the edge that ends it.
    start = releases[0] + 1 + INIT_CYCLES
    last = max(max(scrub), max(core, default=0))
    problems, windows, moved, offsets = [], 0, 0, collections.Counter()
    for window in range(start, last - WINDOW_CYCLES, WINDOW_CYCLES):
        slots = [cycle for cycle in range(window, window + WINDOW_CYCLES) if cycle in scrub]
        windows += 1
        if len(slots) != 1:
            problems.append(f"window from edge {window}: {len(slots)} walk slots")
            continue
        offset = slots[0] - window
        offsets[offset] += 1
        moved += offset != 0
        waited = [cycle for cycle in range(window, slots[0]) if cycle not in core]
        if waited:
            problems.append(f"window from edge {window}: walk slot at +{offset}, but no fetch held the port at "
                            f"edges {waited[:4]}")
    if moved < args.min_moved:
        problems.append(f"{moved} walk slots gave way to a fetch, {args.min_moved} needed")
    spread = ", ".join(f"+{offset}: {count}" for offset, count in sorted(offsets.items()))
    return verdict(args.run, problems, f"{windows} ITCM walk windows, {moved} slots moved by a fetch ({spread})")


# APB REGISTER MAP

WINDOW_BYTES = 0x10000
COMMAND_KEY, CMD_RUN, CMD_RESET = 0xA5C3, 1, 2
QUIESCE_CYCLES = 5  # shortest controlled reset, stores_idle high in drain cycle 1
REGISTER_NAMES = {ID: "ID", STATUS: "STATUS", COMMAND: "COMMAND", FATAL_CAUSE: "FATAL_CAUSE",
                  DRAIN_LIMIT: "DRAIN_LIMIT", WDT_OPEN: "WDT_OPEN", WDT_CLOSE: "WDT_CLOSE", WDT_CTRL: "WDT_CTRL",
                  WDT_KICK: "WDT_KICK", WDT_COUNT: "WDT_COUNT", LOG_POP: "LOG_POP", **LOG_REGISTERS}
REGISTER_NAMES.update({COUNTERS + 16 * unit + 4 * error_class: f"COUNTER({unit},{error_class})"
                       for unit in range(len(UNITS)) for error_class in range(len(CLASSES))})
WRITE_ONLY = {COMMAND, WDT_KICK, LOG_POP}
READ_WRITE = {DRAIN_LIMIT, WDT_OPEN, WDT_CLOSE, WDT_CTRL}
LOCKED = {WDT_OPEN, WDT_CLOSE, WDT_CTRL}
READ_ONLY = set(REGISTER_NAMES) - WRITE_ONLY - READ_WRITE
OUTSIDE_MODEL = ("error", "inject", "rollback")
Line = collections.namedtuple("Line", "number case cycle write address data strb")


class OutsideModel(Exception):
    pass


def in_window(address):
    return ITCM_WINDOW <= address < DTCM_WINDOW + WINDOW_BYTES


def name_of(address):
    if in_window(address):
        return f"{'ITCM' if address < DTCM_WINDOW else 'DTCM'}_WINDOW+0x{address & (WINDOW_BYTES - 1):04x}"
    return REGISTER_NAMES.get(address, f"unmapped 0x{address:05x}")


# S(e) is the state after edge e. The harness logs a transfer at the edge R
# that sampled pready. A register read returns S(R - 2), because prdata and
# pslverr are registered at the end of the setup cycle, and a write takes
# effect at R itself.
class SafetyManager:
    def __init__(self, boot_run):
        self.boot_run = boot_run
        self.reset(None)

    def reset(self, release):
        self.release = release
        self.run_seen = False
        self.drain_limit = DRAIN_LIMIT_RESET
        self.wdt_open = self.wdt_close = self.wdt_ctrl = 0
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
        return (edge - self.wdt_restart) & 0xFFFFFFFF if self.enabled() else 0

    def status(self, edge):
        return ((STATUS_RUN if self.released() else 0) | (STATUS_INIT if self.init_done(edge) else 0) |
                (STATUS_RESETTING if self.resetting(edge) else 0) | (STATUS_LOCK if self.enabled() else 0))

    def late_fault_before(self, edge):
        return self.enabled() and self.wdt_restart + self.wdt_close < edge

    def window_refused(self, edge, address, strb):
        return self.released() or not self.init_done(edge) or address & 3 != 0 or strb != STROBE_WORD

    def read(self, edge_done, address):
        # pslverr, and prdata or None where the specification leaves it free
        edge = edge_done - 2
        if in_window(address):
            refused = self.window_refused(edge, address, STROBE_WORD)
            return (True, None) if refused else (False, self.tcm.get(address, 0))
        if address not in REGISTER_NAMES:
            return True, None
        values = {ID: ID_VALUE, STATUS: self.status(edge), DRAIN_LIMIT: self.drain_limit, WDT_OPEN: self.wdt_open,
                  WDT_CLOSE: self.wdt_close, WDT_CTRL: self.wdt_ctrl, WDT_COUNT: self.wdt_count(edge)}

        # The log and every counter stay empty in a run without error reports
        return False, values.get(address, 0)

    def write(self, edge_done, address, data, strb):
        # pslverr, with the write applied when it is accepted
        edge = edge_done - 2
        if in_window(address):
            if self.window_refused(edge, address, strb):
                return True
            self.tcm[address] = data
            return False
        if address not in REGISTER_NAMES or strb != STROBE_WORD or address in READ_ONLY:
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

            # A kick is judged on WDT_COUNT in its access cycle, S(R - 1)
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


def read_schedule(path):
    lines, case = [], "start"
    with open(path) as file:
        for number, text in enumerate(file, 1):
            heading = re.match(r"^#\s*([A-Z][A-Z0-9 ,-]*)$", text.strip())
            if heading:
                case = "-".join(heading.group(1).lower().replace(",", " ").split())
                continue
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            strb = None
            if len(words) == 5 and words[4].startswith("strb="):
                strb = int(words.pop()[5:], 0)
            if not (len(words) == 3 and words[1] == "read" and strb is None or
                    len(words) == 4 and words[1] == "write"):
                raise ValueError(f"{path}:{number}: expected <edge> read <addr> or <edge> write <addr> <data> "
                                 "[strb=<mask>]")
            lines.append(Line(number, case, int(words[0], 0), words[1] == "write", int(words[2], 0),
                              int(words[3], 0) if len(words) == 4 else 0, strb))
    return lines


def apb_regs(name, schedule, events, boot_run):
    model = SafetyManager(boot_run)
    problems, notes = [], []
    next_line = 0
    idle_from = None  # edge whose step may start the next transfer
    previous_done = 0  # edge of the last schedule transfer
    first_after_reset = in_reset = True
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

        # Writes without a strb token and the loader and dump writes drive 4'hF, reads drive zero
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


def check_apb_regs(args):
    try:
        schedule = read_schedule(args.schedule)
        events = read_events(args.events)
    except (OSError, ValueError) as error:
        return verdict(args.name, [str(error)], "unreadable")
    if not schedule:
        return verdict(args.name, [f"empty schedule {args.schedule}"], "nothing checked")
    problems, notes, summary = apb_regs(args.name, schedule, events, bool(args.boot_run))
    for note in notes:
        print(f"note {args.name}: {note}")
    return verdict(args.name, problems, summary, limit=40)


def main():
    parser = argparse.ArgumentParser(description="Checks of the logs of one top-level run.")
    commands = parser.add_subparsers(dest="check", required=True)
    order = commands.add_parser("axi-order", help="AXI memory reads against the write responses of older stores")
    order.set_defaults(function=check_axi_order)
    order.add_argument("--min-met", type=int, required=True,
                       help="fewest reads whose youngest older store to their word is already on AW")
    order.add_argument("events", nargs="+")
    irq = commands.add_parser("irq-wait", help="interrupts that met an instruction waiting in W")
    irq.set_defaults(function=check_irq_wait)
    irq.add_argument("events")
    irq.add_argument("--min-store", type=int, required=True)
    irq.add_argument("--min-pmp", type=int, required=True)
    fetch = commands.add_parser("fetch-scrub", help="ITCM walk slots against core fetches")
    fetch.set_defaults(function=check_fetch_scrub)
    fetch.add_argument("--run", required=True, help="run folder with events.log and tcm.log")
    fetch.add_argument("--min-moved", type=int, required=True, help="fewest walk slots moved by a fetch")
    regs = commands.add_parser("apb-regs", help="safety manager register map against a model of it")
    regs.set_defaults(function=check_apb_regs)
    regs.add_argument("--name", required=True, help="schedule name in the report")
    regs.add_argument("--schedule", required=True)
    regs.add_argument("--events", required=True)
    regs.add_argument("--boot-run", type=int, choices=(0, 1), required=True)
    args = parser.parse_args()
    return args.function(args)


if __name__ == "__main__":
    sys.exit(main())
