import pytest

from .runs import cases, run_top
from .test_cache_top import RELEASE
from .test_cache_top import sources as cache_sources

MODULE = "dv.top.tb_walk_reports"
TESTS = ["WalkReportsRandom"]
SEEDS = [1, 2, 3, 4]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_walk_reports_cache(name, seed):
    run_top("scn_cache_top", cache_sources(), MODULE, "cache_top", 128, RELEASE, [name], seed)
