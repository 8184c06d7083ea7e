import pytest

from .runs import cases, run_top
from .test_cache_memory import RELEASE as MEMORY_RELEASE
from .test_cache_top import RELEASE as CACHE_RELEASE
from .test_cache_top import sources as cache_sources
from .test_spm_top import RELEASE as SPM_RELEASE
from .test_spm_top import sources as spm_sources

MODULE = "dv.top.tb_refusals"

# The illegal bursts and memory lines reach DRAM, so their model is the cached one with the miss unit
CACHE_TESTS = {
    "CacheRefusalAliasSweep": CACHE_RELEASE,
    "CacheRefusalBeatClasses": CACHE_RELEASE,
    "CacheRefusalDataWords": CACHE_RELEASE,
    "CacheRefusalIllegalBursts": MEMORY_RELEASE,
    "CacheRefusalMemoryLines": MEMORY_RELEASE,
}
# The spm build has queues too, and the model applies their rules only when told
SPM_TESTS = {
    "SpmRefusalAliasSweep": SPM_RELEASE + ",queues",
    "SpmRefusalBeatClasses": SPM_RELEASE + ",queues",
    "SpmRefusalDataWords": SPM_RELEASE + ",queues",
    "SpmRefusalIllegalBursts": SPM_RELEASE,
}

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(CACHE_TESTS, KNOWN_ISSUES))
def test_refusals_cache(name):
    run_top("scn_cache_top", cache_sources(), MODULE, "cache_top", 128, CACHE_TESTS[name], [name], 1)


@pytest.mark.parametrize("name", cases(SPM_TESTS, KNOWN_ISSUES))
def test_refusals_spm(name):
    run_top("scn_spm_top", spm_sources(), MODULE, "spm_top", 512, SPM_TESTS[name], [name], 1)
