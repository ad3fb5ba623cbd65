#!/usr/bin/env python3
import argparse
import collections
import contextlib
import io
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from check_safety_counts import WATCHDOG_REGISTERS, Watchdog  # noqa: E402
from compare_commits import (CLASSES, COMMAND, COUNTERS, DRAIN_LIMIT, DRAIN_LIMIT_RESET, DTCM_WINDOW,  # noqa: E402
                             FATAL_CAUSE, ID, ID_VALUE, INIT_CYCLES, ITCM_WINDOW, LOG_POP, LOG_REGISTERS, STATUS,
                             STATUS_INIT, STATUS_LOCK, STATUS_RESETTING, STATUS_RUN, STROBE_WORD, UNITS, WDT_CLOSE,
                             WDT_COUNT, WDT_CTRL, WDT_KICK, WDT_OPEN, event_tuples, read_tcm)

AXI_MEM_BASE = 0x40000000
AXI_DEV_BASE = 0x80000000
TOHOST = 0x80000000
WFI = 0x10500073
LINE_CAUSE = 0x80000010


def number(fields, key):
    return int(fields[key], 0)


def is_fence(instr):
    return instr & 0x707F == 0x000F


def sent(cycle, f):
    # First edge with the valid high. Without +axi_wait only the handshake edge is known.
    return cycle - int(f.get("wait", 0))


def word(address):
    return address & ~3


def load_operands(instr):
    """Base register and offset of a load, or None for any other instruction"""
    if instr & 3 == 3:
        if instr & 0x7F != 0x03:
            return None
        return (instr >> 15) & 31, ((instr >> 20) ^ 0x800) - 0x800
    funct3 = (instr >> 13) & 7
    if instr & 3 == 0 and funct3 == 2:  # c.lw
        offset = ((instr >> 10) & 7) << 3 | ((instr >> 6) & 1) << 2 | ((instr >> 5) & 1) << 6
        return ((instr >> 7) & 7) + 8, offset
    if instr & 3 == 2 and funct3 == 2:  # c.lwsp
        offset = ((instr >> 12) & 1) << 5 | ((instr >> 4) & 7) << 2 | ((instr >> 2) & 3) << 6
        return 2, offset
    return None


class AxiReads:
    """Committed AXI memory loads, each with the AR that fetched its word, if any.

    Load addresses come from a copy of the register file kept from the commit
    and device return values. A load takes the next AR to its word whose R
    handshake comes before the load commits. Loads fully covered by the store
    buffer send no read and keep None."""

    def __init__(self, events):
        reads, responses = [], []
        for cycle, kind, f in events:
            if kind == "axi" and f.get("ch") == "ar":
                reads.append({"sent": sent(cycle, f), "handshake": cycle, "addr": number(f, "addr"), "r": None})
            elif kind == "axi" and f.get("ch") == "r":
                responses.append(cycle)
        for read, response in zip(reads, responses):
            read["r"] = response
        self.reads = [r for r in reads if AXI_MEM_BASE <= r["addr"] < AXI_DEV_BASE]

        self.loads, self.unknown = [], []
        registers = {0: 0}
        position = 0
        for cycle, kind, f in events:
            if kind == "rollback":
                registers = {0: 0}
            elif kind == "devret" and number(f, "rd") != 0:
                registers[number(f, "rd")] = number(f, "data")
            if kind != "commit":
                continue
            operands = load_operands(number(f, "instr"))
            if operands is not None:
                base, offset = operands
                if base not in registers:
                    self.unknown.append((cycle, f["pc"]))
                else:
                    address = (registers[base] + offset) & 0xFFFFFFFF
                    if AXI_MEM_BASE <= address < AXI_DEV_BASE:
                        load = {"commit": cycle, "pc": f["pc"], "addr": address, "read": None}
                        for index in range(position, len(self.reads)):
                            read = self.reads[index]
                            if read["sent"] > cycle:
                                break
                            if word(read["addr"]) == word(address) and read["r"] is not None and read["r"] < cycle:
                                load["read"] = read
                                position = index + 1
                                break
                        self.loads.append(load)
            if "rd" in f and "devload" not in f:
                registers[number(f, "rd")] = number(f, "data")


