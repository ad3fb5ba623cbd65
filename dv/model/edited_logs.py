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
from check_events import AXI_DEV_BASE, AXI_MEM_BASE, AxiWrites  # noqa: E402


def set_field(line, key, value):
    return re.sub(rf"\b{key}=\S+", f"{key}={value}", line)


def field(line, key):
    match = re.search(rf"\b{key}=(\S+)", line)
    return match.group(1) if match else None


def cycle(line):
    return int(line.split()[0])


def with_cycle(line, value):
    return f"{value} " + line.split(" ", 1)[1]


def first(lines, predicate):
    for index, line in enumerate(lines):
        if predicate(line):
            return index
    return None


# MODEL EDITS
def edit_register_data(lines):
    at = first(lines, lambda l: " commit " in l and "rd=" in l and "devload" not in l)
    lines[at] = set_field(lines[at], "data", f"0x{int(field(lines[at], 'data'), 0) ^ 0x100:08x}")


def edit_store_data(lines):
    at = first(lines, lambda l: " commit " in l and "strb=0x1 " in l + " ")
    lines[at] = set_field(lines[at], "data", f"0x{int(field(lines[at], 'data'), 0) ^ 0x1:08x}")


def edit_store_strobe(lines):
    at = first(lines, lambda l: " commit " in l and "strb=" in l)
    lines[at] = set_field(lines[at], "strb", f"0x{int(field(lines[at], 'strb'), 0) ^ 0x8:x}")


def edit_store_address(lines):
    at = first(lines, lambda l: " commit " in l and "strb=0x1 " in l + " ")
    lines[at] = set_field(lines[at], "addr", f"0x{int(field(lines[at], 'addr'), 0) + 1:08x}")


def edit_pc(lines):
    at = first(lines, lambda l: " commit " in l)
    lines[at] = set_field(lines[at], "pc", f"0x{int(field(lines[at], 'pc'), 0) + 2:08x}")


def edit_instr(lines):
    at = first(lines, lambda l: " commit " in l and "rd=" in l)
    lines[at] = set_field(lines[at], "instr", f"0x{int(field(lines[at], 'instr'), 0) ^ 0x80:08x}")


def edit_priv(lines):
    at = first(lines, lambda l: " commit " in l)
    lines[at] = set_field(lines[at], "priv", "0")


def edit_devret_data(lines):
    at = first(lines, lambda l: " devret " in l and "rd=0 " not in l + " ")
    lines[at] = set_field(lines[at], "data", f"0x{int(field(lines[at], 'data'), 0) ^ 0x2:08x}")


def edit_drop_device_read(lines):
    at = first(lines, lambda l: " axi ch=ar " in l and int(field(l, "addr"), 0) >= 0x80000000)
    del lines[at]


def edit_interrupt_bit(lines):
    at = first(lines, lambda l: " trap " in l and "interrupt=1" in l)
    lines[at] = set_field(lines[at], "cause", f"0x{int(field(lines[at], 'cause'), 0) & 0x7FFFFFFF:08x}")


def edit_early_line(lines):
    at = first(lines, lambda l: " irq " in l and "level=1" in l)
    lines[at] = with_cycle(lines[at], cycle(lines[at]) - 1)


def edit_late_line(lines):
    at = first(lines, lambda l: " irq " in l and "level=1" in l)
    lines[at] = with_cycle(lines[at], cycle(lines[at]) + 1)


def edit_drop_end(lines):
    at = first(lines, lambda l: " end " in l)
    del lines[at]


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


def edit_trap_epc(lines):
    at = first(lines, lambda l: " trap " in l and "interrupt=1" in l)
    lines[at] = set_field(lines[at], "epc", "0x00000000")


def edit_late_trap(lines):
    at = first(lines, lambda l: " trap " in l and "interrupt=1" in l)
    lines[at] = with_cycle(lines[at], cycle(lines[at]) + 1)


# TIMEBASE EDITS
def edit_tt_late(lines):
    at = first(lines, lambda l: " tt " in l)
    lines[at] = with_cycle(lines[at], cycle(lines[at]) + 1)


def edit_tt_extra(lines):
    at = first(lines, lambda l: " tt " in l)
    lines.insert(at + 1, set_field(lines[at], "bit", str((int(field(lines[at], "bit")) + 1) % 8)))


def edit_tt_dropped(lines):
    at = [i for i, l in enumerate(lines) if " tt " in l][-1]
    del lines[at]


def edit_read_data(lines):
    """Flip a bit of the first read response that returns a non-zero value."""
    reads = [i for i, l in enumerate(lines) if " ldev " in l and "write=0" in l]
    at = next(i for i in range(reads[0], len(lines))
              if " ldevrsp " in lines[i] and int(field(lines[i], "data"), 0) != 0)
    lines[at] = set_field(lines[at], "data", f"0x{int(field(lines[at], 'data'), 0) ^ 0x4:08x}")


def edit_response_late(lines):
    at = first(lines, lambda l: " ldevrsp " in l)
    lines[at] = with_cycle(lines[at], cycle(lines[at]) + 1)


def edit_push_dropped(lines):
    at = first(lines, lambda l: " ldev " in l and "write=1" in l and int(field(l, "offset"), 0) >= 0x60)
    del lines[at]


