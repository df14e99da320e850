#!/usr/bin/env python3
# =============================================================================
# coverage_select.py : choose the coverage tests from a survey run
# =============================================================================
"""Choose the tests that make coverage runs, from a survey of the whole suite.

The survey is a coverage run of every test in its full form, with each short
form beside it as NAME__short. A short form replaces its full form when every
point that the full form reaches is reached by the short form or by another
test. The tests are then taken in order of new points per processor second,
a build's own time counted with its first test, until the union of the whole
suite is reached. A few line and branch points may then be spared, where the
only tests that reach them cost a build of their own. Every other test is
written to the skip list, so a test added to the list later runs under
coverage until a new survey says otherwise.
"""

import argparse
import importlib.util
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import coverage_report  # noqa: E402

SHORT = "__short"


def load_runner():
    path = os.path.join(HERE, "..", "verilator", "coverage_run.py")
    spec = importlib.util.spec_from_file_location("coverage_run", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def points_of(dat, rtl, skips, entries):
    """Hit points of one test, keyed as the report keys them."""
    hit = set()
    prefix = rtl.rstrip("/") + "/"
    for fields, count in coverage_report.parse_points(dat):
        if not count:
            continue
        path = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            hit.add(("cover", path, int(fields.get("l", 0)), coverage_report.cover_name(fields)))
            continue
        if not path.startswith(prefix) or any(path.startswith(skip) for skip in skips):
            continue
        if kind == "line":
            for line in coverage_report.line_range(fields):
                if not coverage_report.excluded_by(entries, path, line):
                    hit.add(("line", path, line))
        elif not coverage_report.excluded_by(entries, path, int(fields["l"])):
            hit.add(("branch", path, int(fields["l"]), fields.get("n", ""), fields.get("o", "")))
    return hit


def processor_seconds(result):
    match = re.search(r", (\d+) s cpu", result)
    return float(match.group(1)) if match else 60.0


def build_seconds(log):
    """Processor seconds of each build, from the run's own log."""
    seconds = {}
    if os.path.exists(log):
        with open(log, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                match = re.match(r"built\s+(\S+) \(\d+ s, (\d+) s cpu", text)
                if match:
                    seconds[match.group(1)] = float(match.group(2))
    return seconds


def describe(point):
    return " ".join(str(part) for part in point)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data", required=True, help="folder of the survey run")
    parser.add_argument("--log", required=True, help="log of the survey run, for build times")
    parser.add_argument("--lists", nargs="+", required=True, help="test lists of the survey")
    parser.add_argument("--fold", action="append", default=[])
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--keep", default="", help="tests kept whatever they add, as a regex")
    parser.add_argument("--spare", type=int, default=0,
                        help="line and branch points of the union that may go unreached")
    parser.add_argument("--spare-rate", type=float, default=120.0,
                        help="processor seconds that each spared point must save")
    parser.add_argument("--output", required=True, help="skip list to write")
    args = parser.parse_args()

    runner = load_runner()
    builds = {}
    tests = {}
    runner.read_lists(args.lists, builds, tests, runner.parse_folds(args.fold))
    entries = coverage_report.parse_exclusions(args.exclusions)
    build_cost = build_seconds(args.log)

    # Points and cost of every test that ran and passed, or failed by its
    # listed misses alone, whose data the coverage run merges as well
    points = {}
    cost = {}
    status = {}
    shorts = [name + SHORT for name in tests
              if os.path.isdir(os.path.join(args.data, "tests", name + SHORT))]
    for name in sorted(tests) + shorts:
        folder = os.path.join(args.data, "tests", name)
        result_path = os.path.join(folder, "result")
        if not os.path.exists(result_path):
            status[name] = "not run"
            continue
        result = open(result_path, encoding="utf-8").read()
        status[name] = result.split()[0]
        cost[name] = processor_seconds(result)
        dat = os.path.join(folder, "coverage.dat")
        if status[name] in ("PASS", "KNOWN") and os.path.exists(dat):
            points[name] = points_of(dat, "rtl", ["rtl/chk/"], entries)

    # The union of the whole suite counts full forms only
    full = [name for name in points if not name.endswith(SHORT)]
    union = set().union(*(points[name] for name in full))

    # Short forms that lose no point of the union
    replaced = {}
    for short in sorted(name for name in points if name.endswith(SHORT)):
        name = short[:-len(SHORT)]
        others = set().union(*(points[other] for other in full if other != name))
        lost = (points.get(name, set()) - points[short]) - others
        verdict = "takes the place of its full form" if not lost else f"loses {len(lost)} points"
        print(f"short form {short}: {verdict}")
        for point in sorted(lost, key=describe)[:8]:
            print(f"    lost {describe(point)}")
        if not lost:
            replaced[name] = short

    # Greedy choice, new points per processor second
    candidates = [replaced.get(name, name) for name in full]
    keep = [name for name in candidates if args.keep and re.search(args.keep, name.replace(SHORT, ""))]
    chosen = list(keep)
    covered = set().union(*(points[name] for name in keep)) if keep else set()
    built = {tests[name.replace(SHORT, "")].build.key for name in keep}
    while covered != union:
        best = None
        for name in candidates:
            if name in chosen:
                continue
            gain = len(points[name] - covered)
            if not gain:
                continue
            key = tests[name.replace(SHORT, "")].build.key
            seconds = cost[name] + (0.0 if key in built else build_cost.get(key, 300.0))
            score = gain / max(seconds, 1.0)
            if best is None or score > best[0]:
                best = (score, name, gain, seconds)
        if best is None:
            sys.exit("no test adds a point, yet the union is not reached")
        _, name, gain, seconds = best
        chosen.append(name)
        covered |= points[name]
        built.add(tests[name.replace(SHORT, "")].build.key)
        print(f"take {name}: {gain} new points, {seconds:.0f} s")

    # Spared points
    # A build or a test whose own points are few, and none a cover point, is
    # left out while the spared points stay within the limit and each saves
    # enough processor time. The one that saves the most per point goes first,
    # and a unit that reaches nothing of its own always goes.
    def owner_cost(names):
        keys = {tests[name.replace(SHORT, "")].build.key for name in names}
        return sum(cost[name] for name in names) + sum(
            build_cost.get(key, 300.0) for key in keys
            if all(tests[other.replace(SHORT, "")].build.key != key
                   for other in chosen if other not in names))

    spared = {}
    while True:
        best = None
        groups = {}
        for name in chosen:
            groups.setdefault(tests[name.replace(SHORT, "")].build.key, []).append(name)
        units = [names for names in groups.values() if len(names) > 1] + [[name] for name in chosen]
        for names in units:
            rest = set().union(*(points[other] for other in chosen if other not in names))
            lost = set().union(*(points[name] for name in names)) - rest
            saving = owner_cost(names)
            if any(point[0] == "cover" for point in lost) or saving <= 0:
                continue
            if len(spared) + len(lost) > args.spare or saving < args.spare_rate * len(lost):
                continue
            score = saving / (len(lost) + 1)
            if best is None or score > best[0]:
                best = (score, names, lost, saving)
        if best is None:
            break
        _, names, lost, saving = best
        for name in names:
            chosen.remove(name)
            for point in lost & points[name]:
                spared[point] = name
        built = {tests[name.replace(SHORT, "")].build.key for name in chosen}
        print(f"leave out {' '.join(names)}: {len(lost)} points spared, {saving:.0f} s saved")
        for point in sorted(lost, key=describe):
            print(f"    spared {describe(point)}")

    # Skip list
    kept = {name.replace(SHORT, "") for name in chosen}
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True,
                            text=True, check=False).stdout.strip() or "unknown"
    total = sum(cost.get(name, 0.0) for name in chosen) + \
        sum(build_cost.get(key, 0.0) for key in built)
    lines = []
    for name in sorted(set(tests) - kept):
        own = sorted(point for point, owner in spared.items() if owner == name)
        if status.get(name) == "KNOWN" and name not in points:
            reason = "fails (known issue) and merges no data"
        elif own:
            reason = f"reaches {len(own)} spared point{'s' if len(own) > 1 else ''} alone"
        elif name in points:
            reason = "adds no point to the union of the kept tests"
        else:
            continue
        lines.append(f"{name:36} | {reason}")
    unmeasured = sorted(name for name in tests if name not in points and name not in kept
                        and status.get(name) != "KNOWN")
    compared = len([name for name in points if name.endswith(SHORT)])
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write("# " + "=" * 77 + "\n")
        handle.write(f"# {os.path.basename(args.output)} : tests left out of make coverage\n")
        handle.write("# " + "=" * 77 + "\n")
        handle.write("# Generated by dv/scripts/coverage_select.py (make coverage-select) from the\n")
        handle.write(f"# coverage data of {len(full)} tests that passed or missed only listed\n")
        handle.write(f"# figures, at commit {commit}, with\n")
        handle.write(f"# {compared} short forms compared with their full forms. Do not edit.\n")
        handle.write(f"# The kept tests reach {len(union) - len(spared)} of the {len(union)} points "
                     f"of the union in about\n")
        handle.write(f"# {total / 60:.0f} processor-minutes of builds and runs. Spared points:\n")
        for point, owner in sorted(spared.items(), key=lambda item: describe(item[0])):
            handle.write(f"#     {describe(point)} ({owner})\n")
        handle.write("# A test without data in the survey, and a test added later, runs.\n")
        handle.write("# name | reason\n")
        handle.write("\n".join(lines) + "\n")
    print(f"union {len(union)} points, {len(spared)} spared, {len(kept)} tests kept, "
          f"{len(lines)} left out, {len(built)} builds, about {total / 60:.1f} processor-minutes")
    if unmeasured:
        print(f"without data, run unless a repeat or left out by rule: {' '.join(unmeasured)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
