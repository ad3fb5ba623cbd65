#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import time

# Event kinds that must match the fault-free run exactly
COMPARED_KINDS = {"commit", "devret", "trap", "rollback", "axi", "tt", "fatal", "irq", "end", "check"}
TOHOST = 0x80000000
SAFETY_CHECK = os.path.join(os.path.dirname(os.path.abspath(__file__)), "check_safety_counts.py")
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pps_check  # noqa: E402


def unit_name(path):
    """Unit of a voted register, the core split into its stages"""
    parts = path.split(".")
    if len(parts) > 2 and parts[1] == "u_core":
        return parts[2][2:] if parts[2].startswith("u_") else parts[2]
    return parts[1][2:] if len(parts) > 1 and parts[1].startswith("u_") else parts[1]


def seed_number(name):
    """64-bit FNV-1a, the hash the harness uses for its seeds."""
    value = 0xCBF29CE484222325
    for byte in name.encode():
        value ^= byte
        value = (value * 0x100000001B3) & 0xFFFFFFFFFFFFFFFF
    return value


def run_harness(harness, elf, folder, seed, latency, max_cycles, inject=None, apb_dump=False, pps="0:0"):
    os.makedirs(folder, exist_ok=True)
    command = [harness, f"+elf={elf}", f"+out={folder}", f"+seed={seed}", f"+pps={pps}",
               f"+axi_latency={latency}", f"+max_cycles={max_cycles}"] + (["+apb_dump"] if apb_dump else [])
    if inject:
        command.append(f"+inject={inject}")
    with open(os.path.join(folder, "harness.out"), "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode


def compared_events(folder):
    lines = []
    with open(os.path.join(folder, "events.log")) as file:
        for line in file:
            fields = line.split(maxsplit=2)
            if len(fields) >= 2 and fields[1] in COMPARED_KINDS:
                lines.append(line.rstrip("\n"))
    return lines


def read_file(path):
    with open(path) as file:
        return file.read()


def traces(folder, apb_dump):
    """Compared events, commits.log and tt.log of a run, None for a file that is missing.

    The APB dump after TOHOST takes longer when the log holds more entries, so
    with it the traces end at the TOHOST write and the run must end in a pass.
    """
    if not all(os.path.isfile(os.path.join(folder, name)) for name in ("events.log", "commits.log", "tt.log")):
        return None, None, None
    events = compared_events(folder)
    commits = read_file(os.path.join(folder, "commits.log"))
    tt = read_file(os.path.join(folder, "tt.log"))
    if not apb_dump:
        return events, commits, tt
    cut = next((i for i, line in enumerate(events) if f" ch=aw addr=0x{TOHOST:08x} " in line), None)
    if cut is None or not any(line.split()[1] == "end" and "status=pass" in line for line in events):
        return events, commits, tt
    last = int(events[cut].split()[0])
    lines = commits.splitlines(keepends=True)
    stop = next((i for i, line in enumerate(lines) if f" mem 0x{TOHOST:08x} " in line), len(lines) - 1)
    tt_lines = [line for line in tt.splitlines(keepends=True) if int(line.split()[0]) <= last]
    return events[:cut + 1], "".join(lines[:stop + 1]), "".join(tt_lines)


def safety_counts(folder):
    """Problem text when the APB counters and log of the run differ from its injection record"""
    result = subprocess.run([sys.executable, SAFETY_CHECK, folder], capture_output=True, text=True)
    if result.returncode == 0:
        return ""
    lines = result.stdout.splitlines()
    problems = [line.strip() for line in lines if line.startswith("  ")] or [line.strip() for line in lines[-1:]]
    return "APB counters: " + (problems[0] if problems else f"check exited with {result.returncode}")


def first_difference(golden, seen):
    for index, (a, b) in enumerate(zip(golden, seen)):
        if a != b:
            return f"expected '{a}', seen '{b}'"
    if len(golden) != len(seen):
        index = min(len(golden), len(seen))
        extra = golden[index] if len(golden) > index else seen[index]
        return f"{'missing' if len(golden) > len(seen) else 'extra'} '{extra}'"
    return "no difference"


class Program:
    def __init__(self, name, elf, args):
        self.name = name
        self.elf = os.path.abspath(elf)
        self.seed = f"upset/{name}"
        self.folder = os.path.join(args.out, name)
        self.golden = os.path.join(self.folder, "golden")
        self.events = []
        self.commits = ""
        self.tt = ""
        self.release = 0
        self.end = 0
        self.dump_start = None
        self.timebase_view = None
        self.timebase_problems = []


def prepare(program, args):
    if not os.path.isfile(program.elf):
        print(f"FAIL {program.name}: {program.elf} not built")
        return False
    status = run_harness(args.harness, program.elf, program.golden, program.seed, args.latency, args.max_cycles,
                         apb_dump=args.apb_dump, pps=args.pps)
    if status != 0:
        print(f"FAIL {program.name}: fault-free run does not pass, see {program.golden}/harness.out")
        return False
    problem = safety_counts(program.golden) if args.apb_dump else ""
    if problem:
        print(f"FAIL {program.name}: fault-free run, {problem}")
        return False
    program.events, program.commits, program.tt = traces(program.golden, args.apb_dump)
    if program.events is None:
        print(f"FAIL {program.name}: fault-free run left no trace files in {program.golden}")
        return False
    with open(os.path.join(program.golden, "events.log")) as file:
        for line in file:
            fields = line.split()
            if fields[1] == "reset" and fields[2] == "level=1":
                program.release = int(fields[0])
            if fields[1] == "end":
                program.end = int(fields[0])
    commits = sum(1 for line in program.events if line.split()[1] == "commit")
    axi = sum(1 for line in program.events if line.split()[1] == "axi")
    edges = len(program.tt.splitlines())
    reads = 0
    if args.apb_dump:
        dump = read_file(os.path.join(program.golden, "apb_dump.log")).splitlines()
        reads = len(dump) - 2
        program.dump_start = int(dump[0].split("=", 1)[1])
    print(f"{program.name}: fault-free run of {program.end} cycles, {commits} commits, {axi} AXI events, "
          f"{edges} time-tag edges compared" + (f", {reads} APB reads checked" if args.apb_dump else ""))
    return prepare_pps(program, args)


# PPS STEPS AND TIME-TAG EDGES
def timebase_view(folder):
    """Lines that decide the PPS check of a run: its train, local port traffic, resets and tt.log"""
    with open(os.path.join(folder, "events.log")) as file:
        lines = [line for line in file if line.split(maxsplit=2)[1:2] and line.split(maxsplit=2)[1] in pps_check.KINDS]
    return lines, read_file(os.path.join(folder, "tt.log"))


def prepare_pps(program, args):
    """Checks the fault-free run against its PPS train, and shows that the check
    fails on a run whose train is one cycle late and on a copy of the
    fault-free run with one time-tag edge moved."""
    figures, problems = pps_check.check(program.golden, args.pps)
    if problems:
        print(f"FAIL {program.name}: fault-free run, {problems[0]}")
        return False
    program.timebase_view = timebase_view(program.golden)
    print(f"{program.name}: PPS {args.pps}, {figures['pulses']} pulses, {figures['steps']} steps, "
          f"{figures['reads']} timebase reads ({figures['reads_after_step']} after a step), "
          f"{figures['edges']} time-tag edges at their pushed times")
    if figures["steps"] == 0 and pps_check.parse_train(args.pps) is not None:
        print(f"FAIL {program.name}: no phase step in the fault-free run")
        return False

    controls = []
    moved = os.path.join(program.folder, "pps_control_moved_edge")
    if pps_check.moved_edge(program.golden, moved):
        controls.append(("one tt.log edge a cycle late", moved))
    train = pps_check.parse_train(args.pps)
    if train is not None:
        shifted = os.path.join(program.folder, "pps_control_shifted")
        run_harness(args.harness, program.elf, shifted, program.seed, args.latency, args.max_cycles,
                    apb_dump=args.apb_dump, pps=f"{train[0]}:{train[1] + 1}")
        controls.append(("PPS train one cycle late", shifted))
    for name, folder in controls:
        caught = pps_check.check(folder, args.pps)[1]
        print(f"{program.name}: PPS control, {name}: " + (f"caught, {caught[0]}" if caught else "NOT caught"))
        if not caught:
            print(f"FAIL {program.name}: the PPS check passes a run with {name}")
            return False
    return True


STEP_REGISTERS = re.compile(r"u_timebase\.(u_tb_q|u_tb_inc_q|u_pps_prev_q|u_regs\.(u_step_q|u_step_inc_q|u_armed_q))$")


def step_cases(rng, program, registers, args):
    """Timebase and step register upsets in the edge cycle, the step cycle and
    the cycle after, at up to four steps of the fault-free run"""
    mine = [r for r in registers if STEP_REGISTERS.search(r[0])]
    timebase = pps_check.rebuild(pps_check.read_events(program.golden), pps_check.parse_train(args.pps))[0]
    edges = [edge for edge, _, _ in timebase.steps if edge + 2 < program.end]
    jobs = []
    for edge in rng.sample(edges, min(4, len(edges))) if mine else []:
        for cycle in (edge, edge + 1, edge + 2):
            for _ in range(2):
                path, width = rng.choices(mine, weights=[w for _, w in mine])[0]
                jobs.append([(cycle, path, rng.choice("abc"), rng.randrange(width))])
    return jobs


def pps_problem(program, folder, args):
    """PPS and time-tag problem text of an upset run, empty when it has none"""
    try:
        if program.timebase_view is not None and timebase_view(folder) == program.timebase_view:
            return ""
        problems = pps_check.check(folder, args.pps)[1]
    except (OSError, ValueError, IndexError, KeyError) as error:
        problems = [f"run folder cannot be read: {error}"]
    return "PPS check: " + problems[0] if problems else ""


def list_registers(harness):
    out = subprocess.run([harness, "+list_tmr"], capture_output=True, text=True, check=True).stdout
    registers = []
    for line in out.splitlines():
        path, width = line.split()
        registers.append((path, int(width)))
    return registers


def job_folder(program, index):
    return os.path.join(program.folder, f"u{index:05d}")


def execute(job, args):
    program, index, upsets, label = job
    folder = job_folder(program, index)
    os.makedirs(folder, exist_ok=True)
    inject = os.path.join(folder, "upsets.txt")
    with open(inject, "w") as file:
        for cycle, path, replica, bit in upsets:
            file.write(f"{cycle} {path} {replica} {bit}\n")
    run_harness(args.harness, program.elf, folder, program.seed, args.latency, args.max_cycles, inject,
                args.apb_dump, args.pps)
    return evaluate(job, args)


def run_forked(program, jobs, args):
    """One fault-free run that forks every upset run of the program at its first upset."""
    fork_list = os.path.join(program.folder, "fork_list.txt")
    with open(fork_list, "w") as file:
        for _, index, upsets, _ in jobs:
            groups = " ".join(f"{c} {p} {r} {b}" for c, p, r, b in upsets)
            file.write(f"{job_folder(program, index)} {groups}\n")
    parent = os.path.join(program.folder, "parent")
    command = [args.harness, f"+elf={program.elf}", f"+out={parent}", f"+seed={program.seed}",
               f"+pps={args.pps}", f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}",
               f"+fork_list={fork_list}", f"+fork_jobs={args.jobs}"] + (["+apb_dump"] if args.apb_dump else [])
    os.makedirs(parent, exist_ok=True)

    # Runs are checked, and identical ones removed, while the parent still
    # forks, because the folders of one program can fill the disk.
    waiting = {job[1]: job for job in jobs}
    futures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        with open(os.path.join(parent, "harness.out"), "w") as out:
            process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT)
            while process.poll() is None:
                time.sleep(5)
                for index in [i for i in waiting if finished(job_folder(program, i))]:
                    futures[index] = pool.submit(evaluate, waiting.pop(index), args)
        for index in list(waiting):
            futures[index] = pool.submit(evaluate, waiting.pop(index), args)
        results = [futures[job[1]].result() for job in jobs]
    if traces(parent, args.apb_dump)[0] != program.events:
        print(f"FAIL {program.name}: the forking fault-free run differs from the plain one")
        return None
    return results


