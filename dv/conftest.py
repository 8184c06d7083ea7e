import os
import time

from dv.common import jobs
from dv.common.sim import TIMES

# Test files from the longest runs to the shortest, so that the last runs to start are short ones. The
# four-tile files come first, and in the build pass their long builds start first.
FIRST = (
    "dv/system/test_four_tile_random.py",
    "dv/system/test_mixed_tiles.py",
    "dv/system/test_four_tile_network.py",
    "dv/system/test_mixed_queues.py",
    "dv/system/test_four_tile.py",
    "dv/system/test_ecc_system.py",
    "dv/top/test_cache_memory.py",
    "dv/top/test_cache_top.py",
    "dv/top/test_spm_top.py",
    "dv/top/test_direct_dram.py",
    "dv/top/test_ecc_top.py",
    "dv/top/test_queue_top.py",
    "dv/unit/miss/test_miss.py",
    "dv/unit/miss_meet/test_miss_meet.py",
)


def rank(item):
    path = item.nodeid.split("::")[0]
    return FIRST.index(path) if path in FIRST else len(FIRST)


def pytest_collection_modifyitems(items):
    items.sort(key=rank)


def pytest_configure(config):
    """One make job server for the C++ builds of all workers."""
    config.scn_start = time.time()
    if not hasattr(config, "workerinput"):
        config.scn_jobs = jobs.start(int(os.environ.get("SCN_BUILD_JOBS", os.cpu_count() or 2)))


def pytest_unconfigure(config):
    jobs.stop(getattr(config, "scn_jobs", None))


def pytest_terminal_summary(terminalreporter, config):
    """Wall and CPU seconds of each model built in this session."""
    if hasattr(config, "workerinput") or not TIMES.exists():
        return
    rows = [line.split("\t") for line in TIMES.read_text().splitlines()]
    builds = [row for row in rows if row[0] == "build" and float(row[1]) >= config.scn_start]
    if builds:
        terminalreporter.section("model builds (s)")
        terminalreporter.write_line(f"{'model':<24}{'verilate':>10}{'C++ wall':>10}{'C++ CPU':>10}")
        for _, _, name, verilate, _, compile_wall, compile_cpu in builds:
            terminalreporter.write_line(f"{name:<24}{verilate:>10}{compile_wall:>10}{compile_cpu:>10}")
