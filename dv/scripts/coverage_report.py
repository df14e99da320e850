#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge test coverage and report lines and branches
# =============================================================================
"""Merge the coverage data of every passing test and report RTL coverage.

Lines are the source lines inside the blocks that the simulator counts. A line
is hit when any block that holds it ran in any instance of any test. Branches
are the simulator's branch points, one per arm of every if and else and of every
case item, and each is hit when that arm ran in any instance of any test. Cover
points are every cover property and covergroup bin, summed over instances.
The run's list of selected tests says which results must be there.
"""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict


# =============================================================================
# Exclusions
# =============================================================================
class Exclusion:
    """One entry of the exclusion list, matched against the current source."""

    def __init__(self, where, path, kind, argument, reason):
        self.where = where
        self.path = path
        self.kind = kind
        self.argument = argument
        self.reason = reason
        self.lines = {}
        self.points = defaultdict(int)
        self.problem = ""

    def describe(self):
        return f"{self.where}: {self.path} | {self.kind} {self.argument}"


def squeeze(text):
    return " ".join(text.split())


def match_lines(entry, source):
    """Lines of one file that an entry names, or a reason why it names none."""
    if entry.kind == "line":
        wanted = squeeze(entry.argument)
        lines = {number for number, text in enumerate(source, 1) if squeeze(text) == wanted}
        return lines, "" if lines else "no line has this text"
    if entry.kind == "function":
        pattern = re.compile(r"^\s*function\b.*\b" + re.escape(entry.argument) + r"\s*[(;]")
        starts = [number for number, text in enumerate(source, 1) if pattern.search(text)]
        if len(starts) != 1:
            return set(), f"{len(starts)} functions of this name"
        lines = set()
        for number in range(starts[0], len(source) + 1):
            lines.add(number)
            if re.match(r"^\s*endfunction\b", source[number - 1]):
                return lines, ""
        return set(), "function has no end"
    return set(), f"unknown kind '{entry.kind}', expected 'line' or 'function'"


def match_exclusion(entry):
    """Find the source lines an entry names, or say why it names none.

    The file may be a glob pattern, so that an entry still applies after its
    module has been split into several files. It must match in at least one.
    """
    paths = sorted(os.path.normpath(path) for path in glob.glob(entry.path))
    if not paths:
        entry.problem = "file not found"
        return
    problems = []
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines, problem = match_lines(entry, handle.read().splitlines())
        if lines:
            entry.lines[path] = lines
        else:
            problems.append(problem)
    if not entry.lines:
        entry.problem = problems[0]


def parse_exclusions(path):
    """Return the entries of the list, each matched against its file."""
    entries = []
    if not os.path.exists(path):
        sys.exit(f"no exclusion list {path}")
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            kind, _, argument = fields[1].partition(" ") if len(fields) == 3 else ("", "", "")
            if len(fields) != 3 or not fields[2] or not argument:
                sys.exit(f"{path}:{number}: expected 'file | line TEXT or function NAME | reason'")
            entry = Exclusion(f"{path}:{number}", os.path.normpath(fields[0]), kind,
                              argument.strip(), fields[2])
            match_exclusion(entry)
            entries.append(entry)
    return entries


def excluded_by(entries, path, line):
    for entry in entries:
        if line in entry.lines.get(path, ()):
            return entry
    return None


# =============================================================================
# Coverage data
# =============================================================================
POINT_KINDS = ("line", "branch", "user", "covergroup")


def parse_points(path):
    """Yield (fields, count) for every point of a coverage data file.

    A line that is neither a comment nor a point of a known kind stops the
    report, because points it holds would otherwise be lost unseen.
    """
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#"):
                continue
            key, _, count = text[3:].rstrip("\n").rpartition("' ")
            fields = {}
            for item in key.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            if not text.startswith("C '") or not count.isdigit() or "f" not in fields \
                    or "l" not in fields or fields.get("t") not in POINT_KINDS:
                sys.exit(f"{path}:{number}: unparsed coverage line: {text[:120]!r}")
            yield fields, int(count)


def line_range(fields):
    """Source lines of a point, from its line span or its own line."""
    lines = set()
    for span in fields.get("S", fields["l"]).split(","):
        first, _, last = span.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(fields["l"])}


def cover_name(fields):
    """Name of a cover property, or covergroup.coverpoint.bin of a bin."""
    if fields.get("t") == "covergroup":
        return fields.get("h", fields.get("bin", "?"))
    return fields.get("o") or f"cover line {fields.get('l')}"


