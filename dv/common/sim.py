"""Verilator builds and cocotb runs shared by the unit and top-level tests."""

import contextlib
import fcntl
import hashlib
import os
import re
import resource
import shutil
import subprocess
import time
from pathlib import Path

import pytest
from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
BUILD = ROOT / "build" / "dv"
# Verilator run-time library objects, compiled once per compile command and shared with the mutant copies
RUNTIME = Path(os.environ.get("SCN_RUNTIME_CACHE", BUILD / "runtime"))
TIMES = BUILD / "times.tsv"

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

# C++ optimisation of the model, in place of Verilator's -Os
OPTIMISE = ["OPT_FAST=-O1"]

# Compiler cache, shared with the mutant copies of the tree. Verilator writes each source's path into the
# C++, so the sources are named relative to the tree and a copy generates the same files.
CCACHE = ["OBJCACHE=ccache"] if shutil.which("ccache") else []
os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
os.environ.setdefault("CCACHE_MAXSIZE", "20G")

# Line, branch and cover-property coverage, switched on by make test for make coverage
COVERAGE = os.environ.get("SCN_COVERAGE", "") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_DIR = ROOT / "build" / "coverage"


def build_jobs():
    return os.environ.get("SCN_BUILD_JOBS", str(os.cpu_count() or 2))


def log_time(*fields):
    with open(TIMES, "a") as log:
        log.write("\t".join(str(field) for field in fields) + "\n")


def child_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


