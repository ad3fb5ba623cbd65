#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from compare_commits import (REGFILE, STEP_CTRL, double, folder_events, list_registers, read_lines,  # noqa: E402
                             run_harness, symbols, text_of, write_upsets)

RV_PREFIX = os.environ.get("RV_PREFIX", "riscv64-unknown-elf-")
S2 = 18
TT_PUSH = 0x060
PPS_CAPTURE = (0x018, 0x01C)
SPIKE_REASON = "reads of the timebase registers, which Spike does not have"
# Match in cycle m, timer_irq in m + 1, trap in m + 2, handler fetch in m + 3
TIMER_ENTRY = 3

# DIRECTED RUNS: name, program, PPS schedule, extra checks
DIRECTED = [
    ("registers", "timetag_registers", "0:0", ()),
    ("queues", "timetag_queues", "4000:3000", ("edges",)),
    ("queues_jitter", "timetag_queues", "3000:1000:400", ("edges",)),
    ("timer", "timetag_timer", "4000:3000", ("latency", "compare_on_match")),
    ("pps_step", "timetag_pps_step", "4000:3000", ("edges", "steps")),
    ("pps_step_jitter", "timetag_pps_step", "4000:2500:400", ("edges", "steps")),
    ("pps_sync", "timetag_pps_sync", "4000:3000", ("steps", "arm_in_sync", "arm_at_edge")),
    ("rollback_pending", "timetag_rollback_pending", "4000:3000", ("edges", "steps")),
]


def run(args, elf, folder, seed, pps, *extra):
    return run_harness(args.harness, folder, elf, f"+seed={seed}", f"+axi_latency={args.latency}", f"+pps={pps}",
                       f"+max_cycles={args.max_cycles}", *extra).status


def run_model(args, elf, folder):
    result = subprocess.run([args.model, "--quiet", elf, "--events", os.path.join(folder, "events.log")],
                            capture_output=True, text=True)
    with open(os.path.join(folder, "model.out"), "w") as out:
        out.write(result.stdout + result.stderr)
    return result.returncode, result.stdout


def model_figures(text):
    figures = {}
    summary = re.search(r"timebase: (\d+) reads, (\d+) writes, (\d+) entries fired \((\d+) late\), (\d+) tt edges "
                        r"match, (\d+) PPS edges, (\d+) steps, (\d+) overflows, tt.log (\d+) lines checked", text)
    corners = re.search(r"timebase corners: (\d+) arms while an edge is synchronized \((\d+) in the edge cycle\), "
                        r"(\d+) compare writes", text)
    if not summary or not corners:
        return None
    names = ("reads", "writes", "fired", "late", "edges", "pps_edges", "steps", "overflows", "trace_lines")
    figures.update(zip(names, map(int, summary.groups())))
    figures.update(zip(("arm_in_sync", "arm_at_edge", "compare_on_match"), map(int, corners.groups())))
    figures["latency"] = {int(cycles): int(count)
                          for count, cycles in re.findall(r"(\d+) at (\d+) cycles", text)}
    return figures


def without_upsets(folder):
    return [line for line in read_lines(folder) if line.split()[1:2] not in ([], ["inject"])]


def symbol(elf, name):
    return symbols(RV_PREFIX + "nm", elf)[name]


def reference_run(args, elf, base, seed, pps):
    """Folder of the fault-free run, None when it fails or does not match the model"""
    folder = os.path.join(base, "fault_free")
    if run(args, elf, folder, seed, pps) != 0 or run_model(args, elf, folder)[0] != 0:
        return None
    return folder


def first_step_edge(table):
    """Edge cycle e of the first PPS edge that applies an armed step: pps_i
    driven high after edge d is first sampled at d + 1, so e = d + 2."""
    armed = None
    for cycle, kind, fields in table:
        if kind == "ldev" and int(fields["write"]) and int(fields["offset"], 0) == STEP_CTRL and \
                int(fields["data"], 0) & 1:
            armed = cycle - 1 if armed is None else armed
        if kind == "pps" and fields["level"] == "1" and armed is not None and cycle + 2 > armed:
            return cycle + 2
    return None


