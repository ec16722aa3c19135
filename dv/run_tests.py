#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build testbenches and run the test lists
# =============================================================================

import argparse
import filecmp
import glob
import hashlib
import heapq
import os
import queue
import re
import shutil
import subprocess
import sys
import threading
import time

# The RTL carries no timescale, so --timescale gives it one to avoid Verilator
# refusing a mix with testbench files that have their own.
# Verilator is not asked to build (--binary less --build), so that objects of
# an earlier build can be put in place before make runs. Output grouping is
# off because it follows the job count and would rename the files.
VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "-O2",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "--timescale", "1ns/1ps",
    "--output-groups", "0",
]
# The generated C++ is compiled at -O1 instead of the Verilator default -Os,
# because here it compiles about a fifth faster and runs no slower. The dry
# runs that decide which objects can be reused get the same setting.
MAKE_VARIABLES = ["OPT_FAST=-O1"]

# Coverage builds count lines, branches and the cover points of the bound
# checkers. The testbench and its models are switched off in the config file,
# because their points are not reported and would only slow the runs.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/testbench.vlt"]
COVERAGE_SOURCES = ["rtl", "dv", "sw"]
COVERAGE_IGNORED = re.compile(r"(^dv/mutants/|^dv/tests/long/|^dv/tests/durations\.txt$"
                              r"|^dv/tests/known_failures\.txt$|^dv/coverage/(?!testbench)"
                              r"|__pycache__)")
TOP_BUILDS = {"6p": 1, "4p2": 2}
TOP_INCLUDES = ["rtl/include", "dv/tb", "dv/models", "dv/checkers", "dv/tests"]
ERROR_PATTERN = re.compile(r"%Error|%Fatal|Assertion failed")
CHECK_PATTERN = re.compile(r"^\[\d+\] CHECK FAILED: (.*?)\s*$", re.M)

# Work missing from the durations file is taken as long, so a newly listed
# test starts early rather than last.
DURATIONS = "dv/tests/durations.txt"
UNKNOWN_BUILD_SECONDS = 300.0
UNKNOWN_TEST_SECONDS = 900.0


# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------
def read_lines(path):
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if text:
                yield number, text.split()


def read_tests(root, lists, problems):
    tests = {}
    for path in lists:
        if not os.path.isfile(os.path.join(root, path)):
            problems.append(f"{path}: no such test list")
            continue
        for number, fields in read_lines(os.path.join(root, path)):
            where = f"{path}:{number}"
            if len(fields) < 3 or not fields[2].isdigit() or int(fields[2]) == 0:
                problems.append(f"{where}: expected '<build> <test> <seed> [plusargs]' "
                                "with a nonzero seed, because seed 0 makes Verilator pick one")
                continue
            key = tuple(fields[:3])
            if key in tests:
                problems.append(f"{where}: {' '.join(key)} is listed twice")
                continue
            tests[key] = fields[3:]
    return tests


# Known failures
# The entries of one test are kept in file order, and the first names the
# reason of its TEST line. A '*' in a reason stands for any one number.
NUMBER = r"[-+]?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
NEVER_KNOWN = re.compile(r"(watchdog|assertion|unknown test)\b")


def reason_pattern(reason):
    parts = " ".join(reason.split()).split("*")
    return re.compile(NUMBER.join(re.escape(part) for part in parts))


def matches(text, pattern):
    return pattern.fullmatch(" ".join(text.split())) is not None


def verdict_lines(text, name):
    return re.findall(rf"^TEST {re.escape(name)} (.*?)\s*$", text, re.M)


def read_known(root, path, problems):
    known = {}
    full = os.path.join(root, path)
    if not os.path.exists(full):
        problems.append(f"{path}: no such known-failure file")
        return known
    with open(full) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.split(None, 2)
            where = f"{path}:{number}"
            if len(fields) < 3:
                problems.append(f"{where}: expected '<build> <test> <reason>'")
                continue
            reason = " ".join(fields[2].split())
            if NEVER_KNOWN.match(reason):
                problems.append(f"{where}: '{reason}' cannot be a known failure")
                continue
            known.setdefault((fields[0], fields[1]), []).append(reason_pattern(reason))
    return known


