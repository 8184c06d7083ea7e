import pytest

from .runs import cases, run_top
from .test_cache_top import sources

MODULE = "dv.top.tb_walk_offsets"

# The locks over dirty lines run with the cached model, which expects the miss unit without queues
TESTS = {
    "UnlockFiresKiB": "reconfig,network,miss,queues",
    "UnlockFiresTopWay": "reconfig,network,miss,queues",
    "ParkedQueueLock": "reconfig,network,miss,queues",
    "ParkedQueueUnlock": "reconfig,network,miss,queues",
    "DeliveriesHoldLock": "reconfig,network,miss,queues",
    "CycleBesideCounters": "reconfig,network,miss,queues",
    "LockOverDirtyTopWay": "reconfig,network,miss",
    "LockOverDirtyKiB": "reconfig,network,miss",
}

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_walk_offsets(name):
    run_top("scn_cache_top", sources(), MODULE, "cache_top", 128, TESTS[name], [name], 1)
