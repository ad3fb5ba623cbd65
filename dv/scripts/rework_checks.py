import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import compare_commits as checks  # noqa: E402
from compare_commits import (CORRECTED, DIVIDE_CYCLES, DTCM_BASE, REGFILE, STROBE_WORD, TCM_WORDS,  # noqa: E402
                             UNIT_DECODE, UNIT_LSU, UNIT_SCRUBBER, caught, control, double, dtcm_path, events_of, fresh,
                             harness, is_divide, read_lines, read_tcm, symbols)

TCM_BYTES = 4 * TCM_WORDS


# RUNS

def run_checked(args, elf, folder, seed, latency, *extra, upsets=()):
    """Problems of a run checked by the harness, the reference model and Spike"""
    run = harness(args, folder, elf, *extra, checked=True, seed=seed, latency=latency, upsets=upsets)
    return [] if run.status == 0 else [line for line in run.text if line.startswith(("FAIL", "MISMATCH"))][:3] \
        or ["run failed"]


def ended_with_pass(folder):
    return any(e["kind"] == "end" and e.get("status") == "pass" for e in events_of(folder))


def program_failures(folder):
    """The failure code that the program wrote to TOHOST, as a list of one line"""
    ends = [e for e in events_of(folder) if e["kind"] == "end" and e.get("status") == "fail" and int(e["code"])]
    return [f"TOHOST failure code {ends[0]['code']}"] if ends else []


def planted_run(args, tally, name, seed, source, old, new, what, rejects, *extra):
    """Copy of a test program with one line changed and run once, which rejects(folder, elf) must reject"""
    folder = os.path.join(args.out, "planted_" + name)
    fresh(folder)
    with open(source) as file:
        text = file.read()
    if text.count(old) != 1:
        return tally(f"control-{name}", [f"the planted line '{old.strip()}' is not found once in {source}"], "not run")
    copy = os.path.join(folder, os.path.basename(source))
    with open(copy, "w") as file:
        file.write(text.replace(old, new))
    elf = os.path.join(folder, name + ".elf")
    build = subprocess.run([args.cc, *args.cflags.split(), "-I" + os.path.dirname(source), "-o", elf,
                            args.crt0, copy], capture_output=True, text=True)
    if build.returncode != 0:
        return tally(f"control-{name}", ["planted copy does not build: " + build.stderr.strip().splitlines()[-1]],
                     "not run")
    harness(args, os.path.join(folder, "run"), elf, *extra, seed=seed, latency="0:6")
    caught(tally, name, rejects(os.path.join(folder, "run"), elf), what)


# CHECKED PROGRAMS

PROGRAM_SEEDS = (("calm", "0:0"), ("short", "0:6"), ("slow", "4:30"))

# The planted copy changes one expected value, or one step of the
# program's own reference, so the program's check must fail, with the
# TOHOST code given or any failure code.
PLANTS = {
    "branch_operands": ("    slt     t3, \\a, \\b\n    xori    t3, t3, 1\n", "    slt     t3, \\a, \\b\n",
                        "bge expected as blt", None),
    "access_x": ("    FAULT 4, DATA + 3, lw a3, 3(s0)\n", "    FAULT 4, DATA + 2, lw a3, 3(s0)\n",
                 "mtval of one misaligned load expected one byte low", None),
    "subword_drain": ("    SHADOW_STORE 0xFF, t1, s8\n    SHADOW_STORE 0xFFFF, t2, s1\n",
                      "    SHADOW_STORE 0xFF, t1, s8\n    SHADOW_STORE 0xFF, t2, s1\n",
                      "halfword store merged as a byte in the shadow", None),
    "scrub_drain": ("    slli    a4, t5, 16\n", "    slli    a4, t5, 8\n", "upper half expected in the middle lanes",
                    None),
    "window_held": ("    li      t1, 0x1F2E3D4C\n", "    li      t1, 0x1F2E3D4D\n", "another first window word expected",
                    1),
}


def planted_program(args, tally, name, *extra):
    old, new, what, code = PLANTS[name]

    def rejects(folder, elf):
        failures = program_failures(folder)
        return failures if code is None or failures == [f"TOHOST failure code {code}"] else []

    planted_run(args, tally, name, f"{name.replace('_', '-')}-planted", args.source, old, new, what, rejects, *extra)


