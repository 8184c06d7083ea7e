#!/usr/bin/env python3
"""Run every SymbiYosys proof in dv/formal and fail unless each one passes."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FORMAL = ROOT / "dv" / "formal"
TIMEOUT = 1800  # seconds per proof; a proof cut off here is undecided and fails


def jobs():
    """(sby file, task or None) for every task of every proof file."""
    found = []
    for path in sorted(FORMAL.glob("*.sby")):
        text = path.read_text()
        tasks = re.search(r"^\[tasks\]\n(.*?)(?=^\[)", text, re.M | re.S)
        names = [line.split()[0] for line in tasks[1].splitlines() if line.strip()] if tasks else [None]
        found += [(path, name) for name in names]
    return found


def option(text, task, key):
    """Value of an [options] key, honouring task prefixes such as 'plain: depth 20'."""
    block = re.search(r"^\[options\]\n(.*?)(?=^\[)", text, re.M | re.S)
    value = None
    for line in block[1].splitlines() if block else []:
        prefix, _, rest = line.rpartition(":") if re.match(r"^\w+:\s", line) else ("", "", line)
        if prefix and prefix != task:
            continue
        parts = rest.split()
        if len(parts) == 2 and parts[0] == key:
            value = parts[1]
    return value


def prove(job, out):
    path, task = job
    name = path.stem + (f"_{task}" if task else "")
    text = path.read_text()
    mode = option(text, task, "mode")
    depth = option(text, task, "depth")
    if mode == "bmc" and depth is None:
        return name, mode, "-", "ERROR (a bounded proof must state its depth)", 0.0
    start = time.monotonic()
    command = ["sby", "-f", "-d", str(out / name), path.name] + ([task] if task else [])
    # The solvers run in their own process group, so a time-out stops all of them.
    process = subprocess.Popen(command, cwd=FORMAL, stdout=subprocess.PIPE, text=True, start_new_session=True)
    try:
        output = process.communicate(timeout=TIMEOUT)[0]
        status = re.findall(r"DONE \((\w+), rc=\d+\)", output)
        verdict = status[-1] if status else "ERROR"
        if verdict == "PASS" and process.returncode != 0:
            verdict = "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        verdict = "TIMEOUT"
    bound = f"{depth} cycles" if mode == "bmc" else "unbounded"
    return name, mode, bound, verdict, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)
    found = jobs()
    if not found:
        print("formal: FAIL, no proof in dv/formal")
        return 1
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda job: prove(job, args.out), found))
    print(f"{'proof':<28}{'mode':<7}{'depth':<14}{'result':<12}{'seconds':>8}")
    for name, mode, bound, verdict, seconds in results:
        print(f"{name:<28}{mode:<7}{bound:<14}{verdict:<12}{seconds:8.0f}")
    failed = [name for name, _, _, verdict, _ in results if verdict != "PASS"]
    print(f"formal: {'FAIL, ' + ', '.join(failed) if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
