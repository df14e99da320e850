#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and pick their faults
# =============================================================================

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# =============================================================================
# Units, their files and their tests
# =============================================================================
# A file belongs to the first unit whose pattern matches its path. The second
# test runs lines that only the default build elaborates, and "-" means that
# no test exists yet, so such lines are not drawn.
UNITS = [
    # unit          path pattern                                 test              default-build test
    ("prim",          r"rtl/prim/usk_ram_(sp|1r1w)(_macro)?\.sv",  "prim_ram_macro", "-"),
    ("prim",          r"rtl/prim/usk_ram_banked\.sv",               "prim_ram_banked", "-"),
    ("prim",          r"rtl/prim/usk_fifo(_flop)?\.sv",            "prim_fifo",      "-"),
    ("prim",          r"rtl/prim/usk_skid\.sv",                    "prim_skid",      "-"),
    ("prim",          r"rtl/prim/usk_secded_(enc|dec)\.sv",        "prim_secded",    "-"),
    ("prim",          r"rtl/prim/usk_lfsr\.sv",                    "prim_lfsr",      "-"),
    ("ingress",       r"rtl/ingress/",                             "ingress",        "ingress_default"),
    ("context",       r"rtl/ctx/",                                 "ingress",        "ingress_default"),
    ("classifier",    r"rtl/pixel/usk_classifier\.sv",             "classifier",     "-"),
    ("run_encoder",   r"rtl/pixel/usk_run_",                       "run_encoder",    "-"),
    ("labeler",       r"rtl/label/usk_label",                      "core_random",              "-"),
    ("equiv_table",   r"rtl/label/usk_(eqt|equiv)",                "core_random",              "-"),
    ("feature_store", r"rtl/feat/usk_feat",                        "core_random",              "-"),
    ("completion",    r"rtl/feat/usk_comp",                        "core_random",              "-"),
    ("record_dma",    r"rtl/dma/",                                 "dma",            "-"),
    ("error_log",     r"rtl/regs/usk_error_log\.sv",               "regs",           "-"),
    ("regs",          r"rtl/regs/",                                "regs",           "-"),
    ("gray_stage",    r"rtl/gray/",                                "gray",           "gray"),
    ("morph",         r"rtl/morph/",                               "morph",          "morph"),
    ("histogram",     r"rtl/hist/",                                "-",              "-"),
    ("label_image",   r"rtl/limg/",                                "limg",           "-"),
    ("relabel",       r"rtl/relabel/",                             "top_relabel_alternate", "-"),
]

EXCLUDED_DIRS = ("rtl/pkg/", "rtl/if/", "rtl/chk/", "rtl/top/")
BUILD_OPTIONS = ("GRAY_STAGE", "MORPH", "GRAY_STATS", "LABEL_IMAGE")
COLUMNS = ["id", "file", "line", "old", "new", "class", "unit", "operator", "test", "status", "note"]

TABLE_HEADER = """\
# =============================================================================
# mutants.tsv : drawn RTL faults and the tests that catch them
# =============================================================================
# Every row is a deliberate test bug. run.sh applies it to a copy of the tree
# under build/mutants/<id>/ and never to the sources. Rows are added only by
# draw.py and leave the table only when the mutant does not build or its line
# is gone. Status is new, killed, survived or timeout as last run, or
# equivalent (the note names the proof) or waived (the note gives the reason,
# at most two rows).
"""