class AxiWrites:
    """Committed stores to AXI addresses paired with their AW, W and B handshakes in order."""

    def __init__(self, events):
        self.errors = []
        stores = [(cycle, number(f, "addr"), number(f, "data"))
                  for cycle, kind, f in events if kind == "commit" and "strb" in f and number(f, "addr") >= AXI_MEM_BASE]
        handshakes = {"aw": [], "w": [], "b": []}
        for cycle, kind, f in events:
            if kind == "axi" and f.get("ch") in handshakes:
                handshakes[f["ch"]].append((cycle, f))
        self.writes = []
        for index, (commit_cycle, address, data) in enumerate(stores):
            write = {"commit": commit_cycle, "addr": address, "data": data, "aw": None, "w": None, "b": None,
                     "issue": None}
            starts = [sent(*handshakes[channel][index]) for channel in ("aw", "w") if index < len(handshakes[channel])]
            write["issue"] = min(starts, default=None)
            if index < len(handshakes["aw"]):
                aw_cycle, aw = handshakes["aw"][index]
                if number(aw, "addr") & ~3 != address & ~3:
                    self.errors.append(f"store {index} at cycle {commit_cycle} to 0x{address:08x} "
                                       f"pairs with AW 0x{number(aw, 'addr'):08x} at cycle {aw_cycle}")
                write["aw"] = aw_cycle
            for channel in ("w", "b"):
                if index < len(handshakes[channel]):
                    write[channel] = handshakes[channel][index][0]
            if write["aw"] is None and address != TOHOST:
                self.errors.append(f"store at cycle {commit_cycle} to 0x{address:08x} never reached AW")
            self.writes.append(write)
        if len(handshakes["aw"]) > len(stores):
            self.errors.append(f"{len(handshakes['aw'])} AW handshakes for {len(stores)} committed stores")


def check_wfi_order(events, minimum):
    writes = AxiWrites(events)
    errors = list(writes.errors)
    checked = 0
    rises = [cycle for cycle, kind, f in events if kind == "irq" and f.get("level") == "1"]
    for cycle, kind, f in events:
        if kind != "commit" or number(f, "instr") != WFI:
            continue
        before = [rise for rise in rises if rise <= cycle]
        if not before:
            errors.append(f"WFI at cycle {cycle} woke with no line risen")
            continue
        rise = before[-1]
        checked += 1
        for write in writes.writes:
            if write["commit"] >= rise or write["addr"] >= AXI_DEV_BASE:
                continue
            if write["b"] is None or write["b"] > rise:
                errors.append(f"store to 0x{write['addr']:08x} committed at cycle {write['commit']}: write response "
                              f"at cycle {write['b']}, after the wake line rose at cycle {rise} (WFI at {cycle})")
    return errors, checked


def check_fence_order(events, minimum):
    """Every write older than a FENCE is answered before a device write or an AXI memory read younger than it"""
    writes = AxiWrites(events)
    loads = AxiReads(events)
    errors = list(writes.errors)
    checked = reads = 0
    fences = [cycle for cycle, kind, f in events if kind == "commit" and is_fence(number(f, "instr"))]
    for position, fence in enumerate(fences):
        older = [w for w in writes.writes if w["commit"] < fence and w["addr"] != TOHOST]
        if not older:
            continue
        unanswered = [w for w in older if w["b"] is None]
        checked_here = False

        # DEVICE WRITE AFTER THE FENCE
        doorbells = [w for w in writes.writes if w["commit"] > fence and w["addr"] >= AXI_DEV_BASE]
        if doorbells:
            doorbell = doorbells[0]
            if doorbell["aw"] is None or doorbell["w"] is None:
                errors.append(f"device write after the FENCE at cycle {fence} never reached the bus")
            else:
                checked_here = True
                for write in older:
                    if write["addr"] < AXI_DEV_BASE and (write["b"] is None or
                                                         write["b"] >= min(doorbell["aw"], doorbell["w"])):
                        errors.append(f"store to 0x{write['addr']:08x} before the FENCE at cycle {fence}: write "
                                      f"response at cycle {write['b']}, device write AW {doorbell['aw']} W "
                                      f"{doorbell['w']}")

        # AXI MEMORY READS AFTER THE FENCE, UP TO THE NEXT ONE
        following = fences[position + 1] if position + 1 < len(fences) else None
        younger = [load for load in loads.loads if load["commit"] > fence and
                   (following is None or load["commit"] < following) and load["read"] is not None]
        for load in younger:
            checked_here = True
            reads += 1
            read = load["read"]["sent"]
            late = unanswered + [w for w in older if w["b"] is not None and w["b"] >= read]
            for write in late[:2]:
                errors.append(f"AR to 0x{load['addr']:08x} at cycle {read} for the load at {load['pc']} after the "
                              f"FENCE committed at cycle {fence}: the older store to 0x{write['addr']:08x} "
                              f"committed at cycle {write['commit']} got its write response at cycle {write['b']}")
        unknown = [pc for cycle, pc in loads.unknown if cycle > fence and (following is None or cycle < following)]
        if unknown:
            errors.append(f"loads at {', '.join(unknown[:3])} after the FENCE at cycle {fence} have an unknown "
                          "base register, so their reads cannot be checked")
        checked += checked_here
    print(f"{len(fences)} FENCEs, {checked} with an older write and a younger device write or AXI memory read, "
          f"{reads} younger AXI memory reads")
    return errors, checked


