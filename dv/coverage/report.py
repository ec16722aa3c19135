#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage data and judge it against the targets
# =============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

# -----------------------------------------------------------------------------
# Targets and units
# -----------------------------------------------------------------------------
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Every RTL file belongs to exactly one unit, by its file name
UNITS = [
    ("frontend", r"bvr_(frontend|fe_\w+)\.v"),
    ("comp", r"bvr_comp(_\w+)?\.v"),
    ("dpwm", r"bvr_dpwm(_\w+)?\.v"),
    ("protect", r"bvr_(protect|prot_\w+)\.v"),
    ("pwrest", r"bvr_pwrest(_\w+)?\.v"),
    ("dtopt", r"bvr_dtopt(_\w+)?\.v"),
    ("seq", r"bvr_seq(_\w+)?\.v"),
    ("regs", r"bvr_regs(_\w+)?\.v"),
    ("top", r"bvr_(top|vrc_\w+|sync|reset_sync)\.v"),
]

COVER_SOURCE = "dv/checkers/bvr_cover_chk.sv"
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s*(?:property\b|\()", re.M)
EXCLUSIONS = "dv/coverage/exclusions.txt"


class Failure(Exception):
    pass


def unit_of(name):
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, name):
            return unit
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Data checks
# -----------------------------------------------------------------------------
# The data must come from one make test run of the present sources, with one
# file for every test that passed and every listed test accounted for. A
# matched known failure (KNOWN) adds its data if it wrote any.
def collect_data(root, data_dir, results_path, problems):
    stamp = os.path.join(data_dir, "sources.txt")
    if not os.path.isfile(stamp):
        raise Failure(f"no coverage data in {data_dir}, run make test first")
    with open(stamp) as handle:
        recorded = handle.read()
    current = run_tests.source_digest(root)
    if recorded != current:
        old = set(recorded.splitlines())
        new = set(current.splitlines())
        changed = sorted({line.split("  ", 1)[1] for line in old ^ new})
        raise Failure("coverage data is stale, these sources changed since make test: "
                      + ", ".join(changed[:10]) + (" ..." if len(changed) > 10 else ""))

    if not os.path.isfile(results_path):
        raise Failure(f"no results file {results_path}, run make test first")
    if os.path.getmtime(results_path) < os.path.getmtime(stamp):
        raise Failure(f"{results_path} is older than the coverage data, run make test again")

    lists = sorted(glob.glob("dv/tests/list*.txt", root_dir=root))
    lists += sorted(glob.glob("dv/unit/*/list.txt", root_dir=root))
    listed = run_tests.read_tests(root, lists, problems)

    verdicts = {}
    with open(results_path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split()
            if len(fields) < 4:
                problems.append(f"{results_path}:{number}: unparsed line '{text.rstrip()}'")
                continue
            verdicts[tuple(fields[1:4])] = fields[0]

    files = []
    for key in sorted(listed):
        name = os.path.join(data_dir, "-".join(key) + ".dat")
        verdict = verdicts.get(key)
        if verdict is None:
            problems.append(f"{' '.join(key)} is listed but has no result")
        elif verdict in ("PASS", "KNOWN"):
            if os.path.isfile(name):
                files.append(name)
            elif verdict == "PASS":
                problems.append(f"{' '.join(key)} passed but wrote no coverage data")
        else:
            problems.append(f"{' '.join(key)} did not pass ({verdict}), its data is not counted")
    return files


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
# One row per excluded source line: file, kind (line, branch or both), the
# exact text of the line and the reason. The text, not the number, names the
# line, so a row whose line moved still finds it and a row whose line changed
# or is gone fails.
def read_exclusions(root, problems):
    rows = []
    path = os.path.join(root, EXCLUSIONS)
    if not os.path.isfile(path):
        problems.append(f"{EXCLUSIONS} is missing")
        return rows
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            fields = [field for field in fields if field != ""]
            where = f"{EXCLUSIONS}:{number}"
            if len(fields) != 4 or fields[1] not in ("line", "branch", "both"):
                problems.append(f"{where}: expected 'file<TAB>line|branch|both<TAB>text<TAB>reason'")
                continue
            source, kind, line_text, reason = fields
            try:
                with open(os.path.join(root, source)) as source_handle:
                    lines = source_handle.read().splitlines()
            except OSError:
                problems.append(f"{where}: no file {source}")
                continue
            matches = [index + 1 for index, line in enumerate(lines)
                       if line.strip() == line_text.strip()]
            if len(matches) != 1:
                problems.append(f"{where}: '{line_text.strip()}' found {len(matches)} times "
                                f"in {source}, expected once")
                continue
            rows.append({"file": source, "kind": kind, "line": matches[0],
                         "text": line_text.strip(), "reason": reason, "hit": 0, "points": 0})
    return rows


# -----------------------------------------------------------------------------
# Line and branch figures from the merged info file
# -----------------------------------------------------------------------------
def read_info(path, problems):
    files = {}
    current = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text:
                continue
            tag, _, value = text.partition(":")
            if tag == "SF":
                current = files.setdefault(value, {"lines": {}, "branches": {}})
            elif tag == "DA" and current is not None:
                line, count = value.split(",")[:2]
                current["lines"][int(line)] = current["lines"].get(int(line), 0) + int(count)
            elif tag == "BRDA" and current is not None:
                line, block, branch, count = value.split(",")
                key = (int(line), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + hits
            elif tag == "end_of_record":
                current = None
            elif tag in ("TN", "BRF", "BRH", "LF", "LH", "FNF", "FNH"):
                pass
            else:
                problems.append(f"{path}:{number}: unparsed line '{text}'")
    return files


def apply_exclusions(info, exclusions):
    for row in exclusions:
        data = info.get(row["file"])
        if data is None:
            continue
        if row["kind"] in ("line", "both") and row["line"] in data["lines"]:
            row["points"] += 1
            row["hit"] += data["lines"][row["line"]] > 0
            del data["lines"][row["line"]]
        if row["kind"] in ("branch", "both"):
            for key in [key for key in data["branches"] if key[0] == row["line"]]:
                row["points"] += 1
                row["hit"] += data["branches"][key] > 0
                del data["branches"][key]


# -----------------------------------------------------------------------------
# Cover points from the merged data file
# -----------------------------------------------------------------------------
def read_points(path, problems):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                problems.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            if fields.get("t") != "user" or not fields.get("page", "").startswith("v_user/bvr_cover"):
                continue
            name = fields.get("o", "")
            points[name] = points.get(name, 0) + int(match.group(2))
    return points


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def figure_row(name, lines_hit, lines, branches_hit, branches):
    line_pct = percent(lines_hit, lines)
    branch_pct = percent(branches_hit, branches)
    verdict = "PASS" if line_pct >= LINE_TARGET and branch_pct >= BRANCH_TARGET else "FAIL"
    text = (f"{name:<24} {lines_hit:>6} / {lines:<6} {line_pct:6.1f}%   "
            f"{branches_hit:>6} / {branches:<6} {branch_pct:6.1f}%   {verdict}")
    return text, verdict == "PASS"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--data", default="build/test/coverage")
    parser.add_argument("--results", default="build/test/results.txt")
    parser.add_argument("--out", default="build/coverage")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    problems = []
    report = []

    # Data and merge
    try:
        data_files = collect_data(root, os.path.abspath(args.data), os.path.abspath(args.results),
                                  problems)
    except Failure as error:
        print(f"coverage: FAIL, {error}")
        return 1
    if not data_files:
        print("coverage: FAIL, no coverage data files, nothing was measured")
        return 1
    merged = os.path.join(out, "merged.dat")
    info_path = os.path.join(out, "merged.info")
    for name in (merged, info_path):
        if os.path.exists(name):
            os.remove(name)
    status = subprocess.run(["verilator_coverage", "--write", merged, "--write-info", info_path]
                            + data_files, cwd=root, capture_output=True, text=True)
    if status.returncode != 0 or not os.path.isfile(merged) or not os.path.isfile(info_path):
        print("coverage: FAIL, verilator_coverage could not merge the data")
        print(status.stdout + status.stderr)
        return 1
    annotated = os.path.join(out, "annotated")
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                    merged], cwd=root, capture_output=True, text=True)

    # Line and branch figures of the RTL
    info = read_info(info_path, problems)
    exclusions = read_exclusions(root, problems)
    info = {name: data for name, data in info.items() if name.startswith("rtl/")}
    apply_exclusions(info, exclusions)

    rtl_files = sorted(os.path.relpath(name, root)
                       for name in glob.glob(os.path.join(root, "rtl", "*.v")))
    compiled = set()
    for flist in glob.glob(os.path.join(root, "rtl", "*.f")):
        with open(flist) as handle:
            compiled |= {os.path.basename(word) for word in handle.read().split()
                         if word.endswith(".v")}
    unit_sums = {unit: [0, 0, 0, 0] for unit, _ in UNITS}
    total = [0, 0, 0, 0]
    all_pass = True
    report.append(f"{len(data_files)} data files merged by verilator_coverage")
    report.append("")
    report.append(f"{'File':<24} {'Lines':>24}   {'Branches':>24}")
    for name in rtl_files:
        unit = unit_of(os.path.basename(name))
        if unit is None:
            problems.append(f"{name} belongs to no unit in {os.path.relpath(__file__, root)}")
            continue
        data = info.get(name)
        if data is None:
            # Continuous assignments and instances carry no point, so a file
            # of only those is reported as such when a top-level build read it.
            if os.path.basename(name) not in compiled:
                problems.append(f"{name} has no coverage data and is in no file list")
                continue
            data = {"lines": {}, "branches": {}}
        figures = [sum(count > 0 for count in data["lines"].values()), len(data["lines"]),
                   sum(count > 0 for count in data["branches"].values()), len(data["branches"])]
        for index in range(4):
            unit_sums[unit][index] += figures[index]
            total[index] += figures[index]
        text, _ = figure_row(os.path.basename(name), *figures)
        report.append(text if figures[1] or figures[3] else
                      f"{os.path.basename(name):<24} no lines or branches, structural only")

    report.append("")
    report.append(f"{'Unit':<24} {'Lines':>24}   {'Branches':>24}")
    for unit, _ in UNITS:
        text, passed = figure_row(unit, *unit_sums[unit])
        report.append(text)
        all_pass &= passed
    text, passed = figure_row("total", *total)
    report.append(text)
    all_pass &= passed

    # Exclusions
    report.append("")
    report.append(f"{len(exclusions)} exclusions from {EXCLUSIONS}")
    for row in exclusions:
        state = "hit anyway" if row["hit"] else "not hit"
        if row["points"] == 0:
            state = "no coverage point on this line"
            problems.append(f"exclusion {row['file']}:{row['line']} names a line with no point")
        report.append(f"  {row['file']}:{row['line']} {row['kind']} ({row['points']} points, "
                      f"{state}): {row['reason']}")

    # Cover points
    points = read_points(merged, problems)
    with open(os.path.join(root, COVER_SOURCE)) as handle:
        labels = COVER_LABEL.findall(handle.read())
    missed = [label for label in labels if points.get(label, 0) == 0]
    report.append("")
    report.append(f"Cover points: {len(labels) - len(missed)} of {len(labels)} hit")
    for label in labels:
        count = points.get(label)
        state = "MISSED" if not count else "hit"
        if count is None:
            state = "MISSED, no data"
        report.append(f"  {label:<28} {state:<16} {count or 0}")
    for label in sorted(set(points) - set(labels)):
        problems.append(f"cover point {label} in the data is not in {COVER_SOURCE}")

    # Verdict
    for problem in problems:
        report.append(f"error: {problem}")
    passed = all_pass and not missed and not problems
    report.append("")
    report.append(f"coverage: {'PASS' if passed else 'FAIL'}, lines "
                  f"{percent(total[0], total[1]):.1f}%, branches {percent(total[2], total[3]):.1f}% "
                  f"(targets {LINE_TARGET:.0f}% in total and in every unit), "
                  f"{len(labels) - len(missed)} of {len(labels)} cover points hit")
    text = "\n".join(report) + "\n"
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