def cover_hits(inputs):
    """Tests that hit each cover point, from each test's own data."""
    tests = defaultdict(list)
    for dat in inputs:
        name = os.path.basename(os.path.dirname(dat))
        with open(dat, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                if "\x02user\x01" not in text and "\x02covergroup\x01" not in text:
                    continue
                key, _, count = text[3:].rstrip("\n").rpartition("' ")
                if int(count) == 0:
                    continue
                fields = dict(item.partition("\x02")[::2] for item in key.split("\x01")[1:])
                point = (os.path.normpath(fields.get("f", "")), int(fields.get("l", 0)),
                         cover_name(fields))
                if name not in tests[point]:
                    tests[point].append(name)
    return tests


def planned_points(path):
    """Cover point names in the first column of the test plan's cover table.

    A bare name after a dotted one in the same cell takes its group and
    coverpoint, so "``cg_ring.cp_kind.full``, ``empty``" names two bins.
    """
    names = []
    if not path:
        return names
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    section = re.search(r"\n\d+ Cover Points\n=+\n(.*?)(\n\d+ [^\n]+\n=+\n|\Z)", text, re.S)
    if not section:
        sys.exit(f"{path}: no section 'Cover Points'")
    cell = None
    for text in section.group(1).splitlines() + ["   * -"]:
        first = re.match(r"^\s*\* - (.*)$", text)
        if first or re.match(r"^\s*- ", text):
            if cell is not None:
                prefix = ""
                for name in re.findall(r"``([A-Za-z0-9_.]+)``", cell):
                    if "." in name:
                        prefix = name.rpartition(".")[0] + "."
                        names.append(name)
                    else:
                        names.append(prefix + name)
            cell = first.group(1) if first else None
        elif cell is not None:
            cell += " " + text.strip()
    return names


def point_matches(planned, name):
    return name == planned or name.endswith("." + planned)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def selected_tests(data):
    """Tests the run selected, and those it left out with the reason."""
    path = os.path.join(data, "selection.txt")
    if not os.path.exists(path):
        return None, []
    run = []
    left_out = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            kind, _, rest = text.strip().partition(" ")
            if kind == "run":
                run.append(rest)
            elif kind in ("skip", "repeat"):
                left_out.append(f"{kind} {rest}")
            elif kind:
                sys.exit(f"{path}: unparsed line: {text.strip()!r}")
    return run, left_out


def test_results(data, selected):
    """Coverage files of the passing tests, and every problem of the others.

    A selected test without a result, a passing test without data, a test
    not run because its build failed, and a failing test that the runner did
    not judge a known failure are problems. A known failure is listed but
    merges no data.
    """
    inputs = []
    known_failed = []
    problems = []
    for name in selected:
        folder = os.path.join(data, "tests", name)
        result = os.path.join(folder, "result")
        status = open(result, encoding="utf-8").read().split() if os.path.exists(result) else []
        dat = os.path.join(folder, "coverage.dat")
        if not status:
            problems.append(f"{name}: no result")
        elif status[0] == "PASS" and os.path.exists(dat):
            inputs.append(dat)
        elif status[0] == "PASS":
            problems.append(f"{name}: passed but left no coverage data")
        elif status[0] == "KNOWN" and os.path.exists(dat):
            inputs.append(dat)
            known_failed.append(name)
        elif status[0] == "KNOWN":
            problems.append(f"{name}: known failure but left no coverage data")
        else:
            problems.append(f"{name}: {' '.join(status)}")
    return inputs, known_failed, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data", required=True, help="folder holding tests/*/coverage.dat")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--rtl", default="rtl", help="RTL folder")
    parser.add_argument("--skip", action="append", default=["rtl/chk/"])
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--missed", type=int, default=0, help="list up to N missed lines per file")
    parser.add_argument("--tests-shown", type=int, default=4, help="tests named per cover point")
    parser.add_argument("--plan", default="doc/test_plan.rst",
                        help="test plan whose cover table names the points that must be hit")
    args = parser.parse_args()

    # Merge
    selected, left_out = selected_tests(args.data)
    if selected is None:
        print(f"FAIL no list of selected tests in {args.data}")
        return 1
    inputs, known_failed, problems = test_results(args.data, selected)
    if not inputs:
        print("FAIL no passing test left coverage data")
        return 1
    merged = os.path.join(args.data, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.data, "merged.info"), merged],
                   check=True)

    # Points of the RTL, and every cover point
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    prefix = args.rtl.rstrip("/") + "/"
    for fields, count in parse_points(merged):
        path = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            covers[(path, int(fields.get("l", 0)), cover_name(fields))] += count
            continue
        if not path.startswith(prefix) or any(path.startswith(skip) for skip in args.skip):
            continue
        if kind == "line":
            for line in line_range(fields):
                lines[path][line] += count
        else:
            arm = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[path][arm] += count

    entries = parse_exclusions(args.exclusions)

    # ==========================================================================
    # Per file and per folder
    # ==========================================================================
    sources = sorted(os.path.normpath(p) for p in glob.glob(os.path.join(args.rtl, "**", "*.sv"),
                                                            recursive=True)
                     if not any(os.path.normpath(p).startswith(skip) for skip in args.skip))
    folders = defaultdict(lambda: [0, 0, 0, 0, 0])
    empty = []
    header = f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excl':>5}"

    def row(name, figures):
        hit_lines, all_lines, hit_branches, all_branches, dropped = figures
        return (f"{name:44} {hit_lines:6}/{all_lines:<6} {percent(hit_lines, all_lines):6.1f} "
                f"{hit_branches:6}/{all_branches:<6} {percent(hit_branches, all_branches):6.1f} "
                f"{dropped:5}")

    print(header)
    for path in sources:
        if path not in lines and path not in branches:
            empty.append(path)
            continue
        figures = [0, 0, 0, 0, 0]
        missed = []
        for line, count in sorted(lines[path].items()):
            entry = excluded_by(entries, path, line)
            if entry:
                entry.points[path] += 1
                figures[4] += 1
                continue
            figures[1] += 1
            if count:
                figures[0] += 1
            else:
                missed.append(line)
        for (line, _, _), count in branches[path].items():
            entry = excluded_by(entries, path, line)
            if entry:
                entry.points[path] += 1
                figures[4] += 1
                continue
            figures[3] += 1
            figures[2] += bool(count)
        for index, value in enumerate(figures):
            folders[os.path.dirname(path)][index] += value
        print(row(path, figures))
        if args.missed and missed:
            shown = ", ".join(str(line) for line in missed[:args.missed])
            more = f" (+{len(missed) - args.missed})" if len(missed) > args.missed else ""
            print(f"    missed lines: {shown}{more}")

    totals = [sum(figures[index] for figures in folders.values()) for index in range(5)]
    print()
    print(header.replace("file", "folder", 1))
    for folder in sorted(folders):
        print(row(folder + "/", folders[folder]))
    print(row("total", totals))
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])

    # Files without points hold no procedural logic or were not built by any
    # test. One that holds an always block was not measured, which fails.
    print()
    print("files without line or branch points:")
    unmeasured = []
    for path in empty:
        with open(path, encoding="utf-8", errors="replace") as source:
            procedural = re.search(r"\balways", source.read()) is not None
        if procedural:
            unmeasured.append(path)
        print(f"    {path}{'  (holds logic, not measured)' if procedural else ''}")

    # ==========================================================================
    # Exclusions
    # ==========================================================================
    print()
    print(f"exclusions: {len(entries)}")
    stale = []
    for entry in entries:
        if not entry.problem and not sum(entry.points.values()):
            entry.problem = "matches source but no coverage point"
        if entry.problem:
            stale.append(entry)
            print(f"    NO MATCH {entry.describe()}: {entry.problem}")
        else:
            for path, numbers in sorted(entry.lines.items()):
                first, last = min(numbers), max(numbers)
                span = f"{first}" if first == last else f"{first}-{last}"
                print(f"    {path}:{span} {entry.kind} {entry.argument}: {entry.points[path]} points")

    # ==========================================================================
    # Cover points
    # ==========================================================================
    print()
    never = [key for key, count in covers.items() if count == 0]
    hitters = cover_hits(inputs)
    print(f"cover points: {len(covers) - len(never)} of {len(covers)} hit")
    for key, count in sorted(covers.items()):
        path, line, name = key
        tests = hitters.get(key, [])
        shown = " ".join(tests[:args.tests_shown])
        if len(tests) > args.tests_shown:
            shown += f" (+{len(tests) - args.tests_shown})"
        print(f"    {count:9} {name:44} {path}:{line}  {'NEVER HIT' if count == 0 else shown}")

    # Every point that the plan names must be in the data and hit, so a point
    # renamed or left out of every build fails as a missed one does
    planned = planned_points(args.plan)
    unplanned = []
    for planned_name in planned:
        counts = [count for (_, _, name), count in covers.items() if point_matches(planned_name, name)]
        if not counts:
            unplanned.append(f"{planned_name} (not in the data)")
        elif not sum(counts):
            unplanned.append(f"{planned_name} (never hit)")
    print()
    print(f"cover points of the test plan: {len(planned) - len(unplanned)} of {len(planned)} hit")
    for text in unplanned:
        print(f"    MISSED {text}")

    # ==========================================================================
    # Tests
    # ==========================================================================
    print()
    print(f"tests selected: {len(selected)}, merged: {len(inputs)}, "
          f"known failures: {len(known_failed)}, problems: {len(problems)}")
    for name in known_failed:
        print(f"    known failure, merged: {name}")
    for text in problems:
        print(f"    PROBLEM {text}")
    print(f"tests left out: {len(left_out)}")
    for text in left_out:
        print(f"    {text}")
    passed = (line_percent >= args.minimum and branch_percent >= args.minimum and not unmeasured
              and not stale and not never and not unplanned and not problems)
    print(f"{'PASS' if passed else 'FAIL'} line {line_percent:.1f}%, branch {branch_percent:.1f}%, "
          f"minimum {args.minimum:.0f}%, {len(unmeasured)} files with logic not measured, "
          f"{len(stale)} exclusions without a match, {len(never)} cover points never hit, "
          f"{len(unplanned)} of the plan's {len(planned)} missed, "
          f"{len(problems)} tests without a result, failed or without data")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