def finished(folder):
    """A forked run has ended once its harness.out holds the closing line"""
    try:
        with open(os.path.join(folder, "harness.out")) as file:
            return "checks_failed=" in file.read()
    except OSError:
        return False


def evaluate(job, args):
    program, index, upsets, label = job
    folder = job_folder(program, index)
    events, commits, tt = traces(folder, args.apb_dump)
    if events is None:
        return program.name, index, upsets, label, False, "run left no trace files", False
    with open(os.path.join(folder, "events.log")) as file:
        lines = file.readlines()
    injected = sum(1 for line in lines if " inject " in line)
    fired = any(f" checker path={upsets[0][1]} fired=1" in line for line in lines)
    identical = events == program.events and commits == program.commits and tt == program.tt and \
        injected == len(upsets)
    detail = ""
    if not identical:
        detail = first_difference(program.events, events) if events != program.events else \
            "commits.log differs" if commits != program.commits else \
            "tt.log differs" if tt != program.tt else "upset not applied"
    elif args.apb_dump and label != "control":
        detail = safety_counts(folder)
        identical = not detail
    if label != "control":
        timing = pps_problem(program, folder, args)
        detail = detail or timing
        identical = identical and not timing
    if identical and not args.keep:
        shutil.rmtree(folder)
    return program.name, index, upsets, label, identical, detail, fired


