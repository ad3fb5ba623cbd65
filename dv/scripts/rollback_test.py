#!/usr/bin/env python3

import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import rollback_check  # noqa: E402

REGFILE = "gs_subsystem.u_core.u_regfile.word_q[{}]"
DTCM = "gs_subsystem.u_dtcm.g_bank[{}].u_ram.mem[{}]"
JOURNAL = "gs_subsystem.u_core.u_checkpoint.journal_q[*]"
BANK = "gs_subsystem.u_core.u_checkpoint.bank_q[{}][{}]"
DTCM_BASE = 0x20000000
TOHOST = 0x80000000
UNIT_CHECKPOINT = 5
ERR_FATAL = 2
FATAL_BOUND = 64
LOAD_FAULT = 5

# Registers of the directed program
T1, S2, S4, S5, S6, S8, S9 = 6, 18, 20, 21, 22, 24, 25
DEVICE_MASK = 0x30  # address bits 4 and 5, which keep the base in the device region

# Interrupt program: IRQ_SET delay of section k is FIRST_DELAY + k
IRQ_SET = 0x80000008
FIRST_DELAY = 8
SECTIONS = 48
UPSET_AFTER_REQUEST = 12
ENTRY_EDGES = 2  # line driven after edge e is high in cycle e + 1, trap in cycle e + 2
IRQ_OFFSETS = (0, 1, 2, 3, 8, 16, 24, 31, 32, 33, 34, 35)


def symbols(elf):
    table = {}
    output = subprocess.run([os.environ.get("RV_PREFIX", "riscv64-unknown-elf-") + "nm", elf],
                            capture_output=True, text=True, check=True).stdout
    for line in output.splitlines():
        parts = line.split()
        if len(parts) == 3:
            table[parts[2]] = int(parts[0], 16)
    return table


def run(args, folder, seed, latency, upsets=(), elf=None, max_cycles=100000):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    command = [args.harness, f"+elf={elf or args.elf}", f"+out={folder}", f"+seed={seed}", f"+axi_latency={latency}",
               f"+max_cycles={max_cycles}"]
    if upsets:
        schedule = os.path.join(folder, "inject.txt")
        with open(schedule, "w") as file:
            file.writelines(f"{cycle} {path} - {bit}\n" for cycle, path, bit in upsets)
        command.append(f"+inject={schedule}")
    with open(os.path.join(folder, "harness.out"), "w") as out:
        subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
    return rollback_check.read_events(os.path.join(folder, "events.log"))


def commit_cycle(events, pc):
    return next(e["cycle"] for e in events if e["kind"] == "commit" and int(e["pc"], 16) == pc)


def double(cycle, path, bits=(3, 17)):
    return [(cycle, path, bit) for bit in bits]


def model_check(args, elf, folder, events_file="events.log"):
    result = subprocess.run([args.model, elf, "--events", os.path.join(folder, events_file), "--quiet"],
                            capture_output=True, text=True)
    lines = result.stdout.strip().splitlines()
    return result.returncode == 0, " | ".join(lines[:1] + lines[-1:])


def edit_replay_data(lines):
    """Register value of the first commit after the rollback"""
    at = next(i for i, line in enumerate(lines) if " rollback " in line)
    at = next(i for i in range(at, len(lines)) if " commit " in lines[i] and " rd=" in lines[i])
    data = lines[at].split(" data=")[1].split()[0]
    lines[at] = lines[at].replace(f" data={data}", f" data=0x{int(data, 16) ^ 0x100:08x}")


def edit_rollback_pc(lines):
    """Rollback PC moved to the commit before the true target"""
    at = next(i for i, line in enumerate(lines) if " rollback " in line)
    target = lines[at].split("pc=")[1].split()[0]
    commits = [line for line in lines[:at] if " commit " in line]
    index = max(i for i, line in enumerate(commits) if f" pc={target} " in line)
    before = commits[index - 1].split("pc=")[1].split()[0]
    lines[at] = lines[at].replace(f"pc={target}", f"pc={before}")


def edit_interrupt_late(lines):
    """First interrupt trap after the rollback moved behind the commit that follows it"""
    at = next(i for i, line in enumerate(lines) if " rollback " in line)
    trap = next(i for i in range(at, len(lines)) if " trap " in lines[i] and "interrupt=1" in lines[i])
    after = next(i for i in range(trap, len(lines)) if " commit " in lines[i])
    lines.insert(after, lines.pop(trap))


