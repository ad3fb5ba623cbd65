#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from check_events import AXI_DEV_BASE, AXI_MEM_BASE, AxiReads, AxiWrites, is_fence  # noqa: E402


def set_field(line, key, value):
    return re.sub(rf"\b{key}=\S+", f"{key}={value}", line)


def field(line, key):
    match = re.search(rf"\b{key}=(\S+)", line)
    return match.group(1) if match else None


def cycle(line):
    return int(line.split()[0])


def with_cycle(line, value):
    return f"{value} " + line.split(" ", 1)[1]


def read(path):
    with open(path) as file:
        return file.read().splitlines()


def first(lines, predicate):
    for index, line in enumerate(lines):
        if predicate(line):
            return index
    return None


# EDITS
def event(kind, *words, without=None):
    return lambda line: f" {kind} " in line and all(word in line + " " for word in words) and \
        (without is None or without not in line + " ")


def xor(mask):
    return lambda text: f"0x{int(text, 0) ^ mask:08x}"


def add(step):
    return lambda text: f"0x{int(text, 0) + step:08x}"


def edit(name, test, key=None, change=None, last=False):
    """Edit of the first or last line that passes test: a new value of one field, the cycle moved by change, or
    the line deleted when no key is given"""
    def apply(lines):
        at = [index for index, line in enumerate(lines) if test(line)][-1 if last else 0]
        if key is None:
            del lines[at]
        elif key == "cycle":
            lines[at] = with_cycle(lines[at], cycle(lines[at]) + change)
        else:
            lines[at] = set_field(lines[at], key, change(field(lines[at], key)))
    apply.__name__ = f"edit_{name}"
    return apply


# EVENT CHECK EDITS
def edit_late_response(lines):
    """Move the last write response before the first line rise, a memory store's, after the rise."""
    rise = first(lines, lambda l: " irq " in l and "level=1" in l)
    at = [i for i, l in enumerate(lines[:rise]) if " axi ch=b " in l][-1]
    lines[at] = with_cycle(lines[at], cycle(lines[rise]) + 1)


def edit_response_after_doorbell(lines):
    """Move the response of the store before the first FENCE past the next device AW."""
    fence = first(lines, lambda l: " commit " in l and (int(field(l, "instr"), 0) & 0x707F) == 0x000F)
    responses = [i for i, l in enumerate(lines[:fence]) if " axi ch=b " in l]
    doorbell = next(i for i in range(fence, len(lines))
                    if " axi ch=aw " in lines[i] and int(field(lines[i], "addr"), 0) >= 0x80000000)
    at = responses[-1] if responses else next(i for i in range(fence, len(lines)) if " axi ch=b " in lines[i])
    lines[at] = with_cycle(lines[at], cycle(lines[doorbell]))


def edit_read_before_response(lines):
    """Move an AXI memory read back to the write response of an older store to its word that was already on AW."""
    events = [(cycle(l), l.split()[1], dict(w.split("=", 1) for w in l.split()[2:] if "=" in w)) for l in lines]
    writes = AxiWrites(events).writes
    for index, (at, kind, f) in enumerate(events):
        if kind != "axi" or f.get("ch") != "ar" or not AXI_MEM_BASE <= int(f["addr"], 0) < AXI_DEV_BASE:
            continue
        older = [w for w in writes if w["addr"] & ~3 == int(f["addr"], 0) & ~3 and w["aw"] is not None and
                 w["b"] is not None and w["aw"] < w["b"] < at]
        if older:
            moved = with_cycle(lines.pop(index), older[-1]["b"])
            lines.insert(first(lines, lambda l: cycle(l) > older[-1]["b"]), moved)
            return None


def parsed(lines):
    return [(cycle(l), l.split()[1], dict(w.split("=", 1) for w in l.split()[2:] if "=" in w)) for l in lines]


def move_line(lines, index, to):
    """Move a line to edge `to`, after the lines already there, as raised at that edge"""
    moved = with_cycle(lines.pop(index), to)
    moved = set_field(moved, "wait", "0")
    lines.insert(first(lines, lambda l: cycle(l) > to), moved)


def edit_read_beside_write(lines):
    """Raise an AXI memory read in the edge an older store to its word raised its write."""
    events = parsed(lines)
    writes = AxiWrites(events).writes
    for index, (at, kind, f) in enumerate(events):
        if kind != "axi" or f.get("ch") != "ar" or not AXI_MEM_BASE <= int(f["addr"], 0) < AXI_DEV_BASE:
            continue
        older = [w for w in writes if w["addr"] & ~3 == int(f["addr"], 0) & ~3 and w["issue"] is not None and
                 w["b"] is not None and w["issue"] < at - int(f.get("wait", 0))]
        if older:
            move_line(lines, index, older[-1]["issue"])
            return None