def draw_upsets(rng, program, registers, count):
    weights = [width for _, width in registers]
    jobs = []
    for _ in range(count):
        path, width = rng.choices(registers, weights=weights)[0]
        cycle = rng.randint(program.release + 1, program.end - 1)
        jobs.append([(cycle, path, rng.choice("abc"), rng.randrange(width))])
    return jobs


def corner_cases(rng, program, registers):
    """Corner cases from the fault-free run of one program."""
    jobs = []

    # PC replica upset while a taken branch commits with an interrupt pending
    pc_registers = [r for r in registers if re.search(r"pc", r[0].rsplit(".", 1)[-1], re.I)]
    irq_level = {}
    previous = None
    branch_cycles = []
    with open(os.path.join(program.golden, "events.log")) as file:
        for line in file:
            fields = line.split()
            kind = fields[1]
            values = dict(field.split("=", 1) for field in fields[2:] if "=" in field)
            if kind == "irq":
                irq_level[values["line"]] = values["level"] == "1"
            if kind != "commit":
                continue
            pc, instr = int(values["pc"], 16), int(values["instr"], 16)
            if previous is not None:
                prev_pc, prev_instr, prev_cycle, pending = previous
                length = 2 if prev_instr & 3 != 3 else 4
                opcode = prev_instr & 0x7F
                is_branch = (prev_instr & 3 != 3) or opcode in (0x63, 0x6F, 0x67)
                if is_branch and pc != prev_pc + length and pending:
                    branch_cycles.append(prev_cycle)
            previous = (pc, instr, int(fields[0]), any(irq_level.values()))
    if not pc_registers:
        return None, "no gs_tmr_reg with pc in its name"
    if not branch_cycles:
        return None, f"{program.name} has no taken branch with an interrupt pending"
    for cycle in rng.sample(branch_cycles, min(4, len(branch_cycles))):
        for offset in range(0, 7):
            path, width = rng.choice(pc_registers)
            jobs.append(([(cycle - offset, path, rng.choice("abc"), rng.randrange(width))], "pc-branch-irq"))

    # Two replicas of one bit upset in successive cycles
    weights = [width for _, width in registers]
    for _ in range(8):
        path, width = rng.choices(registers, weights=weights)[0]
        cycle = rng.randint(program.release + 1, program.end - 2)
        first, second = rng.sample("abc", 2)
        bit = rng.randrange(width)
        jobs.append(([(cycle, path, first, bit), (cycle + 1, path, second, bit)], "two-replicas-successive"))

    # Same, in the timebase, the scrubber and the safety manager
    for unit in ("timebase", "scrubber", "safety"):
        mine = [r for r in registers if unit_name(r[0]) == unit]
        if not mine:
            return None, f"no gs_tmr_reg in the {unit} unit"
        for _ in range(4):
            path, width = rng.choices(mine, weights=[w for _, w in mine])[0]
            cycle = rng.randint(program.release + 1, program.end - 2)
            first, second = rng.sample("abc", 2)
            bit = rng.randrange(width)
            jobs.append(([(cycle, path, first, bit), (cycle + 1, path, second, bit)],
                         f"two-replicas-successive-{unit}"))

    # Timebase and the firing channel upset in the cycles before a time-tag edge
    with open(os.path.join(program.golden, "tt.log")) as file:
        edges = [(int(fields[0]), int(fields[1])) for fields in (line.split() for line in file) if fields]
    if not edges:
        return None, f"{program.name} has no time-tag edge"
    for cycle, channel in rng.sample(edges, min(4, len(edges))):
        mine = [r for r in registers if re.search(rf"u_timebase\.(u_tb_q|u_tb_inc_q|g_channel\[{channel}\]\.)", r[0])]
        if not mine:
            return None, f"no timebase or channel {channel} register"
        for offset in range(4):
            path, width = rng.choice(mine)
            jobs.append(([(cycle - offset, path, rng.choice("abc"), rng.randrange(width))], "timebase-tt-edge"))

    # Safety manager upset while the counters and log are read over APB
    apb_reads = []
    with open(os.path.join(program.golden, "events.log")) as file:
        for line in file:
            fields = line.split()
            if fields[1] == "apb" and "write=0" in fields[2:] and int(fields[0]) > program.release:
                apb_reads.append(int(fields[0]))
    safety = [r for r in registers if unit_name(r[0]) == "safety"]
    if apb_reads:
        for cycle in rng.sample(apb_reads, min(12, len(apb_reads))):
            path, width = rng.choices(safety, weights=[w for _, w in safety])[0]
            jobs.append(([(cycle - rng.randrange(3), path, rng.choice("abc"), rng.randrange(width))],
                         "safety-apb-read"))

    # Scrubber lanes upset in every cycle of one 16-cycle port window
    lanes = [r for r in registers if re.search(r"u_scrubber\.u_[id]tcm_lane\.", r[0])]
    if not lanes:
        return None, "no scrubber lane register"
    for _ in range(2):
        start = rng.randint(program.release + 1, program.end - 18)
        for offset in range(16):
            path, width = rng.choices(lanes, weights=[w for _, w in lanes])[0]
            jobs.append(([(start + offset, path, rng.choice("abc"), rng.randrange(width))], "scrubber-window"))

    # Controls: two replicas of one PC bit in the same cycle defeat the vote,
    # so some of these runs must differ or the upsets never reach the design.
    for _ in range(4):
        path, width = rng.choice(pc_registers)
        cycle = rng.randint(program.release + 20, program.end - 2)
        bit = rng.randrange(2, min(width, 12))
        jobs.append(([(cycle, path, "a", bit), (cycle, path, "b", bit)], "control"))
    return jobs, ""


