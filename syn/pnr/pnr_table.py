#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : one table of the finished layouts
# =============================================================================

"""Table of the sign-off figures, run times and proofs of laid-out blocks.

Exits 1 when a report or a figure in it is missing, and 2 when a block
misses a target.
"""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
EQUIVALENCE = {0: "equal", 1: "differ", 2: "no answer"}

SIGNOFF_KEYS = (
    ["design", "cells", "macros", "area_um2", "die_um2", "unrouted_nets", "route_drc"]
    + [f"{check}_{kind}_{corner}" for corner in CORNERS for check in CHECKS
       for kind in ("ws", "tns")]
)


class MissingReport(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise MissingReport(f"no sign-off summary {path}")
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) >= 2:
            values[words[0]] = words[1]
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise MissingReport(f"{path} lacks {', '.join(missing)}")
    return values


def read_seconds(path, word):
    if not path.is_file():
        raise MissingReport(f"no run time {path}")
    match = re.search(rf"^{word} ([0-9.]+) s", path.read_text(), re.MULTILINE)
    if not match:
        raise MissingReport(f"{path} has no line '{word} N s'")
    return float(match.group(1))


# Every part of the proof must pass: RTL against the layout-size netlist,
# module by module where the block keeps modules (rtl_<module>), and that
# netlist against the routed one.
def read_equivalence(path):
    if not path.is_file():
        raise MissingReport(f"no equivalence result {path}")
    codes = dict(re.findall(r"^(rtl\S*|route) (\d+)$", path.read_text(), re.MULTILINE))
    missing = [part for part in ("rtl", "route") if part not in codes]
    if missing:
        raise MissingReport(f"{path} lacks {', '.join(missing)}")
    results = {part: EQUIVALENCE.get(int(code), f"not run ({code})")
               for part, code in codes.items()}
    failed = [f"{part} {result}" for part, result in sorted(results.items())
              if result != "equal"]
    if not failed:
        return "equal" if len(results) == 2 else "equal by module"
    return ", ".join(failed)


def block_row(folder, design, check_equivalence, errors):
    reports = folder / design / "reports" / "asap7" / design / "base"
    row = {key: "-" for key in SIGNOFF_KEYS}
    row["design"] = design
    row["utilization"] = "-"
    try:
        row.update(read_signoff(reports / "signoff.txt"))
        row["utilization"] = f"{100.0 * float(row['area_um2']) / float(row['die_um2']):.0f}%"
    except MissingReport as error:
        errors.append(f"{design}: {error}")
    try:
        wall = read_seconds(folder / design / "synth_time.txt", "synth")
        wall += read_seconds(folder / design / "time.txt", "wall")
        row["wall_s"] = f"{wall:.0f}"
    except MissingReport as error:
        errors.append(f"{design}: {error}")
        row["wall_s"] = "-"
    row["equivalence"] = "not run"
    if check_equivalence:
        try:
            row["equivalence"] = read_equivalence(folder / design / "eq" / "result.txt")
        except MissingReport as error:
            errors.append(f"{design}: {error}")
            row["equivalence"] = "missing"
    return row


def misses(row, check_equivalence):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            if float(row[f"{check}_ws_{corner}"]) < 0.0:
                found.append(f"{check} {corner}")
    if int(row["route_drc"]):
        found.append("router DRC")
    if int(row["unrouted_nets"]):
        found.append("unrouted nets")
    if check_equivalence and not row["equivalence"].startswith("equal"):
        found.append("equivalence")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=pathlib.Path,
                        help="layout folder, one subfolder a design")
    parser.add_argument("--no-equivalence", action="store_true",
                        help="leave the equivalence column out of the pass rule")
    parser.add_argument("--rst", action="store_true",
                        help="print a reStructuredText list-table")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()
    check_equivalence = not args.no_equivalence

    # Columns
    columns = [("block", "design"), ("cells", "cells"), ("macros", "macros"),
               ("area_um2", "area_um2"), ("util", "utilization")]
    for corner in CORNERS:
        for check in CHECKS:
            columns.append((f"{check}_{corner}", f"{check}_ws_{corner}"))
            columns.append((f"tns_{check}_{corner}", f"{check}_tns_{corner}"))
    columns += [("drc", "route_drc"), ("unrouted", "unrouted_nets"),
                ("equivalence", "equivalence"), ("wall_s", "wall_s")]

    # Rows
    rows = []
    errors = []
    failed = []
    for design in args.designs:
        count = len(errors)
        row = block_row(args.dir, design, check_equivalence, errors)
        if len(errors) == count:
            found = misses(row, check_equivalence)
            if found:
                failed.append(f"{design}: {', '.join(found)}")
        rows.append(row)

    # Output
    if args.rst:
        fields = [("Block", "design"), ("Cells", "cells"), ("Macros", "macros"),
                  ("Area (um2)", "area_um2"), ("Utilization", "utilization"),
                  ("Setup WC", "setup_ws_WC"), ("Hold WC", "hold_ws_WC"),
                  ("Setup BC", "setup_ws_BC"), ("Hold BC", "hold_ws_BC"),
                  ("DRC", "route_drc"), ("Unrouted", "unrouted_nets"),
                  ("Equivalence", "equivalence")]
        print(".. list-table::\n   :header-rows: 1\n")
        for cells in [[title for title, _ in fields]] + \
                [[row[key] for _, key in fields] for row in rows]:
            print("   * - " + "\n     - ".join(cells))
    else:
        widths = [max(len(title), *(len(row[key]) for row in rows))
                  for title, key in columns]
        print("  ".join(title.rjust(width) for (title, _), width
                        in zip(columns, widths)))
        for row in rows:
            print("  ".join(row[key].rjust(width) for (_, key), width
                            in zip(columns, widths)))

    for line in errors:
        print(f"missing: {line}", file=sys.stderr)
    for line in failed:
        print(f"miss: {line}", file=sys.stderr)
    if errors:
        return 1
    return 2 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