# A listed test matches its entry when it ends of itself with its TEST line
# reporting the first reason, every CHECK FAILED line carries one of the
# entry's reasons, and no assertion or simulator error is printed. The answer
# is whether it matched, with the first failure or else what differed.
def judge_known(text, name, status, reasons):
    if status < 0:
        return False, f"killed by signal {-status}"
    if status != 0:
        return False, f"exit status {status}"
    error = ERROR_PATTERN.search(text)
    if error:
        line = text[text.rfind("\n", 0, error.start()) + 1:].split("\n", 1)[0]
        return False, f"error message '{line.strip()}'"
    verdicts = verdict_lines(text, name)
    if len(verdicts) != 1:
        return False, f"{len(verdicts)} TEST {name} lines"
    if not verdicts[0].startswith("FAILED: "):
        return False, f"TEST line '{verdicts[0]}'"
    first = verdicts[0][len("FAILED: "):]
    checks = CHECK_PATTERN.findall(text)
    for line in [first] + checks[:1]:
        if not matches(line, reasons[0]):
            return False, f"first failure '{line}'"
    for line in checks:
        if not any(matches(line, reason) for reason in reasons):
            return False, f"further failure '{line}'"
    return True, first


# -----------------------------------------------------------------------------
# Durations
# -----------------------------------------------------------------------------
# One line per build or test as '<build> <test> <seed> <seconds>', with '-'
# for the test and seed of a build.
def read_durations(path):
    durations = {}
    if path and os.path.exists(path):
        for _, fields in read_lines(path):
            if len(fields) == 4:
                try:
                    durations[tuple(fields[:3])] = float(fields[3])
                except ValueError:
                    pass
    return durations


def write_durations(path, durations):
    header = [
        "# " + "=" * 77,
        f"# {os.path.basename(path)} : measured build and run times, for run order",
        "# " + "=" * 77,
        "# Wall-clock seconds, written by dv/run_tests.py --record. They only set",
        "# the order in which builds and tests start, so a stale entry costs time",
        "# and never a check.",
    ]
    width = max((len(key[1]) for key in durations), default=4)
    with open(path, "w") as handle:
        handle.write("\n".join(header) + "\n")
        for key in sorted(durations):
            build, test, seed = key
            handle.write(f"{build:<12} {test:<{width}} {seed:>4} "
                         f"{durations[key]:8.1f}\n")


def build_key(build):
    return (build, "-", "-")


# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
def packages_first(files):
    return sorted(files, key=lambda name: (not name.endswith("_pkg.sv"), name))


def build_command(root, build, obj_dir, jobs, coverage=False):
    command = ["verilator"] + VERILATOR_FLAGS + ["-j", str(jobs), "-Mdir", obj_dir]
    if coverage:
        command += COVERAGE_FLAGS
    if build in TOP_BUILDS:
        command += [f"-DBVR_RAILS={TOP_BUILDS[build]}", "--top-module", "tb_top"]
        command += [f"-I{folder}" for folder in TOP_INCLUDES]
        command += ["-f", f"rtl/bvr_{build}.f"]
        packages = []
        for folder in TOP_INCLUDES[1:]:
            packages += glob.glob(os.path.join(root, folder, "*_pkg.sv"))
        command += [os.path.relpath(name, root) for name in sorted(packages)]
        command += ["dv/tb/tb_top.sv"]
        return command, "tb_top"

    unit = build[len("unit-"):]
    folder = f"dv/unit/{unit}"
    command += ["--top-module", f"tb_{unit}"]
    command += [f"-I{name}" for name in
                ["rtl/include", "rtl", folder, "dv/models", "dv/checkers"]]

    # A file list in the unit folder replaces the folder's own sources.
    file_lists = sorted(glob.glob(os.path.join(root, folder, "*.f")))
    if file_lists:
        for name in file_lists:
            command += ["-f", os.path.relpath(name, root)]
    else:
        sources = glob.glob(os.path.join(root, folder, "*.sv"))
        sources += glob.glob(os.path.join(root, folder, "*.v"))
        command += [os.path.relpath(name, root) for name in packages_first(sources)]

    # DPI-C sources beside the unit testbench, built against the software header
    c_sources = sorted(glob.glob(os.path.join(root, folder, "*.c")))
    if c_sources:
        command += c_sources + ["-CFLAGS", "-I" + os.path.join(root, "sw")]
    return command, f"tb_{unit}"


