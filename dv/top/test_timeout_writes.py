import pytest

from .runs import cases, run_top
from .test_cache_top import RELEASE as CACHE_RELEASE
from .test_cache_top import sources as cache_sources
from .test_spm_top import RELEASE as SPM_RELEASE
from .test_spm_top import sources as spm_sources

MODULE = "dv.top.tb_timeout_writes"

CACHE_TESTS = [
    "CacheTimeoutLoweredBelowWaited",
    "CacheTimeoutChangedAheadOfWait",
    "CacheTimeoutZeroWhileWaiting",
    "CacheTimeoutWritesSeveralGuards",
    "CacheTimeoutWritesRandom",
    "CacheTimeoutWritesAheadRandom",
]
SPM_TESTS = [
    "SpmTimeoutLoweredBelowWaited",
    "SpmTimeoutChangedAheadOfWait",
    "SpmTimeoutZeroWhileWaiting",
    "SpmTimeoutWritesSeveralGuards",
    "SpmDramTimeoutWritesRandom",
    "SpmDramTimeoutWritesAheadRandom",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(CACHE_TESTS, KNOWN_ISSUES))
def test_timeout_writes_cache(name):
    run_top("scn_cache_top", cache_sources(), MODULE, "cache_top", 128, CACHE_RELEASE, [name], 1)


@pytest.mark.parametrize("name", cases(SPM_TESTS, KNOWN_ISSUES))
def test_timeout_writes_spm(name):
    run_top("scn_spm_top", spm_sources(), MODULE, "spm_top", 512, SPM_RELEASE, [name], 1)