def check_axi_order(events, minimum):
    writes = AxiWrites(events)
    errors = list(writes.errors)

    # A read raised before a write and accepted beside it is legal, so the
    # handshake edges alone cannot decide.
    bare = [cycle for cycle, kind, f in events if kind == "axi" and f.get("ch") in ("aw", "w", "ar") and "wait" not in f]
    if bare:
        errors.append(f"{len(bare)} AXI address or W handshakes without the edges their valid waited, first at cycle "
                      f"{bare[0]} (harness option +axi_wait)")

    # The run ends when the TOHOST write reaches the slave, before its response
    errors += [f"store to 0x{w['addr']:08x} committed at cycle {w['commit']} has no write response"
               for w in writes.writes if w["b"] is None and w["addr"] != TOHOST]
    reads = met = unissued = 0
    for cycle, kind, f in events:
        if kind != "axi" or f.get("ch") != "ar" or not AXI_MEM_BASE <= number(f, "addr") < AXI_DEV_BASE:
            continue
        reads += 1
        address = number(f, "addr")
        start = sent(cycle, f)

        # A write raised by the edge the read was raised is older than the
        # load, because a younger store commits only after the load's R data.
        # Such a write must have its response before that edge, the same-cycle
        # raise included. A store still in the buffer gives its bytes by
        # forwarding, and the read may go.
        issued = [w for w in writes.writes if word(w["addr"]) == word(address) and w["issue"] is not None and
                  w["issue"] <= start]
        for w in issued:
            if w["b"] is None or w["b"] >= start:
                errors.append(f"AR to 0x{address:08x} raised at cycle {start}, the older store committed at cycle "
                              f"{w['commit']} raised its write at cycle {w['issue']} (AW handshake {w['aw']}) and "
                              f"got its write response at cycle {w['b']}")
        older = [w for w in writes.writes if word(w["addr"]) == word(address) and w["commit"] <= start + 1]
        unissued += len(older) > len([w for w in older if w in issued])
        met += bool(older) and max(older, key=lambda w: w["commit"]) in issued
    print(f"{reads} AXI memory reads, {met} behind a store to their word on the bus, {unissued} with an older store "
          "to their word not yet on AW (not checked)")
    return errors, met


def instruction_kind(instr):
    if instr & 3 != 3:
        return "other"
    opcode, funct3 = instr & 0x7F, (instr >> 12) & 7
    if opcode == 0x23:
        return "store"
    if opcode == 0x73 and funct3 in (1, 5) and 0x3B0 <= instr >> 20 <= 0x3BF:
        return "pmp"
    return "other"


def check_irq_wait(events, minimum, min_pmp):
    """An instruction that an interrupt meets waiting in W commits after the handler, from mepc"""
    errors, met = [], {"store": 0, "pmp": 0, "other": 0}
    commits = [(cycle, f) for cycle, kind, f in events if kind == "commit"]
    position = 0
    for cycle, kind, f in events:
        if kind != "trap" or f.get("interrupt") != "1":
            continue
        while position < len(commits) and commits[position][0] <= cycle:
            position += 1
        before = commits[position - 1][0] if position else 0
        after = next((entry for entry in commits[position:] if entry[1]["pc"] == f["epc"]), None)
        if after is None:
            errors.append(f"trap at cycle {cycle}: the instruction at mepc {f['epc']} never commits")
            continue

        # W held the instruction for at least two edges when the line won
        if cycle - before >= 2:
            met[instruction_kind(number(after[1], "instr"))] += 1
    print(f"interrupts met a waiting store {met['store']} times, a waiting PMP write {met['pmp']} times, other "
          f"instructions {met['other']} times")
    if met["pmp"] < min_pmp:
        errors.append(f"interrupts on a waiting PMP write {met['pmp']}, at least {min_pmp} needed")
    return errors, met["store"]