# The archive rule of verilated.mk lists its members through $(shell), which
# runs even under make -n. A dry run of the whole build is therefore made only
# in a new folder, and the list it leaves there is removed. An earlier build,
# which other runs may read at the same time, is asked for named objects only.
def make_commands(obj_dir, makefile, targets=None):
    dry = subprocess.run(["make", "-n", "-B", "-k", "-C", obj_dir, "-f", makefile]
                         + MAKE_VARIABLES + (targets or []),
                         capture_output=True, text=True,
                         stdin=subprocess.DEVNULL).stdout
    if targets is None:
        for name in glob.glob(os.path.join(obj_dir, "*.verilator_deplist.tmp")):
            os.remove(name)
    commands = {}
    for line in dry.splitlines():
        words = line.split()
        if "-o" in words[:-1]:
            target = words[words.index("-o") + 1]
        elif "-c" in words and words[-1].endswith(".cpp"):
            target = os.path.basename(words[-1])[:-len(".cpp")] + ".o"
        else:
            continue
        if target.endswith((".o", ".gch")):
            commands[target] = " ".join(words)
    return commands


def read_depends(path):
    try:
        with open(path) as handle:
            text = handle.read().replace("\\\n", " ")
    except OSError:
        return []
    return text.partition(":")[2].split()


def same_file(first, second):
    return (os.path.isfile(first) and os.path.isfile(second)
            and filecmp.cmp(first, second, shallow=False))


# An object of an earlier build of the same testbench is copied in when its
# compile command, its source and every header it read are unchanged, so make
# skips it and a mutant recompiles only the files its change reached. Headers
# read through a precompiled header are listed only in that header's own
# dependencies, so an object that uses one is copied only after it.
def reuse_objects(obj_dir, previous, makefile):
    if not os.path.isdir(previous) or os.path.samefile(obj_dir, previous):
        return 0
    new = make_commands(obj_dir, makefile)
    old = make_commands(previous, makefile, sorted(new))
    reused = set()
    for target in sorted(new, key=lambda name: not name.endswith(".gch")):
        depend_file = re.sub(r"\.(o|gch)$", ".d", target)
        depends = read_depends(os.path.join(previous, depend_file))
        words = new[target].split()
        headers = [words[index + 1] + ".gch" for index, word in enumerate(words[:-1])
                   if word == "-include"]
        if (old.get(target) != new[target] or not depends
                or not os.path.isfile(os.path.join(previous, target))
                or not all(header in reused for header in headers)):
            continue
        if all(os.path.isfile(name) if os.path.isabs(name)
               else same_file(os.path.join(previous, name), os.path.join(obj_dir, name))
               for name in depends):
            shutil.copyfile(os.path.join(previous, target), os.path.join(obj_dir, target))
            shutil.copyfile(os.path.join(previous, depend_file),
                            os.path.join(obj_dir, depend_file))
            reused.add(target)
    return len(reused)


