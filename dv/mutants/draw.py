#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic, and each line gets the first operator of a
fixed list that applies to it. New rows are appended; existing rows are kept.
"""
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.csv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# Unit test that must kill a fault in each file group
UNIT_TESTS = {
    "rtl/core/gs_fe": "test-frontend",
    "rtl/core/gs_frontend": "test-frontend",
    "rtl/core/gs_btb": "test-frontend",
    "rtl/core/gs_ras": "test-frontend",
    "rtl/core/gs_rvc": "test-frontend",
    "rtl/core/gs_decode": "test-decode",
    "rtl/core/gs_regfile": "test-decode",
    "rtl/core/gs_alu": "test-execute",
    "rtl/core/gs_mul": "test-execute",
    "rtl/core/gs_div": "test-execute",
    "rtl/core/gs_execute": "test-execute",
    "rtl/core/gs_ex_": "test-execute",
    "rtl/core/gs_writeback": "test-writeback",
    "rtl/core/gs_csr": "test-writeback",
    "rtl/core/gs_pmp": "test-writeback",
    "rtl/core/gs_wb_": "test-writeback",
    "rtl/lsu/": "test-lsu",
    "rtl/ckpt/": "test-checkpoint",
    "rtl/common/gs_tmr": "test-tmr",
    "rtl/common/gs_secded": "test-secded",
    "rtl/timebase/": "test-timebase",
    "rtl/scrub/": "test-scrubber",
    "rtl/safety/": "test-safety",
}

RTL_FOLDERS = ("rtl/core", "rtl/lsu", "rtl/ckpt", "rtl/common", "rtl/timebase", "rtl/scrub", "rtl/safety")

# Fixed operator list, tried in this order
OPERATORS = [
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r"(?<![<=!])<(?![<=])", "<="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|!~^])!(?!=)", ""),
    (r"(?<![&~])&(?![&])", "|"),
    (r"(?<![|~])\|(?![|])", "&"),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b\w*(valid|ready|stall|hold|flush|kill|bubble|req|gnt|commit|state|pending|full|empty|busy|"
    r"redirect|enable|en_i|we|wen|issue|release|discard|rollback|retire|trap|wait|grant|sel)\w*\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|typedef|input|output|logic|wire|"
                  r"function|endfunction|`|\)|\(|end|begin|case|default|generate|for\s*\(genvar)")


def unit_test(path):
    for prefix, test in UNIT_TESTS.items():
        if path.startswith(prefix):
            return test
    return None


def candidates(folders):
    pools = {"control": [], "data": []}
    files = sorted(p for d in folders
                   for p in (ROOT / d).glob("gs_*.sv") if not p.name.endswith("_checker.sv"))
    for path in files:
        rel = str(path.relative_to(ROOT))
        if unit_test(rel) is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if SKIP.match(code) or not code.strip():
                continue
            if "assign" not in code and "=" not in code and "if" not in code:
                continue
            if not any(re.search(pattern, code) for pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            pools[kind].append(f"{rel}:{number}")
    return pools


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return new_code + sep + comment
    return None


def shuf(items, count, seed_name):
    # shuf reads its randomness from a byte stream expanded from the named seed
    stream = b"".join(hashlib.sha256(f"{seed_name}-{block}".encode()).digest() for block in range(2048))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--draw", default="draw-1", help="names the seeds of this draw")
    parser.add_argument("--folder", action="append", choices=RTL_FOLDERS,
                        help="draw only from these RTL folders (a unit's share); default every folder")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    pools = candidates(args.folder or RTL_FOLDERS)
    half = args.count // 2
    drawn = [("control", c) for c in shuf(pools["control"], half, f"mutants-control-{args.draw}")]
    drawn += [("data", c) for c in shuf(pools["data"], args.count - half, f"mutants-data-{args.draw}")]

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, location in drawn:
        rel, number = location.rsplit(":", 1)
        if (rel, number) in taken:
            continue
        old = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        new = mutate(old)
        if new is None or new == old:
            continue
        rows.append({"id": f"M{next_id:02d}", "file": rel, "line": number, "kind": kind,
                     "old": old.strip(), "new": new.strip(), "test": unit_test(rel)})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
