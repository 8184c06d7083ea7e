#!/usr/bin/env python3
"""Line, branch and cover-point report of the shipped RTL from the Verilator coverage data of make test."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
TARGET = 90.0  # percent of lines and of branches, the requirements' figure
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
SHORTFALLS = ROOT / "dv" / "coverage_shortfalls.txt"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
KINDS = {"line": "v_line", "branch": "v_branch", "user": "v_user"}


class CoverageError(Exception):
    pass


def shipped_files():
    """Sources of both builds and the memory tile, without macro models and bound checkers."""
    files = set()
    for build in ("cache", "spm", "mem"):
        for line in (RTL / f"{build}.f").read_text().splitlines():
            line = line.split("//")[0].strip()
            if line and not line.startswith(("+", "-")):
                files.add(f"rtl/{line}")
    return {name for name in files if not name.startswith(("rtl/check/", "rtl/ram/model/"))}


def unit_of(name):
    path = Path(name)
    if path.parent.name == "ni":
        return "ni_in" if path.stem.startswith("scn_ni_in") else "ni_out"
    return path.parent.name


def read_exclusions():
    """Rows of path, first line, last line and reason; a row without a reason fails."""
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)", line.strip())
        if not match:
            raise CoverageError(f"{EXCLUSIONS.name} line {number}: expected path, lines and reason")
        first = int(match[2])
        rows.append([match[1], first, int(match[3] or first), match[4], 0])
    return rows


def read_shortfalls():
    """Known shortfalls: 'lines', 'branches' or a cover point id, then the reason."""
    listed = {}
    for number, line in enumerate(SHORTFALLS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(\S.*)", line.strip())
        if not match:
            raise CoverageError(f"{SHORTFALLS.name} line {number}: expected a figure and its reason")
        listed[match[1]] = match[2]
    return listed


def cover_plan():
    """Cover points of the test plan as (id, text, [module.label])."""
    text = TEST_PLAN.read_text()
    match = re.search(r"^Cover points\n=+\n(.*?)(?=^\S[^\n]*\n[=\-]+\n|\Z)", text, re.M | re.S)
    if not match:
        raise CoverageError("test plan has no Cover points section")
    rows, cell = [], None
    for line in match[1].splitlines():
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows and line.strip():
            rows[-1][-1] += " " + line.strip()
    points = []
    for row in rows[1:]:
        if len(row) != 3:
            raise CoverageError(f"cover point row not parsed: {row}")
        labels = re.findall(r"``([\w.]+)``", row[2])
        if not labels and row[2].strip() != "none":
            raise CoverageError(f"cover point {row[0]} names no cover property and does not say none")
        points.append((row[0], row[1], labels))
    if not points:
        raise CoverageError("test plan lists no cover points")
    return points


def merge(data_dir, merged):
    runs = sorted(data_dir.glob("*.dat"))
    if not runs:
        raise CoverageError(f"no coverage data in {data_dir}; make test records it")
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, runs)], check=True)
    return len(runs)


def parse(merged):
    """Coverage points as dicts of their fields with the count."""
    lines = merged.read_text(encoding="latin-1").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError("merged coverage file has no header")
    points = []
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverageError(f"merged coverage line {number} not parsed")
        fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", match[1]))
        if fields.get("t") not in KINDS or "f" not in fields or "l" not in fields:
            raise CoverageError(f"merged coverage line {number}: unknown point {fields.get('t')}")
        fields["count"] = int(match[2])
        points.append(fields)
    return points


def source_lines(point):
    lines = set()
    for part in filter(None, point.get("S", point["l"]).split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def procedural(name):
    text = re.sub(r"//.*", "", (ROOT / name).read_text())
    return re.search(r"\b(always\w*|initial|function|task)\b", text) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, required=True)
    args = parser.parse_args()
    out = []

    def say(text=""):
        print(text)
        out.append(text)

    try:
        shipped = shipped_files()
        exclusions = read_exclusions()
        shortfalls = read_shortfalls()
        plan = cover_plan()
        merged = args.data / "merged"
        merged.mkdir(exist_ok=True)
        runs = merge(args.data, merged / "coverage.dat")
        points = parse(merged / "coverage.dat")
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: FAIL, {error}")
        return 1

    # LINES AND BRANCHES
    line_hit = defaultdict(bool)  # (file, line)
    branch_hit = defaultdict(bool)  # (file, line, column, kind)
    covers = defaultdict(int)  # module.label
    root = str(ROOT) + "/"
    for point in points:
        if point["t"] == "user":
            module = point["page"].split("/", 1)[1].split("__", 1)[0]
            covers[f"{module}.{point['o']}"] += point["count"]
            continue
        name = point["f"][len(root):] if point["f"].startswith(root) else point["f"]
        if name not in shipped:
            continue
        hit = point["count"] > 0
        for line in source_lines(point):
            line_hit[(name, line)] |= hit
        if point["t"] == "branch":
            branch_hit[(name, int(point["l"]), point.get("n"), point.get("o"))] |= hit

    def excluded(name, line):
        for row in exclusions:
            if row[0] == name and row[1] <= line <= row[2]:
                row[4] += 1
                return True
        return False

    totals = defaultdict(lambda: [0, 0, 0, 0])  # unit: lines hit, lines, branches hit, branches
    missed = defaultdict(list)
    for (name, line), hit in sorted(line_hit.items()):
        if excluded(name, line):
            continue
        figures = totals[unit_of(name)]
        figures[0] += hit
        figures[1] += 1
        if not hit:
            missed[name].append(line)
    for (name, line, _, _), hit in branch_hit.items():
        if excluded(name, line):
            continue
        figures = totals[unit_of(name)]
        figures[2] += hit
        figures[3] += 1
    # Files of continuous assignments and instances alone (the tops, interfaces) carry no point.
    without = sorted(name for name in shipped - {key[0] for key in line_hit} if procedural(name))
    if not totals:
        print("coverage: FAIL, no point of the shipped RTL in the data")
        return 1

    say(f"Coverage of the shipped RTL from {runs} runs of make test, target {TARGET:.0f}%")
    say()
    say(f"{'unit':<12}{'lines':>16}{'':>9}{'branches':>16}{'':>9}")
    grand = [0, 0, 0, 0]
    for unit in sorted(totals):
        figures = totals[unit]
        grand = [a + b for a, b in zip(grand, figures)]
        lines, branches = percent(*figures[:2]), percent(*figures[2:])
        mark = "" if min(lines, branches) >= TARGET else "  below target"
        say(f"{unit:<12}{figures[0]:>7} / {figures[1]:<6}{lines:6.1f}%{figures[2]:>9} / {figures[3]:<6}"
            f"{branches:6.1f}%{mark}")
    lines, branches = percent(*grand[:2]), percent(*grand[2:])
    say(f"{'total':<12}{grand[0]:>7} / {grand[1]:<6}{lines:6.1f}%{grand[2]:>9} / {grand[3]:<6}{branches:6.1f}%")
    if without:
        say(f"coverage: FAIL, no data for {', '.join(without)}")
    for row in exclusions:
        if not row[4]:
            say(f"exclusion matches no point: {row[0]} {row[1]}-{row[2]}")

    # COVER POINTS
    say()
    say("Cover points of the test plan")
    results = {}
    missing = []
    for ident, text, labels in plan:
        states = []
        for label in labels:
            if label not in covers:
                missing.append(f"{ident} {label}")
            states.append(covers.get(label, 0) > 0)
        results[ident] = bool(labels) and all(states)
        detail = ", ".join(f"{label} {covers.get(label, 0)}" for label in labels) or "no cover property"
        say(f"{ident:<10}{'hit' if results[ident] else 'MISSED':<8}{detail}")
    if missing:
        say(f"coverage: FAIL, cover properties not in the data: {', '.join(missing)}")

    # VERDICT
    unmet = []
    if lines < TARGET:
        unmet.append(("lines", f"line coverage {lines:.1f}% is below the {TARGET:.0f}% target"))
    if branches < TARGET:
        unmet.append(("branches", f"branch coverage {branches:.1f}% is below the {TARGET:.0f}% target"))
    unmet += [(ident, f"cover point {ident} missed") for ident, hit in results.items() if not hit]
    say()
    unknown = sorted(set(shortfalls) - {"lines", "branches"} - set(results))
    if unknown:
        say(f"coverage: FAIL, {SHORTFALLS.name} lists {', '.join(unknown)}, which the test plan does not")
    failed = bool(missing or without or unknown)
    for key, text in unmet:
        if key in shortfalls:
            say(f"UNMET: {text} (known issue: {shortfalls[key]})")
        else:
            say(f"UNMET: {text}, and {SHORTFALLS.name} does not list it")
            failed = True
    for key in sorted(set(shortfalls) - {key for key, _ in unmet} - set(unknown)):
        say(f"note: {SHORTFALLS.name} lists {key}, which is met now")
    report = merged / "report.txt"
    report.write_text("\n".join(out) + "\n\nLines not hit\n" + "".join(
        f"{name}: {', '.join(map(str, lines_missed))}\n" for name, lines_missed in sorted(missed.items())))
    say(f"coverage: {'FAIL' if failed else 'PASS with unmet figures' if unmet else 'PASS'}, lines not hit in {report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
