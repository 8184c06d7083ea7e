import os
from pathlib import Path

import pytest

from dv.common.sim import check

from dv.top.test_cache_top import DEFINES, sources

HERE = Path(__file__).resolve().parent
BUILD_NAME = "cache_top"
MODULE = "dv.top.tb_cache_memory"
# The model expects the miss unit and DRAM transfers, as the specification has them
RELEASE = "reconfig,network,miss"

TESTS = [
    "StoresToMissingLine",
    "UncachedStoresOneBank",
    "IllegalBurstsToDram",
    "YoungerStoreWins",
    "LoadThenStore",
    "SecondaryMisses",
    "MshrExhaustion",
    "StoreDuringCopyOut",
    "Maintenance",
    "MaintenanceWhileBusy",
    "MaintenanceRefusedStaysSet",
    "LockUnderRefill",
    "CachedHitLatency",
    "MemoryErrors",
    "RefillErrorKeepsStores",
    "ResetMidMiss",
    "ResetOfOneCycleUnderLoads",
    "CachedRandomShort",
    "DramToScratchpad64KiB",
    "ScratchpadToDram64KiB",
    "DramTransfersBackpressure",
    "DramTransferReset",
    "DramTransferMemoryError",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


def cases(names):
    return [
        pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        if name in KNOWN_ISSUES
        else name
        for name in names
    ]


def run(tests, seed):
    check(
        "scn_cache_top",
        sources(),
        MODULE,
        HERE,
        BUILD_NAME,
        seed=seed,
        testcase=tests,
        defines=DEFINES,
        extra_env={"SCN_SEED": str(seed), "SCN_SETS": str(DEFINES["SCN_SETS"]),
                   "SCN_RELEASE": os.environ.get("SCN_MEMORY_RELEASE", RELEASE)},
    )


def test_memory_side():
    """The memory side alone: latency, order, errors and the port monitor, its reset rules included."""
    check("memory_loop_tb", [HERE / "memory_loop_tb.sv"], "dv.top.tb_memory_side", HERE, "memory_loop")


@pytest.mark.parametrize("name", cases(TESTS))
def test_cache_memory(name):
    run([name], seed=1)


@pytest.mark.slow
@pytest.mark.parametrize("seed", [21, 22])
@pytest.mark.parametrize("name", cases(["CachedRandomLong"]))
def test_cache_memory_random_long(name, seed):
    run([name], seed=seed)