def edit_rollback_dropped(lines):
    """Rollback removed, so the discarded interval stays in the stream"""
    del lines[next(i for i, line in enumerate(lines) if " rollback " in line)]


def latest_boundary(load_pc):
    """Edit that moves a DTCM rollback to the boundary just before its load, as when the load's interval
    had just opened, and drops the replayed commits up to the load"""
    def edit(lines):
        at = next(i for i, line in enumerate(lines) if " rollback " in line)
        target = lines[at].split("pc=")[1].split()[0]
        lines[at] = lines[at].replace(f"pc={target}", f"pc=0x{load_pc:08x}")
        load = next(i for i in range(at, len(lines)) if f" commit pc=0x{load_pc:08x} " in lines[i])
        lines[at + 1:load] = [line for line in lines[at + 1:load] if " commit " not in line]
    edit.__name__ = "latest_boundary"
    return edit


def edit_refetch_pc(lines):
    """Rollback PC set to the last commit before it, while the replay starts at the true target"""
    at = next(i for i, line in enumerate(lines) if " rollback " in line)
    target = lines[at].split("pc=")[1].split()[0]
    last = next(line for line in reversed(lines[:at]) if " commit " in line).split("pc=")[1].split()[0]
    lines[at] = lines[at].replace(f"pc={target}", f"pc={last}")


def successor_misses(events):
    """Commit pairs without a trap between whose second PC is not the successor of the first"""
    registers, previous, misses, count = [0] * 32, None, [], 0
    for event in events:
        if event["kind"] == "trap":
            previous = None
        if event["kind"] == "devret" and int(event["rd"]):
            registers[int(event["rd"])] = int(event["data"], 16)
        if event["kind"] != "commit":
            continue
        commit = {"pc": int(event["pc"], 16), "instr": int(event["instr"], 16)}
        if previous is not None:
            expected = rollback_check.successor(previous, before)
            count += expected is not None
            if expected is not None and expected != commit["pc"]:
                misses.append(f"0x{previous['instr']:x} at 0x{previous['pc']:08x} gives 0x{expected:08x}, "
                              f"next commit at 0x{commit['pc']:08x}")
        before = list(registers)
        if "rd" in event and int(event["rd"]) and event.get("devload") != "1":
            registers[int(event["rd"])] = int(event["data"], 16)
        previous = commit
    return count, misses


def spike_prefix(args, folder):
    """Problem text when Spike, following a run that ends without TOHOST, differs from its commits"""
    run = rollback_check.Run(rollback_check.read_events(os.path.join(folder, "events.log")))
    commits = run.commits()
    trace = os.path.join(folder, "events.spike.log")
    run.design_trace(trace)
    out = os.path.join(folder, "spike")
    subprocess.run([os.path.join(HERE, "..", "spike", "run_spike.sh"), args.elf, out, str(len(commits) + 200)],
                   env={**os.environ, "GS_SPIKE_EVENTS": trace}, capture_output=True)
    with open(os.path.join(out, "spike.out")) as file:
        failed = next((line.strip() for line in file if "GS_SPIKE FAIL" in line), None)
    if failed:
        return failed
    spike = rollback_check.read_spike(os.path.join(out, "spike_commits.log"))
    if len(spike) < len(commits):
        return f"Spike made {len(spike)} commits, the run {len(commits)}"
    wrong = next((i for i, c in enumerate(commits)
                  if rollback_check.commit_key(c) != rollback_check.commit_key(spike[i])), None)
    return None if wrong is None else f"commit {wrong} at 0x{commits[wrong]['pc']:08x} is not Spike's"


def load_fault_in_replay(load_pc, address):
    """Edit that turns the first replayed commit of a load into a load access fault"""
    def edit(lines):
        at = next(i for i, line in enumerate(lines) if " rollback " in line)
        load = next(i for i in range(at, len(lines)) if f" commit pc=0x{load_pc:08x} " in lines[i])
        cycle = lines[load].split()[0]
        lines[load] = f"{cycle} trap interrupt=0 cause=0x{LOAD_FAULT:08x} epc=0x{load_pc:08x} tval=0x{address:08x}"
    edit.__name__ = "load_fault_on_clean_word"
    return edit


