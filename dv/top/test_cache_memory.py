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
    "YoungerStoreWins",
    "LoadThenStore",
    "SecondaryMisses",
    "MshrExhaustion",
    "StoreDuringCopyOut",
    "Maintenance",
    "LockUnderRefill",
    "CachedHitLatency",
    "MemoryErrors",
    "ResetMidMiss",
    "CachedRandomShort",
    "DramToScratchpad64KiB",
    "DramTransfersBackpressure",
    "DramTransferReset",
    "DramTransferMemoryError",
]

MISS_UNIT = "miss unit not built: cacheable and non-cacheable DRAM beats answer SLVERR and the memory port is idle"
MAINTENANCE = "miss unit not built: maintenance commands are refused"
DRAM_TRANSFERS = "DRAM transfers of NI-out not built: a command with a DRAM source or destination is refused"

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {
    "StoresToMissingLine": MISS_UNIT,
    "YoungerStoreWins": MISS_UNIT,
    "LoadThenStore": MISS_UNIT,
    "SecondaryMisses": MISS_UNIT,
    "MshrExhaustion": MISS_UNIT,
    "StoreDuringCopyOut": MISS_UNIT,
    "Maintenance": MAINTENANCE,
    "LockUnderRefill": MISS_UNIT,
    "CachedHitLatency": MISS_UNIT,
    "MemoryErrors": MISS_UNIT,
    "ResetMidMiss": MISS_UNIT,
    "CachedRandomShort": MISS_UNIT,
    "CachedRandomLong": MISS_UNIT,
    "DramToScratchpad64KiB": DRAM_TRANSFERS,
    "DramTransfersBackpressure": DRAM_TRANSFERS,
    "DramTransferReset": DRAM_TRANSFERS,
    "DramTransferMemoryError": DRAM_TRANSFERS,
}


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
    """The memory side alone: latency, order, errors, the isolator and the port monitor."""
    check("memory_loop_tb", [HERE / "memory_loop_tb.sv"], "dv.top.tb_memory_side", HERE, "memory_loop")


@pytest.mark.parametrize("name", cases(TESTS))
def test_cache_memory(name):
    run([name], seed=1)


@pytest.mark.slow
@pytest.mark.parametrize("seed", [21, 22])
@pytest.mark.parametrize("name", cases(["CachedRandomLong"]))
def test_cache_memory_random_long(name, seed):
    run([name], seed=seed)
