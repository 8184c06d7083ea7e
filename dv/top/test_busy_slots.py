import pytest

from .runs import cases, run_top
from .test_cache_top import sources

RELEASE = "reconfig,network,miss,queues"

TESTS = [
    "AbortStuckLock",
    "ShadowRewrittenByLock",
    "UnlockWaitsForFires",
    "UnlockCrossingInWait",
    "UnlockAbortedWithFires",
    "RefusedStartStaysSet",
    "FireOverflow",
]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_busy_slots(name):
    run_top("scn_cache_top", sources(), "dv.top.tb_busy_slots", "cache_top", 128, RELEASE, [name], 1)