def build_one(root, out, build, jobs, reuse, coverage=False):
    if build not in TOP_BUILDS and not build.startswith("unit-"):
        return None, f"unknown build '{build}'"
    folder = "obj-cov" if coverage else "obj"
    obj_dir = os.path.abspath(os.path.join(out, folder, build))
    os.makedirs(obj_dir, exist_ok=True)
    command, top = build_command(root, build, obj_dir, jobs, coverage)
    makefile = f"V{top}.mk"
    log = os.path.join(out, f"{build}{'.cov' if coverage else ''}.build.log")
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n\n")
        handle.flush()
        status = subprocess.run(command, cwd=root, stdout=handle,
                                stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL).returncode
        if status == 0:
            for previous in reuse:
                reused = reuse_objects(obj_dir, os.path.join(previous, build), makefile)
                if reused:
                    handle.write(f"\n{reused} objects taken from {previous}/{build}\n\n")
                    break
            handle.flush()
            status = subprocess.run(["make", "-C", obj_dir, "-f", makefile, "-j", str(jobs)]
                                    + MAKE_VARIABLES,
                                    stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL).returncode
    if status != 0:
        return None, f"build failed, see {log}"
    return os.path.join(obj_dir, f"V{top}"), None


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A run is stopped early only when --stop-on-fail has seen another test fail,
# and it is then reported as STOPPED, never as a pass.
def run_one(root, out, binary, key, plusargs, timeout, stop, coverage=None, reasons=None):
    build, name, seed = key
    log = os.path.join(out, f"{build}-{name}-{seed}.log")
    command = [binary, f"+TEST={name}", f"+SEED={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + plusargs
    if coverage:
        command.append("+verilator+coverage+file+"
                       + os.path.join(coverage, f"{build}-{name}-{seed}.dat"))
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=root, stdout=handle,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL)
        while True:
            try:
                status = process.wait(timeout=0.5)
                break
            except subprocess.TimeoutExpired:
                pass
            if stop.is_set() or time.monotonic() - start > timeout:
                process.kill()
                process.wait()
                verdict = "STOPPED" if stop.is_set() else "TIMEOUT"
                return verdict, time.monotonic() - start, None
    with open(log, errors="replace") as handle:
        text = handle.read()
    # A check can fail in the time step of the TEST line and print after it,
    # so a pass also needs a log free of CHECK FAILED lines.
    passed = (status == 0
              and verdict_lines(text, name) == ["PASSED"]
              and not CHECK_PATTERN.search(text)
              and not ERROR_PATTERN.search(text))
    if passed:
        return "PASS", time.monotonic() - start, None
    if reasons is None:
        return "FAIL", time.monotonic() - start, None
    matched, detail = judge_known(text, name, status, reasons)
    return ("KNOWN" if matched else "FAIL"), time.monotonic() - start, detail


