#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys
import textwrap

TARGET = 90.0
CODE_TYPES = ("line", "branch")
RECORD = re.compile(r"C '(.*)' (\d+)")
SUMMARY_ROW = re.compile(r"\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)")
WAIVER_KEYS = ("file", "match", "then", "lines", "kinds", "reason")


class ParseError(Exception):
    pass


# TOOL OUTPUT

def read_points(path):
    points = []
    for number, text in enumerate(pathlib.Path(path).read_text(encoding="utf-8").split("\n"), 1):
        if not text or text.startswith("#"):
            continue
        match = RECORD.fullmatch(text)
        if not match:
            raise ParseError(f"{path}:{number}: not a coverage record")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, separator, value = item.partition("\x02")
            if not separator:
                raise ParseError(f"{path}:{number}: field without a value")
            fields[name] = value
        if not {"f", "l", "t"} <= fields.keys():
            raise ParseError(f"{path}:{number}: record without file, line or type")
        points.append((fields, int(match.group(2))))
    if not points:
        raise ParseError(f"{path}: no coverage records")
    return points


def span(fields):
    # S lists the source lines of the block, as in "4-5,9"
    lines = {int(fields["l"])}
    for item in fields.get("S", fields["l"]).split(","):
        first, _, last = item.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ParseError(f"unreadable line span {fields.get('S')!r} in {fields['f']}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def check_against_tool(points, summary_path, info_path):
    # Point totals must equal the tool's summary, and the highest count on each
    # source line must equal its lcov line record.
    totals = {}
    for text in pathlib.Path(summary_path).read_text().splitlines():
        match = SUMMARY_ROW.fullmatch(text)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    info, source = {}, None
    for text in pathlib.Path(info_path).read_text().splitlines():
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            info[(source, int(line))] = int(count)
    if not info:
        raise ParseError(f"{info_path}: no line records")
    for kind in CODE_TYPES:
        if kind not in totals:
            raise ParseError(f"{summary_path}: no {kind} row in the verilator_coverage summary")
        hit = sum(1 for fields, count in points if fields["t"] == kind and count > 0)
        total = sum(1 for fields, _ in points if fields["t"] == kind)
        if (hit, total) != totals[kind]:
            raise ParseError(f"{kind}: {hit}/{total} points read, the summary gives {'/'.join(map(str, totals[kind]))}")

    # The lcov output counts a point on its own line and on its block
    highest = {}
    for fields, count in points:
        for line in span(fields):
            highest[(fields["f"], line)] = max(highest.get((fields["f"], line), 0), count)
    if highest != info:
        raise ParseError(f"line counts differ from the lcov output, for example "
                         f"{sorted(set(highest.items()) ^ set(info.items()))[:3]}")


def merge_hierarchies(points, root):
    # Unit benches and the harness reach one source line through different
    # hierarchies, so a point is keyed by its place in the source.
    merged = collections.defaultdict(int)
    for fields, count in points:
        name = pathlib.Path(fields["f"])
        if name.is_absolute():
            try:
                name = name.resolve().relative_to(root)
            except ValueError:
                pass
        merged[(str(name), int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
                fields.get("S", fields["l"]))] += count
    return merged


def is_rtl(name):
    return name.startswith("rtl/") and not name.startswith("rtl/sim/")


def is_design(name):
    # The bound checkers count for their cover properties only
    return is_rtl(name) and not name.endswith("_checker.sv")


# WAIVERS

class Waiver:
    def __init__(self, fields, where, root):
        missing = {"file", "match", "lines", "reason"} - fields.keys()
        if missing:
            raise ParseError(f"{where}: waiver without {', '.join(sorted(missing))}")
        if not fields["lines"].isdigit() or int(fields["lines"]) < 1:
            raise ParseError(f"{where}: lines must be a positive count")
        if not fields["reason"]:
            raise ParseError(f"{where}: waiver without a reason")
        self.kinds = set(fields.get("kinds", "line branch user").split())
        if not self.kinds or not self.kinds <= {"line", "branch", "user"}:
            raise ParseError(f"{where}: kinds must be line, branch or user")
        self.name, self.count, self.reason, self.where = fields["file"], int(fields["lines"]), fields["reason"], where

        # The waiver follows its line by text, because the RTL moves under it.
        # A line that is not unique is found as the next one after a unique line.
        path = root / self.name
        if not path.exists():
            raise ParseError(f"{where}: {self.name} does not exist")
        source = [text.strip() for text in path.read_text().splitlines()]
        numbers = [number for number, text in enumerate(source, 1) if text == fields["match"]]
        if len(numbers) != 1:
            raise ParseError(f"{where}: {len(numbers)} lines of {self.name} read {fields['match']!r}, one expected")
        self.first = numbers[0]
        if "then" in fields:
            later = [number for number, text in enumerate(source, 1) if number > self.first and text == fields["then"]]
            if not later:
                raise ParseError(f"{where}: no line reads {fields['then']!r} after {self.name}:{self.first}")
            self.first = later[0]

    def covers(self, name, line, kind):
        return name == self.name and self.first <= line < self.first + self.count and kind in self.kinds


def read_waivers(path, root):
    waivers, fields, start = [], {}, None
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines() + [""], 1):
        if text.startswith("#"):
            continue
        if not text.strip():
            if fields:
                waivers.append(Waiver(fields, f"{path}:{start}", root))
                fields = {}
            continue
        key, separator, value = text.partition(":")
        if not separator or key not in WAIVER_KEYS or key in fields:
            raise ParseError(f"{path}:{number}: not a waiver field")
        fields[key] = value.strip()
        start = start if len(fields) > 1 else number
    return waivers