# DIRECTED PROGRAMS
def directed(args):
    failures = 0
    latencies = {}
    print(f"spike: not run on the time-tag programs ({SPIKE_REASON})")

    def one(case):
        name, program, pps, checks = case
        elf = os.path.join(args.programs, program + ".elf")
        folder = os.path.join(args.out, name)
        harness_status = run(args, elf, folder, f"tt-{name}", pps)
        model_status, text = run_model(args, elf, folder)
        return case, harness_status, model_status, text

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(one, DIRECTED))
    for (name, program, pps, checks), harness_status, model_status, text in results:
        problems = []
        if harness_status != 0:
            problems.append(f"harness status {harness_status}")
        if model_status != 0:
            problems.append("model: " + "; ".join(line for line in text.splitlines() if line.startswith("MISMATCH"))[:400])
        figures = model_figures(text)
        if figures is None:
            problems.append("no timebase summary from the model")
            figures = {}
        for check in checks:
            if check == "latency":
                latencies.update(figures.get("latency", {}))
                if list(figures.get("latency", {})) != [TIMER_ENTRY]:
                    problems.append(f"timer entry latency not {TIMER_ENTRY} cycles in every entry: "
                                    f"{figures.get('latency')}")
            elif figures.get(check, 0) == 0:
                problems.append(f"no {check}")
        status = "FAIL" if problems else "PASS"
        failures += bool(problems)
        print(f"{status} {name} ({program}, +pps={pps}): " + ", ".join(
            f"{key} {figures[key]}" for key in ("reads", "writes", "fired", "late", "edges", "pps_edges", "steps",
                                                 "overflows", "arm_in_sync", "arm_at_edge", "compare_on_match")
            if key in figures) + ("" if not problems else " -- " + "; ".join(problems)))
    if latencies:
        entries = sum(latencies.values())
        print("timer interrupt entry latency, mtimecmp match to handler fetch: " +
              ", ".join(f"{cycles} cycles in {count} of {entries} entries" for cycles, count in sorted(latencies.items())))

    # Every timebase check of the model must fail on an edited copy of a clean run.
    edited = []
    for kind, name, program in (("timetag", "queues", "timetag_queues"), ("pps", "pps_step", "timetag_pps_step"),
                                ("timer", "timer", "timetag_timer")):
        edited += ["--run", f"{kind}:{os.path.join(args.programs, program + '.elf')}:{os.path.join(args.out, name)}"]
    result = subprocess.run([sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "edited_logs.py"),
                             "--model", args.model, *edited], capture_output=True, text=True)
    print(result.stdout.rstrip())
    failures += result.returncode != 0
    print(f"test-top-timetag: {len(DIRECTED) + 1 - failures} passed, {failures} failed")
    return failures == 0


# TIMEBASE UPSET AT A PPS STEP
def corner(args):
    elf = os.path.join(args.programs, "timetag_rollback_pending.elf")
    pps = "4000:3000"
    base = os.path.join(args.out, "corner")
    reference = reference_run(args, elf, base, "tt-corner", pps)
    if reference is None:
        print("FAIL corner: fault-free run failed or does not match the model")
        return False
    edge = first_step_edge(folder_events(reference))
    if edge is None:
        print("FAIL corner: no armed step reached a PPS edge in the fault-free run")
        return False

    registers = [(path, width) for path, width in list_registers(args.harness) if re.search(args.registers, path)]
    if not registers:
        print(f"FAIL corner: no register matches {args.registers}")
        return False

    # The step value is held from edge + 1, the step cycle.
    runs = []
    for path, width in registers:
        for bit in range(width):
            for cycle in (edge, edge + 1, edge + 2):
                replica = "abc"[(bit + cycle) % 3]
                runs.append((os.path.join(base, f"{path.split('.')[-1]}_{bit}_{cycle - edge - 1:+d}"),
                             cycle, path, replica, bit))
    # Controls: two replicas of one timebase bit in the step cycle must change the run.
    tb_path = next((path for path, width in registers if path.endswith("u_tb_q")), registers[0][0])
    controls = [(os.path.join(base, f"control_{bit}"), edge + 1, tb_path, bit) for bit in (2, 40)]
    fork_list = os.path.join(base, "fork_list.txt")
    with open(fork_list, "w") as file:
        for folder, cycle, path, replica, bit in runs:
            file.write(f"{folder} {cycle} {path} {replica} {bit}\n")
        for folder, cycle, path, bit in controls:
            file.write(f"{folder} {cycle} {path} a {bit} {cycle} {path} b {bit}\n")
    forking = os.path.join(base, "forking")
    run(args, elf, forking, "tt-corner", pps, f"+fork_list={fork_list}", f"+fork_jobs={args.jobs}")

    # Identical means the same commits, the same events apart from the upset itself, and the same tt.log.
    expected_commits = text_of(reference, "commits.log")
    expected_events = without_upsets(reference)
    expected_trace = text_of(reference, "tt.log")
    misses = 0
    for folder, cycle, path, replica, bit in runs:
        try:
            same = (text_of(folder, "commits.log") == expected_commits and without_upsets(folder) == expected_events
                    and text_of(folder, "tt.log") == expected_trace)
            injected = any(line.split()[1] == "inject" for line in read_lines(folder))
        except OSError:
            same = injected = False
        if not same or not injected:
            misses += 1
            if misses <= 10:
                print(f"MISS cycle {cycle} {path} replica {replica} bit {bit}" + ("" if injected else " (not applied)"))
    changed = 0
    for folder, cycle, path, bit in controls:
        try:
            changed += text_of(folder, "tt.log") != expected_trace or without_upsets(folder) != expected_events
        except OSError:
            pass
    print(f"timebase upsets at a PPS step (edge cycle {edge}, cycles {edge} to {edge + 2}, "
          f"{len(registers)} registers): {len(runs) - misses} of {len(runs)} identical, "
          f"{changed} of {len(controls)} two-replica controls changed the run")
    if changed == 0:
        print("FAIL corner: no control changed the run, so the upsets do not reach the timebase")
    return misses == 0 and len(runs) > 0 and changed > 0


