#!/usr/bin/env python3

import argparse
import os
import sys

TIME_LO, TIME_HI, STEP_LO, STEP_HI, STEP_CTRL = 0x000, 0x004, 0x008, 0x00C, 0x010
PPS_COUNT, CAPTURE_LO, CAPTURE_HI, MTIME_LO, MTIME_HI = 0x014, 0x018, 0x01C, 0x020, 0x024
TT_TIME_LO, TT_TIME_HI, TT_PUSH = 0x040, 0x044, 0x060
CHANNELS = 8
DEPTH = 4
PULSE = 16
MASK64 = (1 << 64) - 1
KINDS = {"reset", "pps", "ldev", "ldevrsp", "end"}


def parse_train(text):
    """(period, phase) of a +pps option, None for no pulses"""
    if not text:
        return None
    fields = [int(field) for field in text.split(":")]
    if len(fields) > 2 and fields[2]:
        raise ValueError(f"PPS train {text}: a jittered train has no fixed edges to check against")
    return None if fields[0] == 0 else (fields[0], fields[1])


def pulse_starts(train, last):
    """Cycles after which the harness drives pps_i high, up to last"""
    if train is None:
        return []
    period, phase = train
    return list(range(phase, last + 1, period))


def read_events(folder):
    table = []
    with open(os.path.join(folder, "events.log")) as file:
        for line in file:
            words = line.split()
            if len(words) < 2 or words[1] not in KINDS:
                continue
            table.append((int(words[0]), words[1], dict(word.split("=", 1) for word in words[2:] if "=" in word)))
    return table


class Timebase:
    """The timebase as a list of segments (first cycle, value in that cycle), one per reset and per step."""

    def __init__(self):
        self.segments = []
        self.steps = []  # (edge cycle e, TB(e), step value)

    def value(self, cycle):
        index = self.segment(cycle)
        if index is None:
            return None
        start, base = self.segments[index]
        return None if base is None else (base + cycle - start) & MASK64

    def segment(self, cycle):
        low, high = 0, len(self.segments) - 1
        found = None
        while low <= high:
            middle = (low + high) // 2
            if self.segments[middle][0] <= cycle:
                found, low = middle, middle + 1
            else:
                high = middle - 1
        return found

    def first_reaching(self, time, earliest):
        """First cycle from earliest on with TB >= time, None when no segment reaches it"""
        index = self.segment(earliest)
        if index is None:
            return None
        for number in range(index, len(self.segments)):
            start, base = self.segments[number]
            if base is None:
                return None
            end = self.segments[number + 1][0] if number + 1 < len(self.segments) else None
            cycle = max(earliest, start, start + time - base)
            if end is None or cycle < end:
                return cycle
        return None


def rebuild(table, train):
    """Timebase, unit state in every cycle and the accesses of a run, from the programmed PPS train.

    An access recorded at cycle c was accepted in cycle c - 1, and a write is
    held from cycle c. A pulse that starts after edge d gives the edge cycle
    d + 2, and its step, capture and count are held from d + 3.
    """
    last = table[-1][0] if table else 0
    timebase = Timebase()
    releases = [cycle for cycle, kind, fields in table if kind == "reset" and fields.get("level") == "1"]
    holds = [cycle for cycle, kind, fields in table if kind == "reset" and fields.get("level") == "0"]
    edges = [start + 2 for start in pulse_starts(train, last)]

    # Writes and edges in cycle order, an edge ahead of a write held from the same cycle
    actions = [(cycle, 1, "write", fields) for cycle, kind, fields in table
               if kind == "ldev" and fields["write"] == "1" and int(fields["strb"], 16) == 0xF]
    actions += [(edge + 1, 0, "edge", edge) for edge in edges]
    actions += [(cycle, -1, "release", None) for cycle in releases]
    actions += [(cycle, -2, "hold", None) for cycle in holds]
    actions.sort(key=lambda action: (action[0], action[1]))

    state = {"step": 0, "armed": 0, "capture": 0, "count": 0}
    history = []  # (first cycle, state copy)
    running = False
    for cycle, _, what, payload in actions:
        if what == "hold":
            running = False
            timebase.segments.append((cycle, None))
            state = {"step": 0, "armed": 0, "capture": 0, "count": 0}
        elif what == "release":
            running = True
            timebase.segments.append((cycle, 0))
            state = {"step": 0, "armed": 0, "capture": 0, "count": 0}
        elif what == "edge" and running:
            edge = payload
            state["capture"] = timebase.value(edge)
            state["count"] = (state["count"] + 1) & 0xFFFFFFFF
            if state["armed"]:
                timebase.steps.append((edge, timebase.value(edge), state["step"]))
                timebase.segments.append((cycle, state["step"]))
                state["armed"] = 0
        elif what == "write" and running:
            offset, data = int(payload["offset"], 16), int(payload["data"], 16)
            if offset == STEP_LO:
                state["step"] = state["step"] & ~0xFFFFFFFF | data
            elif offset == STEP_HI:
                state["step"] = state["step"] & 0xFFFFFFFF | data << 32
            elif offset == STEP_CTRL:
                state["armed"] = data & 1
        history.append((cycle, dict(state)))
    return timebase, history, edges