def program(args, tally):
    name = os.path.basename(args.elf)[:-4].replace("rework_", "")
    extra = [f"+load={args.load}"] if args.load else []
    for label, latency in PROGRAM_SEEDS:
        seed = f"{name.replace('_', '-')}-{label}"
        folder = os.path.join(args.out, seed)
        tally(seed, run_checked(args, args.elf, folder, seed, latency, *extra), f"AXI latency {latency}")

    planted_program(args, tally, name, *extra)


# SUB-WORD DRAINS ON THE DTCM PORT

def dtcm_stores(events):
    """Word index and sub-word flag of every committed DTCM store, in commit order"""
    stores = []
    for e in events:
        if e["kind"] == "commit" and "strb" in e:
            address = int(e["addr"], 16)
            if DTCM_BASE <= address < DTCM_BASE + TCM_BYTES:
                stores.append(((address - DTCM_BASE) >> 2, int(e["strb"], 16) != STROBE_WORD, e["cycle"]))
    return stores


def port_accesses(folder):
    """DTCM core port accesses as (cycle, read or write, word)"""
    return [(int(parts[0]), parts[3], int(parts[4])) for parts in read_tcm(folder)
            if parts[1] == "d" and parts[2] == "core"]


def drain_problems(folder, stores):
    """Core writes follow the stores in order, and a sub-word write comes two cycles after its read. Also the
    number of sub-word drains, and of those whose word is read in their merge cycle or right after their write."""
    accesses = port_accesses(folder)
    reads = {(cycle, word) for cycle, kind, word in accesses if kind == "r"}
    writes = [(cycle, word) for cycle, kind, word in accesses if kind == "w"]
    write_cycles = {cycle for cycle, _ in writes}
    problems = []
    if len(writes) != len(stores):
        problems.append(f"{len(writes)} core writes on the DTCM port, {len(stores)} DTCM stores committed")
    merged = 0
    for index, ((cycle, word), (store_word, subword, commit)) in enumerate(zip(writes, stores)):
        if word != store_word:
            problems.append(f"write {index + 1} at edge {cycle} is to word {word}, the store committed at edge "
                            f"{commit} is to word {store_word}")
            break
        if cycle <= commit:
            problems.append(f"store committed at edge {commit} written at edge {cycle}, before it could drain")
        if not subword:
            continue
        merged += 1
        if (cycle - 2, word) not in reads:
            problems.append(f"sub-word write of word {word} at edge {cycle} has no read of it at edge {cycle - 2}")
        if cycle - 1 in write_cycles:
            problems.append(f"a core write at edge {cycle - 1}, the merge cycle of word {word}")
    merges = {(cycle, word) for (cycle, word), (_, subword, _) in zip(writes, stores) if subword}
    beside = sum(1 for cycle, word in merges if (cycle - 1, word) in reads or (cycle + 1, word) in reads)
    return problems, merged, beside


