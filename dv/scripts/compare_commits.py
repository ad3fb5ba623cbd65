#!/usr/bin/env python3

import argparse
import re
import sys

LINE = re.compile(r"core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
RESET_PC = 0x10000000
TOHOST = 0x80000000

# mcycle, mcycleh, cycle, cycleh, time, timeh
MASKED_CSRS = {0xB00, 0xB80, 0xC00, 0xC80, 0xC01, 0xC81}


def parse(path):
    commits = []
    with open(path) as file:
        for number, text in enumerate(file, 1):
            match = LINE.match(text.rstrip("\n"))
            if not match:
                continue
            priv, pc, instr, rest = match.groups()
            tokens = rest.split()
            registers, stores, pending = {}, [], False
            i = 0
            while i < len(tokens):
                token = tokens[i]
                if re.fullmatch(r"x\d+", token) and i + 1 < len(tokens):
                    if token != "x0":
                        registers[int(token[1:])] = int(tokens[i + 1], 16)
                    i += 2
                elif token == "mem":
                    # a store has an address and a value, a load only an address
                    if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                        stores.append((int(tokens[i + 1], 16), tokens[i + 2]))
                        i += 3
                    else:
                        i += 2
                elif token == "pending":
                    pending = True
                    i += 1
                else:
                    i += 2  # CSR write, which the trace does not carry
            commits.append({
                "line": number, "priv": int(priv), "pc": int(pc, 16), "instr": instr,
                "registers": registers, "stores": stores, "pending": pending,
            })
    return commits


def masked(commit):
    instr = int(commit["instr"], 16)
    if len(commit["instr"]) != 8 or instr & 0x7F != 0x73 or (instr >> 12) & 7 == 0:
        return False
    return (instr >> 20) in MASKED_CSRS


def describe(commit):
    if commit is None:
        return "nothing"
    regs = " ".join(f"x{r}=0x{v:08x}" for r, v in sorted(commit["registers"].items()))
    stores = " ".join(f"mem 0x{a:08x} {v}" for a, v in commit["stores"])
    return f"priv {commit['priv']} pc 0x{commit['pc']:08x} (0x{commit['instr']}) {regs} {stores}".rstrip()


def main():
    parser = argparse.ArgumentParser(description="Compare a harness commits.log with a Spike --log-commits log.")
    parser.add_argument("harness", help="commits.log from the harness")
    parser.add_argument("spike", help="commit log from Spike")
    parser.add_argument("--max-report", type=int, default=10)
    args = parser.parse_args()

    dut = parse(args.harness)
    ref = parse(args.spike)

    # Spike's boot ROM runs first.
    start = next((i for i, c in enumerate(ref) if c["pc"] == RESET_PC), None)
    if start is None:
        print(f"FAIL {args.spike}: no commit at the reset PC")
        return 1
    ref = ref[start:]

    # The harness log ends at the TOHOST store; Spike stops before logging it.
    end = next((i for i, c in enumerate(dut) if any(a == TOHOST for a, _ in c["stores"])), None)
    if end is None:
        print(f"FAIL {args.harness}: no committed store to TOHOST")
        return 1
    tohost = dut[end]
    dut = dut[:end]

    errors = []
    for index in range(max(len(dut), len(ref))):
        mine = dut[index] if index < len(dut) else None
        theirs = ref[index] if index < len(ref) else None
        problems = []
        if mine is None or theirs is None:
            problems.append("missing commit")
        else:
            for field in ("priv", "pc", "instr"):
                if mine[field] != theirs[field]:
                    problems.append(field)
            if mine["pending"]:
                problems.append("device load value never returned")
            if not masked(theirs) and mine["registers"] != theirs["registers"]:
                problems.append("register write")
            if masked(theirs) and mine["registers"].keys() != theirs["registers"].keys():
                problems.append("register written")
            if [(a, int(v, 16), len(v)) for a, v in mine["stores"]] != \
               [(a, int(v, 16), len(v)) for a, v in theirs["stores"]]:
                problems.append("store")
        if problems:
            errors.append((index, problems, mine, theirs))
            if len(errors) >= args.max_report or mine is None or theirs is None:
                break

    if errors:
        for index, problems, mine, theirs in errors:
            where = f"harness line {mine['line']}" if mine else "harness end"
            print(f"FAIL commit {index} ({where}): {', '.join(problems)}")
            print(f"  expected {describe(theirs)}")
            print(f"  seen     {describe(mine)}")
        return 1

    print(f"PASS {len(dut)} commits match, TOHOST store at harness line {tohost['line']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