def state_at(history, cycle):
    found = {"step": 0, "armed": 0, "capture": 0, "count": 0}
    for start, state in history:
        if start > cycle:
            break
        found = state
    return found


def expected_read(offset, cycle, timebase, history, release):
    """Value a read accepted in cycle returns, None for a register this check leaves to the model"""
    state = state_at(history, cycle)
    time = timebase.value(cycle)
    if time is None:
        return None
    values = {TIME_LO: time & 0xFFFFFFFF, TIME_HI: time >> 32,
              STEP_LO: state["step"] & 0xFFFFFFFF, STEP_HI: state["step"] >> 32, STEP_CTRL: state["armed"],
              PPS_COUNT: state["count"], CAPTURE_LO: state["capture"] & 0xFFFFFFFF,
              CAPTURE_HI: state["capture"] >> 32,
              MTIME_LO: (cycle - release) & 0xFFFFFFFF, MTIME_HI: ((cycle - release) >> 32) & 0xFFFFFFFF}
    return values.get(offset)


def predicted_edges(table, timebase):
    """tt.log lines the pushes give, and every fire as (cycle, output, entry time, TB at the fire)"""
    tt_time = [0, 0]
    queues = [[] for _ in range(CHANNELS)]  # fire cycles of the accepted entries, None for never
    levels = [0] * CHANNELS
    fires, lines, overflows = [], [], 0
    for cycle, kind, fields in table:
        if kind == "reset" and fields.get("level") == "0":
            queues = [[] for _ in range(CHANNELS)]
            levels = [0] * CHANNELS
            tt_time = [0, 0]
        if kind != "ldev" or fields["write"] != "1" or int(fields["strb"], 16) != 0xF:
            continue
        offset, data = int(fields["offset"], 16), int(fields["data"], 16)
        accepted = cycle - 1
        if offset in (TT_TIME_LO, TT_TIME_HI):
            tt_time[offset == TT_TIME_HI] = data
            continue
        if not TT_PUSH <= offset < TT_PUSH + 4 * CHANNELS:
            continue
        channel = (offset - TT_PUSH) // 4
        queue = queues[channel]
        held = sum(1 for fired in queue if fired is None or fired > accepted)
        if held >= DEPTH:
            overflows += 1
            continue
        time = tt_time[1] << 32 | tt_time[0]
        previous = queue[-1] if queue else None
        if queue and previous is None:
            queue.append(None)
            continue
        earliest = accepted + 2 if previous is None else max(accepted + 2, previous + 1)
        fired = timebase.first_reaching(time, earliest)
        queue.append(fired)
        if fired is not None:
            fires.append((fired, channel, time, timebase.value(fired), data & 1))
    fires.sort(key=lambda fire: (fire[0], fire[1]))
    for fired, channel, time, value, level in fires:
        if level != levels[channel]:
            lines.append(f"{fired} {channel} {level} 0x{value:016x}")
            levels[channel] = level
    return lines, fires, overflows