def apply_waivers(merged, waivers):
    # Every waiver must take out at least one point, and none that was reached
    kept, taken, problems = {}, collections.defaultdict(list), []
    for key, count in merged.items():
        waiver = next((waiver for waiver in waivers if waiver.covers(key[0], key[1], key[3])), None)
        if waiver is None:
            kept[key] = count
        else:
            taken[waiver].append((key, count))
    for waiver in waivers:
        points = taken.get(waiver, [])
        if not points:
            problems.append(f"{waiver.where}: no coverage point on {waiver.name}:{waiver.first}")
        reached = [key for key, count in points if count > 0]
        if reached:
            problems.append(f"{waiver.where}: {len(reached)} waived points on {waiver.name}:{waiver.first} reached")
    return kept, taken, problems


# REPORT

def cell(row, kind):
    hit, total = row[kind + "_hit"], row[kind + "_total"]
    return f"{hit:>8}/{total:<6}{f'{100.0 * hit / total:.1f}%' if total else '-':>8}"


def print_table(merged, rtl_files):
    tally = collections.defaultdict(collections.Counter)
    for (name, _, _, kind, _, _), count in merged.items():
        if is_design(name) and kind in CODE_TYPES:
            tally[name][kind + "_total"] += 1
            tally[name][kind + "_hit"] += count > 0
    if not tally:
        raise ParseError("no line or branch point in a design file")
    width = max(len(name) for name in tally) + 2
    print(f"{'file':<{width}}{'line points':>23}{'branch points':>23}\n{'-' * (width + 46)}")
    total = collections.Counter()
    for name in sorted(tally):
        total.update(tally[name])
        print(f"{name:<{width}}{cell(tally[name], 'line')}{cell(tally[name], 'branch')}")
    print(f"{'-' * (width + 46)}\n{'total':<{width}}{cell(total, 'line')}{cell(total, 'branch')}")
    without = sorted(set(rtl_files) - set(tally))
    if without:
        print(f"\ndesign files without line or branch points ({len(without)}):")
        print(textwrap.fill(" ".join(without), width=100, initial_indent="  ", subsequent_indent="  "))
    return total


def print_cover_properties(merged, taken):
    covers = sorted((key, count) for key, count in merged.items() if is_rtl(key[0]) and key[3] == "user")
    waived = sorted(key for points in taken.values() for key, _ in points if key[3] == "user")
    if not covers:
        raise ParseError("no cover property in the coverage data")
    missed = [key for key, count in covers if count == 0]
    print(f"\ncover properties: {len(covers) - len(missed)} of {len(covers)} reached, {len(waived)} waived")
    width = max(len(f"{key[0]}:{key[1]}") for key, _ in covers) + 2
    for (name, line, _, _, label, _), count in covers:
        print(f"  {f'{name}:{line}':<{width}}{label:<40}{count:>10}")
    return missed


