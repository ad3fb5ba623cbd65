#!/usr/bin/env python3

import argparse
import hashlib
import json
import multiprocessing
import os
import random
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import pps_check  # noqa: E402
import rollback_check  # noqa: E402

REGFILE = "gs_subsystem.u_core.u_regfile.word_q[{}]"
DTCM = "gs_subsystem.u_dtcm.g_bank[{}].u_ram.mem[{}]"
JOURNAL = "gs_subsystem.u_core.u_checkpoint.journal_q[*]"
DTCM_BASE = 0x20000000
TOHOST = 0x80000000
CODEWORD_BITS = 39
JOURNAL_BITS = 45
KINDS = ("regfile", "dtcm", "journal")
SAFETY_CHECK = os.path.join(HERE, "check_safety_counts.py")
TT_TIME_LO, TT_TIME_HI, TT_PUSH, TT_OUTPUTS = 0x040, 0x044, 0x060, 8


def seed_number(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def sources(instr):
    """Integer registers an instruction reads, for 32-bit and the common compressed forms"""
    if instr & 3 != 3:
        quadrant, funct3 = instr & 3, (instr >> 13) & 7
        low3 = lambda shift: ((instr >> shift) & 7) + 8  # noqa: E731
        if quadrant == 0:
            if funct3 == 0:
                return {2}
            return {low3(7)} | ({low3(2)} if funct3 == 6 else set())
        if quadrant == 1:
            if funct3 == 0:
                return {(instr >> 7) & 31}
            if funct3 == 3 and (instr >> 7) & 31 == 2:
                return {2}
            if funct3 == 4:
                return {low3(7)} | ({low3(2)} if (instr >> 10) & 3 == 3 else set())
            if funct3 in (6, 7):
                return {low3(7)}
            return set()
        if funct3 == 0:
            return {(instr >> 7) & 31}
        if funct3 == 2:
            return {2}
        if funct3 == 6:
            return {2, (instr >> 2) & 31}
        if funct3 == 4:
            rs1, rs2 = (instr >> 7) & 31, (instr >> 2) & 31
            if (instr >> 12) & 1:
                return {rs1, rs2} if rs2 else {rs1}
            return {rs2} if rs2 else {rs1}
        return set()
    opcode = instr & 0x7F
    rs1, rs2 = (instr >> 15) & 31, (instr >> 20) & 31
    if opcode in (0x33, 0x23, 0x63):
        return {rs1, rs2}
    if opcode in (0x13, 0x03, 0x67):
        return {rs1}
    if opcode == 0x73 and (instr >> 12) & 7 in (1, 2, 3):
        return {rs1}
    return set()


def load_address(instr, registers):
    if instr & 3 == 0 and (instr >> 13) & 7 == 2:
        offset = ((instr >> 10) & 7) << 3 | ((instr >> 6) & 1) << 2 | ((instr >> 5) & 1) << 6
        return registers[((instr >> 7) & 7) + 8] + offset
    if instr & 3 == 2 and (instr >> 13) & 7 == 2:
        offset = ((instr >> 12) & 1) << 5 | ((instr >> 4) & 7) << 2 | ((instr >> 2) & 3) << 6
        return registers[2] + offset
    if instr & 0x7F == 0x03:
        return registers[(instr >> 15) & 31] + signed(instr >> 20, 12)
    return None


def targets(folder):
    """Words that the fault-free run reads before it writes them again, with the cycles to upset them"""
    events = rollback_check.read_events(os.path.join(folder, "events.log"))
    commits = [event for event in events if event["kind"] == "commit"]
    registers = [0] * 32
    writes = {register: [] for register in range(32)}  # commit and device load return cycles
    devret_cycles = {event["cycle"] for event in events if event["kind"] == "devret"}
    tohost = next((event["cycle"] for event in commits if event.get("addr") and
                   int(event["addr"], 16) & ~3 == TOHOST), None)
    end = tohost if tohost is not None else (commits[-1]["cycle"] if commits else 0)
    store_cycles = {}
    reads, loads, journal = [], [], []

    position = 0
    for event in events:
        if event["kind"] == "devret" and int(event["rd"]):
            writes[int(event["rd"])].append(event["cycle"])
            registers[int(event["rd"])] = int(event["data"], 16)
        if event["kind"] != "commit":
            continue
        index = position
        position += 1
        cycle = event["cycle"]
        instr = int(event["instr"], 16)

        # REGISTER READS
        # An instruction reaches D only after the fourth older commit and X
        # after the third, which bounds its register and DTCM reads from below.
        if index >= 4:
            in_decode = commits[index - 4]["cycle"]
            for register in sources(instr) - {0}:
                last = max((w for w in writes[register] if w < cycle), default=0)
                if last <= in_decode - 4:
                    reads.append((last + 2, in_decode - 2, register))

        # DTCM LOAD DATA
        address = load_address(instr, registers)
        if index >= 3 and address is not None and DTCM_BASE <= address & 0xFFFFFFFF < DTCM_BASE + 0x10000:
            loads.append((commits[index - 3]["cycle"] - 2, cycle, ((address & 0xFFFFFFFF) - DTCM_BASE) >> 2))
        if "addr" in event:
            store_cycles.setdefault(int(event["addr"], 16) & ~3, []).append(cycle)

        # JOURNAL ENTRIES
        # The entry of a commit is written at its own edge. A device load only
        # reserves its slot, which the return writes again, so it is left out.
        if "rd" in event and int(event["rd"]):
            rd = int(event["rd"])
            registers[rd] = int(event["data"], 16) & 0xFFFFFFFF
            writes[rd].append(cycle)
            if event.get("devload") != "1" and cycle < end and cycle not in devret_cycles:
                journal.append(cycle)

    quiet = []
    for first, cycle, word in loads:
        stores = store_cycles.get(DTCM_BASE + 4 * word, [])
        if all(not (first - 300 <= store <= cycle + 60) for store in stores):
            quiet.append((first, cycle, word))
    return reads, quiet, journal


def draw(kind, rng, reads, loads, journal):
    bits = rng.sample(range(JOURNAL_BITS if kind == "journal" else CODEWORD_BITS), 2)
    if kind == "regfile":
        first, last, register = rng.choice(reads)
        cycle = rng.randint(first, last)
        path = REGFILE.format(register)
        return [(cycle, path, bit) for bit in bits]
    if kind == "dtcm":
        # The upset hits the word while the load reads it and is gone after, as
        # an upset of the read data would be, so the replayed load reads it clean.
        first, cycle, word = rng.choice(loads)
        path = DTCM.format((word >> 11) & 7, word & 0x7FF)
        return [(first, path, bit) for bit in bits] + [(cycle + 1, path, bit) for bit in bits]
    cycle = rng.choice(journal)
    return [(cycle - 1, JOURNAL, bit) for bit in bits]


def local_writes(folder):
    """Writes at the local port, as (offset, data) in order"""
    return [(int(event["offset"], 16), int(event["data"], 16))
            for event in rollback_check.read_events(os.path.join(folder, "events.log"))
            if event["kind"] == "ldev" and event["write"] == "1"]


def tt_pushes(writes):
    """Time-tag entries pushed, as (output, level, time)"""
    time, pushes = [0, 0], []
    for offset, data in writes:
        if offset in (TT_TIME_LO, TT_TIME_HI):
            time[offset == TT_TIME_HI] = data
        elif TT_PUSH <= offset < TT_PUSH + 4 * TT_OUTPUTS:
            pushes.append(((offset - TT_PUSH) // 4, data & 1, time[1] << 32 | time[0]))
    return pushes


def step_writes(writes):
    """Values written to the phase step registers, in order"""
    return [(offset, data) for offset, data in writes
            if offset in (pps_check.STEP_LO, pps_check.STEP_HI, pps_check.STEP_CTRL)]


def tt_difference(folder, plain):
    """Problem text when an output does not fire as in the fault-free run, None when it does"""
    with open(os.path.join(plain, "tt.log")) as file:
        expected = file.read().splitlines()
    with open(os.path.join(folder, "tt.log")) as file:
        seen = file.read().splitlines()
    # A step armed from a timebase read lands elsewhere after a rollback, so
    # the edge cycles are compared only when the same steps were armed. The
    # PPS check times every edge against the timebase in either case.
    writes, plain_writes = local_writes(folder), local_writes(plain)
    if tt_pushes(writes) == tt_pushes(plain_writes) and step_writes(writes) == step_writes(plain_writes):
        for index in range(max(len(expected), len(seen))):
            mine = seen[index] if index < len(seen) else "nothing"
            theirs = expected[index] if index < len(expected) else "nothing"
            if mine != theirs:
                return f"tt.log line {index + 1}: expected '{theirs}', seen '{mine}'"
        return None

    # A program that reads the timebase pushes later times or arms other steps
    # after a rollback, so each edge is checked against the entries the run
    # itself pushed.
    pushed = set(tt_pushes(writes))
    for line in seen:
        _, output, level, time = line.split()
        if (int(output), int(level), int(time, 16)) not in pushed:
            return f"tt.log '{line}' fires at no time pushed for that output and level"
    if len(seen) != len(expected):
        return f"tt.log has {len(seen)} edges, the fault-free run {len(expected)}"
    return None


def safety_counts(folder):
    result = subprocess.run([sys.executable, SAFETY_CHECK, folder], capture_output=True, text=True)
    if result.returncode == 0:
        return None
    lines = result.stdout.splitlines()
    problems = [line.strip() for line in lines if line.startswith("  ")] or [line.strip() for line in lines[-1:]]
    return "APB counters: " + (problems[0] if problems else f"check exited with {result.returncode}")


# PPS STEPS AND TIME-TAG EDGES
def pps_problem(job):
    folder, pps = job
    try:
        problems = pps_check.check(folder, pps)[1]
    except (OSError, ValueError, IndexError, KeyError) as error:
        problems = [f"run folder cannot be read: {error}"]
    return "PPS check: " + problems[0] if problems else None


def pps_controls(name, plain, harness, common, pps):
    """Problem text when the fault-free run fails the PPS check, or when the check
    passes a run whose train is one cycle late or a copy with one edge moved"""
    figures, problems = pps_check.check(plain, pps)
    if problems:
        return f"{name}: fault-free run, PPS check: {problems[0]}"
    train = pps_check.parse_train(pps)
    print(f"{name}: PPS {pps}, {figures['pulses']} pulses, {figures['steps']} steps, {figures['reads']} timebase "
          f"reads, {figures['edges']} time-tag edges at their pushed times", flush=True)
    if train is not None and figures["steps"] == 0:
        return f"{name}: no phase step in the fault-free run"
    controls = []
    moved = os.path.join(os.path.dirname(plain), "pps_control_moved_edge")
    if pps_check.moved_edge(plain, moved):
        controls.append(("one tt.log edge a cycle late", moved))
    if train is not None:
        shifted = os.path.join(os.path.dirname(plain), "pps_control_shifted")
        os.makedirs(shifted, exist_ok=True)
        with open(os.path.join(shifted, "harness.out"), "w") as out:
            subprocess.run([harness, f"+out={shifted}", *common, f"+pps={train[0]}:{train[1] + 1}"],
                           stdout=out, stderr=subprocess.STDOUT)
        controls.append(("PPS train one cycle late", shifted))
    for control, folder in controls:
        caught = pps_problem((folder, pps))
        print(f"{name}: PPS control, {control}: " + (f"caught, {caught}" if caught else "NOT caught"), flush=True)
        if not caught:
            return f"{name}: the PPS check passes a run with {control}"
    return None


def reference_problem(folder, elf, model):
    """Problem text when a run does not match Spike and the model, None when it does"""
    result = rollback_check.check(folder, elf, spike=True, model=model)
    return result["problems"][0] if result["problems"] else None


def check_one(job):
    folder, model, elf, kind, plain, apb_dump = job
    try:
        result = rollback_check.check(folder, elf, spike=True, model=model)
        result["problems"] += [problem for problem in (tt_difference(folder, plain),
                                                       safety_counts(folder) if apb_dump else None) if problem]
    except Exception as error:  # a run folder that cannot be read counts as a failure
        result = {"rollbacks": 0, "problems": [f"check failed: {error}"], "restore": [], "leaked_stores": 0,
                  "duplicated_device": 0, "fatal": []}
    result["folder"] = folder
    result["kind"] = kind
    return result


def main():
    parser = argparse.ArgumentParser(description="Double-bit errors in the register file, DTCM load data and "
                                                 "journal, each run checked after its rollbacks.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--model", required=True, help="gs_ref_model, which checks every run with Spike")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="rollback-campaign")
    parser.add_argument("--runs", type=int, default=2000)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--latency", default="0:6")
    parser.add_argument("--target", type=float, default=0.995)
    parser.add_argument("--program", action="append", required=True, help="name=elf")
    parser.add_argument("--pps", default="0:0", help="PPS train of every run, <period>:<phase>")
    parser.add_argument("--apb-dump", action="store_true",
                        help="dump the APB counters and log after TOHOST and check them against the errors")
    args = parser.parse_args()

    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    harness = os.path.join(args.out, "gs_harness")
    shutil.copy2(args.harness, harness)
    rng = random.Random(seed_number(args.seed))
    programs = [item.split("=", 1) for item in args.program]
    jobs = []
    failures = []

    for index, (name, elf) in enumerate(programs):
        base = os.path.join(args.out, name)
        common = [f"+elf={elf}", f"+seed={name}", f"+axi_latency={args.latency}", "+max_cycles=2000000"] + \
            (["+apb_dump"] if args.apb_dump else [])
        pps_common = common + [f"+pps={args.pps}"]
        plain = os.path.join(base, "fault_free")
        os.makedirs(plain, exist_ok=True)
        with open(os.path.join(plain, "harness.out"), "w") as out:
            status = subprocess.run([harness, f"+out={plain}", *pps_common], stdout=out, stderr=subprocess.STDOUT)
        if status.returncode != 0:
            failures.append(f"{name}: fault-free run fails")
            continue
        problem = reference_problem(plain, elf, args.model) or (safety_counts(plain) if args.apb_dump else None)
        if problem:
            failures.append(f"{name}: fault-free run, {problem}")
            continue
        problem = pps_controls(name, plain, harness, common, args.pps)
        if problem:
            failures.append(problem)
            continue
        reads, loads, journal = targets(plain)
        count = args.runs // len(programs) + (index < args.runs % len(programs))
        lines = []
        for number in range(count):
            kind = KINDS[number % len(KINDS)]
            if kind == "dtcm" and not loads:
                kind = "regfile"
            upsets = draw(kind, rng, reads, loads, journal)
            folder = os.path.join(base, f"run{number:04d}_{kind}")
            lines.append(folder + " " + " ".join(f"{cycle} {path} - {bit}" for cycle, path, bit in upsets))
            jobs.append((folder, args.model, elf, kind, plain, args.apb_dump))
        fork_list = os.path.join(base, "fork_list.txt")
        with open(fork_list, "w") as file:
            file.write("\n".join(lines) + "\n")
        parent = os.path.join(base, "fork_parent")
        os.makedirs(parent, exist_ok=True)
        with open(os.path.join(parent, "harness.out"), "w") as out:
            subprocess.run([harness, f"+out={parent}", f"+fork_list={fork_list}", f"+fork_jobs={args.jobs}",
                            *pps_common], stdout=out, stderr=subprocess.STDOUT)
        print(f"{name}: {count} runs done", flush=True)

    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(check_one, jobs, chunksize=4)
        timing = pool.map(pps_problem, [(job[0], args.pps) for job in jobs], chunksize=4)
    for result, problem in zip(results, timing):
        if problem:
            result["problems"].append(problem)

    # SUMMARY
    summary = {kind: {"runs": 0, "rolled_back_clean": 0, "masked": 0, "failed": 0} for kind in KINDS}
    restore, leaked, duplicated, fatal = set(), 0, 0, 0
    for result in results:
        row = summary[result["kind"]]
        row["runs"] += 1
        leaked += result["leaked_stores"]
        duplicated += result["duplicated_device"]
        fatal += bool(result["fatal"])
        restore |= set(result["restore"])
        if result["problems"]:
            row["failed"] += 1
            print(f"MISS {result['folder']}: {result['problems'][0]}")
        elif result["rollbacks"]:
            row["rolled_back_clean"] += 1
        else:
            row["masked"] += 1
    total = sum(row["runs"] for row in summary.values())
    clean = sum(row["rolled_back_clean"] for row in summary.values())
    share = clean / total if total else 0.0
    for kind, row in summary.items():
        print(f"{kind:8s} runs {row['runs']:5d}  rolled back and matched {row['rolled_back_clean']:5d}  "
              f"no rollback, matched {row['masked']:5d}  failed {row['failed']:5d}")
    print(f"rolled back and matched: {clean} of {total} ({100 * share:.2f}%), target {100 * args.target:.1f}%")
    print(f"stores of discarded intervals on AXI: {leaked}")
    print(f"duplicated device accesses: {duplicated}")
    print(f"runs with a fatal report: {fatal}")
    print(f"rollback to first commit, cycles: {sorted(restore)}")
    with open(os.path.join(args.out, "summary.json"), "w") as file:
        json.dump({"summary": summary, "share": share, "leaked": leaked, "duplicated": duplicated,
                   "restore": sorted(restore), "failures": failures}, file, indent=1)
    for failure in failures:
        print(f"FAIL {failure}")
    ok = (not failures and total >= args.runs and share >= args.target and leaked == 0 and duplicated == 0
          and len(restore) == 1 and max(restore) <= 128)
    print("PASS campaign-rollback" if ok else "FAIL campaign-rollback")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
