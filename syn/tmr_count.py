#!/usr/bin/env python3
"""Replica count on a synthesized or routed netlist: every surviving protected bit is three flops."""
import argparse
import os
import re
import subprocess
import sys
import tempfile

parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("seq_lib")
parser.add_argument("--top", default="gs_subsystem")
args = parser.parse_args()
NETLIST = args.netlist
SEQ_LIB = args.seq_lib
TOP = args.top

# The bits are counted in the design as the flow read it, which the flow keeps
# beside the netlist, so that later edits of the tree do not enter the count
DESIGN = os.path.join(os.path.dirname(NETLIST), "1_1_yosys_canonicalize.rtlil")


def yosys(script, selection):
    with tempfile.NamedTemporaryFile("r", suffix=".txt") as listing:
        full = f"{script}; tee -q -o {listing.name} select -list {selection}"
        result = subprocess.run(["yosys", "-q", "-p", full], capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"FAIL yosys: {result.stderr.strip()[-400:]}")
        return listing.read()


rtl = yosys(f"read_rtlil {DESIGN}; hierarchy -top {TOP}; proc; flatten; splitnets",
            "w:*rep_a_q* w:$* %d")
rtl_bits = {re.sub(r"\.rep_a_q", "", line.strip().split("/", 1)[-1]) for line in rtl.splitlines()
            if "rep_a_q" in line}

counts = {}
kept = {}
for replica in "abc":
    out = yosys(f"read_liberty -lib {SEQ_LIB}; read_verilog -lib syn/fakeram7_2048x39_bb.v; "
                f"read_verilog {NETLIST}; hierarchy -top {TOP}",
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