def drains(args, tally):
    seed = "subword-drain-trace"
    folder = os.path.join(args.out, seed)
    problems = run_checked(args, args.elf, folder, seed, "0:6", "+tcm_trace")
    stores = dtcm_stores(events_of(folder)) if os.path.isfile(os.path.join(folder, "tcm.log")) else []
    found, merged, beside = drain_problems(folder, stores) if stores else (["no DTCM store or no port trace"], 0, 0)
    if merged < 1000 or beside < 50:
        found.append(f"{merged} sub-word drains, {beside} of them with a read of the word beside the merge, "
                     f"expected at least 1000 and 50")
    tally("drain-order", problems + found, f"{len(stores)} DTCM stores, {merged} sub-word drains, {beside} of them "
          f"with a read of the word in the merge cycle or right after the write")

    # PLANTED CONTROLS
    # A write half moved one cycle later stands for a drain that writes
    # three cycles after its read, and two swapped writes for a drain out of
    # program order.
    def edit_copy(name, edit):
        control(args, tally, name, folder, edit, lambda copy: drain_problems(copy, stores)[0], log="tcm.log")

    core_writes = [i for i, line in enumerate(read_lines(folder, "tcm.log")) if line.split()[1:4] == ["d", "core", "w"]]
    subword_lines = [i for i, store in zip(core_writes, stores) if store[1]]

    def late_write(lines):
        at = subword_lines[len(subword_lines) // 2]
        cycle = int(lines[at].split()[0])
        lines[at] = lines[at].replace(f"{cycle} ", f"{cycle + 1} ", 1)
        return lines, f"write half at edge {cycle} moved to {cycle + 1}"

    def swapped(lines):
        pairs = [(a, b) for a, b in zip(core_writes, core_writes[1:]) if lines[a].split()[4] != lines[b].split()[4]]
        a, b = pairs[len(pairs) // 2]
        words = lines[a].split()[4], lines[b].split()[4]
        lines[a] = lines[a].rsplit(" ", 1)[0] + f" {words[1]}\n"
        lines[b] = lines[b].rsplit(" ", 1)[0] + f" {words[0]}\n"
        return lines, f"writes of words {words[0]} and {words[1]} swapped"

    if subword_lines:
        edit_copy("late-write-half", late_write)
        edit_copy("drain-order", swapped)


# REGISTER FILE CORRECTIONS

# <case>, upsets as (register, bit), registers reported, and cycles from the
# report to the reader's commit. The reader reports one cycle after its first
# cycle in D, which is three cycles plus its stall before its commit when W
# does not hold.
REGFILE_CASES = (
    ("two_readers", ((18, 5),), (18,), 2),
    ("both_ports", ((19, 31),), (19,), 2),
    ("two_words", ((20, 0), (21, 36)), (20, 21), 2),
    ("load_use", ((22, 12),), (22,), 3),
    ("multiply", ((23, 38),), (23,), 4),
    ("divide", ((25, 20),), (25,), 35),
    ("forwarded", ((24, 33),), (24,), 2),
)


def regfile_expectations(events, label):
    commits = [e for e in events if e["kind"] == "commit"]
    index = {int(e["pc"], 16): i for i, e in enumerate(commits)}
    upsets, expected = [], []
    for name, flips, registers, lead in REGFILE_CASES:
        arm, read = index[label[name + "_arm"]], index[label[name + "_read"]]
        upsets += [(commits[arm]["cycle"], REGFILE.format(register), "-", bit) for register, bit in flips]
        expected += [(commits[read]["cycle"] - lead, register, name) for register in registers]
    return upsets, expected


def report_problems(events, expected):
    reports = sorted((e["cycle"], int(e["addr"], 16)) for e in events if e["kind"] == "error"
                     and int(e["unit"]) == UNIT_DECODE and int(e["class"]) == CORRECTED)
    others = [e["text"] for e in events if e["kind"] == "error"
              and (int(e["unit"]) != UNIT_DECODE or int(e["class"]) != CORRECTED)]
    problems = [f"unexpected report: {text}" for text in others]
    for cycle, register, name in expected:
        found = [at for at, reported in reports if reported == register]
        if found != [cycle]:
            problems.append(f"{name}: x{register} reported at edges {found}, expected once at edge {cycle}")
    listed = {register for _, register, _ in expected}
    problems += [f"report of x{register} at edge {at} has no upset" for at, register in reports
                 if register not in listed]
    return problems


def regfile(args, tally):
    label = symbols(args.nm, args.elf)
    seed = "regfile-reads"
    golden = os.path.join(args.out, "fault_free")
    problems = run_checked(args, args.elf, golden, seed, "0:6")
    if problems:
        return tally("regfile-reads", problems, "fault-free run failed, no upset run")
    events = events_of(golden)
    upsets, expected = regfile_expectations(events, label)

    folder = os.path.join(args.out, "upsets")
    status = harness(args, folder, None, upsets=upsets, seed=seed, latency="0:6").status
    seen = events_of(folder)
    applied = sum(1 for e in seen if e["kind"] == "inject")
    if status != 0 or not ended_with_pass(folder):
        problems.append(f"upset run failed (status {status}), see {folder}")
    if applied != len(upsets):
        problems.append(f"{applied} upsets applied of {len(upsets)}")
    if read_lines(folder, "commits.log") != read_lines(golden, "commits.log"):
        problems.append("the commit trace differs from the fault-free run")
    problems += report_problems(seen, expected)
    tally("regfile-reads", problems, f"{len(upsets)} single-bit upsets in {len(REGFILE_CASES)} cases, "
          f"{len(expected)} reports expected")

    # PLANTED CONTROLS
    # A report one edge late stands for a report two cycles after the read,
    # and a second report of the marked word for a write-back that reports.
    def edited(name, edit):
        control(args, tally, name, folder, edit, lambda copy: report_problems(events_of(copy), expected))

    def late(lines):
        at = next(i for i, line in enumerate(lines) if " error unit=1 " in line)
        cycle = int(lines[at].split()[0])
        lines[at] = lines[at].replace(f"{cycle} ", f"{cycle + 1} ", 1)
        return lines, f"report at edge {cycle} moved to {cycle + 1}"

    def again(lines):
        at = next(i for i, line in enumerate(lines) if " error unit=1 " in line and "addr=0x00000015" in line)
        cycle = int(lines[at].split()[0])
        lines.insert(at + 1, lines[at].replace(f"{cycle} ", f"{cycle + 1} ", 1))
        return lines, f"x21 reported again at edge {cycle + 1}"

    edited("late-report", late)
    edited("marked-word-reported", again)


# ROLLBACK DURING DRAINS

# Iterations of rollback_drain.S whose load is made uncorrectable, one run each
POISONED = range(2, 22)


def kept_dtcm_stores(events):
    """DTCM stores of the stream left after every rollback, as dtcm_stores gives them"""
    stores = []
    for commit in checks.Run(events).commits():
        if commit["store"] and DTCM_BASE <= commit["store"][0] < DTCM_BASE + TCM_BYTES:
            stores.append(((commit["store"][0] - DTCM_BASE) >> 2, commit["store"][2] < 4, commit["cycle"]))
    return stores


def drain_phase(folder, stores, edge):
    """Cycle of the sub-word drain read that the edge falls on or after, within its read, merge and write"""
    writes = [(cycle, word) for cycle, kind, word in port_accesses(folder) if kind == "w"]
    for (cycle, _), (_, subword, _) in zip(writes, stores):
        if subword and cycle - 2 <= edge <= cycle:
            return edge - (cycle - 2)
    return None


def rollback(args, tally):
    label = symbols(args.nm, args.elf)
    seed = "rollback-drain"
    golden = os.path.join(args.out, "fault_free")
    problems = run_checked(args, args.elf, golden, seed, "0:6", "+tcm_trace")
    if problems:
        return tally("rollback-drain", problems, "fault-free run failed, no upset run")
    loads = [e["cycle"] for e in events_of(golden) if e["kind"] == "commit"
             and int(e["pc"], 16) == label["poison_load"]]
    reads = {word: cycle for cycle, kind, word in port_accesses(golden) if kind == "r"}

    phases = {}
    for iteration in POISONED:
        name = f"rollback-drain-{iteration}"
        folder = os.path.join(args.out, name)
        word = (label["poison"] + 4 * iteration - DTCM_BASE) >> 2

        # The word is bad from just before the load reads it on the port
        # until just after the load reaches W, so the replay finds it clean,
        # as after an upset of the read data.
        upsets = double(reads[word] - 3, dtcm_path(word)) + double(loads[iteration] + 1, dtcm_path(word))
        harness(args, folder, None, "+tcm_trace", upsets=upsets, seed=seed, latency="0:6")
        result = checks.check(folder, args.elf, spike=True, model=os.environ.get("GS_REF_MODEL"))
        problems = list(result["problems"])
        if result["rollbacks"] != 1:
            problems.append(f"{result['rollbacks']} rollbacks, expected one")
        events = events_of(folder)
        stores = kept_dtcm_stores(events)
        problems += drain_problems(folder, stores)[0]
        edges = [e["cycle"] for e in events if e["kind"] == "rollback"]
        phase = drain_phase(folder, stores, edges[0]) if edges else None
        phases.setdefault(phase, []).append(iteration)
        where = "outside every drain" if phase is None else \
            f"in the {('read', 'merge', 'write')[phase]} cycle of a drain"
        tally(name, problems, f"rollback at edge {edges[0] if edges else None} {where}")

    missing = [phase for phase in range(3) if phase not in phases]
    tally("rollback-drain-phases", [f"no rollback in the {('read', 'merge', 'write')[phase]} cycle of a drain"
                                    for phase in missing],
          ", ".join(f"{('read', 'merge', 'write')[phase] if phase is not None else 'outside'}: iterations "
                    f"{phases[phase]}" for phase in sorted(phases, key=lambda phase: -1 if phase is None else phase)))


# SCRUBBER WALK OVER THE DRAINS

SCRUB_MEETINGS = 30    # walk reads of a word with a drain of it within two cycles
SCRUB_UPSETS = 6
CHASE_FIRST = 1024     # first word of the chase in scrub_drain.S


def scrub_meetings(folder):
    accesses = port_accesses(folder)
    core = {}
    for cycle, _, word in accesses:
        core.setdefault(word, []).append(cycle)
    walk = [(int(parts[0]), int(parts[4])) for parts in read_tcm(folder) if parts[1:4] == ["d", "scrub", "r"]]
    return [(cycle, word) for cycle, word in walk if any(abs(at - cycle) <= 2 for at in core.get(word, []))]


def walk_upset_problems(folder, word):
    """Reports of a word upset ahead of the walk, and no walk write-back of it after the drain"""
    reports = [(int(e["unit"]), int(e["class"]), int(e["addr"], 16)) for e in events_of(folder) if e["kind"] == "error"]

    # A drain that reads the word before the walk slot reports it as well
    walk = (UNIT_SCRUBBER, CORRECTED, DTCM_BASE + 4 * word)
    drain = (UNIT_LSU, CORRECTED, DTCM_BASE + 4 * word)
    problems = []
    if reports.count(walk) != 1 or reports.count(drain) > 1 or set(reports) - {walk, drain}:
        problems.append(f"reports {reports}, expected one corrected report of the word from the walk "
                        f"and at most one from the load-store unit")
    walk_writes = [int(parts[0]) for parts in read_tcm(folder)
                   if parts[1:4] == ["d", "scrub", "w"] and int(parts[4]) == word]
    if walk_writes:
        problems.append(f"walk write-back of the word at edge {walk_writes[0]}, after a drain wrote it")
    return problems


def scrub(args, tally):
    seed = "scrub-drain"
    golden = os.path.join(args.out, "fault_free")
    problems = run_checked(args, args.elf, golden, seed, "0:6", "+tcm_trace")
    meetings = scrub_meetings(golden) if not problems else []
    stores = dtcm_stores(events_of(golden)) if not problems else []
    problems += drain_problems(golden, stores)[0] if stores else []
    if len(meetings) < SCRUB_MEETINGS:
        problems.append(f"{len(meetings)} walk reads meet a drain of their word, expected {SCRUB_MEETINGS}")
    tally("scrub-drain", problems, f"{len(meetings)} walk reads within two cycles of a drain access to the word")
    if len(meetings) < SCRUB_UPSETS:
        return

    # SINGLE-BIT ERRORS FOUND BY THE WALK
    # The upset goes in the cycle before the walk reads its word, and the
    # chase writes the word before the walk slot that would write it back.
    # The write-back must then be dropped, or the program later reads old data.
    # Each upset gets a run of its own, because its write-back slot delays the
    # rest of the walk by one window and the chase would lose it.
    writes = {}
    for cycle, kind, word in port_accesses(golden):
        if kind == "w":
            writes.setdefault(word, []).append(cycle)
    stale = [(cycle, word) for cycle, word in meetings if word >= CHASE_FIRST
             and any(cycle < at < cycle + 16 for at in writes.get(word, []))]
    chosen = stale[::max(1, len(stale) // SCRUB_UPSETS)][:SCRUB_UPSETS]
    if len(chosen) < SCRUB_UPSETS:
        tally("scrub-drain-upsets", [f"{len(chosen)} walk reads followed by a drain write before the next slot, "
                                     f"expected {SCRUB_UPSETS}"], "no upset run")
    for index, (cycle, word) in enumerate(chosen):
        name = f"scrub-drain-word-{word}"
        folder = os.path.join(args.out, name)
        upset = (cycle - 1, dtcm_path(word), "-", (5 * index + 1) % 39)
        problems = run_checked(args, args.elf, folder, seed, "0:6", "+tcm_trace", upsets=[upset])
        problems += walk_upset_problems(folder, word) if os.path.isfile(os.path.join(folder, "tcm.log")) else []
        tally(name, problems, f"upset at edge {cycle - 1}, walk read at edge {cycle}, drain write at edge "
              f"{min(at for at in writes[word] if at > cycle)}")

    # PLANTED CONTROLS
    # A walk write-back added after the drain stands for one that was not
    # dropped, and the walk moved two windows later for a chase that lost it.
    if chosen:
        cycle, word = chosen[0]
        def performed(lines):
            return sorted(lines + [f"{cycle + 16} d scrub w {word}\n"], key=lambda line: int(line.split()[0])), \
                f"walk write-back of word {word} added at edge {cycle + 16}"

        control(args, tally, "performed-write-back", os.path.join(args.out, f"scrub-drain-word-{word}"), performed,
                lambda copy: walk_upset_problems(copy, word), log="tcm.log")

    def later_walk(lines):
        parts = [line.split() for line in lines]
        return [" ".join([str(int(part[0]) + 32)] + part[1:] if part[1:3] == ["d", "scrub"] else part) + "\n"
                for part in parts], "walk reads moved two windows later"

    def too_few(copy):
        found = scrub_meetings(copy)
        return [f"{len(found)} meetings"] if len(found) < SCRUB_MEETINGS else []

    control(args, tally, "lost-walk", golden, later_walk, too_few, log="tcm.log")
    planted_program(args, tally, "scrub_drain")


# LOAD-USE DISTANCE

# With no other stall a consumer right behind its DTCM load commits two
# cycles after it, and one further back commits one cycle after the
# instruction before it. A divide adds the rest of its time in X.
# A planted copy names the pair whose timing it breaks, or none when the
# program's own check must fail.
LOAD_USE_PLANTS = (
    ("expected", "    EXPECT  a3, (WORD_DTCM + TARGET) & MASK\n", "    EXPECT  a3, (WORD_DTCM + TARGET + 1) & MASK\n",
     None, "sum of two loads expected one higher"),
    ("spacing", "    lw      a2, 12(s0)\n    addi    s3, s3, 1\nlu_use_two_spaced_2:",
     "    lw      a2, 12(s0)\n    mul     a1, a1, s8\nlu_use_two_spaced_2:",
     "two_spaced", "filler of a marked pair replaced by a multiply by one that the consumer reads"),
)
LOAD_USE_SEEDS = PROGRAM_SEEDS + (("held", "30:40"),)
# Upset runs as (name, register, arm label, reader label). Two bad bits in the
# base of a load or in the other operand of its consumer roll back. Two bad
# bits in the old word of a register that a load is about to write must not,
# because its consumers take the loaded value.
ROLLBACK_CASES = (("base", 22, "rb_base_arm", "rb_base_load"), ("operand", 23, "rb_operand_arm", "rb_operand_use"),
                  ("marked", 11, "rb_marked_arm", None))


def marked_pairs(label):
    """(name, load, consumer, distance) of every lu_use_<name>_<distance> label"""
    pairs = []
    for symbol, use in label.items():
        match = re.fullmatch(r"lu_use_(\w+)_(\d)", symbol)
        if match:
            pairs.append((match[1], label.get("lu_load_" + match[1]), use, int(match[2])))
    return pairs


def pair_problems(events, pairs):
    commits = [e for e in events if e["kind"] == "commit"]
    where = {}
    for index, commit in enumerate(commits):
        where.setdefault(int(commit["pc"], 16), []).append(index)
    problems = []
    for name, load, use, distance in pairs:
        found = where.get(use, [])
        if len(found) != 1:
            problems.append(f"pair {name}: consumer committed {len(found)} times, expected once")
            continue
        index = found[0]
        if load is None or index < distance or int(commits[index - distance]["pc"], 16) != load:
            problems.append(f"pair {name}: the commit {distance} before the consumer is not its load")
            continue
        expected = 2 if distance == 1 else 1
        if is_divide(int(commits[index]["instr"], 16)):
            expected += DIVIDE_CYCLES - 1
        gap = commits[index]["cycle"] - commits[index - 1]["cycle"]
        if gap != expected:
            problems.append(f"pair {name}: consumer at edge {commits[index]['cycle']} commits {gap} cycles after "
                            f"{'its load' if distance == 1 else 'the instruction before it'}, expected {expected}")
    return problems


def waited(events, label):
    """Holder labels whose instruction committed two or more cycles after the one before it"""
    holders = {pc: name for name, pc in label.items() if name.startswith("wh_")}
    commits = [e for e in events if e["kind"] == "commit"]
    return {holders[int(now["pc"], 16)] for before, now in zip(commits, commits[1:])
            if int(now["pc"], 16) in holders and now["cycle"] - before["cycle"] >= 2}


def interrupted(events, label, bodies):
    """Sweep bodies with a trap at their held instruction within two cycles of their load's commit"""
    met, loaded = set(), {}
    for e in events:
        for body in bodies:
            if e["kind"] == "commit" and int(e["pc"], 16) == label[f"lu_irq_{body}_load"]:
                loaded[body] = e["cycle"]
            if e["kind"] == "trap" and int(e["epc"], 16) == label.get(f"lu_irq_{body}_held") and body in loaded \
                    and e["cycle"] - loaded[body] <= 2:
                met.add(body)
    return met


def load_use_rollback(args, tally, label, golden, name, register, arm, reader):
    commits = [e for e in events_of(golden) if e["kind"] == "commit"]
    at = next(e["cycle"] for e in commits if int(e["pc"], 16) == label[arm])
    folder = os.path.join(args.out, "rollback_" + name)
    harness(args, folder, None, upsets=double(at, REGFILE.format(register)), seed=os.path.basename(golden),
            latency="0:6")
    result = checks.check(folder, args.elf, spike=True, model=os.environ.get("GS_REF_MODEL"))
    problems = list(result["problems"])
    if result["rollbacks"] != (reader is not None):
        problems.append(f"{result['rollbacks']} rollbacks, expected {int(reader is not None)}")
    if reader is None and read_lines(folder, "commits.log") != read_lines(golden, "commits.log"):
        problems.append("the commit trace differs from the fault-free run")

    # The reader of the bad word is in W at the rollback, the consumer behind it
    events = events_of(folder)
    edge = next((e["cycle"] for e in events if e["kind"] == "rollback"), None)
    last = [int(e["pc"], 16) for e in events if e["kind"] == "commit" and edge is not None and e["cycle"] <= edge]
    if reader and last and not label[arm] <= last[-1] < label[reader]:
        problems.append(f"last commit before the rollback at 0x{last[-1]:08x}, expected between {arm} and {reader}")
    tally(f"load-use-rollback-{name}", problems,
          f"x{register} upset at edge {at}, " + (f"rollback at edge {edge}" if edge else "no rollback"))


def load_use(args, tally):
    label = symbols(args.nm, args.elf)
    pairs = marked_pairs(label)
    holders = {name for name in label if name.startswith("wh_")}
    bodies = {name[7:-5] for name in label if re.fullmatch(r"lu_irq_\w+_load", name)}
    seen, trapped = set(), set()
    for seed_label, latency in LOAD_USE_SEEDS:
        seed = f"load-use-{seed_label}"
        folder = os.path.join(args.out, seed)
        problems = run_checked(args, args.elf, folder, seed, latency)
        events = events_of(folder) if os.path.isfile(os.path.join(folder, "events.log")) else []
        problems += pair_problems(events, pairs) if pairs else ["no marked pair in the program"]
        held = waited(events, label)
        seen |= held
        trapped |= interrupted(events, label, bodies)
        tally(seed, problems, f"AXI latency {latency}, {len(pairs)} marked pairs, {len(held)} held cases waited")
    tally("load-use-holds", [f"{name} never waited" for name in sorted(holders - seen)]
          + ([] if holders else ["no held case labelled"]),
          f"{len(seen & holders)} of {len(holders)} held cases waited in at least one run")
    tally("load-use-interrupts", [f"no interrupt with the consumer of {body} in X" for body in sorted(bodies - trapped)]
          + ([] if bodies else ["no sweep body labelled"]),
          f"interrupts with the consumer in X in {sorted(trapped)}")

    golden = os.path.join(args.out, "load-use-short")
    for case in ROLLBACK_CASES:
        load_use_rollback(args, tally, label, golden, *case)

    # PLANTED COPIES
    # A retimed copy must still pass its own checks, so that only the cycle check can catch it
    for name, old, new, pair, what in LOAD_USE_PLANTS:
        def rejects(folder, elf, pair=pair):
            if pair is None:
                return program_failures(folder)
            if not ended_with_pass(folder):
                return []
            return [problem for problem in pair_problems(events_of(folder), marked_pairs(symbols(args.nm, elf)))
                    if problem.startswith(f"pair {pair}:")]

        planted_run(args, tally, name, f"load-use-planted-{name}", args.source, old, new, what, rejects)