# ROLLBACK WITH ENTRIES PENDING AND A STEP ARMED
def rollback(args):
    elf = os.path.join(args.programs, "timetag_rollback_pending.elf")
    pps = "4000:3000"
    base = os.path.join(args.out, "rollback")
    reference = reference_run(args, elf, base, "tt-rollback", pps)
    if reference is None:
        print("FAIL rollback: fault-free run failed or does not match the model")
        return False
    table = folder_events(reference)
    use = symbol(elf, "rollback_use")
    commits = [cycle for cycle, kind, fields in table if kind == "commit" and int(fields["pc"], 0) == use]
    if not commits:
        print("FAIL rollback: rollback_use never committed")
        return False
    upset = commits[0] - 4

    faulted = os.path.join(base, "upset")
    harness_status = run(args, elf, faulted, "tt-rollback", pps,
                         f"+inject={write_upsets(faulted, double(upset, REGFILE.format(S2)))}")
    model_status, text = run_model(args, elf, faulted)
    upset_table = folder_events(faulted)
    problems = []
    if harness_status != 0:
        problems.append(f"harness status {harness_status}")
    if model_status != 0:
        problems.append("model mismatch")
    rollbacks = [cycle for cycle, kind, _ in upset_table if kind == "rollback"]
    if not rollbacks:
        problems.append("no rollback")
    else:
        at = rollbacks[0]
        pushes = [cycle for cycle, kind, fields in upset_table
                  if kind == "ldev" and int(fields["write"]) and int(fields["offset"], 0) >= TT_PUSH]
        edges = [cycle for cycle, kind, _ in upset_table if kind == "tt"]
        step_edge = first_step_edge(upset_table)
        if not pushes or max(pushes) > at or not edges or min(edges) <= at:
            problems.append("no time-tag entry pending at the rollback")
        if step_edge is None or step_edge <= at:
            problems.append("no step armed at the rollback")

    # The timebase is seen through tt.log, the PPS captures read back and the tt and pps events.
    def timebase_view(folder, table):
        captures = []
        pending = []
        for cycle, kind, fields in table:
            if kind == "ldev" and not int(fields["write"]) and int(fields["offset"], 0) in PPS_CAPTURE:
                pending.append(True)
            elif kind == "ldev":
                pending.append(False)
            elif kind == "ldevrsp" and pending:
                if pending.pop(0):
                    captures.append(fields["data"])
        marks = [(cycle, kind, tuple(sorted(fields.items()))) for cycle, kind, fields in table if kind in ("tt", "pps")]
        return text_of(folder, "tt.log"), captures, marks

    if timebase_view(reference, table) != timebase_view(faulted, upset_table):
        problems.append("time-tag trace, PPS captures or tt events differ from the fault-free run")
    figures = model_figures(text) or {}
    print(("FAIL" if problems else "PASS") + f" rollback with entries pending and a step armed: upset at cycle {upset}, "
          f"rollback at {rollbacks[:1]}, {figures.get('edges', 0)} tt edges and {figures.get('steps', 0)} step "
          "as in the fault-free run" + ("" if not problems else " -- " + "; ".join(problems)))
    return not problems


