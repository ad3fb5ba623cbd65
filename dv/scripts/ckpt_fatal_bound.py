#!/usr/bin/env python3

import argparse
import os
import shutil
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import check_safety_counts  # noqa: E402
from scrub_counts import BANK, FATAL, FATAL_BOUND, UNIT_CHECKPOINT, write_upsets  # noqa: E402
import scrub_counts  # noqa: E402

CORRECTED = 0
NUM_REGS, BANK_WORDS = 32, 64
T0 = 5
PHASE_WORD = 31  # never written by the program


def harness(args, name, upsets):
    folder = os.path.join(args.out, name)
    extra = []
    if upsets:
        path = write_upsets(folder, [(cycle, target, "-", bit) for cycle, target, bit in upsets])
        extra = [f"+inject={path}", f"+apb_dump_at={max(cycle for cycle, _, _ in upsets) + 200}"]
    status, text = scrub_counts.harness(args, folder, *extra)
    events = check_safety_counts.read_events(os.path.join(folder, "events.log"))
    return folder, status, text, events


def reports(events, error_class, word):
    return [cycle for cycle, kind, item in events if kind == "error" and int(item["unit"]) == UNIT_CHECKPOINT
            and int(item["class"]) == error_class and int(item["addr"], 16) == word]


def rises(events):
    return [cycle for cycle, kind, item in events if kind == "fatal" and item.get("level") == "1"]


def word_path(word):
    return BANK.format(word // NUM_REGS, word % NUM_REGS)


def main():
    parser = argparse.ArgumentParser(description="Checkpoint bank double-bit error to fatal_o when the walker "
                                                 "reads it in the cycle the drain overwrites a bad word.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="ckpt-fatal-bound")
    parser.add_argument("--points", type=int, default=4)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    failures = 0

    def report(name, problems, detail):
        nonlocal failures
        failures += bool(problems)
        print(f"{'PASS' if not problems else 'FAIL'} {name}: {detail}")
        for problem in problems[:10]:
            print(f"  {problem}")

    # RUN WITHOUT UPSETS
    # The drain writes t0 in every cycle of the run of commits below.
    _, status, text, events = harness(args, "plain", [])
    if status != 0:
        print("FAIL ckpt fatal bound: run without upsets does not pass\n  " + "\n  ".join(text[-5:]))
        return 1
    writes = sorted(cycle for cycle, kind, item in events if kind == "commit" and item.get("rd") == str(T0))
    stretch = []
    for cycle in writes:
        stretch = stretch + [cycle] if stretch and cycle == stretch[-1] + 1 else [cycle]
        if len(stretch) >= 1000:
            break
    if len(stretch) < 1000:
        print("FAIL ckpt fatal bound: no run of 1,000 cycles with a t0 write in each")
        return 1

    # WALKER PHASE
    # The walker reports word w in report cycles congruent to w + phase.
    start = stretch[0] + 100
    _, _, _, events = harness(args, "phase", [(start, word_path(PHASE_WORD), 3), (start, word_path(PHASE_WORD), 17)])
    found = reports(events, FATAL, PHASE_WORD)
    if not found:
        print(f"FAIL ckpt fatal bound: no report of word {PHASE_WORD} for the walker phase")
        return 1
    phase = (found[0] - PHASE_WORD) % BANK_WORDS

    worst = 0
    for point in range(args.points):
        # OVERWRITE REPORT
        # Single-bit errors in both bank words of t0. The drain overwrites one
        # of them in the next cycle and reports it. The walker must not reach
        # either word first, and the word it reads then must not be a t0 word.
        base = stretch[0] + 200 + point * 180
        for cycle in range(base, base + BANK_WORDS):
            near = {(report_cycle - phase) % BANK_WORDS for report_cycle in range(cycle, cycle + 5)}
            if T0 not in near and T0 + NUM_REGS not in near:
                break
        t0_words = [T0, T0 + NUM_REGS]
        single = [(cycle, word_path(word), 7 + word % 16) for word in t0_words]
        _, _, _, events = harness(args, f"overwrite_{point}", single)
        overwrite = sorted(at for word in t0_words for at in reports(events, CORRECTED, word))
        if not overwrite or overwrite[0] > cycle + 4:
            report(f"point_{point}", [f"no overwrite report of t0 within 4 cycles of {cycle}: {overwrite[:2]}"], "")
            continue
        meet = overwrite[0]
        target = (meet - phase) % BANK_WORDS
        if target in t0_words:
            report(f"point_{point}", [f"walker reads t0 word {target} at the overwrite report"], "")
            continue

        # WALKER MEETS THE OVERWRITE REPORT
        # The double-bit error lands just after the walker last read the word,
        # so the walker finds it 64 cycles later in the overwrite report cycle.
        upset = meet - 1 - BANK_WORDS
        folder, status, text, events = harness(
            args, f"meet_{point}", single + [(upset, word_path(target), 11), (upset, word_path(target), 30)])
        problems = [line for line in text if line.startswith("FAIL cycle")]
        ends = [item.get("status") for _, kind, item in events if kind == "end"]
        if ends != ["dumped"]:
            problems.append(f"run ended with {ends}, expected the dump after the fatal error")
        if sorted(at for word in t0_words for at in reports(events, CORRECTED, word))[:1] != [meet]:
            problems.append(f"overwrite report of t0 moved from cycle {meet}")
        fatal_reports = reports(events, FATAL, target)
        if not fatal_reports or (fatal_reports[0] - meet) % BANK_WORDS != 0 or fatal_reports[0] < meet:
            problems.append(f"word {target} reported at {fatal_reports[:1]}, expected a walker report at {meet} "
                            f"or a later pass")
        fatal = rises(events)
        latency = fatal[0] - upset if fatal else None
        if latency is None:
            problems.append("fatal_o never rose")
        else:
            worst = max(worst, latency)
            if latency > FATAL_BOUND:
                problems.append(f"fatal_o rose {latency} cycles after the upset, bound {FATAL_BOUND}")
            if fatal_reports and fatal[0] != fatal_reports[0] + 1:
                problems.append(f"fatal_o rose at {fatal[0]}, report at {fatal_reports[0]}, expected the next cycle")
        try:
            count_problems, _ = check_safety_counts.check(folder, quiet=True)
            problems += count_problems
        except (OSError, ValueError, KeyError) as error:
            problems.append(f"count check: {error}")
        report(f"point_{point}", problems, f"word {target} upset at {upset}, t0 words at {cycle}, overwrite "
               f"report at {meet}, fatal_o {latency} cycles after the upset")

    print(f"checkpoint bank double-bit error to fatal_o with the walker beside an overwrite report: worst "
          f"{worst} cycles over {args.points} points, bound {FATAL_BOUND}")
    print(f"test-top-ckpt-fatal-bound: {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
