#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build testbenches and run the test lists
# =============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

# The RTL carries no timescale, so --timescale gives it one to avoid Verilator
# refusing a mix with testbench files that have their own.
VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-O2",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "--timescale", "1ns/1ps",
]
TOP_BUILDS = {"6p": 1, "4p2": 2}
TOP_INCLUDES = ["rtl/include", "dv/tb", "dv/models", "dv/checkers", "dv/tests"]
ERROR_PATTERN = re.compile(r"%Error|%Fatal|Assertion failed")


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


def read_known(root, path, problems):
    known = {}
    full = os.path.join(root, path)
    if not os.path.exists(full):
        return known
    for number, fields in read_lines(full):
        if len(fields) < 3:
            problems.append(f"{path}:{number}: expected '<build> <test> <reason>'")
            continue
        known[(fields[0], fields[1])] = " ".join(fields[2:])
    return known


# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
def packages_first(files):
    return sorted(files, key=lambda name: (not name.endswith("_pkg.sv"), name))


def build_command(root, build, obj_dir, jobs):
    command = ["verilator"] + VERILATOR_FLAGS + ["-j", str(jobs), "-Mdir", obj_dir]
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


def build_one(root, out, build, jobs):
    if build not in TOP_BUILDS and not build.startswith("unit-"):
        return None, f"unknown build '{build}'"
    obj_dir = os.path.abspath(os.path.join(out, "obj", build))
    os.makedirs(obj_dir, exist_ok=True)
    command, top = build_command(root, build, obj_dir, jobs)
    log = os.path.join(out, f"{build}.build.log")
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n\n")
        handle.flush()
        status = subprocess.run(command, cwd=root, stdout=handle,
                                stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL).returncode
    if status != 0:
        return None, f"build failed, see {log}"
    return os.path.join(obj_dir, f"V{top}"), None


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def run_one(root, out, binary, key, plusargs, timeout):
    build, name, seed = key
    log = os.path.join(out, f"{build}-{name}-{seed}.log")
    command = [binary, f"+TEST={name}", f"+SEED={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + plusargs
    start = time.monotonic()
    with open(log, "w") as handle:
        try:
            status = subprocess.run(command, cwd=root, stdout=handle,
                                    stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "TIMEOUT", time.monotonic() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = (status == 0
              and re.search(rf"^TEST {re.escape(name)} PASSED\s*$", text, re.M)
              and not ERROR_PATTERN.search(text))
    return ("PASS" if passed else "FAIL"), time.monotonic() - start


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-jobs", type=int, default=None)
    parser.add_argument("--timeout", type=float, default=900.0)
    parser.add_argument("--list", action="append", dest="lists")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    args = parser.parse_args()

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

    # Build
    binaries = {}
    build_errors = {}
    for build in sorted(builds):
        binary, error = build_one(root, out, build, args.build_jobs or args.jobs)
        if error:
            build_errors[build] = error
            print(f"BUILD   {build}: {error}", flush=True)
        else:
            binaries[build] = binary
            print(f"BUILD   {build}: ok", flush=True)

    # Run
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for key, plusargs in tests.items():
            if key[0] in binaries:
                futures[pool.submit(run_one, root, out, binaries[key[0]], key,
                                    plusargs, args.timeout)] = key
            else:
                results[key] = "NOBUILD"
                print(f"NOBUILD {' '.join(key)}", flush=True)
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            verdict, seconds = future.result()
            results[key] = verdict
            print(f"{verdict:<7} {' '.join(key)} ({seconds:.1f} s)", flush=True)

    # Summary
    passed = failed = known_failed = known_passed = 0
    for key, verdict in sorted(results.items()):
        listed = known.get(key[:2])
        if listed is not None and verdict != "NOBUILD":
            if verdict == "PASS":
                known_passed += 1
                print(f"known failure now passes: {' '.join(key)}")
            else:
                known_failed += 1
                print(f"known failure: {' '.join(key)}: {listed}")
        elif verdict == "PASS":
            passed += 1
        else:
            failed += 1
    for problem in problems:
        print(f"error: {problem}")
    print(f"{known_failed} known failures, {known_passed} listed as known but passed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or build_errors or problems else 0


if __name__ == "__main__":
    sys.exit(main())