def print_waivers(waivers, taken):
    print(f"\nexclusions ({len(waivers)}):")
    for waiver in waivers:
        kinds = collections.Counter(key[3] for key, _ in taken.get(waiver, []))
        points = ", ".join(f"{number} {kind}" for kind, number in sorted(kinds.items())) or "no points"
        last = waiver.first + waiver.count - 1
        print(f"  {waiver.name}:{waiver.first}{'' if last == waiver.first else f'-{last}'}  {points}")
        print(textwrap.fill(waiver.reason, width=100, initial_indent="    ", subsequent_indent="    "))


def print_groups(merged, count, root):
    lines = collections.defaultdict(set)
    for (name, line, _, kind, _, lines_text), hits in merged.items():
        if is_design(name) and kind in CODE_TYPES and hits == 0:
            lines[name].update(span({"f": name, "l": lines_text.split("-")[0].split(",")[0], "S": lines_text}))
    groups = []
    for name, numbers in lines.items():
        numbers = sorted(numbers)
        members, previous = [numbers[0]], numbers[0]
        for number in numbers[1:]:
            # A blank line or an end between two uncovered lines keeps the group
            if number - previous > 2:
                groups.append((name, members))
                members = []
            members.append(number)
            previous = number
        groups.append((name, members))
    groups.sort(key=lambda group: (-len(group[1]), group[0], group[1][0]))
    print(f"\nlargest groups of uncovered lines ({min(count, len(groups))} of {len(groups)} groups):")
    for name, members in groups[:count]:
        source = (root / name).read_text().splitlines() if (root / name).exists() else []
        first = source[members[0] - 1].strip() if len(source) >= members[0] else ""
        print(f"  {name}:{members[0]}-{members[-1]}  {len(members)} lines  {first[:60]}")


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage per RTL file")
    parser.add_argument("data", help="merged coverage file written by verilator_coverage --write")
    parser.add_argument("--summary", required=True, help="output of verilator_coverage --report summary")
    parser.add_argument("--info", required=True, help="output of verilator_coverage --write-info")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--groups", type=int, default=10, help="uncovered line groups to list")
    parser.add_argument("--started", help="file touched when the runs began")
    parser.add_argument("--waivers", required=True, help="exclusions with their reasons")
    args = parser.parse_args()
    root = pathlib.Path(args.root).resolve()
    rtl_files = [str(path.relative_to(root)) for path in sorted((root / "rtl").rglob("*.sv"))
                 if is_design(str(path.relative_to(root)))]
    try:
        points = read_points(args.data)
        check_against_tool(points, args.summary, args.info)
        merged = merge_hierarchies(points, root)
        waivers = read_waivers(args.waivers, root)
        kept, taken, problems = apply_waivers(merged, waivers)
        total = print_table(kept, rtl_files)
        missed = print_cover_properties(merged, taken)
    except (OSError, ValueError, ParseError) as error:
        print(f"FAIL coverage report: {error}")
        return 1
    print_waivers(waivers, taken)
    print_groups(kept, args.groups, root)

    failures = [f"waiver {problem}" for problem in problems]
    waived = {key for points in taken.values() for key, _ in points}
    failures += [f"cover property {key[4]} ({key[0]}:{key[1]}) not reached and not waived"
                 for key in missed if key not in waived]
    lines = 100.0 * total["line_hit"] / max(total["line_total"], 1)
    branches = 100.0 * total["branch_hit"] / max(total["branch_total"], 1)
    print(f"\ndesign files: line {total['line_hit']}/{total['line_total']} ({lines:.1f}%), "
          f"branch {total['branch_hit']}/{total['branch_total']} ({branches:.1f}%), target {TARGET:.0f}% of each")
    if lines < TARGET:
        failures.append(f"line coverage {lines:.1f}% below {TARGET:.0f}%")
    if branches < TARGET:
        failures.append(f"branch coverage {branches:.1f}% below {TARGET:.0f}%")

    # Builds from two versions of one file give points on the wrong lines
    if args.started:
        started = pathlib.Path(args.started).stat().st_mtime
        changed = [str(path.relative_to(root)) for path in sorted((root / "rtl").rglob("*.sv"))
                   if path.stat().st_mtime > started]
        if changed:
            failures.append("RTL changed while the tests ran: " + " ".join(changed))
    for failure in failures:
        print(f"FAIL coverage report: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
