#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import check_safety_counts  # noqa: E402

WDT_OPEN, WDT_CLOSE, WDT_CTRL, WDT_KICK = 0x00020, 0x00024, 0x00028, 0x0002C
WDT_KEY = 0x4B1C0DE5
DTCM_WINDOW = 0x50000
FIRST_WORD, WORDS = 192, 16  # DTCM words the program stores to
WRITE_VALUE = 0xC0FFEE00
SECOND_WRITE_DELAY = 100  # a second write once the released stores have drained
READ_DELAY = 200
CANDIDATES = 2


def run(args, folder, schedule, max_cycles):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    with open(os.path.join(folder, "window.apb"), "w") as file:
        file.write("".join(f"{edge} {kind} 0x{address:05x}" + (f" 0x{data:08x}" if kind == "write" else "") + "\n"
                           for edge, kind, address, data in schedule))
    command = [args.harness, f"+elf={args.elf}", f"+out={folder}", f"+seed={args.seed}", "+axi_latency=0:0",
               f"+max_cycles={max_cycles}", f"+apb={os.path.join(folder, 'window.apb')}", "+tcm_trace"]
    with open(os.path.join(folder, "harness.out"), "w") as out:
        subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
    events = check_safety_counts.read_events(os.path.join(folder, "events.log"))
    accesses = []
    with open(os.path.join(folder, "tcm.log")) as file:
        for line in file:
            words = line.split()
            if len(words) == 5 and words[1] == "d" and words[4].isdigit():
                accesses.append((int(words[0]), words[2], words[3], int(words[4])))
    return events, accesses


def watchdog_setup():
    return [(100, "write", WDT_OPEN, 0x100000), (110, "write", WDT_CLOSE, 0x200000), (120, "write", WDT_CTRL, 1)]


def one(args, word, kick, start):
    """A fatal error from an early watchdog kick after edge kick, a window write
    of the word started after edge start, a second one after the drains and a
    window read of the word after both."""
    folder = os.path.join(args.out, f"word_{word}_kick_{kick}_write_{start}")
    value = WRITE_VALUE | (start & 0xFF)
    address = DTCM_WINDOW + 4 * word
    second = value ^ 0xFF000000
    schedule = watchdog_setup() + [(kick, "write", WDT_KICK, WDT_KEY), (start, "write", address, value),
                                   (start + SECOND_WRITE_DELAY, "write", address, second),
                                   (start + READ_DELAY, "read", address, 0)]
    events, accesses = run(args, folder, schedule, start + READ_DELAY + 100)
    accesses = [(cycle, port, kind) for cycle, port, kind, number in accesses if number == word]
    problems = []
    fatal = [cycle for cycle, kind, item in events if kind == "fatal" and item["level"] == "1"]
    window = [(cycle, item) for cycle, kind, item in events if kind == "apb" and int(item["addr"], 16) == address]
    writes = [(cycle, item) for cycle, item in window if item["write"] == "1"]
    reads = [(cycle, item) for cycle, item in window if item["write"] == "0"]
    if not fatal:
        problems.append("no fatal error")
    if len(writes) != 2 or len(reads) != 1:
        problems.append(f"{len(writes)} window writes and {len(reads)} window reads completed, expected two and one")
        return folder, (word, kick, start), None, problems, None
    write_done, write = writes[0]
    refused = write["slverr"] == "1"
    second_done, second_write = writes[1]
    if second_write["slverr"] == "1":
        problems.append(f"window write at edge {second_done} refused after the released stores drained")
    elif reads[0][1]["slverr"] == "1":
        problems.append("window read refused")
    elif int(reads[0][1]["data"], 16) != second:
        problems.append(f"window write of 0x{second:08x} answered OKAY at edge {second_done}, "
                        f"window read returns {reads[0][1]['data']}")

    # The case: a drain to the word after the scrubber read it and before the
    # window write completed, whether the write was refused or performed.
    grant = write_done - 1
    scrub_reads = [cycle for cycle, port, kind in accesses if port == "scrub" and kind == "r" and cycle < grant]
    case = None
    if scrub_reads:
        drains = [cycle for cycle, port, kind in accesses if port == "core" and kind == "w"
                  and scrub_reads[-1] < cycle < write_done]
        if drains:
            case = (scrub_reads[-1], drains[-1], grant, refused)

    # Every accepted window write reaches the port at its grant, and no store
    # drains to the word after it
    for done, item in writes:
        if item["slverr"] == "1":
            continue
        if not any(cycle == done - 1 and port == "scrub" and kind == "w" for cycle, port, kind in accesses):
            problems.append(f"no write of the word on the DTCM port at edge {done - 1}")
        late = [cycle for cycle, port, kind in accesses if port == "core" and kind == "w" and cycle >= done - 1]
        if late:
            problems.append(f"a drain to the word at edge {late[0]}, after the window write granted at {done - 1}")
    return folder, (word, kick, start), (fatal[0] if fatal else None, write_done, refused), problems, case


def main():
    parser = argparse.ArgumentParser(description="Window writes after a fatal error, swept around the scrub read "
                                                 "of a word that released stores drain to.")
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="window-write")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)

    # PROBE
    # A run without the fatal error gives the scrub reads of the words that
    # have a drain to them within the next twelve cycles, the span in which
    # the scrubber takes a window request.
    _, accesses = run(args, os.path.join(args.out, "probe"), watchdog_setup(), 21000)
    candidates = []
    for cycle, port, kind, word in accesses:
        if port == "scrub" and kind == "r" and FIRST_WORD <= word < FIRST_WORD + WORDS and any(
                number == word and who == "core" and what == "w" and cycle < later <= cycle + 11
                for later, who, what, number in accesses):
            candidates.append((cycle, word))
    if not candidates:
        print("FAIL probe: no scrub read of a stored word with a drain to it right after")
        print("test-top-window-write: 0 passed, 1 failed")
        return 1
    candidates = candidates[:CANDIDATES]
    print("probe: scrub reads with a drain to the same word after them: " +
          ", ".join(f"word {word} at edge {cycle}" for cycle, word in candidates))

    # SWEEP
    # The kick moves from twelve edges before the scrub read to the read, and
    # the window write starts from four edges before it to ten after, so the
    # grant falls before, between and after the drains.
    cases = [(word, read - before, read + offset) for read, word in candidates
             for before in range(12, 0, -2) for offset in range(-4, 11)]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda case: one(args, *case), cases))
    failed = landed = refused = 0
    for folder, (word, kick, start), timing, problems, case in results:
        landed += case is not None
        refused += bool(timing and timing[2])
        if problems:
            failed += 1
            where = f"fatal at edge {timing[0]}, write done at edge {timing[1]}" if timing else ""
            if case:
                where += f", scrub read at {case[0]}, drain at {case[1]}, window write done at {case[2] + 1}"
            print(f"FAIL word {word} kick {kick} write {start}: {'; '.join(problems)} ({where})")
    print(f"{len(results)} runs, {landed} with a drain between the scrub read and the end of the window write, "
          f"{refused} writes refused")
    if landed == 0:
        print("FAIL no run put a drain between the scrub read of the word and the first window write")
        failed += 1
    print(f"test-top-window-write: {len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