def check_irq_latency(events, minimum):
    errors = []
    latencies = {}
    rise = {}
    rises = 0
    for cycle, kind, f in events:
        if kind == "irq":
            line = number(f, "line")
            if f.get("level") == "1":
                rise[line] = cycle
                rises += 1
            else:
                rise.pop(line, None)
        elif kind == "trap" and f.get("interrupt") == "1":
            cause = number(f, "cause")
            line = cause - LINE_CAUSE
            if not 0 <= line < 32:
                errors.append(f"trap at cycle {cycle} with cause 0x{cause:08x}, not a line")
                continue
            if line not in rise:
                errors.append(f"trap at cycle {cycle} for line {line}, which is low")
                continue
            # The model checks the entry cycle, so the latency is only counted here
            latency = cycle - rise.pop(line)
            latencies[latency] = latencies.get(latency, 0) + 1
    traps = sum(latencies.values())
    if traps != rises:
        errors.append(f"{rises} line rises but {traps} traps")
    summary = ", ".join(f"{count} at {latency}" for latency, count in sorted(latencies.items()))
    print(f"interrupt entry, edges from the line drive to the trap: {summary or 'none'}")
    return errors, traps


# ITCM WALK SLOTS AGAINST FETCHES

WINDOW_CYCLES = 16


def itcm_fetches(tcm):
    return {int(parts[0]) for parts in tcm if parts[1] == "i" and parts[2] != "scrub" and parts[3] == "r"}


def check_fetch_scrub(events, tcm):
    """The walk slot gives way to a fetch and to nothing else"""
    releases = [cycle for cycle, kind, f in events if kind == "reset" and f["level"] == "1"]
    scrub, core = {}, itcm_fetches(tcm)
    for parts in tcm:
        if parts[1] == "i" and parts[2] == "scrub":
            scrub.setdefault(int(parts[0]), parts[3])
    if len(releases) != 1 or not scrub:
        return [f"{len(releases)} releases and {len(scrub)} ITCM walk slots, expected one release and a walk"], 0

    # The first window starts in cycle 16,384 after the release, which the
    # trace numbers as the edge that ends it.
    start = releases[0] + 1 + INIT_CYCLES
    last = max(max(scrub), max(core, default=0))
    errors, windows, moved, offsets = [], 0, 0, collections.Counter()
    for window in range(start, last - WINDOW_CYCLES, WINDOW_CYCLES):
        slots = [cycle for cycle in range(window, window + WINDOW_CYCLES) if cycle in scrub]
        windows += 1
        if len(slots) != 1:
            errors.append(f"window from edge {window}: {len(slots)} walk slots")
            continue
        offset = slots[0] - window
        offsets[offset] += 1
        moved += offset != 0
        waited = [cycle for cycle in range(window, slots[0]) if cycle not in core]
        if waited:
            errors.append(f"window from edge {window}: walk slot at +{offset}, but no fetch held the port at "
                          f"edges {waited[:4]}")
    spread = ", ".join(f"+{offset}: {count}" for offset, count in sorted(offsets.items()))
    print(f"{windows} ITCM walk windows, {moved} slots moved by a fetch ({spread})")
    return errors, moved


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
        self.watchdog = Watchdog()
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
        return self.watchdog.enabled()

    def status(self, edge):
        return ((STATUS_RUN if self.released() else 0) | (STATUS_INIT if self.init_done(edge) else 0) |
                (STATUS_RESETTING if self.resetting(edge) else 0) | (STATUS_LOCK if self.enabled() else 0))

    def late_fault_before(self, edge):
        self.watchdog.advance(edge + 1)
        return bool(self.watchdog.faults)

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
        if address in WATCHDOG_REGISTERS:
            return False, self.watchdog.transfer(edge_done, False, address, 0)[1]
        values = {ID: ID_VALUE, STATUS: self.status(edge), DRAIN_LIMIT: self.drain_limit}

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
        if address in WATCHDOG_REGISTERS:
            error, _ = self.watchdog.transfer(edge_done, True, address, data)
            if self.watchdog.faults:
                raise OutsideModel(f"early kick at WDT_COUNT {self.watchdog.kicks[-1][1]}, the fault is not modelled")
            return bool(error)
        if address == DRAIN_LIMIT:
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
    return problems, notes, summary, checked["schedule"]


def check_apb_regs(events, schedule_path, boot_run):
    schedule = read_schedule(schedule_path)
    if not schedule:
        return [f"empty schedule {schedule_path}"], 0
    name = os.path.splitext(os.path.basename(schedule_path))[0]
    problems, notes, summary, checked = apb_regs(name, schedule, events, boot_run)
    for note in notes:
        print(f"note {name}: {note}")
    print(f"{name}: {summary}")
    return problems, checked


