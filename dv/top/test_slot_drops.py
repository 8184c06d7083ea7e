import pytest

from .runs import cases, run_top
from .test_cache_top import RELEASE as CACHE_RELEASE
from .test_cache_top import sources as cache_sources
from .test_spm_ecc import RELEASE as SPM_RELEASE
from .test_spm_top import sources as spm_sources

MODULE = "dv.top.tb_slot_drops"

# The maintenance test runs with the cached model, which expects the miss unit without queues
CACHE_TESTS = {
    "DropByUnlock": CACHE_RELEASE,
    "WalkReportAtLine": CACHE_RELEASE,
    "LockWalkReportAtLine": CACHE_RELEASE,
    "DropByLockOver": CACHE_RELEASE,
    "DropByShrink": CACHE_RELEASE,
    "ManyBadCountersOneWalk": CACHE_RELEASE,
    "ResetAfterDrop": CACHE_RELEASE,
    "MaintenanceLeavesBadCounter": "reconfig,network,miss",
    "MaintSetWayReportAtLine": "reconfig,network,miss",
    "DropWithPendingFires": CACHE_RELEASE,
    "DropWithPendingAdd": CACHE_RELEASE,
}
SPM_TESTS = ["SpmBadCounterUntilReset"]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {
    "MaintSetWayReportAtLine": "a maintenance op by set and way logs an uncorrectable entry of a locked way at the "
    "own window with MAINT_ADDR's bits above the set, not at the region's line",
}


@pytest.mark.parametrize("name", cases(CACHE_TESTS, KNOWN_ISSUES))
def test_slot_drops_cache(name):
    run_top("scn_cache_top", cache_sources(), MODULE, "cache_top", 128, CACHE_TESTS[name], [name], 1)


# Odd seeds unlock the way and even ones lock a second entry over it
@pytest.mark.parametrize("seed", [2, 3])
@pytest.mark.parametrize("name", cases(["ManyBadCountersOneWalk"], KNOWN_ISSUES))
def test_slot_drops_cache_seeds(name, seed):
    run_top("scn_cache_top", cache_sources(), MODULE, "cache_top", 128, CACHE_TESTS[name], [name], seed)


@pytest.mark.parametrize("name", cases(SPM_TESTS, KNOWN_ISSUES))
def test_slot_drops_spm(name):
    run_top("scn_spm_top", spm_sources(), MODULE, "spm_top", 512, SPM_RELEASE, [name], 1)
