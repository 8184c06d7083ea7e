#!/usr/bin/env python3
"""One line per laid-out unit from the flow's reports (cells, area, slack per corner, DRC and unrouted nets),
the own cells of each wiring run, and the modules of the file lists that no run holds."""

import argparse
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
BUILDS = ("cache", "spm")
CONSTANT_CELLS = ("TIEHIx1_ASAP7_75t_R", "TIELOx1_ASAP7_75t_R")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CELL_LIMIT = 40000
NUMBER = r"-?\d+(?:\.\d+)?"

# Flow results in step order, for the step a unit stopped after
STEPS = (
    ("1_synth.odb", "synth"),
    ("2_floorplan.odb", "floorplan"),
    ("3_place.odb", "place"),
    ("4_cts.odb", "cts"),
    ("5_1_grt.odb", "global route"),
    ("5_route.odb", "detailed route"),
    ("6_final.odb", "finish"),
)


class Missing(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except (OSError, UnicodeDecodeError) as error:
        raise Missing(f"cannot read {path}") from error


def search(pattern, text, what, single=False):
    matches = re.findall(pattern, text, re.M)
    if not matches:
        raise Missing(f"no {what}")
    if single and len(matches) > 1:
        raise Missing(f"{what} more than once")
    return matches[-1]


def modified(path):
    try:
        return path.stat().st_mtime
    except OSError as error:
        raise Missing(f"cannot read {path}") from error


def folders(work, root, unit, wrapped=True):
    """The flow's folders of a unit; its top is chosen as syn/Makefile chooses it."""
    name = "scn_" + unit.rpartition("-")[0]
    design = name + "_pnr" if wrapped and (root / "syn" / "wrappers" / f"{name}_pnr.sv").is_file() else name
    paths = {kind: work / unit / kind / PLATFORM / design / unit for kind in ("reports", "results", "logs")}
    paths["top"] = design
    return paths


def last_step(results):
    reached = "nothing"
    for name, step in STEPS:
        if (results / name).exists():
            reached = step
    return reached


def synth_cells(reports):
    text = read(reports["reports"] / "synth_stat.txt")
    return int(search(rf"^\s*(\d+)\s+{NUMBER}(?:E[+-]\d+)?\s+cells$", text, "cell count in synth_stat.txt"))


def file_modules(root):
    """Modules of both builds' file lists."""
    modules = set()
    for build in BUILDS:
        for line in read(root / "rtl" / f"{build}.f").splitlines():
            source = line.split("//")[0].strip()
            if source:
                modules.update(re.findall(r"^\s*module\s+(\w+)", read(root / "rtl" / source), re.M))
    return modules


def hierarchy(paths):
    """Modules elaborated in a run, black boxes left out, from the flow's canonical RTLIL."""
    text = read(paths["results"] / "1_1_yosys_canonicalize.rtlil")
    if len(re.findall(r"^module ", text, re.M)) != len(re.findall(r"^end$", text, re.M)):
        raise Missing("1_1_yosys_canonicalize.rtlil is cut short")
    found = set()
    for attributes, name in re.findall(r"((?:^attribute .*\n)*)^module \\(\S+)$", text, re.M):
        if "attribute \\blackbox 1" not in attributes:
            found.add(name.split("$")[0])
    if paths["top"] not in found:
        raise Missing(f"no module {paths['top']} in 1_1_yosys_canonicalize.rtlil")
    return found


def own_cells(paths, modules):
    """Cells of a wiring run that are neither black boxes of laid-out units nor constant drivers."""
    text = read(paths["reports"] / "synth_stat.txt")
    area = rf"(?:{NUMBER}(?:E[+-]\d+)?|-)"
    total, listing = search(rf"^\s*(\d+)\s+{area}\s+cells\n((?:\s*\d+\s+{area}\s+\S+\n)*)", text, "cell list")
    types = re.findall(rf"^\s*(\d+)\s+{area}\s+(\S+)$", listing, re.M)
    if sum(int(count) for count, cell in types) != int(total):
        raise Missing("cell list in synth_stat.txt does not add up to its count")
    return {
        cell: int(count)
        for count, cell in types
        if cell.split("$")[0] not in modules and cell not in CONSTANT_CELLS
    }


def layout(paths, root):
    # Reports left from an earlier run of the same folder must not pass a newer synthesis.
    synthesized = modified(paths["results"] / "1_1_yosys_canonicalize.rtlil")
    # The port budgets live in the constraints, so a run laid out under other constraints does not count.
    if read(paths["results"] / "1_2_yosys.sdc") != read(root / "syn" / "constraint.sdc"):
        raise Missing("run was synthesized with other constraints than syn/constraint.sdc")
    for path in (paths["results"] / "6_final.odb", paths["reports"] / "6_pnr_summary.rpt",
                 paths["logs"] / "5_2_route.log"):
        if modified(path) < synthesized:
            raise Missing(f"{path.name} is older than the run's synthesis")
    summary = read(paths["reports"] / "6_pnr_summary.rpt")
    values = {}
    for corner in CORNERS:
        for check in CHECKS:
            what = f"{corner} {check} slack"
            values[corner, check] = float(search(rf"^slack {corner} {check} ({NUMBER})$", summary, what, True))
            # OpenSTA reports no constrained path as INF (1e30).
            if abs(values[corner, check]) >= 1e29:
                raise Missing(f"no timed path for {what}")
    for key in ("cells", "macros", "unrouted"):
        values[key] = int(search(rf"^{key} (\d+)$", summary, f"{key} line", True))
    values["area"] = float(search(rf"^area ({NUMBER})$", summary, "area line", True))
    route_log = read(paths["logs"] / "5_2_route.log")
    count = search(r"Number of violations = (.*)$", route_log, "violation count in 5_2_route.log")
    if not re.fullmatch(r"\d+\.", count):
        raise Missing("last violation count in 5_2_route.log does not parse")
    values["drc"] = int(count[:-1])
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="folder that holds one flow folder per run")
    parser.add_argument("--root", type=Path, required=True, help="project root, for the file lists")
    parser.add_argument("--units", nargs="*", default=[], help="UNIT-BUILD, as in PNR_UNITS")
    parser.add_argument("--wiring", nargs="*", default=[], help="UNIT-BUILD, as in PNR_WIRING")
    args = parser.parse_args()

    try:
        modules = file_modules(args.root)
    except Missing as error:
        sys.exit(f"pnr summary: not passed: file lists: {error}")
    covered = {}
    failed = []
    listed = args.units + args.wiring
    twice = sorted({unit for unit in listed if listed.count(unit) > 1})
    if twice:
        failed.append("listed more than once: " + " ".join(twice))

    header = ["unit", "synth cells", "cells", "macros", "area um2"]
    header += [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    header += ["DRC", "unrouted", "result"]
    print(" | ".join(header))

    for unit in args.units:
        paths = folders(args.work, args.root, unit)
        try:
            cells = synth_cells(paths)
            for module in hierarchy(paths) & modules:
                covered.setdefault(module, unit)
        except Missing as error:
            print(f"{unit} | {error}")
            failed.append(unit)
            continue
        try:
            values = layout(paths, args.root)
        except Missing as error:
            print(f"{unit} | {cells} | stopped after {last_step(paths['results'])}: {error}")
            failed.append(unit)
            continue

        slacks = [values[corner, check] for corner in CORNERS for check in CHECKS]
        # The report rounds to 0.1 ps, and a slack just below zero is written as -0.0.
        passed = values["drc"] == 0 and values["unrouted"] == 0 and all(math.copysign(1, slack) > 0 for slack in slacks)
        over = f" (over {CELL_LIMIT:,})" if cells > CELL_LIMIT else ""
        fields = [unit, f"{cells}{over}", str(values["cells"]), str(values["macros"]), f"{values['area']:.0f}"]
        fields += [f"{slack:.1f}" for slack in slacks]
        fields += [str(values["drc"]), str(values["unrouted"]), "pass" if passed else "fail"]
        print(" | ".join(fields))
        if not passed:
            failed.append(unit)

    # Wiring runs hold only black boxes of laid-out units, so each module they elaborate has no logic.
    print("\nwiring run | own cells | result")
    for unit in args.wiring:
        paths = folders(args.work, args.root, unit, wrapped=False)
        try:
            own = own_cells(paths, modules)
            wired = hierarchy(paths) & modules
        except Missing as error:
            print(f"{unit} | {error}")
            failed.append(unit)
            continue
        listed = ", ".join(f"{count} {cell}" for cell, count in sorted(own.items()))
        print(f"{unit} | {sum(own.values())}{' (' + listed + ')' if own else ''} | {'fail' if own else 'pass'}")
        if own:
            failed.append(unit)
        else:
            for module in wired:
                covered.setdefault(module, unit)

    print("\nmodule | run")
    for module in sorted(modules):
        print(f"{module} | {covered.get(module, 'none')}")
    missing = sorted(modules - covered.keys())
    if missing:
        failed.append("modules in no run: " + " ".join(missing))

    if failed:
        sys.exit(f"pnr summary: not passed: {', '.join(failed)}")


if __name__ == "__main__":
    main()
