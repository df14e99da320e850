#!/usr/bin/env python3
# =============================================================================
# known_failures.py : listed failing tests and their allowed misses
# =============================================================================
"""Tell whether a failed test run is a known failure of the known-issues list.

A list entry reads test ``NAME`` (misses ``FIGURE``), with more figures joined
by "and". A listed run is a known failure only when its result line is the
testbench's misses-only form with listed figures, and every error line of the
simulator is one of those misses. The command prints the verdict and exits 0
for a known failure and 1 otherwise.
"""

import argparse
import re
import sys

ENTRY = re.compile(r"test\s+``(\w+)``(\s+\((?:misses\s+``\w+``(?:(?:\s*,\s*|\s+and\s+)``\w+``)*)\))?")
RESULT = re.compile(r"FAIL \S+: (\d+) errors, misses only: ([\w ]+)$")
MISS = re.compile(r"tb: miss (\w+): ")


def listed(path):
    """Figures that each listed test may miss, by test name."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    tests = {}
    for match in ENTRY.finditer(text):
        if not match.group(2):
            raise ValueError(f"{path}: test ``{match.group(1)}`` names no figure it misses")
        figures = set(re.findall(r"``(\w+)``", match.group(2)))
        tests.setdefault(match.group(1), set()).update(figures)
    return tests


def judge(log, exit_code, figures, error_pattern):
    """Whether the run fails by listed misses alone, with the figures or the reason."""
    if not figures:
        return False, "not listed"
    if not error_pattern:
        return False, "no error pattern of the simulator given"
    if exit_code not in (0, 1):
        return False, f"exit {exit_code}"
    lines = log.splitlines()
    if any("watchdog" in line for line in lines if line.startswith("FAIL")):
        return False, "watchdog stop"

    # Result line
    results = [line for line in lines if line.startswith(("PASS", "FAIL"))]
    match = RESULT.match(results[0]) if len(results) == 1 else None
    if not match:
        return False, "no misses-only result line"
    missed = set(match.group(2).split())
    if missed - figures:
        return False, f"misses {' '.join(sorted(missed - figures))}, not listed"

    # Error lines
    errors = [line for line in lines if re.search(error_pattern, line)]
    for line in errors:
        miss = MISS.search(line)
        if not miss or miss.group(1) not in figures:
            return False, f"error: {line.strip()}"
    if len(errors) != int(match.group(1)):
        return False, f"{match.group(1)} errors counted, {len(errors)} printed"
    return True, f"misses {' '.join(sorted(missed))}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--error-pattern", default="", help="regex of the simulator's error lines")
    parser.add_argument("known", help="known-issues list")
    parser.add_argument("name", help="test name")
    parser.add_argument("log", help="log of the run")
    parser.add_argument("exit", type=int, help="exit status of the run")
    args = parser.parse_args()

    try:
        figures = listed(args.known).get(args.name, set())
        with open(args.log, encoding="utf-8", errors="replace") as handle:
            known, text = judge(handle.read(), args.exit, figures, args.error_pattern)
    except (OSError, ValueError) as error:
        known, text = False, str(error)
    print(text)
    return 0 if known else 1


if __name__ == "__main__":
    sys.exit(main())
