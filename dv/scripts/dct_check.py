#!/usr/bin/env python3
"""Check the DCT program's coefficients against a floating-point DCT in NumPy.

The coefficients are taken from the stores in a commit log, so the same check
applies to the reference model, Spike and the harness. Each reference value is
the orthonormal 2-D DCT-II of the block, rounded half away from zero and
clipped to 12 bits. A program output passes when it is within one unit of it.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_dct_inputs  # noqa: E402

OUTPUT_MIN = -2048
OUTPUT_MAX = 2047
TOLERANCE = 1
STORE = re.compile(r"\(0x[0-9a-f]+\).* mem 0x([0-9a-f]{8}) 0x([0-9a-f]+)\s*$")


def reference(block):
    k = np.arange(8)[:, None]
    n = np.arange(8)[None, :]
    basis = np.sqrt(2 / 8) * np.cos((2 * n + 1) * k * np.pi / 16)
    basis[0, :] /= np.sqrt(2)
    exact = basis @ block.astype(np.float64) @ basis.T
    rounded = np.sign(exact) * np.floor(np.abs(exact) + 0.5)
    return np.clip(rounded, OUTPUT_MIN, OUTPUT_MAX).astype(np.int64)


def symbol(elf, name, nm):
    listing = subprocess.run([nm, "-S", elf], check=True, capture_output=True, text=True).stdout
    for line in listing.splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[3] == name:
            return int(fields[0], 16), int(fields[1], 16)
    sys.exit(f"FAIL no symbol {name} in {elf}")


def outputs_from_log(path, base, size):
    memory = {}
    with open(path) as log:
        for line in log:
            match = STORE.search(line)
            if not match:
                continue
            address = int(match.group(1), 16)
            digits = match.group(2)
            value = int(digits, 16)
            for i in range(len(digits) // 2):
                if base <= address + i < base + size:
                    memory[address + i] = (value >> (8 * i)) & 0xFF
    missing = [a for a in range(base, base + size) if a not in memory]
    if missing:
        sys.exit(f"FAIL {len(missing)} output bytes never stored, first at 0x{missing[0]:08x}")
    raw = bytes(memory[a] for a in range(base, base + size))
    return np.frombuffer(raw, dtype="<i2").astype(np.int64).reshape(-1, 8, 8)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--elf", default="build/programs/dct.elf")
    parser.add_argument("--commits", help="commit log to check; by default the reference model is run")
    parser.add_argument("--model", default="build/model-ref/gs_ref_model")
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    args = parser.parse_args()

    for path in [args.elf] + ([] if args.commits else [args.model]):
        if not os.path.exists(path):
            sys.exit(f"FAIL {path} not found (make programs model-build)")
    base, size = symbol(args.elf, "dct_output", args.nm)

    if args.commits:
        outputs = outputs_from_log(args.commits, base, size)
    else:
        with tempfile.TemporaryDirectory() as folder:
            log = os.path.join(folder, "commits.log")
            run = subprocess.run([args.model, "--quiet", args.elf, "--log", log], capture_output=True, text=True)
            print(run.stdout.strip())
            if run.returncode != 0:
                sys.exit(f"FAIL reference model exited with {run.returncode}")
            outputs = outputs_from_log(log, base, size)

    blocks = gen_dct_inputs.blocks()
    if len(blocks) != len(outputs):
        sys.exit(f"FAIL {len(outputs)} output blocks, {len(blocks)} input blocks")

    failures = 0
    exact = 0
    for (name, block), output in zip(blocks, outputs):
        expected = reference(block)
        error = np.abs(output - expected)
        exact += int(np.sum(error == 0))
        for row, col in zip(*np.nonzero(error > TOLERANCE)):
            failures += 1
            if failures <= 10:
                print(f"FAIL {name} coefficient ({row},{col}): expected {expected[row, col]}, seen {output[row, col]}")
    total = outputs.size
    if failures:
        sys.exit(f"FAIL {failures} of {total} coefficients off by more than {TOLERANCE}")
    print(f"PASS {total} coefficients within {TOLERANCE} of the NumPy DCT, {exact} exact")


if __name__ == "__main__":
    main()