def check(folder, train_text, late_allowed=False):
    """Figures and problems of one run: the PPS train as programmed, every step
    on the first edge after its arming, every timebase read, and every
    time-tag edge at the time pushed for it."""
    problems = []
    train = parse_train(train_text)
    table = read_events(folder)
    ends = [cycle for cycle, kind, _ in table if kind == "end"]
    if not ends:
        return {}, ["events.log has no end line"]
    last = ends[-1]
    releases = [cycle for cycle, kind, fields in table if kind == "reset" and fields.get("level") == "1"]
    if not releases:
        return {}, ["events.log has no reset release"]

    # PPS AS PROGRAMMED
    seen = [cycle for cycle, kind, fields in table if kind == "pps" and fields["level"] == "1"]
    wanted = [start for start in pulse_starts(train, last) if start < last]
    if seen != wanted[:len(seen)] or len(wanted) - len(seen) > 1:
        where = next((f"expected a pulse after edge {w}, seen {s}" for w, s in zip(wanted, seen) if w != s),
                     f"{len(seen)} pulses, {len(wanted)} programmed")
        problems.append(f"PPS train differs from +pps={train_text}: {where}")

    timebase, history, edges = rebuild(table, train)

    # READS
    pending, reads, stepped_reads, wrong_reads = [], 0, 0, 0
    step_edges = [edge for edge, _, _ in timebase.steps]
    for cycle, kind, fields in table:
        if kind == "ldev":
            pending.append((cycle - 1, int(fields["offset"], 16), fields["write"] == "1"))
        elif kind == "ldevrsp" and pending:
            accepted, offset, write = pending.pop(0)
            if write or fields["err"] != "0":
                continue
            wanted_value = expected_read(offset, accepted, timebase, history, releases[-1])
            if wanted_value is None:
                continue
            reads += 1
            if any(edge < accepted for edge in step_edges):
                stepped_reads += 1
            if int(fields["data"], 16) != wanted_value:
                wrong_reads += 1
            if int(fields["data"], 16) != wanted_value and wrong_reads <= 3:
                problems.append(f"local read of offset 0x{offset:03x} accepted in cycle {accepted} returned "
                                f"{fields['data']}, expected 0x{wanted_value:08x}")

    if wrong_reads > 3:
        problems.append(f"{wrong_reads} local reads differ in all")

    # TIME-TAG EDGES
    lines, fires, overflows = predicted_edges(table, timebase)
    horizon = last - 2
    lines = [line for line in lines if int(line.split()[0]) <= horizon]
    with open(os.path.join(folder, "tt.log")) as file:
        logged = [line.rstrip("\n") for line in file if line.strip() and int(line.split()[0]) <= horizon]
    for index in range(max(len(lines), len(logged))):
        mine = lines[index] if index < len(lines) else "nothing"
        theirs = logged[index] if index < len(logged) else "nothing"
        if mine != theirs:
            problems.append(f"tt.log line {index + 1}: expected '{mine}', seen '{theirs}'")
            break
    late = [fire for fire in fires if fire[0] <= horizon and fire[3] != fire[2]]
    if late and not late_allowed:
        cycle, channel, time, value, _ = late[0]
        problems.append(f"{len(late)} time-tag entries fire off their time, first on output {channel} in "
                        f"cycle {cycle} with TB 0x{value:016x} for 0x{time:016x}")

    figures = {"pulses": len(seen), "steps": sum(1 for edge, _, _ in timebase.steps if edge < horizon),
               "reads": reads, "reads_after_step": stepped_reads, "edges": len(logged),
               "fires": sum(1 for fire in fires if fire[0] <= horizon), "late": len(late), "overflows": overflows}
    return figures, problems


def moved_edge(folder, target):
    """Copy of a run folder whose tt.log has its middle edge one cycle late"""
    os.makedirs(target, exist_ok=True)
    for name in ("events.log",):
        with open(os.path.join(folder, name)) as source, open(os.path.join(target, name), "w") as copy:
            copy.write(source.read())
    with open(os.path.join(folder, "tt.log")) as file:
        lines = file.read().splitlines()
    if not lines:
        return False
    words = lines[len(lines) // 2].split()
    words[0] = str(int(words[0]) + 1)
    lines[len(lines) // 2] = " ".join(words)
    with open(os.path.join(target, "tt.log"), "w") as file:
        file.write("\n".join(lines) + "\n")
    return True


def main():
    parser = argparse.ArgumentParser(description="PPS steps and time-tag edges of a run against its programmed train.")
    parser.add_argument("folders", nargs="+")
    parser.add_argument("--pps", default="0:0", help="PPS train the run was given, <period>:<phase>")
    parser.add_argument("--late-allowed", action="store_true", help="entries may fire after their time")
    args = parser.parse_args()
    failed = 0
    for folder in args.folders:
        figures, problems = check(folder, args.pps, args.late_allowed)
        failed += bool(problems)
        print(("FAIL " if problems else "PASS ") + folder + ": " +
              ", ".join(f"{key} {value}" for key, value in figures.items()))
        for problem in problems:
            print("  " + problem)
    print(f"pps-check: {len(args.folders) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