# =============================================================================
# Control classification
# =============================================================================
# The last name of the target is split at underscores. A word matches any
# part and a tail word only the last, so that read_data stays data while
# ram_read is an enable. Every field of a flag group is control.
FLAG_GROUPS = {"flags", "flag", "status", "ctl", "ctrl"}
CONTROL_WORDS = {
    "valid", "ready", "state", "count", "counter", "cnt", "credit", "credits", "ptr",
    "pointer", "pending", "busy", "full", "empty", "flag", "flags", "enable", "enables",
    "stall", "halt", "halted", "drop", "push", "pop", "grant", "req", "ack", "done",
    "idle", "flush", "overflow", "wrap", "room", "space", "phase", "mode", "level",
    "active", "armed", "fire", "stop", "irq", "sof", "eof", "eol",
}
CONTROL_TAIL = {
    "en", "we", "re", "write", "read", "last", "first", "sel", "select",
    "hit", "match", "head", "tail", "open", "live", "err", "error", "kill", "wait",
    "go", "take", "accept", "load", "clear", "step", "seen", "ok",
}
# A stuck value equal to the right side already gives no mutant. A one-bit 1 is
# taken as all ones, because it is nearly always assigned to a single bit.
ZERO = re.compile(r"'0|0|\d*'[sS]?[bdhoBDHO]0+")
ONE = re.compile(r"'1|1|1'[sS]?[bdhBDH]1")
BOOLEAN_OPERATOR = re.compile(r"&&|\|\||==|!=|<=|>=|(?<![<\-])<(?![<])|(?<![>\-])>(?![>])|^\s*!")

LABEL = re.compile(
    r"(default|[A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*|\d*'[bdhBDH][0-9a-fA-F_xzXZ?]+)\s*:(?!:)\s*"
)
SELECT = r"\[(?:[^\[\]]|\[[^\]]*\])*\]"
LVALUE = re.compile(
    r"(\{[^;]*\}|[A-Za-z_]\w*(?:\s*" + SELECT + r")*(?:\.[A-Za-z_]\w*(?:\s*" + SELECT + r")*)*)\s*"
)
NOT_STATEMENT = re.compile(
    r"(for|while|repeat|forever|case|casez|unique|priority|always\w*|initial|final|assert|"
    r"assume|cover|localparam|parameter|typedef|logic|bit|wire|reg|int|integer|genvar|"
    r"input|output|inout|module|endmodule|function|task|import|export|package|begin|end|"
    r"endcase|endfunction|endtask|endgenerate|generate|default)\b|\$|`|\."
)


def fail(message):
    print(f"draw.py: {message}", file=sys.stderr)
    sys.exit(1)


# =============================================================================
# Source scanning
# =============================================================================
def strip_comment(text, in_block):
    out = []
    i = 0
    while i < len(text):
        if in_block:
            close = text.find("*/", i)
            if close < 0:
                return "".join(out), True
            i = close + 2
            in_block = False
        elif text.startswith("//", i):
            break
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        else:
            out.append(text[i])
            i += 1
    return "".join(out), in_block


def bracket_depths(code):
    depths = []
    depth = 0
    for ch in code:
        if ch == "[":
            depth += 1
        depths.append(depth)
        if ch == "]":
            depth -= 1
    return depths


