#!/usr/bin/env python3
"""Apply each mutation-table row to a copy of the tree and run its test.

A row is killed when its test fails through a check or the cycle watchdog. A
build error or a wall-clock time-out is reported as such and is not a kill.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.csv"
WAIVERS = ROOT / "dv/mutants/waivers.csv"
PROOFS = ROOT / "dv/mutants/proofs.csv"
MOST_WAIVED = 2
BUILD_ERROR_MARKS = ("Exiting due to", ": error:", "Cannot find file", "Can't write file")
RUN_FAILURE_MARKS = ("Assertion failed", "FAIL", "failed", "MISMATCH", "mismatch", "watchdog", "Verilog $stop")


def copy_tree(destination, work):
    if destination.exists():
        shutil.rmtree(destination)

    def ignore(folder, names):
        return [name for name in names if name in ("build", ".git") or pathlib.Path(folder, name).resolve() == work]

    shutil.copytree(ROOT, destination, ignore=ignore)


def last_binary_time(folder):
    newest = None
    for path in folder.rglob("*"):
        if path.is_file() and not path.is_symlink() and os.access(path, os.X_OK):
            written = path.stat().st_mtime
            newest = written if newest is None else max(newest, written)
    return newest


def run_make(command, log_path, timeout, environment):
    with log_path.open("w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        deadline = time.monotonic() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime
            if time.monotonic() > deadline:
                # Kill the compilers and benches below make as well
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.5)


def run_row(row, work, timeout, jobs):
    tree = work / row["id"]
    copy_tree(tree, work)
    if row["file"] is None:
        return build_and_run(row, tree, work, timeout, jobs)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it; follow it when its text is still unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone", {}
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return build_and_run(row, tree, work, timeout, jobs)


def build_and_run(row, tree, work, timeout, jobs):
    # Build errors are told apart from kills by the log afterwards. The row's
    # make must not join the job server of a make that runs other tests.
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment.setdefault("CCACHE_DIR", str(work / "ccache"))
    log_path = work / f"{row['id']}.log"
    start = time.time()
    returncode, cpu = run_make(["make", "-C", str(tree), row["test"], f"BUILD={tree}/build", f"JOBS={jobs}"],
                               log_path, timeout, environment)
    end = time.time()
    built = last_binary_time(tree / "build")
    build_seconds = (built - start) if built else end - start
    times = {"build": build_seconds, "run": end - start - build_seconds, "cpu": cpu}
    if returncode is None:
        return "time-out", times
    log = log_path.read_text(errors="replace")
    if returncode == 0:
        return "survived", times
    ran = any(mark in log for mark in RUN_FAILURE_MARKS)
    built_badly = any(mark in log for mark in BUILD_ERROR_MARKS)
    if built_badly and not ran:
        return "build error", times
    return "killed" if ran else "unclassified failure", times


def run_proof(key, command, work):
    with (work / f"{key}-proof.log").open("w") as log:
        command = command.replace("$(BUILD)", str(work.parent))
        return subprocess.run(command, shell=True, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="*", help="only rows whose test is listed")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=2, help="build jobs per mutant")
    parser.add_argument("--work", default=str(ROOT / "build/mutants"), help="folder for the copies and logs")
    parser.add_argument("--first", nargs="*", default=[], help="tests whose rows start first, slowest first")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    waived = {}
    if WAIVERS.exists():
        with WAIVERS.open() as handle:
            waived = {row["id"]: row["reason"] for row in csv.DictReader(handle)}
    proofs = {}
    if PROOFS.exists():
        with PROOFS.open() as handle:
            proofs = {row["id"]: row["command"] for row in csv.DictReader(handle)}
    if len(waived) > MOST_WAIVED:
        print(f"FAIL {len(waived)} rows waived, at most {MOST_WAIVED} may be")
        return 1
    if args.tests is not None:
        rows = [row for row in rows if row["test"] in args.tests]
    if not rows:
        print("no mutation rows selected")
        return 1

    # Slow benches start first so that no long row is left to run alone at the end
    rank = {test: place for place, test in enumerate(args.first)}
    order = sorted(rows, key=lambda row: rank.get(row["test"], len(rank)))

    # Each bench is first built and run on the unmodified tree. That run must
    # pass, and it fills the compiler cache, so the rows of the bench compile
    # only the files that their mutation changes.
    tests = list(dict.fromkeys(row["test"] for row in order))
    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        # The proofs take minutes, so they start with the unmodified benches
        proof_futures = {key: pool.submit(run_proof, key, command, work) for key, command in proofs.items()
                         if key in {row["id"] for row in rows}}
        pristine = {pool.submit(run_row, {"id": f"unmodified-{test}", "file": None, "test": test}, work,
                                args.timeout, args.jobs): test for test in tests}
        pending = {}
        clean = {}
        for done in concurrent.futures.as_completed(pristine):
            test = pristine[done]
            clean[test] = done.result()
            for row in order:
                if row["test"] == test:
                    pending[row["id"]] = pool.submit(run_row, row, work, args.timeout, args.jobs)
        results = {key: future.result() for key, future in pending.items()}
        proof_results = {key: future.result() for key, future in proof_futures.items()}
    failures = 0
    for test in tests:
        outcome, times = clean[test]
        shutil.rmtree(work / f"unmodified-{test}", ignore_errors=True)
        print(f"unmodified {test}: {'passed' if outcome == 'survived' else outcome}")
        if outcome != "survived":
            failures += 1
    with (work / "row-times.csv").open("w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "test", "outcome", "build_s", "run_s", "cpu_s"])
        for row in rows:
            outcome, times = results[row["id"]]
            shutil.rmtree(work / row["id"], ignore_errors=True)
            note = ""
            if outcome == "survived" and row["id"] in proofs:
                # An equivalence proof stands in for a kill only while it passes
                proved = proof_results[row["id"]]
                outcome = "proved equivalent" if proved else "survived, proof failed"
                note = f" ({proofs[row['id']]}, log {work / (row['id'] + '-proof.log')})"
            elif outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            ok = outcome in ("killed", "proved equivalent") or (outcome == "survived" and row["id"] in waived)
            spent = ""
            if times:
                spent = f" [build {times['build']:.0f} s, run {times['run']:.0f} s, cpu {times['cpu']:.0f} s]"
                writer.writerow([row["id"], row["test"], outcome, f"{times['build']:.1f}", f"{times['run']:.1f}",
                                 f"{times['cpu']:.1f}"])
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}{note}{spent}")
            failures += 0 if ok else 1
    print(f"all rows: {time.time() - start:.0f} s wall")
    print(f"{len(rows) + len(tests) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