# PLANTED FAULTS
# Each returns the edited events and TCM trace, and what it planted.

def late_walk_slot(events, tcm):
    # A walk slot in mid-run moved one cycle later, into a cycle that no fetch holds
    core = itcm_fetches(tcm)
    slots = [index for index, parts in enumerate(tcm) if parts[1:3] == ["i", "scrub"] and int(parts[0]) + 1 not in core]
    index = slots[len(slots) // 2]
    moved = list(tcm)
    moved[index] = [str(int(tcm[index][0]) + 1)] + tcm[index][1:]
    return events, moved, f"walk slot at edge {tcm[index][0]} moved one cycle later"


def flipped_slverr(events, tcm):
    # pslverr of the middle APB transfer inverted
    transfers = [index for index, (_, kind, _) in enumerate(events) if kind == "apb"]
    index = transfers[len(transfers) // 2]
    cycle, kind, f = events[index]
    edited = list(events)
    edited[index] = (cycle, kind, {**f, "slverr": "0" if f["slverr"] == "1" else "1"})
    return edited, tcm, f"pslverr of the transfer at edge {cycle} inverted"


def main():
    parser = argparse.ArgumentParser(description="ordering, timing and register map checks on a harness events.log")
    parser.add_argument("check", choices=["wfi-order", "fence-order", "irq-latency", "axi-order", "irq-wait",
                                          "fetch-scrub", "apb-regs"])
    parser.add_argument("events")
    parser.add_argument("--min-count", type=int, default=1,
                        help="fewest WFIs, FENCEs, traps, AXI memory reads behind a store to their word on the bus, "
                             "interrupts on a waiting store, ITCM walk slots moved by a fetch or schedule transfers "
                             "checked for a pass")
    parser.add_argument("--min-pmp", type=int, default=0, help="irq-wait: fewest interrupts on a waiting PMP write")
    parser.add_argument("--schedule", help="apb-regs: the APB schedule of the run")
    parser.add_argument("--boot-run", type=int, choices=(0, 1), help="apb-regs: the boot_run_i strap of the run")
    parser.add_argument("--control", action="store_true",
                        help="fetch-scrub and apb-regs: also check a copy with a planted fault, which must fail")
    options = parser.parse_args()

    checks = {
        "wfi-order": lambda events, tcm: check_wfi_order(events, options.min_count),
        "fence-order": lambda events, tcm: check_fence_order(events, options.min_count),
        "axi-order": lambda events, tcm: check_axi_order(events, options.min_count),
        "irq-wait": lambda events, tcm: check_irq_wait(events, options.min_count, options.min_pmp),
        "irq-latency": lambda events, tcm: check_irq_latency(events, options.min_count),
        "fetch-scrub": check_fetch_scrub,
        "apb-regs": lambda events, tcm: check_apb_regs(events, options.schedule, bool(options.boot_run)),
    }
    planted = {"fetch-scrub": late_walk_slot, "apb-regs": flipped_slverr}
    if options.check == "apb-regs" and (options.schedule is None or options.boot_run is None):
        parser.error("apb-regs needs --schedule and --boot-run")
    if options.control and options.check not in planted:
        parser.error(f"{options.check} has no planted control")
    try:
        events = event_tuples(options.events)
        if not any(kind == "end" for _, kind, _ in events):
            print(f"FAIL {options.check}: the run has no end event")
            return 1
        tcm = read_tcm(os.path.dirname(options.events) or ".") if options.check == "fetch-scrub" else None
        errors, checked = checks[options.check](events, tcm)
        if options.control:
            # Only an error that the clean run does not have counts, and the
            # copy's own summary lines are dropped.
            *copy, what = planted[options.check](events, tcm)
            with contextlib.redirect_stdout(io.StringIO()):
                found = [error for error in checks[options.check](*copy)[0] if error not in errors]
            print(f"{'PASS' if found else 'FAIL'} control-{options.check}: {what}: "
                  f"{found[0] if found else 'the planted fault was not caught'}")
            errors += [] if found else ["planted control not caught"]
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL {options.check}: {error}")
        return 1

    for error in errors[:10]:
        print(f"MISMATCH {error}")
    if checked < options.min_count:
        errors.append("too few cases")
        print(f"FAIL {options.check}: {checked} cases checked, at least {options.min_count} needed")
        return 1
    if errors:
        print(f"FAIL {options.check}: {len(errors)} errors in {checked} cases")
        return 1
    print(f"PASS {options.check}: {checked} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