def edit_fault_address(lines):
    """mtval of the first load access fault moved to the next word"""
    at = next(i for i, line in enumerate(lines) if " trap " in line and " cause=0x00000005 " in line)
    tval = lines[at].split("tval=")[1].split()[0]
    lines[at] = lines[at].replace(f"tval={tval}", f"tval=0x{int(tval, 16) + 4:08x}")


def device_read_lines(lines):
    """Line numbers of the AR and R handshakes of the last device read"""
    requests, pairs = [], []
    for i, line in enumerate(lines):
        if " axi ch=ar " in line:
            requests.append(i)
        elif " axi ch=r " in line and requests:
            request = requests.pop(0)
            if int(lines[request].split("addr=")[1].split()[0], 16) >= 0x80000000:
                pairs.append((request, i))
    return pairs[-1]


def edit_device_value(lines):
    """One bit of the data of the last device read beat flipped"""
    at = device_read_lines(lines)[1]
    data = lines[at].split(" data=")[1].split()[0]
    lines[at] = lines[at].replace(f" data={data}", f" data=0x{int(data, 16) ^ 0x100:08x}")


def edit_device_read_twice(lines):
    """The last device read made a second time on AXI"""
    request, response = device_read_lines(lines)
    lines.insert(response + 1, lines[response])
    lines.insert(request + 1, lines[request])


def planted_copy(args, source, edit):
    folder = os.path.join(args.out, "planted", edit.__name__)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(source, "events.log")) as file:
        lines = file.read().splitlines()
    edit(lines)
    with open(os.path.join(folder, "events.log"), "w") as file:
        file.write("\n".join(lines) + "\n")
    return folder


def upset_before_reader(events, reader_pc, register, offset):
    """Edit that places a double-bit error of a register at the third older commit of a reader plus offset"""
    commits = [e for e in events if e["kind"] == "commit"]
    reader = next(i for i, e in enumerate(commits) if int(e["pc"], 16) == reader_pc)
    cycle = commits[reader - 3]["cycle"] + offset

    def edit(lines):
        at = next(i for i, line in enumerate(lines) if line.split()[0].isdigit() and int(line.split()[0]) > cycle)
        for bit in (3, 17):
            lines.insert(at, f"{cycle} inject path={REGFILE.format(register)} replica=- bit={bit}")
    edit.__name__ = f"upset_x{register}_{'minus' if offset < 0 else 'plus'}{abs(offset)}"
    return edit, cycle


def edited_model_check(args, elf, folder, edit):
    with open(os.path.join(folder, "events.log")) as file:
        lines = file.read().splitlines()
    edit(lines)
    name = f"events.{edit.__name__}.log"
    with open(os.path.join(folder, name), "w") as file:
        file.write("\n".join(lines) + "\n")
    passed, text = model_check(args, elf, folder, name)
    return not passed and "rollback target" in text, text