# -----------------------------------------------------------------------------
# Scheduler
# -----------------------------------------------------------------------------
# Builds and runs share one pool of job slots. The ready item with the longest
# remaining path starts first. A build takes up to build_jobs free slots and
# a run takes one slot. Verilator and make always get build_jobs, even when
# fewer slots are free. The machine is then briefly oversubscribed, which
# costs less than a build crawling on one slot for minutes.
def schedule(root, out, tests, known, builds, durations, args):
    def seconds(key, unknown):
        return durations.get(key, unknown)

    longest = {}
    for key in tests:
        longest[key[0]] = max(longest.get(key[0], 0.0),
                              seconds(key, UNKNOWN_TEST_SECONDS))

    ready = []
    order = 0

    def push(priority, item):
        nonlocal order
        heapq.heappush(ready, (-priority, order, item))
        order += 1

    # Plain unit builds run no test and are only kept for the mutant runner,
    # so they start last.
    for build in sorted(builds):
        push(seconds(build_key(build), UNKNOWN_BUILD_SECONDS) + longest.get(build, 0.0),
             ("build", build, bool(args.coverage)))
    if args.coverage and args.plain_units:
        for build in sorted(builds):
            if build.startswith("unit-"):
                push(0.0, ("build", build, False))

    free = args.jobs
    running = 0
    done = queue.Queue()
    stop = threading.Event()
    binaries = {}
    build_errors = {}
    results = {}
    details = {}
    measured = {}

    # A runner error is reported as a failed build or test, and never leaves
    # the loop waiting for a result.
    def start(item, slots):
        def work():
            began = time.monotonic()
            try:
                if item[0] == "build":
                    outcome = build_one(root, out, item[1], args.build_jobs, args.reuse,
                                        item[2])
                else:
                    key = item[1]
                    outcome = run_one(root, out, binaries[key[0]], key, tests[key],
                                      args.timeout, stop, args.coverage, known.get(key[:2]))
            except Exception as error:
                name = item[1] if item[0] == "build" else " ".join(item[1])
                print(f"error: {name}: {error}", flush=True)
                outcome = ((None, f"runner error: {error}") if item[0] == "build"
                           else ("FAIL", time.monotonic() - began, None))
            done.put((item, slots, outcome, time.monotonic() - began))
        threading.Thread(target=work, daemon=True).start()

    while ready or running:
        while ready and free > 0:
            _, _, item = heapq.heappop(ready)
            if item[0] == "test" and stop.is_set():
                results[item[1]] = "STOPPED"
                print(f"STOPPED {' '.join(item[1])}", flush=True)
                continue
            slots = min(free, args.build_jobs) if item[0] == "build" else 1
            free -= slots
            running += 1
            start(item, slots)
        if not running:
            continue

        item, slots, outcome, elapsed = done.get()
        free += slots
        running -= 1

        if item[0] == "build" and args.coverage and not item[2]:
            binary, error = outcome
            if error:
                build_errors[item[1] + " plain"] = error
            print(f"BUILD   {item[1]} plain: {error or 'ok'} ({elapsed:.1f} s)", flush=True)
            continue

        if item[0] == "build":
            build = item[1]
            binary, error = outcome
            if error:
                build_errors[build] = error
                print(f"BUILD   {build}: {error}", flush=True)
                for key in tests:
                    if key[0] == build:
                        results[key] = "NOBUILD"
                        print(f"NOBUILD {' '.join(key)}", flush=True)
                continue
            binaries[build] = binary
            measured[build_key(build)] = elapsed
            print(f"BUILD   {build}: ok ({elapsed:.1f} s)", flush=True)
            for key in tests:
                if key[0] == build:
                    # Under --stop-on-fail the shortest run goes first, so a
                    # failure stops the rest sooner.
                    expected = seconds(key, UNKNOWN_TEST_SECONDS)
                    push(-expected if args.stop_on_fail else expected, ("test", key))
            continue

        key = item[1]
        verdict, elapsed, detail = outcome
        results[key] = verdict
        if detail:
            details[key] = detail
        if verdict in ("PASS", "FAIL", "KNOWN"):
            measured[key] = elapsed
        print(f"{verdict:<7} {' '.join(key)} ({elapsed:.1f} s)", flush=True)
        if args.stop_on_fail and verdict == "FAIL":
            stop.set()

    return results, details, build_errors, measured


