#!/usr/bin/env python3

import argparse
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import compare_commits as checks  # noqa: E402
from campaign import DTCM_BASE, JOURNAL, REGFILE, RESET_PC, TOHOST  # noqa: E402
from campaign import dtcm_path, events_of, harness, injection, text_of  # noqa: E402

BANK = "gs_subsystem.u_core.u_checkpoint.bank_q[{}][{}]"
T1, S2, S4, S5, S6, S8, S9 = 6, 18, 20, 21, 22, 24, 25  # registers of the rollback program
DEVICE_MASK = 0x30  # address bits 4 and 5, which keep a corrupted base in the device region
UNIT_CHECKPOINT, ERR_FATAL = 5, 2
FATAL_BOUND = 1 + 64 + 1  # the checkpoint specification's bound from the upset to fatal_o
LOAD_FAULT = 5
IRQ_SET = 0x80000008
FIRST_DELAY, SECTIONS = 8, 48  # the interrupt program requests its line with delay FIRST_DELAY + section
UPSET_AFTER_REQUEST = 12
ENTRY_EDGES = 2  # a line driven after edge e is high in cycle e + 1, trap in cycle e + 2
IRQ_OFFSETS = (0, 1, 2, 3, 8, 16, 24, 31, 32, 33, 34, 35)


def symbols(elf):
    output = subprocess.run([os.environ.get("RV_PREFIX", "riscv64-unknown-elf-") + "nm", elf],
                            capture_output=True, text=True, check=True).stdout
    return {parts[2]: int(parts[0], 16) for parts in map(str.split, output.splitlines()) if len(parts) == 3}


def double(cycle, path, bits=(3, 17)):
    return [(cycle, path, "-", bit) for bit in bits]


def rollback_at(lines):
    return next(i for i, line in enumerate(lines) if " rollback " in line)


def retarget(lines, at, pc):
    target = lines[at].split("pc=")[1].split()[0]
    lines[at] = lines[at].replace(f"pc={target}", pc)


def edit_replay_data(lines):
    """register value of the first commit after the rollback"""
    at = next(i for i in range(rollback_at(lines), len(lines)) if " commit " in lines[i] and " rd=" in lines[i])
    data = lines[at].split(" data=")[1].split()[0]
    lines[at] = lines[at].replace(f" data={data}", f" data=0x{int(data, 16) ^ 0x100:08x}")


def edit_rollback_pc(lines):
    """rollback PC moved to the commit before the true target"""
    at = rollback_at(lines)
    target = lines[at].split("pc=")[1].split()[0]
    commits = [line for line in lines[:at] if " commit " in line]
    index = max(i for i, line in enumerate(commits) if f" pc={target} " in line)
    retarget(lines, at, "pc=" + commits[index - 1].split("pc=")[1].split()[0])


def edit_interrupt_late(lines):
    """first interrupt trap after the rollback moved behind the commit that follows it"""
    trap = next(i for i in range(rollback_at(lines), len(lines)) if " trap " in lines[i] and "interrupt=1" in lines[i])
    lines.insert(next(i for i in range(trap, len(lines)) if " commit " in lines[i]), lines.pop(trap))


def edit_rollback_dropped(lines):
    """rollback removed, so the discarded interval stays in the stream"""
    del lines[rollback_at(lines)]


def edit_refetch_pc(lines):
    """rollback PC set to the last commit before it, while the replay starts at the true target"""
    at = rollback_at(lines)
    retarget(lines, at, "pc=" + next(line for line in reversed(lines[:at]) if " commit " in line).split("pc=")[1].split()[0])


def latest_boundary(load_pc):
    """DTCM rollback moved to the boundary just before its load, as when the interval had just opened"""
    def edit(lines):
        at = rollback_at(lines)
        retarget(lines, at, f"pc=0x{load_pc:08x}")
        load = next(i for i in range(at, len(lines)) if f" commit pc=0x{load_pc:08x} " in lines[i])
        lines[at + 1:load] = [line for line in lines[at + 1:load] if " commit " not in line]
    edit.__name__ = "latest_boundary"
    return edit


