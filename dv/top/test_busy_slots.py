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

# Known issues of the RTL under test, one reason each
DRAIN_AFTER_REMOVAL = (
    "a drain whose lookup finds no active entry is refused and logged as COMMAND_REFUSED instead of taking the "
    "entry the last unlock removed, so fires drained after the removal send no notification"
)
KNOWN_ISSUES = {
    "UnlockWaitsForFires": DRAIN_AFTER_REMOVAL,
    "UnlockCrossingInWait": DRAIN_AFTER_REMOVAL,
    "UnlockAbortedWithFires": DRAIN_AFTER_REMOVAL,
}


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_busy_slots(name):
    run_top("scn_cache_top", sources(), "dv.top.tb_busy_slots", "cache_top", 128, RELEASE, [name], 1)