def matching_paren(code, open_at):
    depth = 0
    for i in range(open_at, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def assignment_operator(code, start):
    depth = 0
    i = start
    while i < len(code):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch == "<" and code.startswith("<=", i) and code[i - 1] != "<":
            return i, 2
        elif depth == 0 and ch == "=" and code[i - 1] not in "=!<>" and code[i + 1 : i + 2] != "=":
            return i, 1
        i += 1
    return -1, 0


def without_selects(text):
    out = []
    depth = 0
    for ch in text:
        if ch == "[":
            depth += 1
        elif ch == "]":
            depth -= 1
            out.append(" ")
        elif depth == 0:
            out.append(ch)
    return "".join(out)


def identifiers(text):
    text = without_selects(text)
    text = re.sub(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-F_xzXZ?]+|'[01xzXZ]", " ", text)
    return re.findall(r"[A-Za-z_]\w*", text)


def is_constant(text):
    return all(re.fullmatch(r"[A-Z][A-Z0-9_]*", name) for name in identifiers(text))


def parse_statement(code):
    """Returns (cond, lhs, rhs) as (start, end) spans of code, or None."""
    i = len(code) - len(code.lstrip())
    for word in ("end", "else"):
        m = re.compile(word + r"\b\s*").match(code, i)
        if m:
            i = m.end()
    m = LABEL.match(code, i)
    if m and not code.startswith("if", i) and not code.startswith("return", i):
        i = m.end()

    cond = None
    m = re.compile(r"if\s*\(").match(code, i)
    if m:
        close = matching_paren(code, m.end() - 1)
        if close < 0:
            return None
        cond = (m.end(), close)
        i = close + 1
        while i < len(code) and code[i] == " ":
            i += 1

    rest = code[i:].rstrip()
    if rest == "" or re.fullmatch(r"begin(\s*:\s*\w+)?", rest):
        return (cond, None, None) if cond else None
    if not rest.endswith(";") or rest.count(";") != 1:
        return None

    end = i + len(rest) - 1
    m = re.compile(r"return\s+").match(code, i)
    if m:
        return (cond, None, (m.end(), end))
    m = re.compile(r"assign\s+").match(code, i)
    if m:
        i = m.end()
    if NOT_STATEMENT.match(code, i):
        return None
    at, width = assignment_operator(code, i)
    if at < 0:
        return None
    lhs = code[i:at]
    if not LVALUE.fullmatch(lhs):
        return None
    start = at + width
    while code[start] == " ":
        start += 1
    return (cond, (i, at), (start, end))


def enum_names(root):
    """Names declared with an enum type anywhere in the RTL."""
    sources = {}
    for path in glob.glob(os.path.join(root, "rtl", "**", "*.sv"), recursive=True):
        with open(path) as f:
            sources[path] = f.read()
    types = set()
    for text in sources.values():
        types.update(re.findall(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", text))
    names = set()
    if types:
        declared = re.compile(
            r"\b(?:" + "|".join(sorted(types)) + r")\s*(?:\[[^\]]*\]\s*)*"
            r"(\w+(?:\s*,\s*\w+)*)\s*[;,)=]"
        )
        for text in sources.values():
            for group in declared.findall(text):
                names.update(name.strip() for name in group.split(","))
    return names


# =============================================================================
# Operators
# =============================================================================
def read_operators(path):
    operators = []
    with open(path) as f:
        for text in f:
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 4:
                fail(f"{path}: four columns expected: {text.rstrip()}")
            name, kind, pattern, replacement = fields
            if kind not in ("regex", "drop", "negate", "swap", "stuck"):
                fail(f"{path}: unknown kind {kind}")
            entry = next((op for op in operators if op["name"] == name), None)
            if entry is None:
                entry = {"name": name, "kind": kind, "rules": []}
                operators.append(entry)
            regex = re.compile(pattern) if kind in ("regex", "drop") else None
            entry["rules"].append((regex, replacement))
    return operators


def ternary(code, span):
    """Top-level ternary in span as (question, colon) indices, or None."""
    depth = 0
    question = -1
    nested = 0
    i = span[0]
    while i < span[1]:
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch == "?":
            if question < 0:
                question = i
            else:
                nested += 1
        elif depth == 0 and ch == ":" and question >= 0:
            if code[i + 1 : i + 2] == ":" or code[i - 1] == ":":
                i += 1
                continue
            if nested == 0:
                return question, i
            nested -= 1
        i += 1
    return None


def apply_operator(op, code, statement, enums):
    """The mutated code line, or None when the operator does not apply."""
    cond, lhs, rhs = statement
    spans = [span for span in (cond, rhs) if span]
    kind = op["kind"]

    if kind in ("regex", "drop"):
        depths = bracket_depths(code)
        for span in spans:
            for regex, replacement in op["rules"]:
                for m in regex.finditer(code, span[0], span[1]):
                    if depths[m.start()] or depths[m.end() - 1]:
                        continue
                    new = "" if kind == "drop" else m.expand(replacement)
                    return code[: m.start()] + new + code[m.end() :]
        return None

    if kind == "negate":
        if not cond:
            return None
        return code[: cond[0]] + "!(" + code[cond[0] : cond[1]] + ")" + code[cond[1] :]

    if kind == "swap":
        if not rhs:
            return None
        found = ternary(code, rhs)
        if not found:
            return None
        question, colon = found
        first = code[question + 1 : colon].strip()
        second = code[colon + 1 : rhs[1]].strip()
        return code[: question + 1] + " " + second + " : " + first + code[rhs[1] :]

    if kind == "stuck":
        if not lhs or not rhs:
            return None
        names = identifiers(code[lhs[0] : lhs[1]])
        if not names or names[-1] in enums or names[0] in enums:
            return None
        right = code[rhs[0] : rhs[1]].strip()
        for _, value in op["rules"]:
            same = ZERO if value == "'0" else ONE
            if not same.fullmatch(right):
                return code[: rhs[0]] + value + code[rhs[1] :]
        return None

    return None


# =============================================================================
# Candidate lines
# =============================================================================
def unit_of(path):
    for unit, pattern, test, default_test in UNITS:
        if re.search(pattern, path):
            return unit, test, default_test
    return None


def classify(code, statement):
    cond, lhs, rhs = statement
    if cond:
        return "control"
    if lhs:
        names = identifiers(code[lhs[0] : lhs[1]])
        if FLAG_GROUPS.intersection(names):
            return "control"
        parts = names[-1].lower().split("_")
        if CONTROL_WORDS.intersection(parts) or parts[-1] in CONTROL_TAIL:
            return "control"
        right = code[rhs[0] : rhs[1]]
        if names and re.search(r"\b" + re.escape(names[0]) + r"\b\s*[-+]", right):
            return "control"
        if "?" not in right and BOOLEAN_OPERATOR.search(right):
            return "control"
    return "data"


def scan_file(root, path, operators, enums):
    """Yields a candidate for every line that some operator can change."""
    with open(os.path.join(root, path)) as f:
        lines = f.read().split("\n")

    in_block = False
    depth = 0
    option_depths = []
    function_header = None
    in_constant_function = False

    for number, text in enumerate(lines, start=1):
        code, in_block = strip_comment(text, in_block)
        code = code.rstrip()
        depth_before = depth
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        level = depth_before - (1 if re.match(r"\s*end\b", code) else 0)
        while option_depths and level <= option_depths[-1]:
            option_depths.pop()
        option_line = bool(option_depths)

        # Integer functions of integers only size the design at elaboration
        if function_header is not None or re.match(r"\s*function\b", code):
            function_header = (function_header or "") + " " + code
            if ";" in code:
                returns = re.match(r"\s*function\s+(automatic\s+)?(int|integer|longint)\b", function_header)
                arguments = function_header[function_header.find("(") + 1 :]
                typed = re.search(r"\b(logic|bit|reg)\b|\b\w+_[te]\b", arguments)
                in_constant_function = bool(returns) and not typed
                function_header = None
            continue
        if re.match(r"\s*endfunction\b", code):
            in_constant_function = False
            continue
        if in_constant_function or not code.strip() or "\t" in text:
            continue

        statement = parse_statement(code)
        if statement is None:
            continue
        cond, lhs, rhs = statement

        # Generate branches of a build option and of other constants
        if cond and is_constant(code[cond[0] : cond[1]]):
            condition = code[cond[0] : cond[1]]
            if re.search(r"\b(" + "|".join(BUILD_OPTIONS) + r")\b", condition) and "!" not in condition:
                if re.search(r"\bbegin\b", code):
                    option_depths.append(depth_before)
            continue
        if cond and re.fullmatch(r"\s*!\s*rst_n\s*", code[cond[0] : cond[1]]):
            continue
        # Lint sinks and don't-care values give only equivalent mutants
        if lhs and identifiers(code[lhs[0] : lhs[1]])[0].startswith("unused"):
            continue
        if rhs and re.fullmatch(r"'[xXzZ]|\d*'[bdhBDH][xXzZ?]+", code[rhs[0] : rhs[1]].strip()):
            continue

        changed = [op["name"] for op in operators if apply_operator(op, code, statement, enums)]
        if not changed:
            continue
        yield {
            "line": number,
            "code": code,
            "statement": statement,
            "class": classify(code, statement),
            "option": option_line,
            "operators": changed,
        }


def candidates(root, operators, units):
    enums = enum_names(root)
    found = []
    paths = sorted(glob.glob(os.path.join(root, "rtl", "**", "*.sv"), recursive=True))
    for full in paths:
        path = os.path.relpath(full, root)
        if path.startswith(EXCLUDED_DIRS):
            continue
        owner = unit_of(path)
        if owner is None:
            fail(f"{path} belongs to no unit, so the unit table needs a row for it")
        unit, test, default_test = owner
        if units and unit not in units:
            continue
        for item in scan_file(root, path, operators, enums):
            item.update(file=path, unit=unit)
            item["test"] = default_test if item["option"] else test
            found.append(item)
    return found, enums


# =============================================================================
# Seeded shuffles
# =============================================================================
def shuffle(items, seed, tag):
    """shuf over items, fed a byte stream that depends only on seed and tag."""
    size = 65536 + 64 * len(items)
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed}/{tag}/{counter}".encode()).digest()
        counter += 1
    with tempfile.NamedTemporaryFile(prefix="usk_draw_", delete=False) as f:
        f.write(stream)
        source = f.name
    try:
        result = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="".join(item + "\n" for item in items),
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source)
    return result.stdout.splitlines()


# =============================================================================
# Table
# =============================================================================
def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for text in f:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table.")
    parser.add_argument("--seed", required=True, help="seed of the line and operator shuffles")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv", help="table to add rows to")
    parser.add_argument("--operators", default="dv/mutants/operators")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="data lines to draw")
    parser.add_argument("--units", default="", help="comma-separated units, all when empty")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test for a unit that the unit table gives none")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    args = parser.parse_args()

    table = os.path.abspath(args.table)
    operators = read_operators(os.path.abspath(args.operators))
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    os.chdir(root)
    units = [unit for unit in args.units.split(",") if unit]
    known = {entry[0] for entry in UNITS}
    for unit in units:
        if unit not in known:
            fail(f"unknown unit {unit}")

    found, enums = candidates(root, operators, units)
    overrides = dict(item.split("=", 1) for item in args.test)
    for item in found:
        if item["unit"] in overrides and not item["option"]:
            item["test"] = overrides[item["unit"]]

    if args.list:
        for item in found:
            print(f"{item['file']}:{item['line']}\t{item['class']}\t{item['unit']}\t"
                  f"{item['test']}\t{','.join(item['operators'])}\t{item['code'].strip()}")
        counts = {cls: sum(1 for item in found if item["class"] == cls) for cls in ("control", "data")}
        print(f"candidates: {counts['control']} control, {counts['data']} data", file=sys.stderr)
        return

    untested = sorted({item["unit"] for item in found if item["test"] == "-" and not item["option"]})
    if untested:
        fail("no test for units " + ", ".join(untested) + ", so give --test UNIT=TEST or --units")
    found = [item for item in found if item["test"] != "-"]

    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    by_key = {f"{item['file']}:{item['line']}": item for item in found}
    names = [op["name"] for op in operators]

    drawn = []
    for cls, wanted in (("control", args.control), ("data", args.data)):
        pool = [key for key, item in by_key.items()
                if item["class"] == cls and (item["file"], item["code"].strip()) not in taken]
        picked = shuffle(pool, args.seed, f"lines/{cls}")[:wanted]
        if len(picked) < wanted:
            fail(f"only {len(picked)} {cls} lines left to draw")
        for key in picked:
            taken.add((by_key[key]["file"], by_key[key]["code"].strip()))
            drawn.append(by_key[key])

    new_rows = []
    for item in drawn:
        row_id = f"M{next_id:03d}"
        next_id += 1
        for name in shuffle(names, args.seed, f"operators/{row_id}"):
            op = next(op for op in operators if op["name"] == name)
            mutated = apply_operator(op, item["code"], item["statement"], enums)
            if mutated:
                break
        new_rows.append({
            "id": row_id,
            "file": item["file"],
            "line": str(item["line"]),
            "old": item["code"].strip(),
            "new": mutated.strip(),
            "class": item["class"],
            "unit": item["unit"],
            "operator": name,
            "test": item["test"],
            "status": "new",
            "note": "-",
        })

    fresh = not os.path.exists(table)
    with open(table, "a") as f:
        if fresh:
            f.write(TABLE_HEADER)
            f.write("\t".join(COLUMNS) + "\n")
        f.write(f"# draw: seed {args.seed}, {args.control} control, {args.data} data, "
                f"units {args.units or 'all'}\n")
        for row in new_rows:
            f.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']}  {row['class']:7}  {row['file']}:{row['line']}  {row['operator']}")


if __name__ == "__main__":
    main()
