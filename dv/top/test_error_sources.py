import pytest

from .runs import cases, run_top
from .test_cache_top import sources as cache_sources
from .test_spm_top import sources as spm_sources

MODULE = "dv.top.tb_error_sources"

# The link is driven in both builds, and the model applies the queue rules only when told
CACHE_RELEASE = "reconfig,network,queues"
SPM_RELEASE = "network,queues"

CACHE_TESTS = [
    "CacheDataReportsCore",
    "CacheDataReportsPrivileged",
    "CacheDataReportsNetwork",
    "CacheDataReportsRandom",
]
SPM_TESTS = [
    "SpmDataReportsCore",
    "SpmDataReportsPrivileged",
    "SpmDataReportsNetwork",
    "SpmDataReportsRandom",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(CACHE_TESTS, KNOWN_ISSUES))
def test_error_sources_cache(name):
    run_top("scn_cache_top", cache_sources(), MODULE, "cache_top", 128, CACHE_RELEASE, [name], 1)


@pytest.mark.parametrize("name", cases(SPM_TESTS, KNOWN_ISSUES))
def test_error_sources_spm(name):
    run_top("scn_spm_top", spm_sources(), MODULE, "spm_top", 512, SPM_RELEASE, [name], 1)
