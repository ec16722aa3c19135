#!/usr/bin/env python3
# =============================================================================
# breakdown.py : ASAP7 cell and flop counts per unit
# =============================================================================

import argparse
import json
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
VT = "RVT"
CLOCK_PS = 3125

# -----------------------------------------------------------------------------
# Yosys run
# -----------------------------------------------------------------------------
# The synthesis follows the flow's own script (no ABC in the coarse pass, the
# Kogge-Stone adders, the ASAP7 flops and ABC's speed script) but keeps the
# hierarchy. No logic is shared or removed across unit boundaries, so the
# whole-build figures come out above those of make synth, which flattens.


def liberty_files(flow):
    lib = flow / "platforms/asap7/lib/NLDM"
    names = [
        f"asap7sc7p5t_AO_{VT}_SS_nldm_211120.lib.gz",
        f"asap7sc7p5t_INVBUF_{VT}_SS_nldm_220122.lib.gz",
        f"asap7sc7p5t_OA_{VT}_SS_nldm_211120.lib.gz",
        f"asap7sc7p5t_SEQ_{VT}_SS_nldm_220123.lib",
        f"asap7sc7p5t_SIMPLE_{VT}_SS_nldm_211120.lib.gz",
    ]
    files = [lib / name for name in names]
    for path in files:
        if not path.exists():
            sys.exit(f"breakdown: missing liberty file {path}")
    return files


def yosys_script(build, flow, work):
    libs = liberty_files(flow)
    seq = libs[3]
    lib_args = " ".join(f"-liberty {path}" for path in libs)
    dont_use = "-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
    files = []
    for line in (ROOT / f"rtl/bvr_{build}.f").read_text().split():
        if line.startswith("+incdir+"):
            files.append(f"-I {ROOT / line[len('+incdir+'):]}")
        else:
            files.append(str(ROOT / line))
    (work / "abc.constr").write_text(f"set_driving_cell BUFx2_ASAP7_75t_{VT[0]}\nset_load 3.898\n")
    return f"""
read_liberty -lib {" ".join(str(path) for path in libs)}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \\
  --top bvr_vrc_{build} {" ".join(files)}
setattr -unset init
hierarchy -check -top bvr_vrc_{build}
synth -top bvr_vrc_{build} -noabc \\
  -extra-map {flow}/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:$print
opt -purge
dfflibmap -liberty {seq} {dont_use}
opt
setundef -zero
abc -script {flow}/scripts/abc_speed.script {lib_args} {dont_use} \\
  -constr {work}/abc.constr -D {CLOCK_PS}
opt_clean -purge
tee -q -o {work}/stat.json stat -json
"""


# -----------------------------------------------------------------------------
# Counting
# -----------------------------------------------------------------------------
def is_flop(cell_type):
    return cell_type.startswith(("DFF", "ASYNC_DFF"))


def module_name(name):
    return name[1:] if name.startswith("\\") else name


def totals(stat):
    modules = {module_name(name): data for name, data in stat["modules"].items()}
    memo = {}

    def walk(name):
        if name in memo:
            return memo[name]
        cells = flops = 0
        for cell_type, count in modules[name]["num_cells_by_type"].items():
            child = module_name(cell_type)
            if child in modules:
                child_cells, child_flops = walk(child)
                cells += count * child_cells
                flops += count * child_flops
            else:
                cells += count
                flops += count if is_flop(cell_type) else 0
        memo[name] = (cells, flops)
        return memo[name]

    for name in modules:
        walk(name)
    return modules, memo


def instance_path(name):
    # The front end names every instance's module type$top.path.to.instance.
    return module_name(name).split("$", 1)[1].split(".")


def label(name):
    return module_name(name).split("$", 1)[0]


def report(build, work, split):
    stat = json.loads((work / "stat.json").read_text())
    modules, sums = totals(stat)
    top = f"bvr_vrc_{build}"
    core = next(name for name in modules if name.startswith("bvr_top$"))

    rows = []
    glue_cells, glue_flops = sums[core]
    for unit in sorted(t for t in modules[core]["num_cells_by_type"] if module_name(t) in modules):
        unit = module_name(unit)
        cells, flops = sums[unit]
        glue_cells -= cells
        glue_flops -= flops
        rows.append((instance_path(unit)[-1], label(unit), cells, flops))
        if cells < split:
            continue

        # Parts of a large unit, like instances summed
        parts = {}
        own_cells, own_flops = cells, flops
        for part in modules[unit]["num_cells_by_type"]:
            part = module_name(part)
            if part not in modules:
                continue
            part_cells, part_flops = sums[part]
            count, total_cells, total_flops = parts.get(label(part), (0, 0, 0))
            parts[label(part)] = (count + 1, total_cells + part_cells, total_flops + part_flops)
            own_cells -= part_cells
            own_flops -= part_flops
        for part, (count, part_cells, part_flops) in sorted(parts.items()):
            rows.append((f"  {part} x{count}", "", part_cells, part_flops))
        if parts:
            rows.append(("  own logic", "", own_cells, own_flops))
    rows.append(("glue", "bvr_top", glue_cells, glue_flops))

    whole_cells, whole_flops = sums[top]
    print(f"Build {build}: {whole_cells} cells, {whole_flops} flops")
    print(f"{'Instance':<28} {'Module':<16} {'Cells':>8} {'Flops':>7}")
    for name, module, cells, flops in rows:
        print(f"{name:<28} {module:<16} {cells:>8} {flops:>7}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Cells and flops per unit of one build")
    parser.add_argument("build", choices=["6p", "4p2"])
    parser.add_argument("--out", default="build/breakdown")
    parser.add_argument("--split", type=int, default=5000,
                        help="units of at least this many cells are split by submodule")
    parser.add_argument("--report-only", action="store_true",
                        help="print the tables of an earlier run")
    args = parser.parse_args()

    flow = pathlib.Path(os.environ.get("FLOW_HOME", ""))
    if not (flow / "platforms/asap7").is_dir():
        sys.exit("breakdown: FLOW_HOME does not hold the ASAP7 platform")
    work = pathlib.Path(args.out).resolve() / args.build
    work.mkdir(parents=True, exist_ok=True)

    if not args.report_only:
        (work / "breakdown.ys").write_text(yosys_script(args.build, flow, work))
        # ABC hangs on a dumb terminal or a long TMPDIR.
        env = dict(os.environ, TMPDIR="/tmp", TERM="xterm")
        result = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"),
                                 "-s", str(work / "breakdown.ys")], env=env, cwd=ROOT)
        if result.returncode != 0:
            sys.exit(f"breakdown: yosys failed, see {work / 'yosys.log'}")
    report(args.build, work, args.split)


if __name__ == "__main__":
    main()
