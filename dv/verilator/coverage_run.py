#!/usr/bin/env python3
# =============================================================================
# coverage_run.py : build and run the test lists with coverage
# =============================================================================
"""Build every test of the lists under Verilator with coverage and run it.

Each distinct file list, top and define set is built once. A test starts as
soon as its build is ready, and the slowest work is started first, using the
times of the previous run when they are there. Every test writes
OUT/tests/NAME/coverage.dat and a one-line result.
"""

import argparse
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import known_failures  # noqa: E402

# The unroll limits let the simulator unroll the SECDED position loops and fold
# their constant function calls. At the default limits the function runs on
# every evaluation, and the top-level tests take about thirty times as long.
# Output groups are turned off because they join the generated files into one
# unit per compile job, and a single compiler then took over 1 GB and most of
# the build time on the top level. The test entries of the top-level testbench
# are kept out of line, and Verilator flags their use of module variables as
# IMPURE although the generated coroutines reach them through the model.
BUILD_OPTIONS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-IMPURE", "--x-assign", "unique", "--x-initial", "unique",
    "--unroll-count", "512", "--unroll-stmts", "1000000", "--output-groups", "0",
]

# Files of a build that its linked model no longer needs
GENERATED = (".cpp", ".h", ".o", ".a", ".gch")

# Error lines of a Verilator run: $error, $fatal and failed assertions
ERROR_PATTERN = r"%(Error|Fatal)"

# A Verilator run stops at its first $error, so a listed test would never
# reach its misses-only result line. Listed tests run on past their errors,
# and every test is held to a log without error lines.
ERROR_LIMIT = "+verilator+error+limit+1000000"


class Build:
    def __init__(self, key, flist, top, defines):
        self.key = key
        self.flist = flist
        self.top = top
        self.defines = defines
        self.state = "waiting"
        self.seconds = 0.0
        self.cpu = 0.0
        self.memory = 0
        self.tests = []
        self.size = source_size(flist)
        self.tries = 0


class Test:
    def __init__(self, name, build, seed, random, plusargs):
        self.name = name
        self.build = build
        self.seed = seed
        self.random = random
        self.plusargs = plusargs
        self.state = "waiting"
        self.seconds = 0.0
        self.cpu = 0.0
        self.fold = -1


def source_size(flist):
    """Bytes of the sources a file list names, through nested lists."""
    total = 0
    if not os.path.exists(flist):
        return 0
    with open(flist, encoding="utf-8") as handle:
        for word in handle.read().split():
            if word == "-f":
                continue
            if word.endswith(".f"):
                total += source_size(word)
            elif not word.startswith("+") and os.path.exists(word):
                total += os.path.getsize(word)
    return total


def memory_free():
    """Available memory in bytes, or a large figure where it cannot be read."""
    try:
        with open("/proc/meminfo", encoding="utf-8") as handle:
            for text in handle:
                if text.startswith("MemAvailable:"):
                    return int(text.split()[1]) * 1024
    except OSError:
        pass
    return 1 << 40


def memory_held_by(root):
    """Resident bytes of a process and all its descendants."""
    parents = {}
    sizes = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                fields = handle.read().rpartition(")")[2].split()
            parents[int(entry)] = int(fields[1])
            sizes[int(entry)] = int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
        except (OSError, IndexError, ValueError):
            continue
    total = 0
    for pid, size in sizes.items():
        ancestor = pid
        while ancestor > 1 and ancestor != root:
            ancestor = parents.get(ancestor, 0)
        if ancestor == root:
            total += size
    return total


def prune_build(folder):
    """Remove the generated C++, objects and precompiled headers of a linked build.

    Only the linked model, the build log and the make and dependency files are
    kept, because CI once ran out of disk in the coverage folder. A failed
    build keeps its files for the log.
    """
    model = os.path.join(folder, "obj")
    removed = 0
    for name in os.listdir(model):
        path = os.path.join(model, name)
        if name.endswith(GENERATED) and os.path.isfile(path):
            removed += os.path.getsize(path)
            os.remove(path)
    return removed