# -----------------------------------------------------------------------------
# Coverage sources
# -----------------------------------------------------------------------------
def source_digest(root):
    lines = []
    for top in COVERAGE_SOURCES:
        for folder, _, files in sorted(os.walk(os.path.join(root, top))):
            for name in sorted(files):
                path = os.path.relpath(os.path.join(folder, name), root)
                if COVERAGE_IGNORED.search(path):
                    continue
                with open(os.path.join(root, path), "rb") as handle:
                    digest = hashlib.sha256(handle.read()).hexdigest()
                lines.append(f"{digest}  {path}\n")
    return "".join(lines)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-jobs", type=int, default=None,
                        help="slots one build may take (default: half of --jobs)")
    parser.add_argument("--timeout", type=float, default=900.0)
    parser.add_argument("--list", action="append", dest="lists")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--durations", default=DURATIONS,
                        help="build and run times that set the start order")
    parser.add_argument("--record", metavar="FILE",
                        help="merge the times measured in this run into FILE")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="stop the remaining runs once one test fails")
    parser.add_argument("--reuse", metavar="DIR", action="append", default=[],
                        help="obj folder of an earlier run whose unchanged objects are copied in")
    parser.add_argument("--results", metavar="FILE",
                        help="write one '<verdict> <build> <test> <seed> [plusargs]' line per test")
    parser.add_argument("--coverage", metavar="DIR",
                        help="build with coverage and write one data file per test to DIR")
    parser.add_argument("--plain-units", action="store_true",
                        help="with --coverage, also build every unit testbench without it")
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)
    args.build_jobs = max(1, args.build_jobs or args.jobs // 2)
    args.reuse = [os.path.abspath(folder) for folder in args.reuse]

    root = os.path.abspath(args.root)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    problems = []

    # Collect lists and builds
    if args.lists:
        lists = args.lists
        builds = set()
    else:
        lists = sorted(glob.glob("dv/tests/list*.txt", root_dir=root))
        lists += sorted(glob.glob("dv/unit/*/list.txt", root_dir=root))
        builds = set(TOP_BUILDS)
        builds |= {"unit-" + path.split("/")[2] for path in lists
                   if path.startswith("dv/unit/")}
    tests = read_tests(root, lists, problems)
    known = read_known(root, args.known, problems)
    builds |= {key[0] for key in tests}
    if not tests:
        for problem in problems:
            print(f"error: {problem}")
        print(f"error: no tests listed in {', '.join(lists)}, nothing was checked")
        return 1

    # A coverage run starts from an empty folder and records the sources it
    # was built from, so that the report can tell stale data.
    if args.coverage:
        args.coverage = os.path.abspath(args.coverage)
        shutil.rmtree(args.coverage, ignore_errors=True)
        os.makedirs(args.coverage)
        with open(os.path.join(args.coverage, "sources.txt"), "w") as handle:
            handle.write(source_digest(root))

    # Build and run
    durations = read_durations(os.path.join(root, args.durations))
    results, details, build_errors, measured = schedule(root, out, tests, known, builds,
                                                           durations, args)
    if args.results:
        with open(args.results, "w") as handle:
            for key, verdict in sorted(results.items()):
                handle.write(" ".join((verdict,) + key + tuple(tests[key])) + "\n")
    if args.record:
        recorded = read_durations(args.record)
        recorded.update(measured)
        write_durations(args.record, recorded)

    # Summary
    # A listed test that passes fails the run, so that its entry is removed and
    # the pass is kept from then on.
    passed = failed = stopped = known_failed = known_passed = 0
    for key, verdict in sorted(results.items()):
        listed = known.get(key[:2])
        if verdict == "STOPPED":
            stopped += 1
        elif verdict == "KNOWN":
            known_failed += 1
            print(f"known failure: {' '.join(key)}: {details[key]}")
        elif verdict == "PASS" and listed:
            known_passed += 1
            print(f"known failure now passes, remove its entry from {args.known}: "
                  f"{' '.join(key)}")
        elif verdict == "PASS":
            passed += 1
        else:
            failed += 1
            if listed:
                print(f"known failure not matched: {' '.join(key)}: "
                      f"{details.get(key, verdict)}")
    for problem in problems:
        print(f"error: {problem}")
    print(f"{known_failed} known failures, {known_passed} listed as known but passed")
    print(f"{passed} passed, {failed} failed"
          + (f", {stopped} stopped after a failure" if stopped else ""))
    return 1 if failed or stopped or known_passed or build_errors or problems else 0


if __name__ == "__main__":
    sys.exit(main())