def load_fault_in_replay(load_pc, address):
    """first replayed commit of a load turned into a load access fault"""
    def edit(lines):
        load = next(i for i in range(rollback_at(lines), len(lines)) if f" commit pc=0x{load_pc:08x} " in lines[i])
        lines[load] = f"{lines[load].split()[0]} trap interrupt=0 cause=0x{LOAD_FAULT:08x} epc=0x{load_pc:08x} " \
            f"tval=0x{address:08x}"
    edit.__name__ = "load_fault_on_clean_word"
    return edit


def edit_fault_address(lines):
    """mtval of the first load access fault moved to the next word"""
    at = next(i for i, line in enumerate(lines) if " trap " in line and " cause=0x00000005 " in line)
    tval = lines[at].split("tval=")[1].split()[0]
    lines[at] = lines[at].replace(f"tval={tval}", f"tval=0x{int(tval, 16) + 4:08x}")


def device_read_lines(lines):
    """line numbers of the AR and R handshakes of the last device read"""
    requests, pairs = [], []
    for i, line in enumerate(lines):
        if " axi ch=ar " in line:
            requests.append(i)
        elif " axi ch=r " in line and requests:
            request = requests.pop(0)
            if int(lines[request].split("addr=")[1].split()[0], 16) >= TOHOST:
                pairs.append((request, i))
    return pairs[-1]


def edit_device_value(lines):
    """one bit of the last device read beat flipped"""
    at = device_read_lines(lines)[1]
    data = lines[at].split(" data=")[1].split()[0]
    lines[at] = lines[at].replace(f" data={data}", f" data=0x{int(data, 16) ^ 0x100:08x}")


def edit_device_read_twice(lines):
    """last device read made a second time on AXI"""
    request, response = device_read_lines(lines)
    lines.insert(response + 1, lines[response])
    lines.insert(request + 1, lines[request])


def upset_before_reader(events, reader_pc, register, offset):
    """double-bit error of a register at the third older commit of its reader plus offset"""
    commits = [e for e in events if e["kind"] == "commit"]
    reader = next(i for i, e in enumerate(commits) if int(e["pc"], 16) == reader_pc)
    cycle = commits[reader - 3]["cycle"] + offset

    def edit(lines):
        at = next(i for i, line in enumerate(lines) if line.split()[0].isdigit() and int(line.split()[0]) > cycle)
        for bit in (3, 17):
            lines.insert(at, f"{cycle} inject path={REGFILE.format(register)} replica=- bit={bit}")
    edit.__name__ = f"upset_x{register}_{'minus' if offset < 0 else 'plus'}{abs(offset)}"
    return edit, cycle


def successor_misses(events):
    """Commit pairs without a trap between whose second PC is not the successor of the first"""
    registers, before, previous, misses, count = [0] * 32, None, None, [], 0
    for event in events:
        if event["kind"] == "trap":
            previous = None
        if event["kind"] == "devret" and int(event["rd"]):
            registers[int(event["rd"])] = int(event["data"], 16)
        if event["kind"] != "commit":
            continue
        commit = {"pc": int(event["pc"], 16), "instr": int(event["instr"], 16)}
        if previous is not None:
            expected = checks.successor(previous, before)
            count += expected is not None
            if expected is not None and expected != commit["pc"]:
                misses.append(f"0x{previous['instr']:x} at 0x{previous['pc']:08x} gives 0x{expected:08x}, "
                              f"next commit at 0x{commit['pc']:08x}")
        before = list(registers)
        if "rd" in event and int(event["rd"]) and event.get("devload") != "1":
            registers[int(event["rd"])] = int(event["data"], 16)
        previous = commit
    return count, misses