def parse_folds(texts):
    """Fold rules FILE_LIST:DEFINES:ARGS, from words of the command line."""
    folds = []
    for text in texts:
        parts = text.split(":")
        if len(parts) != 3 or not parts[1].startswith("+define+"):
            sys.exit(f"fold '{text}': expected FILE_LIST:+define+...:ARGS")
        folds.append((parts[0], parts[1], shlex.split(parts[2])))
    return folds


def read_lists(paths, builds, tests, folds=()):
    """Fill builds and tests from the test lists, first entry of a name wins.

    A test whose file list and define word match a fold rule is built without
    that define word and runs with the rule's arguments added.
    """
    for path in paths:
        if not os.path.exists(path):
            sys.exit(f"no test list {path}")
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                fields = [field.strip() for field in text.rstrip("\n").split("|")]
                if len(fields) < 5 or not fields[0] or fields[0].startswith("#"):
                    continue
                name, flist, top, seed, random = fields[:5]
                words = shlex.split(fields[5]) if len(fields) > 5 else []
                if name in tests:
                    continue
                defines = [word for word in words if word.startswith("+define+")]
                plusargs = [word for word in words if not word.startswith("+define+")]
                fold = -1
                for index, (fold_list, fold_define, fold_args) in enumerate(folds):
                    if fold < 0 and flist == fold_list and fold_define in defines:
                        defines.remove(fold_define)
                        plusargs += fold_args
                        fold = index
                key = top + "-" + hashlib.md5(" ".join([flist] + defines).encode()).hexdigest()[:8]
                if key not in builds:
                    builds[key] = Build(key, flist, top, defines)
                tests[name] = Test(name, builds[key], seed, random, plusargs)
                tests[name].fold = fold
                builds[key].tests.append(tests[name])


def read_times(path):
    """Seconds per build key and test name from an earlier run."""
    times = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                kind, name, seconds = text.split()
                times[(kind, name)] = float(seconds)
    return times


def build_command(build, out, jobs, unoptimised=""):
    """Generate the model, then compile it once the generator has exited.

    The generator holds up to 2 GB until it ends, so the compile runs as a
    separate step rather than under --build. The runtime library is shared by
    every build of the run and compiled by the first one that needs it.
    """
    folder = os.path.join(out, "builds", build.key)
    model = os.path.join(folder, "obj")
    configs = ["dv/verilator/coverage.vlt"]
    if not build.flist.startswith("dv/unit/prim/"):
        configs.append("dv/verilator/coverage_prim.vlt")
    generate = [
        "verilator", *BUILD_OPTIONS, *configs, *build.defines, "-f", build.flist,
        "--top-module", build.top, "-Mdir", model, "-o", "../sim",
    ]
    make = [
        "make", "-C", model, "-f", f"V{build.top}.mk", "-f", os.path.abspath("dv/verilator/build.mk"),
        f"RUNTIME_DIR={os.path.abspath(os.path.join(out, 'runtime'))}",
    ]
    runtime = make + ["runtime"]
    compile_model = make + ["VM_GLOBAL_FAST=", "VM_GLOBAL_SLOW=", "-j", str(jobs)]
    if unoptimised and re.search(unoptimised, build.top):
        compile_model.append("MODEL_OPT=-O0")
    return ["sh", "-c", " && ".join(shlex.join(step) for step in (generate, runtime, compile_model))]


def test_command(test, out):
    folder = os.path.join(out, "tests", test.name)
    reset = "0" if test.random == "-" else "2"
    return [
        os.path.join(out, "builds", test.build.key, "sim"),
        f"+verilator+seed+{test.seed}", f"+verilator+rand+reset+{reset}",
        f"+verilator+coverage+file+{os.path.join(folder, 'coverage.dat')}",
        *test.plusargs,
    ]