def patched(elf, name, value, target):
    """Copy of the program with the word at symbol name set to value."""
    address = symbol(elf, name)
    listing = subprocess.run([RV_PREFIX + "readelf", "-S", "-W", elf],
                             capture_output=True, text=True, check=True).stdout
    for line in listing.splitlines():
        fields = line.replace("[ ", "[").split()
        if len(fields) > 6 and fields[2] == "PROGBITS":
            start, offset, size = int(fields[3], 16), int(fields[4], 16), int(fields[5], 16)
            if start <= address < start + size:
                shutil.copy(elf, target)
                with open(target, "r+b") as file:
                    file.seek(offset + address - start)
                    file.write(value.to_bytes(4, "little"))
                return target
    raise SystemExit(f"FAIL {name} is in no loaded section of {elf}")


# TIMER MATCH AROUND A ROLLBACK
def rollback_timer(args):
    elf = os.path.join(args.programs, "timetag_rollback_timer.elf")
    base = os.path.join(args.out, "rollback_timer")
    reference = reference_run(args, elf, base, "tt-rollback-timer", "0:0")
    if reference is None:
        print("FAIL rollback timer: fault-free run failed or does not match the model")
        return False
    table = folder_events(reference)
    use = symbol(elf, "rollback_use")
    reads = [cycle - 1 for cycle, kind, fields in table
             if kind == "ldev" and fields["write"] == "0" and int(fields["offset"], 0) == 0x020]
    commits = [cycle for cycle, kind, fields in table if kind == "commit" and int(fields["pc"], 0) == use]
    if not reads or not commits:
        print("FAIL rollback timer: no mtime read or no commit of rollback_use in the fault-free run")
        return False
    read, use_cycle = reads[0], commits[0]
    upset = use_cycle - 4

    # The match cycle is the mtime read plus the delay, placed from before the
    # rollback to past the end of the restore.
    def one(offset):
        folder = os.path.join(base, f"match_{offset:+d}")
        program = patched(elf, "timer_delay", use_cycle + offset - read, folder + ".elf")
        harness_status = run(args, program, folder, "tt-rollback-timer", "0:0",
                             f"+inject={write_upsets(folder, double(upset, REGFILE.format(S2)))}")
        model_status, text = run_model(args, program, folder)
        return offset, folder, harness_status, model_status, text

    offsets = list(range(-6, 44, 2))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(one, offsets))
    failures = 0
    during = 0
    latencies = {}
    for offset, folder, harness_status, model_status, text in results:
        table = folder_events(folder)
        rollbacks = [cycle for cycle, kind, _ in table if kind == "rollback"]
        traps = [cycle for cycle, kind, fields in table
                 if kind == "trap" and int(fields["cause"], 0) == 0x80000007]
        figures = model_figures(text) or {}
        for cycles, count in figures.get("latency", {}).items():
            latencies[cycles] = latencies.get(cycles, 0) + count
        problems = []
        if harness_status != 0 or model_status != 0:
            problems.append(f"harness status {harness_status}, model status {model_status}")
        if not rollbacks or len(traps) != 1:
            problems.append(f"{len(rollbacks)} rollbacks, {len(traps)} timer traps")
        elif rollbacks[0] <= traps[0] <= rollbacks[0] + 36:
            during += 1
        if problems:
            failures += 1
            print(f"FAIL timer match at rollback_use {offset:+d}: " + "; ".join(problems))
    print(f"timer match around a rollback: {len(offsets) - failures} of {len(offsets)} runs pass, "
          f"{during} traps between the rollback and its first commit, latency " +
          ", ".join(f"{cycles} cycles in {count}" for cycles, count in sorted(latencies.items())))
    return failures == 0 and during > 0 and list(latencies) == [TIMER_ENTRY]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("what", choices=("directed", "corner", "rollback"))
    parser.add_argument("--harness", required=True)
    parser.add_argument("--model", required=True)
    parser.add_argument("--programs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--latency", default="0:6")
    parser.add_argument("--max-cycles", type=int, default=600000)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--registers",
                        default=r"u_timebase\.(u_tb_q|u_tb_inc_q|u_pps_prev_q|u_regs\.(u_step_q|u_step_inc_q|u_armed_q))$",
                        help="regular expression for the timebase and step registers of +list_tmr")
    args = parser.parse_args()
    for tool in (args.harness, args.model):
        if not os.access(tool, os.X_OK):
            print(f"FAIL {tool} not found")
            return 1
    if args.what == "rollback":
        passed = rollback(args)
        passed = rollback_timer(args) and passed
    else:
        passed = {"directed": directed, "corner": corner}[args.what](args)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
