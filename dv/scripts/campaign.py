import concurrent.futures
import hashlib
import json
import os
import random
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import compare_commits as checks  # noqa: E402
from compare_commits import *  # noqa: E402,F401,F403

TIMEBASE_KINDS = {"reset", "pps", "ldev", "ldevrsp", "end"}


# HARNESS RUNS
def sha_seed(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def fresh_out(function):
    """The command on an emptied output folder"""
    def command(args):
        fresh(args.out)
        return function(args)
    return command


def fork_line(folder, upsets):
    return folder + " " + " ".join(f"{cycle} {where} {replica} {bit}" for cycle, where, replica, bit in upsets)


# The upset campaign checks its runs in threads, so the count check runs in a
# process of its own to keep the runs checked side by side.
def safety_counts(folder):
    """Problem text when the APB counters and log of a run differ from its injection record, else empty"""
    result = subprocess.run([sys.executable, os.path.join(HERE, "check_safety_counts.py"), folder],
                            capture_output=True, text=True)
    if result.returncode == 0:
        return ""
    lines = result.stdout.splitlines()
    problems = [line.strip() for line in lines if line.startswith("  ")] or [line.strip() for line in lines[-1:]]
    return "APB counters: " + (problems[0] if problems else f"check exited with {result.returncode}")


# PPS AND TIME TAGS
def timebase_problems(folder, elf, model, train):
    """Model check of the timebase reads, steps and time-tag edges of a run, and its pulses against the train"""
    copy = os.path.join(folder, "events.masked.log")
    try:
        checks.masked_events(os.path.join(folder, "events.log"), copy)
        figures, problems = checks.run_model(model, elf, copy)
        problems += [problem for problem in [checks.train_problem(events_of(folder), train)] if problem]
    except (OSError, ValueError, IndexError, KeyError) as error:
        figures, problems = {}, [f"run folder cannot be read: {error}"]
    return figures, problems


def pps_controls(name, golden, elf, model, train, rerun):
    """Problem text when the fault-free run fails the timebase check, has no phase step under a train, or when the
    check passes a copy with one tt.log edge a cycle late or a run whose train is one cycle late"""
    figures, problems = timebase_problems(golden, elf, model, train)
    if problems:
        return f"{name}: fault-free run, {problems[0]}"
    print(f"{name}: PPS {train}, {figures['pulses']} pulses, {figures['steps']} steps, {figures['reads']} local "
          f"reads, {figures['edges']} time-tag edges checked by the model", flush=True)
    period, phase = (int(field) for field in train.split(":")[:2])
    if period and not figures["steps"]:
        return f"{name}: no phase step in the fault-free run"

    controls = []
    tt = text_of(golden, "tt.log").splitlines()
    if tt:
        moved = os.path.join(os.path.dirname(golden), "pps_control_moved_edge")
        os.makedirs(moved, exist_ok=True)
        shutil.copy(os.path.join(golden, "events.log"), moved)
        words = tt[len(tt) // 2].split()
        tt[len(tt) // 2] = " ".join([str(int(words[0]) + 1)] + words[1:])
        with open(os.path.join(moved, "tt.log"), "w") as file:
            file.write("\n".join(tt) + "\n")
        controls.append(("one tt.log edge a cycle late", moved))
    if period:
        shifted = os.path.join(os.path.dirname(golden), "pps_control_shifted")
        rerun(shifted, f"{period}:{phase + 1}")
        controls.append(("PPS train one cycle late", shifted))
    for control, folder in controls:
        caught = timebase_problems(folder, elf, model, train)[1]
        print(f"{name}: PPS control, {control}: " + (f"caught, {caught[0]}" if caught else "NOT caught"), flush=True)
        if not caught:
            return f"{name}: the timebase check passes a run with {control}"
    return None


def step_edges(events, train):
    """Edge cycles of the phase steps, each on the first PPS edge at or after its arming write"""
    period, phase = (int(field) for field in train.split(":")[:2])
    if not period:
        return []
    end = max(e["cycle"] for e in events)
    writes = [(e["cycle"], int(e["offset"], 16), int(e["data"], 16)) for e in events
              if e["kind"] == "ldev" and e["write"] == "1" and int(e["strb"], 16) == 0xF]
    resets = [e["cycle"] for e in events if e["kind"] == "reset"]
    return [edge for edge, _ in checks.phase_steps(range(phase, end + 1, period), writes, resets)]


# SINGLE-REPLICA UPSETS
def unit_name(path):
    parts = path.split(".")
    part = parts[2] if len(parts) > 2 and parts[1] == "u_core" else parts[1]
    return part[2:] if part.startswith("u_") else part


class Program:
    def __init__(self, name, elf, out, seed):
        self.name, self.elf, self.seed = name, os.path.abspath(elf), seed
        self.folder = os.path.join(out, name)
        self.golden = os.path.join(self.folder, "golden")
        self.release = self.end = 0
        self.dump_start = self.timebase_view = None


def timebase_view(folder):
    with open(os.path.join(folder, "events.log")) as file:
        lines = [line for line in file if line.split(maxsplit=2)[1:2] and line.split(maxsplit=2)[1] in TIMEBASE_KINDS]
    return lines, text_of(folder, "tt.log")


def prepare(program, args, spike=False):
    """Fault-free run of a campaign program, checked against Spike and the model with spike set, its APB counters
    and log, and the PPS controls"""
    def rerun(folder, train):
        return harness(args, folder, program.elf, f"+pps={train}", *(["+apb_dump"] if args.apb_dump else []),
                       seed=program.seed).status

    if not os.path.isfile(program.elf):
        return f"{program.elf} not built"
    if rerun(program.golden, args.pps) != 0:
        return f"fault-free run does not pass, see {program.golden}/harness.out"
    golden = traces(program.golden, args.apb_dump)
    if golden is None:
        return f"fault-free run left no trace files in {program.golden}"
    program.events, program.commits, program.tt = golden
    problems = checks.check(program.golden, program.elf, spike=True, model=args.model, train=args.pps)["problems"] \
        if spike else []
    problem = problems[0] if problems else safety_counts(program.golden) if args.apb_dump else ""
    if problem:
        return f"fault-free run, {problem}"
    events = events_of(program.golden)
    program.release = max(e["cycle"] for e in events if e["kind"] == "reset" and e.get("level") == "1")
    program.end = max(e["cycle"] for e in events if e["kind"] == "end")
    program.apb_reads = [e["cycle"] for e in events if e["kind"] == "apb" and e.get("write") == "0"
                         and e["cycle"] > program.release]
    program.steps = step_edges(events, args.pps)
    reads = ""
    if args.apb_dump:
        dump = os.path.join(program.golden, "apb_dump.log")
        program.dump_start = dump_start(dump)
        reads = f", {len(read_dump(dump))} APB reads checked"
    print(f"{program.name}: fault-free run of {program.end} cycles, "
          f"{sum(' commit ' in line for line in program.events)} commits, "
          f"{sum(' axi ' in line for line in program.events)} AXI events, {len(program.tt)} time-tag "
          f"edges compared{reads}", flush=True)
    problem = pps_controls(program.name, program.golden, program.elf, args.model, args.pps, rerun)
    program.timebase_view = timebase_view(program.golden)
    return problem


def pick(rng, registers):
    return rng.choices(registers, weights=[width for _, width in registers])[0]


def two_replicas(rng, program, registers, label):
    path, width = pick(rng, registers)
    cycle = rng.randint(program.release + 1, program.end - 2)
    first, second = rng.sample("abc", 2)
    bit = rng.randrange(width)
    return [(cycle, path, first, bit), (cycle + 1, path, second, bit)], label


def corner_cases(rng, program, registers):
    jobs = []

    # PC replica upset while a taken branch commits with an interrupt pending
    pc_registers = [r for r in registers if re.search(r"pc", r[0].rsplit(".", 1)[-1], re.I)]
    levels, previous, branches = {}, None, []
    for event in events_of(program.golden):
        if event["kind"] == "irq":
            levels[event["line"]] = event["level"] == "1"
        if event["kind"] != "commit":
            continue
        pc, instr = int(event["pc"], 16), int(event["instr"], 16)
        if previous is not None:
            last_pc, last_instr, last_cycle, pending = previous
            compressed = last_instr & 3 != 3
            if (compressed or last_instr & 0x7F in (0x63, 0x6F, 0x67)) and pending and \
                    pc != last_pc + (2 if compressed else 4):
                branches.append(last_cycle)
        previous = (pc, instr, event["cycle"], any(levels.values()))
    if not pc_registers:
        return None, "no gs_tmr_reg with pc in its name"
    if not branches:
        return None, f"{program.name} has no taken branch with an interrupt pending"
    for cycle in rng.sample(branches, min(4, len(branches))):
        for offset in range(7):
            path, width = rng.choice(pc_registers)
            jobs.append(([(cycle - offset, path, rng.choice("abc"), rng.randrange(width))], "pc-branch-irq"))

    # Two replicas of one bit upset in successive cycles, anywhere and per unit
    jobs += [two_replicas(rng, program, registers, "two-replicas-successive") for _ in range(8)]
    for unit in ("timebase", "scrubber", "safety"):
        mine = [r for r in registers if unit_name(r[0]) == unit]
        if not mine:
            return None, f"no gs_tmr_reg in the {unit} unit"
        jobs += [two_replicas(rng, program, mine, f"two-replicas-successive-{unit}") for _ in range(4)]

    # Timebase and the firing channel in the cycles before a time-tag edge
    edges = [(int(words[0]), int(words[1])) for words in map(str.split, text_of(program.golden, "tt.log").splitlines())
             if words]
    if not edges:
        return None, f"{program.name} has no time-tag edge"
    for cycle, channel in rng.sample(edges, min(4, len(edges))):
        mine = [r for r in registers if re.search(rf"u_timebase\.(u_tb_q|u_tb_inc_q|g_channel\[{channel}\]\.)", r[0])]
        if not mine:
            return None, f"no timebase or channel {channel} register"
        for offset in range(4):
            path, width = rng.choice(mine)
            jobs.append(([(cycle - offset, path, rng.choice("abc"), rng.randrange(width))], "timebase-tt-edge"))

    # Safety manager while the counters and log are read over APB
    safety = [r for r in registers if unit_name(r[0]) == "safety"]
    for cycle in rng.sample(program.apb_reads, min(12, len(program.apb_reads))):
        path, width = pick(rng, safety)
        jobs.append(([(cycle - rng.randrange(3), path, rng.choice("abc"), rng.randrange(width))], "safety-apb-read"))

    # Scrubber lanes in every cycle of one 16-cycle port window
    lanes = [r for r in registers if re.search(r"u_scrubber\.u_[id]tcm_lane\.", r[0])]
    if not lanes:
        return None, "no scrubber lane register"
    for _ in range(2):
        start = rng.randint(program.release + 1, program.end - 18)
        for offset in range(16):
            path, width = pick(rng, lanes)
            jobs.append(([(start + offset, path, rng.choice("abc"), rng.randrange(width))], "scrubber-window"))

    # Write-behind register of the register file in the cycle its write is pending
    pending = [r for r in registers if re.search(r"u_regfile\.u_pending_q", r[0])]
    writes = [e["cycle"] for e in events_of(program.golden)
              if e["kind"] == "commit" and "rd" in e and e["cycle"] < program.end - 2]
    if not pending or not writes:
        return None, "no write-behind register or no register write to place its upsets"
    for cycle in rng.sample(writes, min(8, len(writes))):
        path, width = rng.choice(pending)
        jobs.append(([(cycle, path, rng.choice("abc"), rng.randrange(width))], "write-behind-pending"))

    # Controls: two replicas of one PC bit in the same cycle defeat the vote,
    # so some of these runs must differ or the upsets never reach the design.
    for _ in range(4):
        path, width = rng.choice(pc_registers)
        cycle = rng.randint(program.release + 20, program.end - 2)
        bit = rng.randrange(2, min(width, 12))
        jobs.append(([(cycle, path, "a", bit), (cycle, path, "b", bit)], "control"))
    return jobs, ""


STEP_REGISTERS = re.compile(r"u_timebase\.(u_tb_q|u_tb_inc_q|u_pps_prev_q|u_regs\.(u_step_q|u_step_inc_q|u_armed_q))$")


def step_cases(rng, program, registers):
    """Timebase and step registers in the edge cycle, the step cycle and the cycle after, at up to four steps"""
    mine = [r for r in registers if STEP_REGISTERS.search(r[0])]
    edges = [edge for edge in program.steps if edge + 2 < program.end]
    jobs = []
    for edge in rng.sample(edges, min(4, len(edges))) if mine else []:
        for cycle in (edge, edge + 1, edge + 2):
            for _ in range(2):
                path, width = pick(rng, mine)
                jobs.append([(cycle, path, rng.choice("abc"), rng.randrange(width))])
    return jobs


def job_folder(program, index):
    return os.path.join(program.folder, f"u{index:05d}")


def evaluate(job, args):
    program, index, upsets, label = job
    folder = job_folder(program, index)
    seen = traces(folder, args.apb_dump)
    if seen is None:
        return program.name, index, upsets, label, False, "run left no trace files", False
    events, commits, tt = seen
    log = text_of(folder, "events.log")
    fired = f" checker path={upsets[0][1]} fired=1" in log
    identical = (events, commits, tt) == (program.events, program.commits, program.tt) and \
        log.count(" inject ") == len(upsets)
    detail = ""
    if not identical:
        detail = first_difference(program.events, events) if events != program.events else \
            "commits.log differs" if commits != program.commits else \
            "tt.log differs" if tt != program.tt else "upset not applied"
    elif args.apb_dump and label != "control":
        detail = safety_counts(folder)
        identical = not detail
    if label != "control" and timebase_view(folder) != program.timebase_view:
        problems = timebase_problems(folder, program.elf, args.model, args.pps)[1]
        if problems:
            detail = detail or "timebase check: " + problems[0]
            identical = False
    if identical:
        shutil.rmtree(folder)
    return program.name, index, upsets, label, identical, detail, fired


def forked_runs(program, jobs, args):
    """One fault-free run that forks every upset run of the program at its first upset. Runs are checked, and
    identical ones removed, while the parent still forks, because the folders of one program can fill the disk."""
    fork_list = os.path.join(program.folder, "fork_list.txt")
    with open(fork_list, "w") as file:
        file.writelines(fork_line(job_folder(program, index), upsets) + "\n" for _, index, upsets, _ in jobs)
    parent = os.path.join(program.folder, "parent")
    os.makedirs(parent, exist_ok=True)
    command = [args.harness, f"+elf={program.elf}", f"+out={parent}", f"+seed={program.seed}", f"+pps={args.pps}",
               f"+axi_latency={args.latency}", f"+max_cycles={args.max_cycles}", f"+fork_list={fork_list}",
               f"+fork_jobs={args.jobs}"] + (["+apb_dump"] if args.apb_dump else [])

    def ended(index):
        try:
            return "checks_failed=" in text_of(job_folder(program, index), "harness.out")
        except OSError:
            return False

    waiting = {job[1]: job for job in jobs}
    futures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        with open(os.path.join(parent, "harness.out"), "w") as out:
            process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT)
            while process.poll() is None:
                time.sleep(5)
                for index in [i for i in waiting if ended(i)]:
                    futures[index] = pool.submit(evaluate, waiting.pop(index), args)
        for index in list(waiting):
            futures[index] = pool.submit(evaluate, waiting.pop(index), args)
        results = [futures[job[1]].result() for job in jobs]
    if (traces(parent, args.apb_dump) or [None])[0] != program.events:
        print(f"FAIL {program.name}: the forking fault-free run differs from the plain one")
        return None
    return results


def separate_run(job, args):
    program, index, upsets, _ = job
    harness(args, job_folder(program, index), program.elf, f"+pps={args.pps}",
            *(["+apb_dump"] if args.apb_dump else []), upsets=upsets, seed=program.seed)
    return evaluate(job, args)


@fresh_out
def upsets(args):
    # Every run of a campaign uses one build, whatever is rebuilt meanwhile
    args.harness = shutil.copy2(args.harness, os.path.join(args.out, "gs_harness"))
    programs = [Program(*item.split("=", 1), args.out, f"upset/{item.split('=', 1)[0]}") for item in args.program]
    failed = []
    for program in programs:
        problem = prepare(program, args)
        if problem:
            print(f"FAIL {program.name}: {problem}")
            failed.append(program)
    if failed:
        print(f"FAIL upset campaign: no fault-free run for {', '.join(p.name for p in failed)}, going on without them")
    programs = [p for p in programs if p not in failed]
    registers = list_registers(args.harness)
    if not programs or not registers:
        print("FAIL upset campaign: no program ran" if not programs else "FAIL upset campaign: no public gs_tmr_reg")
        return 1
    total_bits = sum(width for _, width in registers)
    print(f"{len(registers)} gs_tmr_reg instances, {total_bits} bits, {3 * total_bits} replica bits")

    # DRAW
    rng = random.Random(seed_number(args.seed))
    jobs = []
    for number, program in enumerate(programs):
        share = args.runs // len(programs) + (number < args.runs % len(programs))
        for _ in range(share):
            path, width = pick(rng, registers)
            cycle = rng.randint(program.release + 1, program.end - 1)
            jobs.append((program, len(jobs), [(cycle, path, rng.choice("abc"), rng.randrange(width))], "random"))
    corner_problem = ""
    if args.corner_cases:
        name = args.corner_program or args.program[0].split("=")[0]
        corner = next((p for p in programs if p.name == name), None)
        corner_jobs, corner_problem = corner_cases(rng, corner, registers) if corner else \
            (None, f"program {name} did not run")
        for upset_list, label in corner_jobs or []:
            jobs.append((corner, len(jobs), upset_list, label))
        if corner_problem:
            print(f"FAIL corner cases could not run: {corner_problem}")

    # Drawn on a stream of their own, so the draws above do not move
    step_rng = random.Random(seed_number(args.seed + "/pps"))
    for program in programs:
        for upset_list in step_cases(step_rng, program, registers):
            jobs.append((program, len(jobs), upset_list, "timebase-pps-step"))

    # RUN
    # A run forked after the APB dump has started would lose the reads made
    # before the fork, so those runs start from reset instead.
    results = []
    for program in programs:
        mine = [job for job in jobs if job[0] is program]
        start = program.dump_start if program.dump_start is not None else program.end + 1
        early = [job for job in mine if min(upset[0] for upset in job[2]) < start]
        late = [job for job in mine if min(upset[0] for upset in job[2]) >= start]
        forked = forked_runs(program, early, args) if early else []
        if forked is None:
            return 1
        results += forked
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results += pool.map(lambda job: separate_run(job, args), late)
        done = results[-len(mine):]
        print(f"{program.name}: {len(mine)} runs done, {sum(r[4] for r in done)} identical, "
              f"{sum(r[3] == 'random' and r[4] for r in done)} of {sum(r[3] == 'random' for r in done)} random",
              flush=True)

    # REPORT
    results.sort(key=lambda result: (result[0], result[1]))
    for name, index, upset_list, label, identical, detail, _ in results:
        if not identical and label != "control":
            where = "; ".join(f"cycle {c} {p} replica {r} bit {b}" for c, p, r, b in upset_list)
            print(f"MISS {name} u{index:05d} {label}: {where}: {detail}")
    random_results = [r for r in results if r[3] == "random"]
    bits, runs, same = {}, {}, {}
    for path, width in registers:
        bits[unit_name(path)] = bits.get(unit_name(path), 0) + width
    for r in random_results:
        unit = unit_name(r[2][0][1])
        runs[unit], same[unit] = runs.get(unit, 0) + 1, same.get(unit, 0) + r[4]
    print(f"{'unit':<14}{'bits':>7}{'share':>8}{'runs':>7}{'share':>8}{'identical':>11}")
    for unit in sorted(bits, key=lambda u: -bits[u]):
        print(f"{unit:<14}{bits[unit]:>7}{100 * bits[unit] / total_bits:>7.2f}%{runs.get(unit, 0):>7}"
              f"{100 * runs.get(unit, 0) / max(len(random_results), 1):>7.2f}%{same.get(unit, 0):>11}")
    for label in sorted({r[3] for r in results} - {"random"}):
        mine = [r for r in results if r[3] == label]
        print(f"{label}: {sum(r[4] for r in mine)} of {len(mine)} identical")

    controls = [r for r in results if r[3] == "control"]
    control_failed = bool(controls) and all(r[4] for r in controls)
    if control_failed:
        print("FAIL controls: no double upset changed the run, the upsets do not reach the design")
    for name, index, upset_list, _, _, _, fired in controls:
        if not fired:
            print(f"FAIL control {name} u{index:05d}: the voted register checker of {upset_list[0][1]} did not fire")
            control_failed = True
    corner_results = [r for r in results if r[3] not in ("random", "control")]
    corner_misses = sum(not r[4] for r in corner_results)
    identical = sum(r[4] for r in random_results)
    share = identical / len(random_results) if random_results else 0.0
    print(f"random single upsets: {identical} of {len(random_results)} identical ({100 * share:.3f}%), "
          f"target {100 * args.target:.3f}%")
    if args.corner_cases:
        print(f"corner cases: {len(corner_results) - corner_misses} of {len(corner_results)} identical")
    passed = random_results and share >= args.target and not corner_misses and not corner_problem and \
        not control_failed and not failed
    print(f"{'PASS' if passed else 'FAIL'} upset campaign {args.seed}")
    return 0 if passed else 1


# DOUBLE-BIT ERRORS
def sources(instr):
    """Integer registers an instruction reads, for 32-bit and the common compressed forms"""
    if instr & 3 == 3:
        opcode, rs1, rs2 = instr & 0x7F, (instr >> 15) & 31, (instr >> 20) & 31
        if opcode in (0x33, 0x23, 0x63):
            return {rs1, rs2}
        return {rs1} if opcode in (0x13, 0x03, 0x67) or opcode == 0x73 and (instr >> 12) & 7 in (1, 2, 3) else set()
    quadrant, funct3 = instr & 3, (instr >> 13) & 7
    low7, low2, high7, high2 = ((instr >> 7) & 7) + 8, ((instr >> 2) & 7) + 8, (instr >> 7) & 31, (instr >> 2) & 31
    if quadrant == 0:
        return {2} if funct3 == 0 else {low7} | ({low2} if funct3 == 6 else set())
    if quadrant == 1:
        if funct3 == 0:
            return {high7}
        if funct3 == 3 and high7 == 2:
            return {2}
        if funct3 == 4:
            return {low7} | ({low2} if (instr >> 10) & 3 == 3 else set())
        return {low7} if funct3 in (6, 7) else set()
    if funct3 == 4:
        if (instr >> 12) & 1:
            return {high7, high2} if high2 else {high7}
        return {high2} if high2 else {high7}
    return {0: {high7}, 2: {2}, 6: {2, high2}}.get(funct3, set())


def load_address(instr, registers):
    if instr & 3 == 0 and (instr >> 13) & 7 == 2:
        offset = ((instr >> 10) & 7) << 3 | ((instr >> 6) & 1) << 2 | ((instr >> 5) & 1) << 6
        return registers[((instr >> 7) & 7) + 8] + offset
    if instr & 3 == 2 and (instr >> 13) & 7 == 2:
        return registers[2] + (((instr >> 12) & 1) << 5 | ((instr >> 4) & 7) << 2 | ((instr >> 2) & 3) << 6)
    if instr & 0x7F == 0x03:
        return registers[(instr >> 15) & 31] + checks.signed(instr >> 20, 12)
    return None


def targets(events):
    """Register reads, DTCM loads of words not stored near them, and journal writes of a fault-free run, each with
    the cycles in which an upset reaches it"""
    commits = [e for e in events if e["kind"] == "commit"]
    registers = [0] * 32
    writes = {register: [] for register in range(32)}  # commit and device load return cycles
    devret_cycles = {e["cycle"] for e in events if e["kind"] == "devret"}
    end = next((e["cycle"] for e in commits if e.get("addr") and int(e["addr"], 16) & ~3 == TOHOST),
               commits[-1]["cycle"] if commits else 0)
    stores, reads, loads, journal = {}, [], [], []
    index = -1
    for event in events:
        if event["kind"] == "devret" and int(event["rd"]):
            writes[int(event["rd"])].append(event["cycle"])
            registers[int(event["rd"])] = int(event["data"], 16)
        if event["kind"] != "commit":
            continue
        index += 1
        cycle, instr = event["cycle"], int(event["instr"], 16)

        # An instruction reaches D only after the fourth older commit and X
        # after the third, which bounds its register and DTCM reads from below.
        # An upset right after the edge of the last write falls in the
        # write-behind cycle and is overwritten, so the window starts later.
        if index >= 4:
            decode = commits[index - 4]["cycle"]
            for register in sources(instr) - {0}:
                last = max((w for w in writes[register] if w < cycle), default=0)
                if last <= decode - 4:
                    reads.append((last + 2, decode - 2, register))
        address = load_address(instr, registers)
        if index >= 3 and address is not None and DTCM_BASE <= address & 0xFFFFFFFF < DTCM_BASE + 0x10000:
            loads.append((commits[index - 3]["cycle"] - 2, cycle, ((address & 0xFFFFFFFF) - DTCM_BASE) >> 2))
        if "addr" in event:
            stores.setdefault(int(event["addr"], 16) & ~3, []).append(cycle)

        # A journal entry is written at the edge of its commit. A device load
        # only reserves its slot, which the return writes again, so it is left out.
        if "rd" in event and int(event["rd"]):
            registers[int(event["rd"])] = int(event["data"], 16) & 0xFFFFFFFF
            writes[int(event["rd"])].append(cycle)
            if event.get("devload") != "1" and cycle < end and cycle not in devret_cycles:
                journal.append(cycle)
    quiet = [(first, cycle, word) for first, cycle, word in loads
             if all(not first - 300 <= store <= cycle + 60 for store in stores.get(DTCM_BASE + 4 * word, []))]
    return reads, quiet, journal


def draw_error(kind, rng, reads, loads, journal):
    bits = rng.sample(range(JOURNAL_BITS if kind == "journal" else WORD_BITS), 2)
    if kind == "regfile":
        first, last, register = rng.choice(reads)
        cycle = rng.randint(first, last)
        return [(cycle, REGFILE.format(register), "-", bit) for bit in bits]
    if kind == "dtcm":
        # The word is upset while the load reads it and restored after, as an
        # upset of the read data would be, so the replayed load reads it clean.
        first, cycle, word = rng.choice(loads)
        return [(first, dtcm_path(word), "-", bit) for bit in bits] + \
            [(cycle + 1, dtcm_path(word), "-", bit) for bit in bits]
    cycle = rng.choice(journal)
    return [(cycle - 1, JOURNAL, "-", bit) for bit in bits]


def harness_problems(folder):
    """The harness's own failed checks of a run, such as an upset it could not place"""
    lines = text_of(folder, "harness.out").splitlines()
    summary = next((re.search(r"checks_failed=(\d+)", line) for line in reversed(lines) if "checks_failed=" in line),
                   None)
    if summary is None:
        return ["harness printed no summary line"]
    if summary.group(1) == "0":
        return []
    return ["harness: " + next((line for line in lines if line.startswith("FAIL cycle")), summary.group(0))]


def check_double(job):
    folder, model, elf, kind, apb_dump, train = job
    try:
        result = checks.check(folder, elf, spike=True, model=model, train=train)
        result["problems"] += harness_problems(folder)
        result["problems"] += [problem for problem in [safety_counts(folder) if apb_dump else ""] if problem]
    except Exception as error:  # a run folder that cannot be read is a failure
        result = {"rollbacks": 0, "problems": [f"check failed: {error}"], "restore": [], "leaked_stores": 0,
                  "duplicated_device": 0, "fatal": []}
    result.update(folder=folder, kind=kind)
    return result


@fresh_out
def rollback(args):
    args.harness = shutil.copy2(args.harness, os.path.join(args.out, "gs_harness"))
    rng = random.Random(sha_seed(args.seed))
    programs = [Program(*item.split("=", 1), args.out, item.split("=", 1)[0]) for item in args.program]
    kinds = ("regfile", "dtcm", "journal")
    options = ["+apb_dump"] if args.apb_dump else []
    jobs, failures = [], []

    for index, program in enumerate(programs):
        problem = prepare(program, args, spike=True)
        if problem:
            failures.append(f"{program.name}: {problem}")
            continue
        reads, loads, journal = targets(events_of(program.golden))
        count = args.runs // len(programs) + (index < args.runs % len(programs))
        lines = []
        for number in range(count):
            kind = kinds[number % 3]
            if kind == "dtcm" and not loads:
                kind = "regfile"
            folder = os.path.join(program.folder, f"run{number:04d}_{kind}")
            lines.append(fork_line(folder, draw_error(kind, rng, reads, loads, journal)))
            jobs.append((folder, args.model, program.elf, kind, args.apb_dump, args.pps))
        fork_list = os.path.join(program.folder, "fork_list.txt")
        with open(fork_list, "w") as file:
            file.write("\n".join(lines) + "\n")
        harness(args, os.path.join(program.folder, "fork_parent"), program.elf, *options, f"+pps={args.pps}",
                f"+fork_list={fork_list}", f"+fork_jobs={args.jobs}", seed=program.seed)
        print(f"{program.name}: {count} runs done", flush=True)
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        results = list(pool.map(check_double, jobs, chunksize=4))
    return rollback_summary(results, failures, args)


def rollback_summary(results, failures, args):
    summary = {kind: {"runs": 0, "rolled_back_clean": 0, "masked": 0, "failed": 0}
               for kind in ("regfile", "dtcm", "journal")}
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
        else:
            row["rolled_back_clean" if result["rollbacks"] else "masked"] += 1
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
    passed = not failures and total >= args.runs and share >= args.target and not leaked and not duplicated \
        and len(restore) == 1 and max(restore) <= 128
    print("PASS campaign-rollback" if passed else "FAIL campaign-rollback")
    return 0 if passed else 1



# CHECKPOINT STALLS
@fresh_out
def stalls(args):
    status = harness(args, args.out).status
    stats = next((e for e in events_of(args.out) if e["kind"] == "stats"), None)
    if status != 0 or stats is None or int(stats["cycles"]) == 0:
        print(f"FAIL measure-ckpt-stalls: the run of {args.elf} did not pass or recorded no cycles")
        return 1
    cycles, stalled = int(stats["cycles"]), int(stats["ckpt_stall"])
    passed = stalled / cycles < args.target
    print(f"{'PASS' if passed else 'FAIL'} checkpoint stalls: {stalled} of {cycles} cycles "
          f"({100 * stalled / cycles:.2f}%), target under {100 * args.target:.1f}%")
    return 0 if passed else 1


# SINGLE-BIT TCM ERRORS
@fresh_out
def scrub(args):
    def scrub_run(folder, upsets=()):
        run = harness(args, folder, None, "+apb_dump", f"+pps={args.pps}", upsets=upsets)
        return run.status, run.text

    plain = os.path.join(args.out, "plain")
    status, text = scrub_run(plain)
    if status != 0:
        print("FAIL scrub campaign: fault-free run failed\n  " + "\n  ".join(text[-6:]))
        return 1
    events = events_of(plain)
    release = max(e["cycle"] for e in events if e["kind"] == "reset" and e.get("level") == "1")
    tohost = min(e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "aw" and e["addr"] == "0x80000000")

    # ERROR SCHEDULE
    # Every error goes to a word that took none before, so each one stays correctable.
    rng = random.Random(seed_number(args.seed))
    first = release + 1 + INIT_CYCLES + args.every
    cycles = list(range(first, min(first + args.cycles - args.every, tohost - 16) + 1, args.every))
    if args.ahead:
        # A few words ahead of the walk, so the walk meets every error before the program ends
        walk = release + 1 + INIT_CYCLES
        reach = (tohost - walk) // 16 - 2
        words, used = [], set()
        for cycle in cycles:
            choices = [side * TCM_WORDS + word for side in (0, 1) for word in range((cycle - walk) // 16 + 2, reach)
                       if side * TCM_WORDS + word not in used]
            if not choices:
                break
            words.append(rng.choice(choices))
            used.add(words[-1])
        cycles = cycles[:len(words)]
    else:
        words = rng.sample(range(2 * TCM_WORDS), len(cycles))
    if not cycles:
        print(f"FAIL scrub campaign: the run ends at {tohost}, before the first error at {first}")
        return 1
    if not args.ahead and len(cycles) < args.cycles // args.every:
        print(f"FAIL scrub campaign: the run reaches TOHOST at {tohost}, so only {len(cycles)} of "
              f"{args.cycles // args.every} errors fit")
        return 1
    schedule = []
    for cycle, word in zip(cycles, words):
        side, address = ("i", word) if word < TCM_WORDS else ("d", word - TCM_WORDS)
        schedule.append((cycle, TCM_PATH.format(side, address >> 11, address & 0x7FF), "-", rng.randrange(WORD_BITS)))

    # RUN WITH ERRORS
    errors = os.path.join(args.out, "errors")
    status, text = scrub_run(errors, schedule)
    problems = [] if status == 0 else ["harness run failed: " + " | ".join(text[-3:])]
    compared = [[e["text"] for e in events_of(folder) if e["kind"] in COMPARED_KINDS - {"check"} and
                 e["cycle"] <= tohost] for folder in (plain, errors)]
    if compared[0] != compared[1]:
        problems.append(f"first difference from the fault-free run: {first_difference(*compared)}")

    # Corrected reports only, no rollback and no fatal error
    reports, applied = {}, 0
    for event in events_of(errors):
        if event["kind"] == "inject":
            applied += 1
        elif event["kind"] == "error":
            key = (UNITS[int(event["unit"])], CLASSES[int(event["class"])])
            reports[key] = reports.get(key, 0) + 1
            if key[1] != "corrected":
                problems.append(f"{key[1]} report from {key[0]} at {event['cycle']} (addr {event['addr']})")
        elif event["kind"] in ("rollback", "fatal"):
            problems.append(f"{event['kind']} at {event['cycle']}")
    if applied != len(cycles):
        problems.append(f"{applied} errors applied of {len(cycles)} scheduled")
    problem = safety_counts(errors)
    if problem:
        problems.append(problem)

    summary = ", ".join(f"{unit}/{kind} {count}" for (unit, kind), count in sorted(reports.items()))
    print(f"{len(cycles)} single-bit TCM errors every {args.every} cycles from cycle {first} to {cycles[-1]}, "
          f"run of {tohost} cycles to TOHOST, {sum(reports.values())} reports ({summary or 'none'})")
    for problem in problems[:20]:
        print(f"  {problem}")
    print(f"{'PASS' if not problems else 'FAIL'} scrub campaign {args.seed}: {len(problems)} problems")
    return 0 if not problems else 1


# SCRUB WALK
def walk_figures(slots, walk_start, end, window):
    """Walk order, slots per scrub window and revisit intervals of the scrubber on one TCM"""
    problems = []
    scrub_slots = [slot for slot in slots if slot[1] == "scrub"]
    reads = [(cycle, address) for cycle, _, kind, address in scrub_slots if kind == "r"]
    wrong = next(((cycle, address, index % TCM_WORDS) for index, (cycle, address) in enumerate(reads)
                  if address != index % TCM_WORDS), None)
    if wrong:
        problems.append(f"walk read word {wrong[1]} at {wrong[0]}, expected word {wrong[2]}")

    # The windows are the scrubber's own, 16 cycles from the end of the
    # initialization. Any 16 cycles can hold two grants, one late in a window
    # and one early in the next, so that count is printed but not checked.
    cycles = [slot[0] for slot in scrub_slots]
    per_window = {}
    for cycle in cycles:
        per_window[(cycle - walk_start) // window] = per_window.get((cycle - walk_start) // window, 0) + 1
    sliding, first = 0, 0
    for last in range(len(cycles)):
        while cycles[last] - cycles[first] >= window:
            first += 1
        sliding = max(sliding, last - first + 1)
    windows = (end - walk_start) // window
    if windows > 2 and len(per_window) < windows - 1:
        problems.append(f"{windows - len(per_window)} of {windows} scrub windows without a granted slot")

    seen, longest, longest_word = {}, 0, None
    for cycle, address in reads:
        if cycle - seen.get(address, walk_start) > longest:
            longest, longest_word = cycle - seen.get(address, walk_start), address
        seen[address] = cycle
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    return {"problems": problems, "slots": len(scrub_slots), "reads": len(reads),
            "writes": len(scrub_slots) - len(reads), "largest": max(per_window.values(), default=0),
            "sliding": sliding, "share": len(scrub_slots) / max(end - walk_start, 1), "longest": longest,
            "longest_word": longest_word, "open": max(end - seen.get(word, walk_start) for word in range(TCM_WORDS)),
            "mean_gap": sum(gaps) / len(gaps) if gaps else 0.0, "max_gap": max(gaps, default=0)}


@fresh_out
def scrub_walk(args):
    # The release is at edge 8 in every run without a system reset
    resets = [(9 + INIT_CYCLES + number * args.reset_every + 7 * number, True, COMMAND, COMMAND_RESET)
              for number in range(1, args.controlled_resets + 1)]
    run = harness(args, args.out, None, "+tcm_trace", f"+pps={args.pps}", schedule=resets)
    status, text = run.status, run.text
    if status != 0:
        print("FAIL scrub measure: harness run failed\n  " + "\n  ".join(text[-6:]))
        return 1
    if not os.path.isfile(os.path.join(args.out, "tcm.log")):
        print("FAIL scrub measure: no tcm.log, the scrubber monitor is not in the harness build")
        return 1
    events = events_of(args.out)
    release = max(e["cycle"] for e in events if e["kind"] == "reset" and e.get("level") == "1")
    if args.controlled_resets:
        commands = sum(e["kind"] == "apb" and e.get("addr") == "0x00008" and e.get("slverr") == "0" for e in events)
        restarts = sum(e["kind"] == "commit" and e["pc"] == f"0x{RESET_PC:08x}" for e in events)
        if commands != args.controlled_resets or restarts != args.controlled_resets + 1:
            print(f"FAIL scrub measure: {commands} controlled resets accepted and {restarts} starts at the reset PC, "
                  f"expected {args.controlled_resets} and {args.controlled_resets + 1}")
            return 1
        print(f"{commands} controlled resets, every {args.reset_every} cycles from the end of the initialization")
    end = int(text[-1].split("cycles=")[1].split()[0])
    walk_start = release + 1 + INIT_CYCLES
    slots = {"i": [], "d": []}
    with open(os.path.join(args.out, "tcm.log")) as file:
        for number, line in enumerate(file, 1):
            parts = line.split()
            if len(parts) == 5 and parts[1] == "c":
                continue
            if len(parts) != 5 or parts[1] not in slots or parts[3] not in ("r", "w"):
                print(f"FAIL scrub measure: tcm.log:{number}: unparsed line: {line.strip()}")
                return 1
            slots[parts[1]].append((int(parts[0]), parts[2], parts[3], int(parts[4])))

    failures = 0
    for side, name in (("i", "ITCM"), ("d", "DTCM")):
        result = walk_figures(slots[side], walk_start, end, args.window)
        problems = list(result["problems"])
        if result["reads"] == 0:
            problems.append("no walk read in the run")
        if result["largest"] > 1:
            problems.append(f"{result['largest']} scrubber slots in one scrub window of {args.window} cycles")
        started = (end - walk_start) // args.window + 1
        if result["slots"] > started:
            problems.append(f"{result['slots']} scrubber slots in {started} scrub windows")
        # A pass at the measured read rate, plus a whole window of grant offset
        projected = round(TCM_WORDS * (end - walk_start) / max(result["reads"], 1)) + args.window
        if args.full:
            if result["reads"] < 2 * TCM_WORDS:
                problems.append(f"only {result['reads']} walk reads, two passes need {2 * TCM_WORDS}")
            if max(result["longest"], result["open"]) >= args.bound:
                problems.append(f"word {result['longest_word']} revisited after {result['longest']} cycles, "
                                f"longest open interval {result['open']}, bound {args.bound}")
        elif projected >= args.bound:
            problems.append(f"the read rate projects a revisit interval of {projected} cycles, bound {args.bound}")
        failures += bool(problems)
        revisit = f"longest revisit {result['longest']} cycles (word {result['longest_word']}), longest open " \
            f"{result['open']} cycles" if args.full else f"projected revisit {projected} cycles"
        print(f"{'PASS' if not problems else 'FAIL'} {name}: {result['reads']} walk reads, {result['writes']} "
              f"write-backs, at most {result['largest']} slot(s) per scrub window ({result['sliding']} in any "
              f"{args.window} cycles), share {result['share']:.5f}, slot gap mean {result['mean_gap']:.2f} max "
              f"{result['max_gap']} cycles, {revisit}, bound {args.bound}")
        for problem in problems[:5]:
            print(f"  {problem}")
    return 1 if failures else 0