def edit_pps_early(lines):
    """Every PPS pulse one cycle earlier, so every capture read is one less."""
    for at, line in enumerate(lines):
        if " pps " in line:
            lines[at] = with_cycle(line, cycle(line) - 1)


def edit_timer_trap_late(lines):
    at = first(lines, lambda l: " trap " in l and int(field(l, "cause"), 0) == 0x80000007)
    lines[at] = with_cycle(lines[at], cycle(lines[at]) + 1)


# COUNTER EDITS
# The counter program reads each counter after a write, so the model predicts
# these reads. Each edit returns the PC whose mismatch must be reported.
def csr_read_at(line, number):
    if " commit " not in line or "rd=" not in line or field(line, "rd") == "0":
        return False
    instr = int(field(line, "instr"), 0)
    return instr & 0x7F == 0x73 and (instr >> 12) & 3 != 0 and instr >> 20 == number


def bump_counter_read(lines, number, last=False, flip=False):
    hits = [i for i, l in enumerate(lines) if csr_read_at(l, number) and (not flip or int(field(l, "data"), 0))]
    at = hits[-1] if last else hits[0]
    value = int(field(lines[at], "data"), 0)
    lines[at] = set_field(lines[at], "data", f"0x{(value ^ 1 if flip else value + 1) & 0xFFFFFFFF:08x}")
    return field(lines[at], "pc")


def edit_minstret_read(lines):
    return bump_counter_read(lines, 0xB02)


def edit_instret_read(lines):
    return bump_counter_read(lines, 0xC02)


def edit_mcycle_read(lines):
    return bump_counter_read(lines, 0xB00)


def edit_mcycleh_carry(lines):
    return bump_counter_read(lines, 0xB80, last=True)


def edit_mcounteren_read(lines):
    return bump_counter_read(lines, 0x306, flip=True)


# A set or clear of an unknown mcycle half, a write of the other half, then
# the first read of the half. Flipping a bit of that read that the set or
# clear made known must be reported, because the model works back from the
# read to the cycle after the set or clear.
def csr_fields(line):
    instr = int(field(line, "instr"), 0)
    return instr >> 20, (instr >> 12) & 7, (instr >> 15) & 31, (instr >> 7) & 31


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


def edit_mcycle_kept_low(lines):
    return flip_kept_bit(lines, 0xB00, 0xB80)


def edit_mcycleh_kept_high(lines):
    return flip_kept_bit(lines, 0xB80, 0xB00)


# Spike's commit log line of a minstret read, one more than Spike's value
def edit_spike_minstret(lines):
    at = first(lines, lambda l: re.search(r"\(0xb02[0-9a-f]{3}[7f]3\) x[1-9]", l))
    words = lines[at].split()
    words[-1] = f"0x{int(words[-1], 16) + 1:08x}"
    lines[at] = " ".join(words)
    return words[3]


MODEL_EDITS = {
    "store-load": [edit_register_data, edit_store_data, edit_store_strobe, edit_store_address, edit_pc, edit_instr,
                   edit_priv, edit_drop_end],
    "device": [edit_devret_data, edit_drop_device_read],
    "irq-latency": [edit_interrupt_bit, edit_early_line, edit_late_line, edit_late_trap],
    "timetag": [edit_tt_late, edit_tt_extra, edit_tt_dropped, edit_read_data, edit_response_late, edit_push_dropped],
    "pps": [edit_pps_early],
    "timer": [edit_timer_trap_late],
    "counter-csr": [edit_minstret_read, edit_instret_read, edit_mcycle_read, edit_mcycleh_carry,
                    edit_mcounteren_read],
    "counter-halves": [edit_mcycle_kept_low, edit_mcycleh_kept_high],
}
SPIKE_EDITS = {
    "counter-csr": [edit_spike_minstret],
}
EVENT_EDITS = {
    "wfi-order": [edit_late_response],
    "fence-order": [edit_response_after_doorbell],
    "axi-order": [edit_read_before_response],
    "irq-wait": [edit_trap_epc],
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
            with open(os.path.join(folder, "events.log")) as file:
                clean = file.read().splitlines()
            # The model reads tt.log next to the events it is given.
            if os.path.exists(os.path.join(folder, "tt.log")):
                shutil.copy(os.path.join(folder, "tt.log"), os.path.join(scratch, "tt.log"))
            commands = []
            for edit in MODEL_EDITS.get(kind, []):
                commands.append((edit, [options.model, "--quiet", elf, "--events"]))
            for edit in EVENT_EDITS.get(kind, []):
                commands.append((edit, [sys.executable, os.path.join(HERE, "check_events.py"), kind]))
            for edit in SPIKE_EDITS.get(kind, []):
                commands.append((edit, [sys.executable, os.path.join(HERE, "..", "scripts", "compare_commits.py")]))
            for edit, command in commands:
                spike = edit in SPIKE_EDITS.get(kind, [])
                source = os.path.join(folder, "commits.log") if spike else None
                lines = list(clean)
                if spike:
                    with open(source) as file:
                        lines = file.read().splitlines()
                pc = edit(lines)
                path = os.path.join(scratch, f"{kind}-{edit.__name__}.log")
                with open(path, "w") as file:
                    file.write("\n".join(lines) + "\n")
                arguments = [path, os.path.join(folder, "spike_commits.log")] if spike else [path]
                result = subprocess.run(command + arguments, capture_output=True, text=True)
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
