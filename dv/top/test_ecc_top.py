"""ECC and patrol scrubber tests of the cache build's top, on the build of the other top-level tests."""

import pytest

from .runs import cases, run_top
from .test_cache_top import RELEASE, sources

MODULE = "dv.top.tb_ecc_top"

# Each test runs with the units its reference model expects: the cached lines with the miss unit and
# without queues, as the cached-path tests do, and the queue lines as the queue tests do
TESTS = {
    "EccDataRows": RELEASE,
    "EccTagEntries": RELEASE,
    "EccRdmaSource": RELEASE,
    "EccCounterUnderScrub": RELEASE,
    "EccCounterEntryRelocked": RELEASE,
    "EccCachedLines": "reconfig,network,miss",
    "EccCachedScrub": "reconfig,network,miss",
    "EccBadWordWriteBack": "reconfig,network,miss",
    "EccLockOverPoisonedRefill": "reconfig,network,miss",
    "EccStoresOverPoisonedRefill": "reconfig,network,miss",
    "EccQueueLines": "reconfig,network,queues",
    "EccPacketWrite": "reconfig,network,queues",
}

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


# One simulation per test, so that an assertion stopping one run leaves the others standing
@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_ecc_top(name):
    run_top("scn_cache_top", sources(), MODULE, "cache_top", 128, TESTS[name], [name], 1)
