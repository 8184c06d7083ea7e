import pytest

from .runs import cases, run_top
from .test_cache_top import sources

RELEASE = "reconfig,network,miss,queues"

TESTS = [
    "AbortStuckLock",
    "ShadowKeptAfterLock",
    "UnlockWaitsForFires",
    "FireOverflow",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {
    "ShadowKeptAfterLock": "a lock walk that ends overwrites the shadow entry at its index with the entry it "
    "checked, so a shadow write made while it ran reads back lost (the commit itself is right)",
}


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_busy_slots(name):
    run_top("scn_cache_top", sources(), "dv.top.tb_busy_slots", "cache_top", 128, RELEASE, [name], 1)
