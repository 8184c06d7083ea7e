from pathlib import Path

import pytest

from dv.common.sim import RTL, check, file_list

HERE = Path(__file__).resolve().parent
BUILD_NAME = "four_tile"
DEFINES = {"SCN_SETS": 128}
MODULE = "dv.system.tb_four_tile"
TOPLEVEL = "four_tile_tb"


def sources():
    missing = [name for name in ("cache.f", "models.f") if not (RTL / name).exists()]
    if missing:
        pytest.fail(f"four-tile build needs rtl/{' and rtl/'.join(missing)}, which the repository does not have yet")
    listed = file_list("cache")
    for extra in ("models", "sim"):
        if (RTL / f"{extra}.f").exists():
            listed += [path for path in file_list(extra) if path not in listed]
    return listed + [HERE / "four_tile_tb.sv"]


def run(tests, seed=1):
    check(
        TOPLEVEL,
        sources(),
        MODULE,
        HERE,
        BUILD_NAME,
        seed=seed,
        testcase=tests,
        defines=DEFINES,
        extra_env={"SCN_SEED": str(seed), "SCN_SETS": str(DEFINES["SCN_SETS"])},
        ports_only=True,
    )


def test_four_tile():
    run(["Smoke", "ResetOneTileInTraffic"])


def test_four_tile_link():
    run(["LinkBringUpAndReset"])


def test_four_tile_remote_store_load():
    run(["RemoteStoreLoad"])


def test_four_tile_rdma_throughput():
    run(["Rdma64KiB"])


def test_four_tile_remote_write_latency():
    run(["RemoteWriteLatency"])
