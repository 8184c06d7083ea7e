import argparse
import os
import re
import sys
import time
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
# The runner hands this search path to the simulator's Python.
sys.path[:0] = [str(ROOT), str(ROOT / "dv" / "top")]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELLS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
SETS = 128

BUILDS = {
    "cache": {"top": "scn_cache_top", "module": "dv.top.tb_cache_top", "test": "HitLatency",
              "release": "reconfig,network,miss,queues"},
    "spm": {"top": "scn_spm_top", "module": "dv.top.tb_spm_top", "test": "SpmAbsentUnits", "release": "network"},
}


def models():
    """The RAM macro models named by rtl/models.f."""
    listed = []
    for line in (ROOT / "rtl" / "models.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            listed.append(ROOT / "rtl" / line)
    return listed


def cells():
    found = sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    missing = [path for path in found if not path.exists()]
    if not found or missing:
        sys.exit(f"ASAP7 cell models missing in {CELLS}")
    return found


def cell_count(stat):
    """Cells of the whole netlist, from the design hierarchy block of the Yosys statistics."""
    text = stat.read_text() if stat.exists() else ""
    _, found, hierarchy = text.partition("=== design hierarchy ===")
    match = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", hierarchy, re.M) if found else None
    if not match:
        sys.exit(f"no cell count in {stat}")
    return int(match.group(1))


def run(runner, build, out, module, testcase, env):
    started = time.monotonic()
    results = runner.test(
        test_module=module,
        hdl_toplevel=BUILDS[build]["top"],
        hdl_toplevel_lang="verilog",
        build_dir=str(out),
        test_dir=str(out),
        testcase=testcase,
        seed=1,
        extra_env=env,
        results_xml=str(out / f"results_{testcase}.xml"),
    )
    tests, failures = get_results(results)
    seconds = time.monotonic() - started
    passed = tests > 0 and failures == 0
    print(f"gates {build} {testcase}: {'passed' if passed else 'FAILED'}, {tests} run, {failures} failed, "
          f"{seconds:.0f} s", flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--stat", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--stage", choices=["compile", "reset", "test", "all"], default="all")
    args = parser.parse_args()
    if not args.netlist.exists():
        sys.exit(f"no netlist at {args.netlist}")
    build = BUILDS[args.build]
    args.out = args.out.resolve()
    print(f"gates {args.build} netlist: {cell_count(args.stat):,} cells", flush=True)
    args.out.mkdir(parents=True, exist_ok=True)

    # The reset check and the test share one compiled netlist. Every flop, those without reset included,
    # and every RAM word of the macro models starts at X.
    runner = get_runner("icarus")
    started = time.monotonic()
    runner.build(
        sources=[str(args.netlist), *map(str, cells()), *map(str, models())],
        hdl_toplevel=build["top"],
        build_dir=str(args.out),
        timescale=("1ns", "1ps"),
    )
    print(f"gates {args.build} compile: {time.monotonic() - started:.0f} s", flush=True)
    if args.stage == "compile":
        return

    passed = True
    if args.stage in ("reset", "all"):
        passed &= run(runner, args.build, args.out, "dv.gates.tb_gates", "reset_from_x",
                      {"SCN_GATES_BUILD": args.build})
    if args.stage in ("test", "all"):
        passed &= run(runner, args.build, args.out, build["module"], build["test"],
                      {"SCN_SEED": "1", "SCN_SETS": str(SETS), "SCN_RELEASE": build["release"]})
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