def passed(log_path, code):
    if code != 0:
        return False
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    return any(line.startswith("PASS") for line in lines) and \
        not any(line.startswith("FAIL") or re.search(ERROR_PATTERN, line) for line in lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out", help="output folder")
    parser.add_argument("jobs", type=int, help="processor slots to fill")
    parser.add_argument("lists", nargs="+", help="test lists")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs per build")
    parser.add_argument("--builds", type=int, default=2, help="builds at a time")
    parser.add_argument("--build-memory", type=float, default=4.5,
                        help="free memory in GB that a build of the largest file list needs")
    parser.add_argument("--memory-floor", type=float, default=6.0,
                        help="free memory in GB below which no build starts")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", 900)))
    parser.add_argument("--only", default="", help="run only tests whose name matches")
    parser.add_argument("--skip", action="append", default=[],
                        help="REGEX:REASON, leave out tests whose name matches, for REASON")
    parser.add_argument("--reuse", action="store_true", help="keep builds that exist")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--fold", action="append", default=[],
                        help="FILE_LIST:DEFINES:ARGS, run such tests without DEFINES, with ARGS")
    parser.add_argument("--skip-file", default="",
                        help="file of NAME | REASON lines, tests left out for REASON")
    parser.add_argument("--shorten", action="append", default=[],
                        help="REGEX:ARGS, run matching tests with ARGS put first")
    parser.add_argument("--survey", action="store_true",
                        help="run every test in full, and each short form beside it as NAME__short")
    parser.add_argument("--unoptimised", default="",
                        help="compile builds whose top module matches without optimisation")
    parser.add_argument("--test-times", default="dv/tests.times",
                        help="seconds of each test in the simulator, for the order of a first run")
    parser.add_argument("--dry-run", action="store_true", help="list builds and tests, run nothing")
    args = parser.parse_args()

    builds = {}
    tests = {}
    read_lists(args.lists, builds, tests, parse_folds(args.fold))
    try:
        known = known_failures.listed(args.known) if args.known else {}
    except (OSError, ValueError) as error:
        sys.exit(str(error))
    for name in known:
        if name in tests:
            tests[name].plusargs.append(ERROR_LIMIT)

    # A plusarg read with $value$plusargs takes its first match, so arguments
    # put first override those of the list
    shortened = []
    for rule in args.shorten:
        pattern, _, words = rule.partition(":")
        matched = [test for name, test in tests.items() if re.search(pattern, name)]
        if not matched or not words:
            sys.exit(f"shorten '{rule}': expected REGEX:ARGS matching at least one test")
        for test in matched:
            if args.survey:
                short = Test(test.name + "__short", test.build, test.seed, test.random,
                             shlex.split(words) + test.plusargs)
                short.fold = test.fold
                tests[short.name] = short
                test.build.tests.append(short)
            else:
                test.plusargs = shlex.split(words) + test.plusargs
            shortened.append(test.name)
    if shortened:
        print(f"shortened: {len(shortened)} tests: {' '.join(sorted(shortened))}", flush=True)
    skipped = {}
    for rule in args.skip:
        pattern, _, reason = rule.partition(":")
        matched = [name for name in tests if re.search(pattern, name)]
        if not matched or not reason.strip():
            sys.exit(f"skip '{rule}': expected REGEX:REASON matching at least one test")
        print(f"left out ({reason.strip()}): {' '.join(sorted(matched))}", flush=True)
        for name in matched:
            skipped.setdefault(name, reason.strip())
    if args.skip_file and not args.survey:
        if not os.path.exists(args.skip_file):
            sys.exit(f"no skip list {args.skip_file}")
        listed = 0
        with open(args.skip_file, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                if not text.strip() or text.startswith("#"):
                    continue
                name, _, reason = (field.strip() for field in text.partition("|"))
                if not name or not reason:
                    sys.exit(f"{args.skip_file}:{number}: expected 'NAME | REASON'")
                if name not in tests:
                    sys.exit(f"{args.skip_file}:{number}: no test {name} in the lists")
                skipped.setdefault(name, reason)
                listed += 1
        print(f"left out by {args.skip_file}: {listed} tests", flush=True)
    kept = set(tests) - set(skipped)

    # A test whose build, seed, start state and arguments equal those of
    # another, mostly after a fold, would only repeat it. Unfolded tests and
    # those of the first fold rules are kept. A repeat of a skipped test is
    # left out too, because the skip list names only the first of a pair.
    runs = {}
    repeats = []
    for name, test in sorted(tests.items(), key=lambda item: item[1].fold):
        run = (test.build.key, test.seed, test.random, tuple(test.plusargs))
        if run in runs:
            if name in kept:
                kept.discard(name)
                repeats.append(f"{name}={runs[run]}")
        else:
            runs[run] = name
    if repeats:
        print(f"left out as repeats: {len(repeats)} tests (name=repeated): {' '.join(repeats)}",
              flush=True)
    left_out = sorted(set(tests) - kept)
    selection = [f"run {name}" for name in sorted(kept)]
    selection += [f"skip {name}: {skipped[name]}" for name in sorted(skipped)]
    selection += [f"repeat {text.replace('=', ' of ')}" for text in repeats]
    for name in list(tests):
        if name not in kept or (args.only and not re.search(args.only, name)):
            tests[name].build.tests.remove(tests[name])
            del tests[name]
    builds = {key: build for key, build in builds.items() if build.tests}
    if not tests:
        sys.exit("no test selected")
    if args.dry_run:
        for build in builds.values():
            level = "-O0" if args.unoptimised and re.search(args.unoptimised, build.top) else "-O1"
            print(f"build {build.key} {level} {build.flist} {' '.join(build.defines)}")
            for test in build.tests:
                print(f"    {test.name} seed {test.seed} start {test.random} {' '.join(test.plusargs)}")
        print(f"{len(builds)} builds, {len(tests)} tests")
        return 0
    times = read_times(os.path.join(args.out, "times.txt"))

    # Without an earlier run here, a test is weighed by its seconds in the
    # simulator, so that a clean clone still starts the longest tests first
    hints = {}
    if args.test_times and os.path.exists(args.test_times):
        with open(args.test_times, encoding="utf-8") as handle:
            for text in handle:
                words = text.split()
                if len(words) == 2 and not text.startswith("#"):
                    hints[words[0]] = float(words[1])
    for folder in ("builds", "tests"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)

    # The report merges every result left in the folder, so results of tests
    # that are no longer listed or are skipped go. An --only run keeps the
    # results of the other listed tests, to complete or refresh a run.
    for name in os.listdir(os.path.join(args.out, "tests")):
        if name not in kept:
            subprocess.run(["rm", "-rf", os.path.join(args.out, "tests", name)], check=True)

    # The report checks that every selected test left a result and its data
    with open(os.path.join(args.out, "selection.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(selection) + "\n")

    # Slowest first: a build by its own time plus its longest test. Without
    # earlier times a build is taken to grow with its sources, up to about
    # twenty minutes of processor time for the whole top level.
    largest = max(build.size for build in builds.values()) or 1

    def test_cost(test):
        return times.get(("test", test.name), hints.get(test.name, 60.0))

    def build_cost(build):
        own = times.get(("build", build.key), 1200.0 * build.size / largest)
        return own + max(test_cost(t) for t in build.tests)

    pending_builds = sorted(builds.values(), key=build_cost, reverse=True)

    # Memory that running builds may still take, as they grow over minutes
    def memory_held():
        held = 0.0
        for _, item, _, _, started in running.values():
            if isinstance(item, Build) and time.time() - started < 900:
                held += args.build_memory * (1 << 30) * item.size / largest
        return held
    ready_tests = []
    running = {}
    free = args.jobs
    start = time.time()
    peak_memory = 0

    # Builds kept from an earlier run take no slot, so their tests start at once
    if args.reuse:
        for build in list(pending_builds):
            if os.access(os.path.join(args.out, "builds", build.key, "sim"), os.X_OK):
                pending_builds.remove(build)
                build.state = "reused"
                print(f"reused {build.key}", flush=True)
                ready_tests.extend(build.tests)

    def launch(item, command, log_path, slots):
        nonlocal free
        handle = open(log_path, "w", encoding="utf-8")
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        running[process.pid] = (process, item, handle, slots, time.time())
        free -= slots

    # ==========================================================================
    # Schedule
    # ==========================================================================
    while pending_builds or ready_tests or running:
        # Longest remaining path first: a build counts with its longest test.
        # A build of a large file list also waits for free memory while other
        # work of the run holds some, because the compiler was seen to be
        # killed with several of them at once. With nothing running it starts
        # anyway, so that a small machine is slow rather than stuck.
        ready_tests.sort(key=test_cost, reverse=True)
        while free >= 1 and (pending_builds or ready_tests):
            build = pending_builds[0] if pending_builds else None
            if build and running:
                need = args.build_memory * (1 << 30) * build.size / largest
                if memory_free() < max(args.memory_floor * (1 << 30), need + memory_held()):
                    build = None
            # Builds hold at most half the slots while tests wait, so a first
            # run without earlier times still runs tests as builds finish
            building = sum(slots for _, item, _, slots, _ in running.values()
                           if isinstance(item, Build))
            if build and ready_tests and building >= args.jobs // 2:
                build = None
            if build and sum(isinstance(item, Build) for _, item, _, _, _ in running.values()) \
                    >= args.builds:
                build = None
            if build and (not ready_tests or build_cost(build) >= test_cost(ready_tests[0])):
                pending_builds.pop(0)
                folder = os.path.join(args.out, "builds", build.key)
                slots = min(args.build_jobs, free)
                subprocess.run(["rm", "-rf", folder], check=True)
                os.makedirs(folder)
                build.state = "building"
                launch(build, build_command(build, args.out, slots, args.unoptimised),
                       os.path.join(folder, "build.log"), slots)
            elif ready_tests:
                test = ready_tests.pop(0)
                folder = os.path.join(args.out, "tests", test.name)
                subprocess.run(["rm", "-rf", folder], check=True)
                os.makedirs(folder)
                launch(test, ["timeout", str(args.timeout)] + test_command(test, args.out),
                       os.path.join(folder, "sim.log"), 1)
            else:
                break

        if not running:
            if pending_builds and not ready_tests:
                time.sleep(5)
            continue
        # A build held back for memory is tried again every few seconds, and
        # the memory of the whole run is sampled as often
        pid, status, usage = os.wait4(-1, os.WNOHANG)
        if pid == 0:
            peak_memory = max(peak_memory, memory_held_by(os.getpid()))
            time.sleep(2)
            continue
        if pid not in running:
            continue
        process, item, handle, slots, started = running.pop(pid)
        handle.close()
        free += slots
        code = os.waitstatus_to_exitcode(status)
        item.seconds = time.time() - started
        item.cpu = usage.ru_utime + usage.ru_stime
        item.memory = usage.ru_maxrss * 1024
        if isinstance(item, Build):
            folder = os.path.join(args.out, "builds", item.key)
            if code == 0 and os.access(os.path.join(folder, "sim"), os.X_OK):
                item.state = "built"
                pruned = prune_build(folder)
                print(f"built  {item.key} ({item.seconds:.0f} s, {item.cpu:.0f} s cpu, "
                      f"{item.memory / (1 << 30):.1f} GB peak, {len(item.tests)} tests, "
                      f"{pruned / (1 << 20):.0f} MB of build files removed)", flush=True)
                ready_tests.extend(item.tests)
            elif item.tries < 2 and re.search(
                    r"(Killed|Terminated) signal|threw signal",
                    open(os.path.join(folder, "build.log"), encoding="utf-8",
                         errors="replace").read()):
                # A compiler killed from outside, mostly for memory, is retried
                item.tries += 1
                item.state = "waiting"
                print(f"retry  {item.key} (compiler killed)", flush=True)
                pending_builds.insert(0, item)
            else:
                item.state = "failed"
                print(f"FAILED {item.key} (log {folder}/build.log)", flush=True)
                for test in item.tests:
                    test.state = "NOTRUN"
                    folder = os.path.join(args.out, "tests", test.name)
                    os.makedirs(folder, exist_ok=True)
                    with open(os.path.join(folder, "result"), "w", encoding="utf-8") as result:
                        result.write(f"NOTRUN {test.name} (build {item.key} failed)\n")
        else:
            folder = os.path.join(args.out, "tests", item.name)
            log_path = os.path.join(folder, "sim.log")
            item.state = "PASS" if passed(log_path, code) else "FAIL"
            note = ""
            if item.state == "FAIL" and item.name in known:
                with open(log_path, encoding="utf-8", errors="replace") as handle:
                    listed, verdict = known_failures.judge(handle.read(), code, known[item.name],
                                                           ERROR_PATTERN)
                item.state = "KNOWN" if listed else "FAIL"
                note = f", known failure: {verdict}" if listed else f", listed, but {verdict}"
            line = f"{item.state:6} {item.name} ({item.seconds:.0f} s, {item.cpu:.0f} s cpu"
            line += f", exit {code}, log {log_path}{note})" if item.state != "PASS" else ")"
            print(line, flush=True)
            with open(os.path.join(folder, "result"), "w", encoding="utf-8") as result:
                result.write(line + "\n")

    # ==========================================================================
    # Summary
    # ==========================================================================
    elapsed = time.time() - start

    # Times of builds and tests outside this run are kept for the next one
    for build in builds.values():
        if build.state == "built":
            times[("build", build.key)] = build.seconds
    for test in tests.values():
        if test.state in ("PASS", "FAIL", "KNOWN"):
            times[("test", test.name)] = test.seconds
    with open(os.path.join(args.out, "times.txt"), "w", encoding="utf-8") as handle:
        for (kind, name), seconds in sorted(times.items()):
            handle.write(f"{kind} {name} {seconds:.1f}\n")

    results = sorted(tests.values(), key=lambda t: t.name)
    with open(os.path.join(args.out, "results.txt"), "w", encoding="utf-8") as handle:
        for test in results:
            with open(os.path.join(args.out, "tests", test.name, "result"), encoding="utf-8") as r:
                handle.write(r.read())

    # Processor time does not grow with other load on the machine, unlike wall time
    build_cpu = sum(b.cpu for b in builds.values())
    test_cpu = sum(t.cpu for t in tests.values())
    with open(os.path.join(args.out, "timing.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"wall time {elapsed:.0f} s on {args.jobs} slots, load average "
                     f"{os.getloadavg()[0]:.1f} at the end\n")
        handle.write(f"processor time: {len(builds)} builds {build_cpu:.0f} s, "
                     f"{len(tests)} tests {test_cpu:.0f} s, total "
                     f"{(build_cpu + test_cpu) / 60:.1f} minutes\n")
        handle.write(f"peak memory of the run, sampled every 2 s: "
                     f"{peak_memory / (1 << 30):.1f} GB\n")
        if left_out:
            handle.write(f"left out: {len(left_out)} tests, {len(repeats)} of them as repeats\n")
        handle.write("slowest tests (wall, processor):\n")
        for test in sorted(tests.values(), key=lambda t: t.cpu, reverse=True)[:12]:
            handle.write(f"    {test.name:28} {test.seconds:6.0f} s {test.cpu:6.0f} s\n")
        handle.write("slowest builds (wall, processor, peak memory of one process):\n")
        for build in sorted(builds.values(), key=lambda b: b.cpu, reverse=True)[:8]:
            handle.write(f"    {build.key:28} {build.seconds:6.0f} s {build.cpu:6.0f} s "
                         f"{build.memory / (1 << 30):4.1f} GB  "
                         f"{' '.join(build.defines)}\n")

    failed = [t for t in tests.values() if t.state != "PASS"]
    unexpected = [t for t in failed if t.state != "KNOWN"]
    print(f"{len(tests) - len(failed)} passed, {len(failed)} failed "
          f"({len(failed) - len(unexpected)} known), wall time {elapsed:.0f} s", flush=True)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
