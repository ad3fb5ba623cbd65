#!/usr/bin/env python3
"""Layout figures of each unit from the flow's reports, as one table."""
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^(WC|BC) (setup|hold) slack (-?[0-9.]+) ps$")
UNROUTED_LINE = re.compile(r"^unrouted nets ([0-9]+)$")


class Missing(Exception):
    pass


def metrics(path, keys):
    if not os.path.exists(path):
        raise Missing(f"no {path}")
    with open(path) as handle:
        data = json.load(handle)
    absent = [key for key in keys if key not in data]
    if absent:
        raise Missing(f"{path} has no {', '.join(absent)}")
    return [data[key] for key in keys]


def corners(path):
    if not os.path.exists(path):
        raise Missing(f"no {path}")
    slack = {}
    unrouted = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            corner = CORNER_LINE.match(line)
            nets = UNROUTED_LINE.match(line)
            if corner:
                slack[corner.group(1), corner.group(2)] = float(corner.group(3))
            elif nets:
                unrouted = int(nets.group(1))
            elif line:
                raise Missing(f"{path}: unparsed line '{line}'")
    absent = [f"{c} {k}" for c in CORNERS for k in ("setup", "hold") if (c, k) not in slack]
    if absent or unrouted is None:
        raise Missing(f"{path} has no {', '.join(absent) or 'unrouted net count'}")
    return slack, unrouted


def replicas(path):
    if not os.path.exists(path):
        raise Missing(f"no {path}")
    with open(path) as handle:
        text = handle.read()
    bits = re.search(r"^protected bits in the RTL: ([0-9]+)$", text, re.M)
    flops = re.findall(r"^replica [abc]: ([0-9]+) flops$", text, re.M)
    verdict = text.strip().splitlines()[-1] if text.strip() else ""
    if not bits or len(flops) != 3 or not verdict.startswith(("PASS", "FAIL")):
        raise Missing(f"{path} is incomplete")
    return int(bits.group(1)), [int(count) for count in flops], verdict.startswith("PASS")


def unit_figures(folder):
    unit = os.path.basename(os.path.normpath(folder))
    logs = os.path.join(folder, "logs", "asap7", unit, "base")
    reports = os.path.join(folder, "reports", "asap7", unit, "base")
    with open(os.path.join(folder, "commit.txt")) as handle:
        commit = handle.readline().strip()
    # Tap cells are left out of the cell count, because they only grow with the die
    stdcells, taps, macros, area, utilization = metrics(
        os.path.join(logs, "6_report.json"),
        ["finish__design__instance__count__stdcell", "finish__design__instance__count__class:tap_cell",
         "finish__design__instance__count__macros", "finish__design__instance__area",
         "finish__design__instance__utilization"])
    cells = stdcells - taps
    (drc,) = metrics(os.path.join(logs, "5_2_route.json"), ["detailedroute__route__drc_errors"])
    slack, unrouted = corners(os.path.join(reports, "6_corners.rpt"))
    bits, flops, replicas_pass = replicas(os.path.join(folder, "tmr_count.log"))
    met = (drc == 0 and unrouted == 0 and replicas_pass
           and all(value >= 0 for value in slack.values()))
    row = [unit, commit, f"{cells:,}" + (f" + {macros} RAM" if macros else ""),
           f"{area:,.0f}", f"{100 * utilization:.1f}%"]
    row += [f"{slack[corner, check]:+.1f}" for corner in CORNERS for check in ("setup", "hold")]
    row += [str(drc), str(unrouted), f"{bits} x 3" if replicas_pass else f"FAIL {flops}",
            "met" if met else "missed"]
    return row, met


HEADER = ["unit", "commit", "cells", "area (um2)", "utilization", "WC setup (ps)", "WC hold (ps)",
          "BC setup (ps)", "BC hold (ps)", "DRC", "unrouted", "replicas", "result"]

status = 0
print("| " + " | ".join(HEADER) + " |")
print("|" + "---|" * len(HEADER))
for folder in sys.argv[1:]:
    try:
        row, met = unit_figures(folder)
    except (Missing, OSError, ValueError) as error:
        print(f"FAIL {folder}: {error}", file=sys.stderr)
        status = 1
        continue
    print("| " + " | ".join(row) + " |")
    if not met:
        status = 1
if len(sys.argv) < 2:
    print("FAIL no unit folder given", file=sys.stderr)
    status = 1
sys.exit(status)
