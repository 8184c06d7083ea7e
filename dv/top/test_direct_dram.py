import pytest

from .runs import cases, run_top
from .test_cache_top import sources

# The model expects the miss unit and DRAM transfers, as the specification has them
RELEASE = "reconfig,network,miss"

TESTS = [
    "DirectResetMidTransfer",
    "DirectMemoryErrorInBurst",
    "DirectCoreStoreSameRows",
    "DirectNetworkWriteSameRows",
    "DirectAddsAndNetworkAcks",
    "DirectCounterConverted",
    "DirectDeniedDestination",
    "DirectQueueDescriptorRow",
    "DirectAckOnAnotherTile",
    "DirectRegionReassigned",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


def run(tests, seed):
    run_top("scn_cache_top", sources(), "dv.top.tb_direct_dram", "cache_top", 128, RELEASE, tests, seed)


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_direct_dram(name):
    run([name], seed=1)