def edit_read_before_fence_response(lines):
    """Raise the first AXI memory read after a FENCE in the edge of the last write response before it."""
    events = parsed(lines)
    writes = AxiWrites(events).writes
    loads = AxiReads(events).loads
    for fence, kind, f in events:
        if kind != "commit" or not is_fence(int(f["instr"], 0)):
            continue
        answers = [w["b"] for w in writes if w["commit"] < fence and w["b"] is not None]
        younger = [load["read"] for load in loads if load["commit"] > fence and load["read"] is not None]
        if answers and younger:
            read = younger[0]
            index = first(lines, lambda l: cycle(l) == read["handshake"] and " axi ch=ar " in l)
            move_line(lines, index, max(answers))
            return None


# TIMEBASE EDITS
def edit_tt_extra(lines):
    at = first(lines, lambda l: " tt " in l)
    lines.insert(at + 1, set_field(lines[at], "bit", str((int(field(lines[at], "bit")) + 1) % 8)))


def edit_read_data(lines):
    """Flip a bit of the first read response that returns a non-zero value."""
    reads = [i for i, l in enumerate(lines) if " ldev " in l and "write=0" in l]
    at = next(i for i in range(reads[0], len(lines))
              if " ldevrsp " in lines[i] and int(field(lines[i], "data"), 0) != 0)
    lines[at] = set_field(lines[at], "data", f"0x{int(field(lines[at], 'data'), 0) ^ 0x4:08x}")


def edit_pps_early(lines):
    """Every PPS pulse one cycle earlier, so every capture read is one less."""
    for at, line in enumerate(lines):
        if " pps " in line:
            lines[at] = with_cycle(line, cycle(line) - 1)


# COUNTER EDITS
# The counter program reads each counter after a write, so the model predicts
# these reads. Each edit returns the PC whose mismatch must be reported.
def csr_read_at(line, number):
    if " commit " not in line or "rd=" not in line or field(line, "rd") == "0":
        return False
    instr = int(field(line, "instr"), 0)
    return instr & 0x7F == 0x73 and (instr >> 12) & 3 != 0 and instr >> 20 == number


def counter_read(name, number, last=False, flip=False):
    def apply(lines):
        hits = [i for i, l in enumerate(lines) if csr_read_at(l, number) and (not flip or int(field(l, "data"), 0))]
        at = hits[-1] if last else hits[0]
        value = int(field(lines[at], "data"), 0)
        lines[at] = set_field(lines[at], "data", f"0x{(value ^ 1 if flip else value + 1) & 0xFFFFFFFF:08x}")
        return field(lines[at], "pc")
    apply.__name__ = f"edit_{name}"
    return apply


# A set or clear of an unknown mcycle half, a write of the other half, then
# the first read of the half. Flipping a bit of that read that the set or
# clear made known must be reported, because the model works back from the
# read to the cycle after the set or clear.
def csr_fields(line):
    instr = int(field(line, "instr"), 0)
    return instr >> 20, (instr >> 12) & 7, (instr >> 15) & 31, (instr >> 7) & 31


def kept_bit(name, number, other):
    def apply(lines):
        return flip_kept_bit(lines, number, other)
    apply.__name__ = f"edit_{name}"
    return apply


def flip_kept_bit(lines, number, other):
    registers = {}
    set_clear = None
    for at, line in enumerate(lines):
        if " commit " not in line:
            continue
        csr, funct3, source, rd = csr_fields(line)
        is_csr = int(field(line, "instr"), 0) & 0x7F == 0x73 and funct3 & 3 != 0
        if set_clear is None and is_csr and csr == number and funct3 & 3 in (2, 3) and rd == 0 and source != 0:
            set_clear = source if funct3 & 4 else registers.get(source, 0)
            written = False
        elif set_clear and is_csr and csr == other and (funct3 & 3 == 1 or source != 0):
            written = True
        elif set_clear and written and csr_read_at(line, number):
            bit = set_clear & -set_clear
            value = int(field(line, "data"), 0)
            lines[at] = set_field(line, "data", f"0x{value ^ bit:08x}")
            return field(line, "pc")
        if field(line, "rd") is not None:
            registers[int(field(line, "rd"))] = int(field(line, "data"), 0)
    raise ValueError(f"no read of CSR {number:#x} after a set or clear and a write of CSR {other:#x}")


# Spike's commit log line of a minstret read, one more than Spike's value
def edit_spike_minstret(lines):
    at = first(lines, lambda l: re.search(r"\(0xb02[0-9a-f]{3}[7f]3\) x[1-9]", l))
    words = lines[at].split()
    words[-1] = f"0x{int(words[-1], 16) + 1:08x}"
    lines[at] = " ".join(words)
    return words[3]