def rollback_test(args):
    label = symbols(args.elf)
    spike_folder = os.path.join(args.out, "spike")
    if subprocess.run([checks.RUN_SPIKE, args.elf, spike_folder], capture_output=True).returncode != 0:
        print("FAIL rollback: Spike run failed")
        return 1
    spike = checks.spike_stream(os.path.join(spike_folder, "spike_commits.log"))
    failures, restore = 0, set()

    def run(folder, seed, latency, upsets=(), elf=None, max_cycles=100000):
        if os.path.isdir(folder):
            shutil.rmtree(folder)
        os.makedirs(folder)
        harness(args.harness, folder, elf or args.elf, seed, latency, max_cycles,
                *([injection(folder, upsets)] if upsets else []))
        return events_of(folder)

    def report(name, problems, detail):
        nonlocal failures
        failures += bool(problems)
        print(f"{'FAIL' if problems else 'PASS'} {name}: {detail}")
        for problem in problems[:4]:
            print(f"  {problem}")

    def model_problems(elf, events_path):
        return checks.run_model(args.model, elf, events_path)[1]

    def plain(seed, latency):
        events = run(os.path.join(args.out, seed, "fault_free"), seed, latency)
        if not any(e["kind"] == "end" and e["status"] == "pass" for e in events):
            raise RuntimeError(f"fault-free run of seed {seed} does not pass")
        return events

    def commit_cycle(events, pc):
        return next(e["cycle"] for e in events if e["kind"] == "commit" and int(e["pc"], 16) == pc)

    def case(name, seed, latency, upsets, extra=None):
        folder = os.path.join(args.out, seed, name)
        events = run(folder, seed, latency, upsets)
        result = checks.check(folder, args.elf, spike=True, model=args.model)
        problems = result["problems"] + ([] if result["rollbacks"] else ["no rollback"]) + \
            (extra(events, result) if extra else [])
        restore.update(result["restore"])
        where = ", ".join(f"cycle {c} to {pc}" for c, pc in result["rollback_list"]) or "no rollback"
        report(name, problems, f"(seed {seed}) {where}")

    def never_on_axi(address):
        def check(events, result):
            bad = [e for e in events if e["kind"] == "axi" and e["ch"] in ("ar", "aw") and int(e["addr"], 16) == address]
            return [f"corrupted address 0x{address:08x} on AXI at cycle {bad[0]['cycle']}"] if bad else []
        return check

    def planted_copy(source, edit):
        folder = os.path.join(args.out, "planted", edit.__name__)
        os.makedirs(folder, exist_ok=True)
        lines = text_of(source, "events.log").splitlines()
        edit(lines)
        with open(os.path.join(folder, "events.log"), "w") as file:
            file.write("\n".join(lines) + "\n")
        return folder

    # REGISTER FILE OPERAND
    seed = "rollback-operand"
    events = plain(seed, "0:6")
    case("regfile_operand", seed, "0:6", double(commit_cycle(events, label["operand_use"]) - 4, REGFILE.format(S2)))

    # BEFORE THE FIRST CHECKPOINT COMMITS
    seed = "rollback-first-interval"
    events = plain(seed, "0:6")
    case("before_first_checkpoint", seed, "0:6", double(commit_cycle(events, label["early_use"]) - 4, REGFILE.format(T1)),
         lambda ev, res: [] if res["rollback_list"] and res["rollback_list"][0][1] == f"0x{RESET_PC:08x}"
         else ["rollback target is not the reset PC"])

    # DTCM LOAD DATA
    # The word is upset while the load reads it and restored after, so the
    # replayed load reads it clean, as after an upset of the read data.
    seed = "rollback-dtcm"
    events = plain(seed, "0:6")
    load = commit_cycle(events, label["dtcm_load"])
    dtcm_word = DTCM_BASE + 0x200
    path = dtcm_path(0x200 // 4)
    case("dtcm_load_data", seed, "0:6", double(load - 5, path) + double(load + 1, path))

    # PERSISTENT DTCM ERROR
    # The word stays bad, so the replayed load takes the load access fault.
    # The program has no trap handler, and the run ends in a fetch fault loop.
    persistent = os.path.join(args.out, seed, "dtcm_persistent")
    events = run(persistent, seed, "0:6", double(load - 5, path), max_cycles=load + 2000)
    at = next((i for i, e in enumerate(events) if e["kind"] == "rollback"), None)
    after = None if at is None else next((e for e in events[at:] if e["kind"] == "trap" or e["kind"] == "commit"
                                          and int(e["pc"], 16) == label["dtcm_load"]), None)
    problems = [] if after and after["kind"] == "trap" and int(after["cause"], 16) == LOAD_FAULT and \
        int(after["epc"], 16) == label["dtcm_load"] and int(after["tval"], 16) == dtcm_word else \
        [f"replayed load: expected a load access fault at 0x{label['dtcm_load']:08x} with mtval 0x{dtcm_word:08x}, "
         f"seen {after['text'] if after else 'nothing'}"]
    problems += model_problems(args.elf, os.path.join(persistent, "events.log"))
    run_events = checks.Run(events)
    problems += [p for p in [checks.spike_difference(run_events, persistent, args.elf,
                                                     len(run_events.commits()) + 200)] if p]
    report("dtcm_persistent", problems, f"(seed {seed}) load access fault after the rollback")

    # JOURNAL ENTRY
    seed = "rollback-journal"
    events = plain(seed, "0:6")
    case("journal_entry", seed, "0:6", double(commit_cycle(events, label["journal_zone"]) + 4, JOURNAL, (5, 40)))

    # CYCLE OF A CHECKPOINT COMMIT
    # The interval of the AXI store commits shortly before the store leaves on
    # AXI, so the upset is swept over the cycles before its write handshake.
    seed = "rollback-checkpoint-commit"
    events = plain(seed, "0:0")
    store = commit_cycle(events, label["ckpt_zone"] - 4)
    handshake = next(e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "aw" and e["cycle"] > store)
    for offset in range(8):
        case(f"checkpoint_commit_minus{offset}", seed, "0:0", double(handshake - offset, REGFILE.format(S4)))

    # BASE REGISTER OF A DEVICE LOAD AND STORE
    # A device load reads its base long before it issues from W, so the upset goes in early.
    seed = "rollback-device-base"
    events = plain(seed, "0:6")
    corrupted = never_on_axi((TOHOST ^ DEVICE_MASK) + 0x14)
    case("device_load_base", seed, "0:6",
         double(commit_cycle(events, label["dev_load_use"]) - 12, REGFILE.format(S5), (4, 5)), corrupted)
    case("device_store_base", seed, "0:6",
         double(commit_cycle(events, label["dev_store_use"]) - 4, REGFILE.format(S6), (4, 5)), corrupted)

    # DEVICE READ OUTSTANDING, STORE BUFFER FULL
    def outstanding(events, result):
        if not result["rollback_list"]:
            return []
        at = result["rollback_list"][0][0]
        reads = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "ar" and int(e["addr"], 16) >= TOHOST]
        answers = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "r"]
        if any(r < at and (all(not r <= a < at for a in answers) or any(a > at for a in answers)) for r in reads):
            return []
        return [f"no AXI device read outstanding at the rollback in cycle {at}"]

    seed = "rollback-device-outstanding"
    events = plain(seed, "30:40")
    case("device_read_outstanding", seed, "30:40", double(commit_cycle(events, label["dev_read"]) + 2,
                                                          REGFILE.format(S8)), outstanding)

    # PMP WRITE, THEN A ROLLBACK
    seed = "rollback-pmp"
    events = plain(seed, "0:6")
    pmp = commit_cycle(events, label["pmp_write"])
    case("pmp_then_regfile", seed, "0:6", double(pmp - 1, REGFILE.format(S9)))
    case("pmp_own_journal_entry", seed, "0:6", double(pmp - 1, JOURNAL, (7, 33)))

    # CHECKPOINT BANK, FATAL STOP
    # The safety manager stops the core once fatal_o rises, so the run ends in
    # the cycle watchdog. It passes when the report and fatal_o come within the
    # bound and every commit before the stop is one of Spike's.
    seed = "rollback-bank"
    events = plain(seed, "0:6")
    first = min(e["cycle"] for e in events if e["kind"] == "commit")
    latencies = []
    for bank, register, offset in ((0, 8, 10), (1, 9, 40), (0, 31, 70), (1, 0, 100), (1, 20, 130), (0, 18, 160)):
        cycle = first + offset
        events = run(os.path.join(args.out, seed, f"bank_{bank}_{register}"), seed, "0:6",
                     double(cycle, BANK.format(bank, register)), max_cycles=cycle + 2000)
        reports = [e["cycle"] - cycle for e in events if e["kind"] == "error" and int(e["unit"]) == UNIT_CHECKPOINT
                   and int(e["class"]) == ERR_FATAL and int(e["addr"], 16) == bank << 5 | register and e["cycle"] > cycle]
        rises = [e["cycle"] - cycle for e in events if e["kind"] == "fatal" and e["level"] == "1"]
        end = next((e["status"] for e in events if e["kind"] == "end"), "none")
        problems = [] if reports and reports[0] <= FATAL_BOUND else \
            [f"fatal report {reports[0]} cycles after the upset, bound {FATAL_BOUND}" if reports else
             f"no fatal report for bank {bank} register {register}"]
        latencies += reports[:1] if not problems else []
        if not rises or rises[0] > FATAL_BOUND:
            problems.append(f"fatal_o {'never rose' if not rises else f'rose {rises[0]} cycles after the upset'}, "
                            f"bound {FATAL_BOUND}")
        if end != "timeout":
            problems.append(f"run ended with {end}, expected the stop after fatal_o")
        commits = [c for c in checks.Run(events).commits() if not (c["store"] and c["store"][0] == TOHOST)]
        wrong = next((i for i, c in enumerate(commits)
                      if i >= len(spike) or checks.commit_key(c) != checks.commit_key(spike[i])), None)
        if wrong is not None:
            problems.append(f"commit {wrong} at 0x{commits[wrong]['pc']:08x} is not Spike's")
        report(f"bank_{bank}_{register}", problems, f"(seed {seed}) upset at cycle {cycle}, {len(commits)} commits "
               f"before the stop")
    if latencies:
        print(f"checkpoint bank fatal report latency: {min(latencies)} to {max(latencies)} cycles, bound {FATAL_BOUND}")

    # INTERRUPT DURING A ROLLBACK
    # The upset goes in at a fixed distance from the request of each section,
    # so the request delay alone moves the rise across the restore window.
    seed = "rollback-interrupt"
    irq_elf = args.irq_elf
    irq_plain = os.path.join(args.out, seed, "fault_free")
    events = run(irq_plain, seed, "0:0", elf=irq_elf)
    problems = model_problems(irq_elf, os.path.join(irq_plain, "events.log"))
    requests = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "aw" and int(e["addr"], 16) == IRQ_SET]
    if not any(e["kind"] == "end" and e["status"] == "pass" for e in events) or problems or len(requests) != SECTIONS:
        report("interrupt fault-free run", problems or ["run does not pass"], f"(seed {seed}) {len(requests)} requests")
        requests = []

    def irq_case(section):
        upset = requests[section] + UPSET_AFTER_REQUEST
        folder = os.path.join(args.out, seed, f"interrupt_section{section}")
        events = run(folder, seed, "0:0", double(upset, REGFILE.format(S2)), elf=irq_elf)
        result = checks.check(folder, irq_elf, spike=True, model=args.model)
        problems = list(result["problems"])
        rollbacks = [e for e in events if e["kind"] == "rollback"]
        if len(rollbacks) != 1:
            return folder, None, problems + [f"{len(rollbacks)} rollbacks, expected one"]
        at, target = rollbacks[0]["cycle"], int(rollbacks[0]["pc"], 16)
        rise = next((e["cycle"] for e in events if e["kind"] == "irq" and e["level"] == "1"
                     and e["cycle"] > requests[section]), None)
        trap = next((e for e in events if e["kind"] == "trap" and e["interrupt"] == "1" and rise is not None
                     and e["cycle"] >= rise), None)
        if trap is None:
            return folder, None, problems + ["no interrupt trap after the line rose"]
        first_commit = next((e["cycle"] for e in events if e["kind"] == "commit" and e["cycle"] > at), 0)
        if trap["cycle"] != rise + ENTRY_EDGES:
            problems.append(f"trap at cycle {trap['cycle']}, line driven after edge {rise}, expected "
                            f"{rise + ENTRY_EDGES}")
        if not at <= trap["cycle"] < first_commit:
            problems.append(f"trap at cycle {trap['cycle']} outside the restore window {at} to {first_commit}")
        if int(trap["epc"], 16) != target:
            problems.append(f"mepc {trap['epc']}, expected the rollback target 0x{target:08x}")
        return folder, trap["cycle"] - at, problems

    offsets, folder = [], None
    if requests:
        # The longest delay puts the rise after the replay, which gives the upset-to-rollback time
        probe = run(os.path.join(args.out, seed, "probe"), seed, "0:0",
                    double(requests[-1] + UPSET_AFTER_REQUEST, REGFILE.format(S2)), elf=irq_elf)
        rolled = next((e["cycle"] for e in probe if e["kind"] == "rollback"), None)
        if rolled is None:
            report("interrupt cases", ["the probe upset gives no rollback"], "")
        for wanted in IRQ_OFFSETS if rolled is not None else []:
            section = wanted + UPSET_AFTER_REQUEST + rolled - requests[-1] - UPSET_AFTER_REQUEST - ENTRY_EDGES - \
                FIRST_DELAY
            if not 0 <= section < SECTIONS:
                report(f"interrupt_offset{wanted}", [f"no section with delay {FIRST_DELAY + section}"], "")
                continue
            folder, offset, problems = irq_case(section)
            offsets.append(offset)
            report(f"interrupt_offset{wanted}", problems, f"(seed {seed}, delay {FIRST_DELAY + section}) trap "
                   f"{offset} cycles after the rollback" + ("" if offset == wanted else f", planned {wanted}"))

        # The model must reject a replay that no restore point explains
        for edit in (edit_replay_data, edit_rollback_pc) if folder else []:
            edited = planted_copy(folder, edit)
            found = model_problems(irq_elf, os.path.join(edited, "events.log"))
            report(f"model rejects {edit.__name__}", [] if any("rollback target" in p for p in found) else
                   ["the model does not report the rollback target"], (found or ["no problem found"])[0][:160])
    print(f"interrupt trap offsets from the rollback, cycles: {sorted(o for o in offsets if o is not None)}")

    # PLANTED FAULTS
    # Each edit of a copy of a passing run must fail the check it aims at.
    outstanding_run = os.path.join(args.out, "rollback-device-outstanding", "device_read_outstanding")
    spike_cases = [(edit, folder, irq_elf) for edit in (edit_replay_data, edit_interrupt_late, edit_rollback_dropped)
                   if offsets] + [(edit, outstanding_run, args.elf) for edit in (edit_device_value, edit_device_read_twice)]
    for edit, source, elf in spike_cases:
        result = checks.check(planted_copy(source, edit), elf, spike=True)
        problem = next((p for p in result["problems"] if p.startswith("Spike")), "no Spike difference")
        report(f"Spike on the edited stream rejects {edit.__name__}", [] if not result["spike"] else [problem],
               problem[:160])

    # A DTCM rollback reports the load address, not a PC, so the latest
    # restore point is found from the last commit and its successor.
    dtcm_run = os.path.join(args.out, "rollback-dtcm", "dtcm_load_data")
    edit = latest_boundary(label["dtcm_load"])
    result = checks.check(planted_copy(dtcm_run, edit), args.elf, spike=True)
    report("DTCM rollback to the boundary just before its load is accepted",
           result["problems"] or ([] if result["discarded"] == [0] else [f"discarded {result['discarded']}"]),
           (result["problems"] or [f"discarded {result['discarded']}"])[0][:160])
    for fault in (edit_refetch_pc, edit_replay_data):
        def both(lines, fault=fault):
            edit(lines)
            fault(lines)
        both.__name__ = f"latest_boundary_{fault.__name__}"
        result = checks.check(planted_copy(dtcm_run, both), args.elf, spike=True)
        report(f"check rejects {both.__name__}", [] if result["problems"] else ["no problem found"],
               (result["problems"] or ["no problem found"])[0][:160])

    # The load access fault is right only while the word is still bad
    for source, fault in ((dtcm_run, load_fault_in_replay(label["dtcm_load"], dtcm_word)),
                          (persistent, edit_fault_address)):
        copy = planted_copy(source, fault)
        found = model_problems(args.elf, os.path.join(copy, "events.log"))
        report(f"model rejects {fault.__name__}", [] if found else ["model passes"], (found or ["passes"])[0][:160])
    run_events = checks.Run(events_of(copy))
    problem = checks.spike_difference(run_events, copy, args.elf, len(run_events.commits()) + 200)
    report("Spike refuses a load access fault at another address", [] if problem and "GS_SPIKE FAIL" in problem
           else ["Spike follows it"], problem or "no Spike difference")

    for source in (os.path.join(args.out, "rollback-dtcm", "fault_free"), irq_plain):
        count, misses = successor_misses(events_of(source))
        report(f"successor PC of {count} commits in {source}", misses[:1] if count else ["no commit"],
               misses[0] if misses else f"{count} commits")

    raw = os.path.join(args.out, "planted", "raw_trace")
    status = subprocess.run([checks.RUN_SPIKE, args.elf, raw], capture_output=True, text=True,
                            env={**os.environ, "GS_SPIKE_EVENTS": os.path.join(outstanding_run, "events.log")})
    refusal = next((line.strip() for line in text_of(raw, "spike.out").splitlines() if "has a rollback" in line), "")
    report("Spike refuses a trace with a rollback", [] if status.returncode and refusal else ["Spike follows it"],
           refusal)

    # A reader must roll back when its third older commit follows the upset,
    # and may commit when it does not. The later compressed reader of s2 then
    # holds the error.
    source = os.path.join(args.out, "rollback-operand", "fault_free")
    for offset in (-1, 0):
        edit, cycle = upset_before_reader(events_of(source), label["operand_use"], S2, offset)
        folder = planted_copy(source, edit)
        result = subprocess.run([args.model, args.elf, "--events", os.path.join(folder, "events.log"), "--quiet"],
                                capture_output=True, text=True)
        missed = [line for line in result.stdout.splitlines() if "rollback before" in line]
        at_reader = any(f"before 0x{label['operand_use']:08x} reads x{S2}," in line for line in missed)
        caught = result.returncode != 0 and (at_reader if offset < 0 else not at_reader and bool(missed))
        report(f"model with x{S2} upset after edge {cycle} ({edit.__name__})", [] if caught else ["not caught"],
               missed[0] if missed else "no missed rollback reported")

    print(f"rollback to first commit, cycles: {sorted(restore)}")
    if len(restore) != 1:
        report("restore time", ["restore time is not one value"], "")
    print(f"test-top-rollback: {failures} failed")
    return 0 if failures == 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Directed double-bit errors that must roll back and match Spike.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--irq-elf", required=True, help="program for the interrupt during a restore")
    parser.add_argument("--model", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    return rollback_test(args)


if __name__ == "__main__":
    sys.exit(main())