def main():
    parser = argparse.ArgumentParser(description="Directed double-bit errors that must roll back and match Spike.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--irq-elf", required=True, help="program for the interrupt during a restore")
    parser.add_argument("--model", required=True, help="gs_ref_model, the reference for the interrupt program")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)

    spike_dir = os.path.join(args.out, "spike")
    if subprocess.run([os.path.join(HERE, "..", "spike", "run_spike.sh"), args.elf, spike_dir],
                      capture_output=True).returncode != 0:
        print("FAIL rollback: Spike run failed")
        return 1
    spike = rollback_check.read_spike(os.path.join(spike_dir, "spike_commits.log"))
    label = symbols(args.elf)
    failures, restore = 0, set()

    def plain(seed, latency):
        events = run(args, os.path.join(args.out, seed, "fault_free"), seed, latency)
        if not any(e["kind"] == "end" and e["status"] == "pass" for e in events):
            raise RuntimeError(f"fault-free run of seed {seed} does not pass")
        return events

    def case(name, seed, latency, upsets, extra=None, expect_rollback=True):
        nonlocal failures
        folder = os.path.join(args.out, seed, name)
        events = run(args, folder, seed, latency, upsets)
        result = rollback_check.check(folder, args.elf, spike=True, model=args.model)
        problems = list(result["problems"])
        if expect_rollback and result["rollbacks"] == 0:
            problems.append("no rollback")
        if extra:
            problems += extra(events, result)
        restore.update(result["restore"])
        failures += bool(problems)
        where = ", ".join(f"cycle {c} to {pc}" for c, pc, *_ in result["rollback_list"]) or "no rollback"
        print(f"{'FAIL' if problems else 'PASS'} {name} (seed {seed}): {where}")
        for problem in problems[:4]:
            print(f"  {problem}")
        return events, result

    # REGISTER FILE OPERAND
    seed = "rollback-operand"
    events = plain(seed, "0:6")
    case("regfile_operand", seed, "0:6", double(commit_cycle(events, label["operand_use"]) - 4, REGFILE.format(S2)))

    # BEFORE THE FIRST CHECKPOINT COMMITS
    seed = "rollback-first-interval"
    events = plain(seed, "0:6")
    first = commit_cycle(events, label["early_use"])
    case("before_first_checkpoint", seed, "0:6", double(first - 4, REGFILE.format(T1)),
         lambda ev, res: [] if res["rollback_list"] and res["rollback_list"][0][1] == "0x10000000"
         else ["rollback target is not the reset PC"])

    # DTCM LOAD DATA
    # The word is upset while the load reads it and restored after, so the
    # replayed load reads it clean, as after an upset of the read data.
    seed = "rollback-dtcm"
    events = plain(seed, "0:6")
    cycle = commit_cycle(events, label["dtcm_load"])
    word = 0x200 // 4
    path = DTCM.format((word >> 11) & 7, word & 0x7FF)
    case("dtcm_load_data", seed, "0:6", double(cycle - 5, path) + double(cycle + 1, path))

    # PERSISTENT DTCM ERROR
    # The word stays bad, so the replayed load must take the load access fault.
    # The program has no trap handler, and the run ends in a fetch fault loop.
    dtcm_word = DTCM_BASE + 0x200

    def persistent(events, result):
        at = next((i for i, e in enumerate(events) if e["kind"] == "rollback"), None)
        if at is None:
            return ["no rollback"]
        after = next((e for e in events[at:] if e["kind"] == "trap" or
                      e["kind"] == "commit" and int(e["pc"], 16) == label["dtcm_load"]), None)
        if after is None or after["kind"] != "trap" or int(after["cause"], 16) != LOAD_FAULT or \
                int(after["epc"], 16) != label["dtcm_load"] or int(after["tval"], 16) != dtcm_word:
            return [f"replayed load: expected a load access fault at 0x{label['dtcm_load']:08x} with mtval "
                    f"0x{dtcm_word:08x}, seen {after['text'] if after else 'nothing'}"]
        return []

    folder = os.path.join(args.out, seed, "dtcm_persistent")
    persistent_events = run(args, folder, seed, "0:6", double(cycle - 5, path), max_cycles=cycle + 2000)
    problems = persistent(persistent_events, None)
    model_ok, model_text = model_check(args, args.elf, folder)
    if not model_ok:
        problems.append(f"reference model: {model_text}")
    spike_problem = spike_prefix(args, folder)
    if spike_problem:
        problems.append(spike_problem)
    failures += bool(problems)
    print(f"{'FAIL' if problems else 'PASS'} dtcm_persistent (seed {seed}): load access fault after the rollback")
    for problem in problems[:4]:
        print(f"  {problem}")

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
    for offset in range(0, 8):
        case(f"checkpoint_commit_minus{offset}", seed, "0:0", double(handshake - offset, REGFILE.format(S4)))

    # BASE REGISTER OF A DEVICE LOAD AND STORE
    def never_on_axi(address):
        def check(events, result):
            bad = [e for e in events if e["kind"] == "axi" and e["ch"] in ("ar", "aw") and int(e["addr"], 16) == address]
            return [f"corrupted address 0x{address:08x} on AXI at cycle {bad[0]['cycle']}"] if bad else []
        return check

    seed = "rollback-device-base"
    events = plain(seed, "0:6")
    # A device load reads its base long before it issues from W, so the upset goes in early.
    case("device_load_base", seed, "0:6",
         double(commit_cycle(events, label["dev_load_use"]) - 12, REGFILE.format(S5), (4, 5)),
         never_on_axi((0x80000000 ^ DEVICE_MASK) + 0x14))
    case("device_store_base", seed, "0:6",
         double(commit_cycle(events, label["dev_store_use"]) - 4, REGFILE.format(S6), (4, 5)),
         never_on_axi((0x80000000 ^ DEVICE_MASK) + 0x14))

    # DEVICE READ OUTSTANDING, STORE BUFFER FULL
    seed = "rollback-device-outstanding"
    events = plain(seed, "30:40")
    device_commit = commit_cycle(events, label["dev_read"])

    def outstanding(events, result):
        if not result["rollback_list"]:
            return []
        at = result["rollback_list"][0][0]
        reads = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "ar" and int(e["addr"], 16) >= 0x80000000]
        answers = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "r"]
        if not any(r < at and all(not (r <= a < at) for a in answers) or
                   (r < at and any(a > at for a in answers)) for r in reads):
            return [f"no AXI device read outstanding at the rollback in cycle {at}"]
        return []
    case("device_read_outstanding", seed, "30:40", double(device_commit + 2, REGFILE.format(S8)), outstanding)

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
        name = f"bank_{bank}_{register}"
        folder = os.path.join(args.out, seed, name)
        events = run(args, folder, seed, "0:6", double(cycle, BANK.format(bank, register)), max_cycles=cycle + 2000)
        problems = []
        reports = [e["cycle"] for e in events if e["kind"] == "error" and int(e["unit"]) == UNIT_CHECKPOINT
                   and int(e["class"]) == ERR_FATAL and int(e["addr"], 16) == (bank << 5 | register)
                   and e["cycle"] > cycle]
        rises = [e["cycle"] for e in events if e["kind"] == "fatal" and e["level"] == "1"]
        end = next((e["status"] for e in events if e["kind"] == "end"), "none")
        if not reports:
            problems.append(f"no fatal report for bank {bank} register {register}")
        elif reports[0] - cycle > FATAL_BOUND:
            problems.append(f"fatal report {reports[0] - cycle} cycles after the upset, bound {FATAL_BOUND}")
        else:
            latencies.append(reports[0] - cycle)
        if not rises or rises[0] - cycle > FATAL_BOUND:
            problems.append(f"fatal_o {'never rose' if not rises else f'rose {rises[0] - cycle} cycles after the upset'}"
                            f", bound {FATAL_BOUND}")
        if end != "timeout":
            problems.append(f"run ended with {end}, expected the stop after fatal_o")
        commits = [c for c in rollback_check.Run(events).commits() if not (c["store"] and c["store"][0] == TOHOST)]
        wrong = next((i for i, c in enumerate(commits) if i >= len(spike) or
                      rollback_check.commit_key(c) != rollback_check.commit_key(spike[i])), None)
        if wrong is not None:
            problems.append(f"commit {wrong} at 0x{commits[wrong]['pc']:08x} is not Spike's")
        failures += bool(problems)
        print(f"{'FAIL' if problems else 'PASS'} {name} (seed {seed}): upset at cycle {cycle}, "
              f"{len(commits)} commits before the stop")
        for problem in problems[:4]:
            print(f"  {problem}")
    if latencies:
        print(f"checkpoint bank fatal report latency: {min(latencies)} to {max(latencies)} cycles, "
              f"bound {FATAL_BOUND}")

    # INTERRUPT DURING A ROLLBACK
    # Section k requests the line with delay FIRST_DELAY + k and the upset goes in at a fixed distance
    # from the request, so the delay alone moves the rise across the restore window.
    seed = "rollback-interrupt"
    irq_elf = args.irq_elf
    folder = os.path.join(args.out, seed, "fault_free")
    events = run(args, folder, seed, "0:0", elf=irq_elf)
    model_ok, model_text = model_check(args, irq_elf, folder)
    requests = [e["cycle"] for e in events if e["kind"] == "axi" and e["ch"] == "aw" and int(e["addr"], 16) == IRQ_SET]
    if not any(e["kind"] == "end" and e["status"] == "pass" for e in events) or not model_ok or \
            len(requests) != SECTIONS:
        print(f"FAIL interrupt fault-free run (seed {seed}): {len(requests)} requests, model: {model_text}")
        failures += 1
        requests = []

    def irq_case(name, section):
        nonlocal failures
        folder = os.path.join(args.out, seed, name)
        upset = requests[section] + UPSET_AFTER_REQUEST
        events = run(args, folder, seed, "0:0", double(upset, REGFILE.format(S2)), elf=irq_elf)
        result = rollback_check.check(folder, irq_elf, spike=True, model=args.model)
        problems = list(result["problems"])
        rollbacks = [e for e in events if e["kind"] == "rollback"]
        if len(rollbacks) != 1:
            problems.append(f"{len(rollbacks)} rollbacks, expected one")
            offset = None
        else:
            at, target = rollbacks[0]["cycle"], int(rollbacks[0]["pc"], 16)
            rise = next((e["cycle"] for e in events if e["kind"] == "irq" and e["level"] == "1"
                         and e["cycle"] > requests[section]), None)
            trap = next((e for e in events if e["kind"] == "trap" and e["interrupt"] == "1"
                         and rise is not None and e["cycle"] >= rise), None)
            first_commit = next((e["cycle"] for e in events if e["kind"] == "commit" and e["cycle"] > at), None)
            offset = trap["cycle"] - at if trap else None
            if trap is None:
                problems.append("no interrupt trap after the line rose")
            else:
                if trap["cycle"] != rise + ENTRY_EDGES:
                    problems.append(f"trap at cycle {trap['cycle']}, line driven after edge {rise}, "
                                    f"expected {rise + ENTRY_EDGES}")
                if not at <= trap["cycle"] < (first_commit or 0):
                    problems.append(f"trap at cycle {trap['cycle']} outside the restore window {at} to "
                                    f"{first_commit}")
                if int(trap["epc"], 16) != target:
                    problems.append(f"mepc {trap['epc']}, expected the rollback target 0x{target:08x}")
        failures += bool(problems)
        print(f"{'FAIL' if problems else 'PASS'} {name} (seed {seed}, delay {FIRST_DELAY + section}): "
              f"trap {offset} cycles after the rollback")
        for problem in problems[:4]:
            print(f"  {problem}")
        return folder, offset

    offsets = []
    if requests:
        # The longest delay puts the rise after the replay, which gives the upset-to-rollback time
        probe_events = run(args, os.path.join(args.out, seed, "probe"), seed, "0:0",
                           double(requests[-1] + UPSET_AFTER_REQUEST, REGFILE.format(S2)), elf=irq_elf)
        rollback_at = next((e["cycle"] for e in probe_events if e["kind"] == "rollback"), None)
        if rollback_at is None:
            print("FAIL interrupt cases: the probe upset gives no rollback")
            failures += 1
        else:
            latency = rollback_at - (requests[-1] + UPSET_AFTER_REQUEST)
            for wanted in IRQ_OFFSETS:
                section = wanted + UPSET_AFTER_REQUEST + latency - ENTRY_EDGES - FIRST_DELAY
                if not 0 <= section < SECTIONS:
                    print(f"FAIL interrupt at offset {wanted}: no section with delay "
                          f"{FIRST_DELAY + section}")
                    failures += 1
                    continue
                folder, offset = irq_case(f"interrupt_offset{wanted}", section)
                offsets.append(offset)
                if offset != wanted:
                    print(f"  offset {offset}, planned {wanted}")

            # The model must reject a replay that no boundary explains
            for edit in (edit_replay_data, edit_rollback_pc):
                caught, text = edited_model_check(args, irq_elf, folder, edit)
                failures += not caught
                print(f"{'PASS' if caught else 'FAIL'} model rejects {edit.__name__}: {text}")
    print(f"interrupt trap offsets from the rollback, cycles: {sorted(o for o in offsets if o is not None)}")

    # PLANTED FAULTS
    # Each edit of a copy of a passing run must fail the check it aims at.
    def planted(name, caught, text):
        nonlocal failures
        failures += not caught
        print(f"{'PASS' if caught else 'FAIL'} {name}: {text}")

    spike_cases = [(edit, folder, irq_elf) for edit in (edit_replay_data, edit_interrupt_late, edit_rollback_dropped)
                   if offsets] + \
        [(edit, os.path.join(args.out, "rollback-device-outstanding", "device_read_outstanding"), args.elf)
         for edit in (edit_device_value, edit_device_read_twice)]
    for edit, source, elf in spike_cases:
        result = rollback_check.check(planted_copy(args, source, edit), elf, spike=True)
        problem = next((p for p in result["problems"] if p.startswith("Spike")), "no Spike difference")
        planted(f"Spike on the edited stream rejects {edit.__name__}", not result["spike"], problem[:160])

    # A DTCM rollback reports the load address, not a PC, so the latest
    # boundary is found from the last commit and its successor.
    dtcm_run = os.path.join(args.out, "rollback-dtcm", "dtcm_load_data")
    edit = latest_boundary(label["dtcm_load"])
    latest = planted_copy(args, dtcm_run, edit)
    result = rollback_check.check(latest, args.elf, spike=True)
    planted("DTCM rollback to the boundary just before its load is accepted",
            not result["problems"] and result["discarded"] == [0],
            (result["problems"] or [f"discarded {result['discarded']}"])[0][:160])
    for fault in (edit_refetch_pc, edit_replay_data):
        def both(lines, fault=fault):
            edit(lines)
            fault(lines)
        both.__name__ = f"latest_boundary_{fault.__name__}"
        result = rollback_check.check(planted_copy(args, dtcm_run, both), args.elf, spike=True)
        planted(f"check rejects {both.__name__}", bool(result["problems"]),
                (result["problems"] or ["no problem found"])[0][:160])
    # The load access fault is right only while the word is still bad
    for source, fault in ((dtcm_run, load_fault_in_replay(label["dtcm_load"], DTCM_BASE + 0x200)),
                          (os.path.join(args.out, "rollback-dtcm", "dtcm_persistent"), edit_fault_address)):
        copy = planted_copy(args, source, fault)
        passed, text = model_check(args, args.elf, copy)
        planted(f"model rejects {fault.__name__}", not passed, text)
    problem = spike_prefix(args, copy)
    planted("Spike refuses a load access fault at another address", bool(problem and "GS_SPIKE FAIL" in problem),
            problem or "no Spike difference")

    for source in (os.path.join(args.out, "rollback-dtcm", "fault_free"),
                   os.path.join(args.out, "rollback-interrupt", "fault_free")):
        count, misses = successor_misses(rollback_check.read_events(os.path.join(source, "events.log")))
        planted(f"successor PC of {count} commits in {source}", count > 0 and not misses,
                misses[0] if misses else f"{count} commits")

    raw = os.path.join(args.out, "planted", "raw_trace")
    status = subprocess.run([os.path.join(HERE, "..", "spike", "run_spike.sh"), args.elf, raw],
                            env={**os.environ, "GS_SPIKE_EVENTS": os.path.join(
                                args.out, "rollback-device-outstanding", "device_read_outstanding", "events.log")},
                            capture_output=True, text=True)
    with open(os.path.join(raw, "spike.out")) as file:
        refusal = next((line.strip() for line in file if "has a rollback" in line), "")
    planted("Spike refuses a trace with a rollback", status.returncode != 0 and bool(refusal), refusal)

    # A reader must roll back when its third older commit follows the upset,
    # and may commit when it does not. The later compressed reader of s2 then
    # holds the error.
    source = os.path.join(args.out, "rollback-operand", "fault_free")
    events = rollback_check.read_events(os.path.join(source, "events.log"))
    for offset in (-1, 0):
        edit, cycle = upset_before_reader(events, label["operand_use"], S2, offset)
        folder = planted_copy(args, source, edit)
        result = subprocess.run([args.model, args.elf, "--events", os.path.join(folder, "events.log"), "--quiet"],
                                capture_output=True, text=True)
        missed = [line for line in result.stdout.splitlines() if "rollback before" in line]
        at_reader = any(f"before 0x{label['operand_use']:08x} reads x{S2}," in line for line in missed)
        caught = result.returncode != 0 and (at_reader if offset < 0 else not at_reader and bool(missed))
        planted(f"model with x{S2} upset after edge {cycle} ({edit.__name__})", caught,
                missed[0] if missed else "no missed rollback reported")

    print(f"rollback to first commit, cycles: {sorted(restore)}")
    if len(restore) != 1:
        print("FAIL restore time is not one value")
        failures += 1
    print(f"test-top-rollback: {failures} failed")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
