#!/usr/bin/env python3
"""One line per laid-out unit from the flow's reports (cells, area, slack per corner, DRC and unrouted nets),
the own cells of each wiring run, and the modules of the file lists that no run holds."""

import argparse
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
    except OSError as error:
        raise Missing(f"cannot read {path}") from error


def search(pattern, text, what):
    matches = re.findall(pattern, text, re.M)
    if not matches:
        raise Missing(f"no {what}")
    return matches[-1]


def folders(work, unit):
    """The flow's folders of a unit; its top is its wrapper or the unit's own module."""
    name = "scn_" + unit.rpartition("-")[0]
    design = next((top for top in (name + "_pnr", name) if (work / unit / "logs" / PLATFORM / top).is_dir()), name)
    return {kind: work / unit / kind / PLATFORM / design / unit for kind in ("reports", "results", "logs")}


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
    found = set()
    for attributes, name in re.findall(r"((?:^attribute .*\n)*)^module \\(\S+)$", text, re.M):
        if "attribute \\blackbox 1" not in attributes:
            found.add(name.split("$")[0])
    if not found:
        raise Missing("no module in 1_1_yosys_canonicalize.rtlil")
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


def layout(paths):
    summary = read(paths["reports"] / "6_pnr_summary.rpt")
    values = {}
    for corner in CORNERS:
        for check in CHECKS:
            values[corner, check] = float(
                search(rf"^slack {corner} {check} ({NUMBER})$", summary, f"{corner} {check} slack")
            )
    for key in ("cells", "macros", "unrouted"):
        values[key] = int(search(rf"^{key} (\d+)$", summary, f"{key} line"))
    values["area"] = float(search(rf"^area ({NUMBER})$", summary, "area line"))
    route_log = read(paths["logs"] / "5_2_route.log")
    values["drc"] = int(search(r"Number of violations = (\d+)", route_log, "violation count in 5_2_route.log"))
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="folder that holds one flow folder per run")
    parser.add_argument("--root", type=Path, required=True, help="project root, for the file lists")
    parser.add_argument("--units", nargs="*", default=[], help="UNIT-BUILD, as in PNR_UNITS")
    parser.add_argument("--wiring", nargs="*", default=[], help="UNIT-BUILD, as in PNR_WIRING")
    args = parser.parse_args()

    modules = file_modules(args.root)
    covered = {}
    failed = []

    header = ["unit", "synth cells", "cells", "macros", "area um2"]
    header += [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    header += ["DRC", "unrouted", "result"]
    print(" | ".join(header))

    for unit in args.units:
        paths = folders(args.work, unit)
        try:
            cells = synth_cells(paths)
            for module in hierarchy(paths) & modules:
                covered.setdefault(module, unit)
        except Missing as error:
            print(f"{unit} | {error}")
            failed.append(unit)
            continue
        try:
            values = layout(paths)
        except Missing as error:
            print(f"{unit} | {cells} | stopped after {last_step(paths['results'])}: {error}")
            failed.append(unit)
            continue

        slacks = [values[corner, check] for corner in CORNERS for check in CHECKS]
        passed = values["drc"] == 0 and values["unrouted"] == 0 and min(slacks) >= 0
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
        paths = folders(args.work, unit)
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
