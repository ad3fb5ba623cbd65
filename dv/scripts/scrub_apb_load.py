#!/usr/bin/env python3

import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import check_safety_counts  # noqa: E402

SM_ID, SM_STATUS, SM_COMMAND = 0x00000, 0x00004, 0x00008
SM_ID_VALUE = 0x47530100
ITCM_WINDOW, DTCM_WINDOW = 0x40000, 0x50000
INIT_CYCLES = 16384
STATUS_RUN, STATUS_INIT = 1 << 0, 1 << 2
DTCM_WORD = "gs_subsystem.u_dtcm.g_bank[{}].u_ram.mem[{}]"


def harness(args, folder, elf, *extra):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    command = [args.harness, f"+elf={elf}", f"+out={folder}", f"+seed={args.seed}", f"+axi_latency={args.latency}",
               "+max_cycles=200000", "+load=apb", *extra]
    with open(os.path.join(folder, "harness.out"), "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    return status, open(os.path.join(folder, "harness.out")).read().strip().splitlines()


def spike_compare(elf, folder):
    spike = os.path.join(folder, "spike")
    if subprocess.run([os.path.join(HERE, "..", "spike", "run_spike.sh"), elf, spike],
                      capture_output=True).returncode != 0:
        return "Spike run failed"
    compare = subprocess.run([sys.executable, os.path.join(HERE, "compare_commits.py"),
                              os.path.join(folder, "commits.log"), os.path.join(spike, "spike_commits.log")],
                             capture_output=True, text=True)
    return None if compare.returncode == 0 else compare.stdout.strip().splitlines()[-1]


def apb_results(folder):
    return [(cycle, item) for cycle, kind, item in check_safety_counts.read_events(os.path.join(folder, "events.log"))
            if kind == "apb" and "aborted" not in item]


def main():
    parser = argparse.ArgumentParser(description="Programs loaded over the APB window with boot_run_i low.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--smoke", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="apb-load")
    parser.add_argument("--latency", default="0:6")
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    failures = 0

    def report(name, problems, detail=""):
        nonlocal failures
        failures += bool(problems)
        print(f"{'PASS' if not problems else 'FAIL'} {name}{': ' + detail if detail else ''}")
        for problem in problems[:8]:
            print(f"  {problem}")

    # FIRST RUN GIVES THE CYCLE OF THE RUN COMMAND
    probe = os.path.join(args.out, "timing")
    status, text = harness(args, probe, args.elf)
    loads = [item for _, kind, item in check_safety_counts.read_events(os.path.join(probe, "events.log"))
             if kind == "load"]
    if status != 0 or not loads:
        report("apb_load timing run", ["harness run failed or no load over the window"] + text[-4:])
        print(f"test-top-apb-load: {failures} failed")
        return 1
    release, run_edge = int(loads[-1]["release"]), int(loads[-1]["run"])
    first_word = next(int(item["data"], 16) for _, item in apb_results(probe)
                      if item["write"] == "1" and int(item["addr"], 16) == ITCM_WINDOW)

    # DTCM word 0x3000 takes two bad bits and word 0x3001 one, after the
    # initialization and long before the walk reaches them.
    upsets = os.path.join(args.out, "window_errors.inject")
    with open(upsets, "w") as file:
        file.write(f"{release + INIT_CYCLES + 20} {DTCM_WORD.format(6, 0)} - 3\n"
                   f"{release + INIT_CYCLES + 20} {DTCM_WORD.format(6, 0)} - 17\n"
                   f"{release + INIT_CYCLES + 20} {DTCM_WORD.format(6, 1)} - 9\n")

    # PROGRAM WITH WINDOW PROBES
    # Each probe is a transfer with a known answer, placed before the
    # initialization ends, during the load and while the core runs.
    probes = [
        (release + 20, False, ITCM_WINDOW, 0, "window read before init_done", True, 0),
        (release + 30, True, SM_COMMAND, 0xA5C40001, "RUN with a wrong key", True, None),
        (release + 40, True, SM_ID, 0, "write to the read-only ID", True, None),
        (release + 50, False, 0x00014, 0, "read of an unmapped offset", True, 0),
        (release + 60, False, SM_ID, 0, "ID read", False, SM_ID_VALUE),
        (release + INIT_CYCLES + 40, False, ITCM_WINDOW + 2, 0, "unaligned window read", True, 0),
        (release + INIT_CYCLES + 60, False, DTCM_WINDOW + 4 * 0x3000, 0, "window read of an uncorrectable word",
         True, 0),
        (release + INIT_CYCLES + 90, False, DTCM_WINDOW + 4 * 0x3001, 0, "window read of a corrected word",
         False, 0),
        (release + INIT_CYCLES + 120, False, ITCM_WINDOW, 0, "window read of a loaded word", False, first_word),
        (run_edge + 200, True, DTCM_WINDOW + 0x100, 0x12345678, "window write while the core runs", True, None),
        (run_edge + 210, False, ITCM_WINDOW, 0, "window read while the core runs", True, 0),
        (run_edge + 220, False, SM_STATUS, 0, "STATUS while running", False, STATUS_RUN | STATUS_INIT),
    ]
    schedule = os.path.join(args.out, "probes.txt")
    os.makedirs(args.out, exist_ok=True)
    with open(schedule, "w") as file:
        for edge, write, address, data, *_ in probes:
            file.write(f"{edge} {'write' if write else 'read'} 0x{address:05x}" + (f" 0x{data:08x}\n" if write else "\n"))
    folder = os.path.join(args.out, "apb_load")
    status, text = harness(args, folder, args.elf, f"+apb={schedule}", f"+inject={upsets}", "+apb_dump")
    problems = [] if status == 0 else ["harness run failed"] + text[-4:]
    mismatch = spike_compare(args.elf, folder)
    if mismatch:
        problems.append(f"commits against Spike: {mismatch}")

    # PROBE ANSWERS
    results = apb_results(folder)
    for edge, write, address, data, name, error, expected in probes:
        answer = [item for cycle, item in results if cycle >= edge + 2 and int(item["addr"], 16) == address
                  and item["write"] == str(int(write))]
        if not answer:
            problems.append(f"{name}: no completed transfer")
            continue
        item = answer[0]
        if int(item["slverr"]) != int(error):
            problems.append(f"{name}: pslverr {item['slverr']}, expected {int(error)}")
        if not write and expected is not None and int(item["data"], 16) != expected:
            problems.append(f"{name}: prdata {item['data']}, expected 0x{expected:08x}")
    try:
        count_problems, _ = check_safety_counts.check(folder, quiet=True)
        problems += count_problems
    except (OSError, ValueError, KeyError) as error:
        problems.append(f"count check: {error}")
    report("apb_load", problems, f"program and table loaded over the window, RUN at edge {run_edge}, "
           f"{len(probes)} probes, seed {args.seed}")

    # SMOKE PROGRAM, THEN A SYSTEM RESET THAT LOADS IT AGAIN
    folder = os.path.join(args.out, "smoke")
    status, text = harness(args, folder, args.smoke)
    problems = [] if status == 0 else ["harness run failed"] + text[-4:]
    mismatch = spike_compare(args.smoke, folder)
    if mismatch:
        problems.append(f"commits against Spike: {mismatch}")
    loads = [item for _, kind, item in check_safety_counts.read_events(os.path.join(folder, "events.log"))
             if kind == "load"]
    report("apb_load_smoke", problems)

    if loads:
        edge = int(loads[-1]["run"]) + 60
        folder = os.path.join(args.out, "smoke_reset")
        status, text = harness(args, folder, args.smoke, f"+reset_at={edge}:4")
        problems = [] if status == 0 else ["harness run failed"] + text[-4:]
        mismatch = spike_compare(args.smoke, folder)
        if mismatch:
            problems.append(f"commits after the reset against Spike: {mismatch}")
        reloads = [item for _, kind, item in check_safety_counts.read_events(os.path.join(folder, "events.log"))
                   if kind == "load"]
        if len(reloads) != 2:
            problems.append(f"{len(reloads)} loads over the window, expected 2")
        report("apb_load_reset", problems, f"system reset after edge {edge} for 4 cycles")

    print(f"test-top-apb-load: {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
