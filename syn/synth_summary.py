#!/usr/bin/env python3
"""Cells and slow-corner slack per unit of one build, from the Yosys statistics and the timing log of make synth."""

import re
import sys
from collections import defaultdict
from pathlib import Path

TILE = "u_tile"
NUMBER = r"-?\d+(?:\.\d+)?"


def fail(message):
    sys.exit(f"synth summary: {message}")


def read(path):
    try:
        return Path(path).read_text()
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def unit_of(path):
    """Instance path of the unit that holds a hierarchical name: the first u_ instance below the tile."""
    parts = path.replace("/", ".").replace("\\", "").split(".")
    if len(parts) < 2 or parts[0] != TILE:
        return "top"
    for depth, part in enumerate(parts[1:], 1):
        if part.startswith("u_"):
            return ".".join(parts[: depth + 1])
    return TILE


def unit_cells(text, top):
    """Cells per unit path and the module type of each unit."""
    blocks = re.split(r"^=== (\S+) ===$", text, flags=re.M)
    cells = defaultdict(int)
    types = {}
    for name, body in zip(blocks[1::2], blocks[2::2]):
        if name == "design hierarchy":
            continue
        match = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", body, re.M)
        if not match and not re.search(r"^\s*\d+\s+\S+\s+submodules$", body, re.M):
            fail(f"no cell count for module {name}")
        module, _, path = name.partition("$")
        path = path.removeprefix(top + ".") if path else ""
        unit = unit_of(path) if path else "top"
        cells[unit] += int(match.group(1)) if match else 0
        if path == unit:
            types[unit] = module
    if not cells:
        fail("no module statistics")
    if not any(unit.startswith(TILE + ".") for unit in cells):
        fail("the statistics hold no unit; the netlist is not hierarchical")
    return cells, types


def timing(text):
    values = {}
    for key, pattern in (
        ("size", r"^cells (\d+) flops (\d+) macros (\d+)$"),
        ("wns", rf"^worst slack max ({NUMBER})"),
        ("tns", rf"^tns max ({NUMBER})"),
    ):
        match = re.search(pattern, text, re.M)
        if not match:
            fail(f"timing log has no {key} line")
        values[key] = match.groups()
    endpoints = []
    for table in re.findall(r"^Endpoint\s[^\n]*Slack\s*\n-+\n(.*?)(?:\n\s*\n|\Z)", text, re.M | re.S):
        for line in table.splitlines():
            fields = line.split()
            numbers = [field for field in fields[1:] if re.fullmatch(NUMBER, field)]
            if len(numbers) < 3:
                fail(f"unparsed endpoint line: {line}")
            endpoints.append((float(numbers[2]), fields[0]))
    if not endpoints:
        fail("timing log has no endpoint table")
    starts = dict(
        (end, start)
        for start, end in re.findall(r"^Startpoint: (\S+).*?\n(?:.*\n)*?^Endpoint: (\S+)", text, re.M)
    )
    return values, sorted(endpoints), starts


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_summary.py top synth_stat.txt synth_timing.log")
    top = sys.argv[1]
    cells, types = unit_cells(read(sys.argv[2]), top)
    values, endpoints, starts = timing(read(sys.argv[3]))

    total, flops, macros = values["size"]
    print(f"\n{top}")
    print(f"cells {total} (flops {flops}, macros {macros})")
    print(f"slow corner before placement: worst slack {values['wns'][0]} ps, total negative slack {values['tns'][0]} ps")

    print("\ncells per unit")
    grouped = defaultdict(list)
    for unit, count in cells.items():
        grouped[types.get(unit, unit.split(".")[-1])].append(count)
    for name, counts in sorted(grouped.items(), key=lambda item: -sum(item[1])):
        each = f"{counts[0]}" if len(set(counts)) == 1 else f"{min(counts)}-{max(counts)}"
        print(f"  {name:<20} x{len(counts):<3} {each:>9} each {sum(counts):>9} total")

    print(f"\nworst slack per unit, of the {len(endpoints)} worst endpoints")
    per_unit = defaultdict(list)
    for slack, endpoint in endpoints:
        per_unit[unit_of(endpoint)].append(slack)
    for unit, slacks in sorted(per_unit.items(), key=lambda item: min(item[1])):
        failing = sum(slack < 0 for slack in slacks)
        print(f"  {unit:<28} {min(slacks):>7.0f} ps, {failing} failing")
    for unit in sorted(set(cells) - set(per_unit) - {"top"}):
        print(f"  {unit:<28} {endpoints[-1][0]:>7.0f} ps or more, no endpoint among them")

    print("\nten worst paths")
    for slack, endpoint in endpoints[:10]:
        start = starts.get(endpoint, starts.get(endpoint.rpartition("/")[0], "?"))
        print(f"  {slack:>7.0f}  {unit_of(endpoint):<28} {start} -> {endpoint}")


if __name__ == "__main__":
    main()