def main():
    parser = argparse.ArgumentParser(description="Single-replica upset runs compared cycle for cycle with the fault-free run.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", required=True, help="campaign seed name")
    parser.add_argument("--runs", type=int, required=True, help="random single upsets in all")
    parser.add_argument("--program", action="append", required=True, help="name=elf")
    parser.add_argument("--corner-cases", action="store_true")
    parser.add_argument("--corner-program", help="program for the corner cases, default the first")
    parser.add_argument("--latency", default="0:3")
    parser.add_argument("--max-cycles", type=int, default=2000000)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--target", type=float, default=1.0, help="share of identical runs required")
    parser.add_argument("--keep", action="store_true", help="keep the folders of identical runs")
    parser.add_argument("--apb-dump", action="store_true",
                        help="dump the APB counters and log after TOHOST and check them against the upsets")
    parser.add_argument("--pps", default="0:0", help="PPS train of every run, <period>:<phase>")
    parser.add_argument("--separate", action="store_true",
                        help="start every upset run from reset instead of forking it from the fault-free run")
    args = parser.parse_args()
    args.harness = os.path.abspath(args.harness)

    if os.path.isdir(args.out):
        shutil.rmtree(args.out)

    # Every run of a campaign must use one build, whatever is rebuilt meanwhile.
    os.makedirs(args.out)
    shutil.copy2(args.harness, os.path.join(args.out, "gs_harness"))
    args.harness = os.path.join(args.out, "gs_harness")
    programs = []
    for item in args.program:
        name, elf = item.split("=", 1)
        programs.append(Program(name, elf, args))
    if not args.corner_program:
        args.corner_program = programs[0].name
    failed = [p.name for p in programs if not prepare(p, args)]
    if failed:
        print(f"FAIL upset campaign: no fault-free run for {', '.join(failed)}, going on without them")
        programs = [p for p in programs if p.name not in failed]
        if not programs:
            return 1

    registers = list_registers(args.harness)
    if not registers:
        print("FAIL upset campaign: no gs_tmr_reg replica is public in this build")
        return 1
    total_bits = sum(width for _, width in registers)
    print(f"{len(registers)} gs_tmr_reg instances, {total_bits} bits, {3 * total_bits} replica bits")

    # DRAW
    rng = random.Random(seed_number(args.seed))
    jobs = []
    for number, program in enumerate(programs):
        share = args.runs // len(programs) + (1 if number < args.runs % len(programs) else 0)
        for upsets in draw_upsets(rng, program, registers, share):
            jobs.append((program, len(jobs), upsets, "random"))
    corner_status = 0
    if args.corner_cases:
        corner = next((p for p in programs if p.name == args.corner_program), None)
        corner_jobs, reason = (None, f"program {args.corner_program} did not run") if corner is None else \
            corner_cases(rng, corner, registers)
        if corner_jobs is None:
            print(f"FAIL corner cases could not run: {reason}")
            corner_status = 1
        else:
            for upsets, label in corner_jobs:
                jobs.append((corner, len(jobs), upsets, label))

    # Drawn on a stream of their own, so the draws above do not move
    if pps_check.parse_train(args.pps) is not None:
        step_rng = random.Random(seed_number(args.seed + "/pps"))
        for program in programs:
            for upsets in step_cases(step_rng, program, registers, args):
                jobs.append((program, len(jobs), upsets, "timebase-pps-step"))

    # RUN
    results = []
    if args.separate:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(execute, job, args) for job in jobs]
            for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
                results.append(future.result())
                if done % 500 == 0:
                    print(f"{done}/{len(jobs)} runs", flush=True)
    else:
        for program in programs:
            mine = [job for job in jobs if job[0] is program]

            # A run forked after the APB dump has started would lose the reads
            # made before the fork, so those runs start from reset instead.
            start = program.dump_start if program.dump_start is not None else program.end + 1
            late = [job for job in mine if min(cycle for cycle, _, _, _ in job[2]) >= start]
            early = [job for job in mine if min(cycle for cycle, _, _, _ in job[2]) < start]
            forked = run_forked(program, early, args) if early else []
            if forked is None:
                return 1
            results.extend(forked)
            if late:
                with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
                    results.extend(pool.map(lambda job: execute(job, args), late))
            done = results[-len(mine):]
            print(f"{program.name}: {len(mine)} runs done, {sum(1 for r in done if r[4])} identical, "
                  f"{sum(1 for r in done if r[3] == 'random' and r[4])} of "
                  f"{sum(1 for r in done if r[3] == 'random')} random", flush=True)

    # REPORT
    results.sort(key=lambda result: (result[0], result[1]))
    misses = [r for r in results if not r[4]]
    for name, index, upsets, label, _, detail, _ in [m for m in misses if m[3] != "control"]:
        where = "; ".join(f"cycle {c} {p} replica {r} bit {b}" for c, p, r, b in upsets)
        print(f"MISS {name} u{index:05d} {label}: {where}: {detail}")
    random_results = [r for r in results if r[3] == "random"]
    identical = sum(1 for r in random_results if r[4])

    # Share of the random upsets per unit
    bits = {}
    for path, width in registers:
        bits[unit_name(path)] = bits.get(unit_name(path), 0) + width
    runs, same = {}, {}
    for r in random_results:
        unit = unit_name(r[2][0][1])
        runs[unit] = runs.get(unit, 0) + 1
        same[unit] = same.get(unit, 0) + (1 if r[4] else 0)
    print(f"{'unit':<14}{'bits':>7}{'share':>8}{'runs':>7}{'share':>8}{'identical':>11}")
    for unit in sorted(bits, key=lambda u: -bits[u]):
        print(f"{unit:<14}{bits[unit]:>7}{100 * bits[unit] / total_bits:>7.2f}%{runs.get(unit, 0):>7}"
              f"{100 * runs.get(unit, 0) / max(len(random_results), 1):>7.2f}%{same.get(unit, 0):>11}")
    labels = {}
    for r in results:
        if r[3] != "random":
            count, good = labels.get(r[3], (0, 0))
            labels[r[3]] = (count + 1, good + (1 if r[4] else 0))
    for label, (count, good) in sorted(labels.items()):
        print(f"{label}: {good} of {count} identical")

    share = identical / len(random_results) if random_results else 0.0
    controls = [r for r in results if r[3] == "control"]
    control_status = 0
    if controls and all(r[4] for r in controls):
        print("FAIL controls: no double upset changed the run, the upsets do not reach the design")
        control_status = 1
    for name, index, upsets, _, _, _, fired in controls:
        if not fired:
            print(f"FAIL control {name} u{index:05d}: the voted register checker of {upsets[0][1]} did not fire")
            control_status = 1
    corner_results = [r for r in results if r[3] not in ("random", "control")]
    corner_misses = sum(1 for r in corner_results if not r[4])
    print(f"random single upsets: {identical} of {len(random_results)} identical ({100 * share:.3f}%), "
          f"target {100 * args.target:.3f}%")
    if args.corner_cases:
        print(f"corner cases: {len(corner_results) - corner_misses} of {len(corner_results)} identical")
    passed = share >= args.target and corner_misses == 0 and corner_status == 0 and control_status == 0 \
        and random_results and not failed
    print(f"{'PASS' if passed else 'FAIL'} upset campaign {args.seed}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
