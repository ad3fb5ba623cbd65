#!/usr/bin/env python3
"""Replica count after synthesis: every surviving protected bit is three flops."""
import re
import subprocess
import sys
import tempfile

NETLIST = sys.argv[1]
SEQ_LIB = sys.argv[2]


def yosys(script, selection):
    with tempfile.NamedTemporaryFile("r", suffix=".txt") as listing:
        full = f"{script}; tee -q -o {listing.name} select -list {selection}"
        result = subprocess.run(["yosys", "-q", "-p", full], capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"FAIL yosys: {result.stderr.strip()[-400:]}")
        return listing.read()


def bit_names(lines):
    names = set()
    for line in lines:
        line = line.strip()
        match = re.match(r"^(?:gs_subsystem/)?\\?(\S+?)(?: \[(\d+)\])?$", line)
        if match and "rep_" in line:
            names.add(f"{match.group(1)}[{match.group(2) or 0}]".replace(".rep_a_q", ""))
    return names


rtl = yosys("script syn/tmr_rtl.ys", "w:*rep_a_q* w:$* %d")
rtl_bits = {re.sub(r"\.rep_a_q", "", line.strip().split("/", 1)[-1]) for line in rtl.splitlines()
            if "rep_a_q" in line}

counts = {}
kept = {}
for replica in "abc":
    out = yosys(f"read_liberty -lib {SEQ_LIB}; read_verilog -lib syn/fakeram7_2048x39_bb.v; "
                f"read_verilog {NETLIST}; hierarchy -top gs_subsystem",
                f"w:*rep_{replica}_q* %ci1:+[Q] t:DFF* %i %co1:+[Q] w:*rep_{replica}_q* %i")
    wires = {re.sub(rf"\.rep_{replica}_q", "", line.strip().split("/", 1)[-1]) for line in out.splitlines()
             if f"rep_{replica}_q" in line}
    kept[replica] = wires
    counts[replica] = len(wires)

print(f"protected bits in the RTL: {len(rtl_bits)}")
for replica in "abc":
    print(f"replica {replica}: {counts[replica]} flops")
same = kept["a"] == kept["b"] == kept["c"]
removed = sorted(rtl_bits - kept["a"])
print(f"bits removed from all three replicas by synthesis: {len(removed)}")
for name in removed:
    print(f"  {name}")
if not rtl_bits or not kept["a"]:
    print("FAIL no protected bit found")
    sys.exit(1)
if not same or not kept["a"] <= rtl_bits:
    print("FAIL the three replicas do not hold the same bits")
    sys.exit(1)
print("PASS every protected bit that survives synthesis is three flops")