INTERRUPT = event("trap", "interrupt=1")
LINE_RISE = event("irq", "level=1")
MODEL_EDITS = {
    "store-load": [edit("register_data", event("commit", "rd=", without="devload"), "data", xor(0x100)),
                   edit("store_data", event("commit", "strb=0x1 "), "data", xor(0x1)),
                   edit("store_strobe", event("commit", "strb="), "strb", lambda text: f"0x{int(text, 0) ^ 0x8:x}"),
                   edit("store_address", event("commit", "strb=0x1 "), "addr", add(1)),
                   edit("pc", event("commit"), "pc", add(2)),
                   edit("instr", event("commit", "rd="), "instr", xor(0x80)),
                   edit("priv", event("commit"), "priv", lambda text: "0"),
                   edit("drop_end", event("end"))],
    "device": [edit("devret_data", event("devret", without="rd=0 "), "data", xor(0x2)),
               edit("drop_device_read", lambda l: " axi ch=ar " in l and int(field(l, "addr"), 0) >= 0x80000000)],
    "irq-latency": [edit("interrupt_bit", INTERRUPT, "cause", lambda text: f"0x{int(text, 0) & 0x7FFFFFFF:08x}"),
                    edit("early_line", LINE_RISE, "cycle", -1), edit("late_line", LINE_RISE, "cycle", 1),
                    edit("late_trap", INTERRUPT, "cycle", 1)],
    "timetag": [edit("tt_late", event("tt"), "cycle", 1), edit_tt_extra, edit("tt_dropped", event("tt"), last=True),
                edit_read_data, edit("response_late", event("ldevrsp"), "cycle", 1),
                edit("push_dropped",
                     lambda l: " ldev " in l and "write=1" in l and int(field(l, "offset"), 0) >= 0x60)],
    "pps": [edit_pps_early],
    "timer": [edit("timer_trap_late", lambda l: " trap " in l and int(field(l, "cause"), 0) == 0x80000007, "cycle", 1)],
    "counter-csr": [counter_read("minstret_read", 0xB02), counter_read("instret_read", 0xC02),
                    counter_read("mcycle_read", 0xB00), counter_read("mcycleh_carry", 0xB80, last=True),
                    counter_read("mcounteren_read", 0x306, flip=True)],
    "counter-halves": [kept_bit("mcycle_kept_low", 0xB00, 0xB80), kept_bit("mcycleh_kept_high", 0xB80, 0xB00)],
}
SPIKE_EDITS = {
    "counter-csr": [edit_spike_minstret],
}
EVENT_EDITS = {
    "wfi-order": [edit_late_response],
    "fence-order": [edit_response_after_doorbell, edit_read_before_fence_response],
    "axi-order": [edit_read_before_response, edit_read_beside_write],
    "irq-wait": [edit("trap_epc", INTERRUPT, "epc", lambda text: "0x00000000")],
}


def main():
    parser = argparse.ArgumentParser(description="every check must fail on a deliberately edited events.log")
    parser.add_argument("--model", required=True)
    parser.add_argument("--run", action="append", default=[], metavar="KIND:ELF:FOLDER",
                        help="a clean run: store-load, device, irq-latency, wfi-order, fence-order, axi-order, "
                             "irq-wait, timetag, pps, timer, counter-csr or counter-halves")
    options = parser.parse_args()

    failures = 0
    tried = 0
    with tempfile.TemporaryDirectory() as scratch:
        for run in options.run:
            kind, elf, folder = run.split(":", 2)
            # The model reads tt.log next to the events it is given.
            if os.path.exists(os.path.join(folder, "tt.log")):
                shutil.copy(os.path.join(folder, "tt.log"), os.path.join(scratch, "tt.log"))
            spike = [os.path.join(folder, "spike_commits.log")]
            commands = [(edit, [options.model, "--quiet", elf, "--events"], "events.log", [])
                        for edit in MODEL_EDITS.get(kind, [])]
            commands += [(edit, [sys.executable, os.path.join(HERE, "check_events.py"), kind], "events.log", [])
                         for edit in EVENT_EDITS.get(kind, [])]
            commands += [(edit, [sys.executable, os.path.join(HERE, "..", "scripts", "compare_commits.py")],
                          "commits.log", spike) for edit in SPIKE_EDITS.get(kind, [])]
            for edit, command, log, reference in commands:
                lines = read(os.path.join(folder, log))
                pc = edit(lines)
                path = os.path.join(scratch, f"{kind}-{edit.__name__}.log")
                with open(path, "w") as file:
                    file.write("\n".join(lines) + "\n")
                result = subprocess.run(command + [path] + reference, capture_output=True, text=True)
                tried += 1
                # An edit that names its PC must be reported there, so a run
                # that already fails elsewhere cannot hide a missed edit.
                caught = result.returncode != 0
                if pc is not None:
                    caught = caught and any(f"at {pc}" in l or f"pc {pc}" in l for l in result.stdout.splitlines()
                                            if l.startswith(("MISMATCH", "  seen", "  expected")))
                verdict = "caught" if caught else "MISSED"
                last = result.stdout.strip().splitlines()
                print(f"{verdict:7} {kind:12} {edit.__name__:30} {last[0] if last else ''}")
                failures += 0 if caught else 1

    if tried == 0:
        print("FAIL no edit applied")
        return 1
    if failures:
        print(f"FAIL {failures} of {tried} edited logs passed a check")
        return 1
    print(f"PASS all {tried} edited logs failed their check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
