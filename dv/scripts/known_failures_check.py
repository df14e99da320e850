#!/usr/bin/env python3
# =============================================================================
# known_failures_check.py : cases of the known-failure reader
# =============================================================================
"""Check the verdicts of known_failures.py on small lists and logs.

Each case writes a known-issues list and a log, runs the reader's command with
the arguments that the test runner gives it and compares its exit status with
the expected verdict. The project's own list must parse as well. The command
exits 1 when any case gives a wrong verdict.
"""

import argparse
import contextlib
import importlib.util
import io
import os
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))

# The reader takes the simulator's error pattern as an argument, so these logs
# use a pattern of their own
ERROR_PATTERN = "^(error|fatal): "

MISS_STALL = "error: tb: miss stall: 12 input stall cycles, none allowed"
ASSERTION = "error: usk_completion_chk.sv:71: assertion a_rec_stable failed"
SUMMARY = "[9000] top_x: 1 frames, 4 records checked, 0 histograms, 12 APB accesses, 5 bursts"

# Name, entry of the list, log lines, exit status, known failure expected
CASES = [
    ("fails form with a failed assertion",
     "test ``top_x`` (fails)",
     [ASSERTION, SUMMARY, "FAIL top_x: 1 errors"], 1, False),
    ("fails form with misses only",
     "test ``top_x`` (fails)",
     [MISS_STALL, SUMMARY, "FAIL top_x: 1 errors, misses only: stall"], 1, False),
    ("listed miss alone",
     "test ``top_x`` (misses ``stall``)",
     [MISS_STALL, SUMMARY, "FAIL top_x: 1 errors, misses only: stall"], 1, True),
    ("listed miss and a failed assertion",
     "test ``top_x`` (misses ``stall``)",
     [MISS_STALL, ASSERTION, SUMMARY, "FAIL top_x: 1 errors, misses only: stall"], 1, False),
    ("listed miss and a testbench error",
     "test ``top_x`` (misses ``stall``)",
     [MISS_STALL, "error: tb: record 3 of frame 0 differs in area", SUMMARY,
      "FAIL top_x: 2 errors"], 1, False),
    ("miss of a figure not listed",
     "test ``top_x`` (misses ``stall``)",
     ["error: tb: miss latency: record 2 left 5000 cycles late", SUMMARY,
      "FAIL top_x: 1 errors, misses only: latency"], 1, False),
    ("watchdog stop",
     "test ``top_x`` (misses ``stall``)",
     [MISS_STALL, "FAIL top_x: watchdog after 400000 cycles", "fatal: watchdog"], 1, False),
    ("simulator crash",
     "test ``top_x`` (misses ``stall``)",
     [MISS_STALL, SUMMARY, "FAIL top_x: 1 errors, misses only: stall"], 139, False),
]


def load(path):
    """The reader module at path."""
    spec = importlib.util.spec_from_file_location("known_failures", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def run_case(reader, folder, entry, lines, exit_code):
    """Exit status and verdict of the reader's command on one list and log."""
    known = os.path.join(folder, "known_issues.rst")
    log = os.path.join(folder, "top_x.log")
    with open(known, "w", encoding="utf-8") as handle:
        handle.write(f"   * - Case\n     - A run of {entry} is judged here.\n")
    with open(log, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    sys.argv = ["known_failures.py", "--error-pattern", ERROR_PATTERN, known, "top_x", log,
                str(exit_code)]
    output = io.StringIO()
    with contextlib.redirect_stdout(output):
        status = reader.main()
    return status, output.getvalue().strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--reader", default=os.path.join(HERE, "known_failures.py"),
                        help="reader to check")
    parser.add_argument("--known", default=os.path.join(HERE, "..", "..", "doc", "known_issues.rst"),
                        help="known-issues list that must parse")
    args = parser.parse_args()
    reader = load(args.reader)

    wrong = 0
    with tempfile.TemporaryDirectory() as folder:
        for name, entry, lines, exit_code, expected in CASES:
            status, verdict = run_case(reader, folder, entry, lines, exit_code)
            right = status in (0, 1) and (status == 0) == expected
            wrong += not right
            answer = "known failure" if status == 0 else "not known"
            print(f"{'ok   ' if right else 'WRONG'} {name}: {answer} (exit {status}, {verdict})")

    # Project list
    try:
        tests = reader.listed(args.known)
        print(f"ok    {os.path.relpath(args.known)}: {len(tests)} entries")
    except (OSError, ValueError) as error:
        wrong += 1
        print(f"WRONG {os.path.relpath(args.known)}: {error}")

    print(f"known_failures_check: {len(CASES) + 1 - wrong} right, {wrong} wrong")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
