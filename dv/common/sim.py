"""Verilator builds and cocotb runs shared by the unit and top-level tests."""

import fcntl
import hashlib
import os
import shutil
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
BUILD = ROOT / "build" / "dv"

VERILATOR_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
    "--output-split",
    "20000",
]

# Line, branch and cover-property coverage, switched on by make test for make coverage
COVERAGE = os.environ.get("SCN_COVERAGE", "") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_DIR = ROOT / "build" / "coverage"


class PortsOnlyVerilator(Verilator):
    """Verilator build in which cocotb sees the top's ports only, for the large multi-tile harness."""

    def _build_command(self):
        # VPI finds no root handle unless the top itself is public, so depth 1 stays public.
        commands = [
            [part for arg in command for part in (["--public-depth", "1"] if arg == "--public-flat-rw" else [arg])]
            for command in super()._build_command()
        ]
        # Modules stay classes of their own, which takes about 40% off the C++ of the four-tile bench, and
        # blocks named by a hier_block configuration among the sources are compiled once for all instances
        commands[0].insert(1, "-fno-inline")
        commands[0].insert(1, "--hierarchical")
        return commands


def file_list(name):
    """Sources named by rtl/<name>.f, in order, as absolute paths."""
    sources = []
    for line in (RTL / f"{name}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+") or line.startswith("-"):
            continue
        if line.startswith("-f "):
            continue
        sources.append(RTL / line)
    return sources


def rtl_files(*patterns):
    """Sources under rtl/ matching the glob patterns, package and interfaces first."""
    base = [RTL / "pkg" / "scn_pkg.sv", *sorted((RTL / "if").glob("*.sv"))]
    found = []
    for pattern in patterns:
        found.extend(sorted(RTL.glob(pattern)))
    return base + [path for path in found if path not in base]


def run(
    toplevel,
    sources,
    module,
    test_dir,
    build_name,
    seed=1,
    testcase=None,
    defines=None,
    plusargs=(),
    extra_env=None,
    ports_only=False,
):
    """Build once per build_name, run one cocotb module, return (tests, failures)."""
    # The multi-tile benches, built hierarchically, record no coverage: such a build with coverage crashed
    # when the simulation ended.
    covered = COVERAGE and not ports_only
    build_dir = BUILD / (build_name + os.environ.get("SCN_BUILD_SUFFIX", "") + ("-coverage" if covered else ""))
    build_args = VERILATOR_ARGS + (COVERAGE_ARGS if covered else [])
    runner = PortsOnlyVerilator() if ports_only else get_runner("verilator")
    # A finished build is reused while its sources and options are unchanged; make on an
    # existing tree was seen to trip over stale precompiled headers.
    digest = hashlib.sha256()
    for path in sources:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    digest.update(repr((toplevel, sorted((defines or {}).items()), build_args, ports_only)).encode())
    stamp = build_dir / "build.sha256"
    binary = build_dir / toplevel
    # Test files that share a build name wait here for one of them to build it.
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest()):
            if build_dir.exists():
                shutil.rmtree(build_dir)
            runner.build(
                sources=[str(path) for path in sources],
                hdl_toplevel=toplevel,
                build_dir=str(build_dir),
                build_args=build_args + ["--build-jobs", os.environ.get("SCN_BUILD_JOBS", str(os.cpu_count() or 2))],
                defines=defines or {},
                timescale=("1ns", "1ps"),
            )
            stamp.write_text(digest.hexdigest())
    run_name = "-".join([testcase] if isinstance(testcase, str) else (testcase or ["all"]))
    if covered:
        # One data file per run, merged by make coverage
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        plusargs = [*plusargs, f"+verilator+coverage+file+{COVERAGE_DIR / f'{build_dir.name}_{module}_{seed}_{run_name}.dat'}"]
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT), str(test_dir)])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=str(build_dir),
        test_dir=str(build_dir),
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        extra_env=env,
        # One results file per run, so runs of one build in parallel workers keep their own
        results_xml=str(build_dir / f"results_{module}_{seed}_{run_name}.xml"),
    )
    return get_results(results)


def check(toplevel, sources, module, test_dir, build_name, **kwargs):
    """Fail the calling pytest test on any cocotb failure, or when no cocotb test ran."""
    tests, failures = run(toplevel, sources, module, test_dir, build_name, **kwargs)
    assert tests > 0, "no cocotb test ran"
    assert failures == 0, f"{failures} of {tests} cocotb tests failed"
