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
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.csv"
WAIVERS = ROOT / "dv/mutants/waivers.csv"
BUILD_ERROR_MARKS = ("Exiting due to", ": error:", "Cannot find file", "Can't write file")
RUN_FAILURE_MARKS = ("Assertion failed", "FAIL", "failed", "MISMATCH", "mismatch", "watchdog", "Verilog $stop")


def copy_tree(destination, work):
    if destination.exists():
        shutil.rmtree(destination)

    def ignore(folder, names):
        return [name for name in names if name in ("build", ".git") or pathlib.Path(folder, name).resolve() == work]

    shutil.copytree(ROOT, destination, ignore=ignore)


def run_row(row, work, timeout, jobs):
    tree = work / row["id"]
    copy_tree(tree, work)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it; follow it when its text is still unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    # Build errors are told apart from kills by the log afterwards. The row's
    # make must not join the job server of a make that runs other tests.
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    try:
        result = subprocess.run(["make", "-C", str(tree), row["test"], f"BUILD={tree}/build", f"JOBS={jobs}"],
                                capture_output=True, text=True, timeout=timeout, env=environment)
    except subprocess.TimeoutExpired:
        return "time-out"
    log = result.stdout + result.stderr
    (work / f"{row['id']}.log").write_text(log)
    if result.returncode == 0:
        return "survived"
    ran = any(mark in log for mark in RUN_FAILURE_MARKS)
    built_badly = any(mark in log for mark in BUILD_ERROR_MARKS)
    if built_badly and not ran:
        return "build error"
    return "killed" if ran else "unclassified failure"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="*", help="only rows whose test is listed")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=2, help="build jobs per mutant")
    parser.add_argument("--work", default=str(ROOT / "build/mutants"), help="folder for the copies and logs")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    waived = {}
    if WAIVERS.exists():
        with WAIVERS.open() as handle:
            waived = {row["id"]: row["reason"] for row in csv.DictReader(handle)}
    if args.tests is not None:
        rows = [row for row in rows if row["test"] in args.tests]
    if not rows:
        print("no mutation rows selected")
        return 1

    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, work, args.timeout, args.jobs), rows))
    for row, outcome in zip(rows, outcomes):
        shutil.rmtree(work / row["id"], ignore_errors=True)
        ok = outcome == "killed" or (outcome == "survived" and row["id"] in waived)
        note = f" (waived: {waived[row['id']]})" if row["id"] in waived and outcome == "survived" else ""
        print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}{note}")
        failures += 0 if ok else 1
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
