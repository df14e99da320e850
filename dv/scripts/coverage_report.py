#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge test coverage and report lines and branches
# =============================================================================
"""Merge the coverage data of every test and report RTL line and branch coverage.

Lines are the source lines inside the blocks that the simulator counts. A line
is hit when any block that holds it ran in any instance of any test. Branches
are the simulator's branch points, one per arm of every if and else and of every
case item, and each is hit when that arm ran in any instance of any test.
"""

import argparse
import glob
import os
import subprocess
import sys
from collections import defaultdict


def parse_exclusions(path):
    """Return {file: [(first, last, reason)]} from the exclusion list."""
    exclusions = defaultdict(list)
    if not os.path.exists(path):
        return exclusions
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 3 or not fields[2]:
                sys.exit(f"{path}:{number}: expected 'file | line or first-last | reason'")
            first, _, last = fields[1].partition("-")
            exclusions[fields[0]].append((int(first), int(last or first), fields[2]))
    return exclusions


def parse_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rstrip("\n").rpartition("' ")
            fields = {}
            for item in key.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            yield fields, int(count)


def line_range(fields):
    """Source lines of a point, from its line span or its own line."""
    lines = set()
    for span in fields.get("S", fields["l"]).split(","):
        first, _, last = span.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(fields["l"])}


def excluded(exclusions, path, line):
    return any(first <= line <= last for first, last, _ in exclusions.get(path, ()))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data", required=True, help="folder holding tests/*/coverage.dat")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--rtl", default="rtl", help="RTL folder")
    parser.add_argument("--skip", action="append", default=["rtl/chk/"])
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--missed", type=int, default=0, help="list up to N missed lines per file")
    args = parser.parse_args()

    # Merge
    inputs = sorted(glob.glob(os.path.join(args.data, "tests", "*", "coverage.dat")))
    if not inputs:
        sys.exit("no coverage data found")
    merged = os.path.join(args.data, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.data, "merged.info"), merged],
                   check=True)

    # Collect points of the RTL
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    users = defaultdict(int)
    prefix = args.rtl.rstrip("/") + "/"
    for fields, count in parse_points(merged):
        path = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            users[(path, fields.get("l"), fields.get("page", ""), fields.get("o", ""))] += count
            continue
        if not path.startswith(prefix) or any(path.startswith(skip) for skip in args.skip):
            continue
        if kind == "line":
            for line in line_range(fields):
                lines[path][line] += count
        else:
            arm = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[path][arm] += count

    exclusions = parse_exclusions(args.exclusions)
    for path in exclusions:
        if not os.path.exists(path):
            print(f"warning: exclusion names a missing file {path}")

    # Per file
    sources = sorted(p for p in glob.glob(os.path.join(args.rtl, "**", "*.sv"), recursive=True)
                     if not any(os.path.normpath(p).startswith(skip) for skip in args.skip))
    totals = [0, 0, 0, 0, 0]
    empty = []
    print(f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excl':>5}")
    for source in sources:
        path = os.path.normpath(source)
        if path not in lines and path not in branches:
            empty.append(path)
            continue
        line_total = line_hit = branch_total = branch_hit = dropped = 0
        missed = []
        for line, count in sorted(lines[path].items()):
            if excluded(exclusions, path, line):
                dropped += 1
                continue
            line_total += 1
            if count:
                line_hit += 1
            else:
                missed.append(line)
        for (line, _, _), count in branches[path].items():
            if excluded(exclusions, path, line):
                dropped += 1
                continue
            branch_total += 1
            branch_hit += bool(count)
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total, dropped)):
            totals[index] += value
        print(f"{path:44} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
              f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f} {dropped:5}")
        if args.missed and missed:
            shown = ", ".join(str(line) for line in missed[:args.missed])
            more = f" (+{len(missed) - args.missed})" if len(missed) > args.missed else ""
            print(f"    missed lines: {shown}{more}")

    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':44} {totals[0]:6}/{totals[1]:<6} {line_percent:6.1f} "
          f"{totals[2]:6}/{totals[3]:<6} {branch_percent:6.1f} {totals[4]:5}")

    # Files without points hold no procedural logic or were not built by any
    # test. One that holds an always block was not measured, which fails.
    print()
    print("files without line or branch points:")
    unmeasured = []
    for path in empty:
        with open(path) as source:
            procedural = "always" in source.read()
        if procedural:
            unmeasured.append(path)
        print(f"    {path}{'  (holds logic, not measured)' if procedural else ''}")

    # Cover points
    print()
    hit = sum(1 for count in users.values() if count)
    print(f"cover points: {hit} of {len(users)} hit")
    for (path, line, page, comment), count in sorted(users.items()):
        if not count:
            print(f"    never hit: {path}:{line} {page} {comment}")

    print()
    print(f"tests merged: {len(inputs)}")
    passed = line_percent >= args.minimum and branch_percent >= args.minimum and not unmeasured
    print(f"{'PASS' if passed else 'FAIL'} line {line_percent:.1f}%, branch {branch_percent:.1f}%, "
          f"minimum {args.minimum:.0f}%, {len(unmeasured)} files with logic not measured")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
