#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : figures and verdict of the unit layouts
# =============================================================================

import argparse
import pathlib
import re
import sys

NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"

FIGURE_LINES = {
    "corner": re.compile(
        rf"corner\s+(\w+)\s+setup_wns\s+{NUMBER}\s+setup_tns\s+{NUMBER}\s+"
        rf"hold_wns\s+{NUMBER}\s+hold_tns\s+{NUMBER}"),
    "constraints": re.compile(r"constraints\s+(complete|incomplete)"),
    "cells": re.compile(
        rf"cells\s+(\d+)\s+flops\s+(\d+)\s+area_um2\s+{NUMBER}\s+physical\s+(\d+)"),
    "nets": re.compile(r"nets\s+(\d+)\s+unrouted\s+(\d+)"),
    "spread": re.compile(
        rf"spread\s+(\w+)\s+phase\s+(\d+)\s+(?:ps\s+{NUMBER}\s+early\s+(\S+)\s+late\s+(\S+)|none)"),
}
SYNTH_CELLS = re.compile(r"^\s+(\d+)\s+\S+ cells$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)")
CORNERS = ("WC", "BC")

# Units that drive the gate and fine-code pins, and the limit on the spread
# of one phase's pins (one delay-line tick, 3.125 ns / 32)
SPREAD_UNITS = {"dpwm"}
PHASES = 6
TICK_PS = 3125 / 32


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def parse_figures(path):
    figures = {"corner": {}, "spread": {}}
    seen = set()
    for line in read(path).splitlines():
        line = line.strip()
        if not line:
            continue
        for key, pattern in FIGURE_LINES.items():
            match = pattern.fullmatch(line)
            if match:
                break
        else:
            raise ReportError(f"unparsed line in {path}: {line}")
        values = match.groups()
        label = (key,) + values[:{"corner": 1, "spread": 2}.get(key, 0)]
        if label in seen:
            raise ReportError(f"repeated line in {path}: {line}")
        seen.add(label)
        if key == "corner":
            figures["corner"][values[0]] = [float(value) for value in values[1:]]
        elif key == "spread":
            spread = None if values[2] is None else float(values[2])
            figures["spread"][(values[0], int(values[1]))] = spread
        elif key == "constraints":
            figures["constraints"] = values[0]
        elif key == "cells":
            figures["cells"] = int(values[0])
            figures["flops"] = int(values[1])
            figures["area"] = float(values[2])
        else:
            figures["nets"] = int(values[0])
            figures["unrouted"] = int(values[1])
    for key in ("constraints", "cells", "nets"):
        if key not in figures:
            raise ReportError(f"no {key} line in {path}")
    for corner in CORNERS:
        if corner not in figures["corner"]:
            raise ReportError(f"no corner {corner} in {path}")
    return figures


def parse_synth_cells(path):
    for line in read(path).splitlines():
        match = SYNTH_CELLS.match(line)
        if match:
            return int(match.group(1))
    raise ReportError(f"no cell count in {path}")


def parse_route(log_path, drc_path):
    counts = ROUTE_VIOLATIONS.findall(read(log_path))
    if not counts:
        raise ReportError(f"no violation count in {log_path}")
    listed = read(drc_path).count("violation type")
    return max(int(counts[-1]), listed)


def unit_row(folder, unit, build):
    name = f"bvr_{unit}_{build}"
    reports = folder / "reports" / "asap7" / name / "base"
    logs = folder / "logs" / "asap7" / name / "base"

    status = read(folder / "flow.status").strip()
    if status != "done":
        raise ReportError(f"flow {status or 'status empty'}, see {folder / 'flow.log'}")
    figures = parse_figures(reports / "6_figures.rpt")
    synth_cells = parse_synth_cells(reports / "synth_stat.txt")
    violations = parse_route(logs / "5_2_route.log", reports / "5_route_drc.rpt")

    setup_wc = figures["corner"]["WC"]
    faults = []
    for corner in CORNERS:
        setup_wns, _, hold_wns, _ = figures["corner"][corner]
        if setup_wns < 0:
            faults.append(f"setup {corner}")
        if hold_wns < 0:
            faults.append(f"hold {corner}")
    if violations:
        faults.append("DRC")
    if figures["unrouted"]:
        faults.append("unrouted")
    if figures["constraints"] != "complete":
        faults.append("constraints")

    spreads = {}
    if unit in SPREAD_UNITS:
        for corner in CORNERS:
            spreads[corner] = [figures["spread"].get((corner, phase))
                               for phase in range(PHASES)]
            if None in spreads[corner]:
                faults.append(f"pin spread {corner} missing")
            elif max(spreads[corner]) >= TICK_PS:
                faults.append(f"pin spread {corner}")

    row = (
        f"{unit:<9} {build:<4} {synth_cells:>7} {figures['cells']:>7} "
        f"{figures['flops']:>6} {figures['area']:>9.1f} "
        f"{setup_wc[0]:>8.1f} {setup_wc[1]:>9.1f} "
        f"{figures['corner']['BC'][0]:>8.1f} "
        f"{setup_wc[2]:>7.1f} {figures['corner']['BC'][2]:>7.1f} "
        f"{violations:>4} {figures['nets'] - figures['unrouted']:>6}/{figures['nets']:<6}")
    return row, faults, spreads


def spread_rows(unit, build, spreads):
    rows = []
    for corner, values in spreads.items():
        cells = " ".join("   none" if value is None else f"{value:>7.1f}"
                         for value in values)
        rows.append(f"{unit:<9} {build:<4} {corner:<6} {cells}")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--units", required=True, nargs="+")
    parser.add_argument("--builds", required=True, nargs="+")
    args = parser.parse_args()

    print(f"{'unit':<9} {'build':<4} {'synth':>7} {'cells':>7} {'flops':>6} "
          f"{'area_um2':>9} {'wns_wc':>8} {'tns_wc':>9} {'wns_bc':>8} "
          f"{'hold_wc':>7} {'hold_bc':>7} {'drc':>4} {'routed':>13}  verdict")
    failed = 0
    spread_table = []
    for unit in args.units:
        for build in args.builds:
            folder = args.out / f"{unit}-{build}"
            try:
                row, faults, spreads = unit_row(folder, unit, build)
            except (ReportError, ValueError) as error:
                print(f"{unit:<9} {build:<4} FAIL, {error}")
                failed += 1
                continue
            verdict = "PASS" if not faults else "FAIL, " + ", ".join(faults)
            failed += bool(faults)
            print(f"{row}  {verdict}")
            spread_table += spread_rows(unit, build, spreads)

    if spread_table:
        print()
        print(f"Worst arrival spread of each phase's gate and fine-code pins (ps), "
              f"limit {TICK_PS:.2f}")
        print(f"{'unit':<9} {'build':<4} {'corner':<6} " +
              " ".join(f"{'phase ' + str(phase):>7}" for phase in range(PHASES)))
        for row in spread_table:
            print(row)
        print()

    total = len(args.units) * len(args.builds)
    print(f"pnr: {total - failed} of {total} layouts pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
