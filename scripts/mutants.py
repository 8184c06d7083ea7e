#!/usr/bin/env python3
"""Draw and run planted faults: one-line RTL mutants applied to copies of the tree."""

import argparse
import os
import random
import re
import resource
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT))
from dv.common import jobs  # noqa: E402
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
TIME_LIMIT = 1800  # wall-clock seconds per mutant run, after which the row fails
# Cycle watchdogs sized to the tests, in place of the benches' own loose ones. The longest drain of the
# unmutated miss unit tests takes 9,499 cycles.
WATCHDOGS = {
    "dv/unit/miss/": {"SCN_MISS_WATCHDOG": "30000"},
}
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
HEADER = (
    "# Deliberate test bugs: each row is a one-line fault applied to a copy of the tree, never to the product.\n"
)

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?!=)", ">="),
    (r" \+ 1", " - 1"),
    (r" - 1", " + 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z(])", ""),
    (r"(?<![&|])&(?![&|])", "|"),
    (r"(?<![&|])\|(?![&|])", "&"),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|grant|nack|state|credit|full|empty|enable|busy|pending|retire|hit)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|localparam|parameter|input|output|logic|typedef)|assert|cover")


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def shuffled(lines, seed):
    """Order candidate lines with shuf, fed a fixed random source."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input="\n".join(lines) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return result.stdout.splitlines()


def draw(unit, files, count, test, seed):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for name in files:
        path = ROOT / name
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.search(text) or (name, str(number)) in taken:
                continue
            if any(re.search(pattern, text) for pattern, _ in OPERATORS):
                candidates.append(f"{name}:{number}")
    picked = {"control": [], "data": []}
    for entry in shuffled(candidates, seed):
        name, number = entry.rsplit(":", 1)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL.search(text) else "data"
        # An odd share goes to whichever kind the table holds fewer of
        held = sum(row["kind"] == "control" for row in rows) - sum(row["kind"] == "data" for row in rows)
        larger, smaller = ("data", "control") if held > 0 else ("control", "data")
        quota = {larger: (count + 1) // 2, smaller: count // 2}
        if len(picked[kind]) < quota[kind]:
            for pattern, replacement in OPERATORS:
                if re.search(pattern, text):
                    new = re.sub(pattern, replacement, text, count=1)
                    picked[kind].append((name, number, kind, text.strip(), new.strip()))
                    break
        if len(picked["control"]) + len(picked["data"]) == count:
            break
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for name, number, kind, old, new in picked["control"] + picked["data"]:
        rows.append(
            dict(id=f"M{next_id:02d}", unit=unit, file=name, line=number, kind=kind, old=old, new=new, test=test)
        )
        next_id += 1
    write_table(rows)


def run_one(row):
    start = time.monotonic()
    row, verdict = apply_and_test(row)
    return row, verdict, time.monotonic() - start


def apply_and_test(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ["rtl", "dv", "pytest.ini"]:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, copy / item)
    target = copy / row["file"]
    lines = target.read_text().splitlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it; follow it while its text is unique in the file
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            shutil.rmtree(copy, ignore_errors=True)
            return row, "line gone"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    # A row builds its model as make test does, with coverage, so that every C++ file but those of the
    # mutated module comes from the compiler cache that make test filled.
    env = dict(os.environ, SCN_RUNTIME_CACHE=str(ROOT / "build" / "dv" / "runtime"), SCN_COVERAGE="1",
               CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")))
    for prefix, settings in WATCHDOGS.items():
        if row["test"].startswith(prefix):
            env.update(settings)
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", "-p", "no:xdist", row["test"]],
            cwd=copy,
            env=env,
            capture_output=True,
            text=True,
            timeout=TIME_LIMIT,
        )
    except subprocess.TimeoutExpired as expired:
        (WORK / f"{row['id']}.log").write_text(str(expired.stdout or ""))
        shutil.rmtree(copy, ignore_errors=True)
        return row, "time-out"
    output = result.stdout + result.stderr
    if result.returncode == 0:
        verdict = "survived"
    elif "+verilator+rand+reset" not in output:
        # The simulation never started, so the fault broke the build
        verdict = "build error"
    else:
        verdict = "killed"
    (WORK / f"{row['id']}.log").write_text(output)
    shutil.rmtree(copy, ignore_errors=True)
    return row, verdict


def cache_counts(since=(0, 0)):
    """Hits and misses of the compiler cache, less those of an earlier count."""
    if not shutil.which("ccache"):
        return 0, 0
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")))
    output = subprocess.run(["ccache", "--print-stats"], env=env, capture_output=True, text=True).stdout
    counts = dict(line.split("\t") for line in output.splitlines() if "\t" in line)
    hits = int(counts.get("direct_cache_hit", 0)) + int(counts.get("preprocessed_cache_hit", 0))
    return hits - since[0], int(counts.get("cache_miss", 0)) - since[1]


def run(ci, parallel, ids):
    rows = read_table()
    if ci:
        enabled = set((ROOT / "dv" / "mutants_ci.txt").read_text().split())
        rows = [row for row in rows if row["unit"] in enabled]
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if not rows:
        print("no mutants to run")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    # Whole test files run longest, so they start first. The builds of all rows draw their C++ jobs from
    # one job server, so a row that simulates leaves its cores to the others.
    order = sorted(rows, key=lambda row: "::" in row["test"])
    before = cache_counts()
    server = jobs.start(int(os.environ.get("SCN_BUILD_JOBS", os.cpu_count() or 2)))
    try:
        with ThreadPoolExecutor(max_workers=parallel) as pool:
            finished = {row["id"]: (row, verdict, seconds) for row, verdict, seconds in pool.map(run_one, order)}
    finally:
        jobs.stop(server)
    results = [finished[row["id"]] for row in rows]
    waived = {}
    waiver_file = ROOT / "dv" / "mutants_waived.txt"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, reason = line.split(maxsplit=1)
                waived[name] = reason
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    failed = 0
    for row, verdict, seconds in results:
        if verdict == "survived" and row["id"] in waived:
            verdict = f"survived, waived: {waived[row['id']]}"
        print(f"{row['id']}\t{row['unit']}\t{verdict}\t{row['file']}:{row['line']}\t{seconds:.0f} s")
        failed += verdict not in ("killed",) and not verdict.startswith("survived, waived")
    killed = sum(verdict == "killed" for _, verdict, _ in results)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {killed} killed of {len(results)}, {usage.ru_utime + usage.ru_stime:.0f} s of CPU")
    hits, misses = cache_counts(before)
    if hits + misses:
        print(f"mutants: {hits} of {hits + misses} C++ compiles from the compiler cache")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("test")
    draw_parser.add_argument("files", nargs="+")
    draw_parser.add_argument("--seed", type=int, default=2026)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--ci", action="store_true")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="rows run side by side")
    run_parser.add_argument("ids", nargs="*", help="rows to run, all when none is given")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.unit, args.files, args.count, args.test, args.seed)
        return 0
    return run(args.ci, args.jobs, args.ids)


if __name__ == "__main__":
    sys.exit(main())