class SharedVerilator(Verilator):
    """Verilator build with SCN_BUILD_JOBS C++ jobs and a shared run-time library."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [relative(arg) for arg in commands[0]]
        # The runner runs at most four make jobs of its own, whatever the Verilator options say. Under a job
        # server (make -j, or the one of dv/conftest.py) the C++ make takes its jobs from the server instead.
        make = commands[-1]
        index = make.index("-j")
        make[index : index + 2] = [] if "--jobserver-auth" in os.environ.get("MAKEFLAGS", "") else ["-j", build_jobs()]
        make += OPTIMISE + CCACHE
        return commands

    def _execute_cmds(self, cmds, cwd, stdout=None):
        for cmd in cmds:
            is_make = cmd[0] == "make"
            if is_make:
                objects, key = runtime_objects(self.build_dir)
                restore_runtime(self.build_dir, objects, key)
            with self.turn() if is_make else contextlib.nullcontext():
                wall, cpu = time.time(), child_seconds()
                super()._execute_cmds([cmd], cwd, stdout)
                self.steps.append((time.time() - wall, child_seconds() - cpu))
            if is_make:
                store_runtime(self.build_dir, objects, key)

    def turn(self):
        return contextlib.nullcontext()


class PortsOnlyVerilator(SharedVerilator):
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

    @contextlib.contextmanager
    def turn(self):
        # The four-tile builds share the cache tile's block, so their C++ makes take turns and the second
        # takes that block's objects from the compiler cache.
        with open(BUILD / "hierarchical.lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            yield


def relative(arg):
    """A path inside the tree as seen from its top, where the build runs."""
    return os.path.relpath(arg, ROOT) if arg.startswith(f"{ROOT}/") else arg


def runtime_objects(build_dir):
    """Run-time library objects of a verilated model and a key for the commands that compile them."""
    classes = (build_dir / "Vtop_classes.mk").read_text()
    objects = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:\s+\S+ \\\n)*)", classes, re.M):
        objects += [f"{name}.o" for name in block.split() if name != "\\"]
    commands = subprocess.run(
        ["make", "-n", "-B", "--no-print-directory", "-f", "Vtop.mk", *OPTIMISE, *objects],
        cwd=build_dir,
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    return objects, hashlib.sha256(commands.encode()).hexdigest()[:16]


def restore_runtime(build_dir, objects, key):
    """Copy in the objects of an earlier build with the same commands; make takes them as new."""
    folder = RUNTIME / key
    if not (folder / "complete").exists():
        return
    for name in objects:
        for path in (folder / name, (folder / name).with_suffix(".d")):
            shutil.copy(path, build_dir / path.name)
            os.utime(build_dir / path.name)


def store_runtime(build_dir, objects, key):
    folder = RUNTIME / key
    if (folder / "complete").exists():
        return
    staging = RUNTIME / f"{key}.{os.getpid()}"
    staging.mkdir(parents=True, exist_ok=True)
    for name in objects:
        for path in (build_dir / name, (build_dir / name).with_suffix(".d")):
            shutil.copy(path, staging / path.name)
    (staging / "complete").touch()
    try:
        staging.rename(folder)
    except OSError:
        # another build stored them first
        shutil.rmtree(staging, ignore_errors=True)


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
    """Build once per distinct model, run one cocotb module, return (tests, failures)."""
    # The multi-tile benches, built hierarchically, record no coverage: such a build with coverage crashed
    # when the simulation ended.
    covered = COVERAGE and not ports_only
    build_args = VERILATOR_ARGS + (COVERAGE_ARGS if covered else [])
    runner = PortsOnlyVerilator() if ports_only else SharedVerilator()
    runner.steps = []
    # Test files share a build through its sources and options, whatever build name they give it.
    digest = hashlib.sha256()
    for path in sources:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    digest.update(repr((toplevel, sorted((defines or {}).items()), build_args, ports_only, OPTIMISE)).encode())
    build_dir = BUILD / f"{toplevel}-{digest.hexdigest()[:12]}"
    stamp = build_dir / "build.sha256"
    binary = build_dir / toplevel
    # Test files that share a build wait here for one of them to build it; make on an existing tree was
    # seen to trip over stale precompiled headers, so a build always starts afresh.
    BUILD.mkdir(parents=True, exist_ok=True)
    build_only = os.environ.get("SCN_BUILD_ONLY") == "1"
    with open(BUILD / f"{build_dir.name}.lock", "w") as lock:
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | (fcntl.LOCK_NB if build_only else 0))
        except BlockingIOError:
            # In the build pass another worker builds it, so this one goes on to the next model.
            pytest.skip("built by another worker")
        if not (binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest()):
            if build_dir.exists():
                shutil.rmtree(build_dir)
            runner.build(
                sources=[str(path) for path in sources],
                hdl_toplevel=toplevel,
                build_dir=str(build_dir),
                build_args=build_args + ["--build-jobs", build_jobs()],
                defines=defines or {},
                timescale=("1ns", "1ps"),
                cwd=str(ROOT),
            )
            stamp.write_text(digest.hexdigest())
            (verilate, verilate_cpu), (compile_wall, compile_cpu) = runner.steps
            log_time("build", f"{time.time():.0f}", build_name + ("-coverage" if covered else ""), f"{verilate:.0f}",
                     f"{verilate_cpu:.0f}", f"{compile_wall:.0f}", f"{compile_cpu:.0f}")
    if build_only:
        pytest.skip("build pass")
    run_name = "-".join([testcase] if isinstance(testcase, str) else (testcase or ["all"]))
    if covered:
        # One data file per run, merged by make coverage
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        plusargs = [*plusargs, f"+verilator+coverage+file+{COVERAGE_DIR / f'{build_name}_{module}_{seed}_{run_name}.dat'}"]
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT), str(test_dir)])}
    env.update(extra_env or {})
    runner.steps = []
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
    (wall, cpu), = runner.steps
    log_time("run", build_name, module, run_name, seed, f"{wall:.0f}", f"{cpu:.0f}")
    return get_results(results)


def check(toplevel, sources, module, test_dir, build_name, **kwargs):
    """Fail the calling pytest test on any cocotb failure, or when no cocotb test ran."""
    tests, failures = run(toplevel, sources, module, test_dir, build_name, **kwargs)
    assert tests > 0, "no cocotb test ran"
    assert failures == 0, f"{failures} of {tests} cocotb tests failed"
